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
written only by fills and the dirty copy only by releases, and a segment is
read from the copy that its dirty bit names.

The second copy is kept because each copy has one write port. At 2,048
connections nearly every acquire misses, and each miss needs a fill write and
later a release write. With one copy a slice managed 0.58 acquires a cycle in
the unit test's thrash case, below the 0.6 a slice must carry, and with two
the slices manage 0.69 and 0.71. The copy costs 43 macros a slice and one
and-or gate a bit on the grant path.

Each client port (``isz_ctx_port``) has four lock slots. An acquire takes a
free slot, waits in the port's wait queue until its slice admits it, and then
waits for its grant. Admission keeps each port's request order. A port that
is built with grant passing (``PASS``, only the transmit port) is granted any
of its admitted acquires whose line is ready, oldest first, so an acquire of a
connection held by another port or still being filled never delays the
port's acquires of other connections. Acquires of one connection still come
back in request order, because the line's waiter queue is in admission order.
``acq_slot`` names the slot an accepted acquire takes and ``gnt_slot`` the
slot of each grant, and a passing client finds its event by that slot. The
other ports keep request order for every grant, through an order queue of
admitted slots. A direct port's slot is free
again in the cycle after its release. A buffered release frees its slot when
the slice reads it from the buffer, and a new acquire in that slot is admitted
only after the release is written, because the slot also names the waiter at
the head of the released line's queue.

A release has no ready, and all six ports can release into one slice in the
same cycle, each port once a cycle. The slice cannot take six releases a
cycle, so the store gives one port the dirty copy's write ports and buffers
the others:

* The direct port writes its release into the dirty copy in the cycle it
  arrives, ahead of every other writer. The store chooses the direct ports at
  elaboration from ``VIEWS``: the port with the widest view, then any port
  whose view is disjoint from the views already chosen. With the configuration
  port's whole-context view, that port is the only one.
* Every other port writes its release into a buffer of its own, a 1R1W RAM of
  four packed views indexed by lock slot. The slice copies one buffered
  release at a time into the dirty copy.

A shared buffer cannot replace the per-port ones. Six releases a cycle of up
to 1,858 bits each need six write ports somewhere, and a macro gives one. A
shared skid of two entries loses data as soon as three ports release into one
slice in two cycles running, and a store that limited how many ports may hold
locks in a slice to what a skid can take would stall the pipelines.

The parameter ``VIEWS`` of ``isz_ctx_store`` gives each port a segment mask,
its view. A port's buffer holds only the segments of its view, the bits of
``gnt_ctx`` outside the view are zero, and a release may write only segments
of the view. By default every port sees the whole context. The mux of release
data in front of the dirty copy has an input for port *p* only on the
segments of its view, so narrower views save cells as well as macros.

Admission
   A slice admits one acquire a cycle, round robin over the ports. A hit
   joins the waiter queue of its line. A miss takes the least recently used
   line that is unlocked and has no waiters, and queues the write-back of its
   dirty segments and the fill. When the fill queue is empty, the fill reads
   its bank in the same cycle as the write-back reads the line. When no line
   qualifies, admission stalls.

Grants
   The head of a line's waiter queue is granted once the line is filled and
   the previous owner's release is in the dirty copy. A slice makes one grant
   a cycle, round robin over the ports that offer one. An in-order port
   offers its oldest admitted acquire. A passing port offers an acquire in
   the cycle after its admission and then only while the slice reports it at
   the head of a ready line. That report is a flop, so an acquire that had to
   wait is offered a cycle after its line frees up, and the selection stays
   off the grant read path. The grant reads the segments of the port's view, each from the
   copy its dirty bit names. A port's ``gnt_ctx`` is the output of the slice
   that granted it, chosen by a flop set in the grant cycle, so ``gnt_ctx``
   is valid only while ``gnt_valid`` is high.

Releases
   A direct release writes its segments and unlocks its line in the cycle it
   arrives. A buffered release waits in its port's buffer until the slice's
   write stage takes it, round robin over the waiting ports. The stage reads
   the buffer and writes the dirty copy a cycle later. Segments that a direct
   release writes in that cycle are left for the next, which works because
   the buffer holds its output until its next read. The other slice does not
   read that port's buffer in the meantime. While the stage waits, the slice
   grants nothing to the direct port, so the direct releases stop within a
   hold time.

   The owner leaves the waiter queue in the cycle its last segment is
   written. Until that cycle the line stays
   locked, no waiter is granted and the line cannot be a victim. The next
   owner's grant read comes a cycle later and sees the new data. A line has
   at most one release outstanding, so writes to one line land in order.
   Fills write the other copy and never delay a release.

At an idle store a hit is granted 2 cycles after the acquire and a miss 4
cycles after it, with or without a dirty victim. The store's assertions check
that no grant passes an older acquire of its own connection on any port, or
any older acquire on an in-order port, and that each lock has one holder.

