Microarchitecture
=================

This guide describes how the units of ``isz_transport`` divide the work and
how they talk to each other. The behaviour seen at the ports is specified in
the interface specification. Types and widths are those of ``isz_pkg``.

Block structure
---------------

.. code-block:: text

    ULP req/rsp ──► isz_txn ──────────── wake ───────────► isz_tx_sched ──► TX AXIS
    ULP dlv/cpl ◄──┘   │  ▲ completion walk      ▲ rate      │    ▲
                       │  └───────── isz_loss    │ results   │    │ wake
    RX AXIS ──► isz_rx_proc ──follow-up──┘  ▲    isz_rue ◄── rx_proc events
                       │                    │       │
                       ▼                    │   isz_rate_port
              isz_ctx_store (6 ports) ◄─────┴───────┘ ◄── isz_regs ◄── AXI4-Lite
              isz_pool x3 (descriptor, ITT, TTT)      isz_timer_wheel

Every unit that works on a connection acquires it on its own port of the
context store and holds the lock until it releases. While it holds the lock
it may read and write pool entries of that connection, push to output
FIFOs, and request timers. It never waits on an external stream while it
holds a lock, so it reserves every output slot it may need before it
acquires.

.. list-table::
   :header-rows: 1

   * - unit
     - ctx port
     - events it handles
   * - ``isz_rx_proc``
     - rx
     - every received header
   * - ``isz_tx_sched``
     - tx
     - data and ACK transmit events
   * - ``isz_loss``
     - timer
     - ACK follow-up walks, retransmit timer fires
   * - ``isz_rate_port``
     - rate
     - rate-update results, retriggers
   * - ``isz_txn``
     - ulp
     - ULP requests and answers, held-list walks, RNR and reclaim timer fires
   * - ``isz_regs``
     - cfg
     - connection commands

Shared rules
------------

Reservation before acquire
   A client counts the free slots of every FIFO it may push to while it
   holds a lock, less the slots it has already promised to events in its
   own pipeline, and acquires only when the event can finish. A packet that
   ``isz_rx_proc`` cannot reserve for is dropped and counted.

Credit streams
   Where one unit pushes into another unit's FIFO without a ready signal,
   the pusher starts with the number of credits given at the port
   (parameter ``CREDITS``, default 16) and gets one back on each
   ``*_credit`` pulse.

Pool writes before release
   A pool write accepted in cycle *t* is seen by every read accepted in
   cycle *t* or later. A client releases a lock only after every pool write
   it made under that lock has been accepted, so the next holder reads the
   new values.

Lists
   Lists run through pool entries, with head, tail and valid in the
   context (``list_t``). Appending writes the link group of the old tail
   and the context. Popping reads the head entry for its link. No unit
   walks more than 8 entries under one lock. A walk that has more to do
   re-queues its own event. The held-list walk instead resumes before any
   other held-list walk and keeps its place in the scan, so no other walk
   of the connection acts on half a scan.

Context store
-------------

``isz_ctx_store`` keeps every context in two slices, and connection *c* lives
in slice ``c mod 2``. Each slice (``isz_ctx_slice``) has a 16-line fully
associative write-back cache in front of four single-port SRAM banks
(``isz_ctx_bank``). Tags, locks, waiter queues, dirty bits and the LRU order
(``isz_ctx_lru``) are flops. The line data (``isz_ctx_line_ram``) sits in
register-file macros, one array per segment, in two copies. The clean copy is
written only by fills and the dirty copy only by releases, so the two never
compete for a write port. A segment is read from the copy that its dirty bit
names. Every segment array goes into a macro however small it is, and a
16-line array uses half of a ``fakeregfile_32x46``. The second copy doubles
the line macros to 86 a slice but adds no cells, while a single copy would
need a select of fill and release data in front of each write port and would
make fills and releases wait for each other.

