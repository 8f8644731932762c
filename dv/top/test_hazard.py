"""Context hazards at the top level"""

import heapq
import random
import sys
import time
import warnings
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402

from env.bench import FLAG_RX_READY  # noqa: E402
from env.environment import Environment  # noqa: E402
from env.harness import known_issue, run_harness  # noqa: E402
from env.network import Impairments  # noqa: E402
from env.regbus import OKAY  # noqa: E402
from test_top import CFG, peer_of  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CYCLE_NS = 2.5
A_CONN = 40
B_CONN = peer_of(A_CONN)
NETWORK_NS = 200
ACK_TIMEOUT_NS = 400
RETRANSMIT_NS = 2000
TRIAL_GAP = 40
QUIET_CYCLES = 300


# Cycle-exact stimulus


class Schedule:
    """Runs actions at the start of a given cycle, before any agent drives."""

    def __init__(self, loop):
        self.loop = loop
        self.items = []
        self.sequence = 0
        self.late = 0
        loop.agents.insert(0, self)

    def at(self, cycle, action):
        self.sequence += 1
        heapq.heappush(self.items, (cycle, self.sequence, action))

    def drive(self, loop):
        while self.items and self.items[0][0] <= loop.cycle:
            cycle, _, action = heapq.heappop(self.items)
            if cycle < loop.cycle:
                self.late += 1
            action()

    def sample(self, loop):
        pass

    def idle(self):
        return not self.items


class Recorder:
    """Notes the cycle of every packet each instance sends and takes."""

    def __init__(self, env):
        self.env = env
        self.sent = []
        self.taken = []
        self.on_tx = env.wire.on_tx
        self.on_rx = env.wire.on_rx
        env.wire.on_tx = self.tx
        env.wire.on_rx = self.rx

    def tx(self, inst, beats, users, now_ns):
        packet = self.on_tx(inst, beats, users, now_ns)
        self.sent.append((self.env.loop.cycle, inst, packet))
        return packet

    def rx(self, inst, sender, packet, rx_ns):
        self.taken.append((self.env.loop.cycle, inst, packet))
        return self.on_rx(inst, sender, packet, rx_ns)

    def sent_by(self, inst, ptype, since=0):
        return [(c, p) for c, i, p in self.sent if i == inst and p.ptype == ptype and c >= since]

    def taken_by(self, inst, ptypes, since=0):
        return [(c, p) for c, i, p in self.taken if i == inst and p.ptype in ptypes and c >= since]


class Gate:
    """Holds the packets from B to A that an armed stimulus claims, until it releases them."""

    def __init__(self, env):
        self.env = env
        self.claims = []
        self.forward = env.feed.send
        env.feed.send = self.send

    def send(self, source, packet):
        if source == "b" and packet.header.src_conn == B_CONN:
            for stimulus in list(self.claims):
                if stimulus.claim(packet):
                    return
        self.forward(source, packet)

    def release(self, packets, cycle):
        feed = self.env.feed
        for packet in packets:
            feed.sequence += 1
            heapq.heappush(feed.queues["a"], (cycle, feed.sequence, "b", packet))


class Hold:
    """Keeps A's target ULP from answering the one delivery an armed stimulus picks."""

    def __init__(self, env):
        self.target = env.target("a")
        self.make_eligible = self.target.make_eligible
        self.target.make_eligible = self.pick
        self.waiting = []

    def pick(self, item, cycle):
        for stimulus in list(self.waiting):
            if stimulus.pick(item):
                self.waiting.remove(stimulus)
                return
        self.make_eligible(item, cycle)


class Bench:
    """The connection under test with its stimulus plumbing."""

    def __init__(self, env):
        self.env = env
        self.rng = random.Random(env.seed + 5)
        self.schedule = Schedule(env.loop)
        self.recorder = Recorder(env)
        self.gate = Gate(env)
        self.hold = Hold(env)
        self.push_to_tx = 20
        self.arrival_to_ack = ACK_TIMEOUT_NS / CYCLE_NS
        self.trials = 0
        self.distances = []

    def handle(self):
        return self.rng.getrandbits(48)

    async def settle(self, limit=60_000):
        """Wait until every stimulus has acted and the traffic of the trial has ended."""
        env = self.env
        start = env.loop.cycle
        while (not self.schedule.idle() or env.outstanding() or env.feed.in_flight()
               or env.loop.cycle - env.last_tx_cycle < QUIET_CYCLES):
            if env.loop.cycle - start > limit:
                env.model.fail(f"trial {self.trials} did not settle in {limit} cycles: "
                               + "; ".join(env.outstanding()))
            await ClockCycles(env.dut.clk, 20)


# Stimuli, one per context port of A's connection


class Stimulus:
    port = ""
    flavour = ""
    lead = 0

    def __init__(self, bench):
        self.bench = bench
        self.env = bench.env
        self.cycle = None

    async def prepare(self):
        pass

    def fire(self, cycle):
        """Trigger so the event reaches the connection's context near cycle."""
        self.bench.schedule.at(cycle - self.lead, self.trigger)

    def trigger(self):
        self.cycle = self.env.loop.cycle

    async def check(self):
        pass

    def name(self):
        return f"{self.port}/{self.flavour}" if self.flavour else self.port


