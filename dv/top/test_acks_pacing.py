"""ACK building and pacing time at the top level"""

import math
import random
import sys
import warnings
from collections import deque
from pathlib import Path
from types import SimpleNamespace

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402
from model import rue_ref  # noqa: E402
from model.transport import Answer, Delivery  # noqa: E402
from model.wire import Sent  # noqa: E402

from env.agents import make_packet  # noqa: E402
from env.bench import FLAG_TX_VALID  # noqa: E402
from env.environment import Environment  # noqa: E402
from env.harness import known_issue, run_harness  # noqa: E402
from env.regbus import DEFAULT_CWND, DEFAULT_TARGET  # noqa: E402
from test_lossy import Peer  # noqa: E402
from test_targets import StampedSource, percentile, spread  # noqa: E402
from test_top import CFG  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CYCLE_NS = 2.5
ONE_PACKET = 1 << 16

# Offer times are read once per cycle and NIC time steps by 2 or 3 ns
OFFER_SLACK_NS = 3

# Calendar horizon of the specification, 1,024 slots of 32 ns
HORIZON_NS = 1024 * 32

# A pacing time at most this far ahead keeps its connection in the calendar
QUEUE_HORIZON_NS = 24_576

# Time within which a push of a new set-up leaves once it may
SETUP_SEND_NS = 3000

# A push this near an old incarnation's pacing time counts as sent at it, four calendar slots
NEAR_OLD_DUE_NS = 4 * 32

# Cycles from an ACK on rx_tdata to a transmit decision that uses its rate result
ACK_DECISION_CYCLES = 40

# Time from a header's first offer on tx_tdata within which the ACK it carries must be built
BUILD_SLACK_NS = 40


class OfferWatch:
    """Notes the cycle and NIC time in which each header is first offered on tx_tdata.

    It runs ahead of the instance's agents each cycle, so a packet carries its offer time
    by the time the packet sink hands it on.
    """

    def __init__(self, env, name="u"):
        self.env = env
        endpoint = env.endpoints[name]
        self.ports = endpoint.ports
        self.sink = endpoint.packet_sink
        self.pending = None
        self.starts = deque()
        self.between_beats = False
        forward = self.sink.forward

        def stamp(source, packet):
            packet.offer_cycle, packet.offer_ns = self.starts.popleft()
            forward(source, packet)

        self.sink.forward = stamp
        env.loop.agents.insert(0, self)

    def drive(self, loop):
        pass

    def sample(self, loop):
        self.ports.sample()
        valid = self.ports.flags & FLAG_TX_VALID
        if not valid:
            self.env.model.check(self.pending is None, f"tx_tvalid fell at cycle {loop.cycle} "
                                 "before the header offered was taken")
            self.pending = None
            return
        beat = self.ports.tx_tdata.value.to_unsigned()
        if not self.between_beats and self.pending is None:
            self.pending = (loop.cycle, loop.now_ns(), beat)
        elif self.pending is not None:
            self.env.model.check(beat == self.pending[2], f"tx_tdata changed at cycle "
                                 f"{loop.cycle} while its header waited for tx_tready")
        if self.sink.ready:
            if self.between_beats:
                self.between_beats = False
            else:
                self.starts.append(self.pending[:2])
                self.pending = None
                self.between_beats = not int(self.ports.tx_tlast.value)


class ScriptPeer(Peer):
    """The far end of one connection of the single instance, played by the test."""

    def __init__(self, env, conn, peer_id):
        super().__init__(env, conn, peer_id)
        self.pushes = {}
        self.acked = 0
        self.on_push = None
        self.acks = []
        self.sent_acks = []
        forward = env.endpoints["u"].packet_sink.forward

        def watch(source, packet):
            forward(source, packet)
            self.block_sent(packet)

        env.endpoints["u"].packet_sink.forward = watch
        on_rx = env.wire.on_rx

        def received(inst, sender, packet, rx_ns):
            if packet.is_ack():
                self.acks.append((packet, rx_ns, env.loop.cycle))
            return on_rx(inst, sender, packet, rx_ns)

        env.wire.on_rx = received

    def restart(self):
        """Forget the block's packets, for a new incarnation of the connection."""
        self.pushes = {}
        self.acked = 0
        self.data_base = 0
        self.req_base = 0
        self.next_rsn = 0

    def block_sent(self, packet):
        h = packet.header
        if packet.ptype != lay.PT_PUSH or h.src_conn != self.conn or h.psn in self.pushes:
            return
        self.pushes[h.psn] = packet
        if self.on_push:
            self.on_push(packet)

    def push(self, txn, at=None):
        """Send a push of the peer, as the wire checker expects a sender to record it."""
        packet = self.header(lay.PT_PUSH, psn=txn.psn, rsn=txn.rsn, itt_idx=txn.itt_idx,
                             length=txn.length, handle=txn.handle)
        h = packet.header
        flow = self.env.wire.flow("peer", self.peer_id)
        flow.data.setdefault(h.psn, Sent(lay.PT_PUSH, h.rsn, h.itt_idx, h.length, h.handle, 0,
                                         self.env.loop.now_ns(), txn=txn))
        self.env.feed.inject(packet, self.env.loop.cycle if at is None else at)
        return packet

    def acknowledge(self, upto, echo_t1, at=None):
        """Report the block's data PSNs below upto received and acknowledged."""
        model = self.env.model
        loop = self.env.loop
        for psn in range(self.acked, upto):
            packet = self.pushes[psn]
            txn = model.initiator_txn("u", self.conn, packet.header.rsn)
            if txn is not None and txn.expected is None:
                # The test is the target ULP here, so it records the delivery and answer
                txn.deliveries.append(Delivery(loop.cycle, loop.now_ns(), 0, 0, 0, psn))
                txn.answers.append(Answer(lay.RSP_SUCCESS, loop.now_ns()))
                txn.expected = (lay.ST_SUCCESS, 0, txn.length)
        self.acked = max(self.acked, upto)
        self.data_base = upto
        self.last_t1 = echo_t1
        packet = self.ack()
        self.env.feed.inject(packet, loop.cycle if at is None else at)
        return packet

    def acknowledge_at(self, packet, rtt_ns, upto=None):
        """Acknowledge a push of the block so that the ACK is received rtt_ns after its T1.

        The ACK reports the PSNs below upto, or up to the push when upto is not given.
        """
        loop = self.env.loop
        wait = (packet.header.t1 + rtt_ns - loop.now_ns() + lay.TIME_HALF) % lay.TIME_MOD
        wait -= lay.TIME_HALF
        due = loop.cycle + max(1, math.ceil(wait / CYCLE_NS))
        upto = packet.header.psn + 1 if upto is None else upto
        return self.acknowledge(upto, packet.header.t1, due)

    def close(self):
        """The peer's own transactions end with the block's answers, which the test saw."""
        for txn in self.env.model.transactions:
            if txn.inst == "peer" and txn.completion is None and txn.expected is not None:
                txn.completion = SimpleNamespace(status=txn.expected[0])


async def start(dut, seed, conn, peer_id, ordered=False, cwnd=DEFAULT_CWND, fabric=DEFAULT_TARGET,
                endpoint=DEFAULT_TARGET, params=None):
    env = Environment(dut, CFG, seed, pair=False)
    await env.start()
    bus = env.regs["u"]
    for name, value in (params or {}).items():
        await bus.write_ok(getattr(reg, name.upper()), value)
    if params:
        cocotb.log.info("parameters: %s", ", ".join(f"{k} {v}" for k, v in params.items()))
    env.model.set_up("peer", peer_id, conn, ordered, "u")
    await connect(env, conn, peer_id, ordered, cwnd, fabric, endpoint)
    env.watchdog_cycles = 200_000
    return env, ScriptPeer(env, conn, peer_id)


async def connect(env, conn, peer_id, ordered, cwnd=DEFAULT_CWND, fabric=DEFAULT_TARGET,
                  endpoint=DEFAULT_TARGET):
    env.model_set_up("u", conn, peer_id, ordered, "peer")
    env.wire.forget_flow("peer", peer_id)
    await env.regs["u"].set_up(conn, peer_id, ordered, cwnd=cwnd, fabric=fabric, endpoint=endpoint)
    cocotb.log.info("connection %d set up to peer %#x, %s, window %d/65536 packets", conn, peer_id,
                    "ordered" if ordered else "unordered", cwnd)


async def wait_until(env, condition, limit_cycles, text, step=10):
    start_cycle = env.loop.cycle
    while not condition():
        env.model.require(env.loop.cycle - start_cycle <= limit_cycles,
                          f"{text} not seen within {limit_cycles} cycles")
        await ClockCycles(env.dut.clk, step)


async def wait_ns(env, when_ns):
    while env.loop.now_ns() < when_ns:
        await ClockCycles(env.dut.clk, 1)


def sent_of(env, ptype, conn, since=0):
    return [p for p in env.transmitted["u"][since:]
            if p.ptype == ptype and p.header.src_conn == conn]


def acks_of(env, conn, since=0):
    return [p for p in env.transmitted["u"][since:] if p.is_ack() and p.header.src_conn == conn]


def full_ns(env, low):
    """The 64-bit NIC time, at or before now, whose low 32 bits are low."""
    now = env.loop.now_ns()
    return now - (now - low) % lay.TIME_MOD


def hold_transmit(env, held):
    env.endpoints["u"].packet_sink.readiness.probability = 0.0 if held else 1.0
    cocotb.log.info("tx_tready %s at cycle %d", "held low" if held else "high again",
                    env.loop.cycle)


async def finish(env, peer, limit_cycles=100_000):
    """Wait for the block's transactions, then run the model's end checks and the counters."""
    await wait_until(env, lambda: not [t for t in env.model.open_transactions() if t.inst == "u"]
                     and env.initiator("u").idle() and env.target("u").idle(), limit_cycles,
                     "the end of the block's transactions", step=100)
    peer.close()
    await env.wait_quiet()
    env.model.final_check()
    await env.check_counters("u", clean=False)
    env.model.assert_clean()
    cocotb.log.info("end checks done: %s", env.progress_line())


