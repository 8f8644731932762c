"""Checks of transmitted headers"""

from dataclasses import dataclass, field

from model import layouts as lay


@dataclass
class Sent:
    ptype: int
    rsn: int
    itt_idx: int
    length: int
    handle: int
    code: int
    first_ns: int
    copies: set = field(default_factory=set)
    older: set = field(default_factory=set)
    attempts: int = 0
    txn: object = None
    resyncs: int = 0
    attempt_ns: int = 0


@dataclass
class Flow:
    """Packets one end sends on one connection, and what the other end does with them."""

    sender: str
    conn: int
    next_data_psn: int = 0
    next_req_psn: int = 0
    data: dict = field(default_factory=dict)
    req: dict = field(default_factory=dict)
    last_push_rsn: int = None
    last_pull_rsn: int = None
    got_data: dict = field(default_factory=dict)
    got_req: set = field(default_factory=set)
    ackable: set = field(default_factory=set)
    t1_rx: dict = field(default_factory=dict)
    rcv_base: int = 0
    ack_base: int = 0
    req_base: int = 0
    told_ack_base: int = 0
    told_req_base: int = 0
    nacks: list = field(default_factory=list)
    pull_data_sent: set = field(default_factory=set)
    data_window_peak: int = 0


@dataclass
class Packet:
    beats: list
    users: list
    ptype: int
    header: object
    extension: object = None
    sent_ns: int = 0

    def is_ack(self):
        return self.ptype in (lay.PT_BACK, lay.PT_EACK)

    def describe(self):
        name = lay.PACKET_NAMES.get(self.ptype, f"type {self.ptype}")
        h = self.header
        if self.is_ack():
            return (f"{name} {h.src_conn}->{h.dst_conn} rcv {h.rcv_base} ack {h.ack_base} "
                    f"req {h.req_base}")
        text = f"{name} {h.src_conn}->{h.dst_conn} psn {h.psn} rsn {h.rsn}"
        if self.ptype == lay.PT_NACK:
            text += f" kind {h.nack_kind}"
        return text


def parse(beats, users):
    ptype = beats[0] >> 252
    if ptype in (lay.PT_BACK, lay.PT_EACK):
        header = lay.HDR_ACK.unpack(beats[0])
    else:
        header = lay.HDR_DATA.unpack(beats[0])
    packet = Packet(list(beats), list(users), ptype, header)
    if ptype == lay.PT_EACK and len(beats) == 2:
        packet.extension = lay.HDR_EACK_EXT.unpack(beats[1])
    return packet