class Receive(Stimulus):
    """A push from B that reaches A's receive port at the cycle."""

    port = "receive"

    def __init__(self, bench):
        super().__init__(bench)
        self.packet = None

    async def prepare(self):
        self.bench.gate.claims.append(self)
        self.env.initiator("b").add(B_CONN, lay.OP_PUSH, 256, self.bench.handle())
        while self.packet is None:
            await ClockCycles(self.env.dut.clk, 10)

    def claim(self, packet):
        if packet.ptype != lay.PT_PUSH or self.packet is not None:
            return False
        self.packet = packet
        self.bench.gate.claims.remove(self)
        return True

    def trigger(self):
        super().trigger()
        self.bench.gate.release([self.packet], self.cycle)


class Transmit(Stimulus):
    """A push of A, requested so that it is sent at the cycle."""

    port = "transmit"

    def __init__(self, bench):
        super().__init__(bench)
        self.lead = bench.push_to_tx

    def trigger(self):
        super().trigger()
        self.env.initiator("a").add(A_CONN, lay.OP_PUSH, 128, self.bench.handle())


class AckTimer(Stimulus):
    """A's ACK-coalescing timer, started by a pull request from B that nothing else acknowledges."""

    port = "timer"
    flavour = "ack"

    def __init__(self, bench):
        super().__init__(bench)
        self.packet = None
        self.lead = round(bench.arrival_to_ack)

    async def prepare(self):
        self.bench.gate.claims.append(self)
        self.env.initiator("b").add(B_CONN, lay.OP_PULL, 512, self.bench.handle())
        while self.packet is None:
            await ClockCycles(self.env.dut.clk, 10)

    def claim(self, packet):
        if packet.ptype != lay.PT_PULL_REQ or self.packet is not None:
            return False
        self.packet = packet
        self.bench.gate.claims.remove(self)
        return True

    def trigger(self):
        super().trigger()
        self.bench.gate.release([self.packet], self.cycle)


class RetransmitTimer(Stimulus):
    """A's probe or retransmit timer, for a push of A whose ACKs B holds back."""

    port = "timer"
    flavour = "retransmit"

    def __init__(self, bench):
        super().__init__(bench)
        self.held = []
        self.lead = bench.push_to_tx + round(RETRANSMIT_NS / CYCLE_NS)

    def fire(self, cycle):
        self.bench.gate.claims.append(self)
        super().fire(cycle)

    def claim(self, packet):
        if not packet.is_ack():
            return False
        self.held.append(packet)
        return True

    def trigger(self):
        super().trigger()
        self.env.initiator("a").add(A_CONN, lay.OP_PUSH, 128, self.bench.handle())
        cocotb.start_soon(self.resend_then_release())

    async def resend_then_release(self):
        """Keep B's ACKs until A has resent, then let them through."""
        start = self.cycle
        recorder = self.bench.recorder
        while True:
            pushes = recorder.sent_by("a", lay.PT_PUSH, start)
            psns = [p.header.psn for _, p in pushes]
            if len(psns) != len(set(psns)) or self.env.loop.cycle - start > 4 * self.lead:
                break
            await ClockCycles(self.env.dut.clk, 5)
        self.bench.gate.claims.remove(self)
        self.bench.gate.release(self.held, self.env.loop.cycle)
        self.held = []


class Rate(Stimulus):
    """A rate result for A's connection, from B's ACK of a push of A released before the cycle."""

    port = "rate"
    lead = 32

    def __init__(self, bench):
        super().__init__(bench)
        self.held = []

    async def prepare(self):
        start = self.env.loop.cycle
        self.bench.gate.claims.append(self)
        self.env.initiator("a").add(A_CONN, lay.OP_PUSH, 128, self.bench.handle())
        while not self.held:
            await ClockCycles(self.env.dut.clk, 10)
            self.env.model.require(self.env.loop.cycle - start < 20_000, "B never acknowledged")

    def claim(self, packet):
        if not packet.is_ack() or self.held:
            return False
        self.held.append(packet)
        self.bench.gate.claims.remove(self)
        return True

    def trigger(self):
        super().trigger()
        self.bench.gate.release(self.held, self.cycle)


class UlpRequest(Stimulus):
    """A request of A's ULP taken at the cycle, a push or a pull."""

    port = "ulp"
    flavour = "request"

    def __init__(self, bench, op):
        super().__init__(bench)
        self.op = op

    def trigger(self):
        super().trigger()
        self.env.initiator("a").add(A_CONN, self.op, 256, self.bench.handle())


class UlpAnswer(Stimulus):
    """An answer of A's target ULP at the cycle, to a push from B held until then."""

    port = "ulp"
    flavour = "answer"

    def __init__(self, bench):
        super().__init__(bench)
        self.item = None

    async def prepare(self):
        self.bench.hold.waiting.append(self)
        self.env.initiator("b").add(B_CONN, lay.OP_PUSH, 64, self.bench.handle())
        while self.item is None:
            await ClockCycles(self.env.dut.clk, 10)

    def pick(self, item):
        if item.dlv.conn != A_CONN:
            return False
        self.item = item
        return True

    def trigger(self):
        super().trigger()
        self.bench.hold.make_eligible(self.item, self.cycle)


