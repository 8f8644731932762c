// Follow-up queue with merging

module isz_rx_fu_queue #(
    parameter  int DEPTH   = 6,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  s_valid,
    output logic                  s_ready,
    input  isz_loss_pkg::fu_evt_t s_data,
    output logic                  s_merge,
    output logic                  m_valid,
    input  logic                  m_ready,
    output isz_loss_pkg::fu_evt_t m_data,
    output logic [   LEVEL_W-1:0] level
);

  import isz_loss_pkg::*;

  localparam int PTR_W = $clog2(DEPTH);

  // Connections and note flags stay in flops for the merge search, the notes sit in a RAM
  isz_pkg::conn_t      conns     [DEPTH];
  logic    [DEPTH-1:0] noted;
  logic    [DEPTH-1:0] used;
  logic    [PTR_W-1:0] head;
  logic    [PTR_W-1:0] head_next;
  logic    [PTR_W-1:0] tail;
  logic    [DEPTH-1:0] match;
  logic                merge;
  logic    [PTR_W-1:0] merge_idx;
  logic                push;
  logic                pop;
  logic                note_write;
  logic    [PTR_W-1:0] note_addr;
  fu_note_t            note_ram;
  fu_note_t            note_bypass;
  logic                bypass;
  logic                has_note;

  // A retry receipt counts as a note, because a merge would lose one of two receipts
  assign has_note = s_data.note.valid || s_data.note.receipt.valid;

  // Find a waiting follow-up of the same connection that can take this one. The head is left
  // out because it may leave in this cycle, and two notes are never merged.
  always_comb begin
    merge     = 1'b0;
    merge_idx = '0;
    for (int i = 0; i < DEPTH; i++) begin
      match[i] = used[i] && PTR_W'(i) != head && conns[i] == s_data.conn &&
          !(noted[i] && has_note);
      if (match[i] && !merge) begin
        merge     = 1'b1;
        merge_idx = PTR_W'(i);
      end
    end
  end

  assign s_merge   = merge;
  assign m_valid   = used[head];
  assign pop       = m_valid && m_ready;
  assign push      = s_valid && !merge;
  assign s_ready   = merge || !used[tail] || pop;
  assign head_next = !pop ? head : head == PTR_W'(DEPTH - 1) ? '0 : head + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
      head <= '0;
      tail <= '0;
    end else begin
      if (pop) used[head] <= 1'b0;
      head <= head_next;
      if (push && s_ready) begin
        used[tail] <= 1'b1;
        tail       <= tail == PTR_W'(DEPTH - 1) ? '0 : tail + 1'b1;
      end
    end
  end

  always_comb begin
    level = '0;
    for (int i = 0; i < DEPTH; i++) level = level + LEVEL_W'(used[i]);
  end

  always_ff @(posedge clk) begin
    if (push && s_ready) begin
      conns[tail] <= s_data.conn;
      noted[tail] <= has_note;
    end
    if (s_valid && merge && has_note) noted[merge_idx] <= 1'b1;
  end

  // Write a pushed entry's note, or a merged note into its entry
  assign note_write = (push && s_ready) || (s_valid && merge && has_note);
  assign note_addr  = merge ? merge_idx : tail;

  // Size the RAM to every pointer value, because its read address is checked before reset
  isz_ram_1r1w #(
      .DEPTH         (2 ** PTR_W),
      .WIDTH         ($bits(fu_note_t)),
      .MACRO_MIN_BITS(512)
  ) u_notes (
      .clk  (clk),
      .re   (1'b1),
      .raddr(head_next),
      .rdata(note_ram),
      .we   (note_write),
      .waddr(note_addr),
      .wdata(s_data.note)
  );

  // Pass a note written to the next head, because the RAM returns the old word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bypass <= 1'b0;
    else bypass <= note_write && note_addr == head_next;
  end

  always_ff @(posedge clk) begin
    if (note_write) note_bypass <= s_data.note;
  end

  assign m_data.conn = conns[head];
  assign m_data.note = bypass ? note_bypass : note_ram;

`ifndef SYNTHESIS
  // Check only from the first clock edge in reset, because the state before it is random
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_merge_keeps_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_valid && merge |-> merge_idx != head);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data.conn
  ));

  a_note_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_valid |-> (m_data.note.valid || m_data.note.receipt.valid) == noted[head]);
`endif

endmodule