# ACKs and NACKs built when they are offered


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_ack_built_at_offer(dut):
    """An ACK that waits behind a stalled transmit stream reports the state when it is offered."""
    conn, peer_id = 21, 0x166
    env, peer = await start(dut, 3001, conn, peer_id,
                            params=dict(ack_count=0xFF, ack_timeout=0xFFFFFF))
    OfferWatch(env)
    answered = env.target("u")

    # Stall the transmit stream behind the block's own pushes
    hold_transmit(env, True)
    for index in range(4):
        env.initiator("u").add(conn, lay.OP_PUSH, 256, 0x7000 + index)
    await wait_until(env, lambda: env.initiator("u").idle(), 2000, "the block's pushes taken")
    await ClockCycles(env.dut.clk, 200)

    # Push PSN 1, then PSN 0
    first = peer.request(lay.OP_PUSH, 200, 0x5678, 0, 0)
    later = peer.request(lay.OP_PUSH, 300, 0x1234, 1, 1)
    peer.push(later)
    await ClockCycles(env.dut.clk, 20)
    head = peer.push(first)
    await wait_until(env, lambda: answered.answered == 2, 2000, "both answers")
    rx_ns = env.wire.flow("peer", peer_id).t1_rx[head.header.t1]
    cocotb.log.info("PSN 1 then PSN 0 received, PSN 0 at %d ns, both answered by cycle %d", rx_ns,
                    env.loop.cycle)
    env.model.check(not acks_of(env, conn), "an ACK left with tx_tready low")

    # Open the stream 800 ns after PSN 0 arrived
    await wait_ns(env, full_ns(env, rx_ns) + 800)
    since = len(env.transmitted["u"])
    hold_transmit(env, False)
    await ClockCycles(env.dut.clk, 2000)
    acks = acks_of(env, conn, since)
    for ack in acks:
        h = ack.header
        cocotb.log.info("%s offered at %d ns: rcv_base %d ack_base %d echo_t1 %d residence %d ns",
                        lay.PACKET_NAMES[ack.ptype], ack.offer_ns, h.rcv_base, h.ack_base,
                        h.echo_t1, h.residence)
    env.model.check(len(acks) == 1, f"{len(acks)} ACKs after the stream opened, expected one")
    if acks:
        ack = acks[0]
        h = ack.header
        env.model.check(ack.ptype == lay.PT_BACK and h.rcv_base == 2 and h.ack_base == 2,
                        f"first ACK {ack.describe()}, expected a BACK with rcv_base and ack_base 2")
        env.model.check(h.echo_t1 == head.header.t1, f"echo_t1 {h.echo_t1}, expected the T1 "
                        f"{head.header.t1} of PSN 0")
        expected = (ack.offer_ns - rx_ns) % lay.TIME_MOD
        env.model.check(expected - BUILD_SLACK_NS <= h.residence <= expected + OFFER_SLACK_NS,
                        f"residence {h.residence} ns, but the ACK was offered {expected} ns after "
                        "the echoed packet arrived")

    # Let the peer acknowledge the block's pushes
    pushes = sorted(peer.pushes)
    peer.acknowledge(len(pushes), peer.pushes[pushes[-1]].header.t1)
    await finish(env, peer)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_nack_slot_replaced(dut):
    """A second out-of-window NACK owed behind a stalled stream replaces the first."""
    conn, peer_id = 22, 0x177
    env, peer = await start(dut, 3002, conn, peer_id, ordered=True)
    OfferWatch(env)

    # Stall the transmit stream behind six of the block's pushes
    hold_transmit(env, True)
    for index in range(6):
        env.initiator("u").add(conn, lay.OP_PUSH, 128, 0x8000 + index)
    await wait_until(env, lambda: env.initiator("u").idle(), 2000, "the block's pushes taken")
    await ClockCycles(env.dut.clk, 200)
    txns = [peer.request(lay.OP_PUSH, 100 + psn, 0x9000 + psn, psn, psn) for psn in range(4)]

    # Push twice above the data window
    for distance in (200, 300):
        packet = peer.header(lay.PT_PUSH, psn=distance, rsn=distance, itt_idx=distance % 64,
                             length=64, handle=0xA000 + distance)
        env.feed.inject(packet)
        await ClockCycles(env.dut.clk, 30)

    # Send a held push and two refused ones
    for txn in (txns[3], txns[1], txns[2]):
        peer.push(txn)
        await ClockCycles(env.dut.clk, 30)
    await ClockCycles(env.dut.clk, 200)
    env.model.check(not sent_of(env, lay.PT_NACK, conn), "a NACK left with tx_tready low")
    since = len(env.transmitted["u"])
    hold_transmit(env, False)
    await ClockCycles(env.dut.clk, 2000)
    nacks = sent_of(env, lay.PT_NACK, conn, since)
    cocotb.log.info("NACKs after the stream opened: %s",
                    [(n.header.nack_kind, n.header.psn, n.header.rsn) for n in nacks])
    window = [n.header.psn for n in nacks if n.header.nack_kind == lay.NK_OUT_OF_WINDOW]
    order = [n.header.psn for n in nacks if n.header.nack_kind == lay.NK_ORDER_WAIT]
    env.model.check(window == [300], f"out-of-window NACKs for PSNs {window}, expected one for "
                    "the second arrival, PSN 300")
    env.model.check(order == [2], f"order-wait NACKs for PSNs {order}, expected one for the "
                    "second refused copy, PSN 2")
    counters = await env.regs["u"].counters()
    for index, value in ((reg.CNT_RX_OUT_OF_WINDOW, 2), (reg.CNT_RX_DROP_ORDER, 2)):
        env.model.check(counters[index] == value, f"{reg.COUNTER_NAMES[index]} reads "
                        f"{counters[index]}, expected {value}")

    # Fill the gap and acknowledge the block's pushes
    for txn in txns[:3]:
        peer.push(txn)
        await ClockCycles(env.dut.clk, 30)
    await wait_until(env, lambda: all(t.answers for t in txns), 4000, "all four answers")
    pushes = sorted(peer.pushes)
    peer.acknowledge(len(pushes), peer.pushes[pushes[-1]].header.t1)
    await finish(env, peer)


# Pacing time

# Hold every window still, so each result keeps the interval that the RTT gives
STILL = dict(rue_increase=32_768 << 16, rue_gain=0)
STILL_PARAMS = rue_ref.Params(additive_increase=0, fabric_gain=0, endpoint_gain=0)


def first_result(packet, rx_ns, cwnd):
    """The rate result of the first ACK after set-up, from the rate-update rules."""
    state = rue_ref.State(cwnd, cwnd, 0, 0, DEFAULT_TARGET, DEFAULT_TARGET)
    event = rue_ref.Event(rue_ref.ACK, 1, packet.header.t1, rx_ns % lay.TIME_MOD, 0, state)
    return rue_ref.update(STILL_PARAMS, event)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_pacing_time_from_offer(dut):
    """Each paced push's pacing time is one interval after the previous push was offered."""
    conn, peer_id = 23, 0x188
    cwnd = ONE_PACKET // 2
    env, peer = await start(dut, 3101, conn, peer_id, cwnd=cwnd, params=STILL)
    OfferWatch(env)
    rtt_ns = 2010
    count = 8
    for index in range(count):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xB000 + index)

    # Acknowledge every push one RTT after its T1
    peer.on_push = lambda packet: peer.acknowledge_at(packet, rtt_ns)
    await wait_until(env, lambda: len(peer.acks) >= 1, 4000, "the first ACK", step=1)
    ack, rx_ns, _ = peer.acks[0]
    result = first_result(peer.pushes[0], rx_ns, cwnd)
    pace = result.pace
    cocotb.log.info("first ACK received at %d ns: RTT %d ns, paced %d, interval %d ns", rx_ns,
                    result.state.rtt, result.paced, pace)
    env.model.require(result.paced and pace, "the first result does not pace the connection")
    rtt_ns = result.state.rtt
    await wait_until(env, lambda: len(peer.pushes) == count, 20_000, "all pushes")

    # Check that the RTT samples keep the interval
    samples = [(rx - ack.header.echo_t1) % lay.TIME_MOD for ack, rx, _ in peer.acks]
    cocotb.log.info("RTT samples of the ACKs, ns: %s", samples)
    env.model.check(all(rtt_ns <= s < rtt_ns + 8 for s in samples),
                    f"RTT samples {samples} move the estimate off {rtt_ns} ns")
    pushes = [peer.pushes[psn] for psn in range(count)]
    for packet in pushes:
        h = packet.header
        cocotb.log.info("push psn %d: T1 %d, offered at %d ns (%d ns after its T1)", h.psn, h.t1,
                        packet.offer_ns, (packet.offer_ns - h.t1) % lay.TIME_MOD)

    # Check each pacing time against the previous offer
    # The first paced push may leave at once, so the checks start with the second.
    for before, after in zip(pushes[1:], pushes[2:]):
        due = (before.offer_ns + pace) % lay.TIME_MOD
        t1 = after.header.t1
        shift = (t1 - due + lay.TIME_HALF) % lay.TIME_MOD - lay.TIME_HALF
        env.model.check(abs(shift) <= OFFER_SLACK_NS, f"psn {after.header.psn}: T1 {t1} is "
                        f"{shift} ns from its pacing time {due}, one interval of {pace} ns after "
                        f"psn {before.header.psn} was offered at {before.offer_ns % lay.TIME_MOD}")
        early = due - after.offer_ns % lay.TIME_MOD
        early = (early + lay.TIME_HALF) % lay.TIME_MOD - lay.TIME_HALF
        env.model.check(early <= OFFER_SLACK_NS, f"psn {after.header.psn} offered {early} ns "
                        "before its pacing time")
    await finish(env, peer)


async def paced_at_horizon(env, peer, conn, count):
    """Send the first push, acknowledge it after 1 us, and wait for the first paced push."""
    cwnd = ONE_PACKET // 64
    for index in range(count):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xC000 + index)
    peer.on_push = lambda packet: (peer.acknowledge_at(packet, 1000) if packet.header.psn == 0
                                   else None)
    await wait_until(env, lambda: len(peer.acks) >= 1, 4000, "the first ACK")
    _, rx_ns, _ = peer.acks[0]
    result = first_result(peer.pushes[0], rx_ns, cwnd)
    cocotb.log.info("first ACK received at %d ns: RTT %d ns, paced %d, interval %d ns", rx_ns,
                    result.state.rtt, result.paced, result.pace)
    env.model.require(result.paced and result.pace > HORIZON_NS,
                      f"interval {result.pace} ns, expected one beyond the calendar's horizon")
    await wait_until(env, lambda: 1 in peer.pushes, 4000, "the first paced push")
    paced = peer.pushes[1]
    cocotb.log.info("first paced push offered at %d ns, %d ns after the ACK", paced.offer_ns,
                    paced.offer_ns - rx_ns)
    return result, paced


