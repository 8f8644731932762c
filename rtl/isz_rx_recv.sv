// Receive window processing

package isz_rx_recv;

  import isz_pkg::*;
  import isz_rx_pkg::*;

  // Decide a data packet, pull request, resync or NACK query
  function automatic rx_act_t decide(
      // The ACK bitmaps, RTT terms and output needs of the event belong to other stages
      // verilator lint_off UNUSEDSIGNAL
      input  isz_rx_pkg::rx_evt_t                     evt,
      // The base differences and RTT terms of the class are for ACKs
      input  isz_rx_pkg::rx_cls_t                     cls,
      // verilator lint_on UNUSEDSIGNAL
      input  isz_pkg::ctx_t                           ctx,
      // Stamps take the low 32 bits of the time, and two parameters apply here
      // verilator lint_off UNUSEDSIGNAL
      input  isz_pkg::time_t                          now,
      input  isz_pkg::params_t                        params,
      // verilator lint_on UNUSEDSIGNAL
      input  isz_pkg::pidx_t                          map_idx,
      input  isz_pkg::ttt_t                           ttt,
      input  isz_pkg::itt_t                           itt,
      input  logic                                    ttt_alloc_valid,
      input  isz_pkg::pidx_t                          ttt_alloc_idx,
      input  logic                [isz_pkg::POOL_W:0] ttt_level,
      input  isz_pkg::atag_t                          atag
  );
    rx_act_t act;

    // Each packet type carries only some fields of the header
    // verilator lint_off UNUSEDSIGNAL
    hdr_data_t        hdr;
    // verilator lint_on UNUSEDSIGNAL
    t1_t              now_t1;
    logic             active;
    logic             ordered;
    logic             ttt_match;
    logic             itt_pull_match;
    logic             is_next;
    logic             above_tail;
    logic             can_hold;
    logic             retry_ok;
    logic             retry_blocked;
    logic             unblock;
    logic             deliver_now;
    logic             retry_again;

    // Window effects, applied after the per-type decision
    logic             set_rcv;
    logic             set_ack;
    logic             set_req;
    logic             arrival;
    logic             owe_ack;
    logic             duplicate;
    logic             echo;
    logic             oow;
    logic             order_drop;
    logic             resync_seen;
    logic             nack_unlink;
    logic             take_entry;
    logic             hold;
    ttt_state_e       entry_state;
    logic             list_unlink;
    logic             owed_before;
    logic             owed_after;
    logic       [8:0] unacked_next;

      hdr = hdr_data_t'(evt.hdr);
      now_t1 = now[T1_W-1:0];
      active = ctx.ctl.state == CONN_ACTIVE && hdr.src_conn == ctx.ctl.peer_conn;
      ordered = ctx.ctl.ordered;

    // Check pool entries against the packet
      ttt_match = cls.ttt_read && ttt.st.conn == evt.conn && ttt.st.psn == hdr.psn &&
        ttt.dyn.state != TTT_FREE && (ttt.st.op == OP_PULL) == cls.req_window;
      itt_pull_match = cls.itt_read && cls.itt_in_range && itt.st.conn == evt.conn &&
        itt.st.rsn == hdr.rsn && itt.st.op == OP_PULL && itt.dyn.state == ITT_SENT &&
        !itt.dyn.data_received;

    // Ordered delivery position
      is_next = hdr.rsn == ctx.rcv.next_dlv_rsn;
      above_tail = ctx.rcv.held.valid ? psn_lt(
        ctx.rcv.held_tail_rsn, hdr.rsn
    ) : !psn_lt(
        hdr.rsn, ctx.rcv.next_dlv_rsn
    );
      can_hold = ttt_level > params.ttt_order_reserve;
      deliver_now = is_next && !ctx.rcv.rnr_blocked;

    // RNR retry acceptance
      retry_ok = hdr.retry && ttt_match && ttt.dyn.state == TTT_NACKED &&
        ttt.dyn.nack_kind == NK_RNR && hdr.attempt == ttt.st.attempt + 1'b1;
      // A cleared block counts as blocked until the held-list walk names the next blocker
      retry_blocked = ordered && (!ctx.rcv.rnr_blocked || ttt.st.rsn != ctx.rcv.rnr_blocked_rsn);
      unblock = ordered && ctx.rcv.rnr_blocked && ttt.st.rsn == ctx.rcv.rnr_blocked_rsn;
      retry_again = hdr.retry && ttt_match && ttt.dyn.state == TTT_WITH_ULP &&
        hdr.attempt == ttt.st.attempt;

      begin
      act         = '0;
      act.ctx     = ctx;
      set_rcv     = 1'b0;
      set_ack     = 1'b0;
      set_req     = 1'b0;
      arrival     = 1'b0;
      owe_ack     = 1'b0;
      duplicate   = 1'b0;
      echo        = 1'b0;
      oow         = 1'b0;
      order_drop  = 1'b0;
      resync_seen = 1'b0;
      nack_unlink = 1'b0;
      list_unlink = 1'b0;
      take_entry  = 1'b0;
      hold        = 1'b0;
      entry_state = TTT_WITH_ULP;

      if (!active) begin
        act.cnt[CNT_RX_DROP_BAD_CONN] = 1'b1;
      end else begin
        case (evt.ptype)

          // Owe the NACK of the list head, or NONE_PENDING and an ACK, which replaces a lost
          // final ACK
          PT_NACK_QUERY: begin
            act.ctx.rcv.head_nack_owed    = ctx.rcv.nack.valid;
            act.ctx.rcv.none_pending_owed = !ctx.rcv.nack.valid;
            owe_ack                       = !ctx.rcv.nack.valid;
          end

          PT_PUSH, PT_PULL_REQ: begin
            echo = 1'b1;
            if (cls.over) begin
              oow = 1'b1;
            end else if (cls.below) begin
              duplicate = 1'b1;
            end else if (cls.received) begin
              if (retry_ok && retry_blocked) begin
                order_drop = 1'b1;
              end else if (retry_ok) begin
                // Deliver the retry again
                act.ttt_entry.valid              = 1'b1;
                act.ttt_entry.idx                = map_idx;
                act.ttt_entry.mask[TTT_G_DYN]    = 1'b1;
                act.ttt_entry.mask[TTT_G_STATIC] = 1'b1;
                act.ttt_entry.data               = ttt;
                act.ttt_entry.data.st.attempt    = hdr.attempt;
                act.ttt_entry.data.dyn.state     = TTT_WITH_ULP;
                act.ttt_entry.data.dyn.nack_sent = 1'b0;
                nack_unlink                      = 1'b1;
                act.dlv_valid                    = 1'b1;
                act.dlv.conn                     = evt.conn;
                act.dlv.op                       = ttt.st.op;
                act.dlv.rsn                      = ttt.st.rsn;
                act.dlv.psn                      = hdr.psn;
                act.dlv.length                   = len_t'(hdr.length);
                act.dlv.handle                   = hdr.handle;
                act.dlv.ttt_idx                  = map_idx;
                act.dlv.atag                     = ttt.st.atag;
                act.dlv.retry                    = 1'b1;
                act.ctx.rcv.retry_valid          = 1'b1;
                act.ctx.rcv.retry_psn            = hdr.psn;
                act.ctx.rcv.retry_attempt        = hdr.attempt;
                owe_ack                          = 1'b1;
              end else begin
                // A copy of the attempt last accepted renews the retry receipt
                duplicate = 1'b1;
                if (retry_again) begin
                  act.ctx.rcv.retry_valid   = 1'b1;
                  act.ctx.rcv.retry_psn     = hdr.psn;
                  act.ctx.rcv.retry_attempt = hdr.attempt;
                end
              end
            end else if (ordered && !deliver_now && !above_tail) begin
              order_drop = 1'b1;
            end else if (!ttt_alloc_valid || (ordered && !deliver_now && !can_hold)) begin
              act.cnt[CNT_RX_DROP_NO_TTT] = 1'b1;
              echo                        = 1'b0;
            end else begin
              take_entry = 1'b1;
              set_rcv    = !cls.req_window;
              set_req    = cls.req_window;
              arrival    = 1'b1;
              if (!ordered || deliver_now) begin
                // Deliver now
                entry_state   = TTT_WITH_ULP;
                act.dlv_valid = 1'b1;
                act.dlv.conn  = evt.conn;
                act.dlv.op    = evt.ptype == PT_PUSH ? OP_PUSH : OP_PULL;
                act.dlv.rsn   = hdr.rsn;
                act.dlv.psn   = hdr.psn;
                act.dlv.length = len_t'(hdr.length);
                act.dlv.handle = hdr.handle;
                act.dlv.ttt_idx = ttt_alloc_idx;
                act.dlv.atag  = atag;
                if (ordered) begin
                  act.ctx.rcv.next_dlv_rsn = ctx.rcv.next_dlv_rsn + 1'b1;
                  act.held_valid           = ctx.rcv.held.valid;
                end
              end else begin
                entry_state = TTT_HELD;
                hold        = 1'b1;
              end
            end
          end

          PT_PULL_DATA: begin
            echo = 1'b1;
            if (cls.over) begin
              oow = 1'b1;
            end else if (cls.below || cls.received) begin
              duplicate = 1'b1;
            end else begin
              set_rcv    = 1'b1;
              set_ack    = 1'b1;
              arrival    = 1'b1;
              act.fu_valid = itt_pull_match;
              act.cnt[CNT_RX_DUPLICATE] = !itt_pull_match;
              if (itt_pull_match) begin
                // Mark the pull answered
                act.itt_entry.valid = 1'b1;
                act.itt_entry.idx = pidx_t'(hdr.itt_idx);
                act.itt_entry.mask[ITT_G_DYN] = 1'b1;
                act.itt_entry.mask[ITT_G_STATIC] = 1'b1;
                act.itt_entry.data = itt;
                // Keep the request length beside the received one, which only a success reports
                act.itt_entry.data.dyn.received_length = len_t'(hdr.length);
                act.itt_entry.data.dyn.data_received = 1'b1;
                act.itt_entry.data.dyn.status = hdr.code != '0 ? ST_CIE : ST_SUCCESS;
                act.itt_entry.data.dyn.code = hdr.code;
                if (!ordered) begin
                  act.itt_entry.data.dyn.state = ITT_REPORTED;
                  act.cpl_valid                = 1'b1;
                  act.cpl.conn                 = evt.conn;
                  act.cpl.op                   = OP_PULL;
                  act.cpl.tag                  = itt.st.tag;
                  act.cpl.rsn                  = itt.st.rsn;
                  act.cpl.status               = act.itt_entry.data.dyn.status;
                  act.cpl.code                 = hdr.code;
                  act.cpl.length               = hdr.code != '0 ? itt.st.length :
                                                                  len_t'(hdr.length);
                end
              end
            end
          end

          PT_RESYNC: begin
            echo = 1'b1;
            if (cls.over) begin
              oow = 1'b1;
            end else if ((cls.below && !cls.req_window) ||
                         (cls.received && (cls.pull_resync || cls.acked))) begin
              duplicate = 1'b1;
            end else if (cls.pull_resync) begin
              // End the pull with retry exhausted
              resync_seen  = 1'b1;
              set_rcv      = 1'b1;
              set_ack      = 1'b1;
              arrival      = 1'b1;
              act.fu_valid = itt_pull_match;
              if (itt_pull_match) begin
                act.itt_entry.valid           = 1'b1;
                act.itt_entry.idx             = pidx_t'(hdr.itt_idx);
                act.itt_entry.mask[ITT_G_DYN] = 1'b1;
                act.itt_entry.data            = itt;
                act.itt_entry.data.dyn.state  = ITT_COMPLETE;
                act.itt_entry.data.dyn.status = ST_RETRY_EXHAUSTED;
              end
            end else if (cls.received || cls.below) begin
              // Close the request that is already here, on the request window also below the base
              if (ttt_match && (ttt.dyn.state == TTT_WITH_ULP || ttt.dyn.state == TTT_HELD ||
                                ttt.dyn.state == TTT_RNR_WAIT)) begin
                // A pull waiting for redelivery stays on its queue as CLOSED, because that queue
                // is singly linked
                resync_seen                   = 1'b1;
                set_ack                       = !cls.req_window;
                act.ttt_entry.valid           = 1'b1;
                act.ttt_entry.idx             = map_idx;
                act.ttt_entry.mask[TTT_G_DYN] = 1'b1;
                act.ttt_entry.data            = ttt;
                act.ttt_entry.data.dyn.state  = TTT_CLOSED;
                if (unblock && ttt.dyn.state == TTT_RNR_WAIT) begin
                  act.ctx.rcv.rnr_blocked = 1'b0;
                  act.held_valid          = 1'b1;
                end
              end else if (ttt_match && ttt.dyn.state == TTT_NACKED) begin
                resync_seen                   = 1'b1;
                set_ack                       = !cls.req_window;
                act.ttt_entry.valid           = 1'b1;
                act.ttt_entry.idx             = map_idx;
                act.ttt_entry.mask[TTT_G_DYN] = 1'b1;
                act.ttt_entry.data            = ttt;
                act.ttt_entry.data.dyn.state  = TTT_FREE;
                nack_unlink                   = 1'b1;
                list_unlink                   = 1'b1;
                act.ttt_free                  = 1'b1;
                act.ttt_free_idx              = map_idx;
                act.ctx.txn.ttt_count         = ctx.txn.ttt_count - 1'b1;
                if (unblock) begin
                  act.ctx.rcv.rnr_blocked = 1'b0;
                  act.held_valid          = 1'b1;
                end
              end else begin
                duplicate = 1'b1;
              end
            end else if (ordered && !deliver_now && !above_tail) begin
              order_drop = 1'b1;
            end else if (ordered && !deliver_now && !(can_hold && ttt_alloc_valid)) begin
              act.cnt[CNT_RX_DROP_NO_TTT] = 1'b1;
              echo                        = 1'b0;
            end else begin
              // Close a PSN never received, and skip or hold its RSN
              resync_seen = 1'b1;
              set_rcv     = !cls.req_window;
              set_ack     = !cls.req_window;
              set_req     = cls.req_window;
              arrival     = 1'b1;
              if (ordered && deliver_now) begin
                act.ctx.rcv.next_dlv_rsn = ctx.rcv.next_dlv_rsn + 1'b1;
                act.held_valid           = ctx.rcv.held.valid;
              end else if (ordered) begin
                take_entry  = 1'b1;
                hold        = 1'b1;
                entry_state = TTT_CLOSED;
              end
            end
          end

          default: ;
        endcase
      end

      // Take a TTT entry and append it to the TTT list
      if (take_entry) begin
        act.ttt_take                     = 1'b1;
        act.ttt_entry.valid              = 1'b1;
        act.ttt_entry.idx                = ttt_alloc_idx;
        act.ttt_entry.mask               = '1;
        act.ttt_entry.data.st.conn       = evt.conn;
        act.ttt_entry.data.st.op         = cls.req_window ? OP_PULL : OP_PUSH;
        act.ttt_entry.data.st.rsn        = hdr.rsn;
        act.ttt_entry.data.st.psn        = hdr.psn;
        act.ttt_entry.data.st.itt_idx    = pidx_t'(hdr.itt_idx);
        act.ttt_entry.data.st.length     = len_t'(hdr.length);
        act.ttt_entry.data.st.handle     = hdr.handle;
        act.ttt_entry.data.st.attempt    = hdr.attempt;
        act.ttt_entry.data.st.start_time = now_t1;
        act.ttt_entry.data.st.atag       = atag;
        act.ttt_entry.data.dyn.state     = entry_state;
        act.ttt_entry.data.list_prev     = ctx.txn.ttt_list.tail;
        act.map_write                    = 1'b1;
        act.map_req_window               = cls.req_window;
        act.map_psn                      = hdr.psn;
        act.map_idx                      = ttt_alloc_idx;
        act.ctx.txn.ttt_count            = ctx.txn.ttt_count + 1'b1;
        act.ctx.txn.ttt_list.tail        = ttt_alloc_idx;
        // The first entry of an empty connection starts the reclaim timer
        act.reclaim_arm                  = !ctx.txn.ttt_list.valid && !ctx.txn.itt_list.valid;
        act.reclaim_deadline             = evt.reclaim_deadline;
        act.ctx.txn.ttt_list.valid       = 1'b1;
        if (ctx.txn.ttt_list.valid) begin
          act.ttt_links[0].valid                 = 1'b1;
          act.ttt_links[0].idx                   = ctx.txn.ttt_list.tail;
          act.ttt_links[0].mask[TTT_G_LIST_NEXT] = 1'b1;
          act.ttt_links[0].link                  = ttt_alloc_idx;
        end else begin
          act.ctx.txn.ttt_list.head = ttt_alloc_idx;
        end
      end

      // Hold behind the missing RSN
      if (hold) begin
        act.ctx.rcv.held.tail     = ttt_alloc_idx;
        act.ctx.rcv.held.valid    = 1'b1;
        act.ctx.rcv.held_tail_rsn = hdr.rsn;
        if (ctx.rcv.held.valid) begin
          act.ttt_links[1].valid                 = 1'b1;
          act.ttt_links[1].idx                   = ctx.rcv.held.tail;
          act.ttt_links[1].mask[TTT_G_WORK_NEXT] = 1'b1;
          act.ttt_links[1].link                  = ttt_alloc_idx;
        end else begin
          act.ctx.rcv.held.head = ttt_alloc_idx;
        end
      end

      // Unlink a NACKED entry from the NACK list
      if (nack_unlink) begin
        if (ctx.rcv.nack.head == map_idx && ctx.rcv.nack.tail == map_idx) begin
          act.ctx.rcv.nack.valid = 1'b0;
        end else if (ctx.rcv.nack.head == map_idx) begin
          act.ctx.rcv.nack.head = ttt.nack_next;
        end else if (ctx.rcv.nack.tail == map_idx) begin
          act.ctx.rcv.nack.tail = ttt.nack_prev;
        end else begin
          act.ttt_links[0].valid                 = 1'b1;
          act.ttt_links[0].idx                   = ttt.nack_prev;
          act.ttt_links[0].mask[TTT_G_NACK_NEXT] = 1'b1;
          act.ttt_links[0].link                  = ttt.nack_next;
          act.ttt_links[1].valid                 = 1'b1;
          act.ttt_links[1].idx                   = ttt.nack_next;
          act.ttt_links[1].mask[TTT_G_NACK_PREV] = 1'b1;
          act.ttt_links[1].link                  = ttt.nack_prev;
        end
        if (ctx.rcv.nack_cursor_valid && ctx.rcv.nack_cursor == map_idx) begin
          act.ctx.rcv.nack_cursor       = ttt.nack_next;
          act.ctx.rcv.nack_cursor_valid = ctx.rcv.nack.tail != map_idx;
        end
      end

      // Unlink a freed entry from the TTT list
      if (list_unlink) begin
        if (ctx.txn.ttt_list.head == map_idx && ctx.txn.ttt_list.tail == map_idx) begin
          act.ctx.txn.ttt_list.valid = 1'b0;
        end else if (ctx.txn.ttt_list.head == map_idx) begin
          act.ctx.txn.ttt_list.head = ttt.list_next;
        end else if (ctx.txn.ttt_list.tail == map_idx) begin
          act.ctx.txn.ttt_list.tail = ttt.list_prev;
        end else begin
          act.ttt_links[2].valid                 = 1'b1;
          act.ttt_links[2].idx                   = ttt.list_prev;
          act.ttt_links[2].mask[TTT_G_LIST_NEXT] = 1'b1;
          act.ttt_links[2].link                  = ttt.list_next;
          act.ttt_links[3].valid                 = 1'b1;
          act.ttt_links[3].idx                   = ttt.list_next;
          act.ttt_links[3].mask[TTT_G_LIST_PREV] = 1'b1;
          act.ttt_links[3].link                  = ttt.list_prev;
        end
      end

      // Owe NACKs for packets that were not taken
      if (oow) begin
        act.ctx.rcv.oow_owed          = 1'b1;
        act.ctx.rcv.oow_psn           = hdr.psn;
        act.ctx.rcv.oow_req           = cls.req_window;
        act.cnt[CNT_RX_OUT_OF_WINDOW] = 1'b1;
      end
      if (order_drop) begin
        act.ctx.rcv.order_wait_owed = 1'b1;
        act.ctx.rcv.order_wait_psn = hdr.psn;
        act.ctx.rcv.order_wait_req = cls.req_window;
        act.ctx.rcv.order_wait_rsn = hdr.rsn;
        act.ctx.rcv.order_wait_itt = pidx_t'(hdr.itt_idx);
        act.ctx.rcv.order_wait_attempt = hdr.attempt;
        act.ctx.rcv.order_wait_code = code_t'(evt.ptype);
        act.cnt[CNT_RX_DROP_ORDER] = 1'b1;
      end
      if (duplicate) begin
        owe_ack                   = 1'b1;
        act.cnt[CNT_RX_DUPLICATE] = 1'b1;
      end

      act.cnt[CNT_RESYNC_RECEIVED] = active && evt.ptype == PT_RESYNC;

      // Report resyncs
      if (resync_seen) begin
        owe_ack        = 1'b1;
        act.errq_valid = 1'b1;
        act.errq.code  = EQ_RESYNC_RECEIVED;
        act.errq.conn  = evt.conn;
        act.errq.psn   = hdr.psn;
        act.errq.rsn   = hdr.rsn;
        act.errq.stamp = now_t1;
      end

      // Set the window bits
      if (set_rcv) act.ctx.rwin.rcv_bitmap[cls.rcv_offset] = 1'b1;
      if (set_ack) act.ctx.rwin.ack_bitmap[cls.ack_offset] = 1'b1;
      if (set_req) act.ctx.rwin.req_bitmap[cls.rcv_offset[RWIN_W-2:0]] = 1'b1;

      // Coalesce ACKs
      unacked_next = 9'(ctx.rcv.unacked) + 9'd1;
      if (arrival) begin
        act.ctx.rcv.unacked = unacked_next[8] ? 8'hff : unacked_next[7:0];
        if (!cls.in_order || unacked_next >= 9'(params.ack_count)) owe_ack = 1'b1;
      end
      if (owe_ack) act.ctx.rcv.ack_owed = 1'b1;
      if (arrival && !act.ctx.rcv.ack_owed && !ctx.rcv.ack_timer_armed) begin
        act.ctx.rcv.ack_timer_armed = 1'b1;
        act.arm_valid               = 1'b1;
        act.arm_kind                = TK_ACK;
        act.arm_deadline            = evt.ack_deadline;
      end

      // Echo the newest send time, or the first one after an ACK
      if (echo && !cls.over && ((ctx.rcv.unacked == '0 && !ctx.rcv.ack_owed) || !t1_before_eq(
              hdr.t1, ctx.rcv.echo_t1
          ))) begin
        act.ctx.rcv.echo_t1      = hdr.t1;
        act.ctx.rcv.echo_rx_time = evt.rx_time[T1_W-1:0];
      end


      // Wake the ACK list when something new is owed
      owed_before = ctx.rcv.ack_owed || ctx.rcv.oow_owed || ctx.rcv.order_wait_owed ||
          ctx.rcv.none_pending_owed || ctx.rcv.nack_cursor_valid;
      owed_after = act.ctx.rcv.ack_owed || act.ctx.rcv.oow_owed || act.ctx.rcv.order_wait_owed ||
          act.ctx.rcv.none_pending_owed || act.ctx.rcv.nack_cursor_valid;
      act.wake_valid = active && (oow || order_drop || evt.ptype == PT_NACK_QUERY ||
                                  (owed_after && !owed_before));
      act.wake_ack = 1'b1;

      if (active) begin
        act.mask[SEG_RCV]  = 1'b1;
        act.mask[SEG_RWIN] = set_rcv || set_ack || set_req;
        act.mask[SEG_TXN]  = act.ttt_take || list_unlink;
      end
    end

    return act;
  endfunction

endpackage