The following table gives what each macro of one slice does in a cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Macro port
     - User
     - When two want it in one cycle
   * - Clean copy, write
     - Fill
     - Only fills write it, one a cycle.
   * - Clean copy, read
     - Grant read of clean segments
     - Only grants read it. A line is not granted in the cycle its fill is
       written, because the read would return the old data.
   * - Dirty copy, write
     - Direct release, buffered release
     - The direct release takes its segments. The write stage writes the
       rest of its release and keeps the blocked segments for a later cycle.
   * - Dirty copy, read
     - Grant read of dirty segments, write-back read
     - When the waiting grants need a dirty segment that the write-back reads,
       the two take turns cycle by cycle. Otherwise both go ahead.
   * - Bank
     - Write-back, fill, init sweep
     - A fill waits while its bank takes a write-back.

So a fill, a write-back read, a grant read and releases can all use one
slice's line macros in the same cycle. For example, in one cycle the fill of
line 3 writes every segment of the clean copy, the write-back of line 7 reads
its dirty sender segment, a grant of line 5 reads the clean copy of its view
and its dirty receiver segment, the configuration port writes the dirty
control segment of line 9, and the write stage writes the dirty receiver
segment of line 2 and keeps its control segment for the next cycle. None of
these can touch the same line. The line being filled has no owner, the
victim being written back has neither an owner nor waiters, the granted line's
previous release is already written, and each released line is held by its
releasing port.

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

The accepted read and write are registered before they reach the RAMs, so
no port drives a macro pin. The response is then taken from the RAM output
and the same-cycle bypass without a further register, which keeps the
two-cycle latency. A free is registered the same way, so ``level`` counts it
two cycles after it is accepted.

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
8-bit allocation tag. The tags sit in an ``isz_ram_1r1w`` of ``DEPTH`` words.
After reset a sweep reads every word and writes it back plus one, one word
per cycle, so the sweep takes ``DEPTH + 1`` cycles. The RAM is not cleared,
because its contents survive a reset of the block and an answer held across
the reset must not match. The tag of the entry at the free-list head is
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

    output cnt_evt_t cnt            // pulses, at most one per counter per cycle
    output logic errq_valid, output errq_entry_t errq   // always accepted

Two counters have two sources: ``STALE_TIMER`` (loss recovery and the
transaction sublayer) and ``RX_DROP_BAD_CONN`` (the intake and the decision
stage of the receive processor). Where both sources pulse in one cycle, a
small carry counter holds the second event and sends it in a later cycle.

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
rx_proc → tx_sched     flops          ending NACKs not yet decided
rate_port → rue        valid/ready    retriggered rate event
rue → tx_sched         valid          result (``rue_res_t``) to rate table
rue → rate_port        valid          result, written to the CC segment
loss → txn             req/rsp        completion walk (conn, context)
regs → txn             valid/ready    teardown walk request (conn)
regs → tx_sched        valid          set-up applied (conn, generation)
loss → txn             valid/ready    reclaim request (conn)
any → tx_sched         valid/ready    wake (``wake_t``)
=====================  =============  ====================================