async def tear_down_to_idle(env, conn):
    """Tear a connection of u down and wait until it reads IDLE."""
    env.model.tearing_down("u", conn)
    await env.regs["u"].tear_down(conn)
    start_cycle = env.loop.cycle
    while (await env.regs["u"].read_connection(conn))["state"] != lay.CONN_IDLE:
        env.model.require(env.loop.cycle - start_cycle < 40_000, f"connection {conn} never IDLE")
        await ClockCycles(env.dut.clk, 20)
    env.model.tear_down("u", conn)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_pacing_new_incarnation(dut):
    """A connection torn down while paced beyond the horizon sends at once after a new set-up."""
    conn, peer_id = 24, 0x199
    env, peer = await start(dut, 3102, conn, peer_id, cwnd=ONE_PACKET // 64, params=STILL)
    OfferWatch(env)
    await paced_at_horizon(env, peer, conn, 3)
    await ClockCycles(env.dut.clk, 200)

    # Tear down with the third push waiting for its pacing time
    await tear_down_to_idle(env, conn)
    cocotb.log.info("connection %d IDLE at cycle %d", conn, env.loop.cycle)

    # Set up again with a window of 128 packets and push at once
    peer.restart()
    peer.on_push = lambda packet: peer.acknowledge_at(packet, 1000)
    await connect(env, conn, peer_id, False, cwnd=128 * ONE_PACKET)
    setup_ns = env.loop.now_ns()
    for index in range(3):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xD000 + index)
    await wait_until(env, lambda: env.initiator("u").idle(), 2000, "the new pushes taken")
    taken = env.model.initiator_txn("u", conn, 0).accept_ns
    await wait_until(env, lambda: 0 in peer.pushes, 40_000, "the first push of the new set-up")
    first = peer.pushes[0]
    cocotb.log.info("first push after the new set-up offered %d ns after the set-up, %d ns after "
                    "it was taken", first.offer_ns - setup_ns, first.offer_ns - taken)
    env.model.check(first.offer_ns - taken <= 2000, f"the first push of the new set-up left "
                    f"{first.offer_ns - taken} ns after it was taken, expected at once")
    await finish(env, peer)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_pacing_window_lifted(dut):
    """A result that lifts the window above one packet keeps the pacing time beyond the horizon."""
    conn, peer_id = 25, 0x1AA
    env, peer = await start(dut, 3103, conn, peer_id, cwnd=ONE_PACKET // 64, params=STILL)
    OfferWatch(env)
    result, paced = await paced_at_horizon(env, peer, conn, 4)
    due_ns = paced.offer_ns + result.pace

    # Lift the window above one packet
    await env.regs["u"].write_ok(reg.RUE_INCREASE, 32_768 << 16 | 4096)
    lifted = rue_ref.update(rue_ref.Params(additive_increase=4096, fabric_gain=0, endpoint_gain=0),
                            rue_ref.Event(rue_ref.ACK, 1, paced.header.t1,
                                          (paced.header.t1 + 1000) % lay.TIME_MOD, 0, result.state))
    cocotb.log.info("ACK of two packets: window %d/65536 packets, paced %d", lifted.cwnd,
                    lifted.paced)
    env.model.require(not lifted.paced, "the second result still paces the connection")
    peer.on_push = lambda packet: peer.acknowledge_at(packet, 1000)
    peer.acknowledge_at(paced, 1000)
    await wait_until(env, lambda: len(peer.acks) >= 2, 4000, "the second ACK")
    _, rx_ns, _ = peer.acks[1]
    cocotb.log.info("second ACK received at %d ns, pacing time %d ns after it", rx_ns,
                    due_ns - rx_ns)
    await wait_until(env, lambda: 2 in peer.pushes, 60_000, "the push after the window was lifted")
    after = peer.pushes[2]
    cocotb.log.info("next push offered %d ns after the ACK, %d ns from the pacing time",
                    after.offer_ns - rx_ns, after.offer_ns - due_ns)
    env.model.check(after.offer_ns >= due_ns - OFFER_SLACK_NS, f"the push after the window was "
                    f"lifted left {due_ns - after.offer_ns} ns before the pacing time that the "
                    f"previous paced push set, {due_ns - rx_ns} ns after the ACK")
    await finish(env, peer)


async def paced_then_torn_down(env, peer, conn, rtt_ns, count, limit_cycles=4000, outside=False):
    """Pace a connection by one ACK rtt_ns after its first push, then tear it down after its
    first paced push. The interval keeps the connection in the calendar, or outside it when
    outside is set. Returns the result and the paced push."""
    cwnd = ONE_PACKET // 16
    since = len(peer.acks)
    for index in range(count):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xE000 + index)
    peer.on_push = lambda packet: (peer.acknowledge_at(packet, rtt_ns) if packet.header.psn == 0
                                   else None)

    # Take the interval from the first ACK
    await wait_until(env, lambda: any(a.header.dst_conn == conn for a, _, _ in peer.acks[since:]),
                     limit_cycles, f"the first ACK of connection {conn}")
    rx_ns = next(rx for a, rx, _ in peer.acks[since:] if a.header.dst_conn == conn)
    result = first_result(peer.pushes[0], rx_ns, cwnd)
    cocotb.log.info("connection %d: first ACK received at %d ns, RTT %d ns, paced %d, interval "
                    "%d ns", conn, rx_ns, result.state.rtt, result.paced, result.pace)
    env.model.require(result.paced and (result.pace > QUEUE_HORIZON_NS) == outside,
                      f"interval {result.pace} ns, expected one that keeps the connection "
                      f"{'outside' if outside else 'in'} the calendar")
    await wait_until(env, lambda: 1 in peer.pushes, 4000, "the first paced push")
    paced = peer.pushes[1]
    cocotb.log.info("connection %d: first paced push offered %d ns after the ACK, pacing time of "
                    "the next %d ns after it", conn, paced.offer_ns - rx_ns, result.pace)
    await ClockCycles(env.dut.clk, 200)

    # Tear down with the third push waiting for its pacing time
    await tear_down_to_idle(env, conn)
    cocotb.log.info("connection %d IDLE at cycle %d, %d ns before the old pacing time", conn,
                    env.loop.cycle, paced.offer_ns + result.pace - env.loop.now_ns())
    return result, paced


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_pacing_setup_in_horizon(dut):
    """A connection torn down while paced within the calendar sends at once after a new set-up."""
    phases = ((26, 0x1BB, 1000), (27, 0x1CC, 656), (28, 0x1DD, 700))
    conn, peer_id, _ = phases[0]
    env, peer = await start(dut, 3104, conn, peer_id, cwnd=ONE_PACKET // 16, params=STILL)
    OfferWatch(env)
    peers = {conn: peer}
    for conn, peer_id, _ in phases[1:]:
        env.model.set_up("peer", peer_id, conn, False, "u")
        await connect(env, conn, peer_id, False, cwnd=ONE_PACKET // 16)
        peers[conn] = ScriptPeer(env, conn, peer_id)

    for conn, peer_id, rtt_ns in phases:
        peer = peers[conn]
        result, paced = await paced_then_torn_down(env, peer, conn, rtt_ns, 4)
        old_due = paced.offer_ns + result.pace

        # Set up again with a window of 128 packets and push at once
        peer.restart()
        peer.on_push = lambda packet, peer=peer: peer.acknowledge_at(packet, 1000)
        await connect(env, conn, peer_id, False, cwnd=128 * ONE_PACKET)
        setup_ns = env.loop.now_ns()
        for index in range(3):
            env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF000 + index)
        await wait_until(env, lambda: env.initiator("u").idle(), 2000, "the new pushes taken")
        await wait_until(env, lambda: len(peer.pushes) == 3, 40_000,
                         f"the three pushes of the new set-up of connection {conn}")
        for psn in range(3):
            packet = peer.pushes[psn]
            taken = env.model.initiator_txn("u", conn, packet.header.rsn).accept_ns
            cocotb.log.info("connection %d, push %d of the new set-up: offered %d ns after the "
                            "set-up, %d ns after it was taken, %d ns from the old pacing time",
                            conn, psn, packet.offer_ns - setup_ns, packet.offer_ns - taken,
                            packet.offer_ns - old_due)
            env.model.check(packet.offer_ns - taken <= SETUP_SEND_NS, f"connection {conn}, "
                            f"interval {result.pace} ns: push {psn} of the new set-up left "
                            f"{packet.offer_ns - taken} ns after it was taken and "
                            f"{packet.offer_ns - setup_ns} ns after the set-up, expected at once")
        await wait_until(env, lambda: not [t for t in env.model.open_transactions()
                                           if t.inst == "u" and t.conn == conn], 40_000,
                         f"the completions of connection {conn}", step=100)
    await finish(env, peer)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_pacing_setup_paced_again(dut):
    """A connection set up again within its old wait and paced anew keeps its new pacing times."""
    conn, peer_id = 29, 0x1EE
    cwnd = ONE_PACKET // 16
    count = 6
    env, peer = await start(dut, 3106, conn, peer_id, cwnd=cwnd, params=STILL)
    OfferWatch(env)
    old, paced = await paced_then_torn_down(env, peer, conn, 1000, 4)
    old_due = paced.offer_ns + old.pace

    # Set up again with the same window and pace by a round trip of 250 ns
    peer.restart()
    since = len(peer.acks)
    round_trip = SimpleNamespace(ns=250)
    peer.on_push = lambda packet: peer.acknowledge_at(packet, round_trip.ns)
    await connect(env, conn, peer_id, False, cwnd=cwnd)
    setup_ns = env.loop.now_ns()
    env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF100)
    await wait_until(env, lambda: len(peer.acks) > since, 40_000, "the first ACK of the new set-up",
                     step=1)
    _, rx_ns, _ = peer.acks[since]
    result = first_result(peer.pushes[0], rx_ns, cwnd)

    # Answer the later pushes at the first RTT sample, so every result keeps the first interval
    round_trip.ns = result.state.rtt
    cocotb.log.info("new set-up %d ns before the old pacing time, first ACK received %d ns after "
                    "it: RTT %d ns, paced %d, interval %d ns against the old %d ns",
                    old_due - setup_ns, rx_ns - setup_ns, result.state.rtt, result.paced,
                    result.pace, old.pace)
    env.model.require(result.paced and result.pace < old.pace, f"interval {result.pace} ns, "
                      f"expected one shorter than the old {old.pace} ns")

    # Queue the later pushes once the rate result is in, so the first of them is the first paced
    # push. A push that already waits when the ACK is taken can leave unpaced under the window.
    await ClockCycles(env.dut.clk, ACK_DECISION_CYCLES)
    for index in range(1, count):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF100 + index)
    await wait_until(env, lambda: len(peer.pushes) == count, 40_000, "every push of the new set-up")
    samples = [(rx - ack.header.echo_t1) % lay.TIME_MOD for ack, rx, _ in peer.acks[since:]]
    env.model.require(all(round_trip.ns <= s < round_trip.ns + 8 for s in samples),
                      f"RTT samples {samples} move the estimate off {round_trip.ns} ns")

    # Check each push against the time from which it may leave
    for psn in range(count):
        packet = peer.pushes[psn]
        if psn < 2:
            due, cause = env.model.initiator_txn("u", conn, packet.header.rsn).accept_ns, "taken"
        else:
            due, cause = peer.pushes[psn - 1].offer_ns + result.pace, "due"
        late = packet.offer_ns - due
        cocotb.log.info("push %d offered %d ns after it was %s, %d ns from the old pacing time",
                        psn, late, cause, packet.offer_ns - old_due)
        env.model.check(late >= -OFFER_SLACK_NS, f"push {psn} of the new set-up left {-late} ns "
                        f"before it was {cause}")
        env.model.check(late <= SETUP_SEND_NS, f"push {psn} of the new set-up left {late} ns after "
                        f"it was {cause}, expected within {SETUP_SEND_NS} ns")
        env.model.check(late <= PACING_LATE_NS or abs(packet.offer_ns - old_due) > NEAR_OLD_DUE_NS,
                        f"push {psn} of the new set-up left at the old pacing time, "
                        f"{packet.offer_ns - old_due} ns from it and {late} ns after it was "
                        f"{cause}")
    await finish(env, peer)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_pacing_setup_twice_in_horizon(dut):
    """A third set-up within the first incarnation's wait sends at once after a paced second."""
    conn, peer_id = 30, 0x1FF
    cwnd = ONE_PACKET // 16
    env, peer = await start(dut, 3107, conn, peer_id, cwnd=cwnd, params=STILL)
    OfferWatch(env)
    first, first_paced = await paced_then_torn_down(env, peer, conn, 1400, 4)
    first_due = first_paced.offer_ns + first.pace

    # Set up, pace and tear down a second time
    peer.restart()
    await connect(env, conn, peer_id, False, cwnd=cwnd)
    second, second_paced = await paced_then_torn_down(env, peer, conn, 300, 4, limit_cycles=12_000)
    second_due = second_paced.offer_ns + second.pace
    lead = peer.pushes[0]
    late = lead.offer_ns - env.model.initiator_txn("u", conn, lead.header.rsn).accept_ns
    cocotb.log.info("second set-up: first push offered %d ns after it was taken, %d ns from the "
                    "first pacing time", late, lead.offer_ns - first_due)
    env.model.check(late <= SETUP_SEND_NS, f"the first push of the second set-up left {late} ns "
                    f"after it was taken, expected within {SETUP_SEND_NS} ns")

    # Set up a third time with a window of 128 packets and push at once
    # Set-up clears the pacing times of both earlier incarnations, and no rate result has paced
    # the third, so its first push waits for nothing.
    peer.restart()
    peer.on_push = lambda packet: peer.acknowledge_at(packet, 1000)
    await connect(env, conn, peer_id, False, cwnd=128 * ONE_PACKET)
    setup_ns = env.loop.now_ns()
    cocotb.log.info("third set-up %d ns before the first pacing time and %d ns before the second",
                    first_due - setup_ns, second_due - setup_ns)
    for index in range(3):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF200 + index)
    await wait_until(env, lambda: env.initiator("u").idle(), 2000,
                     "the pushes of the third set-up taken")
    await wait_until(env, lambda: 0 in peer.pushes, 40_000, "the first push of the third set-up")
    lead = peer.pushes[0]
    late = lead.offer_ns - env.model.initiator_txn("u", conn, lead.header.rsn).accept_ns
    cocotb.log.info("third set-up: first push offered %d ns after it was taken, %d ns from the "
                    "first pacing time and %d ns from the second", late, lead.offer_ns - first_due,
                    lead.offer_ns - second_due)
    env.model.check(late <= SETUP_SEND_NS, f"the first push of the third set-up left {late} ns "
                    f"after it was taken, {lead.offer_ns - first_due} ns from the first "
                    f"incarnation's pacing time and {lead.offer_ns - second_due} ns from the "
                    f"second's, expected within {SETUP_SEND_NS} ns")
    await finish(env, peer)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_pacing_setup_others_kept(dut):
    """A set-up within the calendar's horizon leaves the pacing of other connections as it was."""
    conn, peer_id = 32, 0x210
    cwnd = ONE_PACKET // 16
    others = ((33, 0x221, 375, ONE_PACKET // 32, 4), (34, 0x232, 375, ONE_PACKET // 32, 4),
              (35, 0x243, 375, cwnd, 6), (36, 0x254, 250, cwnd, 8))
    env, peer = await start(dut, 3108, conn, peer_id, cwnd=cwnd, params=STILL)
    OfferWatch(env)
    peers = {}
    for other, other_peer, _, other_cwnd, _ in others:
        env.model.set_up("peer", other_peer, other, False, "u")
        await connect(env, other, other_peer, False, cwnd=other_cwnd)
        peers[other] = ScriptPeer(env, other, other_peer)

    # Start the others with the connection to be torn down
    for other, _, rtt_ns, _, _ in others:
        flow = peers[other]
        flow.on_push = lambda packet, flow=flow, rtt_ns=rtt_ns: flow.acknowledge_at(packet, rtt_ns)
        env.initiator("u").add(other, lay.OP_PUSH, 64, other << 8)

    # Queue the others' later pushes when the first ACK of the torn-down connection arrives
    # The others are paced by then, so their first paced pushes leave at once beside its own. The
    # first two take its interval, and their pacing times fall within a few slots of its old one.
    queued = SimpleNamespace(cycle=None)

    async def queue_rest():
        await wait_until(env, lambda: any(a.header.dst_conn == conn for a, _, _ in peer.acks),
                         4000, f"the first ACK of connection {conn}", step=1)
        queued.cycle = env.loop.cycle
        for other, _, _, _, count in others:
            for index in range(1, count):
                env.initiator("u").add(other, lay.OP_PUSH, 64, (other << 8) + index)

    cocotb.start_soon(queue_rest())
    old, paced = await paced_then_torn_down(env, peer, conn, 750, 4)
    old_due = paced.offer_ns + old.pace

    # Set up the torn-down connection again while the others wait
    peer.restart()
    peer.on_push = lambda packet: peer.acknowledge_at(packet, 1000)
    await connect(env, conn, peer_id, False, cwnd=128 * ONE_PACKET)
    setup_ns = env.loop.now_ns()
    for index in range(3):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF300 + index)
    await wait_until(env, lambda: len(peer.pushes) == 3 and all(
        len(peers[other].pushes) == count for other, _, _, _, count in others), 40_000,
                     "every push", step=20)
    for psn in range(3):
        packet = peer.pushes[psn]
        taken = env.model.initiator_txn("u", conn, packet.header.rsn).accept_ns
        cocotb.log.info("connection %d, push %d of the new set-up: offered %d ns after it was "
                        "taken, %d ns from the old pacing time", conn, psn, packet.offer_ns - taken,
                        packet.offer_ns - old_due)

    # Check every paced push of the others after the first against its pacing time
    for other, _, _, other_cwnd, count in others:
        flow = peers[other]
        acks = [(ack, rx_ns, cycle) for ack, rx_ns, cycle in flow.acks
                if ack.header.dst_conn == other]
        result = first_result(flow.pushes[0], acks[0][1], other_cwnd)
        rtt_ns = result.state.rtt
        samples = [(rx_ns - ack.header.echo_t1) % lay.TIME_MOD for ack, rx_ns, _ in acks]
        env.model.require(result.paced and all(rtt_ns <= s < rtt_ns + 8 for s in samples),
                          f"connection {other}: RTT samples {samples} do not keep the interval of "
                          f"{result.pace} ns")
        env.model.require(acks[0][2] + ACK_DECISION_CYCLES <= queued.cycle, f"connection "
                          f"{other}: later pushes queued {queued.cycle - acks[0][2]} cycles after "
                          "its first ACK, before its rate result is surely in")
        dues = [flow.pushes[psn - 1].offer_ns + result.pace for psn in range(2, count)]
        env.model.require(dues[-1] > setup_ns, f"connection {other}: no pacing time after the "
                          "set-up")
        for psn, due in enumerate(dues, start=2):
            late = flow.pushes[psn].offer_ns - due
            cocotb.log.info("connection %d, interval %d ns, push %d: due %d ns after the set-up "
                            "and %d ns from the old pacing time, offered %d ns after it", other,
                            result.pace, psn, due - setup_ns, due - old_due, late)
            env.model.check(late >= -OFFER_SLACK_NS, f"connection {other}: push {psn} left "
                            f"{-late} ns before its pacing time, {due - setup_ns} ns after the "
                            f"set-up of connection {conn}")
            env.model.check(late <= PACING_LATE_NS, f"connection {other}: push {psn} left {late} "
                            f"ns after its pacing time, {due - setup_ns} ns after the set-up of "
                            f"connection {conn}, expected within {PACING_LATE_NS} ns")
    await finish(env, peer)