Each client port (``isz_ctx_port``) has four lock slots. An acquire takes a
free slot, waits in the port's wait queue until its slice admits it, and then
waits in the port's order queue for its grant. A release is written at once
into the port's release buffer, a 1R1W RAM of four contexts indexed by slot,
and the slot stays taken until the slice has copied the release into the line.
The buffer is needed because a release has no ready. All six ports can
release into one slice in the same cycle, and a port can release again in
each of the next cycles, so a shared skid would have to take six contexts a
cycle.

The parameter ``VIEWS`` of ``isz_ctx_store`` gives each port a segment mask,
its view. A port's release buffer holds only the segments of its view, the
bits of ``gnt_ctx`` outside the view are zero, and a release may write only
segments of the view. By default every port sees the whole context.

Admission
   A slice admits one acquire a cycle, round robin over the ports. A hit
   joins the waiter queue of its line. A miss takes the least recently used
   line that is unlocked and has no waiters, queues the write-back of its
   dirty segments and then the fill. When no line qualifies, admission
   stalls.

Grants
   The head of a line's waiter queue is granted once the line is filled and
   the previous owner's release has been written. A slice makes one grant a
   cycle. Its line RAM output carries, segment by segment, the clean copy,
   the dirty copy or, for a grant straight from a fill, the bank data. A
   port's ``gnt_ctx`` is the output of the slice that granted it, chosen by
   a flop set in the grant cycle, so ``gnt_ctx`` is valid only while
   ``gnt_valid`` is high.

Releases
   A slice copies one release a cycle from the port buffers into the dirty
   copy, round robin over the ports that have one waiting, so each port is
   served at least every sixth cycle. The owner leaves the waiter queue in
   the cycle of that write, so until then the line stays locked, no waiter
   is granted and the line cannot be a victim. The next owner's grant read
   comes a cycle later and sees the new data. A release that waits for the
   write port therefore delays only the next owner of its own line. Releases
   of lines with waiters get no priority over other releases, because under
   a hot connection that starved the releases of other lines. They need none
   over fills either, since fills write the other copy.

At an idle store a hit is granted 2 cycles after the acquire, a clean miss
after 3 and a miss with a dirty victim after 4.

The following table gives what each macro of one slice does in a cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Macro port
     - User
     - When two want it in one cycle
   * - Clean copy, write
     - Fill
     - Only fills write it.
   * - Clean copy, read
     - Grant read of clean segments
     - Only grants read it. A line is not granted in the cycle its fill is
       written, because the read would return the old data.
   * - Dirty copy, write
     - Release from a port buffer
     - Releases of several ports wait in their buffers and are written one
       a cycle.
   * - Dirty copy, read
     - Grant read of dirty segments, write-back read
     - When the waiting grants need a segment that the write-back reads, the
       two take turns cycle by cycle. Otherwise both go ahead.
   * - Slice grant output
     - Grant from a fill, grant read
     - The fill grant goes first and the read grant waits a cycle, because
       the bank data is there only in that cycle.
   * - Bank
     - Write-back, fill, init sweep
     - A fill waits while its bank takes a write-back.

So a fill, a write-back read, a grant read and a release can all use one
slice's line macros in the same cycle. The fill writes the clean copy, the
release writes the dirty copy of another line (the line being filled has no
owner yet), and the grant read and the write-back read share the dirty copy's
read port only when their segments differ.

After reset each slice writes zeros to line 0 of its dirty copy and then
writes the output of that line to every bank row, one row a cycle, so the
bank write data needs no gate. The store holds ``acq_ready`` low until the
sweep ends, two cycles more than the rows of a bank.

Pools
-----

``isz_pool`` holds one pool: a free-list FIFO (``isz_freelist``) and the
entry RAMs, one ``isz_ram_1r1w`` per field group, so that one group is
written without reading the others. The group widths are ``DESC_GW``,
``ITT_GW`` and ``TTT_GW`` in the package, lowest group at the least
significant end of the entry struct.

