The rate-update engine (``isz_rue``) turns one congestion event of a
connection into that connection's new congestion state, congestion window and
pacing interval. It keeps no state of its own. Each event carries the
connection's 128-bit congestion state, and each result carries the state to
write back, so the engine can take an event every cycle, for any mix of
connections, and return its result exactly 16 cycles later.

Every connection has two windows. The fabric window follows the delay that
packets see in the network, and the endpoint window follows the delay that
they see inside the peer (its residence time). Each window grows additively
while its delay is below its target and shrinks in proportion to the excess
delay while it is above, at most once per round trip. The congestion window
is the smaller of the two. When it falls below one packet the connection is
paced instead, at one packet per ``RTT / cwnd``.

Events and results
^^^^^^^^^^^^^^^^^^

An event (``rue_evt_t``) is accepted whenever ``evt_valid`` and ``evt_ready``
are both high at a clock edge. ``evt_ready`` is low while ``rst_n`` is
asserted and in the first cycle after it, and high at all other times. There
is no back-pressure on results: ``res_valid`` is high for one cycle, 16 cycles
after the event was accepted, and results leave in event order. A reset drops
every event in flight.

.. list-table:: Event fields, most significant first
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``conn``
     - 11
     - Connection, returned in the result
   * - ``gen``
     - 8
     - Connection generation, returned in the result
   * - ``kind``
     - 2
     - ``RUE_ACK`` (0), ``RUE_NACK`` (1) or ``RUE_RETRANSMIT`` (2). Only an
       ``NK_RNR`` NACK below attempt 7 that matches a waiting push makes a
       NACK event. Other NACKs make none.
   * - ``acked``
     - 16
     - PSNs by which this ACK moves the peer's received base of the data
       window. Counts above 255 are used as 255.
   * - ``t1``
     - 32
     - Send time echoed by the peer, in ns, low 32 bits of the NIC time. A
       NACK echoes no send time, so a NACK event carries the ``t1``,
       ``rx_time`` and ``residence`` of the connection's last ACK.
   * - ``rx_time``
     - 32
     - Receive time of the ACK, in ns, low 32 bits. For a retransmit event,
       the time of the retransmission.
   * - ``residence``
     - 32
     - Residence time reported by the peer in the ACK, in ns
   * - ``state``
     - 128
     - Congestion state of the connection, see below

.. list-table:: Result fields, most significant first
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``conn``, ``gen``
     - 11, 8
     - Copied from the event
   * - ``state``
     - 128
     - New congestion state
   * - ``cwnd``
     - 24
     - Congestion window, UQ8.16 packets
   * - ``pace``
     - 24
     - Pacing interval in ns, zero when ``paced`` is low
   * - ``paced``
     - 1
     - The congestion window is below one packet and the connection is paced

.. list-table:: Congestion state (``cc_state_t``), most significant first
   :header-rows: 1
   :widths: 22 8 70

   * - Field
     - Bits
     - Meaning
   * - ``fabric_cwnd``
     - 24
     - Fabric window, UQ8.16 packets
   * - ``endpoint_cwnd``
     - 24
     - Endpoint window, UQ8.16 packets
   * - ``last_decrease``
     - 32
     - Time of the last decrease, in ns, low 32 bits
   * - ``rtt``
     - 20
     - Round-trip time estimate in ns. Zero means no sample yet.
   * - ``fabric_target``
     - 14
     - Fabric delay target in units of 8 ns
   * - ``endpoint_target``
     - 14
     - Endpoint delay target in units of 8 ns

A set-up command writes both windows with ``CMD_CWND[23:0]``, the targets with
``CMD_FABRIC_TARGET[13:0]`` and ``CMD_ENDPOINT_TARGET[13:0]``, and clears
``last_decrease`` and ``rtt``. A modify command writes only the targets.

Parameters
^^^^^^^^^^