def check_new_pushes(env, peer, conn, pace, old_due=None):
    """Check each push of a set-up against the time from which it may leave, when it was taken
    for the first two and its pacing time for every later one."""
    for psn in range(len(peer.pushes)):
        packet = peer.pushes[psn]
        if psn < 2:
            due, cause = env.model.initiator_txn("u", conn, packet.header.rsn).accept_ns, "taken"
        else:
            due, cause = peer.pushes[psn - 1].offer_ns + pace, "due"
        late = packet.offer_ns - due
        limit = SETUP_SEND_NS if psn < 2 else PACING_LATE_NS
        away = ("" if old_due is None
                else f", {packet.offer_ns - old_due} ns from the old pacing time")
        cocotb.log.info("connection %d, push %d offered %d ns after it was %s%s", conn, psn, late,
                        cause, away)
        env.model.check(late >= -OFFER_SLACK_NS, f"connection {conn}: push {psn} left {-late} ns "
                        f"before it was {cause}{away}")
        env.model.check(late <= limit, f"connection {conn}: push {psn} left {late} ns after it "
                        f"was {cause}{away}, expected within {limit} ns")


def copies_of(env, conn, since):
    """The pushes of a connection on the stream since a point, by PSN."""
    copies = {}
    for packet in sent_of(env, lay.PT_PUSH, conn, since):
        copies.setdefault(packet.header.psn, []).append(packet)
    return copies


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_pacing_setup_outside_calendar(dut):
    """A set-up while the old pacing time waits outside the calendar is paced by its own results."""
    conn, peer_id = 37, 0x265
    cwnd = ONE_PACKET // 16
    count = 10
    env, peer = await start(dut, 3109, conn, peer_id, cwnd=cwnd, params=STILL)
    OfferWatch(env)
    old, paced = await paced_then_torn_down(env, peer, conn, 1800, 4, outside=True)
    old_due = paced.offer_ns + old.pace

    # Set up again and pace by a round trip of 250 ns
    peer.restart()
    since = len(peer.acks)
    round_trip = SimpleNamespace(ns=250)
    peer.on_push = lambda packet: peer.acknowledge_at(packet, round_trip.ns)
    await connect(env, conn, peer_id, False, cwnd=cwnd)
    setup_ns = env.loop.now_ns()
    env.model.require(old_due - setup_ns > QUEUE_HORIZON_NS, f"set-up {old_due - setup_ns} ns "
                      "before the old pacing time, expected one outside the calendar")
    env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF400)
    await wait_until(env, lambda: len(peer.acks) > since, 40_000, "the first ACK of the new set-up",
                     step=1)
    _, rx_ns, _ = peer.acks[since]
    result = first_result(peer.pushes[0], rx_ns, cwnd)

    # Answer the later pushes at the first RTT sample, so every result keeps the first interval
    round_trip.ns = result.state.rtt
    cocotb.log.info("new set-up %d ns before the old pacing time, first ACK received %d ns after "
                    "it: RTT %d ns, paced %d, interval %d ns against the old %d ns",
                    old_due - setup_ns, rx_ns - setup_ns, result.state.rtt, result.paced,
                    result.pace, old.pace)
    env.model.require(result.paced and (count - 2) * result.pace > old_due - setup_ns,
                      f"interval {result.pace} ns, expected one whose pushes pass the old pacing "
                      "time")

    # Queue the later pushes once the rate result is in, then check them all
    await ClockCycles(env.dut.clk, ACK_DECISION_CYCLES)
    for index in range(1, count):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF400 + index)
    await wait_until(env, lambda: len(peer.pushes) == count, 40_000, "every push of the new set-up")
    samples = [(rx - ack.header.echo_t1) % lay.TIME_MOD for ack, rx, _ in peer.acks[since:]]
    env.model.require(all(round_trip.ns <= s < round_trip.ns + 8 for s in samples),
                      f"RTT samples {samples} move the estimate off {round_trip.ns} ns")
    check_new_pushes(env, peer, conn, result.pace, old_due)
    await finish(env, peer)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_pacing_setup_at_old_slot(dut):
    """A set-up while the old pacing slot is drained sends its pushes at once and once each."""
    phases = [(42 + index, 0x2BA + 0x11 * index, 24 * index - 216) for index in range(10)]
    conn, peer_id, _ = phases[0]
    cwnd = ONE_PACKET // 16
    env, peer = await start(dut, 3110, conn, peer_id, cwnd=cwnd, params=STILL)
    OfferWatch(env)
    bus = env.regs["u"]
    peers = {conn: peer}
    for conn, peer_id, _ in phases[1:]:
        env.model.set_up("peer", peer_id, conn, False, "u")
        await connect(env, conn, peer_id, False, cwnd=cwnd)
        peers[conn] = ScriptPeer(env, conn, peer_id)

    # Time from the start of a set-up to its push taken, first guessed, then as measured
    reach_ns = 40
    for conn, peer_id, offset in phases:
        peer = peers[conn]
        result, paced = await paced_then_torn_down(env, peer, conn, 500, 4)
        old_due = paced.offer_ns + result.pace
        since = len(env.transmitted["u"])

        # Stage the set-up, then start it so that its push is taken at the offset
        peer.restart()
        peer.on_push = lambda packet, peer=peer: peer.acknowledge_at(packet, 1000)
        await bus.stage(reg.CMD_PEER, peer_id)
        await bus.stage(reg.CMD_CWND, 128 * ONE_PACKET)
        await wait_ns(env, old_due + offset - reach_ns)
        start_ns = env.loop.now_ns()
        await connect(env, conn, peer_id, False, cwnd=128 * ONE_PACKET)
        setup_ns = env.loop.now_ns()
        for index in range(2):
            env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF500 + index)
        await wait_until(env, lambda: env.initiator("u").idle(), 2000, "the new pushes taken")
        taken = env.model.initiator_txn("u", conn, 0).accept_ns
        reach_ns = taken - start_ns
        cocotb.log.info("connection %d: set-up %d ns and push taken %d ns from the old pacing time",
                        conn, setup_ns - old_due, taken - old_due)
        await wait_until(env, lambda: len(peer.pushes) == 2, 4000,
                         f"the pushes of the new set-up of connection {conn}")
        check_new_pushes(env, peer, conn, result.pace, old_due)

        # Check that only the new pushes left, once each
        await ClockCycles(env.dut.clk, 400)
        copies = copies_of(env, conn, since)
        for psn, packets in sorted(copies.items()):
            handles = [p.header.handle for p in packets]
            cocotb.log.info("connection %d, psn %d: %d copies, handles %s", conn, psn, len(packets),
                            [hex(h) for h in handles])
            env.model.check(len(packets) == 1 and handles[0] == 0xF500 + psn, f"connection "
                            f"{conn}: {len(packets)} copies of psn {psn} with handles "
                            f"{[hex(h) for h in handles]} after a set-up {setup_ns - old_due} "
                            f"ns from the old pacing time, expected one of handle "
                            f"{0xF500 + psn:#x}")
        env.model.check(sorted(copies) == [0, 1], f"connection {conn}: pushes of PSNs "
                        f"{sorted(copies)} after the teardown, expected 0 and 1")
        await wait_until(env, lambda: not [t for t in env.model.open_transactions()
                                           if t.inst == "u" and t.conn == conn], 40_000,
                         f"the completions of connection {conn}", step=100)
    await finish(env, peer)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_pacing_setup_paced_longer(dut):
    """A set-up paced anew at a longer interval sends nothing early at the old pacing time."""
    conn, peer_id = 38, 0x276
    cwnd = ONE_PACKET // 16
    count = 4
    others = ((39, 0x287), (40, 0x298), (41, 0x2A9))
    env, peer = await start(dut, 3111, conn, peer_id, cwnd=cwnd, params=STILL)
    OfferWatch(env)
    peers = {conn: peer}
    for other, other_peer in others:
        env.model.set_up("peer", other_peer, other, False, "u")
        await connect(env, other, other_peer, False, cwnd=cwnd)
        peers[other] = ScriptPeer(env, other, other_peer)
    old, paced = await paced_then_torn_down(env, peer, conn, 1000, 4)
    old_due = paced.offer_ns + old.pace

    # Set up again and start the others with it, all paced by a round trip of 1,250 ns
    # Their pushes leave in step, so each pacing time of the set-up shares its slot with three.
    peer.restart()
    starts = {number: len(flow.acks) for number, flow in peers.items()}
    await connect(env, conn, peer_id, False, cwnd=cwnd)
    setup_ns = env.loop.now_ns()
    round_trips = dict.fromkeys(peers, 1250)
    for number, flow in peers.items():
        flow.on_push = lambda packet, flow=flow, number=number: flow.acknowledge_at(
            packet, round_trips[number])
        env.initiator("u").add(number, lay.OP_PUSH, 64, number << 8)
    await wait_until(env, lambda: all(any(a.header.dst_conn == number for a, _, _ in
                                          flow.acks[starts[number]:])
                                      for number, flow in peers.items()),
                     40_000, "the first ACK of every connection", step=1)
    results = {}
    for number, flow in peers.items():
        rx_ns = next(rx for a, rx, _ in flow.acks[starts[number]:] if a.header.dst_conn == number)
        results[number] = first_result(flow.pushes[0], rx_ns, cwnd)
        round_trips[number] = results[number].state.rtt
    result = results[conn]
    cocotb.log.info("new set-up %d ns before the old pacing time: RTT %d ns, paced %d, intervals "
                    "%s ns against the old %d ns", old_due - setup_ns, result.state.rtt,
                    result.paced, [r.pace for r in results.values()], old.pace)
    env.model.require(all(r.paced and r.pace > old.pace for r in results.values()),
                      "expected intervals longer than the old one")

    # Queue the later pushes once every rate result is in
    await ClockCycles(env.dut.clk, ACK_DECISION_CYCLES)
    for number in peers:
        for index in range(1, count):
            env.initiator("u").add(number, lay.OP_PUSH, 64, (number << 8) + index)
    await wait_until(env, lambda: all(len(f.pushes) == count for f in peers.values()), 40_000,
                     "every push", step=20)
    new_due = peer.pushes[1].offer_ns + result.pace
    cocotb.log.info("first paced push %d ns before the old pacing time, next pacing time %d ns "
                    "after it", old_due - peer.pushes[1].offer_ns, new_due - old_due)
    for number, flow in peers.items():
        samples = [(rx - ack.header.echo_t1) % lay.TIME_MOD for ack, rx, _ in
                   flow.acks[starts[number]:] if ack.header.dst_conn == number]
        env.model.require(all(round_trips[number] <= s < round_trips[number] + 8
                              for s in samples), f"connection {number}: RTT samples {samples} "
                          f"move the estimate off {round_trips[number]} ns")
        check_new_pushes(env, flow, number, results[number].pace,
                         old_due if number == conn else None)
    env.model.require(peer.pushes[1].offer_ns < old_due < new_due, "the old pacing time does not "
                      "fall between the first two paced pushes of the new set-up")
    await finish(env, peer)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_pacing_setup_burst(dut):
    """Sixteen connections torn down and set up again in one burst within their old waits each
    send at once."""
    conns = [(64 + index, 0x300 + index, 900 + 30 * index) for index in range(16)]
    cwnd = ONE_PACKET // 16
    conn, peer_id, _ = conns[0]
    env, peer = await start(dut, 3112, conn, peer_id, cwnd=cwnd, params=STILL)
    OfferWatch(env)
    bus = env.regs["u"]
    peers = {conn: peer}
    for conn, peer_id, _ in conns[1:]:
        env.model.set_up("peer", peer_id, conn, False, "u")
        await connect(env, conn, peer_id, False, cwnd=cwnd)
        peers[conn] = ScriptPeer(env, conn, peer_id)

    # Pace every connection and leave its third push waiting
    for conn, _, rtt_ns in conns:
        flow = peers[conn]
        flow.on_push = lambda packet, flow=flow, rtt_ns=rtt_ns: (
            flow.acknowledge_at(packet, rtt_ns) if packet.header.psn == 0 else None)
        for index in range(3):
            env.initiator("u").add(conn, lay.OP_PUSH, 64, (conn << 8) + index)
    await wait_until(env, lambda: all(1 in f.pushes for f in peers.values()), 8000,
                     "the first paced push of every connection", step=4)
    old_dues = {}
    for conn, _, _ in conns:
        flow = peers[conn]
        rx_ns = next(rx for a, rx, _ in flow.acks if a.header.dst_conn == conn)
        result = first_result(flow.pushes[0], rx_ns, cwnd)
        env.model.require(result.paced and result.pace < QUEUE_HORIZON_NS, f"connection {conn}: "
                          f"interval {result.pace} ns, expected one within the calendar")
        old_dues[conn] = flow.pushes[1].offer_ns + result.pace
    await ClockCycles(env.dut.clk, 200)
    env.model.require(not [c for c, f in peers.items() if 2 in f.pushes], "a third push left "
                      "before the teardowns")

    # Tear every connection down, then wait for each to read IDLE
    burst_ns = env.loop.now_ns()
    for conn, _, _ in conns:
        env.model.tearing_down("u", conn)
        await bus.tear_down(conn)
    for conn, _, _ in conns:
        start_cycle = env.loop.cycle
        while (await bus.read_connection(conn))["state"] != lay.CONN_IDLE:
            env.model.require(env.loop.cycle - start_cycle < 40_000, f"connection {conn} never "
                              "IDLE")
            await ClockCycles(env.dut.clk, 20)
        env.model.tear_down("u", conn)
    cocotb.log.info("%d connections torn down in %d ns, first old pacing time %d ns ahead",
                    len(conns), env.loop.now_ns() - burst_ns,
                    min(old_dues.values()) - env.loop.now_ns())

    # Set each up again with a window of 128 packets and push at once
    since = len(env.transmitted["u"])
    for conn, peer_id, _ in conns:
        flow = peers[conn]
        flow.restart()
        flow.on_push = lambda packet, flow=flow: flow.acknowledge_at(packet, 1000)
        await connect(env, conn, peer_id, False, cwnd=128 * ONE_PACKET)
        for index in range(2):
            env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF600 + index)
    await wait_until(env, lambda: env.initiator("u").idle(), 4000, "the new pushes taken")
    cocotb.log.info("set-ups done, last old pacing time %d ns ahead",
                    max(old_dues.values()) - env.loop.now_ns())
    await wait_until(env, lambda: all(len(f.pushes) == 2 for f in peers.values()), 40_000,
                     "the pushes of every new set-up", step=20)
    for conn, _, _ in conns:
        flow = peers[conn]
        taken = env.model.initiator_txn("u", conn, 0).accept_ns
        env.model.require(taken < old_dues[conn], f"connection {conn}: new push taken "
                          f"{taken - old_dues[conn]} ns after the old pacing time")
        check_new_pushes(env, flow, conn, 0, old_dues[conn])
    for conn, _, _ in conns:
        copies = copies_of(env, conn, since)
        env.model.check(sorted(copies) == [0, 1] and all(len(c) == 1 for c in copies.values()),
                        f"connection {conn}: copies by PSN after the set-up "
                        f"{ {psn: len(c) for psn, c in copies.items()} }, expected one each of 0 "
                        "and 1")
    await finish(env, peer)


