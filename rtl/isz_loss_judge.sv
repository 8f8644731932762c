// Descriptor delivery and loss test

module isz_loss_judge (
    // The link of desc plays no part in the test
    // verilator lint_off UNUSEDSIGNAL
    input  isz_pkg::desc_t     desc,
    // verilator lint_on UNUSEDSIGNAL
    input  isz_pkg::ctx_peer_t peer,
    input  isz_pkg::receipt_t  receipt,
    input  isz_pkg::t1_t       now_t1,
    input  logic               rack_valid,
    input  isz_pkg::t1_t       rack_t1,
    input  isz_pkg::t1_t       rack_limit,
    output logic               received,
    output logic               before_rack,
    output logic               rack_expired,
    output logic               hold_over,
    output isz_pkg::t1_t       age
);

  import isz_pkg::*;

  psn_t req_offset;
  psn_t rcv_offset;
  psn_t ack_offset;
  logic req_received;
  logic rcv_received;
  logic ack_received;
  logic retry_reported;
  logic first_reported;

  assign req_offset = desc.st.psn - peer.req_base;
  assign rcv_offset = desc.st.psn - peer.rcv_base;
  assign ack_offset = desc.st.psn - peer.ack_base;

  // Look the PSN up in the window the peer reported
  assign req_received = req_offset[PSN_W-1] ||
      (req_offset[PSN_W-1:RWIN_W-1] == '0 && peer.req_bitmap[req_offset[RWIN_W-2:0]]);
  assign rcv_received = rcv_offset[PSN_W-1] ||
      (rcv_offset[PSN_W-1:DWIN_W-1] == '0 && peer.rcv_bitmap[rcv_offset[DWIN_W-2:0]]);
  assign ack_received = ack_offset[PSN_W-1] ||
      (ack_offset[PSN_W-1:DWIN_W-1] == '0 && peer.ack_bitmap[ack_offset[DWIN_W-2:0]]);
  // A receipt for a later attempt of the same PSN shows that this attempt was answered. The
  // receipt the walk carries counts as well as the one in the context.
  assign retry_reported = (peer.retry_valid && peer.retry_psn == desc.st.psn &&
      peer.retry_attempt >= desc.dyn.attempt) || (receipt.valid && receipt.psn == desc.st.psn &&
      receipt.attempt >= desc.dyn.attempt);

  // A retry or resync counts only once acknowledged, because the first copy set the received bit.
  // A resync ignores the receipt, which the NACK that started it has already set.
  always_comb begin
    if (desc.st.req_window) received = req_received;
    else if (desc.dyn.resync) received = ack_received;
    else if (desc.dyn.retry) received = ack_received || retry_reported;
    else received = rcv_received || first_reported;
  end

  // A NACK or receipt for the PSN of a first push copy shows that the copy arrived
  assign first_reported = desc.st.ptype == PT_PUSH && retry_reported;

  // Leave RACK out until the first RTT sample, because no packet has been reported received
  assign before_rack = rack_valid && desc.dyn.send_t1 != rack_t1 &&
      t1_before_eq(desc.dyn.send_t1, rack_t1);
  assign rack_expired = t1_before_eq(desc.dyn.send_t1, rack_limit);
  // A paced packet's T1 can lie a little ahead of now
  assign age = t1_before_eq(desc.dyn.send_t1, now_t1) ? now_t1 - desc.dyn.send_t1 : '0;

  // A copy refused for order carries the end of its hold as its send time
  assign hold_over = t1_before_eq(desc.dyn.send_t1, now_t1);

endmodule