The parameters are shared by all connections and live in five registers
from 0x0300. Change them only while no event is in flight, because an event
reads them at several stages of the pipeline. You must keep
``cwnd_min`` at least 1 and at most one packet, and ``cwnd_max`` at least one
packet.

.. list-table:: Rate-update parameter registers
   :header-rows: 1
   :widths: 10 22 12 30 26

   * - Offset
     - Field
     - Bits
     - Format
     - Default
   * - 0x0300
     - ``cwnd_min``
     - [23:0]
     - UQ8.16 packets
     - 1,024 (1/64 packet)
   * - 0x0304
     - ``cwnd_max``
     - [23:0]
     - UQ8.16 packets
     - 8,388,608 (128 packets)
   * - 0x0308
     - ``additive_increase``
     - [15:0]
     - UQ4.12 packets per round trip
     - 4,096 (1 packet)
   * - 0x0308
     - ``max_decrease``
     - [31:16]
     - UQ0.16 fraction of the window
     - 32,768 (one half)
   * - 0x030C
     - ``fabric_gain``
     - [15:0]
     - Decrease per ns of excess delay, in units of 2\ :sup:`-24`
     - 671 (0.04 per µs)
   * - 0x030C
     - ``endpoint_gain``
     - [31:16]
     - Decrease per ns of excess delay, in units of 2\ :sup:`-24`
     - 1,342 (0.08 per µs)
   * - 0x0310
     - ``once_per_rtt``
     - [0]
     - 1: a window decreases at most once per round trip
     - 1

All other bits of these registers are reserved and ignored.

Update rules
^^^^^^^^^^^^

The rules below are written on the integer values of the fields, so each
quantity is in the unit of its format: windows in 2\ :sup:`-16` packets,
times and delays in ns, ``additive_increase`` in 2\ :sup:`-12` packets and
fractions in 2\ :sup:`-16`. ``s32(x)`` is ``x`` modulo 2\ :sup:`32` read as a
signed 32-bit number, ``⌊x⌋`` rounds down and ``clamp(x)`` limits ``x`` to
[``cwnd_min``, ``cwnd_max``].

Delays and round-trip sample
   The fabric delay is ``Df = max(s32(rx_time − t1 − residence), 0)`` and the
   endpoint delay is ``De = residence``. The round-trip sample is
   ``S = s32(rx_time − t1)`` limited to [0, 2\ :sup:`20` − 1].

Targets and excess
   The targets in ns are ``Tf = 8 × fabric_target`` and
   ``Te = 8 × endpoint_target``. A window is below its target when
   ``D < T``. Otherwise its excess is ``E = min(D − T, 65,535)``, and its
   decrease fraction is ``m = min(⌊gain × E / 2^8⌋, max_decrease)``. A
   retransmit event always uses ``m = max_decrease``.

Decrease permission
   A window may decrease when ``once_per_rtt`` is 0 or when
   ``(rx_time − last_decrease) mod 2^32 ≥ rtt``, with the ``rtt`` of the
   event's state.

Window action
   Each window takes one action, chosen from the event kind:

   .. list-table::
      :header-rows: 1
      :widths: 22 39 39

      * - Kind
        - Window below its target
        - Window at or above its target
      * - ``RUE_ACK``
        - Increase
        - Decrease if permitted, else hold
      * - ``RUE_NACK``
        - Hold
        - Decrease if permitted, else hold
      * - ``RUE_RETRANSMIT``
        - Decrease if permitted, else hold
        - Decrease if permitted, else hold

   A NACK is a delay sample that never grows a window, and a retransmit
   ignores the delays and applies the maximum decrease.

NACK events
   The block makes a rate event for an RNR NACK that it retries. The event
   repeats the ``t1``, ``rx_time`` and ``residence`` of the last ACK of the
   connection (a BACK or EACK accepted since its set-up), so it gives the
   same delays and round-trip sample as that ACK. A NACK that arrives before
   the first ACK of the connection makes no event.

