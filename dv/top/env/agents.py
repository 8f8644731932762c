"""ULP and packet-path agents"""

import heapq
from collections import deque
from types import SimpleNamespace

from model import layouts as lay
from model.wire import parse

from env.bench import (FLAG_CPL_VALID, FLAG_DLV_VALID, FLAG_PULL_CREDIT, FLAG_REQ_READY,
                       FLAG_RSP_READY, FLAG_RX_READY, FLAG_TX_VALID)


class Readiness:
    """Random ready for a sink, high with a given probability each cycle."""

    def __init__(self, rng, probability=1.0):
        self.rng = rng
        self.probability = probability

    def next(self):
        return 1 if self.probability >= 1.0 or self.rng.random() < self.probability else 0


class Initiator:
    """Initiator ULP: presents requests in order and spends pull credits."""

    def __init__(self, name, ports, model, rng, credits):
        self.name = name
        self.ports = ports
        self.model = model
        self.rng = rng
        self.full_credits = credits
        self.credits = credits
        self.queue = deque()
        self.offered = None
        self.gap_probability = 0.0
        self.next_tag = 0
        self.accepted = 0
        self.stalled_on_credit = 0

    def reset(self):
        self.queue.clear()
        self.offered = None
        self.credits = self.full_credits
        self.ports.req_valid.set(0)

    def add(self, conn, op, length, handle):
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % (1 << 16)
        self.queue.append(SimpleNamespace(conn=conn, op=op, length=length, handle=handle, tag=tag))

    def idle(self):
        return not self.queue and self.offered is None

    def drive(self, loop):
        if self.offered is None and self.queue:
            if self.gap_probability and self.rng.random() < self.gap_probability:
                self.ports.req_valid.set(0)
                return
            head = self.queue[0]
            if head.op == lay.OP_PULL:
                if self.credits == 0:
                    self.stalled_on_credit += 1
                    self.ports.req_valid.set(0)
                    return
                self.credits -= 1
            self.offered = self.queue.popleft()
            fields = vars(self.offered)
            self.ports.req.set(lay.REQ.pack(**fields))
        self.ports.req_valid.set(1 if self.offered is not None else 0)

    def sample(self, loop, flags):
        if self.offered is not None and flags & FLAG_REQ_READY:
            self.model.request_accepted(self.name, self.offered, loop.cycle, loop.now_ns())
            self.accepted += 1
            self.offered = None
        if flags & FLAG_PULL_CREDIT:
            self.credits += 1
            self.model.pull_credit(self.name)


def success_policy(rng):
    """Answer every delivery with success, and a pull with a random length and handle."""

    def decide(txn, dlv):
        if dlv.op == lay.OP_PULL:
            return lay.RSP_SUCCESS, 0, 0, rng.getrandbits(48), rng.randint(0, dlv.length)
        return lay.RSP_SUCCESS, 0, 0, 0, 0

    return decide