The completion walk is a service of ``isz_txn`` that ``isz_loss`` calls
while it holds the follow-up lock, so the descriptor walk and the
completion walk of one ACK run under one acquire::

    // in isz_loss (outputs) and isz_txn (inputs)
    cw_req_valid, cw_req_ready, cw_req_conn, cw_req_ctx (timer view, walk_view_t at isz_txn)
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
   NACK cursor (then advances the cursor), the NACK of the NACK list head
   owed to a query (``head_nack_owed``, or none-pending if the list has
   emptied since), or a BACK/EACK built from the
   RWIN and RCV segments at that moment. It clears ``ack_owed`` and
   ``unacked`` and stays on the ACK list while more is owed. An ACK event is
   not started in the cycle after a stall of the transmit stream, and the
   reservation of the direct queue leaves at most 7 beats ahead of a built
   ACK, which gives the bound in the Interface specification,
   Acknowledgements. The build stage leaves the echoed receive time in
   ``residence``, and ``isz_tx_out`` subtracts it from ``now`` as it loads
   the header into the stream register. A data event
   tries, in this order: the head of the retransmit list, a probe
   (``probe_pending``), pull data (head of ``pull_data_q``), the RNR and resync queue (``rnr_q`` head when due),
   a pull request (request window, descriptor reserve) and push data (data
   window and cwnd). Pull data and push data need the data window and
   cwnd, a pull request needs only the request window, so a full request
   window never stalls data. A sent packet gets a descriptor appended to
   the send-order list, its T1 is the low 32 bits of ``now`` (or its
   pacing time when the header goes through the release buffer). The send
   arms the retransmit timer as described under the ACK follow-up. A data
   event that sends nothing while the ``rnr_q`` head is not yet due arms
   ``TK_RNR`` for its due time, because the NACK arms that timer only for
   an empty queue. A probe resends the send-order tail where it stands. Only its
   DYN group is written, with the new T1 and one more resend in its
   retransmit count, so the list stays in send order. The event clears
   ``probe_pending`` and sends nothing when the tail is held by an
   order-wait NACK, has reached ``retx_limit`` or is kept back as below.
   Outcomes are sent (re-queue, or to the calendar when paced), nothing to
   send (drop), window or cwnd blocked (set ``tx_blocked`` and drop) and
   pool blocked (pool-wait list of the class).

   A resend or probe event reads the ITT entry named by the descriptor once
   the descriptor has arrived, which adds two cycles to its read stage.
   A push copy is resent only while that entry is ``ITT_SENT`` with the
   copy's connection, RSN, PSN and attempt. An RNR or ending NACK moves the
   entry on when the receive processor decides it, a retry raises its
   attempt, and an entry freed since then names another RSN or state. A
   copy of a push that the peer has answered is therefore kept back wherever
   the push lies on ``rnr_q`` and wherever the copy lies on the retransmit
   list. A copy whose PSN the retry receipt in PEER names with the same or
   a later attempt is kept back too, because loss recovery would find it
   received. So is a copy while the receive intake holds an ending NACK (a
   CIE NACK, or an RNR NACK of attempt 7) that names the copy's connection,
   ITT entry and RSN and that the receive processor has not yet decided.
   The event may hold the lock ahead of that NACK, so neither its context
   nor the entry can show it. The build stage compares the copy's
   ``itt_idx`` and RSN with the four entries of the intake's table
   (``nack_ends``). A kept-back head of the
   retransmit list moves to the send-order list as a resend would, with a
   new T1 and the same timer arm, but its header is not built and no
   counter counts it. Its retransmit count is taken back by one, because
   loss recovery counted the resend when it found the copy lost. The event
   is re-queued, so the next event takes the next entry, and a walk frees
   the descriptor once the peer reports it. A copy kept back for a NACK
   that turns out stale waits for its next timeout. A resync and a pull
   request are never kept back.

   Once the receive processor has applied an ending NACK, ``ended_hold`` in
   SND stops every resend and probe of the connection until no retry
   receipt of the connection waits for its walk, so the NACK's own walk can
   free the copies of the ended push before they reach the head. In the
   meantime a data event takes the other paths, so the resync and new
   pushes still leave. The walk that lifts the hold wakes the data class.
   The walk that carries the receipt reads only the first eight entries of
   the retransmit list. A copy further down is kept back by its ITT entry
   when it reaches the head.

   A data event with something to send waits in the calendar while the
   connection's pacing time is more than 128 ns ahead, whether or not its
   latest rate result is paced. The calendar moves each slot to its due list
   128 ns before the slot starts, the most that still lets every connection
   drained from the slot send rather than wait again. This leaves room for the
   drain of the due list and for the wait at the ready list and at the context
   lock. The rate table keeps the next pacing time. The build of a held header
   writes its T1 plus its interval there, and the departure of a connection's
   last header in the release buffer overwrites that with the time it was
   offered plus its interval. A departure that loses the table's write port to
   a build is kept in a register and written in the next free cycle, and a
   read in the cycle of a write or while a departure is kept returns the new
   time. A connection can therefore be decided again while its previous header
   still waits, and the release buffer keeps the two an interval apart. Such a
   header is built with the previous T1 plus the interval. When it takes the
   gap of a paced departure, the release buffer writes that later pacing time
   into its T1 field as it leaves, while its descriptor keeps the T1 of the
   build. A packet built while a pacing time is pending goes through the
   release buffer even when the connection is no longer paced, and so does a
   packet built while an earlier header of its connection still waits there.
   The decision looks up the connection and its generation in the release
   buffer at its grant, and the lock keeps another header of the connection
   from entering before the build. The head of the release buffer also waits
   while a data header of its connection is still in the direct queue, which
   happens when a connection becomes paced while the stream stalls. Headers of
   one generation of a connection therefore leave in the order they were
   built. A header left by an earlier generation still leaves at its own
   pacing time, but it holds no header of a later one, which can leave first.

   A connection whose next pacing time lies more than three quarters of the
   calendar's horizon ahead is not put in the calendar, where no wake can
   reach it. It is dropped and marked far in the rate table instead, so any
   wake gives it an event at once. On a tick of the calendar every half
   horizon, the rate table sweeps the far marks, eight a cycle, and wakes
   each marked connection through its wake queue. A connection that is
   still far is marked again.

   The calendar (``isz_tx_calendar``) keeps its slot chains and its due list
   in its own link RAM. Every connection owns two nodes there, its two copies,
   and a place RAM holds for each connection which copies are in the calendar,
   which one is live and the slot of each, with one lap bit above it. A third
   RAM keeps the previous node of every node in a slot chain. Inserts, lifts
   and drains update a place
   read-modify-write, one a cycle, with the write forwarded to the next
   operation. An insert pushes a free copy at the head of its slot. A due slot
   is appended to the due list whole, and the due list is drained one node in
   every cycle that no insert takes, because a waiting insert holds up every
   finish of the data class. A live copy hands its connection to the ready
   list, which takes it ahead of every other append, and a stale copy is
   dropped. The data membership keeps the connection QUEUED all the while, so
   no drain needs a membership operation.

   A set-up names its connection and its new generation to the scheduler
   (``setup_valid``, ``setup_conn``, ``setup_gen``) in the cycle its release
   is written. If the connection has a live copy, the copy becomes stale and
   the connection goes to the ready list at once, so a new set-up never waits
   for the pacing time of the previous one. Every other wake of a connection
   in the calendar is still dropped, because lifting it on each ACK or request
   would cost an event and a new insert each time. A connection that is paced
   again while its stale copy waits takes the other copy, so it keeps its new
   pacing time. Both copies are stale only after two set-ups within one
   horizon of each other that both find a live copy. If both still wait in
   their slot chains, the insert frees the later one and the calendar unlinks
   it from its chain, which holds every operation but a lift for three
   cycles. The insert is then placed again and takes the freed copy, so any
   number of set-ups keeps the new pacing time. If one stale copy has already
   been moved to the due list, the insert marks the connection pending
   instead, and the connection leaves with that copy, which is drained before
   the insert's own slot. Its next event finds it held and places it again
   with the freed copy. An insert that meets a take-back still under way is
   handed to the ready list at once to be decided again. Every insert
   carries the generation it was decided under, and the place keeps the
   generation of the last set-up. An insert of the earlier incarnation that
   still waited in the data membership's output queue when the set-up came,
   behind list appends held up by a long drain, is handed to the ready list at
   once instead of being placed. The place then takes that generation, so the
   first insert of the new incarnation is handed back once more before one is
   placed.

   Each class keeps a membership state for every connection in a RAM
   (``isz_tx_member``). A wake queues a connection that is NONE and sets the
   re-wake flag of one in service. A pool-blocked connection is PARKED on a
   pool-wait list, and waiters normally leave that list only as entries are
   freed. A wake for a PARKED connection kicks the lists instead of being
   ignored, because a retransmission that loss recovery has just queued
   needs no new entry. A kick moves every waiter of both pool-wait lists up
   to their tails at that moment to the ready list, entries or not, and the
   connection becomes KICKED, so later wakes leave it alone. A waiter that
   still finds no entry parks again behind those tails, so the move ends.
   Every event writes the state again when it finishes.

   The transmit port's view is the whole context (``isz_pkg::ctx_t``),
   because the decision reads every segment: the set-up window in
   CC, the peer's bases and received bitmap in PEER for the windows and
   its retry receipt for the keep-back, and RCV and RWIN for ACKs and
   NACKs. At the grant ``isz_tx_decide`` keeps
   the fields an event uses, with the window sums already worked out, in
   the plan-stage register and in a 4-entry RAM that the build stage reads
   one event ahead. The release carries SND, TXN and RCV.

   Grants to the transmit port may pass its older acquires, so the decide
   stage records the event of each lock slot when the acquire is taken and
   finds the event of a grant by ``gnt_slot``. Events take any free slot of
   the four. The plan, read and build stages follow the grant order, which
   a 4-entry ring of event numbers keeps, so an event on a free connection
   is never held up by one whose connection a walk holds.