.. code-block:: systemverilog

    module isz_pool #(
      parameter type T = logic [7:0],
      parameter int DEPTH = 8192,
      parameter int NGROUP = 3,
      parameter int GROUP_W[isz_pkg::POOL_GROUPS_MAX] = '{default: 0},
      parameter int NPORT = 2,
      parameter int NFREE = 1
    ) (
      input  logic clk,
      input  logic rst_n,
      output logic init_done,
      output logic alloc_valid,
      input  logic alloc_ready,
      output isz_pkg::pidx_t alloc_idx,
      input  logic [NFREE-1:0] free_valid,
      output logic [NFREE-1:0] free_ready,
      input  isz_pkg::pidx_t [NFREE-1:0] free_idx,
      output logic [isz_pkg::POOL_W:0] level,
      input  logic [NPORT-1:0] req_valid,
      output logic [NPORT-1:0] req_ready,
      input  logic [NPORT-1:0] req_write,
      input  isz_pkg::pidx_t [NPORT-1:0] req_idx,
      input  logic [NPORT-1:0][NGROUP-1:0] req_mask,
      input  T [NPORT-1:0] req_wdata,
      output logic [NPORT-1:0] rsp_valid,
      output T [NPORT-1:0] rsp_rdata
    );

A read returns the whole entry exactly two cycles after it is accepted. One
read and one write are accepted per cycle over all ports, each by its own
round-robin arbiter. A write changes only the groups in its mask.

=========  ======================================  =====================
pool       access ports                            free ports
=========  ======================================  =====================
desc       0 tx_sched, 1 loss, 2 txn walk          0 loss, 1 txn walk
ITT        0 txn, 1 txn walk, 2 tx_sched,          0 txn walk
           3 rx_proc, 4 loss
TTT        0 rx_proc, 1 txn, 2 tx_sched, 3 loss    0 txn, 1 loss
=========  ======================================  =====================

Only ``isz_tx_sched`` allocates descriptors, only ``isz_txn`` allocates ITT
entries and only ``isz_rx_proc`` allocates TTT entries.

TTT allocations pass through ``isz_pool_tag``, which gives each entry its own
8-bit allocation tag. The tags sit in an ``isz_ram_1r1w`` of ``DEPTH`` words,
cleared by a sweep after reset. The tag of the entry at the free-list head is
read one cycle after the entry leaves the pool, and the entry and its tag wait
in a three-place hold buffer until ``isz_rx_proc`` takes them. At the
allocation the tag plus one is written back, so the next allocation of the
same entry carries a different tag. The ``level`` seen by ``isz_rx_proc``
counts the entries in the hold buffer and in the read as free. A freed TTT entry is written ``TTT_FREE`` in its dynamic group
by the unit that frees it, so a late ULP answer finds it free.

Unit ports
----------

Every unit has ``clk``, ``rst_n``, ``now`` (``time_t``), ``params``
(``params_t``) and ``init_done`` (input, high once every RAM of the block
has been swept). A unit with its own RAMs also drives its own
``<unit>_init_done`` output, and the top combines them.

Context port of a client (signals of one port of ``isz_ctx_store``)::

    output logic acq_valid, input logic acq_ready, output conn_t acq_conn,
    input logic gnt_valid, input conn_t gnt_conn, input ctx_t gnt_ctx,
    output logic rel_valid, output conn_t rel_conn,
    output seg_mask_t rel_mask, output ctx_t rel_ctx

Pool access port of a client::

    output logic <p>_req_valid, input logic <p>_req_ready,
    output logic <p>_req_write, output pidx_t <p>_req_idx,
    output logic [<P>_GROUPS-1:0] <p>_req_mask, output <p>_t <p>_req_wdata,
    input logic <p>_rsp_valid, input <p>_t <p>_rsp_rdata

with ``<p>`` one of ``desc``, ``itt``, ``ttt``. Allocation is
``<p>_alloc_valid``, ``<p>_alloc_ready``, ``<p>_alloc_idx`` and
``<p>_level``. Freeing is ``<p>_free_valid``, ``<p>_free_ready``,
``<p>_free_idx``.