class WireChecker:
    """Checks every transmitted header against the model and the packets delivered so far."""

    def __init__(self, model):
        self.model = model
        self.flows = {}
        self.tx_packets = {}
        self.rx_packets = {}
        self.itt_holders = {}
        self.rx_types = {}

    def fail(self, message):
        self.model.fail(message)

    def check(self, condition, message):
        if not condition:
            self.model.check(condition, message)

    def require(self, condition, message):
        if not condition:
            self.model.fail(message)

    def flow(self, sender, conn):
        key = (sender, conn)
        if key not in self.flows:
            self.flows[key] = Flow(sender, conn)
        return self.flows[key]

    def forget_flow(self, sender, conn):
        """Start a connection's flow afresh at set-up."""
        self.flows.pop((sender, conn), None)

    def start_flow(self, sender, conn, data_psn, req_psn):
        """Start a flow at the initial PSNs its sender was set up with."""
        self.flows[(sender, conn)] = Flow(sender, conn, next_data_psn=data_psn,
                                          next_req_psn=req_psn, rcv_base=data_psn,
                                          ack_base=data_psn, req_base=req_psn,
                                          told_ack_base=data_psn, told_req_base=req_psn)

    def forget_all(self):
        """Drop every flow and count after a block reset."""
        self.flows = {}
        self.itt_holders = {}
        self.tx_packets = {}
        self.rx_packets = {}
        self.rx_types = {}

    # Transmit side

    def on_tx(self, inst, beats, users, now_ns):
        packet = parse(beats, users)
        packet.sent_ns = now_ns
        where = f"{inst} TX {packet.describe()}"
        self.tx_packets[inst] = self.tx_packets.get(inst, 0) + 1

        # Framing
        expected_beats = lay.beats_of(packet.ptype)
        self.require(expected_beats is not None, f"{where}: unknown packet type")
        self.check(len(beats) == expected_beats, f"{where}: {len(beats)} beats")
        if len(users) == 2:
            self.check(users[1] == 0, f"{where}: tuser {users[1]:#x} on the second beat")
        user = lay.TX_USER.unpack(users[0])
        self.check(user.zero == 0, f"{where}: tuser upper bits set")

        # Connection
        h = packet.header
        c = self.model.conns.get((inst, h.src_conn))
        self.check(h.src_conn < self.model.cfg.conns, f"{where}: src_conn past the connections")
        self.require(c is not None, f"{where}: connection never set up")
        self.check(c.state == lay.CONN_ACTIVE, f"{where}: connection not ACTIVE")
        self.check(h.dst_conn == c.peer_id, f"{where}: dst_conn is not the peer {c.peer_id}")

        if packet.is_ack():
            self.check(user.length == 0, f"{where}: tuser length {user.length}")
            self.check_ack(inst, c, packet, where, now_ns)
        else:
            self.check_data_fields(packet, where)
            if packet.ptype in (lay.PT_PUSH, lay.PT_PULL_DATA):
                self.check(user.length == h.length, f"{where}: tuser length {user.length}, "
                           f"header {h.length}")
                self.check(user.handle == h.handle, f"{where}: tuser handle {user.handle:#x}, "
                           f"header {h.handle:#x}")
            else:
                self.check(user.length == 0, f"{where}: tuser length {user.length}")
            self.check(h.itt_idx < self.model.cfg.pool, f"{where}: itt_idx {h.itt_idx} past the pool")
            if packet.ptype in (lay.PT_PUSH, lay.PT_PULL_REQ, lay.PT_PULL_DATA, lay.PT_RESYNC):
                self.check(lay.time_before_eq(h.t1, now_ns % lay.TIME_MOD),
                           f"{where}: t1 {h.t1} is after the send time {now_ns % lay.TIME_MOD}")
            handler = {
                lay.PT_PUSH: self.check_push,
                lay.PT_PULL_REQ: self.check_pull_request,
                lay.PT_PULL_DATA: self.check_pull_data,
                lay.PT_RESYNC: self.check_resync,
                lay.PT_NACK: self.check_nack,
                lay.PT_NACK_QUERY: self.check_nack_query,
            }[packet.ptype]
            handler(inst, c, packet, where, now_ns)
        return packet

    def check_data_fields(self, packet, where):
        h = packet.header
        if packet.ptype == lay.PT_NACK:
            self.check(h.nack_kind in lay.NACK_FIELDS, f"{where}: NACK kind {h.nack_kind}")
            allowed = lay.NACK_FIELDS[h.nack_kind]
        else:
            allowed = lay.DATA_FIELDS[packet.ptype]
        for name, value in vars(h).items():
            if name not in allowed and name not in lay.ALWAYS_FIELDS:
                self.check(value == 0, f"{where}: field {name} is {value:#x}, must be zero")

    def new_psn(self, flow, window, psn, where):
        """Check a first copy's PSN and the window it is sent in."""
        if window == "data":
            self.check(psn == flow.next_data_psn, f"{where}: new data psn {psn}, expected "
                       f"{flow.next_data_psn}")
            flow.next_data_psn = (psn + 1) % lay.SEQ_MOD
            distance = lay.seq_distance(psn, flow.told_ack_base)
            self.check(distance < lay.DATA_WINDOW, f"{where}: psn {psn} outside the data window "
                       f"(peer ack_base {flow.told_ack_base} delivered so far)")
            flow.data_window_peak = max(flow.data_window_peak, distance + 1)
        else:
            self.check(psn == flow.next_req_psn, f"{where}: new request psn {psn}, expected "
                       f"{flow.next_req_psn}")
            flow.next_req_psn = (psn + 1) % lay.SEQ_MOD
            distance = lay.seq_distance(psn, flow.told_req_base)
            self.check(distance < lay.REQ_WINDOW, f"{where}: psn {psn} outside the request window "
                       f"(peer req_base {flow.told_req_base} delivered so far)")

    def claim_itt(self, inst, txn, itt_idx, where):
        if txn.itt_idx is None:
            other = self.itt_holders.get((inst, itt_idx))
            if other is not None:
                self.check(other.completion is not None, f"{where}: itt_idx {itt_idx} still "
                           f"held by {other.name()}")
            self.itt_holders[(inst, itt_idx)] = txn
            txn.itt_idx = itt_idx
        self.check(txn.itt_idx == itt_idx, f"{where}: itt_idx {itt_idx}, earlier copy {txn.itt_idx}")

    def same_copy(self, sent, h, where):
        self.check(sent.rsn == h.rsn, f"{where}: rsn differs from the earlier copy ({sent.rsn})")
        self.check(sent.itt_idx == h.itt_idx, f"{where}: itt_idx differs from the earlier copy")
        self.check(sent.length == h.length, f"{where}: length differs from the earlier copy")
        self.check(sent.handle == h.handle, f"{where}: handle differs from the earlier copy")
        self.check(sent.code == h.code, f"{where}: code differs from the earlier copy")

    def check_push(self, inst, c, packet, where, now_ns):
        h = packet.header
        flow = self.flow(inst, h.src_conn)
        txn = self.model.initiator_txn(inst, h.src_conn, h.rsn)
        self.require(txn is not None and txn.op == lay.OP_PUSH, f"{where}: no push with this rsn")
        self.check(h.length == txn.length, f"{where}: length {h.length}, request {txn.length}")
        self.check(h.handle == txn.handle, f"{where}: handle differs from the request")
        sent = flow.data.get(h.psn)
        if sent is None:
            self.new_psn(flow, "data", h.psn, where)
            self.check(h.retry == 0 and h.attempt == 0, f"{where}: first copy with retry "
                       f"{h.retry} attempt {h.attempt}")
            if flow.last_push_rsn is not None:
                self.check(lay.seq_before(flow.last_push_rsn, h.rsn), f"{where}: push sent after "
                           f"rsn {flow.last_push_rsn}")
            flow.last_push_rsn = h.rsn
            self.check(txn.psn is None, f"{where}: push already sent as psn {txn.psn}")
            self.check(lay.time_before_eq(txn.accept_ns % lay.TIME_MOD, h.t1),
                       f"{where}: t1 {h.t1} before the request was taken")
            txn.psn = h.psn
            self.claim_itt(inst, txn, h.itt_idx, where)
            sent = Sent(h.ptype, h.rsn, h.itt_idx, h.length, h.handle, h.code, now_ns, txn=txn,
                        attempt_ns=now_ns)
            sent.copies.add((0, 0))
            flow.data[h.psn] = sent
            return
        self.check(sent.ptype == lay.PT_PUSH, f"{where}: psn was sent as type {sent.ptype}")
        self.same_copy(sent, h, where)
        if (h.retry, h.attempt) in sent.copies:
            return
        previous = sent.attempts % 8
        if (h.retry, h.attempt) != (1, (previous + 1) % 8) and (h.retry, h.attempt) in sent.older:
            # A copy of an earlier attempt keeps its own descriptor, so loss recovery can
            # resend it after the retry went out while no ACK reported it received
            return

        # RNR retry
        self.check(h.retry == 1 and h.attempt == (previous + 1) % 8,
                   f"{where}: copy with retry {h.retry} attempt {h.attempt} after attempt {previous}")
        # Only a NACK that arrived after the answered copy was sent can start this retry
        nacks = [n for n in flow.nacks
                 if n[0] == lay.NK_RNR and n[1] == h.psn and n[2] == previous
                 and n[4] >= sent.attempt_ns]
        self.check(nacks, f"{where}: RNR retry without an RNR NACK for attempt {previous}")
        if nacks:
            earliest = min(n[4] + n[3] * 1000 for n in nacks) % lay.TIME_MOD
            self.check(lay.time_before_eq(earliest, h.t1), f"{where}: RNR retry sent at {h.t1}, "
                       f"before the delay ended at {earliest}")
        sent.attempts += 1
        sent.attempt_ns = now_ns
        sent.older |= sent.copies
        sent.copies = {(h.retry, h.attempt)}

    def check_pull_request(self, inst, c, packet, where, now_ns):
        h = packet.header
        flow = self.flow(inst, h.src_conn)
        txn = self.model.initiator_txn(inst, h.src_conn, h.rsn)
        self.require(txn is not None and txn.op == lay.OP_PULL, f"{where}: no pull with this rsn")
        self.check(h.req_window == 1, f"{where}: req_window clear")
        self.check(h.length == txn.length, f"{where}: length {h.length}, request {txn.length}")
        self.check(h.handle == txn.handle, f"{where}: handle differs from the request")
        sent = flow.req.get(h.psn)
        if sent is None:
            self.new_psn(flow, "req", h.psn, where)
            if flow.last_pull_rsn is not None:
                self.check(lay.seq_before(flow.last_pull_rsn, h.rsn), f"{where}: pull request sent "
                           f"after rsn {flow.last_pull_rsn}")
            flow.last_pull_rsn = h.rsn
            self.check(txn.psn is None, f"{where}: pull already sent as psn {txn.psn}")
            self.check(lay.time_before_eq(txn.accept_ns % lay.TIME_MOD, h.t1),
                       f"{where}: t1 {h.t1} before the request was taken")
            txn.psn = h.psn
            self.claim_itt(inst, txn, h.itt_idx, where)
            flow.req[h.psn] = Sent(h.ptype, h.rsn, h.itt_idx, h.length, h.handle, h.code, now_ns,
                                   txn=txn)
            return
        self.check(sent.ptype == lay.PT_PULL_REQ, f"{where}: psn was sent as type {sent.ptype}")
        self.same_copy(sent, h, where)

    def check_pull_data(self, inst, c, packet, where, now_ns):
        h = packet.header
        flow = self.flow(inst, h.src_conn)
        txn = self.model.initiator_txn(c.peer_inst, c.peer_id, h.rsn)
        self.require(txn is not None and txn.op == lay.OP_PULL, f"{where}: peer has no pull with "
                   "this rsn")
        self.check(h.itt_idx == txn.itt_idx, f"{where}: itt_idx {h.itt_idx}, pull request "
                   f"{txn.itt_idx}")
        answer = txn.final_answer()
        self.require(answer is not None, f"{where}: pull data before a final answer")
        if answer.kind == lay.RSP_SUCCESS:
            self.check(h.length == answer.length and h.handle == answer.handle and h.code == 0,
                       f"{where}: length {h.length} handle {h.handle:#x} code {h.code}, answer "
                       f"length {answer.length} handle {answer.handle:#x}")
        else:
            self.check(h.length == 0 and h.handle == 0 and h.code == answer.code,
                       f"{where}: CIE pull data with length {h.length} handle {h.handle:#x} "
                       f"code {h.code}, answer code {answer.code}")
        sent = flow.data.get(h.psn)
        if sent is None:
            self.new_psn(flow, "data", h.psn, where)
            flow.data[h.psn] = Sent(h.ptype, h.rsn, h.itt_idx, h.length, h.handle, h.code, now_ns,
                                    txn=txn)
            self.check(id(txn) not in flow.pull_data_sent, f"{where}: second pull data for "
                       f"{txn.name()}")
            flow.pull_data_sent.add(id(txn))
            return
        self.check(sent.ptype == lay.PT_PULL_DATA, f"{where}: psn was sent as type {sent.ptype}")
        self.same_copy(sent, h, where)

    def check_resync(self, inst, c, packet, where, now_ns):
        h = packet.header
        flow = self.flow(inst, h.src_conn)
        closed = (flow.req if h.req_window else flow.data).get(h.psn)
        self.require(closed is not None, f"{where}: closes a psn never sent")
        self.check(closed.ptype == h.code, f"{where}: code {h.code}, closed type {closed.ptype}")
        self.check(closed.rsn == h.rsn and closed.itt_idx == h.itt_idx,
                   f"{where}: rsn or itt_idx differ from the closed packet")
        closed.resyncs += 1

    def check_nack(self, inst, c, packet, where, now_ns):
        h = packet.header
        flow = self.flow(c.peer_inst, c.peer_id)
        if h.nack_kind in (lay.NK_RNR, lay.NK_CIE):
            sent = flow.data.get(h.psn)
            self.require(sent is not None and sent.ptype == lay.PT_PUSH, f"{where}: no push with this psn")
            self.check(sent.rsn == h.rsn and sent.itt_idx == h.itt_idx,
                       f"{where}: rsn or itt_idx differ from the push")
            txn = sent.txn
            kind = lay.RSP_RNR if h.nack_kind == lay.NK_RNR else lay.RSP_CIE
            matches = [a for index, a in enumerate(txn.answers)
                       if a.kind == kind and index % 8 == h.attempt
                       and (a.rnr_delay if kind == lay.RSP_RNR else a.code)
                       == (h.delay if kind == lay.RSP_RNR else h.code)]
            self.check(matches, f"{where}: no matching answer for attempt {h.attempt} "
                       f"(answers {[(a.kind, a.rnr_delay, a.code) for a in txn.answers]})")
        elif h.nack_kind == lay.NK_ORDER_WAIT:
            sent = (flow.req if h.req_window else flow.data).get(h.psn)
            self.require(sent is not None, f"{where}: refuses a psn never sent")
            if h.code == lay.PT_RESYNC:
                self.check(sent.resyncs > 0, f"{where}: refuses a resync never sent")
            else:
                self.check(h.code == sent.ptype and h.code in (lay.PT_PUSH, lay.PT_PULL_REQ),
                           f"{where}: code {h.code} for a packet of type {sent.ptype}")
            self.check(sent.rsn == h.rsn and sent.itt_idx == h.itt_idx,
                       f"{where}: rsn or itt_idx differ from the refused packet")
        elif h.nack_kind == lay.NK_NONE_PENDING:
            self.check_ack_claim(flow, h.psn, where)

    def check_nack_query(self, inst, c, packet, where, now_ns):
        h = packet.header
        flow = self.flow(inst, h.src_conn)
        self.check(lay.seq_before_eq(h.psn, flow.told_ack_base), f"{where}: psn {h.psn} after the "
                   f"peer's ack_base {flow.told_ack_base} delivered so far")

    def check_ack_claim(self, flow, base, where):
        """Every data PSN below base must be acknowledgeable by the receiver."""
        span = lay.seq_distance(base, flow.ack_base)
        self.check(span < lay.SEQ_HALF, f"{where}: ack_base {base} before {flow.ack_base}, reported "
                   "earlier")
        for step in range(span):
            psn = (flow.ack_base + step) % lay.SEQ_MOD
            self.check(psn in flow.ackable, f"{where}: acknowledges psn {psn}, which was never "
                       "answered with success, received as pull data or closed")

    def check_ack(self, inst, c, packet, where, now_ns):
        h = packet.header
        flow = self.flow(c.peer_inst, c.peer_id)
        self.check(h.reserved == 0, f"{where}: reserved bits set")
        if not h.retry_valid:
            self.check(h.retry_psn == 0 and h.retry_attempt == 0, f"{where}: retry fields without "
                       "retry_valid")
        else:
            copies = flow.got_data.get(h.retry_psn, set())
            self.check((lay.PT_PUSH, 1, h.retry_attempt) in copies, f"{where}: retry receipt for psn "
                       f"{h.retry_psn} attempt {h.retry_attempt}, never received")

        # Bitmaps
        rcv_bitmap = ack_bitmap = 0
        if packet.extension is not None:
            rcv_bitmap = packet.extension.rcv_bitmap
            ack_bitmap = packet.extension.ack_bitmap
            self.check(rcv_bitmap or ack_bitmap, f"{where}: EACK with both data bitmaps empty")
        self.check(not (rcv_bitmap & 1) and not (ack_bitmap & 1) and not (h.req_bitmap & 1),
                   f"{where}: bit 0 of a bitmap set")

        # Received data
        span = lay.seq_distance(h.rcv_base, flow.rcv_base)
        self.check(span < lay.SEQ_HALF, f"{where}: rcv_base went back from {flow.rcv_base}")
        for step in range(span):
            psn = (flow.rcv_base + step) % lay.SEQ_MOD
            self.check(psn in flow.got_data, f"{where}: reports psn {psn} received, never delivered")
        for i in range(1, lay.DATA_WINDOW):
            if rcv_bitmap >> i & 1:
                psn = (h.rcv_base + i) % lay.SEQ_MOD
                self.check(psn in flow.got_data, f"{where}: bitmap reports psn {psn} received, "
                           "never delivered")

        # Acknowledged data
        self.check(lay.seq_before_eq(h.ack_base, h.rcv_base), f"{where}: ack_base after rcv_base")
        self.check_ack_claim(flow, h.ack_base, where)
        for i in range(1, lay.DATA_WINDOW):
            if ack_bitmap >> i & 1:
                psn = (h.ack_base + i) % lay.SEQ_MOD
                self.check(psn in flow.ackable, f"{where}: bitmap acknowledges psn {psn}")
                received = lay.seq_before(psn, h.rcv_base) or rcv_bitmap >> lay.seq_distance(psn, h.rcv_base) & 1
                self.check(received, f"{where}: psn {psn} acknowledged but not received")

        # Received requests
        span = lay.seq_distance(h.req_base, flow.req_base)
        self.check(span < lay.SEQ_HALF, f"{where}: req_base went back from {flow.req_base}")
        for step in range(span):
            psn = (flow.req_base + step) % lay.SEQ_MOD
            self.check(psn in flow.got_req, f"{where}: reports request psn {psn}, never delivered")
        for i in range(1, lay.REQ_WINDOW):
            if h.req_bitmap >> i & 1:
                psn = (h.req_base + i) % lay.SEQ_MOD
                self.check(psn in flow.got_req, f"{where}: bitmap reports request psn {psn}")

        # Echoed time
        if flow.t1_rx:
            self.check(h.echo_t1 in flow.t1_rx, f"{where}: echo_t1 {h.echo_t1} is no T1 received")
            earliest_rx = flow.t1_rx[h.echo_t1]
            bound = (now_ns - earliest_rx) % lay.TIME_MOD
            self.check(h.residence <= bound, f"{where}: residence {h.residence} ns, only {bound} ns "
                       "since the echoed packet arrived")
        flow.rcv_base, flow.ack_base, flow.req_base = h.rcv_base, h.ack_base, h.req_base

    # Receive side

    def on_rx(self, inst, sender, packet, rx_ns):
        """Record a packet that the network handed to instance inst."""
        self.rx_packets[inst] = self.rx_packets.get(inst, 0) + 1
        key = (inst, packet.ptype)
        self.rx_types[key] = self.rx_types.get(key, 0) + 1
        h = packet.header
        if packet.is_ack():
            flow = self.flow(inst, h.dst_conn)
            if lay.seq_before(flow.told_ack_base, h.ack_base):
                flow.told_ack_base = h.ack_base
            if lay.seq_before(flow.told_req_base, h.req_base):
                flow.told_req_base = h.req_base
            return
        if packet.ptype == lay.PT_NACK:
            flow = self.flow(inst, h.dst_conn)
            flow.nacks.append((h.nack_kind, h.psn, h.attempt, h.delay, rx_ns))
            return
        if packet.ptype not in (lay.PT_PUSH, lay.PT_PULL_REQ, lay.PT_PULL_DATA, lay.PT_RESYNC):
            return
        flow = self.flow(sender, h.src_conn)
        rx_time = rx_ns % lay.TIME_MOD
        if h.t1 not in flow.t1_rx or lay.time_before_eq(rx_time, flow.t1_rx[h.t1]):
            flow.t1_rx[h.t1] = rx_time
        if h.req_window:
            flow.got_req.add(h.psn)
            return
        flow.got_data.setdefault(h.psn, set()).add((packet.ptype, h.retry, h.attempt))
        if packet.ptype in (lay.PT_PULL_DATA, lay.PT_RESYNC):
            flow.ackable.add(h.psn)

    def on_push_success(self, txn):
        """The target ULP answered a push with success, so its PSN may be acknowledged."""
        self.flow(txn.inst, txn.conn).ackable.add(txn.psn)
