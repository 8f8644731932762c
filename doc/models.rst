Protocol and context-store models
=================================

Two Murphi models check the parts of the design where requests meet on shared
state. ``model/protocol.m`` holds the message protocol between two ends of a
connection, and ``model/ctx_store.m`` holds one context-store slice, cycle by
cycle. Both are checked with rumur, which explores every reachable state.
They run outside CI.

Running the models
------------------

You run both models with ``make model``, which calls ``model/run.sh``. The
script generates each verifier with rumur, compiles it with
``cc -O2 -mcx16 -lpthread`` and runs it in ``build/model/``. It prints one
line per check with the states explored and the wall time, and it exits
non-zero if any check finds an error, a deadlock or a liveness violation, or
runs longer than 300 s. The full output of a check, with its counterexample
trace when there is one, is in ``build/model/<check>.log``. rumur comes from
the Debian package of the same name.

The protocol model is checked twice, side by side. The ``protocol`` check
uses the constants in the file. The ``protocol_outstanding`` check gives the
initiator three ITT entries and allows one fault, so that three transactions
can be outstanding at once.

.. list-table:: Results of ``make model`` on the 8-core development machine
   :header-rows: 1
   :widths: 24 16 14 46

   * - Check
     - States
     - Wall time
     - Result
   * - ``protocol``
     - 2,533,662
     - 82 s
     - No error, liveness holds
   * - ``protocol_outstanding``
     - 2,098,530
     - 66 s
     - No error, liveness holds
   * - ``ctx_store``
     - 1,566,330
     - 20 s
     - No error, every grant within 15 cycles

The protocol figures come from one run of ``make model`` after the direct
port, the views and the write stage were added to the context-store model,
while a CI run kept the machine busy. The ``ctx_store`` figure comes from a
run of its verifier alone after port 0 was made a passing port, with the
machine under a load of about 27 from other simulations, which is why it
took 20 s where the previous version took 4 s. The two protocol checks run at the same time. More than half of a protocol check's time goes into
proving the liveness property after the states have been explored.

Protocol model
--------------

The model has two ends of one connection. End A is the initiator and end B
the target, so A's data window carries pushes, A's request window carries
pull requests and B's data window carries pull data. A's ULP posts three
transactions, and each is a push or a pull. The connection is ordered or
unordered, and one search covers both. The network holds two messages
at a time, delivers them in any order, and can lose or duplicate any of them.
Every timer (retransmit at either end, NACK query, pull redelivery) can
expire at any time.

A run has a budget of faults. A lost or duplicated message is a fault, and so
is a timer that expires while an answer to its packet, or any ACK, is still
in the network. Once the budget is spent the network is reliable and the
timers are slow. Without a budget, two transactions already gave more than
19 million states before the check was stopped.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 40 20 40

   * - Item
     - Value
     - Note
   * - Transactions
     - 3
     - Any mix of pushes and pulls
   * - Data and request windows
     - 4
     - Never full with three transactions
   * - PSN and RSN space
     - 16
     - Both start at 15, so both wrap
   * - Retransmit limit
     - 1
     - The second expiry exhausts a packet
   * - RNR answers per request
     - 1
     - Attempts 0 and 1
   * - ITT entries, push reserve
     - 2, 1
     - One pull at a time, and the third transaction reuses an ITT entry
   * - TTT entries
     - 3
     - Never short
   * - Messages in flight
     - 2
     -
   * - Faults per run
     - 2
     - 1 in ``protocol_outstanding``, which has 3 ITT entries

The model checks these properties:

* Every transaction completes exactly once, and on an ordered connection in
  RSN order.
* On an ordered connection, first deliveries come in RSN order, and no
  request is delivered while an earlier one waits for an RNR retry.
* No PSN reaches the target ULP twice, except as an accepted RNR retry, and a
  PSN that a resync closed never reaches it.