Timer requests and fires::

    output logic arm_valid, input logic arm_ready, output arm_t arm
    input logic fire_valid, output logic fire_ready, input conn_t fire_conn

The top arbitrates the arm requests of ``isz_rx_proc`` (``TK_ACK``),
``isz_loss`` (``TK_RETX``) and ``isz_txn`` (``TK_RNR``, ``TK_RECLAIM``) into
the wheel, and routes each fire by its kind: ``TK_RETX`` to ``isz_loss``,
``TK_RNR`` and ``TK_RECLAIM`` to ``isz_txn`` (``fire_kind`` added there),
``TK_ACK`` straight to the ACK wake input of the scheduler. A unit that
arms under a lock reserves a slot of its arm FIFO first.

Wake inputs of the scheduler, one per source (0 rx_proc, 1 txn, 2 loss,
3 ACK timer)::

    input logic [3:0] wake_valid, output logic [3:0] wake_ready,
    input wake_t [3:0] wake

Counters and error-queue entries::

    output cnt_evt_t cnt            // pulses, each counter has one source unit
    output logic errq_valid, output errq_entry_t errq   // always accepted

Events between units
--------------------

=====================  =============  ====================================
from → to              kind           contents
=====================  =============  ====================================
rx_proc → txn          credit stream  delivery (``dlv_t``), ``rxd_*``
rx_proc → txn          credit stream  completion (``cpl_t``), ``rxc_*``
rx_proc → txn          valid/ready    held-list walk request (conn)
rx_proc → loss         valid/ready    ACK follow-up (conn)
rx_proc → rue          valid/ready    rate event (``rue_evt_t``)
rate_port → rue        valid/ready    retriggered rate event
rue → tx_sched         valid          result (``rue_res_t``) to rate table
rue → rate_port        valid          result, written to the CC segment
loss → txn             req/rsp        completion walk (conn, context)
regs → txn             valid/ready    teardown walk request (conn)
loss → txn             valid/ready    reclaim request (conn)
any → tx_sched         valid/ready    wake (``wake_t``)
=====================  =============  ====================================

The completion walk is a service of ``isz_txn`` that ``isz_loss`` calls
while it holds the follow-up lock, so the descriptor walk and the
completion walk of one ACK run under one acquire::

    // in isz_loss (outputs) and isz_txn (inputs)
    cw_req_valid, cw_req_ready, cw_req_conn, cw_req_ctx (timer view)
    cw_rsp_valid, cw_rsp_txn (ctx_txn_t), cw_rsp_more

``cw_rsp_more`` says that the walk stopped at its step limit or for lack of
completion FIFO space, and ``isz_loss`` then queues another follow-up for
the connection. ``isz_loss`` drives ``cw_req_ctx`` as its timer view, and the
top widens it to ``ctx_t`` with the other segments zero.

Event processing
----------------

ULP request (``isz_txn``)
   Reserve a completion slot and a wake slot, pop an ITT entry (a pull only
   while the ITT level is above ``itt_push_reserve``), acquire. If the
   connection is not ACTIVE, complete at once with ``ST_NOT_ACTIVE`` and
   free the entry. Otherwise take the RSN from ``next_rsn``, write the
   entry (``ITT_QUEUED``), append it to the ITT list (``rsn_next``) and to
   the push or pull queue (``q_next``), release the TXN segment and wake the
   scheduler.