class Command(Stimulus):
    """A register command to A's connection, written at the cycle."""

    port = "command"
    lead = 4

    def __init__(self, bench, opcode):
        super().__init__(bench)
        self.opcode = opcode
        self.flavour = "read" if opcode == reg.OPCODE_READ else "modify"
        self.done = False
        self.result = None
        self.before = None

    async def prepare(self):
        bus = self.env.regs["a"]
        if self.opcode == reg.OPCODE_MODIFY:
            await bus.stage(reg.CMD_FABRIC_TARGET, self.bench.rng.randint(1000, 1500))
            await bus.stage(reg.CMD_ENDPOINT_TARGET, self.bench.rng.randint(1000, 1500))

    def trigger(self):
        super().trigger()
        self.before = snapshot(self.env)
        cocotb.start_soon(self.run())

    async def run(self):
        bus = self.env.regs["a"]
        resp, value = await bus.command(self.opcode, A_CONN)
        self.env.model.check(resp == OKAY and not value & reg.COMMAND_ERROR,
                             f"{self.name()} command refused: {resp}, COMMAND {value:#x}")
        if self.opcode == reg.OPCODE_READ:
            self.result = {name: await bus.read_ok(address) for name, address in RESULTS}
        else:
            ctl = await bus.read_ok(reg.RES_CTL)
            self.result = {"ctl": ctl}
        self.done = True

    async def check(self):
        while not self.done:
            await ClockCycles(self.env.dut.clk, 20)
        await ClockCycles(self.env.dut.clk, 100)
        after = snapshot(self.env)
        model = self.env.model
        ctl = self.result["ctl"]
        model.check(ctl & 3 == lay.CONN_ACTIVE and ctl >> 8 & 0xFF == 1 and ctl >> 16 == B_CONN,
                    f"{self.name()} at cycle {self.cycle}: RES_CTL {ctl:#x}")
        if self.opcode != reg.OPCODE_READ:
            return
        for name, (low, high) in bounds(self.before, after).items():
            value = self.result[name]
            model.check(lay.seq_before_eq(low, value) and lay.seq_before_eq(value, high),
                        f"read at cycle {self.cycle}: {name} {value}, outside [{low}, {high}] seen "
                        "on the wire before the command and after its result")


RESULTS = (("ctl", reg.RES_CTL), ("next_psn", reg.RES_NEXT_PSN),
           ("next_req_psn", reg.RES_NEXT_REQ_PSN), ("peer_ack_base", reg.RES_PEER_ACK_BASE),
           ("rcv_base", reg.RES_RCV_BASE))


def snapshot(env):
    """What the wire shows of A's connection so far."""
    sent = env.wire.flow("a", A_CONN)
    received = env.wire.flow("b", B_CONN)
    acks = [p for p in env.transmitted["a"] if p.is_ack() and p.header.src_conn == A_CONN]
    return {
        "next_psn": sent.next_data_psn,
        "next_req_psn": sent.next_req_psn,
        "told_ack_base": sent.told_ack_base,
        "b_ack_base": received_ack_base(env),
        "a_rcv_base": acks[-1].header.rcv_base if acks else 0,
        "b_next_psn": received.next_data_psn,
    }


def received_ack_base(env):
    acks = [p for p in env.transmitted["b"] if p.is_ack() and p.header.src_conn == B_CONN]
    return acks[-1].header.ack_base if acks else 0


def bounds(before, after):
    """Ranges a read of A's connection may return, from the wire before and after it."""
    return {
        "next_psn": (before["next_psn"], after["next_psn"]),
        "next_req_psn": (before["next_req_psn"], after["next_req_psn"]),
        "peer_ack_base": (before["told_ack_base"], after["b_ack_base"]),
        "rcv_base": (before["a_rcv_base"], after["b_next_psn"]),
    }


def make(bench, kind):
    return {
        "receive": lambda: Receive(bench),
        "transmit": lambda: Transmit(bench),
        "timer": lambda: AckTimer(bench),
        "retransmit": lambda: RetransmitTimer(bench),
        "rate": lambda: Rate(bench),
        "request": lambda: UlpRequest(bench, bench.rng.choice((lay.OP_PUSH, lay.OP_PULL))),
        "answer": lambda: UlpAnswer(bench),
        "read": lambda: Command(bench, reg.OPCODE_READ),
        "modify": lambda: Command(bench, reg.OPCODE_MODIFY),
    }[kind]()


# Port flavours and the offsets swept between two events

FLAVOURS = {
    "receive": ["receive"],
    "transmit": ["transmit"],
    "timer": ["timer"],
    "rate": ["rate"],
    "ulp": ["request", "answer"],
    "command": ["read", "modify"],
}
SPREAD = {"receive": 8, "transmit": 16, "timer": 28, "rate": 24, "ulp": 8, "command": 12}


