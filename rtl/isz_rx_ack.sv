// Sender-side ACK and NACK processing

package isz_rx_ack;

  import isz_pkg::*;
  import isz_rx_pkg::*;

  // Decide an ACK or NACK
  function automatic rx_act_t decide(
      // The data header fields, deadlines and needs of the event belong to other stages
      // verilator lint_off UNUSEDSIGNAL
      input  isz_rx_pkg::rx_evt_t  evt,
      // The window position of the class is for data packets
      input  isz_rx_pkg::rx_cls_t  cls,
      // verilator lint_on UNUSEDSIGNAL
      input  isz_pkg::ctx_t ctx,
      // Stamps take the low 32 bits of the time
      // verilator lint_off UNUSEDSIGNAL
      input  isz_pkg::time_t       now,
      // verilator lint_on UNUSEDSIGNAL
      input  isz_pkg::itt_t        itt
  );
    rx_act_t act;

    // ACKs and NACKs read different fields of the one header beat
    // verilator lint_off UNUSEDSIGNAL
    hdr_ack_t         ack;
    hdr_data_t        nack;
    // verilator lint_on UNUSEDSIGNAL
    t1_t              now_t1;
    logic             active;
    logic             rcv_newer;
    logic             rcv_same;
    logic             ack_newer;
    logic             ack_same;
    logic             req_newer;
    logic             req_same;
    logic             rtt_newer;
    logic      [23:0] rtt_sample;
    logic      [23:0] srtt_step;
    logic      [15:0] acked;
    logic             itt_match;
    logic             ends;
    logic             sample_valid;
    logic      [16:0] stored_sum;
    logic      [15:0] stored_acked;
    psn_t             retry_offset;

      ack = hdr_ack_t'(evt.hdr);
      nack = hdr_data_t'(evt.hdr);
      now_t1 = now[T1_W-1:0];
      active = ctx.ctl.state == CONN_ACTIVE && ack.src_conn == ctx.ctl.peer_conn;

    // Compare the reported bases with the stored ones
      rcv_newer = !cls.rcv_delta[PSN_W-1] && cls.rcv_delta != '0;
      rcv_same = cls.rcv_delta == '0;
      ack_newer = !cls.ack_delta[PSN_W-1] && cls.ack_delta != '0;
      ack_same = cls.ack_delta == '0;
      req_newer = !cls.req_delta[PSN_W-1] && cls.req_delta != '0;
      req_same = cls.req_delta == '0;

    // Take an RTT sample only from a newer echo. A zero rack_t1 means no sample
    // yet, and the first echo is taken whatever its value, because half of all
    // T1 values lie before zero.
      rtt_newer = ctx.snd.rack_t1 == '0 || !t1_before_eq(ack.echo_t1, ctx.snd.rack_t1);
      rtt_sample = cls.rtt_sample[31] ? '0 :
        (cls.rtt_sample[31:24] != '0 ? 24'hff_ffff : cls.rtt_sample[23:0]);
      srtt_step = 24'(signed'(cls.srtt_delta) >>> 3);

      acked = rcv_newer ? (cls.rcv_delta[PSN_W-1:16] != '0 ? 16'hffff : cls.rcv_delta[15:0]) :
        '0;

    // Add to a sample already waiting for the retrigger
      stored_sum = 17'(ctx.cc.sample_acked) + 17'(acked);
      stored_acked = stored_sum[16] ? 16'hffff : stored_sum[15:0];

      retry_offset = ctx.peer.retry_psn - ack.ack_base;

    // A CIE NACK, or an RNR NACK of the last attempt, ends its push
      ends = nack.nack_kind == NK_CIE || nack.attempt == attempt_t'(RNR_RETRY_LIMIT);

    // The NACK names an ITT entry, its RSN and its attempt
      itt_match = cls.itt_read && cls.itt_in_range && itt.st.conn == evt.conn &&
        itt.st.rsn == nack.rsn && itt.st.op == OP_PUSH && itt.dyn.state == ITT_SENT &&
        itt.dyn.attempt == nack.attempt && itt.dyn.psn == nack.psn;

      begin
      act          = '0;
      act.ctx      = ctx;
      sample_valid = 1'b0;

      if (!active) begin
        act.cnt[CNT_RX_DROP_BAD_CONN] = 1'b1;
      end else if (evt.ptype == PT_NACK) begin
        act.cnt[CNT_NACK_RECEIVED] = 1'b1;
        act.fu_valid = 1'b1;
        case (nack.nack_kind)
          NK_RNR, NK_CIE: begin
            if (itt_match) begin
              // Queue the transaction at the tail, or a resync at the head while a retry waits
              // at the tail. The queue is served from its head, so behind a retry a resync would
              // wait for the retry's due time. Resyncs stay in NACK order unless a retry waits.
              act.itt_entry.valid           = 1'b1;
              act.itt_entry.idx             = pidx_t'(nack.itt_idx);
              act.itt_entry.mask[ITT_G_DYN] = 1'b1;
              act.itt_entry.data            = itt;
              act.ctx.txn.rnr_q.valid       = 1'b1;
              if (!ctx.txn.rnr_q.valid) begin
                act.ctx.txn.rnr_q.head      = pidx_t'(nack.itt_idx);
                act.ctx.txn.rnr_q.tail      = pidx_t'(nack.itt_idx);
                act.ctx.txn.rnr_tail_resync = ends;
              end else if (ends && !ctx.txn.rnr_tail_resync) begin
                act.ctx.txn.rnr_q.head           = pidx_t'(nack.itt_idx);
                act.itt_entry.mask[ITT_G_Q_NEXT] = 1'b1;
                act.itt_entry.data.q_next        = ctx.txn.rnr_q.head;
              end else begin
                act.ctx.txn.rnr_q.tail          = pidx_t'(nack.itt_idx);
                act.ctx.txn.rnr_tail_resync     = ends;
                act.itt_link.valid              = 1'b1;
                act.itt_link.idx                = ctx.txn.rnr_q.tail;
                act.itt_link.mask[ITT_G_Q_NEXT] = 1'b1;
                act.itt_link.link               = pidx_t'(nack.itt_idx);
              end

              // The peer answered, so the next timeout runs from the base value
              act.ctx.snd.rto_backoff = '0;

              // The NACK shows that this copy arrived, so report it like an acknowledged retry
              act.ctx.peer.retry_valid   = 1'b1;
              act.ctx.peer.retry_psn     = nack.psn;
              act.ctx.peer.retry_attempt = nack.attempt;

              // Carry the receipt to the walk, because the next one replaces it in the context
              act.fu_note.receipt.valid   = 1'b1;
              act.fu_note.receipt.psn     = nack.psn;
              act.fu_note.receipt.attempt = nack.attempt;

              if (!ends) begin
                act.itt_entry.data.dyn.state = ITT_RNR_WAIT;
                act.itt_entry.data.dyn.due   = cls.rnr_deadline[T1_W-1:0];
                // Arm only for an empty queue, because the queue is served from its head
                act.arm_valid                = !ctx.txn.rnr_q.valid;
                act.arm_kind                 = TK_RNR;
                act.arm_deadline             = cls.rnr_deadline;
                // Repeat the last ACK's sample, because a NACK echoes no send time
                sample_valid                 = ctx.cc.has_sample;
                act.sample.kind              = RUE_NACK;
                act.sample.t1                = ctx.cc.sample_t1;
                act.sample.rx_time           = ctx.cc.sample_rx_time;
                act.sample.residence         = ctx.cc.sample_residence;
              end else begin
                // CIE, or RNR on the last attempt, ends the push with a resync
                act.itt_entry.data.dyn.state  = ITT_RESYNC_WAIT;
                act.itt_entry.data.dyn.status = nack.nack_kind == NK_CIE ? ST_CIE :
                    ST_RETRY_EXHAUSTED;
                act.itt_entry.data.dyn.code   = nack.nack_kind == NK_CIE ? nack.code : '0;
                act.itt_entry.data.dyn.due    = now_t1;
                act.wake_valid                = 1'b1;
                act.ctx.snd.ended_hold        = 1'b1;
              end
            end
          end

          // Let loss recovery find the refused copy
          NK_ORDER_WAIT: begin
            act.fu_note.valid      = 1'b1;
            act.fu_note.req_window = nack.req_window;
            act.fu_note.psn        = nack.psn;
            act.fu_note.rsn        = nack.rsn;
            act.fu_note.itt_idx    = pidx_t'(nack.itt_idx);
            act.fu_note.attempt    = nack.attempt;
            act.fu_note.code       = nack.code;
          end

          default: ;
        endcase
        act.mask[SEG_TXN]  = itt_match;
        act.mask[SEG_PEER] = itt_match;
        act.mask[SEG_SND]  = itt_match;
      end else if (evt.ptype == PT_BACK || evt.ptype == PT_EACK) begin
        // Take the peer's newer window state
        if (rcv_newer) begin
          act.ctx.peer.rcv_base   = ack.rcv_base;
          act.ctx.peer.rcv_bitmap = evt.ext.rcv_bitmap;
        end else if (rcv_same) begin
          act.ctx.peer.rcv_bitmap = ctx.peer.rcv_bitmap | evt.ext.rcv_bitmap;
        end
        if (ack_newer) begin
          act.ctx.peer.ack_base   = ack.ack_base;
          act.ctx.peer.ack_bitmap = evt.ext.ack_bitmap;
        end else if (ack_same) begin
          act.ctx.peer.ack_bitmap = ctx.peer.ack_bitmap | evt.ext.ack_bitmap;
        end
        if (req_newer) begin
          act.ctx.peer.req_base   = ack.req_base;
          act.ctx.peer.req_bitmap = ack.req_bitmap;
        end else if (req_same) begin
          act.ctx.peer.req_bitmap = ctx.peer.req_bitmap | ack.req_bitmap;
        end
        if (ack.retry_valid) begin
          act.ctx.peer.retry_valid   = 1'b1;
          act.ctx.peer.retry_psn     = ack.retry_psn;
          act.ctx.peer.retry_attempt = ack.retry_attempt;

          // Carry the receipt to the walk, because the next one replaces it in the context
          act.fu_note.receipt.valid   = 1'b1;
          act.fu_note.receipt.psn     = ack.retry_psn;
          act.fu_note.receipt.attempt = ack.retry_attempt;
        end

        // Update RACK time and RTT
        if (rtt_newer) begin
          act.ctx.snd.rack_t1  = ack.echo_t1;
          act.ctx.snd.rack_rtt = rtt_sample;
          act.ctx.snd.srtt     = ctx.snd.srtt == '0 ? rtt_sample : ctx.snd.srtt + srtt_step;
        end

        // Drop a receipt once its PSN is acknowledged, so it never frees a copy a PSN wrap later
        if (!ack.retry_valid && ack_newer && retry_offset[PSN_W-1]) act.ctx.peer.retry_valid = 1'b0;

        // Start the lost-NACK wait when the acknowledged base moves or begins to trail
        if (ack_newer || ctx.peer.ack_base == ctx.peer.rcv_base) act.ctx.snd.last_ack_time = now_t1;

        // Reopen a blocked sender
        act.ctx.snd.tx_blocked    = 1'b0;
        act.wake_valid            = ctx.snd.tx_blocked;

        sample_valid              = 1'b1;
        act.sample.kind           = RUE_ACK;
        act.sample.acked          = acked;
        act.sample.t1             = ack.echo_t1;
        act.sample.rx_time        = evt.rx_time[T1_W-1:0];
        act.sample.residence      = ack.residence;
        act.fu_valid              = 1'b1;
        act.mask[SEG_PEER]        = 1'b1;
        act.mask[SEG_SND]         = 1'b1;
      end

      // Count the receipt until its walk has run
      if (act.fu_note.receipt.valid) act.ctx.snd.receipt_walks = ctx.snd.receipt_walks + 1'b1;

      // Send one rate event, or keep the sample for the retrigger
      if (sample_valid) begin
        act.mask[SEG_CC]            = 1'b1;
        act.ctx.cc.has_sample       = 1'b1;
        act.ctx.cc.sample_t1        = act.sample.t1;
        act.ctx.cc.sample_rx_time   = act.sample.rx_time;
        act.ctx.cc.sample_residence = act.sample.residence;
        if (ctx.cc.pending) begin
          act.ctx.cc.retrigger    = 1'b1;
          act.ctx.cc.sample_kind  = act.sample.kind;
          act.ctx.cc.sample_acked = ctx.cc.retrigger ? stored_acked : act.sample.acked;
        end else begin
          act.ctx.cc.pending = 1'b1;
          act.rue_valid      = 1'b1;
        end
      end

      act.wake_ack = 1'b0;
    end

    return act;
  endfunction

endpackage