class Target:
    """Target ULP: takes deliveries and answers each after a random latency."""

    def __init__(self, name, ports, model, wire, rng):
        self.name = name
        self.ports = ports
        self.model = model
        self.wire = wire
        self.rng = rng
        self.readiness = Readiness(rng)
        self.latency = (4, 40)
        self.latency_of = None
        self.policy = success_policy(rng)
        self.forced_rnr_delay = 1
        self.ready = 0
        self.sequence = 0
        self.eligible = []
        self.fifos = {}
        self.rnr_pending = {}
        self.offered = None
        self.delivered = 0
        self.answered = 0
        self.forced_rnr = 0
        self.stale_answered = 0

    def reset(self):
        self.eligible = []
        self.fifos = {}
        self.rnr_pending = {}
        self.offered = None
        self.ports.rsp_valid.set(0)

    def idle(self):
        return self.offered is None and not self.eligible and not any(self.fifos.values())

    def offer_stale(self, ttt_idx, atag):
        """Offer an answer that matches no delivery."""
        fields = dict(ttt_idx=ttt_idx, atag=atag, kind=lay.RSP_SUCCESS, rnr_delay=0, code=0,
                      handle=0, length=0)
        self.offered = SimpleNamespace(item=None, fields=fields)
        self.ports.rsp.set(lay.RSP.pack(**fields))

    def drive(self, loop):
        self.ready = self.readiness.next()
        self.ports.dlv_ready.set(self.ready)
        if self.offered is None and self.eligible and self.eligible[0][0] <= loop.cycle:
            _, _, item = heapq.heappop(self.eligible)
            self.offered = self.decide(item)
            self.ports.rsp.set(lay.RSP.pack(**self.offered.fields))
        self.ports.rsp_valid.set(1 if self.offered is not None else 0)

    def decide(self, item):
        txn, dlv = item.txn, item.dlv
        connection = self.model.connection(self.name, dlv.conn)
        pending = self.rnr_pending.setdefault(dlv.conn, set())
        blocked = connection.ordered and any(lay.seq_before(rsn, dlv.rsn) for rsn in pending)
        if blocked:
            # Keep the ordered-connection rule: after an RNR, later RSNs get RNR too
            kind, delay, code, handle, length = lay.RSP_RNR, self.forced_rnr_delay, 0, 0, 0
            self.forced_rnr += 1
        else:
            kind, delay, code, handle, length = self.policy(txn, dlv)
        if kind == lay.RSP_RNR and connection.ordered:
            pending.add(dlv.rsn)
        if kind != lay.RSP_SUCCESS or dlv.op == lay.OP_PUSH:
            handle, length = 0, 0
        fields = dict(ttt_idx=dlv.ttt_idx, atag=dlv.atag, kind=kind, rnr_delay=delay, code=code,
                      handle=handle, length=length)
        return SimpleNamespace(item=item, fields=fields)

    def sample(self, loop, flags):
        if self.offered is not None and flags & FLAG_RSP_READY:
            self.answered_now(loop)
        if self.ready and flags & FLAG_DLV_VALID:
            dlv = lay.DLV.unpack(self.ports.dlv.value.to_unsigned())
            txn = self.model.delivery(self.name, dlv, loop.cycle, loop.now_ns())
            self.delivered += 1
            if dlv.retry:
                self.rnr_pending.get(dlv.conn, set()).discard(dlv.rsn)
            latency = self.latency_of(dlv) if self.latency_of else self.latency
            due = loop.cycle + self.rng.randint(*latency)
            item = SimpleNamespace(txn=txn, dlv=dlv, due=due)
            if self.model.connection(self.name, dlv.conn).ordered:
                fifo = self.fifos.setdefault(dlv.conn, deque())
                fifo.append(item)
                if len(fifo) == 1:
                    self.make_eligible(item, loop.cycle)
            else:
                self.make_eligible(item, loop.cycle)

    def make_eligible(self, item, cycle):
        self.sequence += 1
        heapq.heappush(self.eligible, (max(item.due, cycle), self.sequence, item))

    def answered_now(self, loop):
        item = self.offered.item
        rsp = SimpleNamespace(**self.offered.fields)
        self.offered = None
        if item is None:
            self.stale_answered += 1
            return
        self.answered += 1
        live = self.model.answer(self.name, item.dlv.conn, item.txn, rsp, loop.now_ns())
        if not live:
            # An answer to a torn-down or reclaimed connection, which the block drops
            self.stale_answered += 1
        elif rsp.kind == lay.RSP_SUCCESS and item.dlv.op == lay.OP_PUSH:
            self.wire.on_push_success(item.txn)
        fifo = self.fifos.get(item.dlv.conn)
        if fifo:
            fifo.popleft()
            if fifo:
                self.make_eligible(fifo[0], loop.cycle)


class CompletionSink:
    def __init__(self, name, ports, model, rng):
        self.name = name
        self.ports = ports
        self.model = model
        self.readiness = Readiness(rng)
        self.ready = 0
        self.completed = 0
        self.by_status = {}

    def drive(self, loop):
        self.ready = self.readiness.next()
        self.ports.cpl_ready.set(self.ready)

    def sample(self, loop, flags):
        if self.ready and flags & FLAG_CPL_VALID:
            cpl = lay.CPL.unpack(self.ports.cpl.value.to_unsigned())
            self.model.completion(self.name, cpl, loop.cycle)
            self.completed += 1
            self.by_status[cpl.status] = self.by_status.get(cpl.status, 0) + 1