async def start(dut, seed, timers=False, ordered=False):
    env = Environment(dut, CFG, seed, pair=True,
                      impairments=Impairments(delay_ns=(NETWORK_NS, NETWORK_NS)))
    env.watchdog_cycles = 60_000
    await env.start()
    bench = Bench(env)
    await env.connect(A_CONN, B_CONN, ordered=ordered)

    # Keep loss recovery out of the trials, and let A's ACK timer fire soon
    for name in env.names:
        await env.regs[name].write_ok(reg.RTO_MIN, 200_000)
        await env.regs[name].write_ok(reg.PROBE_MIN, 200_000)
        await env.regs[name].write_ok(reg.LOST_NACK_TIMEOUT, 400_000)
    for name in env.names:
        await env.regs[name].write_ok(reg.ACK_TIMEOUT, ACK_TIMEOUT_NS)
    if timers:
        await env.regs["a"].write_ok(reg.RTO_MIN, RETRANSMIT_NS)
        await env.regs["a"].write_ok(reg.PROBE_MIN, RETRANSMIT_NS)
    await calibrate(bench)
    return env, bench


async def calibrate(bench):
    """Measure how long a push request takes to leave A and a lone arrival to be acknowledged."""
    env = bench.env
    recorder = bench.recorder
    start = env.loop.cycle + 20
    bench.schedule.at(start, lambda: env.initiator("a").add(A_CONN, lay.OP_PUSH, 64, 1))
    await bench.settle()
    txn = env.model.initiator_txn("a", A_CONN, 0)
    pushes = recorder.sent_by("a", lay.PT_PUSH, start)
    env.model.require(pushes, "calibration push never sent")
    bench.push_to_tx = pushes[0][0] - txn.accept_cycle

    timer = AckTimer(bench)
    await timer.prepare()
    start = env.loop.cycle + 20
    bench.schedule.at(start, timer.trigger)
    await bench.settle()
    arrival = recorder.taken_by("a", (lay.PT_PULL_REQ,), start)[0][0]
    acks = [c for c, p in recorder.sent_by("a", lay.PT_BACK, arrival)
            + recorder.sent_by("a", lay.PT_EACK, arrival)]
    env.model.require(acks, "no ACK of the lone pull request")
    bench.arrival_to_ack = min(acks) - arrival
    cocotb.log.info("calibration: push leaves A %d cycles after its request, a lone arrival is "
                    "acknowledged after %d cycles", bench.push_to_tx, bench.arrival_to_ack)


async def trial(bench, first_kind, second_kind, offset):
    """Bring two events to A's connection offset cycles apart, then wait for their traffic."""
    env = bench.env
    first = make(bench, first_kind)
    second = make(bench, second_kind)

    # Prepare a held answer first, because an ordered connection holds later pushes from B
    # until the earlier ones arrive
    for stimulus in sorted((first, second), key=lambda item: item.flavour != "answer"):
        await stimulus.prepare()
    base = env.loop.cycle + TRIAL_GAP + max(first.lead, second.lead) + abs(offset)
    first.fire(base)
    second.fire(base + offset)
    bench.trials += 1
    await bench.settle()
    for stimulus in (first, second):
        await stimulus.check()
    bench.distances.append(second.cycle - first.cycle)


async def collide(dut, first_port, second_port, seed, ordered=False):
    wall = time.monotonic()
    env, bench = await start(dut, seed, timers=first_port == second_port == "timer",
                             ordered=ordered)
    kinds = [(f, s) for f in FLAVOURS[first_port] for s in FLAVOURS[second_port]]
    if first_port == second_port == "timer":
        kinds = [("timer", "retransmit")]
    elif first_port == second_port and len(FLAVOURS[first_port]) > 1:
        kinds = [(f, s) for f in FLAVOURS[first_port] for s in FLAVOURS[second_port] if f <= s]

    # An ordered ULP answers in delivery order, so two held answers cannot be placed freely
    if ordered:
        kinds = [kind for kind in kinds if kind != ("answer", "answer")]
    spread = max(SPREAD[first_port], SPREAD[second_port])
    for first_kind, second_kind in kinds:
        cocotb.log.info("%s then %s, offsets %d to %d cycles", first_kind, second_kind, -spread,
                        spread)
        for offset in range(-spread, spread + 1):
            await trial(bench, first_kind, second_kind, offset)
        cocotb.log.info("%d trials done at cycle %d, %s", bench.trials, env.loop.cycle,
                        env.progress_line())
    env.model.check(bench.schedule.late == 0, f"{bench.schedule.late} stimuli acted late")
    await env.finish(clean=True, last=False)
    await check_counters(env, retransmits=first_port == second_port == "timer")
    await check_idle_state(env)
    cocotb.log.info("%s and %s: %d trials, trigger distances %d to %d cycles, %.0f s", first_port,
                    second_port, bench.trials, min(bench.distances), max(bench.distances),
                    time.monotonic() - wall)
    env.model.assert_clean()