Paced header release (``isz_tx_release``)
   A built header of a paced packet, or of any data packet built while a
   pacing time is pending, waits in one of 16 entries until its
   pacing time has passed and, when the connection sent a paced header
   before, until one interval after that header went on the stream. An
   entry enters behind the youngest entry of its connection, so one
   connection's headers leave in order. An entry with no older entry of its
   connection takes the connection's last departure from the rate table,
   unless that departure was of an earlier generation of the connection.
   Every cycle the oldest entry whose times fall within the next 12 ns is
   moved to a 2-entry output queue, and the head of that queue goes on the
   stream once both times are checked against ``now`` again. A header held
   by its connection's interval therefore never holds up a header of
   another connection. An entry stays counted until its header departs.

Received header (``isz_rx_proc``)
   Data and pull requests are checked against the window, duplicates are
   re-acknowledged, and new arrivals set the received bit, allocate a TTT
   entry (appended to the TTT list, its index written to the PSN map at
   ``(conn, window, psn mod window)``) and are delivered, held, or dropped
   by the ordered-delivery rule. The first TTT entry of a connection whose
   ITT and TTT lists are empty arms ``TK_RECLAIM`` for its arrival time
   plus ``reclaim_timeout_ns``. This arm has its own output queue, because
   the same packet can also arm the ACK timer. Pull data checks the ITT
   entry (connection, RSN, state), marks it received and keeps its length
   in ``received_length``, beside the request length that a walk reports
   for a pull it ends. An unordered pull completes at once. ACKs update
   the PEER segment, the RACK time and RTT,
   clear ``tx_blocked`` and wake the scheduler, send one rate event and
   queue one follow-up. An ACK whose follow-up finds the queue full arms
   ``TK_RETX`` for the present instead, and the fire runs the same walk.
   An ACK with a retry receipt, a CIE NACK and an RNR NACK of a retried
   copy reserve their follow-up place and hand the receipt to the walk in
   the follow-up's note, because the next receipt replaces the one in
   PEER. An RNR NACK of a first copy reserves nothing. Its follow-up is
   queued when a place is free beyond the reservations or merges into a
   waiting follow-up of its connection that has no note, and otherwise its
   receipt is dropped, because the copy set the received bit that the next
   ACK reports. Two receipts never merge into one follow-up. Each
   receipt that is queued adds one to ``receipt_walks`` in SND, and the
   last walk that carries it takes one off. NACKs act on the ITT entry
   whose index, RSN and attempt they echo.
   An RNR NACK that is retried appends the entry to ``rnr_q``. A CIE NACK
   writes its status and code into the entry and sets ``ITT_RESYNC_WAIT``.
   It appends the entry to ``rnr_q`` for its resync while the tail of the
   queue is a resync (``rnr_tail_resync`` in TXN), and puts it at the head
   while a retry waits at the tail. The queue is served from its head, so
   behind a retry the resync would wait for that retry's due time. Resyncs
   therefore leave in NACK order, except that two ending NACKs taken while
   a retry waits on the queue have their resyncs sent newest first. An RNR
   NACK of attempt 7 is handled like a CIE NACK, with status
   ``ST_RETRY_EXHAUSTED``. Either NACK leaves its attempt as the retry
   receipt, which frees every copy of the push, sets ``ended_hold``, and its
   follow-up reports the completion. Every matching RNR or CIE NACK clears
   ``rto_backoff``. Every ACK keeps its ``t1``,
   ``rx_time`` and ``residence`` in the CC segment and sets ``has_sample``, and an RNR
   NACK that is retried sends its rate event from that sample, or none
   before the first ACK.

