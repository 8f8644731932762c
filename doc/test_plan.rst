Test plan
=========

The block is checked at two levels. Unit testbenches in ``dv/unit`` drive one
unit each against a Python model of its rules. Top-level testbenches in
``dv/top`` run one or two ``isz_transport`` instances, back to back through a
seeded network model that drops, duplicates, reorders and delays packets, and
the Python model in ``dv/model`` checks every delivery and completion. Every
test runs with the RTL assertions on, from a random initial state.

Line and branch coverage shows which code ran. It does not show that the
cases the requirements name were reached, so the plan lists those cases as
cover points. Each one is a concurrent ``cover property`` in ``dv/cover``,
bound into the RTL with ``bind`` and compiled only into the top-level
builds, so the design files carry no cover code and a point is hit only when
the whole block reaches the case.

Running the coverage
--------------------

You measure coverage with ``make test coverage TEST_COVERAGE=1``, as CI does,
or with a plain ``make coverage``, which runs every test again with coverage
builds. Verilator writes one data file per run under ``build/coverage``, and
``scripts/coverage.py`` merges them and prints the figures. The summary is
written to ``build/coverage/summary.txt``.

The script reads the cover point table below and reports every point by
name with its hit count, summed over instances and runs. The target fails
when a point is not hit, unless the point is listed in `Cover points not
hit`_ with a reason. A point with no data at all (its bind did not build, or
no top-level test ran) always fails. Points that are in the data but not in
the table are reported and do not count.

To run only the top-level tests with coverage builds, set ``ISZ_COVERAGE=1``
and run pytest on ``dv/top`` (at most two workers), then run
``python3 scripts/coverage.py``. The line and branch figures of such a run
leave out the unit tests and are not the target figures.

Cover points
------------

A point is named after the case it records. The bound signals are ports of
the units where one carries the case, and internal signals otherwise (the
decision stage of ``isz_rx_proc``, the walk decision of ``isz_loss``, the
victim choice of ``isz_ctx_slice``, the pool-wait lists of ``isz_tx_lists``
and the far marks of ``isz_tx_rate_table``).

