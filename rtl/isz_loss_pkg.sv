// Loss recovery types

package isz_loss_pkg;

  import isz_pkg::*;

  // Order-wait NACK carried with a follow-up, naming the refused copy, and the retry receipt of
  // the ACK or NACK that queued it
  typedef struct packed {
    logic     valid;
    logic     req_window;
    psn_t     psn;
    rsn_t     rsn;
    pidx_t    itt_idx;
    attempt_t attempt;
    code_t    code;
    receipt_t receipt;
  } fu_note_t;

  typedef struct packed {
    conn_t    conn;
    fu_note_t note;
  } fu_evt_t;

  // Timer port view of the context
  typedef struct packed {
    ctx_txn_t  txn;
    ctx_peer_t peer;
    ctx_snd_t  snd;
    ctx_ctl_t  ctl;
  } timer_view_t;

  // Take the view from a whole context, of which only four segments of ctx are read
  // verilator lint_off UNUSEDSIGNAL
  function automatic timer_view_t timer_view(ctx_t ctx);
    // verilator lint_on UNUSEDSIGNAL
    timer_view_t view;
    view.txn  = ctx.txn;
    view.peer = ctx.peer;
    view.snd  = ctx.snd;
    view.ctl  = ctx.ctl;
    return view;
  endfunction

  // Place the view in a whole context, other segments zero
  function automatic ctx_t timer_ctx(timer_view_t view);
    ctx_t ctx;
    ctx      = '0;
    ctx.txn  = view.txn;
    ctx.peer = view.peer;
    ctx.snd  = view.snd;
    ctx.ctl  = view.ctl;
    return ctx;
  endfunction

  // Arrays above this size sit in RAM macros
  localparam int MACRO_MIN_BITS = 1024;

endpackage