ACK follow-up (``isz_loss``)
   Walk the send-order list from its head: free every descriptor the peer
   reports received (acknowledged for a retry or resync, or matched by the
   retry receipt in PEER or in the follow-up), move a lost one to the
   retransmit list, and stop at the first one that is neither. Then call
   the completion walk and release. A resync past the retransmit limit sets
   RECLAIMING and sends a reclaim request to ``isz_txn``, which bumps the
   generation when its walk starts.

   From that kept head the walk steps on along the list, one read ahead, so
   a kept descriptor takes two cycles. A walk that goes straight to the
   send-order list reads its head in the cycle it loads. The scan
   frees every descriptor the peer reports received, pull data with its TTT
   entry, and links the last kept one past each run of freed ones with one
   write. When it frees the tail, the tail moves back to the last kept one
   instead. Lost descriptors there stay for the head walk. The walk goes
   past a kept descriptor while a later one may have been reported, that is
   while the kept one was sent no later than ``rack_t1``, lies below the
   newest PSN the peer reports in its window, is held by an order-wait
   NACK, or the other window reports a PSN past a hole. The PSN tests cover
   an ACK whose echo is older than its reports, which follows a lost ACK,
   because the first copies of a window leave in PSN order. An in-order
   stream therefore reads nothing past its head. A NACK moves no echo, so a
   walk that carries a receipt goes past every kept descriptor.

   A scan that stops short of the tail still reads the tail for the probe.
   When the peer reports that tail received by a base alone, as a pull
   request by ``req_base`` or a retry by ``ack_base``, none of these tests
   lets the scan reach it. The walk then re-queues itself as a sweep, which
   resumes from its cursor and goes past every kept descriptor to the tail.
   A sweep walk starts no further sweep.

   Both parts share the eight steps of one lock. A walk that runs out of
   steps behind the head where it would go on re-queues itself and leaves a
   cursor at the last kept descriptor it read (``scan_valid`` and
   ``scan_from`` in SND). The re-queued walk takes the head again and then
   goes on from the cursor, which it reads as kept, so a report reaches
   past any number of kept descriptors at one walk per six of them after
   the first seven. A walk that a follow-up or a fire starts scans from the
   head, because its peer state may report descriptors ahead of the cursor.
   The head walk drops the cursor when it pops the cursor's descriptor, and
   a scan leaves the cursor set only when it ran out of steps or starts a
   sweep. A run of kept
   descriptors that pass these tests, such as pull requests sent before the
   newest echo, is therefore read again by every follow-up.

   Before the send-order walk, the unit steps along the retransmit list
   (up to eight entries) and frees each entry the peer reports received,
   linking its predecessor past it. Pull data stays on the list until it
   is resent, because its TTT entry is freed by the send-order walk.

   A walk that carries a receipt and stops at a kept descriptor on its
   eighth step re-queues itself, because it has no step left to scan behind
   that descriptor. A walk that carries a receipt and ends without
   re-queuing itself takes one off ``receipt_walks``. When the count reaches zero it clears
   ``ended_hold`` and wakes the data class. The count is never taken below
   zero, because a walk queued before a teardown can end after the next
   set-up.

   Until the first RTT sample (``rack_t1`` still zero) no packet is found
   lost by RACK, because none has been reported received.

   One ``TK_RETX`` timer serves four deadlines: the RACK loss time and the
   timeout of the send-order head, the probe time and the lost-NACK time. A
   walk that stops with packets in flight arms it for the earliest of those
   that apply. The head's deadline is the earlier of its RACK loss time (T1
   plus ``rack_rtt`` plus ``reorder_window_ns``, for a head sent before the
   RACK time) and its T1 plus the backed-off timeout, or plus the base
   timeout after a walk that freed a received packet. An order-held head is
   due at the end of its hold.

   The probe wait of max(``probe_min_ns``, 2 × ``srtt``) runs from the
   later of the tail's T1 and the end of the last sample (``rack_t1`` plus
   ``rack_rtt``). A
   walk that stops with packets in flight reads the tail descriptor for
   its T1 and its receipt, unless it stopped at the tail. It arms the
   timer for the probe time when that comes before the head's loss time
   and the peer has not reported the tail received. A tail sent no later
   than ``rack_t1``, or a first copy below the newest PSN reported in its
   window, counts as reported, because the scan has then freed a newer
   packet, and RACK covers the tail. A scan that frees the tail clears
   ``probe_pending`` for the same reason. A fire that finds the
   probe due and moves nothing sets ``probe_pending`` and wakes the data
   class. A fire that moves a packet sends no probe, because that resend
   already draws an ACK. While a probe is pending the timer waits a whole
   probe time, and the resend's new T1 then starts the next wait. A walk
   that leaves the send-order list empty clears ``probe_pending``.

   While the peer's acknowledged base trails its received base, the same
   timer is also armed for the lost-NACK time, ``last_ack_time`` plus
   ``lost_nack_timeout_ns``, when that is earlier, and for that time alone
   when nothing is in flight. The receive processor sets ``last_ack_time``
   when an ACK moves the acknowledged base or when the base starts to trail. A fire past the
   lost-NACK time sets ``query_pending``, sets ``last_ack_time`` to the
   present, so the query repeats every ``lost_nack_timeout_ns``, and wakes
   the ACK class, which sends the query. The target answers a query by
   setting ``head_nack_owed``, which sends the NACK of the list head once
   and leaves the NACK cursor alone, or, with an empty list, by owing
   ``NK_NONE_PENDING`` and an ACK.

   A send arms the timer too, because the walk cannot know the packets sent
   after it. A send to an empty send-order list arms it for the earlier of
   ``rto_min_ns`` and ``probe_min_ns`` after the send, which comes no later
   than the packet's own timeout and probe time, and the walk at that time
   works out the exact deadline. When ``retx_timer_armed`` is set, the base
   trails and the lost-NACK time comes first, the send leaves the timer
   alone, because the last walk armed it for that time. A send behind
   packets in flight arms only while ``retx_timer_armed`` is clear, and then
   for the present, so that a walk finds the new tail's probe time. Every
   send sets the flag. A walk clears it when it stops with the tail reported
   received (its deadline then holds no probe time), when it leaves only
   the retransmit list (whose resends arm the timer), and when it leaves
   nothing with the base level. The scheduler's check of the lost-NACK time
   runs a cycle behind ``now``, so a lost-NACK time within a cycle of the
   send's own deadline gives way to it.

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
   A push in ``ITT_RESYNC_WAIT`` is reported where the walk reaches it, but
   it stays on the ITT list, because ``rnr_q`` still links through it. The
   walk writes it ``ITT_RESYNC_REPORTED`` and stops there, and answers
   ``isz_loss`` only once that write is accepted. The scheduler sends the
   resync and writes the entry ``ITT_REPORTED``, which a later walk frees
   without a report.