Transmit event (``isz_tx_sched``)
   The ACK list is served first. An ACK event sends, in this order, an
   owed out-of-window, order-wait or none-pending NACK, the NACK at the
   NACK cursor (then advances the cursor), or a BACK/EACK built from the
   RWIN and RCV segments at that moment. It clears ``ack_owed`` and
   ``unacked`` and stays on the ACK list while more is owed. A data event
   tries, in this order: the head of the retransmit list, pull data (head
   of ``pull_data_q``), the RNR and resync queue (``rnr_q`` head when due),
   a pull request (request window, descriptor reserve) and push data (data
   window and cwnd). Pull data and push data need the data window and
   cwnd, a pull request needs only the request window, so a full request
   window never stalls data. A sent packet gets a descriptor appended to
   the send-order list, its T1 is the low 32 bits of ``now``, and the
   retransmit timer is armed if the list was empty. A data event that
   sends nothing while the ``rnr_q`` head is not yet due arms ``TK_RNR``
   for its due time, because the NACK arms that timer only for an empty
   queue. Outcomes are sent
   (re-queue, or to the calendar when paced), nothing to send (drop),
   window or cwnd blocked (set ``tx_blocked`` and drop) and pool blocked
   (pool-wait list of the class).

   The transmit port's view (``isz_tx_pkg::tx_view_t``) is the whole
   context, because the decision reads every segment: the set-up window in
   CC, the peer's bases and received bitmap in PEER for the windows, and
   RCV and RWIN for ACKs and NACKs. At the grant ``isz_tx_decide`` keeps
   the fields an event uses, with the window sums already worked out, in
   the plan-stage register and in a 4-entry RAM that the build stage reads
   one event ahead. The release carries SND, TXN and RCV.

Received header (``isz_rx_proc``)
   Data and pull requests are checked against the window, duplicates are
   re-acknowledged, and new arrivals set the received bit, allocate a TTT
   entry (appended to the TTT list, its index written to the PSN map at
   ``(conn, window, psn mod window)``) and are delivered, held, or dropped
   by the ordered-delivery rule. The first TTT entry of a connection whose
   ITT and TTT lists are empty arms ``TK_RECLAIM`` for its arrival time
   plus ``reclaim_timeout_ns``. This arm has its own output queue, because
   the same packet can also arm the ACK timer. Pull data checks the ITT
   entry (connection, RSN, state) and marks it received. An unordered pull
   completes at once. ACKs update the PEER segment, the RACK time and RTT,
   clear ``tx_blocked`` and wake the scheduler, send one rate event and
   queue one follow-up. An ACK whose follow-up finds the queue full arms
   ``TK_RETX`` for the present instead, and the fire runs the same walk.
   NACKs act on the ITT entry whose index, RSN and
   attempt they echo. An RNR NACK of attempt 7 is handled like a CIE NACK,
   with status ``ST_RETRY_EXHAUSTED``.

ACK follow-up (``isz_loss``)
   Walk the send-order list from its head: free every descriptor the peer
   reports received (acknowledged for a retry or resync, or matched by the
   retry report), move a lost one to the retransmit list, and stop at the
   first one that is neither, arming the retransmit timer for the moment it
   becomes lost. Then call the completion walk and release. A resync past
   the retransmit limit sets RECLAIMING and sends a reclaim request to
   ``isz_txn``, which bumps the generation when its walk starts.

   While the peer's acknowledged base trails its received base, the same
   timer is also armed for the lost-NACK time, ``last_ack_time`` plus
   ``lost_nack_timeout_ns``, when that is earlier or nothing is in flight.
   The receive processor sets ``last_ack_time`` when an ACK moves the
   acknowledged base or when the base starts to trail. A fire past the
   lost-NACK time sets ``query_pending``, sets ``last_ack_time`` to the
   present, so the query repeats every ``lost_nack_timeout_ns``, and wakes
   the ACK class, which sends the query. The target answers a query by
   pointing its NACK cursor at the NACK list head, or, with an empty list,
   by owing ``NK_NONE_PENDING`` and an ACK.

   The timer port's view (``isz_loss_pkg::timer_view_t``) is CTL, SND, PEER
   and TXN. The walk keeps it in one working register. A grant that arrives
   while no walk runs is written there directly. A grant that arrives during
   a walk waits in a one-entry RAM (``u_parked``) and counts as granted in
   the next cycle, when the RAM can return it. A walk that ends in the cycle
   right after such a grant therefore starts the next one a cycle later. The
   release carries SND and TXN, and CTL when a resync failed.

