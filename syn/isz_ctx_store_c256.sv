// Context store at 256 connections

module isz_ctx_store_c256 (
    input  logic                                            clk,
    input  logic                                            rst_n,
    output logic                                            init_done,
    input  logic               [isz_pkg::NUM_CTX_PORTS-1:0] acq_valid,
    output logic               [isz_pkg::NUM_CTX_PORTS-1:0] acq_ready,
    input  isz_pkg::conn_t     [isz_pkg::NUM_CTX_PORTS-1:0] acq_conn,
    output logic [isz_pkg::NUM_CTX_PORTS-1:0][isz_pkg::CTX_SLOT_W-1:0] acq_slot,
    output logic               [isz_pkg::NUM_CTX_PORTS-1:0] gnt_valid,
    output isz_pkg::conn_t     [isz_pkg::NUM_CTX_PORTS-1:0] gnt_conn,
    output logic [isz_pkg::NUM_CTX_PORTS-1:0][isz_pkg::CTX_SLOT_W-1:0] gnt_slot,
    output isz_pkg::ctx_t      [isz_pkg::NUM_CTX_PORTS-1:0] gnt_ctx,
    input  logic               [isz_pkg::NUM_CTX_PORTS-1:0] rel_valid,
    input  isz_pkg::conn_t     [isz_pkg::NUM_CTX_PORTS-1:0] rel_conn,
    input  isz_pkg::seg_mask_t [isz_pkg::NUM_CTX_PORTS-1:0] rel_mask,
    input  isz_pkg::ctx_t      [isz_pkg::NUM_CTX_PORTS-1:0] rel_ctx
);

  isz_ctx_store #(
      .CFG     (isz_pkg::CFG_C256),
      .MAX_HELD(isz_pkg::CTX_HELD),
      .VIEWS   (isz_pkg::CTX_VIEWS),
      .PASS    (isz_pkg::CTX_PASS)
  ) u_store (
      .*
  );

endmodule
