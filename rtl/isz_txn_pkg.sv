// Transaction sublayer types

package isz_txn_pkg;

  import isz_pkg::*;

  // Segments of the ULP port, in context order
  typedef struct packed {
    ctx_txn_t  txn;
    ctx_rcv_t  rcv;
    ctx_rwin_t rwin;
    ctx_snd_t  snd;
    ctx_ctl_t  ctl;
  } ulp_view_t;

  // Segments the completion walk reads
  typedef struct packed {
    ctx_txn_t  txn;
    ctx_peer_t peer;
    ctx_ctl_t  ctl;
  } walk_view_t;

  // Convert between the context and the views
  function automatic ulp_view_t ulp_view(ctx_t ctx);
    ulp_view_t view;
    // The store grants the segments outside the view as zero
    logic      unused_segments;
    unused_segments = ^{ctx.cc, ctx.peer};
    view.txn = ctx.txn;
    view.rcv = ctx.rcv;
    view.rwin = ctx.rwin;
    view.snd = ctx.snd;
    view.ctl = ctx.ctl;
    return view;
  endfunction

  function automatic ctx_t ulp_expand(ulp_view_t view);
    ctx_t ctx;
    ctx      = '0;
    ctx.txn  = view.txn;
    ctx.rcv  = view.rcv;
    ctx.rwin = view.rwin;
    ctx.snd  = view.snd;
    ctx.ctl  = view.ctl;
    return ctx;
  endfunction

  function automatic walk_view_t walk_view(ctx_t ctx);
    walk_view_t view;
    // The loss unit owns the other segments and the walk leaves them alone
    logic       unused_segments;
    unused_segments = ^{ctx.cc, ctx.rcv, ctx.rwin, ctx.snd};
    view.txn = ctx.txn;
    view.peer = ctx.peer;
    view.ctl = ctx.ctl;
    return view;
  endfunction

endpackage