Completion walk (``isz_txn``)
   From the ITT list head, complete a push whose PSN the peer
   acknowledged, a pull whose data arrived, and any entry in
   ``ITT_COMPLETE``. Report each one that was not already reported
   (``ITT_REPORTED``), free it, and return a pull credit for a pull.

ULP answer (``isz_txn``)
   Read the TTT entry named by the answer, drop it if its tag differs or it
   is free, acquire its connection, read it again, and apply the answer.
   Push success sets the acknowledged bit and owes an ACK. Push RNR and CIE
   put the entry on the NACK list and owe the NACK. Pull success and pull
   CIE queue pull data. Pull RNR puts the entry on the target RNR queue and
   arms the RNR timer. A CLOSED entry is freed with no other effect.

Rate result (``isz_rate_port``)
   The rate table in the scheduler is written directly by the engine. The
   rate port acquires the connection, writes the CC segment if the
   generation still matches, clears ``pending``, and on ``retrigger`` sends
   one more event from the stored sample. Its view
   (``isz_rue_pkg::rate_view_t``) is the CC segment and the CTL segment,
   whose generation and state decide whether the result applies. It
   releases only CC.

Connection command (``isz_regs``)
   Set-up writes CTL (state ACTIVE, ordered flag, peer, generation plus
   one) and CC, and clears every other segment. Read returns the CTL
   segment and the sender and receiver bases. Teardown of an ACTIVE or
   ERROR connection writes CTL with state RECLAIMING and the generation plus
   one, hands the connection to the walk of ``isz_txn`` and then finishes.

Teardown and reclaim walk (``isz_txn``)
   The walk takes teardown requests, reclaim requests from ``isz_loss`` and
   reclaim timer fires in turn. ``isz_txn`` arms ``TK_RECLAIM`` when it
   allocates the first ITT entry of a connection whose ITT and TTT lists
   are empty, for the entry's start time plus ``reclaim_timeout_ns``, and
   the receive processor does the same for the first TTT entry. A reclaim
   request finds the connection ACTIVE, or RECLAIMING as loss recovery left
   it. A fire on an ACTIVE connection reads the heads of the ITT and TTT
   lists. If either has been outstanding for ``reclaim_timeout_ns``, the
   reclaim starts, and otherwise the timer is re-armed for the head that is
   due first. A reclaim sets RECLAIMING, bumps the generation and writes
   ``EQ_RECLAIMED``. Each acquire then takes up to 8 entries off the ITT
   list, the TTT list, the send-order list and the retransmit list, in that
   order. An ITT entry not yet reported is completed with ``ST_TORN_DOWN``
   or ``ST_RECLAIMED`` and freed, with a pull credit for a pull. A TTT
   entry is written ``TTT_FREE`` and then freed. A descriptor is freed. A
   walk with entries left re-queues itself. Once the lists are empty, the
   walk cancels the four timers, clears the lists and flags in SND, RCV and
   TXN, and sets IDLE after a teardown or ERROR after a reclaim.

Timer wheel
-----------

``isz_timer_wheel`` keeps the four timers of every connection on a wheel of
two levels. Level 0 has 512 slots of 32 ns, which cover the current and the
next block of 8.192 µs, and level 1 has 256 slots of one block each. Every
timer is at most once in the wheel, on a doubly linked slot list. Two
pipelines work on the wheel at the same time, each on its own RAM read
ports: the update pipeline takes arms, cancels and cascade steps, and the
fire walk takes the level-0 slots that have passed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Work
   * - ``isz_timer_wheel``
     - Arm skid buffer, init sweep, port checks
   * - ``isz_timer_wheel_update``
     - Arms, cancels, placements, slot detaches and cascade steps in two
       stages. It makes every write to the timer RAMs and slot heads.
   * - ``isz_timer_wheel_store``
     - RAMs read by the update pipeline
   * - ``isz_timer_wheel_cascade``
     - Pointer, pace and priority of the cascade walk
   * - ``isz_timer_wheel_fire``
     - Walk of the detached level-0 lists, fire FIFO

