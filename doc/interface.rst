Interface specification
=======================

``isz_transport`` is the reliable-transport engine of the NIC. It sits
between the upper-layer protocol engine (the ULP, a verbs or NVMe engine) and
the packet path. You give it transaction requests, and it sends them to the
peer as packets, keeps each one until the peer acknowledges it, retransmits
what is lost and reports one completion per transaction. In the other
direction it delivers the requests that arrive from the peer to your ULP,
takes your answers and acknowledges them to the peer.

The block handles headers only. Each received packet reaches it as one parsed
header, and each packet it sends leaves as a header with a payload handle, from
which the packet builder fetches the payload. Retransmissions fetch the
payload again by the same handle.

A connection is symmetric. Each end is both initiator and target, and each end
sends on its own two windows: a data window of 128 PSNs that carries push data
and pull data, and a request window of 32 PSNs that carries pull requests.
A transaction is one request packet of at most 4,096 bytes. A push is one
push-data packet. A pull is one pull-request packet, answered by one pull-data
packet on the target's data window.

The whole block runs on one clock, ``clk`` (400 MHz nominal), with one
active-low asynchronous reset, ``rst_n``. The reset is deasserted inside the
block through a two-stage synchronizer. The time input ``now_ns`` is in the
same clock domain.

Sizes follow from the configuration. With the default configuration the block
has 2,048 connections, and each of its three pools (packet descriptors,
initiator transactions and target transactions) has 8,192 entries, four per
connection. The layout configuration has 256 connections and pools of 1,024
entries.

Time and sequence numbers
-------------------------

PSNs and RSNs are 24 bits wide and use serial arithmetic, in which *a* is
before *b* when (*b* − *a*) mod 2\ :sup:`24` lies in [1, 2\ :sup:`23`). Each
time field of 32 bits (T1, receive times, residence, error-queue stamps) is
the low 32 bits of ``now_ns`` and is compared in the same serial way, so any
interval you program must be below 2\ :sup:`31` ns. ``now_ns`` must never go
backwards. It advances with real time, and the times in this document are
measured on it.

At set-up the RSNs of the connection start at zero, and its PSNs and window
bases start at the values you stage (see `Initial PSNs`_).

Parameters and configuration
----------------------------

.. list-table:: Parameters of ``isz_transport``
   :header-rows: 1
   :widths: 12 22 66

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``isz_pkg::CFG_DEFAULT``
     - Configuration struct (``isz_pkg::cfg_t``).
   * - ``req_t``
     - ``isz_pkg::ulp_req_t``
     - Type of a ULP request.
   * - ``rsp_t``
     - ``isz_pkg::ulp_rsp_t``
     - Type of a ULP answer.
   * - ``dlv_t``
     - ``isz_pkg::ulp_dlv_t``
     - Type of a delivery.
   * - ``cpl_t``
     - ``isz_pkg::ulp_cpl_t``
     - Type of a completion.

A replacement for one of the four types must have the same fields, with the
same names and widths, as its default.

.. list-table:: Fields of ``cfg_t``
   :header-rows: 1
   :widths: 20 14 14 52

   * - Field
     - ``CFG_DEFAULT``
     - ``CFG_C256``
     - Meaning
   * - ``conns``
     - 2048
     - 256
     - Connections
   * - ``data_window``
     - 128
     - 128
     - Data window in PSNs
   * - ``req_window``
     - 32
     - 32
     - Request window in PSNs
   * - ``pool_per_conn``
     - 4
     - 4
     - Entries of each pool per connection
   * - ``timers_per_conn``
     - 4
     - 4
     - Timers per connection
   * - ``ctx_slices``
     - 2
     - 2
     - Context-store slices
   * - ``cache_lines``
     - 16
     - 16
     - Cache lines per slice
   * - ``ctx_banks``
     - 4
     - 4
     - SRAM banks per slice
   * - ``cal_slots``
     - 1024
     - 1024
     - Calendar slots of the pacer
   * - ``cal_slot_ns``
     - 32
     - 32
     - Calendar slot width in ns
   * - ``wheel_l0_slots``
     - 512
     - 512
     - Timer wheel level-0 slots
   * - ``wheel_l1_slots``
     - 256
     - 256
     - Timer wheel level-1 slots
   * - ``wheel_slot_ns``
     - 32
     - 32
     - Level-0 slot width in ns

These two configurations are the supported ones. Only ``conns`` differs
between them, and the other fields must keep their default values.

Ports
-----

The valid/ready streams follow the AXI4-Stream handshake rules. A transfer
takes place in a cycle in which valid and ready are both high.

.. list-table:: Clock, reset, time and interrupt
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``now_ns``
     - in
     - 64
     - NIC time in ns
   * - ``irq``
     - out
     - 1
     - Error-queue interrupt, active high, level

.. list-table:: ULP ports
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``req_valid``
     - in
     - 1
     - A request is offered
   * - ``req_ready``
     - out
     - 1
     - The block takes the request
   * - ``req``
     - in
     - ``req_t``
     - Request
   * - ``rsp_valid``
     - in
     - 1
     - An answer to a delivery is offered
   * - ``rsp_ready``
     - out
     - 1
     - The block takes the answer
   * - ``rsp``
     - in
     - ``rsp_t``
     - Answer
   * - ``dlv_valid``
     - out
     - 1
     - A delivery is offered
   * - ``dlv_ready``
     - in
     - 1
     - The ULP takes the delivery
   * - ``dlv``
     - out
     - ``dlv_t``
     - Delivery
   * - ``cpl_valid``
     - out
     - 1
     - A completion is offered
   * - ``cpl_ready``
     - in
     - 1
     - The ULP takes the completion
   * - ``cpl``
     - out
     - ``cpl_t``
     - Completion
   * - ``pull_credit``
     - out
     - 1
     - One-cycle pulse, one pull credit returned