async def check_counters(env, retransmits):
    """No drop, duplicate or resend in a lossless run, unless a timer stimulus asked for it."""
    for name in env.names:
        counters = await env.regs[name].counters()
        quiet = [reg.CNT_RX_DROP_NO_SLOT, reg.CNT_RX_DROP_NO_TTT, reg.CNT_RX_DROP_BAD_CONN,
                 reg.CNT_RX_DROP_ORDER, reg.CNT_RX_OUT_OF_WINDOW, reg.CNT_STALE_ANSWER]
        if not retransmits:
            quiet += [reg.CNT_RX_DUPLICATE, reg.CNT_RETRANSMIT]
        for index in quiet:
            env.model.check(counters[index] == 0, f"{name}: {reg.COUNTER_NAMES[index]} reads "
                            f"{counters[index]}")
        if retransmits and name == "a":
            env.model.check(counters[reg.CNT_RETRANSMIT] > 0, "a: no resend by the timer")


async def check_idle_state(env):
    """At idle each end's sent PSNs are received and acknowledged by the other, and both agree."""
    a = await env.regs["a"].read_connection(A_CONN)
    b = await env.regs["b"].read_connection(B_CONN)
    for side, this, other in (("a", a, b), ("b", b, a)):
        flow = env.wire.flow(side, A_CONN if side == "a" else B_CONN)
        expected = {
            "next_psn": flow.next_data_psn,
            "next_req_psn": flow.next_req_psn,
            "peer_rcv_base": flow.next_data_psn,
            "peer_ack_base": flow.next_data_psn,
            "peer_req_base": flow.next_req_psn,
        }
        for name, value in expected.items():
            env.model.check(this[name] == value, f"{side} at idle: {name} {this[name]}, "
                            f"expected {value} from the wire")
        for name, peer_name in (("rcv_base", "next_psn"), ("ack_base", "next_psn"),
                                ("req_base", "next_req_psn")):
            env.model.check(other[name] == this[peer_name], f"at idle the peer of {side} reads "
                            f"{name} {other[name]}, {side} reads {peer_name} {this[peer_name]}")
        env.model.check(this["generation"] == 1 and this["state"] == lay.CONN_ACTIVE,
                        f"{side} at idle: {this}")
    cocotb.log.info("idle state: a %s", {k: v for k, v in a.items() if k != "ctl"})


# One test per pair of context ports

PORTS = ["receive", "transmit", "timer", "rate", "ulp", "command"]
PAIRS = [(first, second) for index, first in enumerate(PORTS) for second in PORTS[index:]
         if not first == second == "command"]


# Ordered connections add the held list, so the pairs that reach it run there too
ORDERED_PAIRS = [("receive", "receive"), ("receive", "transmit"), ("receive", "rate"),
                 ("receive", "ulp"), ("ulp", "ulp"), ("ulp", "command")]


def pair_test(first, second, seed, ordered=False):
    name = f"test_{'ordered_' if ordered else ''}{first}_{second}"

    async def body(dut):
        await collide(dut, first, second, seed, ordered)

    body.__name__ = body.__qualname__ = name
    body.__doc__ = (f"Events of the {first} and {second} ports on one "
                    f"{'ordered ' if ordered else ''}connection, cycles apart.")
    return name, cocotb.test(timeout_time=400, timeout_unit="ms")(body)


for number, (first_port, second_port) in enumerate(PAIRS):
    test_name, test_object = pair_test(first_port, second_port, 3100 + number)
    globals()[test_name] = test_object
for number, (first_port, second_port) in enumerate(ORDERED_PAIRS):
    test_name, test_object = pair_test(first_port, second_port, 3200 + number, ordered=True)
    globals()[test_name] = test_object
del test_name, test_object


# PSN wrap with a loss at the window edge