* From every reachable state, a state can be reached in which every
  transaction has completed, every ITT, TTT and descriptor entry is free, and
  the held and NACK lists are empty. This is the liveness property. A state
  with no move left that is not such a state is reported as a deadlock.
* A message that its receiver cannot expect stops the check. Examples are a
  PSN above the window, an ACK for a PSN never sent, a NACK for a
  transaction never posted, an out-of-window NACK, and an RNR retry of a PSN
  that was never received.

An ACK is sent at once after each event that owes one, with the full bases
and bitmaps. That covers coalescing, because an ACK sent later only reports
more. An ACK in flight that a newer delivered ACK covers is removed, since
delivering it could change nothing.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Traffic from B to A and a second connection. Each would multiply the
  state count by about the size of the present model.
* Full windows. With three transactions and windows of four, no window
  fills, and a correct sender never causes an out-of-window NACK.
* Pool shortage at the target and the descriptor pool. The TTT pool never
  runs short, so drops for want of a TTT entry or a delivery slot and
  ``ttt_order_reserve`` are not exercised.
* The ERROR state. A resync is resent until it is acknowledged, without a
  limit. If a resync could put the connection in ERROR, the search could
  leave any stuck state that way and the liveness check would prove little.
* An ORDER-WAIT refusal of a resync, which needs three transactions
  outstanding and two faults. The refusal of an RNR retry is reached in both
  checks, and that of a first copy in ``protocol_outstanding``.
* Teardown, reclaim, allocation tags, congestion control, pacing, timer
  values, the NACK slots that keep only the last owed NACK of a kind, the
  error queue and counters.

Decisions taken for the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules were needed and are the ones the interface specification states,
except where noted.

* A query answered with ``NK_NONE_PENDING`` also owes an ACK. In the model
  the ACK travels in the same message. Without it, a push whose final ACK is
  lost never completes (``model_lost_final_ack.txt``).
* On an ordered connection the ULP answers in delivery order. When it answers
  RNR for a request, it must answer RNR for every later request of the
  connection that it already holds, and for no other. The specification asks
  for RNR on every later delivery until the request is delivered again. That
  rule stalls the connection for good when a resync closes the RNR'd request
  (``model_rnr_blocker_closed.txt``).
* A push NACKED for RNR and a pull waiting for redelivery block an ordered
  connection. A blocker delivered again keeps the block until the ULP answers
  it other than RNR, and the block then passes to the next such request, as
  it does when a resync closes the blocker. A retry of any other request is
  refused with ORDER-WAIT. A CIE answer does not block.
* A resync for a held request turns it into a placeholder, which is freed
  when delivery reaches it.
* A copy whose attempt equals the attempt last accepted, while the entry is
  still with the ULP, reports the retry receipt again.
* Pull data is acknowledged when it arrives at the initiator.
* A resync on the request window is finished when its PSN is reported
  received.
* A pull request that reaches the retransmit limit after its pull has
  completed still becomes a resync, and the pull does not complete again.
* Pull data that is queued or in flight when a resync closes its pull
  request is still sent. The initiator acknowledges it and drops it.
* An ORDER-WAIT NACK names the refused copy by PSN, RSN and attempt, or as a
  resync, and the initiator applies it only to that copy.

Context-store model
-------------------

The model has one slice with two cache lines, three connections and three
client ports. Connections 0 and 2 share one SRAM bank and connection 1 has
the other. Each port can have two acquires outstanding, and a run has three
acquires in all. A context has two segments, and a release writes any subset
of them. A client holds a lock for one or two cycles. Ports 0 and 1 see one segment each, and port 2 is the direct port, which
sees both and stands for the configuration client. Port 0 is the passing
port and stands for the transmit client. A release of ports 0
and 1 first parks, as it does in the port's release buffer, and a write
stage writes one parked release a cycle into its line. The direct port
writes its release into the line in its own cycle, and the write stage then
leaves the segments it takes for the next cycle.

Each cycle, every port first chooses its inputs (a new acquire, a release and
its mask). The clock step then does the following, in this order:

