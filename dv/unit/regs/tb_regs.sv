// Register unit testbench top

module tb_regs #(
    parameter int CONNS = 256,
    localparam int NUM_ERRQ = 4
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     init_done,
    // AXI4-Lite
    input  logic                                     s_axil_awvalid,
    output logic                                     s_axil_awready,
    input  logic                    [          15:0] s_axil_awaddr,
    input  logic                    [           2:0] s_axil_awprot,
    input  logic                                     s_axil_wvalid,
    output logic                                     s_axil_wready,
    input  logic                    [          31:0] s_axil_wdata,
    input  logic                    [           3:0] s_axil_wstrb,
    output logic                                     s_axil_bvalid,
    input  logic                                     s_axil_bready,
    output logic                    [           1:0] s_axil_bresp,
    input  logic                                     s_axil_arvalid,
    output logic                                     s_axil_arready,
    input  logic                    [          15:0] s_axil_araddr,
    input  logic                    [           2:0] s_axil_arprot,
    output logic                                     s_axil_rvalid,
    input  logic                                     s_axil_rready,
    output logic                    [          31:0] s_axil_rdata,
    output logic                    [           1:0] s_axil_rresp,
    output logic                                     irq,
    // Parameters
    output isz_pkg::params_t                         params,
    output isz_rue_pkg::rue_param_t                  rue_params,
    // Context store, configuration port
    output logic                                     acq_valid,
    input  logic                                     acq_ready,
    output isz_pkg::conn_t                           acq_conn,
    input  logic                                     gnt_valid,
    input  isz_pkg::conn_t                           gnt_conn,
    input  isz_pkg::ctx_t                            gnt_ctx,
    output logic                                     rel_valid,
    output isz_pkg::conn_t                           rel_conn,
    output isz_pkg::seg_mask_t                       rel_mask,
    output isz_pkg::ctx_t                            rel_ctx,
    // Teardown walks
    output logic                                     teardown_valid,
    input  logic                                     teardown_ready,
    output isz_pkg::conn_t                           teardown_conn,
    output logic                                     setup_valid,
    output isz_pkg::conn_t                           setup_conn,
    output isz_pkg::gen_t                            setup_gen,
    // Status inputs
    input  isz_pkg::cnt_evt_t                        cnt,
    input  logic                    [  NUM_ERRQ-1:0] errq_valid,
    input  isz_pkg::errq_entry_t    [  NUM_ERRQ-1:0] errq,
    input  logic                    [isz_pkg::POOL_W:0] desc_level,
    input  logic                    [isz_pkg::POOL_W:0] itt_level,
    input  logic                    [isz_pkg::POOL_W:0] ttt_level
);

  function automatic isz_pkg::cfg_t config_for(int conns);
    isz_pkg::cfg_t cfg;
    cfg = isz_pkg::CFG_DEFAULT;
    cfg.conns = conns;
    return cfg;
  endfunction

  isz_regs #(
      .CFG     (config_for(CONNS)),
      .NUM_ERRQ(NUM_ERRQ)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .params        (params),
      .rue_params    (rue_params),
      .acq_valid     (acq_valid),
      .acq_ready     (acq_ready),
      .acq_conn      (acq_conn),
      .gnt_valid     (gnt_valid),
      .gnt_conn      (gnt_conn),
      .gnt_ctx       (gnt_ctx),
      .rel_valid     (rel_valid),
      .rel_conn      (rel_conn),
      .rel_mask      (rel_mask),
      .rel_ctx       (rel_ctx),
      .teardown_valid(teardown_valid),
      .teardown_ready(teardown_ready),
      .teardown_conn (teardown_conn),
      .setup_valid   (setup_valid),
      .setup_conn    (setup_conn),
      .setup_gen     (setup_gen),
      .cnt           (cnt),
      .errq_valid    (errq_valid),
      .errq          (errq),
      .desc_level    (desc_level),
      .itt_level     (itt_level),
      .ttt_level     (ttt_level)
  );

endmodule