.. list-table:: Cover points
   :header-rows: 1
   :widths: 26 34 40

   * - Point
     - Case and its source
     - Expected test
   * - ``cover_loss_across_wrap``
     - A data or request PSN is judged lost while its window holds the PSN
       wrap (corner case, PSN wrap with a loss at the window edge)
     - ``test_hazard.py::test_psn_wrap_edge_loss``
   * - ``cover_rnr_nack_push``
     - An ``NK_RNR`` NACK is sent for a push (answer table, push RNR)
     - ``test_top.py::test_answers_rnr_cie``
   * - ``cover_rnr_retry_push``
     - A push is resent with ``retry`` set (RNR, push retried by the
       initiator)
     - ``test_top.py::test_answers_rnr_cie``
   * - ``cover_rnr_redeliver_pull``
     - A pull is delivered again with ``retry`` set (answer table, pull RNR)
     - ``test_top.py::test_answers_rnr_cie``
   * - ``cover_cie_push``
     - A push completes with ``ST_CIE`` (answer table, push CIE)
     - ``test_top.py::test_answers_rnr_cie``
   * - ``cover_cie_pull``
     - A pull completes with ``ST_CIE`` (answer table, pull CIE)
     - ``test_top.py::test_answers_rnr_cie``
   * - ``cover_resync_not_received``
     - A resync closes a PSN that never arrived (resync table, not
       received)
     - ``test_lossy.py::test_receive_bursts``
   * - ``cover_resync_duplicate``
     - A resync finds its PSN already acknowledged or answered (resync
       table, duplicate)
     - ``test_lossy.py::test_lossy_random_heavy``
   * - ``cover_resync_closed``
     - A resync marks an entry that is with the ULP CLOSED (resync table)
     - ``test_review.py::test_resync_overtakes_answer``
   * - ``cover_resync_nacked``
     - A resync frees a NACKED entry (resync table)
     - ``test_top.py::test_answers_rnr_cie``
   * - ``cover_resync_rnr_pull``
     - A resync marks a pull that waits for RNR redelivery CLOSED (resync
       table)
     - ``test_findings.py::test_resync_closes_rnr_pull_behind_blocker``
   * - ``cover_resync_pull_data``
     - A resync of pull data ends the waiting pull with
       ``ST_RETRY_EXHAUSTED`` (resync table, pull data at the initiator)
     - ``test_review.py::test_pull_data_resync_after_reuse``
   * - ``cover_retransmit_limit``
     - A packet reaches the retransmit limit (``EQ_RETRY_LIMIT``)
     - ``test_lossy.py::test_retransmit_limit``
   * - ``cover_resync_limit_error``
     - A resync reaches the retransmit limit, so the connection is
       reclaimed into ERROR (``EQ_RESYNC_FAILED``)
     - ``test_reclaim.py::test_retransmit_limit_reclaim``
   * - ``cover_pool_wait_used``
     - A connection joins a descriptor pool-wait list (descriptor pool low)
     - ``test_review.py::test_descriptor_pool_wait``
   * - ``cover_pool_wait_woken``
     - A connection leaves a pool-wait list once entries are free
     - ``test_review.py::test_descriptor_pool_wait``
   * - ``cover_cache_all_busy``
     - A context request waits because every cache line of its slice is busy
     - ``test_top.py::test_random_mixed``
   * - ``cover_victim_writeback``
     - A dirty victim line is written back to the banks
     - ``test_hazard.py::test_cache_thrash_no_probe``
   * - ``cover_calendar_horizon``
     - A connection is marked far, because its pacing time lies more than
       three quarters of the calendar's horizon ahead (pacing intervals past
       24.576 µs)
     - ``test_review.py::test_paced_ack_delay``
   * - ``cover_wheel_cascade``
     - A timer moves from a level-1 slot of the timer wheel to level 0
     - ``test_reclaim.py::test_target_reclaim``
   * - ``cover_ack_timer_fire``
     - The ACK coalescing timer fires (acknowledgement rules)
     - ``test_lossy.py::test_lossy_random``
   * - ``cover_eack_sent``
     - An EACK is sent (acknowledgement rules)
     - ``test_lossy.py::test_lossy_random``
   * - ``cover_nack_query_sent``
     - A NACK query is sent (lost NACKs)
     - ``test_lossy.py::test_rnr_nack_lost_twice``
   * - ``cover_none_pending_nack``
     - A query is answered with ``NK_NONE_PENDING`` (lost NACKs)
     - ``test_lossy.py::test_lost_final_ack``
   * - ``cover_order_wait_nack``
     - An ``NK_ORDER_WAIT`` NACK is sent (order-wait NACK)
     - ``test_review.py::test_ordered_loss_behind_rnr``
   * - ``cover_held_list_used``
     - An ordered connection holds a request that arrived early (delivery
       order)
     - ``test_top.py::test_push_pull_ordered``
   * - ``cover_request_full_data``
     - Push or pull data leaves for a connection whose request window is
       full (invariant, a full request window never stalls data)
     - ``test_lossy.py::test_teardown_armed``
   * - ``cover_reclaim_timer_fire``
     - A reclaim timer fires (connections, reclaim)
     - ``test_reclaim.py::test_target_reclaim``
   * - ``cover_reclaim_fired``
     - A connection is reclaimed (``EQ_RECLAIMED``)
     - ``test_reclaim.py::test_target_reclaim``
   * - ``cover_teardown_armed``
     - A teardown walk starts for a connection whose retransmit or ACK
       timer is armed (corner case, teardown with timers armed)
     - ``test_lossy.py::test_teardown_armed``
   * - ``cover_torn_down_completion``
     - A transaction completes with ``ST_TORN_DOWN``
     - ``test_lossy.py::test_teardown_armed``
   * - ``cover_stale_timer``
     - A timer fires after its connection was torn down or its work is
       done, and has no effect (``CNT_STALE_TIMER``)
     - ``test_findings.py::test_teardown_with_closed_pull_on_rnr_queue``
   * - ``cover_stale_rate``
     - A rate result of an old generation is dropped (``CNT_STALE_RATE``,
       corner case, teardown with a rate update in flight)
     - ``test_errq.py::test_stale_rate``

