// Calendar pacer

module isz_tx_calendar #(
    parameter isz_pkg::cfg_t CFG = isz_pkg::CFG_DEFAULT,
    localparam int SLOTS = CFG.cal_slots,
    localparam int SLOT_NS = CFG.cal_slot_ns,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int SHIFT = $clog2(SLOT_NS)
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           init_done,
    output logic           cal_init_done,
    // The calendar works on the low 32 bits of the time
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::time_t now,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           insert_valid,
    output logic           insert_ready,
    input  isz_pkg::conn_t insert_conn,
    input  isz_pkg::t1_t   insert_due,
    output logic           link_valid,
    output isz_pkg::conn_t link_addr,
    output isz_pkg::conn_t link_data,
    output logic           splice_valid,
    output isz_pkg::conn_t splice_head,
    output isz_pkg::conn_t splice_tail,
    output logic           far_tick
);

  import isz_pkg::*;
  import isz_tx_pkg::*;

  localparam t1_t SLOT_STEP = t1_t'(SLOT_NS);
  localparam t1_t HORIZON = t1_t'((SLOTS - 1) * SLOT_NS);
  localparam t1_t SPLICE_LEAD = t1_t'(SPLICE_LEAD_NS);

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic  valid;
    conn_t head;
    conn_t tail;
  } slot_entry_t;

  // Clear every entry after reset
  logic [SLOT_W:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr    <= '0;
      cal_init_done <= 1'b0;
    end else if (!cal_init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == (SLOT_W + 1)'(SLOTS - 1)) cal_init_done <= 1'b1;
    end
  end

  // Start the cursor at the first slot boundary after the sweep
  typedef enum logic [1:0] {
    CURSOR_IDLE  = 2'd0,
    CURSOR_ALIGN = 2'd1,
    CURSOR_RUN   = 2'd2
  } cursor_state_e;

  cursor_state_e cursor_state;
  slot_t         cursor_slot;
  t1_t           cursor_start;
  t1_t           splice_time;
  logic          splice_due;
  logic          s0_splice;
  logic          s0_insert;
  t1_t           now_low;

  assign now_low      = now[T1_W-1:0];
  assign splice_due   = cursor_state == CURSOR_RUN && t1_before_eq(splice_time, now_low);
  assign s0_splice    = splice_due;
  assign insert_ready = cursor_state == CURSOR_RUN && !splice_due;
  assign s0_insert    = insert_valid && insert_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_state <= CURSOR_IDLE;
      cursor_slot  <= '0;
      cursor_start <= '0;
      splice_time  <= '0;
    end else begin
      case (cursor_state)
        CURSOR_IDLE: begin
          if (init_done && cal_init_done) begin
            cursor_start <= (now_low + SLOT_STEP - 1'b1) & ~(SLOT_STEP - 1'b1);
            cursor_state <= CURSOR_ALIGN;
          end
        end
        CURSOR_ALIGN: begin
          cursor_slot  <= cursor_start[SHIFT+:SLOT_W];
          splice_time  <= cursor_start - SPLICE_LEAD;
          cursor_state <= CURSOR_RUN;
        end
        default: begin
          if (s0_splice) begin
            cursor_slot  <= cursor_slot + 1'b1;
            cursor_start <= cursor_start + SLOT_STEP;
            splice_time  <= splice_time + SLOT_STEP;
          end
        end
      endcase
    end
  end

  // Tick every half horizon for the far list
  assign far_tick = s0_splice && cursor_slot[SLOT_W-2:0] == '0;

  // Pick the slot of an insert, clamped to the horizon
  t1_t   ahead;
  // The slot is taken from the middle bits of rounded
  // verilator lint_off UNUSEDSIGNAL
  t1_t   rounded;
  // verilator lint_on UNUSEDSIGNAL
  slot_t insert_slot;
  slot_t s0_slot;

  assign ahead   = insert_due - cursor_start;
  assign rounded = insert_due + SLOT_STEP - 1'b1;

  always_comb begin
    if (ahead[T1_W-1] || ahead == '0) insert_slot = cursor_slot;
    else if (ahead > HORIZON) insert_slot = cursor_slot - 1'b1;
    else insert_slot = rounded[SHIFT+:SLOT_W];
  end

  assign s0_slot = s0_splice ? cursor_slot : insert_slot;

  // Hold the operation for the slot read
  logic  s1_valid;
  logic  s1_splice;
  slot_t s1_slot;
  conn_t s1_conn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_splice <= 1'b0;
      s1_slot   <= '0;
      s1_conn   <= '0;
    end else begin
      s1_valid  <= s0_splice || s0_insert;
      s1_splice <= s0_splice;
      s1_slot   <= s0_slot;
      s1_conn   <= insert_conn;
    end
  end

  // Slot RAM
  slot_entry_t ram_rdata;
  slot_entry_t ram_wdata;
  slot_t       ram_waddr;
  logic        ram_we;
  slot_entry_t s1_entry;
  slot_entry_t s1_entry_next;
  logic        s1_write;

  isz_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(slot_entry_t))
  ) u_slots (
      .clk  (clk),
      .re   (s0_splice || s0_insert),
      .raddr(s0_slot),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  assign ram_we    = !cal_init_done || s1_write;
  assign ram_waddr = cal_init_done ? s1_slot : sweep_addr[SLOT_W-1:0];
  assign ram_wdata = cal_init_done ? s1_entry_next : '0;

  // Forward the write of the previous operation
  logic        forward_valid;
  slot_t       forward_slot;
  slot_entry_t forward_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
      forward_slot  <= '0;
      forward_entry <= '0;
    end else begin
      forward_valid <= s1_write;
      forward_slot  <= s1_slot;
      forward_entry <= s1_entry_next;
    end
  end

  assign s1_entry = forward_valid && forward_slot == s1_slot ? forward_entry : ram_rdata;

  // Splice a due slot, or push a connection at the slot head because order within a slot is free
  always_comb begin
    s1_write      = 1'b0;
    s1_entry_next = s1_entry;
    splice_valid  = 1'b0;
    link_valid    = 1'b0;
    if (s1_valid && s1_splice) begin
      splice_valid        = s1_entry.valid;
      s1_write            = s1_entry.valid;
      s1_entry_next.valid = 1'b0;
    end else if (s1_valid) begin
      link_valid = s1_entry.valid;
      s1_write = 1'b1;
      s1_entry_next = '{
          valid: 1'b1,
          head: s1_conn,
          tail: s1_entry.valid ? s1_entry.tail : s1_conn
      };
    end
  end

  assign splice_head = s1_entry.head;
  assign splice_tail = s1_entry.tail;
  assign link_addr   = s1_conn;
  assign link_data   = s1_entry.head;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  initial begin
    assert (SLOT_NS == (1 << SHIFT));
    assert (SLOTS == (1 << SLOT_W));
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(splice_valid && link_valid));

  a_splice_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s0_splice |=> cursor_slot == $past(
      cursor_slot
  ) + 1'b1);

  a_insert_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      insert_valid && !insert_ready |=> insert_valid && $stable(
      insert_conn
  ));
`endif

endmodule