# Lateness at 90 % load

LOAD_CONNS = 64
LOAD_CWND = ONE_PACKET // 16
LOAD_RTT_NS = 44
LOAD_TARGET = (1 << 14) - 1
LOAD_TIMER_NS = (1 << 24) - 1
LOAD_PARAMS = dict(rue_cwnd_min=1, rue_increase=32_768 << 16, rue_gain=0, rue_flags=0,
                   rto_min=LOAD_TIMER_NS, probe_min=LOAD_TIMER_NS,
                   lost_nack_timeout=LOAD_TIMER_NS)
LOAD_RUE = rue_ref.Params(cwnd_min=1, additive_increase=0, fabric_gain=0, endpoint_gain=0,
                          once_per_rtt=0)
ACK_BATCH = 8
WARMUP_INTERVALS = 3
REPORT_INTERVALS = 4
LOAD_ROUNDS = 3

# Limits of the specification's performance table
PACING_LATE_NS = 64
PACING_QUANTILE = 0.99

# A push counts only if the block took it this long before its pacing time
TAKEN_AHEAD_NS = 200


class BatchPeer:
    """The far end of many paced connections, which acknowledges a batch of pushes at a time.

    Each ACK carries a receive time exactly rtt_ns after the T1 it echoes, so every RTT sample
    and every interval stays the same. The first push of each connection is acknowledged by
    the test, and the last one at once.
    """

    def __init__(self, env, rtt_ns):
        self.env = env
        self.flows = {}
        self.rtt_ns = rtt_ns
        self.last_psn = None
        self.handles = 0
        endpoint = env.endpoints["u"]
        endpoint.packet_source = StampedSource(endpoint.packet_source, lambda packet, cycle: None)
        forward = endpoint.packet_sink.forward

        def watch(source, packet):
            forward(source, packet)
            self.block_sent(packet)

        endpoint.packet_sink.forward = watch

    def add_push(self, flow):
        self.handles += 1
        self.env.initiator("u").add(flow.conn, lay.OP_PUSH, 64, self.handles)

    def block_sent(self, packet):
        h = packet.header
        flow = self.flows.get(h.src_conn)
        if packet.ptype != lay.PT_PUSH or flow is None or h.psn in flow.pushes:
            return
        flow.pushes[h.psn] = packet
        if h.psn > 0 and (h.psn % ACK_BATCH == 0 or h.psn == self.last_psn):
            self.acknowledge(flow, h.psn + 1)

    def acknowledge(self, flow, upto):
        """Report the pushes below upto received, by an ACK that echoes the T1 of upto - 1."""
        model = self.env.model
        loop = self.env.loop
        for psn in range(flow.acked, upto):
            txn = model.initiator_txn("u", flow.conn, flow.pushes[psn].header.rsn)
            txn.deliveries.append(Delivery(loop.cycle, loop.now_ns(), 0, 0, 0, psn))
            txn.answers.append(Answer(lay.RSP_SUCCESS, loop.now_ns()))
            txn.expected = (lay.ST_SUCCESS, 0, txn.length)
        flow.acked = upto
        last = flow.pushes[upto - 1]
        t1 = last.header.t1
        rx_ns = last.offer_ns - (last.offer_ns - t1) % lay.TIME_MOD + self.rtt_ns
        beat = lay.HDR_ACK.pack(ptype=lay.PT_BACK, dst_conn=flow.conn, src_conn=flow.peer_id,
                                rcv_base=upto, ack_base=upto, req_base=0, echo_t1=t1)
        packet = make_packet([beat])
        packet.rx_ns = rx_ns
        wait = max(1, math.ceil((rx_ns - loop.now_ns()) / CYCLE_NS))
        self.env.feed.inject(packet, loop.cycle + wait)


def lateness(env, flows, pace, start_ns, end_ns):
    """Offer time less pacing time of each measured push, how many of them carry a T1 after
    their pacing time, and how many pushes were left out.

    A push is measured when the push before it left in the window from start_ns to end_ns and
    the block had taken it TAKEN_AHEAD_NS before its pacing time.
    """
    late = []
    after_t1 = 0
    skipped = 0
    for flow in flows.values():
        for psn in range(2, len(flow.pushes)):
            before, after = flow.pushes[psn - 1], flow.pushes[psn]
            if not start_ns <= before.offer_ns < end_ns:
                continue
            due = before.offer_ns + pace
            txn = env.model.initiator_txn("u", flow.conn, after.header.rsn)
            if txn.accept_ns > due - TAKEN_AHEAD_NS:
                skipped += 1
                continue
            late.append(after.offer_ns - due)
            shift = (after.header.t1 - due % lay.TIME_MOD + lay.TIME_HALF) % lay.TIME_MOD
            after_t1 += shift - lay.TIME_HALF > 0
    return late, after_t1, skipped


def lateness_line(late):
    within = sum(1 for x in late if x <= PACING_LATE_NS) / max(1, len(late))
    return within, (f"{100 * within:.2f} % within {PACING_LATE_NS} ns, median "
                    f"{percentile(late, 0.5)} ns, p99 {percentile(late, PACING_QUANTILE)} ns late "
                    f"({len(late)} pushes)" if late else "no pushes measured")