Increase
   Let ``W0 = clamp(min(fabric_cwnd, endpoint_cwnd))`` be the congestion
   window before the event, ``n = min(acked, 255)`` and
   ``A = additive_increase × n``. Below one packet (``W0 < 2^16``) the
   increase is ``I = 16 × A``, so the window grows by ``additive_increase``
   per acknowledged packet. From one packet up it is
   ``I = min(round(A × 2^20 / trunc16(W0)), 2^24 − 1)``, so a window grows by
   about ``additive_increase`` per round trip. ``trunc16(x)`` keeps the 16
   bits of ``x`` from its highest set bit down and clears the bits below
   them. Both
   windows use the same increase, because the acknowledgement rate follows the
   congestion window rather than either window alone.

New windows and state
   An increased window is ``clamp(W + I)``, a decreased one is
   ``clamp(W − ⌊W × m / 2^16⌋)`` and a held one is ``clamp(W)``.
   ``last_decrease`` becomes ``rx_time`` if either window decreased and is
   kept otherwise. For an ACK or a NACK the estimate becomes ``S`` when
   ``rtt`` is zero and ``rtt + ⌊(S − rtt) / 8⌋`` otherwise. A retransmit
   keeps ``rtt``. The targets are copied.

Congestion window and pacing
   ``cwnd = min(fabric_cwnd, endpoint_cwnd)`` of the new state, and ``paced``
   is ``cwnd < 2^16``. A paced connection gets
   ``pace = min(round(rtt × 2^16 / cwnd), 2^24 − 1)`` with the new ``rtt``.
   A zero ``rtt`` gives a zero interval, and a zero ``cwnd`` gives
   2\ :sup:`24` − 1. An unpaced connection gets ``pace = 0``.

``round(x)`` rounds to the nearest integer, halves up. The two divisions are
the only steps that are not exact in the hardware, as described next.

Accuracy and the reference
^^^^^^^^^^^^^^^^^^^^^^^^^^

The reference against which the engine is verified evaluates the rules above
with integer arithmetic, except for the two quotients ``A × 2^20 /
trunc16(W0)`` and ``rtt × 2^16 / cwnd``, which it computes in IEEE double
precision before rounding half up. The engine forms those two quotients from
a reciprocal seed and one Newton step. Its ``fabric_cwnd``, ``endpoint_cwnd``,
``cwnd`` and ``pace`` are within one LSB of the reference, and every other
result field is equal to it.

Implementation
^^^^^^^^^^^^^^

The pipeline has 16 register stages, and no stage holds more than one 32-bit
add or one 16 × 16 multiply on any path. The increase divide starts in stage
3, as soon as the old congestion window is known, and the pacing divide
starts in stage 10. A window that ends below one packet never depends on the
increase divide, because a window of one packet or more that grows stays at
one packet or more, so the two divides run side by side.

Each divide normalizes the divisor to a 16-bit mantissa ``m`` in
[2\ :sup:`15`, 2\ :sup:`16`) and looks up a seed in a 4,096-entry table,
``seed(i) = round(2^31 / (2^15 + 8i + 3.5))`` indexed by bits [14:3] of
``m``. The seed is within 2\ :sup:`-13` of ``2^31 / m``. One Newton step,
applied to the product of the numerator and the seed, brings the relative
error below 2\ :sup:`-25.5`. A quotient below 2\ :sup:`24` is then within
0.85 LSB of its exact value and within one LSB of the rounded one.

The table is not stored whole. ``scripts/gen_recip_rom.py`` fits a line to
each segment of 32 seeds (a base and a 10-bit slope, 128 segments) and keeps a
2-bit correction per seed, so ``seed(i) = base - ((slope * (i mod 32)) >> 6) +
correction`` gives every seed exactly. The script checks all 4,096 seeds before
it writes ``rtl/isz_rue_recip_rom.sv``. Either divide has its own table,
because both look up a seed in every cycle.