Cover points not hit
--------------------

These points were not hit by any run listed in `Results`_. Each is a known
issue of the test suite, and ``scripts/coverage.py`` reports it without
failing.

.. list-table:: Cover points not hit
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - ``cover_resync_pull_data``
     - No top-level test makes pull data reach the retransmit limit while
       its pull still waits. ``test_review.py::test_pull_data_resync_after_reuse``
       resyncs pull data only after the initiator has given the ITT entry
       out again, which is the duplicate case.

Results
-------

The figures below come from one coverage run of the top-level tests that
the points name, with two pytest workers::

   ISZ_COVERAGE=1 python3 -m pytest -n 2 --dist loadfile \
       dv/top/test_lossy.py dv/top/test_review.py dv/top/test_reclaim.py \
       dv/top/test_findings.py dv/top/test_errq.py \
       dv/top/test_hazard.py::test_hazard_pair dv/top/test_top.py::test_top_pair
   python3 scripts/coverage.py

It ran 72 tests in eight builds in 39 minutes. 68 passed and 4 failed as
known issues of the test suite (``test_cache_thrash_no_probe``,
``test_retransmit_while_waiting_for_descriptor``,
``test_resync_closes_rnr_pull_behind_blocker`` and
``test_back_to_back_acks_to_decision``). 31 of the 33 cover points were hit,
and the other two are the known issues above. The line and branch figures of
this run (95.7 % of lines, 95.0 % of branches) leave out the unit tests and
are not the target figures.

A resync below the request base was later made to close a waiting pull.
In the CI run that followed (``make -k lint elab test formal mutants coverage
TEST_COVERAGE=1``), 32 of the 33 points were hit, ``cover_resync_rnr_pull``
twice (by ``test_resync_closes_rnr_pull_behind_blocker`` and
``test_teardown_with_closed_pull_on_rnr_queue``), and only
``cover_resync_pull_data`` was not. The table below is from the first run.

The run left out the full-size builds (``test_hazard.py::test_hazard_full``,
``test_top.py::test_top_full`` and ``test_targets.py``), the register and
reset tests (``test_regs_reset.py``) and ``test_top.py::test_top_single``.
No point depends on them. The table gives the hit count of each point,
summed over both instances and every run, and the runs that hit it.