async def paced_round(env, peer, conns, pace, pushes, round_index, late):
    """Fill the ITT pool with pushes, pace every connection over one interval, and measure.

    Each connection holds its later pushes behind its first until the test acknowledges that
    one, because its window of 1/16 packet allows one packet in flight before its first rate
    result. The pool is therefore full before pacing starts, and no request is taken while the
    lateness is measured.
    """
    dut = env.dut
    bus = env.regs["u"]
    flows = {}
    for conn in conns:
        peer_id = (conn * 37 + 11) % CFG.conns
        env.model_set_up("u", conn, peer_id, False, "peer")
        env.wire.forget_flow("peer", peer_id)
        await bus.set_up(conn, peer_id, False, cwnd=LOAD_CWND, fabric=LOAD_TARGET,
                         endpoint=LOAD_TARGET)
        flows[conn] = SimpleNamespace(conn=conn, peer_id=peer_id, pushes={}, acked=0)
    peer.flows = flows
    peer.last_psn = pushes - 1

    # Fill the pool, first pushes first
    fill_cycle = env.loop.cycle
    for _ in range(pushes):
        for conn in conns:
            peer.add_push(flows[conn])
    await wait_until(env, lambda: env.initiator("u").idle()
                     and all(0 in f.pushes for f in flows.values()), 40_000,
                     "every push taken and every first push sent")
    cocotb.log.info("round %d: %d pushes taken in %d cycles, %d free ITT entries", round_index,
                    len(conns) * pushes, env.loop.cycle - fill_cycle,
                    await bus.read_ok(reg.ITT_LEVEL))

    # Acknowledge the first pushes evenly over one interval
    # Each first ACK keeps a receive time rtt_ns after its T1 although it arrives long after,
    # so the first RTT sample equals every later one.
    start_cycle = env.loop.cycle
    step = pace / CYCLE_NS / len(conns)
    for index, conn in enumerate(conns):
        while env.loop.cycle - start_cycle < index * step:
            await ClockCycles(dut.clk, 1)
        peer.acknowledge(flows[conn], 1)
    await wait_until(env, lambda: all(1 in f.pushes for f in flows.values()), 20_000,
                     "the first paced push of every connection", step=4)
    start_ns = max(f.pushes[1].offer_ns for f in flows.values()) + WARMUP_INTERVALS * pace

    # Report the figure as it builds up
    interval_cycles = math.ceil(pace / CYCLE_NS)
    periods = 0
    while not all(len(f.pushes) == pushes for f in flows.values()):
        env.model.require(periods <= 2 * pushes, f"round {round_index}: pushes still waiting "
                          f"after {periods * REPORT_INTERVALS} intervals")
        await ClockCycles(dut.clk, REPORT_INTERVALS * interval_cycles)
        periods += 1
        part, _, _ = lateness(env, flows, pace, start_ns, env.loop.now_ns() - pace)
        cocotb.log.info("round %d after %d intervals: %s; so far %s", round_index,
                        periods * REPORT_INTERVALS, lateness_line(part)[1],
                        lateness_line(late + part)[1])
    end_ns = min(f.pushes[pushes - 1].offer_ns for f in flows.values())
    sent = sum(1 for f in flows.values() for p in f.pushes.values()
               if start_ns <= p.offer_ns < end_ns)
    measured, after_t1, skipped = lateness(env, flows, pace, start_ns, end_ns)
    cocotb.log.info("round %d: %.3f pushes per cycle from %d to %d ns, %s; measured pushes built "
                    "after their pacing time (T1 after it) %d, left out because taken less than "
                    "%d ns ahead %d", round_index, sent / (end_ns - start_ns) * CYCLE_NS,
                    start_ns, end_ns, lateness_line(measured)[1], after_t1, TAKEN_AHEAD_NS,
                    skipped)
    late += measured

    # Tear the connections down once their pushes have completed
    await wait_until(env, lambda: not env.model.open_transactions(), 40_000,
                     "the completions of every push", step=100)
    for conn in conns:
        env.model.tearing_down("u", conn)
        await bus.tear_down(conn)
    for conn in conns:
        start_cycle = env.loop.cycle
        while (await bus.read_connection(conn))["state"] != lay.CONN_IDLE:
            env.model.require(env.loop.cycle - start_cycle < 40_000, f"connection {conn} never "
                              "IDLE")
            await ClockCycles(dut.clk, 20)
        env.model.tear_down("u", conn)


async def load_start(dut, seed):
    """Start the block for the load tests; returns the environment, the peer, the interval that
    the ACKs give and the pushes of each connection per round."""
    env = Environment(dut, CFG, seed, pair=False)
    await env.start()
    bus = env.regs["u"]
    for name, value in LOAD_PARAMS.items():
        await bus.write_ok(getattr(reg, name.upper()), value)
    cocotb.log.info("parameters: %s", ", ".join(f"{k} {v}" for k, v in LOAD_PARAMS.items()))
    OfferWatch(env)
    peer = BatchPeer(env, LOAD_RTT_NS)
    env.watchdog_cycles = 200_000

    # Find the interval that the ACKs give
    state = rue_ref.State(LOAD_CWND, LOAD_CWND, 0, 0, LOAD_TARGET, LOAD_TARGET)
    first = rue_ref.update(LOAD_RUE, rue_ref.Event(rue_ref.ACK, 1, 0, LOAD_RTT_NS, 0, state))
    again = rue_ref.update(LOAD_RUE, rue_ref.Event(rue_ref.ACK, ACK_BATCH, 0, LOAD_RTT_NS, 0,
                                                   first.state))
    pace = first.pace
    env.model.require(first.paced and again.pace == pace, f"results {first} and {again} do not "
                      "keep one interval")
    pushes = CFG.pool // LOAD_CONNS
    cocotb.log.info("RTT %d ns, interval %d ns, %d connections offer %.3f pushes per cycle, %d "
                    "pushes each per round", LOAD_RTT_NS, pace, LOAD_CONNS,
                    LOAD_CONNS / pace * CYCLE_NS, pushes)
    return env, peer, pace, pushes


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_pacing_lateness_at_load(dut):
    """Paced pushes at 90 % load leave within 64 ns of their pacing time, none early."""
    seed = 3105
    env, peer, pace, pushes = await load_start(dut, seed)

    # Measure over rounds of new connections
    late = []
    for round_index in range(LOAD_ROUNDS):
        conns = env.rng.sample(range(CFG.conns), LOAD_CONNS)
        await paced_round(env, peer, conns, pace, pushes, round_index, late)
    within, line = lateness_line(late)
    early = [x for x in late if x < -OFFER_SLACK_NS]
    cocotb.log.info("pacing at 90 %% load, seed %d: %s", seed, line)
    cocotb.log.info("lateness, ns: %s", spread(late))
    env.model.require(late, "no push was measured")
    env.model.check(not early, f"{len(early)} pushes offered before their pacing time, the "
                    f"earliest {-min(late)} ns")
    env.model.check(within >= PACING_QUANTILE, f"pacing at 90 % load: {line}, expected at least "
                    f"{100 * PACING_QUANTILE:.0f} % within {PACING_LATE_NS} ns")
    await env.wait_quiet()
    env.model.final_check()
    await env.check_counters("u", clean=True)
    env.model.assert_clean()
    cocotb.log.info("end checks done: %s", env.progress_line())


# T1 of paced pushes at load


def t1_shift(packet, due_ns):
    """T1 of a packet less a pacing time, in serial order."""
    return (packet.header.t1 - due_ns + lay.TIME_HALF) % lay.TIME_MOD - lay.TIME_HALF


def paced_t1_shifts(flows, pace):
    """T1 less pacing time of every paced push after the first paced one, by connection and PSN.

    Push 1 can leave under the set-up window before the first rate result is in, and push 2 is
    then the first paced push, which may leave at once. The pushes from 3 on are checked.
    """
    shifts = []
    for flow in flows.values():
        for psn in range(3, len(flow.pushes)):
            due = flow.pushes[psn - 1].offer_ns + pace
            shifts.append((flow.conn, psn, t1_shift(flow.pushes[psn], due)))
    return shifts


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_paced_t1_at_load(dut):
    """No paced push at 90 % load carries a T1 before its pacing time."""
    seed = 3125
    env, peer, pace, pushes = await load_start(dut, seed)
    late = []
    conns = env.rng.sample(range(CFG.conns), LOAD_CONNS)
    await paced_round(env, peer, conns, pace, pushes, 0, late)
    shifts = paced_t1_shifts(peer.flows, pace)

    # Report the T1 of every paced push against its pacing time
    early = [(conn, psn, shift) for conn, psn, shift in shifts if shift < -OFFER_SLACK_NS]
    cocotb.log.info("T1 less pacing time of %d paced pushes, ns: %s", len(shifts),
                    spread([shift for _, _, shift in shifts]))
    share = 100 * len(early) / max(1, len(shifts))
    cocotb.log.info("%d of %d paced pushes (%.1f %%) carry a T1 before their pacing time, the "
                    "earliest %d ns", len(early), len(shifts), share,
                    -min((shift for _, _, shift in shifts), default=0))
    for conn, psn, shift in early[:8]:
        cocotb.log.info("connection %d, push %d: T1 %d ns before its pacing time", conn, psn,
                        -shift)
    env.model.require(shifts, "no paced push was sent")
    env.model.check(not early, f"{len(early)} of {len(shifts)} paced pushes at 90 % load carry a "
                    f"T1 before their pacing time, the earliest "
                    f"{-min(shift for _, _, shift in early) if early else 0} ns, expected none")
    await env.wait_quiet()
    env.model.final_check()
    await env.check_counters("u", clean=True)
    env.model.assert_clean()
    cocotb.log.info("end checks done: %s", env.progress_line())


# T1 of a paced push after a stalled stream

QUIET_TIMERS = dict(rto_min=LOAD_TIMER_NS, probe_min=LOAD_TIMER_NS,
                    lost_nack_timeout=LOAD_TIMER_NS, reorder_window=LOAD_TIMER_NS)
STALL_CWND = ONE_PACKET // 2
STALL_RTT_NS = 1010
STALL_PUSHES = 5
STALLS_NS = (4140, 4645, 5150, 5655)

# The stall starts this long before the pacing time of the second paced push
STALL_LEAD_NS = 60


async def add_peer(env, conn, peer_id, cwnd, fabric=DEFAULT_TARGET, endpoint=DEFAULT_TARGET):
    """Set up one more unordered connection of u, whose far end the test plays."""
    env.model.set_up("peer", peer_id, conn, False, "u")
    await connect(env, conn, peer_id, False, cwnd=cwnd, fabric=fabric, endpoint=endpoint)
    return ScriptPeer(env, conn, peer_id)


async def ack_taken(env, peer, since, text):
    """Wait until the block has taken an ACK of the peer's connection that arrived after the
    first since; returns its receive time and cycle."""
    def found():
        return [(rx_ns, cycle) for ack, rx_ns, cycle in peer.acks[since:]
                if ack.header.dst_conn == peer.conn]

    await wait_until(env, found, 4000, text, step=1)
    return found()[0]


def since_t1(rx_ns, packet):
    return (rx_ns - packet.header.t1) % lay.TIME_MOD


async def wait_completed(env, conn, text, limit_cycles=40_000):
    await wait_until(env, lambda: not [t for t in env.model.open_transactions()
                                       if t.inst == "u" and t.conn == conn], limit_cycles,
                     text, step=100)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_paced_t1_after_stall(dut):
    """A paced push whose pacing time follows a push held up by a stalled stream carries that
    pacing time as its T1."""
    targets = dict(fabric=LOAD_TARGET, endpoint=LOAD_TARGET)
    env = peer = None
    for index, stall_ns in enumerate(STALLS_NS):
        conn, peer_id = 90 + index, 0x360 + index
        if env is None:
            env, peer = await start(dut, 3121, conn, peer_id, cwnd=STALL_CWND,
                                    params=dict(STILL, **QUIET_TIMERS), **targets)
            OfferWatch(env)
        else:
            peer = await add_peer(env, conn, peer_id, STALL_CWND, **targets)

        # Pace the connection by the ACK of push 0
        since = len(peer.acks)
        peer.on_push = lambda packet, peer=peer: (peer.acknowledge_at(packet, STALL_RTT_NS)
                                                  if packet.header.psn == 0 else None)
        env.initiator("u").add(conn, lay.OP_PUSH, 64, conn << 8)
        rx_ns, _ = await ack_taken(env, peer, since, f"the ACK of push 0 of connection {conn}")
        result = first_result(peer.pushes[0], rx_ns, STALL_CWND)
        env.model.require(result.paced and result.pace, f"connection {conn}: the first result "
                          "does not pace the connection")

        # Queue the later pushes once the rate result is in, so push 1 is the first paced push
        await ClockCycles(env.dut.clk, ACK_DECISION_CYCLES)
        for number in range(1, STALL_PUSHES):
            env.initiator("u").add(conn, lay.OP_PUSH, 64, (conn << 8) + number)
        await wait_until(env, lambda: 1 in peer.pushes, 4000, "the first paced push", step=1)
        pace = result.pace
        due = peer.pushes[1].offer_ns + pace
        cocotb.log.info("connection %d: ACK received %d ns after the T1 of push 0, interval %d ns, "
                        "push 1 offered %d ns after the ACK", conn,
                        since_t1(rx_ns, peer.pushes[0]), pace, peer.pushes[1].offer_ns - rx_ns)

        # Stall the stream over the pacing time of push 2
        stall_start = due - STALL_LEAD_NS
        stall_end = stall_start + stall_ns
        await wait_ns(env, stall_start)
        hold_transmit(env, True)
        await wait_ns(env, stall_end)
        hold_transmit(env, False)
        await wait_until(env, lambda: len(peer.pushes) == STALL_PUSHES, 20_000,
                         f"the pushes of connection {conn}")

        # Check each paced push against its pacing time
        for psn in range(2, STALL_PUSHES):
            packet = peer.pushes[psn]
            due = peer.pushes[psn - 1].offer_ns + pace
            late = packet.offer_ns - due
            shift = t1_shift(packet, due)
            cocotb.log.info("connection %d, stall %d ns, push %d: offered %d ns after its pacing "
                            "time, T1 %d ns from it", conn, stall_ns, psn, late, shift)
            env.model.check(late >= -OFFER_SLACK_NS, f"connection {conn}, stall {stall_ns} ns: "
                            f"push {psn} offered {-late} ns before its pacing time")
            env.model.check(stall_start <= due <= stall_end or late <= PACING_LATE_NS,
                            f"connection {conn}, stall {stall_ns} ns: push {psn} offered {late} "
                            f"ns after its pacing time, {due - stall_end} ns after the stall, "
                            f"expected within {PACING_LATE_NS} ns")
            env.model.check(shift >= -OFFER_SLACK_NS, f"connection {conn}, stall {stall_ns} ns: "
                            f"push {psn} carries a T1 {-shift} ns before its pacing time, one "
                            f"interval of {pace} ns after push {psn - 1} was offered")

        # Acknowledge every push
        last = peer.pushes[STALL_PUSHES - 1]
        peer.acknowledge(STALL_PUSHES, last.header.t1)
        await wait_completed(env, conn, f"the completions of connection {conn}")
    await finish(env, peer)