1. Grants are decided from the state at the start of the cycle. A port gets a
   grant when it holds no lock and has no parked release, its oldest acquire
   heads the waiter queue of its line, and the line is filled and unlocked.
   The passing port may instead be granted any admitted acquire that heads
   its line's queue, provided no older acquire of the port is for the same
   connection. The model chooses among such acquires freely, and grants one
   whenever one qualifies.
2. Each bank retires the fills whose latency has run out and serves the
   oldest operation in its queue. Fill data arrives two cycles after the
   bank access.
3. One acquire is admitted, chosen round robin among the ports by their
   oldest unadmitted acquire. A hit joins the line's waiter queue. A miss
   takes an empty line, or else the least recently used line that is
   unlocked and has no waiters. A dirty victim queues its write-back ahead of
   the fill. When no line qualifies, admission stalls, and the same acquire
   is tried first in the next cycle.
4. One parked release, any of them, is written into its line. It sets the
   line's segments and dirty bits and unlocks the line.
5. This cycle's releases park. Until a release is written, only its parked
   copy holds the new segments, and its line stays locked.
6. The grants decided in step 1 take effect, and the new acquires join their
   ports' queues.

A release parked in one cycle is written at the earliest in the next, and
the next waiter can be granted in the cycle after that. There is no other
bypass.

The model checks these properties:

* Ownership. A connection never has two holders. A locked line always has a
  holder or a parked release, and a parked release always finds its line
  locked, so its line is neither granted nor chosen as a victim.
* Data. Every grant returns the segments of the connection's last release.
  Each copy of a segment (line, write-back queue, SRAM) carries a flag that
  says whether it holds the latest value.
* Order. Grants for a connection come in admission order. Grants to ports 1
  and 2 come in their request order, and grants to the passing port in its
  request order per connection.
* Progress. Every acquire is granted within 15 cycles of the cycle in which
  it was presented. Checks with a limit of 14 cycles fail, so 15 is the
  worst case at this size. Before port 0 could pass, the worst case was 16. The bound also rules out deadlock, since each run
  has a finite number of acquires.
* A connection sits in at most one line.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* The second slice, 16 lines, six ports, holds of up to 8 cycles and four
  banks. The 15-cycle bound holds for this size only.
* A fourth acquire. With four acquires and parked releases the check
  explored more than 27 million states and ran past five minutes, so a run
  has three. Four acquires were checked before releases parked, with a
  bound of 16 cycles.
* Grants to a port with a parked release. In the design a port can be
  granted another connection while one of its releases waits, and in the
  model it cannot.
* The init sweep, reset, the line RAMs and the clients' own pipelines.
* Any arbitration other than round robin for admission.

Decisions taken for the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A bank serves its operations in the order they were queued, so a fill
  never passes an older write-back of the same connection. A bank that
  served fills first returned stale data (``model_fill_passes_write_back.txt``).
* A stalled admission holds the slice's single admission slot. No other
  port's acquire, hit or miss, is admitted until the stalled one is.
* A port that holds a lock gets no grant until it releases.
* The least recently used line is the one granted or allocated least
  recently.

Counterexamples
---------------

Each counterexample that showed a real issue is kept as a test case in
``dv/tests/cases/``.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Case
     - Model
     - Issue
   * - ``model_lost_final_ack.txt``
     - Protocol
     - A lost final ACK left a push incomplete while queries drew only
       ``NK_NONE_PENDING``. Fixed by the ACK owed with it.
   * - ``model_rnr_blocker_closed.txt``
     - Protocol
     - After a resync closed an RNR'd request on an ordered connection, a ULP
       bound to refuse every later delivery stalled the connection. Fixed by
       limiting the obligation to the requests it already holds.
   * - ``model_fill_passes_write_back.txt``
     - Context store
     - A fill that passed an older write-back of its connection returned
       stale segments. Fixed by serving each bank in order.