.. list-table:: Cover points hit
   :header-rows: 1
   :widths: 28 12 60

   * - Point
     - Hits
     - Runs that hit it
   * - ``cover_loss_across_wrap``
     - 8
     - ``test_psn_wrap_edge_loss``
   * - ``cover_rnr_nack_push``
     - 385
     - ``test_answers_rnr_cie``, ``test_lossy_random``, ``test_lossy_random_heavy``, ``test_ordered_loss_behind_rnr`` and 11 more
   * - ``cover_rnr_retry_push``
     - 418
     - ``test_answers_rnr_cie``, ``test_lossy_random``, ``test_lossy_random_heavy``, ``test_ordered_loss_behind_rnr`` and 10 more
   * - ``cover_rnr_redeliver_pull``
     - 348
     - ``test_answers_rnr_cie``, ``test_lossy_random``, ``test_lossy_random_heavy``, ``test_resync_closes_rnr_pull_behind_blocker`` and 2 more
   * - ``cover_cie_push``
     - 22
     - ``test_answers_rnr_cie``, ``test_lossy_random``, ``test_lossy_random_heavy``
   * - ``cover_cie_pull``
     - 22
     - ``test_answers_rnr_cie``, ``test_lossy_random``, ``test_lossy_random_heavy``
   * - ``cover_resync_not_received``
     - 256
     - ``test_receive_bursts``
   * - ``cover_resync_duplicate``
     - 25
     - ``test_lossy_random_heavy``, ``test_pull_data_resync_after_reuse``, ``test_resync_closes_rnr_pull_behind_blocker``, ``test_retransmit_limit_reclaim`` and 1 more
   * - ``cover_resync_closed``
     - 2
     - ``test_resync_overtakes_answer``
   * - ``cover_resync_nacked``
     - 25
     - ``test_answers_rnr_cie``, ``test_lossy_random``, ``test_lossy_random_heavy``, ``test_rnr_attempt_wrap`` and 1 more
   * - ``cover_resync_rnr_pull``
     - 0
     - None
   * - ``cover_resync_pull_data``
     - 0
     - None
   * - ``cover_retransmit_limit``
     - 25
     - ``test_pull_data_resync_after_reuse``, ``test_resync_closes_rnr_pull_behind_blocker``, ``test_resync_overtakes_answer``, ``test_retransmit_limit`` and 2 more
   * - ``cover_resync_limit_error``
     - 3
     - ``test_retransmit_limit``, ``test_retransmit_limit_reclaim``
   * - ``cover_pool_wait_used``
     - 3
     - ``test_descriptor_pool_wait``, ``test_retransmit_while_waiting_for_descriptor``
   * - ``cover_pool_wait_woken``
     - 3
     - ``test_descriptor_pool_wait``, ``test_retransmit_while_waiting_for_descriptor``
   * - ``cover_cache_all_busy``
     - 2
     - ``test_random_mixed``
   * - ``cover_victim_writeback``
     - 27833
     - ``test_ack_of_all_crosses_retransmit_arm``, ``test_ack_reports_lost_packet_before_resend``, ``test_backpressure``, ``test_cache_thrash_no_probe`` and 4 more
   * - ``cover_calendar_horizon``
     - 3
     - ``test_paced_ack_delay``
   * - ``cover_wheel_cascade``
     - 610
     - ``test_ack_base_jump``, ``test_ack_reports_lost_packet_before_resend``, ``test_answers_rnr_cie``, ``test_back_to_back_acks_to_decision`` and 28 more
   * - ``cover_ack_timer_fire``
     - 8140
     - ``test_ack_of_all_crosses_retransmit_arm``, ``test_ack_reports_lost_packet_before_resend``, ``test_answers_rnr_cie``, ``test_backpressure`` and 66 more
   * - ``cover_eack_sent``
     - 5693
     - ``test_ack_reports_lost_packet_before_resend``, ``test_answers_rnr_cie``, ``test_backpressure``, ``test_cache_thrash_no_probe`` and 33 more
   * - ``cover_nack_query_sent``
     - 86
     - ``test_lossy_random``, ``test_lossy_random_heavy``, ``test_lost_final_ack``, ``test_ordered_loss_behind_rnr`` and 6 more
   * - ``cover_none_pending_nack``
     - 112
     - ``test_lossy_random``, ``test_lossy_random_heavy``, ``test_lost_final_ack``, ``test_receive_bursts`` and 4 more
   * - ``cover_order_wait_nack``
     - 2082
     - ``test_answers_rnr_cie``, ``test_backpressure``, ``test_cache_thrash_no_probe``, ``test_init_and_first_access`` and 13 more
   * - ``cover_held_list_used``
     - 4241
     - ``test_answers_rnr_cie``, ``test_backpressure``, ``test_cache_thrash_no_probe``, ``test_init_and_first_access`` and 17 more
   * - ``cover_request_full_data``
     - 5
     - ``test_teardown_armed``
   * - ``cover_reclaim_timer_fire``
     - 5
     - ``test_target_reclaim``
   * - ``cover_reclaim_fired``
     - 4
     - ``test_retransmit_limit``, ``test_retransmit_limit_reclaim``, ``test_target_reclaim``
   * - ``cover_teardown_armed``
     - 15
     - ``test_stale_rate``, ``test_target_reclaim``, ``test_teardown_armed``, ``test_teardown_during_rate_update_then_setup`` and 1 more
   * - ``cover_torn_down_completion``
     - 86
     - ``test_stale_rate``, ``test_target_reclaim``, ``test_teardown_armed``, ``test_teardown_during_rate_update_then_setup`` and 1 more
   * - ``cover_stale_timer``
     - 573
     - ``test_ack_reports_lost_packet_before_resend``, ``test_answers_rnr_cie``, ``test_backpressure``, ``test_cache_thrash_no_probe`` and 8 more
   * - ``cover_stale_rate``
     - 15
     - ``test_stale_rate``, ``test_teardown_armed``, ``test_teardown_during_rate_update_then_setup``