ULP answer (``isz_txn``)
   Read the TTT entry named by the answer, drop it if its tag differs or it
   is free, acquire its connection, read it again, and apply the answer.
   Push success sets the acknowledged bit and owes an ACK. Push RNR and CIE
   put the entry on the NACK list and owe the NACK. Pull success and pull
   CIE queue pull data. Pull RNR puts the entry on the target RNR queue and
   arms the RNR timer. A CLOSED entry is freed with no other effect.

Rate result (``isz_rate_port``)
   The rate table in the scheduler is written directly by the engine. The
   rate port acquires the connection, writes the congestion state except the
   targets if the generation still matches, clears ``pending``, and on
   ``retrigger`` sends one more event from the stored sample and the state
   just written. Each result becomes eligible for
   its acquire 6 cycles after it arrives (``ACQUIRE_DELAY``). The same
   result may wake the connection in the scheduler, and the delay lets that
   transmit acquire be admitted first, so the decision does not wait behind
   the rate port's own hold. Its view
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
   or ``ST_RECLAIMED`` and freed, with a pull credit for a pull. A teardown
   completes an entry in ``ITT_RESYNC_WAIT`` or ``ITT_COMPLETE`` with its
   own status and code instead, because its outcome came first. A TTT
   entry is written ``TTT_FREE`` and then freed. A descriptor is freed. A
   walk with entries left re-queues itself. Once the lists are empty, the
   walk cancels the four timers, clears the lists and flags in SND, RCV and
   TXN, and sets IDLE after a teardown or ERROR after a reclaim.

