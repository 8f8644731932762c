// Registers at 256 connections

module isz_regs_c256 (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     init_done,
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
    output isz_pkg::params_t                         params,
    output isz_rue_pkg::rue_param_t                  rue_params,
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
    output logic                                     teardown_valid,
    input  logic                                     teardown_ready,
    output isz_pkg::conn_t                           teardown_conn,
    output logic                                     setup_valid,
    output isz_pkg::conn_t                           setup_conn,
    output isz_pkg::gen_t                            setup_gen,
    input  isz_pkg::cnt_evt_t                        cnt,
    input  logic                    [           3:0] errq_valid,
    input  isz_pkg::errq_entry_t    [           3:0] errq,
    input  logic                    [isz_pkg::POOL_W:0] desc_level,
    input  logic                    [isz_pkg::POOL_W:0] itt_level,
    input  logic                    [isz_pkg::POOL_W:0] ttt_level
);

  isz_regs #(
      .CFG     (isz_pkg::CFG_C256),
      .NUM_ERRQ(4)
  ) u_regs (
      .*
  );

endmodule