Every RAM is an ``isz_ram_1r1w``, and every one of 1,024 bits or more is
mapped to macros. The sizes are those of the default configuration.

.. list-table::
   :header-rows: 1
   :widths: 18 16 46 20

   * - RAM
     - Size
     - Contents
     - Read by
   * - state
     - 8,192 x 49
     - Armed, linked, toggle, level, slot label, deadline in 32 ns ticks
     - update
   * - next, prev
     - 8,192 x 14, 8,192 x 13
     - List links
     - update
   * - mark
     - 8,192 x 1
     - Toggle of the timer when the fire walk took it out of its list
     - update
   * - view
     - 8,192 x 3
     - Armed, toggle and due, the fire walk's copy of the state
     - fire walk
   * - walk next
     - 8,192 x 14
     - The fire walk's copy of the next links
     - fire walk
   * - level-0 and level-1 heads
     - 512 x 14, 256 x 14
     - Slot list heads
     - update

Only the fire walk writes the mark RAM, and the update pipeline writes all
the others. The fire walk's copies are written one cycle after the update
pipeline's own, from registers, so the wide write nets of the two copies
have separate drivers.

Update pipeline
   Stage 1 reads the timer and decides, and stage 2 reads the slot head and
   writes. Each cycle one operation is issued, in this order: a detach of
   the level-0 slot under the cursor, a timer handed back by the fire walk,
   a placement queued by the pipeline itself, then arms and cascade steps in
   turn. An operation on the timer in stage 1 waits one cycle, and stage 1
   and stage 2 take the writes of the previous cycle by forwarding. An arm
   that moves a linked timer to an earlier slot unlinks it and queues its
   placement. Any other arm of a linked timer only rewrites its deadline,
   and the timer is placed again when its slot is reached.

Fire walk
   Once a level-0 slot has fully passed, the update pipeline detaches its
   list and hands the head to a list FIFO of four entries. The walk follows
   the list one timer per cycle through its own copies of the links and the
   state, and goes straight on into the next list. A timer that is not
   armed is dropped, a due one is fired, and one whose deadline was moved
   later goes back to the update pipeline for placement. The due bit is set
   when a timer is inserted into level 0. When an arm leaves a linked timer
   in place, due is set only if the new deadline is past or in the same
   slot.

Taking a timer out of its list
   The walk cannot write the state RAM, so it writes the timer's toggle
   into the mark RAM instead. The update pipeline counts a timer as linked
   only when ``linked`` is set and its toggle differs from its mark, and an
   insert sets the toggle to the inverse of the mark.

Hazards between the pipelines
   The two pipelines never hold the same timer. The walk does not issue a
   timer that is in stage 1 or 2 of the update pipeline or whose copy is
   still being written, and the update pipeline does not issue a timer that
   the walk issues in the same cycle or holds in its own two stages.
   Neither pipeline therefore needs the other's writes forwarded. The
   level-0 offsets that decide whether an arm moves a timer earlier count
   from the slot of the oldest list that the walk has not finished, so a
   timer in a detached list is only rewritten. The cursor stays less than
   256 slots ahead of that list.

Cascade
   When the cursor enters a block, the cascade of the level-1 slot two
   blocks ahead starts, so it has the whole block before its range begins.
   It follows the list one step per cycle from a speculative pointer, and
   restarts from the true head when a step finds that its timer is no
   longer at the head. It takes turns with arms, but goes first while it is
   behind a pace of 15 steps in 16 cycles or in the last quarter of the
   block. An arm never waits behind more than 16 cascade steps in a row.
   The cursor does not enter a block before the cascade into it has ended.

A slot is walked only once it has fully passed, so a timer never fires early
and up to 32 ns of its lateness comes from the slot. From the end of the
slot to the first fire takes 7 cycles, and each further timer of a busy walk
adds one cycle. The load under which every fire stays within the limit is given in the
interface specification under Performance, and the testbench
``dv/unit/timer_wheel`` runs the wheel at that load.