.. list-table:: Network ports
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``rx_tvalid``
     - in
     - 1
     - Received header beat
   * - ``rx_tready``
     - out
     - 1
     - The block takes the beat
   * - ``rx_tdata``
     - in
     - 256
     - Header beat
   * - ``rx_tlast``
     - in
     - 1
     - Last beat of the packet
   * - ``rx_tuser``
     - in
     - 64
     - Receive time in ns, taken at the MAC, on the first beat
   * - ``tx_tvalid``
     - out
     - 1
     - Transmitted header beat
   * - ``tx_tready``
     - in
     - 1
     - The packet builder takes the beat
   * - ``tx_tdata``
     - out
     - 256
     - Header beat
   * - ``tx_tlast``
     - out
     - 1
     - Last beat of the packet
   * - ``tx_tuser``
     - out
     - 64
     - {3'b0, payload length [12:0], payload handle [47:0]} on the first
       beat, zero on the second beat of an EACK

``rx_tuser`` uses the same time base as ``now_ns``. The payload length in
``tx_tuser`` is the number of payload bytes the packet builder appends (the
``length`` field of a push or of pull data, zero for the other types), and
the handle is the one it fetches them by.
For the other types the handle is free.

.. list-table:: Register port (AXI4-Lite slave)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axil_awvalid``
     - in
     - 1
     - Write address valid
   * - ``s_axil_awready``
     - out
     - 1
     - Write address ready
   * - ``s_axil_awaddr``
     - in
     - 16
     - Write byte address
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid``
     - in
     - 1
     - Write data valid
   * - ``s_axil_wready``
     - out
     - 1
     - Write data ready
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Byte strobes
   * - ``s_axil_bvalid``
     - out
     - 1
     - Write response valid
   * - ``s_axil_bready``
     - in
     - 1
     - Write response ready
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axil_arvalid``
     - in
     - 1
     - Read address valid
   * - ``s_axil_arready``
     - out
     - 1
     - Read address ready
   * - ``s_axil_araddr``
     - in
     - 16
     - Read byte address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid``
     - out
     - 1
     - Read data valid
   * - ``s_axil_rready``
     - in
     - 1
     - Read data ready
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY or SLVERR

ULP structs
-----------

The structs are packed, with the first field at the most significant end.

.. list-table:: ``ulp_req_t`` (89 bits)
   :header-rows: 1
   :widths: 14 12 8 66

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``conn``
     - [88:78]
     - 11
     - Local connection
   * - ``op``
     - [77]
     - 1
     - ``OP_PUSH`` (0) or ``OP_PULL`` (1)
   * - ``length``
     - [76:64]
     - 13
     - Bytes to push, or bytes requested by a pull, 0 to 4,096
   * - ``handle``
     - [63:16]
     - 48
     - Payload handle of a push, or buffer handle of a pull
   * - ``tag``
     - [15:0]
     - 16
     - Returned unchanged in the completion

.. list-table:: ``ulp_dlv_t`` (143 bits)
   :header-rows: 1
   :widths: 14 12 8 66

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``conn``
     - [142:132]
     - 11
     - Local connection
   * - ``op``
     - [131]
     - 1
     - Push or pull
   * - ``rsn``
     - [130:107]
     - 24
     - RSN the initiator gave the request
   * - ``psn``
     - [106:83]
     - 24
     - PSN of the request packet
   * - ``length``
     - [82:70]
     - 13
     - ``length`` of the request packet
   * - ``handle``
     - [69:22]
     - 48
     - ``handle`` of the request packet
   * - ``ttt_idx``
     - [21:9]
     - 13
     - Target transaction index, to be echoed in the answer
   * - ``atag``
     - [8:1]
     - 8
     - Allocation tag, to be echoed in the answer
   * - ``retry``
     - [0]
     - 1
     - Set on a second or later delivery of the same request after RNR

.. list-table:: ``ulp_rsp_t`` (108 bits)
   :header-rows: 1
   :widths: 14 12 8 66

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``ttt_idx``
     - [107:95]
     - 13
     - From the delivery
   * - ``atag``
     - [94:87]
     - 8
     - From the delivery
   * - ``kind``
     - [86:85]
     - 2
     - ``RSP_SUCCESS`` (0), ``RSP_RNR`` (1) or ``RSP_CIE`` (2)
   * - ``rnr_delay``
     - [84:69]
     - 16
     - Retry delay in µs, for RNR
   * - ``code``
     - [68:61]
     - 8
     - Error code for CIE, 1 to 255
   * - ``handle``
     - [60:13]
     - 48
     - Payload handle of the pull data, for a pull answered with success
   * - ``length``
     - [12:0]
     - 13
     - Pull data length, 0 to 4,096, for a pull answered with success

.. list-table:: ``ulp_cpl_t`` (76 bits)
   :header-rows: 1
   :widths: 14 12 8 66

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``conn``
     - [75:65]
     - 11
     - Local connection
   * - ``op``
     - [64]
     - 1
     - Push or pull
   * - ``tag``
     - [63:48]
     - 16
     - From the request
   * - ``rsn``
     - [47:24]
     - 24
     - RSN given to the request, zero for ``ST_NOT_ACTIVE``
   * - ``status``
     - [23:21]
     - 3
     - Completion status (see `Completion statuses`_)
   * - ``code``
     - [20:13]
     - 8
     - Error code for ``ST_CIE``, else zero
   * - ``length``
     - [12:0]
     - 13
     - Data length received for a successful pull, else the request length

Packet formats
--------------

A packet is one 256-bit beat, except the EACK, which is two. Bit 255 of
``tdata`` is the most significant bit of the header, and ``ptype`` is always
in bits [255:252] of the first beat. A receiver drops a packet whose type is
unknown or whose beat count does not match its type.

.. list-table:: Packet types (``pkt_type_e``)
   :header-rows: 1
   :widths: 22 8 10 60

   * - Type
     - Code
     - Layout
     - Purpose
   * - ``PT_PUSH``
     - 1
     - data
     - Push request with its data, on the data window
   * - ``PT_PULL_REQ``
     - 2
     - data
     - Pull request, on the request window
   * - ``PT_PULL_DATA``
     - 3
     - data
     - Answer to a pull, on the target's data window
   * - ``PT_RESYNC``
     - 4
     - data
     - Closes one PSN at the receiver
   * - ``PT_NACK``
     - 5
     - data
     - Negative acknowledgement
   * - ``PT_NACK_QUERY``
     - 6
     - data
     - Asks the peer to repeat its pending NACK
   * - ``PT_BACK``
     - 7
     - ACK
     - Basic acknowledgement
   * - ``PT_EACK``
     - 8
     - ACK + extension
     - Extended acknowledgement with data bitmaps

.. list-table:: Data layout (``hdr_data_t``)
   :header-rows: 1
   :widths: 14 12 8 66

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``ptype``
     - [255:252]
     - 4
     - Packet type
   * - ``retry``
     - [251]
     - 1
     - Set on an RNR retry of a push
   * - ``attempt``
     - [250:248]
     - 3
     - RNR attempt of the push copy
   * - ``dst_conn``
     - [247:232]
     - 16
     - Connection at the receiver (the peer connection ID)
   * - ``src_conn``
     - [231:216]
     - 16
     - Connection at the sender
   * - ``psn``
     - [215:192]
     - 24
     - PSN
   * - ``rsn``
     - [191:168]
     - 24
     - RSN of the transaction
   * - ``itt_idx``
     - [167:152]
     - 16
     - Initiator transaction index
   * - ``t1``
     - [151:120]
     - 32
     - Send time, low 32 bits of ``now_ns`` when this copy was sent, or its
       pacing time for a packet that waited for its pacing time
   * - ``length``
     - [119:104]
     - 16
     - Length in bytes
   * - ``handle``
     - [103:56]
     - 48
     - Handle
   * - ``req_window``
     - [55]
     - 1
     - The PSN is on the request window
   * - ``nack_kind``
     - [54:52]
     - 3
     - NACK kind
   * - ``code``
     - [51:44]
     - 8
     - Error code or packet type, depending on ``ptype``
   * - ``delay``
     - [43:28]
     - 16
     - RNR delay in µs
   * - ``reserved``
     - [27:0]
     - 28
     - Zero

.. list-table:: ACK layout (``hdr_ack_t``), first beat of a BACK or EACK
   :header-rows: 1
   :widths: 14 12 8 66

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``ptype``
     - [255:252]
     - 4
     - ``PT_BACK`` or ``PT_EACK``
   * - ``retry_valid``
     - [251]
     - 1
     - A retry receipt is carried
   * - ``retry_attempt``
     - [250:248]
     - 3
     - Attempt of the accepted retry
   * - ``dst_conn``
     - [247:232]
     - 16
     - Connection at the receiver
   * - ``src_conn``
     - [231:216]
     - 16
     - Connection at the sender
   * - ``rcv_base``
     - [215:192]
     - 24
     - Received base of the data window
   * - ``ack_base``
     - [191:168]
     - 24
     - Acknowledged base of the data window
   * - ``req_base``
     - [167:144]
     - 24
     - Received base of the request window
   * - ``echo_t1``
     - [143:112]
     - 32
     - Echoed send time
   * - ``residence``
     - [111:80]
     - 32
     - Time in ns between receipt of the echoed packet and this ACK
   * - ``retry_psn``
     - [79:56]
     - 24
     - PSN of the accepted retry
   * - ``req_bitmap``
     - [55:24]
     - 32
     - Request-window received bitmap
   * - ``reserved``
     - [23:0]
     - 24
     - Zero

.. list-table:: EACK second beat (``hdr_eack_ext_t``)
   :header-rows: 1
   :widths: 14 12 8 66

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``rcv_bitmap``
     - [255:128]
     - 128
     - Data-window received bitmap
   * - ``ack_bitmap``
     - [127:0]
     - 128
     - Data-window acknowledged bitmap

Bit *i* of ``rcv_bitmap`` stands for PSN ``rcv_base + i``, bit *i* of
``ack_bitmap`` for PSN ``ack_base + i`` and bit *i* of ``req_bitmap`` for
request PSN ``req_base + i``. A set bit means received (or acknowledged).
Bit 0 of each bitmap is always zero, because a base is the first PSN not yet
received (or acknowledged).

The table below gives the fields each packet type carries. Fields not
listed are zero. The connection fields, ``dst_conn`` and ``src_conn``, are
carried by all types.

.. list-table:: Fields used by each packet type
   :header-rows: 1
   :widths: 24 76

   * - Type
     - Fields and their values
   * - Push
     - ``retry``, ``attempt`` (0 on the first copy, one more on each RNR
       retry, modulo 8), ``psn``, ``rsn``, ``itt_idx``, ``t1``, ``length``
       and ``handle`` from the request
   * - Pull request
     - ``psn`` (request window), ``rsn``, ``itt_idx``, ``t1``, ``length`` and
       ``handle`` from the request, ``req_window`` = 1
   * - Pull data
     - ``psn`` (the target's data window), ``rsn`` and ``itt_idx`` echoed
       from the pull request, ``t1``, ``length`` and ``handle`` from the
       answer. A pull answered with CIE gives pull data with ``length`` 0,
       ``handle`` 0 and the answer's ``code``.
   * - Resync
     - ``psn``, ``rsn``, ``itt_idx`` and ``req_window`` of the packet it
       closes, ``t1``, and ``code`` = type of the closed packet (1 push,
       2 pull request, 3 pull data)
   * - NACK, ``NK_OUT_OF_WINDOW`` (0)
     - ``nack_kind``, ``psn`` and ``req_window`` of the refused arrival
   * - NACK, ``NK_RNR`` (1)
     - ``nack_kind``, ``psn``, ``rsn``, ``itt_idx`` and ``attempt`` of the
       push copy that was answered, ``delay`` = the answer's ``rnr_delay``
   * - NACK, ``NK_CIE`` (2)
     - ``nack_kind``, ``psn``, ``rsn``, ``itt_idx`` and ``attempt`` of the
       push copy that was answered, ``code`` from the answer
   * - NACK, ``NK_ORDER_WAIT`` (3)
     - ``nack_kind``, ``psn``, ``rsn``, ``itt_idx``, ``attempt`` and
       ``req_window`` of the refused copy, ``code`` = its type (1 push,
       2 pull request, 4 resync)
   * - NACK, ``NK_NONE_PENDING`` (4)
     - ``nack_kind``, ``psn`` = the receiver's acknowledged base
   * - NACK query
     - ``psn`` = the peer's acknowledged base as the sender knows it
   * - BACK
     - All ACK fields, with both data bitmaps empty
   * - EACK
     - All ACK fields, then the second beat

``retry_psn`` and ``retry_attempt`` are zero when ``retry_valid`` is clear.
The ITT index is 13 bits wide, and the upper bits of ``itt_idx`` are zero.

Operation
---------

Sending
~~~~~~~

A request is accepted on the request stream and given the next RSN of its
connection, in stream order. Pushes are sent on the data window in RSN order
and pull requests on the request window in RSN order. Each packet sent for
the first time takes a packet descriptor, which holds it until the peer
reports it received.

The sender's data window is open while ``next PSN − peer ack_base < 128``
and its request window while ``next request PSN − peer req_base < 32``. The
data packets in flight are the PSNs from the peer's received base up to the
next PSN, and a new push or new pull data is sent only while that number is
below the connection's congestion window. A connection with a window below
one packet is paced instead (see `Rate-update engine`_).

.. list-table:: What each kind of packet needs before it is sent
   :header-rows: 1
   :widths: 30 70

   * - Packet
     - Condition
   * - ACK, NACK, NACK query
     - Nothing. They go first and ignore windows, congestion window and
       pacing.
   * - Retransmission, a resync after the retransmit limit included
     - Pacing only
   * - Pull data
     - Data window, congestion window, pacing, a descriptor
   * - RNR retry, resync after a CIE NACK
     - Pacing and a descriptor, and for a retry its due time
   * - Pull request
     - Request window, pacing, more free descriptors than
       ``desc_req_reserve``
   * - Push
     - Data window, congestion window, pacing, a descriptor

Within a connection the block tries the kinds in the order of the table.
Between connections the order is free. A full request window does not hold up
push or pull data, because they use the other window. No data packet leaves
before the connection's pacing time.
On a paced connection a pull request is paced like a data packet.

Until its first rate result after set-up, a connection is held by the window
written with ``CMD_CWND`` and is not paced. A window below one packet then
allows one packet in flight.

A connection whose latest rate result has ``paced`` set sends one data packet
per pacing interval and is not held by its congestion window. Its first data
packet after it becomes paced may leave at once. Every later one has a pacing
time of one interval after the connection's previous paced data packet went on
the transmit stream, which is the first cycle in which that packet's header was
offered on ``tx_tdata``. The interval is the one in force when the previous
packet was sent. A result that clears paced does not bring the next data
packet before the pacing time that the previous paced packet set. A packet
that leaves late moves the next pacing time with it, so two paced packets of a
connection are never less than an interval apart.

Pacing times are kept to the nanosecond. The calendar's 32 ns slots only set
when the block looks at the connection again, and the header then waits in the
block until its pacing time, so slot rounding never makes a packet early. An
interval longer than the calendar's horizon of 1,024 slots (32.768 µs) is kept
in full, up to the 24-bit limit of about 16.8 ms. A connection whose pacing
time is more than 24.576 µs ahead waits outside the calendar. It is looked at
again every 16.384 µs until its time comes within the horizon, and at once
when a request, an ACK or loss recovery gives it work.

Receiving
~~~~~~~~~

A packet is taken only for a connection that is ACTIVE and whose peer
connection ID equals the packet's ``src_conn``. Other packets are dropped
and counted (``CNT_RX_DROP_BAD_CONN``). The receiver places a PSN by its
distance from the window base, *d* = (PSN − base) mod 2\ :sup:`24`. The base
is ``ack_base`` on the data window and ``req_base`` on the request window,
and the window size is 128 or 32.

.. list-table:: Placing an arrival
   :header-rows: 1
   :widths: 30 70

   * - Distance
     - Outcome
   * - *d* ≥ 2\ :sup:`23`
     - Below the window. The packet is a duplicate. It is dropped, and an
       ACK is owed.
   * - window ≤ *d* < 2\ :sup:`23`
     - Above the window. Dropped, and a ``NK_OUT_OF_WINDOW`` NACK is owed.
   * - *d* < window, received bit set
     - A duplicate, unless it is an RNR retry that is accepted (see
       `RNR`_). A duplicate is dropped, and an ACK is owed.
   * - *d* < window, not received
     - New. Handled by its type as below.

A resync is placed in the same way, and `Resync`_ gives its outcome inside
the window. A resync below the request window is the exception. The request
base passes a pull as soon as the pull is received, but its TTT entry stays
until the pull is answered, so such a resync is treated as one for a received
PSN. When no entry of the connection holds the PSN any longer, it is a
duplicate. ACKs, NACKs and NACK queries are not placed in a window.

The out-of-window, order-wait and none-pending NACKs have one slot each per
connection. When a second NACK of one of these kinds is owed before the
first is built (see `Acknowledgements`_), only the second is sent.
``rx_tready`` can fall for a few cycles while the block is busy, but never
for lack of a pool entry or a ULP slot.

A new push or pull request takes a target transaction (TTT) entry and a
delivery slot, and its received bit is set. It is then delivered, or on an
ordered connection delivered, held or refused (see `Delivery order`_). If no
TTT entry or no delivery slot is free, the packet is dropped unacknowledged
and counted, and the sender's loss recovery resends it. The block holds 16
delivery slots and 16 completion slots for the receive path, each freed when
the ULP takes the delivery or completion. Only new pushes and pull requests
need a delivery slot, and only new pull data on an unordered connection needs
a completion slot. ACKs, NACKs, NACK queries and resyncs need neither, so a
ULP that takes its deliveries and completions at once never sees sustained
``RX_DROP_NO_SLOT`` drops.

New pull data is matched to the initiator transaction named by ``itt_idx``.
Its received and acknowledged bits are both set. If the entry is a pull of
this connection with the same RSN that still waits for its data, the pull is
complete, with ``ST_CIE`` and the packet's code when ``code`` is nonzero and
with ``ST_SUCCESS`` otherwise. Pull data that matches no waiting pull is
acknowledged and counted as a duplicate.

A new resync is described under `Resync`_.

Acknowledgements
~~~~~~~~~~~~~~~~

The receiver coalesces ACKs. Each new push, pull request, pull data or resync
that it takes counts as one unacknowledged arrival. An ACK becomes owed when
any of these happens:

* the count reaches ``ack_count``,
* ``ack_timeout_ns`` has passed since the block took the first arrival after
  the last ACK,
* an arrival is out of order (its PSN is not the received base of its
  window) or a duplicate,
* the ULP answers a push with success, or a resync closes a PSN,
* an RNR retry is accepted,
* a NACK or NACK query is sent while arrivals are unacknowledged.

An owed ACK carries the receiver's state at the moment it is built, so
several reasons to acknowledge give one ACK. It is a BACK when both data
bitmaps are empty, and an EACK otherwise. Building it clears the count and
the owed state.

Every ACK-class packet (BACK, EACK, NACK and NACK query) is built shortly
before it goes on the transmit stream. Its header is first offered on
``tx_tdata`` 3 cycles after it is built when nothing waits ahead of it, and
at most 8 cycles after it is built. Cycles in which ``tx_tvalid`` is high and
``tx_tready`` low, and cycles in which a paced data header goes on the
stream ahead of it, are not counted. The block starts no ACK-class packet in
the cycle after a cycle in which the stream stalled, so while you hold
``tx_tready`` low behind a waiting beat, owed ACKs and NACKs are not built
and data packets that were not yet started wait behind them.

``echo_t1`` is the latest T1 (in serial order) among the data-window and
request-window packets that arrived since the last ACK, duplicates included.
``residence`` is the low 32 bits of ``now_ns`` in the cycle before the ACK's
header is first offered on ``tx_tdata``, minus the receive time of the
packet whose T1 is echoed. When nothing arrived since the last ACK, the
previous T1 and receive time are used again. The retry receipt
(``retry_valid``, ``retry_psn``, ``retry_attempt``) names the last RNR retry
accepted since the last ACK and is cleared when the ACK is built.

At the sender, an ACK updates the peer's three windows. For each window, a
later base replaces the stored base and bitmap, an equal base ORs the
bitmaps, and an earlier base leaves the stored state alone. A packet
descriptor is then freed when the peer reports its PSN received. The first
copy of a push is also freed when an RNR or CIE NACK or the retry receipt
names its PSN, because either shows that the copy arrived. For an RNR retry or a resync of
the data window, received is not enough, because the first copy already set
the received bit. Such a descriptor is freed when the peer reports the PSN
acknowledged, or when an RNR or CIE NACK or the retry receipt names its PSN
with the same or a later attempt. A later attempt is sent only after this one was answered,
so a receipt that has moved on to the next attempt still frees the earlier
copy. Every receipt frees the copy it names, however many receipts arrive
before that copy is reached. The sender also keeps the latest receipt, from an
ACK or a NACK, until the next one replaces it or the acknowledged base passes
its PSN.

A CIE NACK, or an RNR NACK of attempt 7, ends every copy of its push: none is
resent after the block takes the NACK, and their descriptors are freed. Only
a copy whose header was already built can still leave. Its header is offered
on ``tx_tdata`` at most 8 cycles after the NACK was taken, or, when it goes
through the release buffer of a paced connection, at its pacing time, which
is at most 128 ns after the header was built. Cycles in which the stream
stalls or carries another packet are not counted in either bound.

ULP answers
~~~~~~~~~~~

The ULP must answer every delivery exactly once, echoing ``ttt_idx`` and
``atag``. On an ordered connection it must answer deliveries in the order it
received them. An answer is applied only if its entry is allocated, its tag
matches and the entry is waiting for an answer. Any other answer is dropped
and counted (``CNT_STALE_ANSWER``).

Each TTT entry keeps its own tag, which is stepped by one on each allocation
of that entry. A reset does not clear the tags. The init sweep after a reset
steps every tag by one instead, and counts as an allocation of every entry
for this rule. The tags after power-up are undefined. A stale answer is
therefore caught unless its entry was allocated exactly a multiple of 256
times while the ULP held the answer, in which case it is applied to the new
owner. This holds for an answer that the ULP keeps across a reset of the
block as well.

.. list-table:: Outcome of an answer
   :header-rows: 1
   :widths: 14 86

   * - Answer
     - Outcome
   * - Push, success
     - The PSN is acknowledged, an ACK is owed and the entry is freed. The
       initiator completes the push with ``ST_SUCCESS``.
   * - Push, RNR
     - The entry is NACKED and joins the connection's NACK list, and an
       ``NK_RNR`` NACK is owed. The initiator resends the push as an RNR
       retry (see `RNR`_).
   * - Push, CIE
     - The entry is NACKED and joins the NACK list, and an ``NK_CIE`` NACK
       is owed. The initiator completes the push with ``ST_CIE`` and the
       code, and sends a resync for the PSN, which frees the entry.
   * - Pull, success
     - Pull data with the answer's handle and length is queued. The entry
       is freed when the initiator reports the pull data received, and the
       initiator completes the pull with ``ST_SUCCESS``.
   * - Pull, RNR
     - Nothing is sent. The request is delivered again, with ``retry`` set,
       no earlier than ``rnr_delay`` µs after the answer. A connection
       redelivers its RNR'd pulls in the order of their answers.
   * - Pull, CIE
     - Pull data of length zero with the answer's code is queued. It is
       reliable like any pull data. The initiator completes the pull with
       ``ST_CIE`` and the code.
   * - Any, entry CLOSED
     - The entry is freed. Nothing is sent and delivery order is not
       affected.

A CIE answer must carry a nonzero code, because the initiator tells a pull
completed in error from a successful one by the code.

Delivery order
~~~~~~~~~~~~~~

An unordered connection delivers each new request on arrival. An ordered
connection delivers first copies in RSN order. It keeps the next RSN to
deliver and a held list of requests that arrived early, in RSN order. Its
held tail is the RSN of the last held request, or the RSN before the next
RSN to deliver when nothing is held.

.. list-table:: New request on an ordered connection
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - RSN is the next to deliver, and the connection is not RNR-blocked
     - Delivered. The next RSN advances, and held requests that are now
       next are delivered after it.
   * - Otherwise, RSN after the held tail
     - Held, if the TTT pool keeps more than ``ttt_order_reserve`` entries
       free. Otherwise dropped unacknowledged (``CNT_RX_DROP_NO_TTT``).
   * - Otherwise
     - Refused. The packet is dropped unacknowledged, counted
       (``CNT_RX_DROP_ORDER``) and answered with an ``NK_ORDER_WAIT`` NACK.

The held list is not reordered. A request that arrives between held
requests is refused, and the sender resends it. The in-order request can
always take a TTT entry, because holding leaves the last part of the pool
free.

RNR
~~~

RNR is retried by the side that holds the data, so a push is retried by the
initiator and a pull by the target.

Each push copy carries an attempt number. The first copy has attempt 0, and
each RNR retry has one more than the copy that was answered RNR (modulo 8).
The RNR NACK echoes the attempt of the answered copy. The initiator acts on
an RNR or CIE NACK only if its ``itt_idx``, ``rsn`` and ``attempt`` match a
push of that connection that is waiting for its acknowledgement. Any other
NACK of these kinds is ignored, so a late or duplicated NACK has no effect.
On an RNR NACK the initiator raises the attempt of the push and resends it,
with ``retry`` set and the new attempt, no earlier than ``delay`` µs after
the NACK arrived. The retry needs a new descriptor.

A push is retried at most 7 times after RNR, so its attempts run from 0 to 7
and an attempt number never repeats within one push. An RNR NACK of attempt
7 is not retried. The push then completes with ``ST_RETRY_EXHAUSTED``, and a
resync for its PSN closes the NACKED entry at the target, as after a CIE
NACK. The target sees the request at most 8 times.

The target accepts a retry only if the entry for its PSN is NACKED for RNR
and the retry's attempt is exactly the NACKed attempt plus one. It then
takes the entry off the NACK list, delivers the request again with ``retry``
set, records the retry receipt and owes an ACK. A copy whose attempt equals
the attempt the target last accepted, while the entry is still with the ULP,
is a duplicate that records the retry receipt again. Any other copy of a
received PSN is a plain duplicate. No PSN reaches the ULP twice except by an
accepted retry.

On an ordered connection, a request that waits for an RNR retry (a push
NACKED for RNR, or a pull waiting for redelivery) blocks the connection. The
blocker is the waiting request with the lowest RSN. While the connection is
blocked:

* No first copy is delivered. Arrivals are held or refused as above.
* Only a retry of the blocker is accepted, under the attempt rule above
  (for a pull, only the blocker is redelivered).
* A retry of any other request is refused with an ``NK_ORDER_WAIT`` NACK.

A blocker that is delivered again keeps the block while it is with the ULP,
because the ULP can answer it RNR once more. The block moves to the next
waiting request when the ULP answers the blocker other than RNR or when a
resync closes it, and ends when no request waits. Held requests are then
delivered.

On an ordered connection the ULP must keep its own side of this rule. When
you answer RNR for a request, you must also answer RNR for every later
request of that connection that you already hold. Requests delivered after
that answer are answered normally. A request you answered RNR can be closed
by a resync instead of coming back (its retries were all lost), and the
connection then goes on with the next request.

Order-wait NACK
~~~~~~~~~~~~~~~

An ``NK_ORDER_WAIT`` NACK tells the sender that a copy was refused only
because an earlier request is not yet through. The sender finds the copy by
``itt_idx``, ``rsn``, ``attempt`` and ``code``, and sets its retransmit count
to zero, so waiting does not exhaust it. The copy is then resent no earlier
than ``rto_min_ns`` after the NACK, and that resend does not decrease the
congestion window. Until then the copy is held, and neither RACK nor the
retransmit timeout counts it as lost. A NACK that matches no copy in flight
is ignored.

Loss recovery
~~~~~~~~~~~~~

Each ACK gives the sender one RTT sample, which is the ACK's receive time
minus ``echo_t1`` minus ``residence``. The smoothed RTT takes the first
sample and then moves 1/8 of the way to each new one.

A packet in flight is lost when a packet sent after it has been reported
received and ``now ≥ T1 + RACK RTT + reorder_window_ns``. The RACK RTT is the
RTT of the most recently sent packet that has been reported received, so
before the first RTT sample no packet is found lost this way.

A probe is due max(``probe_min_ns``, 2 × smoothed RTT) after the later of two
times: the T1 of the most recently sent packet, and the T1 of the last RTT
sample plus that sample. When it is due and no packet is found lost, the most
recently sent packet is resent as a probe and keeps its place as the newest in
flight. The probe carries a new T1, so probes repeat while nothing answers. A
packet that the peer has reported received, that is held by an order-wait
NACK, or that has reached the retransmit limit is not probed.

When the retransmit timeout has passed since the oldest packet in flight was
sent, it is resent. The timeout is max(``rto_min_ns``, 2 × smoothed RTT), doubled on
each consecutive expiry up to 64 times. It returns to the base value on an ACK
that reports a new packet received, and on an RNR or CIE NACK that names a
push waiting for its acknowledgement, because either shows that the peer
answers. Each resend carries a new T1, so an
ACK is matched to the copy whose T1 it echoes.
An RNR retry is resent by the retransmit timeout like any packet until its
descriptor is freed.

One retransmit timer of each connection serves four deadlines: the RACK
loss time and the retransmit timeout of the oldest packet in flight, the
probe time, and the lost-NACK time while the acknowledged base trails (see
`Lost NACKs`_). The block keeps it at the earliest of the deadlines that
apply, after every send and after every ACK, NACK and timer event. A send
with nothing else in flight arms it for the earlier of ``rto_min_ns`` and
``probe_min_ns`` after the send, unless the lost-NACK time comes first, and
a timer event that finds nothing due arms it again for the earliest
deadline. A resend, probe or NACK query therefore never leaves before its
deadline, and on an otherwise idle block it leaves within 500 ns after it.

Each resend counts toward the packet's retransmit count. A packet that is
found lost again after ``retx_limit`` resends has reached the retransmit
limit. Its transaction completes with ``ST_RETRY_EXHAUSTED`` (for pull data,
the target frees its entry), and its descriptor becomes a resync for the
same PSN, with a retransmit count of zero.

Lost NACKs
~~~~~~~~~~

NACKs are not acknowledged. The target keeps every NACKED entry on the
connection's NACK list until a retry, a resync, a teardown or a reclaim
resolves it, and sends each entry's NACK once when the entry joins the list.
When the peer's acknowledged base has trailed its received base, without
moving, for ``lost_nack_timeout_ns``, the initiator sends a NACK query, and it
repeats the query every ``lost_nack_timeout_ns`` while that holds. The target
answers a query with the NACK of the head of its NACK list, or with
``NK_NONE_PENDING`` when the list is empty. With ``NK_NONE_PENDING`` the
target also owes an ACK, so a lost final ACK of a burst is replaced and the
pushes it acknowledged complete. The initiator takes no other action on
``NK_NONE_PENDING``. A target ULP that is slow to answer therefore causes
queries, answered with ``NK_NONE_PENDING`` or with the NACK of an entry still
on the list (on an ordered connection, a later request that the ULP answered
with RNR), but never a retry-exhausted completion. An RNR NACK lost twice is recovered by the third query.

Resync
~~~~~~

A resync is sent for a PSN whose transaction the sender has given up on:
after a push is completed in error, and when any data packet reaches the
retransmit limit. It closes the PSN at the receiver, which sets the received
bit (and on the data window the acknowledged bit) without delivering the
request. On an ordered connection the resync's RSN is skipped in delivery
order. A resync is resent like any packet until the PSN is reported
acknowledged (on the request window, received). A resync that itself
reaches the retransmit limit writes ``EQ_RESYNC_FAILED`` and starts a reclaim
of the connection, which then ends in the ERROR state (see `Connections`_).
The connection reads RECLAIMING from that moment, so it sends nothing more
and takes no new request. Transactions that already completed with
``ST_RETRY_EXHAUSTED`` are not completed again, and every other outstanding
transaction of the connection completes with ``ST_RECLAIMED``.

.. list-table:: Resync at the receiver
   :header-rows: 1
   :widths: 30 70

   * - State of the PSN
     - Outcome
   * - Not received, unordered connection
     - Closed. Nothing is delivered.
   * - Not received, ordered connection
     - Handled like a new request, except that nothing is delivered. It is
       closed and skipped if it is next and the connection is not blocked,
       held as a placeholder (skipped when reached) if it is after the held
       tail, and refused with ``NK_ORDER_WAIT`` otherwise.
   * - Received, request held
     - The held entry becomes a placeholder and is not delivered.
   * - Received, request with the ULP
     - The entry is marked CLOSED. The ULP's later answer frees it with no
       NACK and no effect on delivery order.
   * - Received, NACKED
     - The entry is taken off the NACK list and freed. On a blocked
       connection this moves the block.
   * - Received, pull waiting for RNR redelivery
     - The entry is marked CLOSED and is not redelivered. It is freed when
       its RNR timer fires. On a blocked connection this moves the block.
   * - Received, already acknowledged or answered
     - A duplicate.
   * - Pull data at the initiator
     - Closed. If the PSN was not yet received and the entry named by
       ``itt_idx`` is a pull of this connection with the same RSN that still
       waits for its data, the pull completes with ``ST_RETRY_EXHAUSTED``.
       Otherwise it is only acknowledged.

The receiver owes an ACK for each resync it takes and writes an
``EQ_RESYNC_RECEIVED`` entry for each resync that closes a PSN.

Completions
~~~~~~~~~~~

An accepted request completes exactly once. Push completions are
reported in RSN order on all connections, because a push completes only
when all earlier RSNs of its connection have completed. On an ordered
connection pull completions are also in RSN order. On an unordered
connection a pull completes as soon as its data arrives. A push that a CIE
NACK or an RNR NACK of attempt 7 ends completes when the NACK is taken, once
every earlier RSN of its connection has completed, and does not wait for its
resync. A request for a connection that is not ACTIVE completes at once with
``ST_NOT_ACTIVE``, out of any order, and gets no RSN.

.. list-table:: When a transaction completes
   :header-rows: 1
   :widths: 30 70

   * - Status
     - Event at the initiator
   * - ``ST_SUCCESS``
     - Push: the peer reports the PSN acknowledged. Pull: pull data with
       code zero arrives.
   * - ``ST_CIE``
     - Push: an ``NK_CIE`` NACK arrives. Pull: pull data with a nonzero code
       arrives.
   * - ``ST_RETRY_EXHAUSTED``
     - Its push or pull request reaches the retransmit limit, its push is
       answered RNR on attempt 7, or a resync of its pull data arrives
       first.
   * - ``ST_RECLAIMED``, ``ST_TORN_DOWN``
     - The connection is reclaimed or torn down first.
   * - ``ST_NOT_ACTIVE``
     - The connection was not ACTIVE when the request was taken.

Pools and pull credits
~~~~~~~~~~~~~~~~~~~~~~

The three pools are shared by all connections, and at idle each pool reads
full. An exhausted pool stalls only the class that needs it.

.. list-table:: Pools
   :header-rows: 1
   :widths: 20 35 45

   * - Pool
     - Taken by
     - Freed when
   * - Packet descriptor
     - A first copy, an RNR retry or a resync on the wire
     - The peer reports the packet received (acknowledged for a retry or
       resync)
   * - ITT (initiator)
     - Each accepted request
     - Its completion has been reported and every earlier RSN is freed (at
       once for ``ST_NOT_ACTIVE``). After a CIE NACK or an RNR NACK of
       attempt 7, its resync must also have been sent.
   * - TTT (target)
     - Each new push or pull request, and each held resync placeholder
     - Push answered with success, pull data reported received, NACK
       resolved, CLOSED entry answered, placeholder reached

The ITT pool keeps ``itt_push_reserve`` entries for pushes. A push is taken
while any ITT entry is free. A pull is taken only while more than
``itt_push_reserve`` are free. The ULP holds pull credits, starting with the
pool size minus ``itt_push_reserve`` (7,168 at the default configuration and
896 at 256 connections), spends one per pull it presents and gets one back
per ``pull_credit`` pulse. The block pulses ``pull_credit`` once when the ITT
entry of each accepted pull is freed, whatever its status. The pulse is not
ordered against the completion stream: it can come before the ULP has taken
the pull's completion, when the completion waits behind backpressure, or
after it, when the entry waits behind an earlier RSN. Change ``itt_push_reserve`` only while no pull is
outstanding. A ULP that presents a pull without a credit stalls the request
stream until an entry is freed.
The block can take a few more requests first, and they wait in stream order.

Pull requests leave the last ``desc_req_reserve`` descriptors free, so they
cannot starve data. Out-of-order holding leaves the last
``ttt_order_reserve`` TTT entries free. The receive path does not stall for a
pool or a ULP slot. It drops the packet and counts it instead.

Connections
~~~~~~~~~~~

.. list-table:: Connection states (``conn_state_e``)
   :header-rows: 1
   :widths: 18 8 74

   * - State
     - Code
     - Meaning
   * - ``CONN_IDLE``
     - 0
     - Not set up. The state after reset and after a teardown.
   * - ``CONN_ACTIVE``
     - 1
     - Carries traffic.
   * - ``CONN_RECLAIMING``
     - 2
     - A teardown or reclaim walk is running.
   * - ``CONN_ERROR``
     - 3
     - Reclaimed. Waits for a teardown.

.. list-table:: Transitions
   :header-rows: 1
   :widths: 22 22 56

   * - From
     - To
     - Cause
   * - IDLE
     - ACTIVE
     - Set-up command
   * - ACTIVE, ERROR
     - RECLAIMING
     - Teardown command
   * - ACTIVE
     - RECLAIMING
     - Reclaim timeout, or a resync reached the retransmit limit
   * - RECLAIMING
     - IDLE
     - End of a teardown walk
   * - RECLAIMING
     - ERROR
     - End of a reclaim walk

Set-up bumps the generation, writes the peer connection ID, the ordered flag
and the congestion state from the command registers, and clears all other
state of the connection. Teardown and reclaim also bump the generation and
then run the same walk. The walk completes each ITT entry of the connection
that has not reported its completion, in RSN order, with ``ST_TORN_DOWN``
(teardown) or ``ST_RECLAIMED`` (reclaim), and returns a pull credit for each
pull. A teardown completes a transaction whose status was already decided
(``ST_CIE`` or ``ST_RETRY_EXHAUSTED``) but not yet reported with that status
and code instead. The walk frees all descriptors and TTT entries of the
connection and cancels its four timers. A set-up is refused until the walk
has ended.

A connection is reclaimed when its oldest outstanding ITT entry (counted
from acceptance of the request) or TTT entry (counted from the arrival) has
been outstanding for ``reclaim_timeout_ns``. The reclaim starts no earlier
than that and at most 1 µs later, and it writes an ``EQ_RECLAIMED`` entry.
This holds for a connection that only serves as a target too, so the TTT
entries of a peer that has gone (with the ULP, NACKED, held, or holding
pull data) are returned to the pool.

Deliveries already offered to the ULP when a connection is torn down or
reclaimed are still offered, and their answers are then dropped as stale.
Packets that arrive for a connection that is not ACTIVE are dropped. The
generation is not carried on the wire. Before you set a connection up
again, make sure that the peer has torn down its end and that no packet of
the old connection is still in the network.

Rate-update engine
~~~~~~~~~~~~~~~~~~

.. include:: rate_update.rst

Where requests meet
-------------------

Events that reach one connection are applied one at a time, in the order in
which the context store admits them, and each event sees the results of the
ones admitted before it. The order between different connections is free
unless a row below says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Receive, transmit, timer, rate, ULP and command events for one
       connection in the same cycle
     - Admitted in the fixed priority receive, transmit, timer, rate, ULP,
       command. Events for one connection that wait are admitted in arrival
       order.
   * - Two requests for one connection
     - RSNs in request-stream order.
   * - Two new arrivals for one PSN
     - The first admitted is new, the second a duplicate.
   * - Answer whose tag no longer matches, or for a free entry, or
       repeated
     - Dropped, counted in ``CNT_STALE_ANSWER``.
   * - Answer and resync for one entry
     - If the resync comes first, the entry is CLOSED and the answer frees
       it. If the answer comes first, it is applied and the resync acts on
       the resulting state (a duplicate after success, an unlink after RNR
       or CIE).
   * - Answer and teardown or reclaim of its connection
     - If the teardown comes first, the entry is freed and the answer is
       stale. If the answer comes first, it is applied and the walk then
       frees what is left.
   * - CIE NACK, or RNR NACK of attempt 7, and teardown of its connection
     - If the NACK comes first, the push completes with the NACK's status
       and code, also when the teardown reaches it before its completion was
       reported. If the teardown comes first, the NACK is dropped
       (``CNT_RX_DROP_BAD_CONN``) and the push completes with
       ``ST_TORN_DOWN``.
   * - Packet and teardown or reclaim of its connection
     - A packet admitted after the state leaves ACTIVE is dropped
       (``CNT_RX_DROP_BAD_CONN``).
   * - Request and teardown or reclaim of its connection
     - If the request comes first, it completes with ``ST_TORN_DOWN`` or
       ``ST_RECLAIMED``, and otherwise with ``ST_NOT_ACTIVE``.
   * - Timer that fires after a teardown or a new set-up of its connection
     - No effect. The owner re-checks the connection before acting.
   * - Rate result whose generation is not the connection's
     - Dropped (``CNT_STALE_RATE``), in the rate table and in the
       connection.
   * - Modify command and rate result for one connection
     - Both apply. Modify changes only the delay targets and keeps the
       generation. A rate result writes the windows, ``last_decrease`` and
       ``rtt`` and keeps the targets in force, so a result whose event was
       made before the modify does not undo it.
   * - Reclaim timer and completion of the oldest entry
     - Whichever is admitted first. A timer that finds no entry past the
       timeout re-arms for the next one.
   * - RNR or CIE NACK that is late, duplicated or for another attempt
     - Ignored by the attempt and state check.
   * - NACK and ACK for one PSN
     - Applied in arrival order. A NACK that arrives after the push is
       acknowledged is ignored.
   * - ITT pool empty
     - The request stream stalls. Pushes stall only when the pool is
       empty, and pulls while at most ``itt_push_reserve`` entries are free.
   * - Descriptor pool low
     - Pull requests wait while at most ``desc_req_reserve`` entries are
       free, and other data waits while none is free. ACKs, NACKs, queries
       and retransmissions do not need one.
   * - TTT pool low
     - Holding waits for more than ``ttt_order_reserve`` free entries. The
       receive path drops and counts what it cannot take.
   * - Two deliveries on one connection
     - Ordered connection: first copies in RSN order. Unordered: free.
   * - Two completions on one connection
     - Pushes in RSN order. Ordered connection: all in RSN order.
       Unordered: a pull may pass a push.
   * - Two commands
     - One at a time. The write of the second command waits on the bus
       until the first has finished.
   * - Error-queue entries from several sources in one cycle
     - All are queued while there is room, in event order for one
       connection.
   * - New error-queue entry with the queue full
     - The entry is dropped and OVERFLOW is set.
   * - New entry and POP in one cycle
     - Both take effect. The POP frees a slot for the entry.
   * - Counter event and counter clear in one cycle
     - The clear wins.
   * - Parameter write during traffic
     - Used by events admitted after the write. Which in-flight events see
       it is free.

Completion statuses
-------------------

.. list-table:: ``status_e``
   :header-rows: 1
   :widths: 28 8 64

   * - Status
     - Code
     - Meaning
   * - ``ST_SUCCESS``
     - 0
     - The target ULP accepted the push, or the pull data arrived
   * - ``ST_CIE``
     - 1
     - The target ULP completed the request in error, with ``code``
   * - ``ST_RETRY_EXHAUSTED``
     - 2
     - A packet of the transaction reached the retransmit limit
   * - ``ST_RECLAIMED``
     - 3
     - The connection was reclaimed
   * - ``ST_TORN_DOWN``
     - 4
     - The connection was torn down
   * - ``ST_NOT_ACTIVE``
     - 5
     - The connection was not ACTIVE

Error queue
-----------

The error queue holds 64 entries of four 32-bit words. The interrupt output
``irq`` is high while the queue is not empty and ``ERRQ_CTRL.IRQ_ENABLE`` is
set.

.. list-table:: Error-queue entry
   :header-rows: 1
   :widths: 16 16 68

   * - Word
     - Bits
     - Field
   * - ``ERRQ_DATA0``
     - [3:0]
     - Code (``errq_code_e``)
   * - ``ERRQ_DATA0``
     - [26:16]
     - Connection
   * - ``ERRQ_DATA1``
     - [23:0]
     - PSN
   * - ``ERRQ_DATA2``
     - [23:0]
     - RSN
   * - ``ERRQ_DATA3``
     - [31:0]
     - Low 32 bits of ``now_ns`` when the entry was made

.. list-table:: Error-queue codes (``errq_code_e``)
   :header-rows: 1
   :widths: 26 8 66

   * - Code
     - Value
     - Written when
   * - ``EQ_RETRY_LIMIT``
     - 1
     - A push, pull request or pull data reaches the retransmit limit (PSN
       and RSN of the packet)
   * - ``EQ_RECLAIMED``
     - 2
     - A reclaim starts (PSN and RSN zero)
   * - ``EQ_RESYNC_SENT``
     - 3
     - A resync is sent for the first time
   * - ``EQ_RESYNC_RECEIVED``
     - 4
     - A received resync closes a PSN
   * - ``EQ_RESYNC_FAILED``
     - 5
     - A resync reaches the retransmit limit

PSN and RSN are those of the packet concerned unless the table says
otherwise. Unused bits read as zero.

Entries of one connection are in event order, which is the order in which
the context store admitted the events that wrote them. Entries of different
connections are in the order in which they were made, and the order of
entries made in the same cycle is free.

Counters
--------

Each counter is 32 bits, read-only, and wraps. Reset and
``CONTROL.CNT_CLEAR`` clear them. The two counters marked informational
count internal events whose number depends on timing, so tests check only
that they move.

.. list-table:: Counters (``counter_e``)
   :header-rows: 1
   :widths: 8 28 64

   * - Index
     - Counter
     - Increments on
   * - 0
     - ``RX_DROP_NO_SLOT``
     - An arrival dropped for lack of a delivery or completion slot
   * - 1
     - ``RX_DROP_NO_TTT``
     - An arrival dropped for lack of a TTT entry, the hold reserve
       included
   * - 2
     - ``RX_DROP_BAD_CONN``
     - A packet for an unknown or inactive connection, with a wrong source
       connection, or malformed
   * - 3
     - ``RX_DROP_ORDER``
     - A copy refused with ``NK_ORDER_WAIT``
   * - 4
     - ``RX_DUPLICATE``
     - A duplicate arrival, stale pull data included
   * - 5
     - ``RX_OUT_OF_WINDOW``
     - An arrival above its window
   * - 6
     - ``STALE_ANSWER``
     - A ULP answer dropped
   * - 7
     - ``RETRANSMIT``
     - A packet resent by loss recovery or after an order-wait NACK
   * - 8
     - ``NACK_SENT``
     - A NACK sent, of any kind
   * - 9
     - ``NACK_RECEIVED``
     - A NACK received for an ACTIVE connection
   * - 10
     - ``RESYNC_SENT``
     - A resync packet sent, resends included
   * - 11
     - ``RESYNC_RECEIVED``
     - A resync received for an ACTIVE connection
   * - 12
     - ``TX_PACKETS``
     - A packet sent (an EACK counts once)
   * - 13
     - ``RX_PACKETS``
     - A packet received, dropped ones included (an EACK counts once)
   * - 14
     - ``STALE_RATE``
     - A rate result dropped for its generation (informational)
   * - 15
     - ``STALE_TIMER``
     - A timer fire that found nothing to do (informational)

Registers
---------

The registers are 32 bits wide on a 16-bit byte address space. Bits [1:0]
of the address are ignored. Reserved bits read as zero and ignore writes.
Bytes whose write strobe is clear keep their value, and COMMAND and ERRQ_POP
act on any write. A write to a read-only register is ignored
with OKAY, and a read of a write-only register returns zero.

SLVERR is returned in two cases:

* any access to an address not in the map (a write then has no effect and a
  read returns zero),
* a COMMAND write that is refused (see below).

The block takes one write and one read at a time. A new write address or
data is taken only after the previous write response has been accepted, and
a new read address only after the previous read data. The write response of a
COMMAND write is returned once the command has finished, and until then no
other register write is taken.

For C software, ``include/isz_regs.h`` gives the offset of every register,
the shift and mask of every field (``ISZ_<register>_<field>_SHIFT`` and
``_MASK``, without the field name for a register of one field), the reset
values of the parameters and the codes of the tables below. The result PSNs,
the three reserves and the three pool levels share one field each
(``ISZ_PSN``, ``ISZ_RESERVE`` and ``ISZ_LEVEL``).

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 24 8 58

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x4953_5A00
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x0001_0000 (major [31:16], minor [15:0])
   * - 0x0008
     - ``CONFIG``
     - RO
     - [15:0] connections, [31:16] entries of each pool
   * - 0x000C
     - ``STATUS``
     - RO
     - [0] ``INIT_DONE``
   * - 0x0010
     - ``CONTROL``
     - WO
     - [0] ``CNT_CLEAR``, a write with bit 0 and its byte strobe set clears
       all counters
   * - 0x0100
     - ``CMD_PEER``
     - RW
     - [15:0] peer connection ID
   * - 0x0104
     - ``CMD_FLAGS``
     - RW
     - [0] ``ORDERED``
   * - 0x0108
     - ``CMD_CWND``
     - RW
     - [23:0] initial congestion window, rate-update format
   * - 0x010C
     - ``CMD_FABRIC_TARGET``
     - RW
     - [13:0] fabric delay target, rate-update format
   * - 0x0110
     - ``CMD_ENDPOINT_TARGET``
     - RW
     - [13:0] endpoint delay target, rate-update format
   * - 0x0114
     - ``COMMAND``
     - RW
     - Write: [2:0] ``OPCODE``, [26:16] ``CONN``. Read: the same fields of
       the last command written, accepted or refused, [30] ``ERROR``,
       [31] ``BUSY``
   * - 0x0120
     - ``RES_CTL``
     - RO
     - [1:0] state, [4] ordered, [15:8] generation, [31:16] peer connection
       ID
   * - 0x0124
     - ``RES_NEXT_PSN``
     - RO
     - [23:0] next data PSN
   * - 0x0128
     - ``RES_NEXT_REQ_PSN``
     - RO
     - [23:0] next request PSN
   * - 0x012C
     - ``RES_PEER_RCV_BASE``
     - RO
     - [23:0] peer received base, data window
   * - 0x0130
     - ``RES_PEER_ACK_BASE``
     - RO
     - [23:0] peer acknowledged base, data window
   * - 0x0134
     - ``RES_PEER_REQ_BASE``
     - RO
     - [23:0] peer received base, request window
   * - 0x0138
     - ``RES_RCV_BASE``
     - RO
     - [23:0] own received base, data window
   * - 0x013C
     - ``RES_ACK_BASE``
     - RO
     - [23:0] own acknowledged base, data window
   * - 0x0140
     - ``RES_REQ_BASE``
     - RO
     - [23:0] own received base, request window
   * - 0x0150
     - ``CMD_SEND_PSN``
     - RW
     - [23:0] initial send PSN, data window
   * - 0x0154
     - ``CMD_SEND_REQ_PSN``
     - RW
     - [23:0] initial send PSN, request window
   * - 0x0158
     - ``CMD_RECV_PSN``
     - RW
     - [23:0] initial receive PSN, data window (the peer's initial send PSN)
   * - 0x015C
     - ``CMD_RECV_REQ_PSN``
     - RW
     - [23:0] initial receive PSN, request window (the peer's initial send
       PSN of its request window)
   * - 0x0200 to 0x0228
     - Global parameters
     - RW
     - See the table below
   * - 0x0300
     - ``RUE_CWND_MIN``
     - RW
     - [23:0] ``cwnd_min``
   * - 0x0304
     - ``RUE_CWND_MAX``
     - RW
     - [23:0] ``cwnd_max``
   * - 0x0308
     - ``RUE_INCREASE``
     - RW
     - [15:0] ``additive_increase``, [31:16] ``max_decrease``
   * - 0x030C
     - ``RUE_GAIN``
     - RW
     - [15:0] ``fabric_gain``, [31:16] ``endpoint_gain``
   * - 0x0310
     - ``RUE_FLAGS``
     - RW
     - [0] ``once_per_rtt``
   * - 0x0314 to 0x03FC
     - Reserved
     - RW
     - Read as zero and ignore writes
   * - 0x0400
     - ``DESC_LEVEL``
     - RO
     - [13:0] free packet descriptors
   * - 0x0404
     - ``ITT_LEVEL``
     - RO
     - [13:0] free ITT entries
   * - 0x0408
     - ``TTT_LEVEL``
     - RO
     - [13:0] free TTT entries
   * - 0x0500
     - ``ERRQ_COUNT``
     - RO
     - [6:0] entries in the error queue
   * - 0x0504
     - ``ERRQ_CTRL``
     - RW
     - [0] ``IRQ_ENABLE``, [1] ``OVERFLOW`` (sticky, write 1 to clear,
       writing 0 has no effect)
   * - 0x0508
     - ``ERRQ_POP``
     - WO
     - Any write removes the head entry
   * - 0x0510 to 0x051C
     - ``ERRQ_DATA0`` to ``ERRQ_DATA3``
     - RO
     - Head entry, zero when the queue is empty
   * - 0x0600 to 0x063C
     - ``CNT0`` to ``CNT15``
     - RO
     - Counter *n* at 0x0600 + 4 × *n*

The formats and reset values of the rate-update parameters are given in
`Rate-update engine`_.

.. list-table:: Global parameters (``params_t``)
   :header-rows: 1
   :widths: 10 26 10 22 32

   * - Offset
     - Register
     - Bits
     - Reset value
     - Meaning
   * - 0x0200
     - ``ACK_COUNT``
     - [7:0]
     - 8
     - Arrivals per coalesced ACK
   * - 0x0204
     - ``ACK_TIMEOUT``
     - [23:0]
     - 2,000
     - ACK-coalescing timeout in ns
   * - 0x0208
     - ``REORDER_WINDOW``
     - [23:0]
     - 4,000
     - Reorder window in ns
   * - 0x020C
     - ``RTO_MIN``
     - [23:0]
     - 20,000
     - Minimum retransmit timeout in ns
   * - 0x0210
     - ``PROBE_MIN``
     - [23:0]
     - 10,000
     - Minimum probe timeout in ns
   * - 0x0214
     - ``RETX_LIMIT``
     - [3:0]
     - 7
     - Resends of one packet before it is given up
   * - 0x0218
     - ``LOST_NACK_TIMEOUT``
     - [23:0]
     - 50,000
     - Lost-NACK timeout in ns
   * - 0x021C
     - ``RECLAIM_TIMEOUT``
     - [31:0]
     - 10,000,000
     - Reclaim timeout in ns
   * - 0x0220
     - ``DESC_REQ_RESERVE``
     - [13:0]
     - pool / 8 (1,024 or 128)
     - Descriptors kept from pull requests
   * - 0x0224
     - ``ITT_PUSH_RESERVE``
     - [13:0]
     - pool / 8 (1,024 or 128)
     - ITT entries kept for pushes
   * - 0x0228
     - ``TTT_ORDER_RESERVE``
     - [13:0]
     - pool / 4 (2,048 or 256)
     - TTT entries kept from holding

Connection commands
~~~~~~~~~~~~~~~~~~~

To act on a connection, write the staging registers that the command needs
and then write COMMAND with the opcode and the connection. The command copies
the staging registers when COMMAND is written, so you can rewrite them at
once. BUSY is set from the write until the command has finished, which is
also when the write response is returned. The result registers then hold the
connection's state after the command. Because the bus holds the COMMAND write
for that time, a second command waits on the bus and is never refused for
BUSY. Only a read issued while the write is outstanding can see BUSY set.

.. list-table:: Commands
   :header-rows: 1
   :widths: 12 8 36 44

   * - Command
     - Opcode
     - Uses
     - Refused when
   * - Set-up
     - 1
     - ``CMD_PEER``, ``CMD_FLAGS``, ``CMD_CWND``, ``CMD_FABRIC_TARGET``,
       ``CMD_ENDPOINT_TARGET``, ``CMD_SEND_PSN``, ``CMD_SEND_REQ_PSN``,
       ``CMD_RECV_PSN``, ``CMD_RECV_REQ_PSN``
     - The connection is not IDLE
   * - Modify
     - 2
     - ``CMD_FABRIC_TARGET``, ``CMD_ENDPOINT_TARGET``
     - The connection is not ACTIVE
   * - Teardown
     - 3
     - Nothing
     - The connection is IDLE or RECLAIMING
   * - Read
     - 4
     - Nothing
     - Never

A command is also refused when its opcode is not in the table or when its
connection is not below the connection count. A refused command has no
effect, gets SLVERR and sets ``COMMAND.ERROR``. An accepted command clears
``COMMAND.ERROR``. A teardown command finishes when the
connection has entered RECLAIMING, and the walk then continues on its own.
Read the connection until it shows IDLE before you set it up again.

Initial PSNs
~~~~~~~~~~~~

A set-up starts each of the connection's four windows at a staged PSN and
clears the rest of the context. The result registers then show the values
below, and every bitmap is zero.

.. list-table:: Context fields set from the staging registers
   :header-rows: 1
   :widths: 30 70

   * - Staging register
     - Fields set at set-up
   * - ``CMD_SEND_PSN``
     - Next data PSN, peer received base and peer acknowledged base of the
       data window (``RES_NEXT_PSN``, ``RES_PEER_RCV_BASE``,
       ``RES_PEER_ACK_BASE``)
   * - ``CMD_SEND_REQ_PSN``
     - Next request PSN and peer received base of the request window
       (``RES_NEXT_REQ_PSN``, ``RES_PEER_REQ_BASE``)
   * - ``CMD_RECV_PSN``
     - Own received base and own acknowledged base of the data window
       (``RES_RCV_BASE``, ``RES_ACK_BASE``)
   * - ``CMD_RECV_REQ_PSN``
     - Own received base of the request window (``RES_REQ_BASE``)

Both ends must agree. The value you give one end's ``CMD_SEND_PSN`` must be
given to the other end's ``CMD_RECV_PSN``, and likewise for
``CMD_SEND_REQ_PSN`` and ``CMD_RECV_REQ_PSN``. Otherwise the receiver places
the first arrivals below or above its window and drops them, and the
connection makes no progress. Any 24-bit value is
allowed, and PSNs wrap from 2\ :sup:`24` − 1 to 0. The registers reset to
zero and keep their values between commands, so a connection set up without
writing them starts at PSN 0 on both windows.

Error-queue access
~~~~~~~~~~~~~~~~~~

Read ``ERRQ_COUNT``, read ``ERRQ_DATA0`` to ``ERRQ_DATA3`` for the head
entry, then write ``ERRQ_POP``. A POP on an empty queue has no effect.
``OVERFLOW`` is set when an entry arrives at a full queue. That entry is
lost and the queued ones are kept. An entry that finds a free slot is always
queued, even when several are made in one cycle. ``OVERFLOW`` stays set until
you write 1 to it. ``IRQ_ENABLE`` resets to 0.

Reset and initialization
------------------------

The block has one clock domain, so a reset acts on all of it. While
``rst_n`` is low, and until the synchronizer releases the internal reset two
cycles after ``rst_n`` rises, all output valids and readies are low,
``pull_credit`` and ``irq`` are low, and no transfer is accepted.

A reset returns all connections to IDLE with generation 0. Transactions in
flight are lost without completion, and the ULP must start again with its
full count of pull credits. Counters are cleared, the error queue is
emptied with ``OVERFLOW`` and ``IRQ_ENABLE`` clear, the parameters return to
their reset values and the staging registers to zero. The peer sees the
connection vanish, and its own transactions end by retry exhaustion or
reclaim.

After the reset is released an init sweep clears every RAM that holds
control state: contexts, free lists, timer state and links, timer-wheel slot
heads, scheduler membership, the scheduler's lists and the rate table. It
steps the tag of every TTT entry by one rather than clearing it, and this
counts as an allocation of the entry (see `ULP answers`_). The
sweep takes at most ``conns × 4 + 64`` cycles, which is about 8,300 cycles at
2,048 connections and 1,100 at 256. Tests use the bounds 9,000 and 1,200
cycles from the rise of ``rst_n``. Until the sweep ends ``req_ready``,
``rsp_ready``, ``rx_tready``, ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` stay low and no valid output is raised.
``STATUS.INIT_DONE`` is set when the sweep has ended, so the first register
read after a reset is taken once it is set.

A transfer offered in the first cycle after a reset ends waits, with its
valid held high, until the port's ready rises, and is then taken like any
other.

Performance
-----------

Tests measure these figures against the limits given.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Limit
   * - Sustained events with all connections active under random traffic,
       over 200,000 cycles
     - One transmit and one receive event every 4 cycles
   * - Timer lateness with 8,192 timers armed, at most 12 deadlines in any
       aligned 32 ns interval and at most 2,816 in any aligned 8.192 µs
       interval, with re-arms offered at one per 4 cycles on average
     - 0 to 128 ns after the deadline
   * - Departure after the pacing time at 90 % load
     - 99 % within 64 ns, none early
   * - Cycles from an ACK on ``rx_tdata`` to a transmit decision that uses
       the new window or congestion window
     - 40

The timer figure is the load that the timer wheel sustains. Above it a timer
still never fires before its deadline, but it can fire more than 128 ns
after it.