Transaction sublayer
--------------------

``isz_txn`` shares one context port (``PORT_ULP``) among five engines and
serves the completion walk of ``isz_loss``. An engine acquires through a
round-robin arbiter, and a queue of engine numbers hands each grant to the
engine that asked, in acquire order. Releases are arbitrated one a cycle and
registered before they leave the unit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Work
   * - ``isz_txn``
     - Context port and pool port arbitration, output queues, counters
   * - ``isz_txn_request``
     - ULP requests
   * - ``isz_txn_answer``
     - ULP answers
   * - ``isz_txn_held``
     - Held-list walks
   * - ``isz_txn_rnr``
     - RNR timer fires
   * - ``isz_txn_reclaim``
     - Teardown and reclaim walks, reclaim timer fires
   * - ``isz_txn_complete``
     - Completion walk
   * - ``isz_txn_queue``
     - Output FIFO shared by several writers

Context views
   The ULP port sees CTL, SND, RWIN, RCV and TXN (``VIEW_ULP``). Its
   ``gnt_ctx`` and ``rel_ctx`` carry ``isz_txn_pkg::ulp_view_t``, which
   holds these segments in context order, and ``isz_transport`` converts
   them to and from ``ctx_t`` at the instance. The completion walk takes
   ``walk_view_t`` (TXN, PEER and CTL) from the context that ``isz_loss``
   holds.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Engine
     - Reads
     - Releases
   * - Request
     - CTL state, TXN
     - TXN
   * - Answer
     - CTL ordered flag, RWIN, RCV, TXN
     - RWIN, RCV, TXN
   * - Held-list walk
     - CTL, RCV, TXN
     - RCV, TXN
   * - RNR
     - CTL, RCV, TXN
     - TXN
   * - Teardown and reclaim
     - CTL, SND, RCV, TXN
     - CTL, SND, RCV, TXN

Granted views
   The request and answer engines acquire ahead, so up to four grants of
   each can wait while an earlier one is applied. They write each granted
   view into a RAM of four entries and copy the one they apply into their
   stage registers. The answer engine also keeps its answers in a RAM
   until the decision, and reads both RAMs at the decide pointer, which is
   never less than four cycles after the write, so the RAMs need no bypass.
   The held-list walk, the RNR engine and the reclaim walk work on one
   connection at a time and keep its view in their walk registers.

Output queues
   A writer pushes into a shared output FIFO without a ready signal and
   holds credits for its own share of the entries. ``isz_txn_queue``
   therefore keeps each writer's entries in a FIFO sized to that share,
   and a queue of writer numbers gives the order of the output. A share of
   more than 64 bits is placed in a RAM, and a smaller one stays in flops. A RAM returns the old word in the cycle
   after a write, so one bypass register at the output holds an entry that
   becomes the head of the queue in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Queue
     - Writers and shares
     - Entry
   * - Deliveries
     - receive processor ``CREDITS``, held-list walk 8, RNR 2
     - ``dlv_t``
   * - Completions
     - receive processor ``CREDITS``, request 6, completion walk 8,
       reclaim 8
     - ``cpl_t``
   * - Timer arms
     - answer 4, RNR 2, request 6, reclaim 8
     - ``arm_t``
   * - Wakes
     - request 6, answer 4, RNR 2
     - ``wake_t``
   * - ITT frees
     - request 6, completion walk 8, reclaim 8
     - index and pull flag
   * - TTT frees
     - answer 4, held-list walk 8, reclaim 8
     - index

Receive processor
-----------------

