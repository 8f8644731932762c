Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below is a concrete case that
failed when worked through the plan. The plan was changed as stated, and the
interface specification gives the resulting rules. A later review of the
protocol rules added since then follows in the second table.

Review of the architecture
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Teardown or reclaim frees a TTT entry that the ULP still holds. The
       entry is reallocated to another connection, and the ULP's late answer
       acknowledges a PSN of the new owner.
     - High
     - Each delivery carries the TTT index and the entry's own allocation
       tag, which changes on each allocation of that entry. An answer whose
       tag differs is dropped and counted.
     - dv/unit/txn ``teardown_walk`` (unit level, late answers dropped by
       tag) and dv/unit/pool_tag (tag steps per entry). At the top level
       test_review ``test_teardown_stale_answer`` and dv/top/test_lossy.py
       ``test_teardown_armed`` (answers after a teardown in lossy traffic
       are dropped as stale, and the connection carries traffic again after
       a new set-up)
   * - 2
     - A resync overtakes the ULP's answer to the delayed original. The ULP
       then answers RNR, so the entry is NACKED with no initiator left to
       retry it. Ordered delivery stops and the entry leaks.
     - High
     - A resync for an entry still with the ULP marks it CLOSED, and the
       answer then frees it with no NACK and no effect on delivery order. A
       resync for a NACKED entry unlinks it from the doubly linked NACK
       list.
     - test_review ``test_resync_overtakes_answer`` (ordered and
       unordered). Planned: make model
   * - 3
     - A reset in mid-traffic leaves armed timers, wheel links and
       scheduler membership in RAM. After a new set-up a wake is ignored and
       a timer is never reached, so the transaction hangs.
     - High
     - An init sweep after reset clears every RAM that holds control state,
       and every port stays not ready until it ends.
     - dv/top/test_regs_reset.py ``test_reset_both_mid_traffic`` (both
       instances reset with transactions in flight and again during the
       init sweep) and ``test_reset_peer_mid_traffic`` (one instance reset,
       the peer's transactions end by retry exhaustion or reclaim). Both
       then set up the same connections and run traffic to completion with
       every pool full. A start from other random states
       (``test_regs_random_start``) is a known issue
   * - 4
     - Pull data is received and completed, every ACK for it is lost, and
       the target resyncs the PSN after the ITT entry was reused. The resync
       completes the new pull with retry exhausted.
     - High
     - A pull-data resync completes a pull only if its PSN was not yet
       received and its RSN matches the entry. Otherwise it is only
       acknowledged.
     - test_review ``test_pull_data_resync_after_reuse``
   * - 5
     - A paced connection waits in a calendar slot and then owes an ACK.
       The wake is ignored for up to 32.8 µs, the peer probes and cuts its
       rate, and both ends slow down in turn.
     - High
     - ACKs, NACKs and NACK queries have their own scheduler membership and
       list, and an ACK event leaves the data membership alone.
     - test_review ``test_paced_ack_delay``
   * - 6
     - A pull on an otherwise idle connection fails only on the descriptor
       reserve. The connection is dropped from the scheduler and nothing
       wakes it again.
     - High
     - Each class has a pool-wait list, and freed entries move its waiters
       back to the ready list.
     - test_review ``test_descriptor_pool_wait`` (known issue)
   * - 7
     - An unordered pull completes on arrival and its ITT entry is unlinked
       from the middle of the singly linked RSN list, or a queue append
       overwrites the only link. The list then runs into another
       connection's entries.
     - High
     - The ITT entry has separate RSN-list and queue links. An unordered
       pull completion only marks the entry, and the entry is freed when the
       completion walk reaches it at the head.
     - test_review ``test_unordered_mixed_completion``
   * - 8
     - An RNR retry is lost after its descriptor was freed by the received
       bit of the first copy. Nothing is armed, and the transaction waits
       for reclaim. An ordered retry dropped behind the held tail ends the
       same way.
     - High
     - A retry or resync counts as delivered only when acknowledged, or
       when a new NACK names it. The retransmit timer is armed for the
       lost-NACK timeout while the peer's acknowledged base trails its
       received base.
     - test_review ``test_rnr_retry_lost``, dv/top/test_lossy.py
       ``test_rnr_nack_lost_twice``
   * - 9
     - The window-change path through the rate-update engine and the
       context store, behind the two walks of the same ACK, takes 43 to 53
       cycles against the 40-cycle target.
     - High
     - The engine writes the scheduler's rate table directly, and the two
       walks run under one acquire. The budget is 37 cycles for the
       congestion window and 30 for the window.
     - dv/top/test_targets.py ``test_ack_to_decision`` and
       ``test_ack_to_decision_quiet``, both known issues (the target is
       missed, see the README)
   * - 10
     - Slot rounding and a 30 ns pipeline leave 2 ns for a second connection
       in the same calendar slot, so about 7 % of packets leave more than
       64 ns late at 90 Mpps.
     - High
     - Each slot is spliced 40 ns early, and paced headers wait in a
       16-entry release buffer until their pacing time.
     - dv/top/test_targets.py ``test_pacing``, a known issue (50.2 %
       within 64 ns), and test_review ``test_paced_ack_delay``
   * - 11
     - Level 0 of the timer wheel spans one level-1 slot, so a level-1 slot
       holding 675 reclaim timers cascades just in time and delays due
       timers by about 3.4 µs.
     - High
     - Level 0 has 512 slots. Cascades run in the background during the
       8.192 µs before their range, and the timer links and state are in
       separate RAMs for one step per cycle. The fire walk reads its own
       copies of the links and state, so it runs in parallel with the
       cascade.
     - dv/unit/timer_wheel ``wheel_load_limit``, 8,192 armed with two
       adjacent level-1 slots of 2,816 timers at 12 per 32 ns slot (worst
       lateness 79 ns)
   * - 12
     - A context is at least 1,206 bits, and 32 cache lines in flops need
       about 90,000 cells, which does not fit the layout at 256 connections.
     - High
     - The context is budgeted at about 1,300 bits, and cache line data is
       held in register-file macros by segment, with only tags and control
       state in flops.
     - make synth of the context store at 256 connections: 71,105 standard
       cells and 561 macros with every view whole, over the 60,000 budget,
       and 58,304 cells and 458 macros with the narrow views of the unit
       test. make pnr has not laid out the store
   * - 13
     - The TTT entry needs about 192 bits and the ITT entry about 176 bits,
       not the 128 assumed, and the ITT entry lacked its second link.
     - Medium
     - The pool sizes, SRAM budget and ITT links were corrected.
     - make synth memory report of the 256-connection transport

Review of the protocol additions
--------------------------------

Each case below was worked through the rules as they stood and held, so each
needed a fix.

.. list-table::
   :header-rows: 1
   :widths: 4 32 6 8 30 20

   * - No.
     - Failing case
     - Held
     - Severity
     - Fix
     - Covered by
   * - 1
     - A late duplicate of an RNR NACK reaches the initiator after the
       retry was sent. It is taken as a new RNR and frees or requeues an ITT
       entry that is still on the RNR queue.
     - Yes
     - High
     - Every push copy carries an attempt number that the RNR NACK echoes.
       The initiator ignores a NACK for any attempt but the current one, and
       the target accepts a retry only for the NACKed attempt plus one.
     - dv/top/test_lossy.py ``test_rnr_nack_duplicate`` and
       ``test_rnr_attempt_wrap``. Planned: make model
   * - 2
     - A retry or resync arrives for a PSN already received, and the target
       has no way to find its TTT entry short of searching a RAM.
     - Yes
     - High
     - The target keeps a PSN map in SRAM from connection, window and PSN
       to TTT index, written at allocation (about 4.3 Mbit at 2,048
       connections).
     - dv/unit/rx_proc ``rx_resync_and_retry`` (lookup through the map).
       Planned: make synth memory report
   * - 3
     - The ULP posts pulls faster than the full request window drains. The
       queued pulls take every ITT entry and the request stream stalls
       pushes.
     - Yes
     - High
     - The ITT pool keeps a reserve for pushes. The ULP holds pull credits
       and gets one back for each pull entry freed.
     - dv/top/test_lossy.py ``test_pull_flood_push_progress``
   * - 4
     - The target accepts an RNR retry but its ULP is slow to answer. The
       retry is not acknowledged, so the initiator resends it to the limit
       and reports retry exhausted for a request the target is processing.
     - Yes
     - High
     - The target reports each accepted retry in its next ACK, which frees
       the retry's descriptor. Later losses are covered by the NACK query,
       which is answered with ``NK_NONE_PENDING`` while no NACK is pending.
     - test_review ``test_slow_ulp_rnr_retry`` (known issue, no NACK query
       while the ULP holds the retry) and dv/top/test_lossy.py
       ``test_slow_ulp_queries`` (known issue, no NACK query on an ordered
       connection)
   * - 5
     - On an ordered connection a packet lost behind an RNR'd request is
       resent, dropped behind the held tail on every copy, and runs out of
       retries before the RNR clears.
     - Yes
     - High
     - The refused copy is answered with an order-wait NACK, which resets
       its retransmit count and delays the next resend without a rate cut.
       A refused resync is handled the same way.
     - test_review ``test_ordered_loss_behind_rnr``, and dv/top/test_hazard.py
       ``test_order_wait_pull_hold`` (a pull request swapped by the network
       is refused and resent ``rto_min_ns`` after its NACK)

Review of the landed RTL
------------------------

These cases were found in the RTL after the first top-level runs. Each is
fixed in the RTL and covered by a test, except where the last column says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Every packet of a connection is dropped one way. Its resync reaches
       the retransmit limit, the connection goes to ERROR, and its
       transactions, descriptors, ITT and TTT entries and timers are never
       returned, because no reclaim walk starts.
     - High
     - Loss recovery sets RECLAIMING and sends a reclaim request to the
       walk, which bumps the generation, writes ``EQ_RECLAIMED``, completes
       the open transactions with ``ST_RECLAIMED`` and frees the rest.
     - test_reclaim ``test_retransmit_limit_reclaim``, dv/unit/loss
       ``loss_retry_limit``, dv/top/test_lossy.py ``test_retransmit_limit``
   * - 2
     - The initiator of a connection is torn down or reset while its peer
       holds TTT entries (with the ULP, NACKED, holding pull data). The
       target never arms its reclaim timer, so the entries stay for ever.
     - High
     - The receive processor arms ``TK_RECLAIM`` for the first TTT entry of
       an empty connection, as the request path does for the first ITT
       entry.
     - test_reclaim ``test_target_reclaim``, dv/unit/rx_proc
       ``rx_unordered_push``
   * - 3
     - An ordered connection has more than 8 entries on its NACK and RNR
       lists. The held-list walk reads up to 16 of them, and then up to 8
       held entries, under one lock, past the context store's bound of 8.
     - Medium
     - The walk stops after 8 reads, releases the lock and resumes before
       any other held-list walk, keeping its place and what it found.
     - dv/unit/txn ``held_walk_long_lists``
   * - 4
     - A push is answered RNR eight times. The 3-bit attempt number wraps,
       so a late NACK of attempt n matches attempt n + 8 and starts a retry
       the target refuses.
     - Medium
     - A push is retried at most 7 times after RNR. An RNR NACK of attempt
       7 completes it with ``ST_RETRY_EXHAUSTED`` and a resync, so an
       attempt number never repeats.
     - test_reclaim ``test_rnr_retry_limit``, dv/top/test_lossy.py
       ``test_rnr_attempt_wrap``
   * - 5
     - A push completes in error and its resync is sent, but the error queue
       never gets the ``EQ_RESYNC_SENT`` entry that software relies on.
     - Medium
     - The scheduler writes the entry on the first send of each resync,
       through a fourth error-queue source.
     - dv/top/test_regs_reset.py ``test_error_queue_order``, dv/unit/tx_sched
   * - 6
     - Back-to-back headers to one connection exhaust the receive
       processor's held slots, so resyncs, ACKs and NACKs are dropped as
       ``RX_DROP_NO_SLOT``, which the specification does not allow.
     - High
     - Resyncs, ACKs and NACKs wait with ``rx_tready`` low instead of being
       dropped, and pull data and resyncs reserve their follow-up place.
     - dv/top/test_lossy.py ``test_receive_bursts``, dv/unit/rx_proc
       ``rx_back_to_back``
   * - 7
     - Pool reads in the receive processor issue only into an empty next
       stage, so pull data and NACKs run at half rate.
     - Medium
     - Stage B has a spare place, so stage A moves on a registered room, and
       the receive processor has its own ITT write port.
     - dv/unit/rx_proc ``test_rx_proc_rate`` (64 pull data in 64 cycles)
   * - 8
     - More than about 2,000 timers in one level-1 slot fire late, and the
       wheel's file is over 900 lines.
     - Medium
     - The wheel is split into update, cascade and fire-walk modules, and
       the fire walk reads its own copies of the links and state. The
       specification states the sustained load (12 per 32 ns slot and
       2,816 per level-1 slot).
     - dv/unit/timer_wheel ``wheel_load_limit``
   * - 9
     - A delivery reaches the ULP with the TTT index and the low byte of a
       global allocation count. With the pool reused in freed order, an
       entry comes round after exactly 1,024 allocations with the same tag,
       so a stale answer is applied to the new owner.
     - High
     - Each TTT entry keeps its own tag in a RAM beside the free list, and
       the tag steps on every allocation of that entry.
     - test_review ``test_teardown_stale_answer``, dv/unit/pool_tag
   * - 10
     - Most RTL files switch off ``UNUSEDSIGNAL`` for whole ports, because
       whole contexts pass where a few fields are used.
     - Low
     - The ports carry views, and each client's context buses take its
       view type. Every waiver left names its signal and the reason, for
       example a whole-context port of the configuration client, whose view
       is the whole context.
     - make lint (Verilator ``-Wall`` on every shipped build)

Review of the area change
-------------------------

After the first synthesis the plan was changed so that client pipelines may
hold four locks, ports carry views of the context, and line and release data
sit in register-file macros. The changed plan was reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two receive events for one connection in consecutive cycles. The
       first release waits for a write port, the waiter is granted from the
       line macros without it, and a received bit is lost. The same waiting
       write can land on a victim's new owner.
     - Critical
     - A release is done only when its data is in the line macros. Until
       then the line stays locked and cannot be a victim. Fills write the
       clean copy and releases the dirty copy, so a release never waits for
       a fill. The configuration port writes the dirty copy from its bus,
       and the other ports' releases wait in their own buffers, so six
       releases a cycle into one slice lose nothing. A line has one release
       outstanding at most, so writes to it land in order.
     - dv/unit/ctx_store ``release_meets_fill``, ``burst_release`` (three
       ports releasing into one slice in each of four cycles running) and
       ``views_back_to_back``, make model (context-store model with parked
       releases, a direct port and views). At the top level dv/top/test_hazard.py
       ``test_receive_receive`` and ``test_ordered_receive_receive`` (two
       pushes reach one connection up to 8 cycles apart, in either order)
       and the tests of the other pairs of context ports. Victims are
       exercised over all 2,048 connections by ``test_cache_thrash``,
       ``test_cache_thrash_random`` and ``test_cache_thrash_no_probe``. The
       256-connection run of ``test_cache_thrash_no_probe`` is a known
       issue (a pull request refused for order waits 1 ms for its resend)
   * - 2
     - The transmit port requests a connection held by a walk, then the
       connection an ACK just woke. With grants in port order the woken one
       waits, and the window chain takes 45 to 53 cycles.
     - High
     - Grants to the transmit port keep its request order per connection
       only. An acquire whose line is held or still filling drops out of the
       port's offer, a younger acquire of another connection is granted
       first, and the grant carries the lock slot (``gnt_slot``), by which
       ``isz_tx_decide`` finds its event. The decide stages then follow the
       grant order. The other ports keep their request order, because their
       pipelines match grants by it. The rate port acquires a result 6 cycles
       after it arrives, so the transmit acquire that the same result wakes
       is admitted first.
     - dv/unit/ctx_store ``grant_passes_held`` (the transmit port asks for a
       held connection, a free one, the held one and the free one again, and
       both free grants come first, in 5 cycles), the ``conns64_all_pass``
       build of every case with passing on all six ports, the store's order
       assertions, and make model (the context-store model with a passing
       port). At the top level dv/top/test_targets.py
       ``test_ack_to_decision`` and ``test_ack_to_decision_quiet``, both
       known issues. With one other pair busy the window case now takes 23
       to 116 cycles (33 to 171 before), because the receive port still
       grants in its request order and an ACK's acquire waits behind that
       port's acquire of a busy connection. The receive processor takes its
       grants in request order, so passing is not turned on for it
   * - 3
     - Four ACKs on consecutive cycles each free 8 descriptors, and the walks
       hold their locks about 30 cycles, past the 8-cycle bound.
     - High
     - A walk reserves its free-list and pool RAM steps before it acquires,
       and does fewer and re-queues when it gets fewer. Not built yet.
     - dv/top/test_lossy.py ``test_ack_base_jump`` runs ACKs that move the
       base by up to 26 PSNs. dv/top/test_findings.py
       ``test_back_to_back_acks_to_decision`` takes four such ACKs on
       consecutive cycles and is a known issue (up to 69 cycles to the next
       push). The hold-bound assertion is not written
   * - 4
     - The scheduler's rate table keeps the old generation across teardown
       and set-up, so a rate result of the old connection is written into
       the new one.
     - Medium
     - Each rate-table entry keeps the generation of the result that wrote
       it, and the transmit decision uses the entry only while that
       generation equals the context's, which set-up and teardown bump.
     - dv/top/test_lossy.py ``test_teardown_armed`` (teardown just after an
       ACK, then set-up and traffic on the same connection)

Review of the calendar lift and the ending-NACK hold
----------------------------------------------------

The scheduler's calendar was changed so that a set-up lifts its connection
out of the calendar, and the receive and transmit paths were changed so that
a CIE NACK, or an RNR NACK of attempt 7, holds back every copy of its push
from the moment it is taken. Both changes were reviewed in the same way
before they landed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A connection is set up three times within one calendar horizon, and
       each set-up finds it waiting in a slot, so both of its calendar
       copies are stale when it is paced again.
     - Medium
     - A third copy would only move the limit, so the insert takes the later
       stale copy out of its slot chain and is placed with it. A RAM of
       previous nodes lets the calendar unlink it in three cycles. An insert
       that finds a stale copy already in the due list is marked pending and
       leaves with that copy, which is drained before its own slot.
     - dv/unit/tx_sched ``both_copies_stale`` (six set-ups, handed 92 ns
       before its pacing time), ``take_back_edges``, ``random_setups`` and
       the scheduler's ``setup_lift`` case, and dv/top/test_acks_pacing.py
       ``test_pacing_third_setup_on_time``
   * - 2
     - A slot moves to the due list 128 ns before it starts, and a busy due
       list drains one node a cycle behind inserts, so a connection could
       be handed more than 128 ns ahead of its pacing time and wait in the
       calendar again, or be handed late.
     - Medium
     - None needed. A slot is moved exactly 128 ns ahead, so no connection
       is handed further ahead than the rule that sends it back to the
       calendar, and the release buffer holds each header to its time.
     - dv/unit/tx_sched ``crowded_drain`` (160 connections due in two slots
       with inserts in every other cycle, handed 119 ns before to 248 ns
       after their pacing time) and ``random_setups``. At the top level
       ``test_pacing`` finds no packet early
   * - 3
     - A set-up reaches the calendar in the cycle that an insert or a drain
       of the same connection holds the place RAM, and the one-cycle set-up
       notice is lost.
     - Low
     - The notice waits in a register and takes the place RAM ahead of
       every other operation in the next cycle.
     - dv/unit/tx_sched ``setup_meets_insert`` and ``setup_meets_drain``
   * - 4
     - An insert decided before a teardown still waits in the data
       membership's output queue when the new set-up lifts the connection,
       is placed after the lift and keeps the old pacing time.
     - Medium
     - Every insert carries the generation it was decided under, and the
       calendar hands back at once an insert older than the last set-up.
       The first insert of the new incarnation can be handed back once more,
       which costs one decision.
     - dv/unit/tx_sched ``insert_behind_setup`` and ``random_setups``. No
       top-level case reaches it
   * - 5
     - The table of ending NACKs is read only when a header is built, so a
       paced resend built before the NACK waits in the release buffer and
       leaves at its pacing time, long after the NACK.
     - Medium
     - None in the RTL, because the release buffer holds no context. The
       specification (Acknowledgements) states that a header already built
       can still leave, and for a paced copy at its pacing time.
     - dv/top/test_sender_recovery.py ``test_cie_nack_paced_resend``, a
       known issue, because it allows 8 cycles
   * - 6
     - A table entry outlives its push, whose ITT entry is taken by a new
       push, and keeps back a copy of the new push.
     - Medium
     - The table keeps the RSN of the ended push and the build stage
       compares it. A NACK of an older attempt of the same push can still
       keep a copy back until the next timeout.
     - dv/top/test_sender_recovery.py ``test_cie_nack_stale`` and the
       dv/unit/tx_sched ending-NACK cases
   * - 7
     - The receipt count of a connection is raised by a NACK whose walk is
       dropped or outlives the connection, so its resends stay held and the
       descriptors of its ended pushes are never freed.
     - High
     - The last walk of a chain lowers the count, a walk on a connection
       that is no longer ACTIVE leaves it alone, and teardown and reclaim
       clear it. A walk queued before a teardown and loaded after the next
       set-up still takes one off the new connection's count, which is
       listed in the README.
     - dv/unit/loss ``loss_receipt_count`` and
       ``loss_receipt_walk_last_step``, the dv/unit/txn teardown and
       reclaim cases, and dv/top/test_sender_recovery.py
       ``test_cie_nacks_then_teardown`` (descriptor level after 32 CIE NACKs)
   * - 8
     - A receipt walk that stops at a kept copy lifts the hold without
       scanning the rest, so a tail-loss probe or a later timeout resends a
       copy of the ended push.
     - High
     - A walk that stops at a kept copy queues itself again, and the build
       stage also keeps back a copy that the latest retry receipt answers.
       A copy past the first eight entries of the retransmit list is kept
       back by its ITT entry when it reaches the head.
     - dv/unit/loss ``loss_receipt_walk_last_step`` and
       dv/top/test_sender_recovery.py ``test_cie_nack_before_probe``
   * - 9
     - A copy kept back is counted as a resend, so a push that a CIE NACK
       ends near the retransmit limit can reach that limit early.
     - High
     - A keep-back takes the resend count back by one, and a matching RNR
       or CIE NACK resets the backoff of the retransmit timeout.
     - dv/top/test_sender_recovery.py ``test_cie_nack_retx_limit`` and
       ``test_cie_nack_retx_limit_7``, dv/unit/tx_sched ``ending_nacks``
       and dv/unit/rx_proc ``rx_resync_order``

Review of the release-buffer order, the calendar take-back and the NACK mends
-----------------------------------------------------------------------------

The calendar was changed to take a stale copy back out of its slot chain
when both copies of a connection are stale. The release buffer now holds a
header behind an earlier header of its connection that still waits, gives
it that header's departure plus the interval as its T1 on the wire, and
keeps a departure that loses the rate table's write port. An RNR NACK of a
first copy no longer reserves a follow-up place, and its receipt is dropped
when it finds no free place and no waiting follow-up to merge into. A walk
that stops short of a send-order tail that the peer reports by a base alone
sweeps to that tail, and a resend or probe of a push is kept back unless the
push's ITT entry still waits for that copy. The reviewers had the Interface
specification and the Microarchitecture, with the changes to it that were
not yet merged, and worked cases through them without the RTL. Only the
cases that failed are listed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 10
     - A connection is paced at 2,020 ns (``CMD_CWND`` half a packet, no
       additive increase, the peer acknowledging each push 1,010 ns after
       its T1) with the reorder window at its reset value of 4,000 ns. The
       ULP requests eight pushes, and ``tx_tready`` is held low for
       8,000 ns from 60 ns before the pacing time of push 2. Push 3 waits
       for the stream and leaves about 5,900 ns late. Push 4 is decided
       while push 3 waits, and every later push is decided while the one
       before it waits, so each descriptor keeps a T1 about 5,900 ns before
       the T1 that its packet carries. From push 5 on, the descriptor T1 is
       earlier than the T1 that the peer echoes for the push before it.
       The walk of that ACK therefore takes the push as sent before the
       acknowledged one and finds it lost by RACK about 900 ns before its
       header leaves the release buffer, and it is resent. The later
       pushes fare the same while the connection stays busy, against Loss
       recovery, which finds a packet lost only when a packet sent after
       it is reported received. A stall that outlasts a pacing time by more
       than the interval plus the larger of the interval and the reorder
       window is enough. The README lists the early descriptor T1 but not
       this result.
     - Medium
     - Open. The descriptor would need a write of the new T1 when the
       release buffer rewrites it, which no port carries yet. Listed in the
       README.
     - dv/top/test_acks_pacing.py ``test_paced_no_resend_after_long_stall``,
       a known issue
   * - 11
     - 32 connections each send 8 pushes, and the peer's ACKs for them are
       lost. The peer's RNR NACKs of the 256 first copies (attempt 0,
       delay 1 ms) then arrive back to back. Once the follow-up queue is
       full, a NACK whose connection already has a queued follow-up with a
       note can neither take a place nor merge, so its receipt is dropped,
       and the next NACK of the connection replaces the receipt in PEER
       before any walk has read it. Only the last receipt of each
       connection and the queued ones free their descriptors. Every other
       first copy stays allocated until the retry's ACK about 1 ms later.
       In the meantime each retransmit timeout of the copy moves it to the
       retransmit list, where it is kept back. Acknowledgements states
       that every receipt frees the copy it names, however many receipts
       arrive before that copy is reached. The dropped receipt relies on a
       later ACK that reports the received bit, and no ACK follows a NACK
       when the arrivals were already acknowledged by an ACK that was lost.
     - Medium
     - Open. Listed in the README.
     - dv/top/test_desc_frees.py ``test_rnr_nacks_of_many_first_copies``,
       a known issue
   * - 12
     - A connection is paced at about 10 µs (``CMD_CWND`` half a packet,
       the peer acknowledging 5,000 ns after T1). ``tx_tready`` is held low
       from 60 ns before the pacing time of push 2 until push 4 has been
       decided and held behind push 3, so push 4 waits in the release
       buffer for one interval after push 3 leaves.
       Right after push 3 leaves, the connection is torn down, set up again
       once it reads IDLE, and the ULP requests a push. The decision looks
       up the connection in the release buffer by its number alone, finds
       the old push 4, and the new push enters behind it. It leaves only
       after push 4, up to one interval after it was built less the time
       that the teardown and set-up took, although a connection
       is not paced until its first rate result after set-up (Sending) and
       set-up clears all other state of the connection (Connections). The
       release buffer already tells generations apart for the last
       departure, but not for the order of its entries.
     - Medium
     - The release buffer keeps the generation of each entry, and both
       the lookup and the chaining of a new header compare it, so the
       first push of the new set-up leaves at once. The old header still
       leaves at its pacing time after the set-up, which is listed in the
       README.
     - dv/unit/tx_sched ``new_generation``, and
       dv/top/test_acks_pacing.py ``test_pacing_setup_behind_old_release``,
       a known issue for the old header