class PacketSink:
    """Packet builder: collects transmitted beats into packets."""

    def __init__(self, name, ports, wire, rng, forward):
        self.name = name
        self.ports = ports
        self.wire = wire
        self.readiness = Readiness(rng)
        self.forward = forward
        self.ready = 0
        self.beats = []
        self.users = []
        self.packets = 0

    def reset(self):
        self.beats = []
        self.users = []

    def drive(self, loop):
        self.ready = self.readiness.next()
        self.ports.tx_tready.set(self.ready)

    def sample(self, loop, flags):
        if not (self.ready and flags & FLAG_TX_VALID):
            return
        self.beats.append(self.ports.tx_tdata.value.to_unsigned())
        self.users.append(self.ports.tx_tuser.value.to_unsigned())
        last = int(self.ports.tx_tlast.value)
        if not last and len(self.beats) < 2:
            return
        beats, users = self.beats, self.users
        self.beats, self.users = [], []
        self.packets += 1
        self.wire.check(last, f"{self.name} TX: packet of more than two beats")
        packet = self.wire.on_tx(self.name, beats, users, loop.now_ns())
        self.forward(self.name, packet)


class PacketSource:
    """MAC side of the receive stream: presents whole packets with their receive time."""

    def __init__(self, name, ports, wire, feed):
        self.name = name
        self.ports = ports
        self.wire = wire
        self.feed = feed
        self.current = None
        self.beat = 0
        self.rx_ns = 0
        self.packets = 0

    def reset(self):
        self.current = None
        self.ports.rx_tvalid.set(0)

    def drive(self, loop):
        if self.current is None:
            entry = self.feed.pop_due(self.name, loop.cycle)
            if entry is None:
                self.ports.rx_tvalid.set(0)
                return
            self.current = entry
            self.beat = 0
            self.rx_ns = loop.now_ns()
            self.ports.rx_tuser.set(self.rx_ns)
        sender, packet = self.current
        self.ports.rx_tdata.set(packet.beats[self.beat])
        self.ports.rx_tlast.set(1 if self.beat == len(packet.beats) - 1 else 0)
        if self.beat == 1:
            self.ports.rx_tuser.set(0)
        self.ports.rx_tvalid.set(1)

    def sample(self, loop, flags):
        if self.current is None or not flags & FLAG_RX_READY:
            return
        sender, packet = self.current
        self.beat += 1
        if self.beat == len(packet.beats):
            self.current = None
            self.packets += 1
            self.wire.on_rx(self.name, sender, packet, self.rx_ns)


class Endpoint:
    """All agents of one instance, sampled in a fixed order each cycle."""

    def __init__(self, name, ports, initiator, target, completions, packet_sink, packet_source):
        self.name = name
        self.ports = ports
        self.initiator = initiator
        self.target = target
        self.completions = completions
        self.packet_sink = packet_sink
        self.packet_source = packet_source
        self.watchers = []

    def drive(self, loop):
        self.initiator.drive(loop)
        self.target.drive(loop)
        self.completions.drive(loop)
        self.packet_sink.drive(loop)
        self.packet_source.drive(loop)

    def sample(self, loop):
        self.ports.sample()
        flags = self.ports.flags
        self.completions.sample(loop, flags)
        self.initiator.sample(loop, flags)
        self.target.sample(loop, flags)
        self.packet_sink.sample(loop, flags)
        self.packet_source.sample(loop, flags)
        for watcher in self.watchers:
            watcher(loop, flags)

    def reset(self):
        self.initiator.reset()
        self.target.reset()
        self.packet_sink.reset()
        self.packet_source.reset()


def make_packet(beats):
    """A packet object for injection, from one or two header beats."""
    return parse(beats, [0] * len(beats))