WRAP_DATA_EDGES = (0, 126, 127, 128, 129, 254, 255)
WRAP_REQ_EDGES = (0, 30, 31, 32, 33, 62, 63)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_psn_wrap_edge_loss(dut):
    """Windows that start just below the PSN wrap, with first copies lost at their edges."""
    seed = 3401
    env = Environment(dut, CFG, seed, pair=True, impairments=Impairments(delay_ns=(100, 600)))
    env.watchdog_cycles = 80_000
    await env.start()
    rng = random.Random(seed)

    # Place the end of the first full window of each kind on the last PSN before the wrap
    a_data = lay.SEQ_MOD - lay.DATA_WINDOW
    a_req = lay.SEQ_MOD - lay.REQ_WINDOW
    b_data = lay.SEQ_MOD - 40
    await env.connect(A_CONN, B_CONN, ordered=False, a_psns=(a_data, a_req), b_psns=(b_data, 0))
    # Keep each edge hole open for 8 us, so the data window fills before RACK resends the lost
    # copy. With the 4 us default the fill has under 200 ns to spare.
    for name in env.names:
        await env.regs[name].write_ok(reg.RTO_MIN, 8000)
        await env.regs[name].write_ok(reg.PROBE_MIN, 5000)
        await env.regs[name].write_ok(reg.REORDER_WINDOW, 8000)
    a, b = (await env.regs["a"].read_connection(A_CONN),
            await env.regs["b"].read_connection(B_CONN))
    env.model.check((a["next_psn"], a["next_req_psn"], a["rcv_base"]) == (a_data, a_req, b_data),
                    f"A after set-up: {a}")
    env.model.check((b["next_psn"], b["rcv_base"], b["req_base"]) == (b_data, a_data, a_req),
                    f"B after set-up: {b}")

    # Lose the first copy of each edge PSN
    data_edges = {(a_data + step) % lay.SEQ_MOD for step in WRAP_DATA_EDGES}
    req_edges = {(a_req + step) % lay.SEQ_MOD for step in WRAP_REQ_EDGES}
    dropped = set()

    def shape(source, packet):
        h = packet.header
        if source != "a" or h.src_conn != A_CONN or packet.is_ack():
            return None
        key = (packet.ptype, h.psn)
        edges = {lay.PT_PUSH: data_edges, lay.PT_PULL_REQ: req_edges}.get(packet.ptype, ())
        if h.psn in edges and key not in dropped:
            dropped.add(key)
            return []
        return None

    env.feed.shape = shape
    env.target("b").latency = (3000, 3200)
    for index in range(256 + 64):
        op = lay.OP_PULL if index % 5 == 4 else lay.OP_PUSH
        env.initiator("a").add(A_CONN, op, 128, rng.getrandbits(48))
    await env.finish(clean=False, last=False)

    # Check the losses, the fill and the single delivery of every request
    expected = ({(lay.PT_PUSH, psn) for psn in data_edges}
                | {(lay.PT_PULL_REQ, psn) for psn in req_edges})
    peak = env.wire.flow("a", A_CONN).data_window_peak
    cocotb.log.info("lost first copies %s, data window peak %d", sorted(dropped), peak)
    env.model.check(dropped == expected, f"lost {sorted(dropped)}, planned {sorted(expected)}")
    env.model.check(peak >= lay.DATA_WINDOW - 2, f"the data window never filled (peak {peak})")
    for ptype, psn in sorted(expected):
        copies = [p for p in env.transmitted["a"] if p.ptype == ptype and p.header.psn == psn
                  and p.header.src_conn == A_CONN]
        env.model.check(len(copies) >= 2, f"type {ptype} psn {psn} sent {len(copies)} times")
    for txn in env.model.transactions:
        env.model.check(txn.completion.status == lay.ST_SUCCESS and len(txn.deliveries) == 1,
                        f"{txn.name()}: {lay.STATUS_NAMES[txn.completion.status]}, "
                        f"{len(txn.deliveries)} deliveries")

    # Check that every window went past the wrap and both ends agree
    flow = env.wire.flow("a", A_CONN)
    env.model.check(flow.next_data_psn < a_data and flow.next_req_psn < a_req,
                    f"A stopped at data psn {flow.next_data_psn}, request psn {flow.next_req_psn}")
    back = env.wire.flow("b", B_CONN)
    env.model.check(back.next_data_psn < b_data, f"B's pull data stopped at psn "
                    f"{back.next_data_psn}")
    await check_idle_state(env)
    env.model.assert_clean()


# Context cache thrash over every connection


class Bursts:
    """Delivers most packets at the next burst boundary, so each instance takes them back to
    back for many connections at once. Packets of one burst arrive in the order they were sent."""

    def __init__(self, env, period_ns, share):
        self.env = env
        self.period_ns = period_ns
        self.share = share
        self.rng = random.Random(env.seed + 9)
        self.bursts = {}
        env.feed.shape = self.shape

    def shape(self, source, packet):
        if self.rng.random() >= self.share:
            return None
        now = self.env.loop.now_ns()
        boundary = now - now % self.period_ns + self.period_ns
        destination = self.env.feed.other(source)
        self.bursts.setdefault((destination, boundary), set()).add(packet.header.dst_conn)
        return [boundary - now + 100]

    def widest(self, name):
        """Most distinct connections in one burst to an instance."""
        return max((len(conns) for (dest, _), conns in self.bursts.items() if dest == name),
                   default=0)


class ReceiveStalls:
    """Counts cycles in which a header is offered to an instance and rx_tready is low."""

    def __init__(self, env):
        self.env = env
        self.cycles = {name: 0 for name in env.names}
        self.offered = {name: 0 for name in env.names}
        env.loop.agents.insert(0, self)

    def drive(self, loop):
        pass

    def sample(self, loop):
        for name, endpoint in self.env.endpoints.items():
            if endpoint.packet_source.current is None:
                continue
            self.offered[name] += 1
            if not endpoint.ports.handshakes.value.to_unsigned() & FLAG_RX_READY:
                self.cycles[name] += 1


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_cache_thrash(dut):
    """Random traffic over all connections in bursts that touch more connections than lines."""
    await thrash(dut, 3301, quiet_loss_timers=False)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_cache_thrash_no_probe(dut):
    """The same with the loss timers and the reorder window past the run, so nothing is resent."""
    await thrash(dut, 3302, quiet_loss_timers=True)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_cache_thrash_random(dut):
    """Three waves of 3,000 requests on random connections, the middle one on 256 hot ones."""
    await thrash(dut, 3301, quiet_loss_timers=False, every_connection=False)