``isz_rx_proc`` takes one header a cycle through an intake and four stages.
The intake assembles the header and computes what needs no context: the
deadlines, the RTT partial, the RNR delay in ns and the output slots the
packet may fill. It writes the whole event once into one of 16 places of the
event RAM, where it stays until it leaves stage C or is dropped for lack of
ULP credit. The waiting and acquired queues carry only the place, the
header fields that place the packet in its window (``rx_key_t``) and the
output slots.

The intake also enters each ending NACK (a CIE NACK, or an RNR NACK of
attempt 7) in a four-entry table of connection and ITT index as its beat is
taken, and removes it, in order, when the NACK leaves stage C. The
scheduler's build stage reads the table from the next cycle on. While the
table is full the intake holds the stream.

Grants arrive in acquire order and fill eight grant slots in turn. Each
grant is written to two RAMs, one with the fields that place the packet
(``rx_place_t``: RWIN, the three peer bases and ``srtt``) and one with the
whole view. Every segment is read, so the receive view is the whole
context (``isz_pkg::ctx_t``). No other copy of a granted view is kept until stage C has
decided, and stage D then holds the changed view until the release.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - A
     - Places the PSN in its window, subtracts the peer bases and the
       residence, adds the RNR delay to the time, reads the PSN map and,
       for pull data, pull resyncs and RNR or CIE NACKs, the ITT entry
   * - B
     - Follows the PSN map and reads the TTT entry for a push retry, a
       resync of a received PSN or a resync below the request base. A spare
       place takes the event from stage A when B stalls, so stage A moves
       on a registered room.
   * - C
     - Decides with the whole event and view, in ``isz_rx_recv::decide``
       for data, pull requests, resyncs and NACK queries, and in
       ``isz_rx_ack::decide`` for ACKs and NACKs
   * - D
     - Writes the pools and the PSN map, pushes the outputs in its first
       cycle, advances the windows and releases once every pool write has
       been accepted

Stage A reads the placing fields of its next slot on every cycle, and a
grant written to that slot in the same cycle is passed around the RAM. The
event RAM and the view RAM are read as stage B hands over, and their
outputs are the registers of stage C, which hold their word while C stalls.
Stage D keeps the writes and the view until the release. The outputs and the
map write are used only in its first cycle, so their register loads on every
clock.

The two decisions are functions in the packages ``isz_rx_recv`` and
``isz_rx_ack`` rather than modules, so synthesis keeps only the result
fields that are used. Each field of the result is taken from the decision
that can change it. Only the TXN segment, the ITT write, the follow-up,
wake and ACK timer requests, the mask and the counters are selected by
packet type. In simulation, an assertion compares the result with a plain
select of the two.

.. list-table::
   :header-rows: 1
   :widths: 24 22 34 20

   * - RAM
     - Size
     - Contents
     - Read by
   * - waiting and acquired queues
     - 8 x 248, 8 x 240
     - Place, placing fields and output slots
     - intake, stage A
   * - events
     - 16 x 791
     - Whole event
     - stage C
   * - slot places
     - 8 x 456
     - RWIN, peer bases, ``srtt``
     - stage A
   * - slot views
     - 8 x 1,858
     - Receive view
     - stage C
   * - data and request maps
     - conns x 128 x 13, conns x 32 x 13
     - TTT index of each PSN in the window
     - stage A
   * - ITT and TTT responses
     - 4 x 258, 4 x 379
     - Pool responses in request order
     - stage C
   * - rate events, ACK and reclaim arms
     - 16 x 261, 16 x 78, 16 x 78
     - Output queues
     - the ports
   * - follow-up notes
     - 16 x 102
     - Order-wait notes and retry receipts of the follow-up queue
     - the port

The output queues in RAM have 16 places so that every pointer value is an
address, and the reservations keep them at ten entries. The follow-up queue
keeps the connection and note flag of each entry in flops, because a
follow-up merges into a waiting one of the same connection. A retry receipt
counts as a note.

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
   * - ``isz_timer_wheel_order``
     - Merge of the four units' request queues in front of the wheel, in
       ``isz_transport``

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

Request order
   The arms and cancels of one timer can come from different units, each
   decided under its own lock of the connection, and they must reach the
   wheel in the order of those locks. A cancel from loss recovery that
   overtook the scheduler's next arm would leave packets in flight with no
   timer. Every unit therefore queues a request no later than the release
   of the lock it was decided under, and stamps it with the cycle count of
   ``isz_timer_wheel_order`` (``arm_t.order``). The merge passes the oldest
   of the four queue heads, the lower source on a tie, so the wheel takes
   requests in the order they were queued. This holds because every queue
   shows a request in the cycle after its push, and two requests of one
   timer are a lock handoff apart, so they never tie. The stamps are 16
   bits and compared modulo 2\ :sup:`16`, and an assertion checks that no
   request waits half that range. The receive processor has two queues of
   its own and offers the older head in the same way.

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