# Loss recovery and set-up behind a long stall

RACK_TIMERS = dict(rto_min=LOAD_TIMER_NS, probe_min=LOAD_TIMER_NS, lost_nack_timeout=LOAD_TIMER_NS)
LONG_STALL_NS = 8000
LONG_STALL_PUSHES = 8

# Time after the last ACK in which a late resend would still show
RESEND_WATCH_NS = 10_000

SETUP_RTT_NS = 5000
SETUP_PUSHES = 5

# Time after the pacing time of push 4 of the old connection by which it has surely been decided
DECIDED_NS = 500


def resends_of(env, conn):
    """Push copies after the first of each PSN, as (PSN, offer time)."""
    seen = set()
    again = []
    for packet in sent_of(env, lay.PT_PUSH, conn):
        psn = packet.header.psn
        if psn in seen:
            again.append((psn, packet.offer_ns))
        seen.add(psn)
    return again


async def paced_by_first_ack(env, peer, conn, count):
    """Send push 0, pace the connection by its ACK and queue the rest once the result is in.

    Returns the interval and the pacing time of push 2."""
    env.initiator("u").add(conn, lay.OP_PUSH, 64, conn << 8)
    rx_ns, _ = await ack_taken(env, peer, 0, f"the ACK of push 0 of connection {conn}")
    result = first_result(peer.pushes[0], rx_ns, STALL_CWND)
    env.model.require(result.paced and result.pace, f"connection {conn}: the first result "
                      "does not pace the connection")
    await ClockCycles(env.dut.clk, ACK_DECISION_CYCLES)
    for number in range(1, count):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, (conn << 8) + number)
    await wait_until(env, lambda: 1 in peer.pushes, 4000, "the first paced push", step=1)
    cocotb.log.info("connection %d: ACK received %d ns after the T1 of push 0, interval %d ns, "
                    "push 1 offered %d ns after the ACK", conn, since_t1(rx_ns, peer.pushes[0]),
                    result.pace, peer.pushes[1].offer_ns - rx_ns)
    return result.pace, peer.pushes[1].offer_ns + result.pace


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_paced_no_resend_after_long_stall(dut):
    """Paced pushes that the peer acknowledges in order are never resent after a stall of the
    stream much longer than the interval and the reorder window."""
    conn, peer_id = 96, 0x370
    targets = dict(fabric=LOAD_TARGET, endpoint=LOAD_TARGET)
    env, peer = await start(dut, 3151, conn, peer_id, cwnd=STALL_CWND,
                            params=dict(STILL, **RACK_TIMERS), **targets)
    OfferWatch(env)
    reorder_ns = await env.regs["u"].read_ok(reg.REORDER_WINDOW)
    cocotb.log.info("reorder window %d ns", reorder_ns)

    # Acknowledge every first copy one RTT after its T1
    peer.on_push = lambda packet: peer.acknowledge_at(packet, STALL_RTT_NS)
    pace, due = await paced_by_first_ack(env, peer, conn, LONG_STALL_PUSHES)

    # Stall the stream over the pacing time of push 2
    stall_start = due - STALL_LEAD_NS
    await wait_ns(env, stall_start)
    hold_transmit(env, True)
    await wait_ns(env, stall_start + LONG_STALL_NS)
    hold_transmit(env, False)
    await wait_until(env, lambda: len(peer.pushes) == LONG_STALL_PUSHES, 40_000,
                     f"the pushes of connection {conn}")
    await wait_completed(env, conn, f"the completions of connection {conn}")
    await wait_ns(env, env.loop.now_ns() + RESEND_WATCH_NS)

    # Check that no push was sent twice
    for psn in range(LONG_STALL_PUSHES):
        packet = peer.pushes[psn]
        cocotb.log.info("push %d: T1 %d, offered at %d ns", psn, packet.header.t1, packet.offer_ns)
    again = resends_of(env, conn)
    for psn, offer_ns in again:
        first = peer.pushes[psn]
        cocotb.log.info("push %d sent again at %d ns, %d ns after its first copy", psn, offer_ns,
                        offer_ns - first.offer_ns)
    env.model.check(not again, f"stall of {LONG_STALL_NS} ns, interval {pace} ns, reorder window "
                    f"{reorder_ns} ns: pushes resent (PSN, offer ns) {again}, although every ACK "
                    "reports all earlier pushes received")
    await finish(env, peer)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_pacing_setup_behind_old_release(dut):
    """After a teardown and set-up, the first push of the new connection leaves at once, not
    behind a push of the old connection that waits for its pacing time."""
    conn, peer_id = 97, 0x380
    targets = dict(fabric=LOAD_TARGET, endpoint=LOAD_TARGET)
    env, peer = await start(dut, 3152, conn, peer_id, cwnd=STALL_CWND,
                            params=dict(STILL, **QUIET_TIMERS), **targets)
    OfferWatch(env)
    peer.on_push = lambda packet: (peer.acknowledge_at(packet, SETUP_RTT_NS)
                                   if packet.header.psn == 0 else None)
    pace, due = await paced_by_first_ack(env, peer, conn, SETUP_PUSHES)

    # Hold the stream from before the pacing time of push 2 until push 4 is decided
    stall_start = due - STALL_LEAD_NS
    stall_end = due + 2 * pace + DECIDED_NS
    await wait_ns(env, stall_start)
    hold_transmit(env, True)
    await wait_ns(env, stall_end)
    hold_transmit(env, False)
    await wait_until(env, lambda: 3 in peer.pushes, 4000, "push 3 after the stall", step=1)
    old_due = peer.pushes[3].offer_ns + pace
    cocotb.log.info("push 2 offered at %d ns, push 3 at %d ns, push 4 due at %d ns",
                    peer.pushes[2].offer_ns, peer.pushes[3].offer_ns, old_due)

    # Keep any push of the old connection sent after the set-up out of the new one's checks
    stale = []
    check_push = env.wire.check_push

    def check_new_push(inst, c, packet, where, now_ns):
        if inst == "u" and packet.header.src_conn == conn and packet.header.psn:
            stale.append((packet.header.psn, now_ns))
            return
        check_push(inst, c, packet, where, now_ns)

    # Tear down and set up again at once
    torn_ns = env.loop.now_ns()
    await tear_down_to_idle(env, conn)
    peer.restart()
    peer.on_push = lambda packet: (peer.acknowledge_at(packet, SETUP_RTT_NS)
                                   if packet.header.psn == 0 else None)
    await connect(env, conn, peer_id, False, cwnd=STALL_CWND, **targets)
    env.wire.check_push = check_new_push
    setup_ns = env.loop.now_ns()
    cocotb.log.info("connection %d set up again %d ns after the teardown began, %d ns before the "
                    "old push 4 was due", conn, setup_ns - torn_ns, old_due - setup_ns)
    env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xE000)
    await wait_until(env, lambda: env.initiator("u").idle(), 2000, "the new push taken")
    taken = env.model.initiator_txn("u", conn, 0).accept_ns
    await wait_until(env, lambda: 0 in peer.pushes, 40_000, "the first push of the new set-up")
    first = peer.pushes[0]
    cocotb.log.info("first push of the new set-up offered %d ns after it was taken, %d ns from "
                    "the old pacing time of push 4", first.offer_ns - taken,
                    first.offer_ns - old_due)
    env.model.check(first.offer_ns - taken <= SETUP_SEND_NS, f"the first push of the new set-up "
                    f"left {first.offer_ns - taken} ns after it was taken, "
                    f"{first.offer_ns - old_due} ns after the old push 4 was due, expected within "
                    f"{SETUP_SEND_NS} ns")

    # Check that no push of the old connection followed the set-up
    await wait_ns(env, max(old_due, first.offer_ns) + NEAR_OLD_DUE_NS)
    stale = [(psn, now_ns - setup_ns) for psn, now_ns in stale]
    cocotb.log.info("old pushes sent after the set-up (PSN, ns after it): %s", stale)
    env.model.check(not stale, f"old pushes sent after the new set-up (PSN, ns after it) {stale}")
    env.wire.check_push = check_push
    await finish(env, peer)


# Release order after a result clears pacing

ORDER_CWND = ONE_PACKET // 64
ORDER_INCREASE = 65_535
ORDER_PARAMS = dict(rue_cwnd_min=ORDER_CWND, rue_increase=32_768 << 16 | ORDER_INCREASE,
                    rue_gain=0, **QUIET_TIMERS)
ORDER_RUE = rue_ref.Params(cwnd_min=ORDER_CWND, additive_increase=ORDER_INCREASE, fabric_gain=0,
                           endpoint_gain=0)
ORDER_TARGETS = dict(fabric=LOAD_TARGET, endpoint=LOAD_TARGET)
PULL_LENGTH = 512


def order_result(packet, rx_ns, acked, state=None):
    """The rate result of an ACK that echoes a packet's T1, from the rate-update rules."""
    if state is None:
        state = rue_ref.State(ORDER_CWND, ORDER_CWND, 0, 0, LOAD_TARGET, LOAD_TARGET)
    event = rue_ref.Event(rue_ref.ACK, acked, packet.header.t1, rx_ns % lay.TIME_MOD, 0, state)
    return rue_ref.update(ORDER_RUE, event)


def first_copies(env, conn, since):
    """First copies of the pushes and pull requests of a connection since a point, in the order
    they went on the stream."""
    seen = set()
    packets = []
    for packet in env.transmitted["u"][since:]:
        h = packet.header
        if packet.ptype not in (lay.PT_PUSH, lay.PT_PULL_REQ) or h.src_conn != conn:
            continue
        if (packet.ptype, h.psn) not in seen:
            seen.add((packet.ptype, h.psn))
            packets.append(packet)
    return packets