async def thrash(dut, seed, quiet_loss_timers, every_connection=True):
    wall = time.monotonic()
    env = Environment(dut, CFG, seed, pair=True, impairments=Impairments(delay_ns=(100, 1500)))
    env.watchdog_cycles = 40_000
    dump_state = env.dump_state

    async def dump_with_connections():
        await dump_state()
        await log_open_connections(env)

    env.dump_state = dump_with_connections
    env.recorder = Recorder(env)
    await env.start()
    rng = random.Random(seed)
    pairs = [(conn, peer_of(conn), conn % 4 == 1) for conn in range(CFG.conns)]
    await env.connect_many(pairs)
    cocotb.log.info("%d connection pairs set up at cycle %d, %.0f s", len(pairs), env.loop.cycle,
                    time.monotonic() - wall)
    if quiet_loss_timers:
        for name in env.names:
            await env.regs[name].write_ok(reg.RTO_MIN, QUIET_LOSS_NS)
            await env.regs[name].write_ok(reg.PROBE_MIN, QUIET_LOSS_NS)
            await env.regs[name].write_ok(reg.LOST_NACK_TIMEOUT, QUIET_LOSS_NS)
            await env.regs[name].write_ok(reg.REORDER_WINDOW, QUIET_LOSS_NS)
    bursts = Bursts(env, period_ns=2000, share=0.7)
    stalls = ReceiveStalls(env)
    for endpoint in env.endpoints.values():
        endpoint.target.latency = (1, 300)

    # Request once on every connection, then often on a few hundred hot ones, then anywhere
    hot = rng.sample(pairs, min(256, len(pairs)))
    if every_connection:
        waves = [[(pair, "ab"[index % 2]) for index, pair in enumerate(pairs)],
                 [(rng.choice(hot), rng.choice("ab")) for _ in range(THRASH_REQUESTS)],
                 [(rng.choice(pairs), rng.choice("ab")) for _ in range(THRASH_REQUESTS)]]
    else:
        waves = [pairs, hot, pairs]
    for wave, chosen in enumerate(waves):
        count = len(chosen) if every_connection else THRASH_RANDOM_REQUESTS
        for index in range(count):
            if every_connection:
                (a_conn, b_conn, _), side = chosen[index]
            else:
                a_conn, b_conn, _ = rng.choice(chosen)
                side = rng.choice("ab")
            op = lay.OP_PULL if rng.random() < 0.4 else lay.OP_PUSH
            env.initiator(side).add(a_conn if side == "a" else b_conn, op,
                                    rng.choice((0, 64, 256, 1024, lay.MAX_LENGTH)),
                                    rng.getrandbits(48))
        await env.wait_traffic_done(limit_cycles=600_000)
        cocotb.log.info("wave %d of %d requests done at cycle %d: rx_tready low with a header "
                        "offered %s of %s cycles, widest burst %s connections, %.0f s", wave,
                        count, env.loop.cycle, stalls.cycles, stalls.offered,
                        {name: bursts.widest(name) for name in env.names},
                        time.monotonic() - wall)
    await env.finish(clean=True, last=False)
    if quiet_loss_timers:
        for name in env.names:
            resent = (await env.regs[name].counters())[reg.CNT_RETRANSMIT]
            env.model.check(resent == 0, f"{name}: {resent} packets resent with the loss timers "
                            "past the run")
    used = {t.conn if t.inst == "a" else env.model.peer_of(t.inst, t.conn)[1]
            for t in env.model.transactions}
    cocotb.log.info("%d transactions on %d connections, %.0f s", len(env.model.transactions),
                    len(used), time.monotonic() - wall)
    if every_connection:
        env.model.check(len(used) == CFG.conns, f"traffic on {len(used)} of {CFG.conns} "
                        "connections")
    for name in env.names:
        widest = bursts.widest(name)
        env.model.check(widest > CFG_LINES, f"{name}: the widest burst reached {widest} "
                        f"connections, not more than the {CFG_LINES} cache lines")
    env.model.assert_clean()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_order_wait_pull_hold(dut):
    """Two pull requests of an ordered connection that the network swaps behind a late push."""
    seed = 3303
    env = Environment(dut, CFG, seed, pair=True,
                      impairments=Impairments(delay_ns=(NETWORK_NS, NETWORK_NS)))
    env.watchdog_cycles = 40_000
    env.recorder = Recorder(env)
    await env.start()
    await env.connect(A_CONN, B_CONN, ordered=True)
    for name in env.names:
        await env.regs[name].write_ok(reg.RTO_MIN, ORDER_HOLD_NS)
        await env.regs[name].write_ok(reg.PROBE_MIN, QUIET_LOSS_NS)
        await env.regs[name].write_ok(reg.LOST_NACK_TIMEOUT, QUIET_LOSS_NS)
        await env.regs[name].write_ok(reg.REORDER_WINDOW, QUIET_LOSS_NS)

    # Delay B's first copies so A takes RSN 2, then RSN 1, then the push of RSN 0
    first_copies = set()

    def shape(source, packet):
        h = packet.header
        if source != "b" or h.src_conn != B_CONN or packet.is_ack():
            return None
        key = (packet.ptype, h.psn)
        if key in first_copies:
            return None
        first_copies.add(key)
        return [SWAP_DELAYS_NS.get((packet.ptype, h.rsn), NETWORK_NS)]

    env.feed.shape = shape
    rng = random.Random(seed)
    start = env.loop.cycle
    for op in (lay.OP_PUSH, lay.OP_PULL, lay.OP_PULL):
        env.initiator("b").add(B_CONN, op, 256, rng.getrandbits(48))
    await env.finish(clean=True, last=False)

    # Check the refusal of RSN 1 and its resend after the hold
    recorder = env.recorder
    requests = [(c, p.header.rsn) for c, p in recorder.taken_by("a", (lay.PT_PULL_REQ,), start)]
    refusals = [(c, p) for c, p in recorder.taken_by("b", (lay.PT_NACK,), start)
                if p.header.nack_kind == lay.NK_ORDER_WAIT]
    cocotb.log.info("A took pull requests (cycle, rsn) %s, B took %d order-wait NACKs", requests,
                    len(refusals))
    env.model.require(len(refusals) == 1 and refusals[0][1].header.rsn == 1,
                      f"order-wait NACKs taken by B: {[p.describe() for _, p in refusals]}")
    nack_cycle = refusals[0][0]
    resends = [c for c, p in recorder.sent_by("b", lay.PT_PULL_REQ, nack_cycle)
               if p.header.rsn == 1]
    env.model.require(resends, "B never resent the refused pull request")
    waited = resends[0] - nack_cycle
    cocotb.log.info("B resent RSN 1 %d cycles after the NACK, hold %d cycles", waited,
                    ORDER_HOLD_NS / CYCLE_NS)
    env.model.check(waited >= ORDER_HOLD_NS / CYCLE_NS,
                    f"resent {waited} cycles after the NACK, before the hold ended")
    env.model.check(waited <= 2 * ORDER_HOLD_NS / CYCLE_NS,
                    f"resent {waited} cycles after the NACK, twice the hold")
    for name, index, expected in (("a", reg.CNT_RX_DROP_ORDER, 1), ("b", reg.CNT_RETRANSMIT, 1)):
        value = (await env.regs[name].counters())[index]
        env.model.check(value == expected, f"{name}: {reg.COUNTER_NAMES[index]} reads {value}, "
                        f"expected {expected}")
    for txn in env.model.transactions:
        env.model.check(txn.completion.status == lay.ST_SUCCESS and len(txn.deliveries) == 1,
                        f"{txn.name()}: {lay.STATUS_NAMES[txn.completion.status]}, "
                        f"{len(txn.deliveries)} deliveries")
    env.model.assert_clean()


