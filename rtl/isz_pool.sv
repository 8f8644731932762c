// Entry pool with free list

module isz_pool #(
    parameter type T = logic [7:0],
    parameter int DEPTH = 8192,
    parameter int NGROUP = 3,
    parameter int GROUP_W[isz_pkg::POOL_GROUPS_MAX] = '{default: 0},
    parameter int NPORT = 2,
    parameter int NFREE = 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    output logic                                  init_done,
    output logic                                  alloc_valid,
    input  logic                                  alloc_ready,
    output isz_pkg::pidx_t                        alloc_idx,
    input  logic           [NFREE-1:0]            free_valid,
    output logic           [NFREE-1:0]            free_ready,
    input  isz_pkg::pidx_t [NFREE-1:0]            free_idx,
    output logic           [isz_pkg::POOL_W:0]    level,
    input  logic           [NPORT-1:0]            req_valid,
    output logic           [NPORT-1:0]            req_ready,
    input  logic           [NPORT-1:0]            req_write,
    input  isz_pkg::pidx_t [NPORT-1:0]            req_idx,
    input  logic           [NPORT-1:0][NGROUP-1:0] req_mask,
    input  T               [NPORT-1:0]            req_wdata,
    output logic           [NPORT-1:0]            rsp_valid,
    output T               [NPORT-1:0]            rsp_rdata
);

  import isz_pkg::*;

  localparam int ENTRY_W = $bits(T);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PORT_W = (NPORT > 1) ? $clog2(NPORT) : 1;

  function automatic int group_lsb(int group);
    int lsb;
    lsb = 0;
    for (int g = 0; g < group; g++) lsb += GROUP_W[g];
    return lsb;
  endfunction

  // Free list
  logic                list_init_done;
  logic [NFREE-1:0]    free_grant;
  logic                free_any;
  pidx_t               free_pick;
  logic [POOL_W:0]     list_level;
  logic                list_alloc_valid;

  isz_rr_arb #(
      .N(NFREE)
  ) u_free_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (free_valid),
      .gnt    (free_grant),
      .advance(free_any)
  );

  assign free_any   = |free_valid;
  assign free_ready = free_grant;

  always_comb begin
    free_pick = '0;
    for (int f = 0; f < NFREE; f++) begin
      if (free_grant[f]) free_pick = free_idx[f];
    end
  end

  // Register the granted free ahead of the list RAM
  logic  free_write_q;
  pidx_t free_pick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_write_q <= 1'b0;
    end else begin
      free_write_q <= free_any;
    end
  end

  always_ff @(posedge clk) begin
    free_pick_q <= free_pick;
  end

  isz_freelist #(
      .DEPTH(DEPTH),
      .IDX_W(POOL_W)
  ) u_free_list (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (list_init_done),
      .alloc_valid(list_alloc_valid),
      .alloc_ready(alloc_ready && init_done),
      .alloc_idx  (alloc_idx),
      .free_valid (free_write_q),
      .free_idx   (free_pick_q),
      .level      (list_level)
  );

  assign level = list_level;
  assign alloc_valid = list_alloc_valid && init_done;

  // Entry sweep
  logic [ADDR_W:0] sweep_addr;
  logic            sweeping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
    end
  end

  assign sweeping  = (sweep_addr < (ADDR_W + 1)'(DEPTH));
  assign init_done = list_init_done && !sweeping;

  // Read and write arbitration
  logic [NPORT-1:0] read_req;
  logic [NPORT-1:0] write_req;
  logic [NPORT-1:0] read_grant;
  logic [NPORT-1:0] write_grant;
  logic             read_any;
  logic             write_any;

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      read_req[p]  = req_valid[p] && !req_write[p] && init_done;
      write_req[p] = req_valid[p] && req_write[p] && init_done;
    end
  end

  isz_rr_arb #(
      .N(NPORT)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (read_req),
      .gnt    (read_grant),
      .advance(read_any)
  );

  isz_rr_arb #(
      .N(NPORT)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (write_req),
      .gnt    (write_grant),
      .advance(write_any)
  );

  assign read_any  = |read_req;
  assign write_any = |write_req;
  assign req_ready = read_grant | write_grant;

  // Select the winners
  pidx_t             read_idx;
  pidx_t             write_idx;
  logic [NGROUP-1:0] write_mask;
  T                  write_data;
  logic [PORT_W-1:0] read_port;

  always_comb begin
    read_idx   = '0;
    write_idx  = '0;
    write_mask = '0;
    write_data = '0;
    read_port  = '0;
    for (int p = 0; p < NPORT; p++) begin
      if (read_grant[p]) begin
        read_idx  = req_idx[p];
        read_port = PORT_W'(p);
      end
      if (write_grant[p]) begin
        write_idx  = req_idx[p];
        write_mask = req_mask[p];
        write_data = req_wdata[p];
      end
    end
  end

  // Register the granted read and write ahead of the RAMs, so that no input reaches a
  // macro pin. The response leaves from the RAM and the bypass without a register,
  // which keeps the read latency at two cycles.
  logic              read_q;
  pidx_t             read_idx_q;
  logic [PORT_W-1:0] read_port_q;
  logic              write_q;
  pidx_t             write_idx_q;
  logic [NGROUP-1:0] write_mask_q;
  T                  write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      write_q <= 1'b0;
    end else begin
      read_q  <= read_any;
      write_q <= write_any;
    end
  end

  always_ff @(posedge clk) begin
    read_idx_q   <= read_idx;
    read_port_q  <= read_port;
    write_idx_q  <= write_idx;
    write_mask_q <= write_mask;
    write_data_q <= write_data;
  end

  // Group RAMs
  logic [ENTRY_W-1:0] ram_rdata;
  logic [ENTRY_W-1:0] ram_wdata;
  logic [ADDR_W-1:0]  ram_waddr;

  assign ram_wdata = sweeping ? '0 : ENTRY_W'(write_data_q);
  assign ram_waddr = sweeping ? sweep_addr[ADDR_W-1:0] : write_idx_q[ADDR_W-1:0];

  for (genvar g = 0; g < NGROUP; g++) begin : g_group
    localparam int LSB = group_lsb(g);
    localparam int WIDTH = GROUP_W[g];

    isz_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .re   (read_q),
        .raddr(read_idx_q[ADDR_W-1:0]),
        .rdata(ram_rdata[LSB+:WIDTH]),
        .we   (sweeping || (write_q && write_mask_q[g])),
        .waddr(ram_waddr),
        .wdata(ram_wdata[LSB+:WIDTH])
    );
  end

  // Bypass a write to the entry read in the same cycle
  logic               rsp_valid_q;
  logic [PORT_W-1:0]  rsp_port_q;
  logic [NGROUP-1:0]  bypass_mask_q;
  logic [ENTRY_W-1:0] bypass_data_q;
  logic [ENTRY_W-1:0] merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q   <= 1'b0;
      rsp_port_q    <= '0;
      bypass_mask_q <= '0;
    end else begin
      rsp_valid_q   <= read_q;
      rsp_port_q    <= read_port_q;
      bypass_mask_q <= (read_q && write_q && (read_idx_q == write_idx_q)) ? write_mask_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    bypass_data_q <= ENTRY_W'(write_data_q);
  end

  always_comb begin
    merged = ram_rdata;
    for (int g = 0; g < NGROUP; g++) begin
      if (bypass_mask_q[g]) begin
        for (int b = group_lsb(g); b < group_lsb(g) + GROUP_W[g]; b++) merged[b] = bypass_data_q[b];
      end
    end
  end

  // Send the response to the port that read
  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      rsp_valid[p] = rsp_valid_q && (rsp_port_q == PORT_W'(p));
      rsp_rdata[p] = T'(merged);
    end
  end

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_one_read : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $onehot0(read_grant));
  a_one_write : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $onehot0(write_grant));
  a_no_alloc_in_init : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !init_done |-> !(alloc_valid && alloc_ready));
  a_idx_in_range : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (read_any |-> (int'(read_idx) < DEPTH)) and (write_any |-> (int'(write_idx) < DEPTH)));
  a_free_in_range : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    free_any |-> (int'(free_pick) < DEPTH));
  a_groups_cover_entry : assert property (@(posedge clk) group_lsb(NGROUP) == ENTRY_W);
`endif

endmodule