async def release_after_clear(env, peer, rtt_ns, ops, clear_cycles):
    """Pace a connection by a BACK that reports nothing, queue requests behind its first paced
    push, then clear pacing by a BACK of both pushes. Returns the old pacing time and the first
    copies of the queued requests in the order they left."""
    conn = peer.conn
    initiator = env.initiator("u")

    # Send push 0 and pace the connection by a BACK with unchanged bases
    since = len(peer.acks)
    initiator.add(conn, lay.OP_PUSH, 64, conn << 8)
    await wait_until(env, lambda: 0 in peer.pushes, 4000, f"push 0 of connection {conn}", step=1)
    lead = peer.pushes[0]
    peer.acknowledge_at(lead, rtt_ns, upto=0)
    rx_ns, _ = await ack_taken(env, peer, since, f"the first BACK of connection {conn}")
    paced = order_result(lead, rx_ns, 0)
    env.model.require(paced.paced and paced.pace, f"connection {conn}: the first BACK does not "
                      "pace the connection")
    await ClockCycles(env.dut.clk, ACK_DECISION_CYCLES)

    # Send push 1 as the first paced packet
    initiator.add(conn, lay.OP_PUSH, 64, (conn << 8) + 1)
    await wait_until(env, lambda: 1 in peer.pushes, 4000, f"push 1 of connection {conn}", step=1)
    first = peer.pushes[1]
    old_due = first.offer_ns + paced.pace
    cocotb.log.info("connection %d: BACK received %d ns after the T1 of push 0, interval %d ns, "
                    "push 1 offered %d ns after the BACK", conn, since_t1(rx_ns, lead), paced.pace,
                    first.offer_ns - rx_ns)

    # Queue the other requests behind push 1
    since_tx = len(env.transmitted["u"])
    for index, op in enumerate(ops):
        initiator.add(conn, op, 64 if op == lay.OP_PUSH else PULL_LENGTH, (conn << 8) + 2 + index)
    await ClockCycles(env.dut.clk, clear_cycles)

    # Report both pushes received and acknowledged, which clears pacing
    since = len(peer.acks)
    peer.acknowledge(2, first.header.t1)
    rx_ns, _ = await ack_taken(env, peer, since, f"the second BACK of connection {conn}")
    cleared = order_result(first, rx_ns, 2, paced.state)
    env.model.require(not cleared.paced, f"connection {conn}: the second BACK keeps the "
                      "connection paced")
    env.model.require(rx_ns < old_due, f"connection {conn}: the second BACK was received "
                      f"{rx_ns - old_due} ns after the old pacing time")
    cocotb.log.info("connection %d: BACK of both pushes received %d ns before the old pacing "
                    "time, window %d/65536 packets", conn, old_due - rx_ns, cleared.cwnd)

    # Wait for every queued request to leave
    await wait_until(env, lambda: len(first_copies(env, conn, since_tx)) == len(ops), 40_000,
                     f"the queued requests of connection {conn}")
    return old_due, first_copies(env, conn, since_tx)


def check_release(env, conn, old_due, packets):
    """Check that each window left in RSN order and nothing before the old pacing time."""
    for packet in packets:
        h = packet.header
        cocotb.log.info("connection %d: %s PSN %d RSN %d offered %d ns from the old pacing time, "
                        "T1 %d ns from it", conn, lay.PACKET_NAMES[packet.ptype], h.psn, h.rsn,
                        packet.offer_ns - old_due, t1_shift(packet, old_due))
    for ptype in (lay.PT_PUSH, lay.PT_PULL_REQ):
        rsns = [p.header.rsn for p in packets if p.ptype == ptype]
        env.model.check(rsns == sorted(rsns), f"connection {conn}: {lay.PACKET_NAMES[ptype]} "
                        f"RSNs in the order they left {rsns}, expected RSN order")
    early = [(lay.PACKET_NAMES[p.ptype], p.header.rsn, old_due - p.offer_ns) for p in packets
             if p.offer_ns < old_due - OFFER_SLACK_NS]
    env.model.check(not early, f"connection {conn}: (type, RSN, ns) left before the old pacing "
                    f"time {early}")


async def complete_requests(env, peer):
    """Acknowledge every push and pull request of a connection and send the pull data."""
    conn = peer.conn
    requests = [p for p in first_copies(env, conn, 0) if p.ptype == lay.PT_PULL_REQ]
    last = peer.pushes[max(peer.pushes)]
    peer.req_base = len(requests)
    peer.acknowledge(len(peer.pushes), last.header.t1)
    for request in requests:
        h = request.header
        pull = env.model.initiator_txn("u", conn, h.rsn)
        pull.deliveries.append(Delivery(env.loop.cycle, env.loop.now_ns(), 0, 0, 0, h.psn))
        pull.expected = (lay.ST_SUCCESS, 0, PULL_LENGTH)
        env.feed.inject(peer.header(lay.PT_PULL_DATA, psn=peer.tx_data_psn, rsn=h.rsn,
                                    itt_idx=h.itt_idx, length=PULL_LENGTH,
                                    handle=env.rng.getrandbits(48)))
        peer.tx_data_psn += 1
    await wait_completed(env, conn, f"the completions of connection {conn}")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_paced_release_order_after_result(dut):
    """Requests queued behind a paced push leave each window in RSN order, and none before the
    old pacing time, after a result clears pacing."""
    env = peer = None
    for index, count in enumerate((6, 9, 12)):
        conn, peer_id = 80 + index, 0x320 + index
        if env is None:
            env, peer = await start(dut, 3120, conn, peer_id, cwnd=ORDER_CWND, params=ORDER_PARAMS,
                                    **ORDER_TARGETS)
            OfferWatch(env)
        else:
            peer = await add_peer(env, conn, peer_id, ORDER_CWND, **ORDER_TARGETS)
        ops = [lay.OP_PUSH, lay.OP_PULL, lay.OP_PULL] * (count // 3)
        old_due, packets = await release_after_clear(env, peer, 200, ops, 200)
        check_release(env, conn, old_due, packets)
        await complete_requests(env, peer)
    await finish(env, peer)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_paced_release_order_random(dut):
    """Eight connections, each paced by one BACK and cleared by the next with random requests
    queued, send each window in RSN order and nothing before the old pacing time."""
    seed = 3122
    conns = [(100 + index, 0x3A0 + index) for index in range(8)]
    env, peer = await start(dut, seed, conns[0][0], conns[0][1], cwnd=ORDER_CWND,
                            params=ORDER_PARAMS, **ORDER_TARGETS)
    OfferWatch(env)
    peers = {conns[0][0]: peer}
    for conn, peer_id in conns[1:]:
        peers[conn] = await add_peer(env, conn, peer_id, ORDER_CWND, **ORDER_TARGETS)

    # Draw each connection's round trip, requests, wait before clearing and start
    rng = random.Random(seed)
    plans = {}
    for conn, _ in conns:
        ops = [rng.choice((lay.OP_PUSH, lay.OP_PULL)) for _ in range(rng.randint(6, 12))]
        plans[conn] = SimpleNamespace(rtt_ns=rng.randint(100, 400), ops=ops,
                                      clear_cycles=rng.randint(40, 1500),
                                      start_cycles=rng.randint(0, 2000))
        cocotb.log.info("connection %d: RTT %d ns, requests %s, cleared after %d cycles, start "
                        "after %d cycles", conn, plans[conn].rtt_ns,
                        "".join("P" if op == lay.OP_PUSH else "r" for op in ops),
                        plans[conn].clear_cycles, plans[conn].start_cycles)

    # Run every connection at once
    outcomes = {}

    async def run(conn):
        plan = plans[conn]
        await ClockCycles(env.dut.clk, plan.start_cycles)
        outcomes[conn] = await release_after_clear(env, peers[conn], plan.rtt_ns, plan.ops,
                                                   plan.clear_cycles)

    tasks = [cocotb.start_soon(run(conn)) for conn, _ in conns]
    for task in tasks:
        await task
    for conn, _ in conns:
        check_release(env, conn, *outcomes[conn])
    for conn, _ in conns:
        await complete_requests(env, peers[conn])
    await finish(env, peer)


# Pacing of a third set-up within one horizon

THIRD_CWND = ONE_PACKET // 64
THIRD_RTTS_NS = (312, 312, 50)
THIRD_PARAMS = dict(STILL, rue_cwnd_min=THIRD_CWND, **QUIET_TIMERS)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_pacing_third_setup_on_time(dut):
    """A connection set up a third time within one calendar horizon, each set-up paced, sends its
    second paced push at its pacing time."""
    conn, peer_id = 110, 0x3C0
    env, peer = await start(dut, 3123, conn, peer_id, cwnd=THIRD_CWND, params=THIRD_PARAMS,
                            **ORDER_TARGETS)
    OfferWatch(env)
    first_setup_ns = env.loop.now_ns()
    setup_ns = first_setup_ns
    old_dues = []
    for index, rtt_ns in enumerate(THIRD_RTTS_NS):
        if index:
            await ClockCycles(env.dut.clk, 200)
            await tear_down_to_idle(env, conn)
            peer.restart()
            await connect(env, conn, peer_id, False, cwnd=THIRD_CWND, **ORDER_TARGETS)
            setup_ns = env.loop.now_ns()

        # Pace the connection by the ACK of push 0, then queue pushes 1 and 2
        since = len(peer.acks)
        peer.on_push = lambda packet, rtt_ns=rtt_ns: (peer.acknowledge_at(packet, rtt_ns)
                                                      if packet.header.psn == 0 else None)
        env.initiator("u").add(conn, lay.OP_PUSH, 64, index << 8)
        rx_ns, _ = await ack_taken(env, peer, since, f"the ACK of set-up {index + 1}")
        result = first_result(peer.pushes[0], rx_ns, THIRD_CWND)
        env.model.require(result.paced and result.pace, f"set-up {index + 1}: the first result "
                          "does not pace the connection")
        await ClockCycles(env.dut.clk, ACK_DECISION_CYCLES)
        for number in range(1, 3):
            env.initiator("u").add(conn, lay.OP_PUSH, 64, (index << 8) + number)
        await wait_until(env, lambda: 1 in peer.pushes, 4000, "the first paced push", step=1)
        due = peer.pushes[1].offer_ns + result.pace
        cocotb.log.info("set-up %d at %d ns from the first: ACK received %d ns after the T1 of "
                        "push 0, interval %d ns, push 1 offered %d ns after the ACK, pacing time "
                        "of push 2 %d ns from the first set-up", index + 1,
                        setup_ns - first_setup_ns, since_t1(rx_ns, peer.pushes[0]), result.pace,
                        peer.pushes[1].offer_ns - rx_ns, due - first_setup_ns)
        if index < 2:
            old_dues.append(due)
    env.model.require(setup_ns - first_setup_ns < HORIZON_NS, f"third set-up "
                      f"{setup_ns - first_setup_ns} ns after the first, expected one within the "
                      "calendar's horizon")

    # Check push 2 of the third set-up against its pacing time
    await wait_until(env, lambda: 2 in peer.pushes, 40_000, "push 2 of the third set-up")
    packet = peer.pushes[2]
    late = packet.offer_ns - due
    cocotb.log.info("third set-up: push 2 offered %d ns after its pacing time, %s ns from the "
                    "old pacing times", late, [packet.offer_ns - old for old in old_dues])
    env.model.check(late >= -OFFER_SLACK_NS, f"push 2 of the third set-up left {-late} ns before "
                    "its pacing time")
    env.model.check(late <= PACING_LATE_NS, f"push 2 of the third set-up left {late} ns after its "
                    f"pacing time, {[packet.offer_ns - old for old in old_dues]} ns from the "
                    f"pacing times of the earlier set-ups, expected within {PACING_LATE_NS} ns")
    peer.acknowledge(3, packet.header.t1)
    await finish(env, peer)


# Pytest entries, one build of the single instance for this module

# Known issues: these fail on the design as it stands
KNOWN_ISSUES = {
    "test_paced_no_resend_after_long_stall": "after a stall of 8,000 ns over the pacing time of "
        "push 2 (interval 2,024 ns, reorder window 4,000 ns), push 5 is sent again 5,782 ns "
        "after its first copy, although every ACK reports all earlier pushes received",
    "test_pacing_setup_behind_old_release": "the old push 4, waiting in the release buffer "
        "for its pacing time when the connection is torn down, is sent 9,705 ns after the new "
        "set-up, after the first push of the new set-up",
}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


TESTS = [known(name) for name in [
    "test_ack_built_at_offer",
    "test_nack_slot_replaced",
    "test_pacing_time_from_offer",
    "test_pacing_new_incarnation",
    "test_pacing_window_lifted",
    "test_pacing_setup_in_horizon",
    "test_pacing_setup_paced_again",
    "test_pacing_setup_twice_in_horizon",
    "test_pacing_setup_others_kept",
    "test_pacing_setup_outside_calendar",
    "test_pacing_setup_at_old_slot",
    "test_pacing_setup_paced_longer",
    "test_pacing_setup_burst",
    "test_pacing_lateness_at_load",
    "test_paced_t1_at_load",
    "test_paced_t1_after_stall",
    "test_paced_no_resend_after_long_stall",
    "test_pacing_setup_behind_old_release",
    "test_paced_release_order_after_result",
    "test_paced_release_order_random",
    "test_pacing_third_setup_on_time",
]]


@pytest.mark.parametrize("testcase", TESTS)
def test_acks_pacing(testcase):
    run_harness("test_acks_pacing", "tb_single", "top_acks_pacing", testcase, 256)
