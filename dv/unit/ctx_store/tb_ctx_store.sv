// Context store testbench top

module tb_ctx_store #(
    parameter int CONNS = 64,
    parameter int MAX_HELD = 4,
    parameter logic [isz_pkg::NUM_CTX_PORTS*isz_pkg::NUM_SEGS-1:0] VIEWS = '1,
    parameter logic [isz_pkg::NUM_CTX_PORTS-1:0] PASS = isz_pkg::CTX_PASS,
    localparam int PORTS = isz_pkg::NUM_CTX_PORTS,
    localparam int CTX_W = isz_pkg::CTX_W,
    localparam int CONN_W = isz_pkg::CONN_W,
    localparam int SEGS = isz_pkg::NUM_SEGS,
    localparam int SLOT_W = MAX_HELD > 1 ? $clog2(MAX_HELD) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    init_done,
    output logic [     SEGS*16-1:0] seg_lsb,
    output logic [     SEGS*16-1:0] seg_width,
    input  logic [       PORTS-1:0] acq_valid,
    output logic [       PORTS-1:0] acq_ready,
    input  logic [PORTS*CONN_W-1:0] acq_conn,
    output logic [PORTS*SLOT_W-1:0] acq_slot,
    output logic [       PORTS-1:0] gnt_valid,
    output logic [PORTS*CONN_W-1:0] gnt_conn,
    output logic [PORTS*SLOT_W-1:0] gnt_slot,
    output logic [       CTX_W-1:0] gnt_ctx_0,
    output logic [       CTX_W-1:0] gnt_ctx_1,
    output logic [       CTX_W-1:0] gnt_ctx_2,
    output logic [       CTX_W-1:0] gnt_ctx_3,
    output logic [       CTX_W-1:0] gnt_ctx_4,
    output logic [       CTX_W-1:0] gnt_ctx_5,
    input  logic [       PORTS-1:0] rel_valid,
    input  logic [PORTS*CONN_W-1:0] rel_conn,
    input  logic [  PORTS*SEGS-1:0] rel_mask,
    input  logic [       CTX_W-1:0] rel_ctx_0,
    input  logic [       CTX_W-1:0] rel_ctx_1,
    input  logic [       CTX_W-1:0] rel_ctx_2,
    input  logic [       CTX_W-1:0] rel_ctx_3,
    input  logic [       CTX_W-1:0] rel_ctx_4,
    input  logic [       CTX_W-1:0] rel_ctx_5
);

  function automatic isz_pkg::cfg_t config_for(int conns);
    isz_pkg::cfg_t cfg;
    cfg = isz_pkg::CFG_DEFAULT;
    cfg.conns = conns;
    return cfg;
  endfunction

  localparam isz_pkg::cfg_t CFG = config_for(CONNS);

  isz_pkg::ctx_t [PORTS-1:0] gnt_ctx;
  isz_pkg::ctx_t [PORTS-1:0] rel_ctx;

  // Publish the segment layout
  for (genvar s = 0; s < SEGS; s++) begin : g_layout
    assign seg_lsb[s*16+:16]   = 16'(isz_pkg::seg_lsb(s));
    assign seg_width[s*16+:16] = 16'(isz_pkg::seg_width(s));
  end

  assign gnt_ctx_0  = gnt_ctx[0];
  assign gnt_ctx_1  = gnt_ctx[1];
  assign gnt_ctx_2  = gnt_ctx[2];
  assign gnt_ctx_3  = gnt_ctx[3];
  assign gnt_ctx_4  = gnt_ctx[4];
  assign gnt_ctx_5  = gnt_ctx[5];
  assign rel_ctx[0] = rel_ctx_0;
  assign rel_ctx[1] = rel_ctx_1;
  assign rel_ctx[2] = rel_ctx_2;
  assign rel_ctx[3] = rel_ctx_3;
  assign rel_ctx[4] = rel_ctx_4;
  assign rel_ctx[5] = rel_ctx_5;

  isz_ctx_store #(
      .CFG     (CFG),
      .MAX_HELD(MAX_HELD),
      .VIEWS   (VIEWS),
      .PASS    (PASS)
  ) u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .acq_valid(acq_valid),
      .acq_ready(acq_ready),
      .acq_conn (acq_conn),
      .acq_slot (acq_slot),
      .gnt_valid(gnt_valid),
      .gnt_conn (gnt_conn),
      .gnt_slot (gnt_slot),
      .gnt_ctx  (gnt_ctx),
      .rel_valid(rel_valid),
      .rel_conn (rel_conn),
      .rel_mask (rel_mask),
      .rel_ctx  (rel_ctx)
  );

endmodule
