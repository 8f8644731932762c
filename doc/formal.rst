Formal proofs
=============

The common parts in ``rtl/common`` are proved with SymbiYosys at small sizes.
Each part has a property module in ``formal/`` that is bound into it with
``bind``, so the RTL carries no proof code. The same files are compiled into
the common unit testbenches in ``dv/unit/common``, where Verilator checks
every property as a concurrent assertion on every cycle of the random tests.
Yosys reads only a clocked ``assert property`` of one expression, so each
property is written in that form and is the same text in both tools. The
testbench cases that run them are the FIFOs of depth 1, 2 and 5, the skid
buffer, the free lists of 20 and 1,024 entries and the arbiters of 1 and 5
requesters.

Running the proofs
------------------

You run the proofs with ``make formal``. It lints the property files with
Verilator ``-Wall`` and slang, then runs each ``formal/*.sby`` file with the
bitwuzla engine and prints one line per task. The work folders and logs are
in ``build/formal/``. The target fails if a tool is missing, a task does not
end in ``PASS``, or a proof is undecided. It takes about 40 s.

Each proof is a k-induction (SymbiYosys mode ``prove``). A pass holds for
every reachable state at that size, not only to the depth given, which is
the length of the base case and the induction step. The proofs start in
reset and leave every input free except for the assumptions listed below.

How the properties are stated
-----------------------------

Order and loss are checked by following one entry. On any push the checker
can choose to follow the entry, and it records the entry's data and its
position in the push count. When the pop count reaches that position, the
output must carry the recorded data. Because the choice is free in the
proof, this covers every entry, so nothing is lost, duplicated or reordered.
In simulation the choice is random on each push.

The free list is checked by counting. The checker keeps the set of indices
handed out, and it counts every copy of each index in the list storage, in
the read in flight and in the prefetch buffer. After the sweep each index
must be handed out or held exactly once. In a proof the count reads the list
RAM itself. In simulation it reads a copy written from the RAM's write port,
because the large build keeps its list in macros.

The arbiter is checked by counting, for each request that stays up, the
grants that go to others before it is served.

Properties
----------

.. list-table:: Proved properties, all by ``make formal``
   :header-rows: 1
   :widths: 16 26 34 12 12

   * - Part
     - Property
     - Statement
     - Kind
     - Result
   * - ``isz_fifo``
     - ``a_level_counts``
     - ``level`` equals pushes minus pops and never exceeds ``DEPTH``
     - prove, depth 6, ``DEPTH`` 1, 3 and 4
     - proved
   * - ``isz_fifo``
     - ``a_followed_held``, ``a_order``
     - An entry pushed as the n-th leaves as the n-th pop with its data
     - prove, depth 6, ``DEPTH`` 1, 3 and 4
     - proved
   * - ``isz_fifo``
     - ``a_valid_when_held``, ``a_ready_when_room``
     - ``m_valid`` is high exactly when an entry is held, ``s_ready`` exactly
       when there is room, from the second cycle after reset
     - prove, depth 6, ``DEPTH`` 1, 3 and 4
     - proved
   * - ``isz_skid``
     - ``a_count_held``, ``a_followed_held``, ``a_order``
     - At most two entries are held and they leave in order with their data
     - prove, depth 6
     - proved
   * - ``isz_skid``
     - ``a_valid_when_held``, ``a_ready_when_room``
     - As for the FIFO, with room for two entries
     - prove, depth 6
     - proved
   * - ``isz_freelist``
     - ``a_alloc_unique``, ``a_alloc_in_range``
     - No index is handed out while it is already out, and every index
       handed out is below ``DEPTH``
     - prove, depth 6, ``DEPTH`` 4 and 5
     - proved
   * - ``isz_freelist``
     - ``a_held_once``, ``a_level_counts``
     - After the sweep every index is handed out or held exactly once, and
       ``level`` plus the indices out equals ``DEPTH``
     - prove, depth 6, ``DEPTH`` 4 and 5
     - proved
   * - ``isz_freelist``
     - ``a_offer_within``
     - With ``level`` above zero, ``alloc_valid`` is high within 3 cycles
     - prove, depth 6, ``DEPTH`` 4 and 5
     - proved
   * - ``isz_rr_arb``
     - ``a_grant_one_hot``, ``a_grant_requested``, ``a_grant_when_requested``
     - At most one grant, only to a requester, and one whenever any request
       is up
     - prove, depth 4, ``N`` 1, 3, 4 and 5
     - proved
   * - ``isz_rr_arb``
     - ``a_wait_bounded``
     - A request that stays up is served before ``N - 1`` grants go to
       others
     - prove, depth 4, ``N`` 1, 3, 4 and 5
     - proved

The properties below are lemmas that make the induction step go through.
They are proved and checked in simulation like the rest.

.. list-table:: Induction lemmas
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Lemmas
   * - ``isz_fifo``
     - ``a_pointers_in_range``, ``a_write_slot`` (the write pointer sits
       ``level`` entries past the read pointer), ``a_followed_stored`` (the
       followed entry's data is in its slot)
   * - ``isz_skid``
     - ``a_followed_stored``
   * - ``isz_freelist``
     - ``a_ring``, ``a_ring_tail`` (head, tail, stored and level agree),
       ``a_nothing_out_before_init``
   * - ``isz_rr_arb``
     - ``a_eligible_upper`` (the mask is the bits above one position),
       ``a_waits_behind_pointer`` (a wait plus the distance from the
       pointer is at most ``N - 1``)

The bound of 3 cycles in ``a_offer_within`` is tight. With a bound of 2, a
bounded check at ``DEPTH`` 4 finds a trace that breaks it at step 12.

Assumptions
-----------

.. list-table:: Assumptions on the inputs
   :header-rows: 1
   :widths: 20 30 50

   * - Part
     - Assumption
     - Reason
   * - every part
     - ``m_reset_first``
     - The first cycle is in reset. This assumption is made only in the
       proof.
   * - ``isz_freelist``
     - ``m_free_owned``
     - An index is freed only after the sweep, only if it is below
       ``DEPTH`` and only while it is handed out. This is the caller's side
       of the interface, and simulation checks it as an assertion.
   * - ``isz_rr_arb``
     - ``m_advance_granted``
     - ``advance`` is raised only with a grant, as ``a_advance_with_grant``
       in the RTL requires. Simulation checks it as an assertion.

Limits
------

The proofs use small sizes only. The parts are written for any size, but a
fault that shows only at a large ``DEPTH`` or ``N`` (a counter that wraps,
for example) is not covered. The RAM wrappers, the reset synchronizer and the
macro build of the RAM wrappers have no proof. No unit outside
``rtl/common`` has a proof yet, and the context store's lock ownership (at
most one holder per connection) is not proved.

To check that the properties can fail, faults were planted by hand in copies
of the parts. A read pointer that does not move on a simultaneous push and
pop, a grant mask that keeps the winner, a skid buffer that reloads from the
input instead of the spare, and a free list that ends its sweep one index
early or reads into a full prefetch buffer were each reported as failed or
undecided, which ``make formal`` counts as a failure.