async def log_open_connections(env, limit=2):
    """Log both ends of the connections of open transactions and the packets they exchanged."""
    for txn in env.model.open_transactions()[:limit]:
        peer_inst, peer_conn = env.model.peer_of(txn.inst, txn.conn)
        for inst, conn in ((txn.inst, txn.conn), (peer_inst, peer_conn)):
            state = await env.regs[inst].read_connection(conn)
            cocotb.log.info("%s:%d reads %s", inst, conn,
                            {k: v for k, v in state.items() if k != "ctl"})
            for packet in env.transmitted[inst]:
                if packet.header.src_conn == conn:
                    cocotb.log.info("  %s sent at %d ns: %s", inst, packet.sent_ns,
                                    packet.describe())
            recorder = getattr(env, "recorder", None)
            for cycle, taker, packet in (recorder.taken if recorder else []):
                if taker == inst and packet.header.dst_conn == conn:
                    cocotb.log.info("  %s took at cycle %d: %s", inst, cycle, packet.describe())


# Context-store lines: 16 per slice, two slices
CFG_LINES = 32
THRASH_REQUESTS = 1000
THRASH_RANDOM_REQUESTS = 3000

# Loss timers far past a wave of the thrash run
QUIET_LOSS_NS = 1_000_000

# Order-wait hold (rto_min_ns) and the first-copy delays that swap B's two pull requests
ORDER_HOLD_NS = 20_000
SWAP_DELAYS_NS = {(lay.PT_PUSH, 0): 3000, (lay.PT_PULL_REQ, 1): 1500, (lay.PT_PULL_REQ, 2): 100}


# Pytest entries

KNOWN_ISSUES = {
    "test_cache_thrash_no_probe": "at 256 connections the network swaps two pull requests of "
                                  "ordered b:20, and the refused one is resent after rto_min_ns "
                                  "(1 ms), past the watchdog and the no-resend check",
}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


# The thrash runs at 256 connections too, which reproduces its failures in a minute
PAIR_TESTS = [known(f"test_{first}_{second}") for first, second in PAIRS] + [
    known(f"test_ordered_{first}_{second}") for first, second in ORDERED_PAIRS] + [
    known("test_psn_wrap_edge_loss"), known("test_cache_thrash_no_probe"),
    known("test_order_wait_pull_hold")]


@pytest.mark.parametrize("testcase", PAIR_TESTS)
def test_hazard_pair(testcase):
    run_harness("test_hazard", "tb_pair", "top_hazard", testcase, 256)


FULL_TESTS = [known("test_cache_thrash"), known("test_cache_thrash_no_probe"),
              known("test_cache_thrash_random")]


@pytest.mark.parametrize("testcase", FULL_TESTS)
def test_hazard_full(testcase):
    run_harness("test_hazard", "tb_pair", "top_hazard_full", testcase, 2048, full_size=True)
