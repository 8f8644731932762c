"""Top-level races of loss recovery, RNR and teardown"""

import random
import sys
import warnings
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402

from env.environment import Environment  # noqa: E402
from env.harness import known_issue, run_harness  # noqa: E402
from env.network import Impairments  # noqa: E402
from test_review import HOLD, RxWatch, Shaper, UlpHold, status_of, txns_of  # noqa: E402
from test_targets import FastPeer, connect_peer_flows  # noqa: E402
from test_top import CFG, connection_pairs, peer_of, queue_random  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

ONE_PACKET = 1 << 16
FIXED_DELAY = Impairments(delay_ns=(100, 100))
DECISION_CYCLES = 40

# Cycles an ACK or NACK may take from the receive port to a freed descriptor
FREE_MARGIN = 100


class TxWatch:
    """Records the cycle in which each instance puts each packet on its transmit stream."""

    def __init__(self, env):
        self.env = env
        self.sent = []
        for name, endpoint in env.endpoints.items():
            sink = endpoint.packet_sink
            sink.forward = self.wrap(name, sink.forward)

    def wrap(self, name, forward):
        def record(source, packet):
            self.sent.append((name, packet, self.env.loop.cycle))
            forward(source, packet)

        return record

    def find(self, name, ptype, conn, psn=None):
        return [(p, cycle) for n, p, cycle in self.sent if n == name and p.ptype == ptype
                and p.header.src_conn == conn and (psn is None or p.header.psn == psn)]


class Paths:
    """Network treatment by rule, the first rule with an answer wins.

    A rule returns None to pass, an empty list to drop or a list of delays in ns.
    """

    def __init__(self, env):
        self.rules = []
        env.feed.shape = self.shape

    def shape(self, source, packet):
        for rule in self.rules:
            verdict = rule(source, packet)
            if verdict is not None:
                return verdict
        return None


async def start(dut, seed, impairments=FIXED_DELAY):
    env = Environment(dut, CFG, seed, pair=True, impairments=impairments)
    await env.start()
    return env


async def set_params(env, **params):
    for name in env.names:
        for key, value in params.items():
            await env.regs[name].write_ok(getattr(reg, key.upper()), value)
    cocotb.log.info("parameters on both instances: %s",
                    ", ".join(f"{k} {v}" for k, v in params.items()))


async def wait_until(env, condition, limit_cycles, text, step=10):
    start_cycle = env.loop.cycle
    while not condition():
        if env.loop.cycle - start_cycle > limit_cycles:
            env.model.fail(f"{text} not seen within {limit_cycles} cycles")
        await ClockCycles(env.dut.clk, step)


async def wait_cycle(env, cycle):
    while env.loop.cycle < cycle:
        await ClockCycles(env.dut.clk, 1)


async def tear_down_pair(env, a_conn, b_conn):
    """Tear down both ends and wait for IDLE, polling only the state."""
    env.model.tearing_down("a", a_conn)
    env.model.tearing_down("b", b_conn)
    first = cocotb.start_soon(env.regs["a"].tear_down(a_conn))
    second = cocotb.start_soon(env.regs["b"].tear_down(b_conn))
    await first
    await second
    for name, conn in (("a", a_conn), ("b", b_conn)):
        bus = env.regs[name]
        start_cycle = env.loop.cycle
        while True:
            await bus.command(reg.OPCODE_READ, conn)
            if await bus.read_ok(reg.RES_CTL) & 3 == lay.CONN_IDLE:
                break
            env.model.require(env.loop.cycle - start_cycle < 100_000, f"{name}:{conn} never IDLE")
            await ClockCycles(env.dut.clk, 20)
        env.model.tear_down(name, conn)


def acks_covering(watch, inst, src_conn, psn):
    """Cycles in which inst took an ACK that reports data psn received."""
    cycles = []
    for packet, _, cycle in watch.find(inst, lay.PT_BACK, src_conn) + watch.find(inst, lay.PT_EACK,
                                                                                  src_conn):
        if lay.seq_before(psn, packet.header.rcv_base):
            cycles.append(cycle)
    return sorted(cycles)


def retry_policy(plan, delay_us=1):
    """Answer each request RNR as often as plan[(conn, rsn)] says, then with success."""

    def decide(txn, dlv):
        rnr_answers = sum(1 for answer in txn.answers if answer.kind == lay.RSP_RNR)
        times, delay = plan.get((dlv.conn, dlv.rsn), (0, delay_us))
        if rnr_answers < times:
            return lay.RSP_RNR, delay, 0, 0, 0
        if dlv.op == lay.OP_PULL:
            return lay.RSP_SUCCESS, 0, 0, 0x5A5A5A, dlv.length
        return lay.RSP_SUCCESS, 0, 0, 0, 0

    return decide


def resync_watch(env, conn, code=lay.PT_PULL_REQ):
    """A rule that lists the RSNs of the requests that A resyncs on a connection."""
    resynced = []

    def rule(source, packet):
        h = packet.header
        if source == "a" and packet.ptype == lay.PT_RESYNC and h.src_conn == conn and h.code == code:
            if h.rsn not in resynced:
                resynced.append(h.rsn)
                cocotb.log.info("A resyncs request psn %d rsn %d of connection %d at cycle %d",
                                h.psn, h.rsn, conn, env.loop.cycle)
        return None

    return rule, resynced


# Case 1: a lost packet reported received before its resend


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_ack_reports_lost_packet_before_resend(dut):
    """The late first copy of a PSN is reported received around the time RACK finds it lost."""
    seed = 5101
    env = await start(dut, seed)
    rng = random.Random(seed)
    sweep, fine = 60, 16
    pairs = connection_pairs(sweep + fine + 1, False)
    await env.connect_many(pairs)
    reorder_ns = 2000
    await set_params(env, reorder_window=reorder_ns, rto_min=40000, probe_min=40000)
    env.target("b").latency = (4, 4)
    tx = TxWatch(env)
    rx = RxWatch(env)
    paths = Paths(env)
    late = {}

    def late_first_copy(source, packet):
        h = packet.header
        if (source == "a" and packet.ptype == lay.PT_PUSH and h.psn == 0 and h.src_conn in late
                and len(tx.find("a", lay.PT_PUSH, h.src_conn, 0)) == 1):
            return [late[h.src_conn]]
        return None

    paths.rules.append(late_first_copy)

    def queue(a_conn):
        for _ in range(4):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 256, rng.getrandbits(48))

    # Measure when RACK resends on a connection whose first copy comes far too late
    probe_conn = pairs[0][0]
    late[probe_conn] = 8000
    queue(probe_conn)
    await env.wait_traffic_done()
    await env.wait_quiet()
    copies = tx.find("a", lay.PT_PUSH, probe_conn, 0)
    env.model.require(len(copies) >= 2, f"calibration: psn 0 of {probe_conn} was never resent")
    resend_ns = copies[1][0].sent_ns - copies[0][0].sent_ns
    cocotb.log.info("calibration: psn 0 resent %d ns after its first copy (reorder window %d ns)",
                    resend_ns, reorder_ns)

    # Sweep the lateness of the first copy across the resend time, in batches of ten
    classes = {"not resent": [], "resent before the ACK": [], "resent after the ACK": []}
    for batch in range(sweep // 10):
        for index in range(batch * 10, batch * 10 + 10):
            a_conn = pairs[index + 1][0]
            late[a_conn] = resend_ns - 500 + 10 * index
            queue(a_conn)
        await env.wait_traffic_done()
        await env.wait_quiet()
        cocotb.log.info("batch %d of %d done at cycle %d", batch + 1, sweep // 10, env.loop.cycle)

    # Sweep again in steps of one cycle from the last lateness that saw no resend
    def resent(a_conn):
        return len(tx.find("a", lay.PT_PUSH, a_conn, 0)) > 1

    quiet = [late[pairs[index + 1][0]] for index in range(sweep) if not resent(pairs[index + 1][0])]
    edge = max(quiet) if quiet else resend_ns - 500
    for index in range(sweep, sweep + fine):
        a_conn = pairs[index + 1][0]
        late[a_conn] = edge - 10 + 2.5 * (index - sweep)
        queue(a_conn)
    await env.wait_traffic_done()
    await env.wait_quiet()
    cocotb.log.info("fine batch from %d ns done at cycle %d", edge - 10, env.loop.cycle)
    for index in range(sweep + fine):
        a_conn, b_conn, _ = pairs[index + 1]
        copies = [cycle for _, cycle in tx.find("a", lay.PT_PUSH, a_conn, 0)]
        acks = acks_covering(rx, "a", b_conn, 0)
        env.model.check(acks, f"a:{a_conn}: no ACK reported psn 0 received")
        if not acks:
            continue
        if len(copies) == 1:
            kind = "not resent"
        elif copies[1] < acks[0]:
            kind = "resent before the ACK"
        else:
            kind = "resent after the ACK"
        classes[kind].append((a_conn, late[a_conn], copies[1] - acks[0] if len(copies) > 1 else None))
    for kind, cases in classes.items():
        cocotb.log.info("%s: %d connections (connection, lateness ns, resend minus ACK cycles) %s",
                        kind, len(cases), cases)
    for txn in env.model.transactions:
        env.model.check(len(txn.deliveries) == 1, f"{txn.name()}: delivered {len(txn.deliveries)} "
                        "times")
    env.model.check(classes["not resent"] and classes["resent before the ACK"],
                    "the sweep did not span the resend time")
    await env.finish(clean=False)


# Case 2: a retransmission owed by a connection waiting for a descriptor


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_retransmit_while_waiting_for_descriptor(dut):
    """A connection parked on the descriptor wait list resends its lost packet with the pool empty."""
    seed = 5201
    env = await start(dut, seed, Impairments())
    rng = random.Random(seed)
    pairs = connection_pairs(17, False)
    x_a, x_b, _ = pairs[16]
    push_pairs, pull_pairs = pairs[:8], pairs[8:16]
    await env.connect_many(pairs)
    rto_ns = 60_000
    await set_params(env, rto_min=rto_ns, probe_min=rto_ns, retx_limit=15)
    env.watchdog_cycles = 200_000
    tx = TxWatch(env)
    shaper = Shaper(env)
    gate = {"closed": True}
    shaper.rules.append(lambda source, packet: HOLD if (
        gate["closed"] and source == "b" and packet.is_ack() and packet.header.src_conn != x_b)
        else None)
    paths = Paths(env)
    paths.rules.append(lambda source, packet: [] if (
        source == "a" and packet.ptype == lay.PT_PUSH and packet.header.src_conn == x_a
        and packet.header.psn == 0 and len(tx.find("a", lay.PT_PUSH, x_a, 0)) == 1) else None)

    # Lose the first push of the connection, then fill A's descriptors from the others
    env.initiator("a").add(x_a, lay.OP_PUSH, 256, rng.getrandbits(48))
    await wait_until(env, lambda: tx.find("a", lay.PT_PUSH, x_a, 0), 10_000, "psn 0 of A")
    first_cycle = tx.find("a", lay.PT_PUSH, x_a, 0)[0][1]
    per_conn = CFG.pool // 16
    for a_conn, _, _ in push_pairs:
        for _ in range(per_conn):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 64, rng.getrandbits(48))
    for _, b_conn, _ in pull_pairs:
        for _ in range(per_conn):
            env.initiator("b").add(b_conn, lay.OP_PULL, 64, rng.getrandbits(48))
    while await env.regs["a"].read_ok(reg.DESC_LEVEL) != 0:
        env.model.require(env.loop.cycle - first_cycle < 40_000, "A's descriptor pool never ran out")
        await ClockCycles(dut.clk, 200)
    empty_cycle = env.loop.cycle
    cocotb.log.info("A's descriptor pool empty %d cycles after psn 0 of %d left", empty_cycle - first_cycle,
                    x_a)

    # Queue more pushes, which must wait for the pool
    for _ in range(2):
        env.initiator("a").add(x_a, lay.OP_PUSH, 256, rng.getrandbits(48))
    await ClockCycles(dut.clk, 4000)
    env.model.check(not tx.find("a", lay.PT_PUSH, x_a, 1), "psn 1 left with no descriptor free")
    rto_cycles = int(rto_ns / 2.5)
    env.model.require(env.loop.cycle < first_cycle + rto_cycles, "the pool ran out after the "
                      "retransmit timeout of psn 0, so the case was not reached")

    # The resend of psn 0 needs no descriptor, so it leaves while the pool is still empty
    deadline = first_cycle + rto_cycles + 8000
    while len(tx.find("a", lay.PT_PUSH, x_a, 0)) < 2 and env.loop.cycle < deadline:
        await ClockCycles(dut.clk, 500)
    level = await env.regs["a"].read_ok(reg.DESC_LEVEL)
    copies = tx.find("a", lay.PT_PUSH, x_a, 0)
    cocotb.log.info("psn 0 of %d: %d copies by cycle %d, the first at %d; descriptor level %d",
                    x_a, len(copies), env.loop.cycle, first_cycle, level)
    env.model.check(len(copies) >= 2, f"a:{x_a}: psn 0 not resent within {deadline - first_cycle} "
                    f"cycles of its first copy while waiting for a descriptor (pool level {level})")
    if len(copies) >= 2:
        cocotb.log.info("psn 0 resent %d cycles after its first copy", copies[1][1] - first_cycle)
    gate["closed"] = False
    cocotb.log.info("releasing %d held ACKs at cycle %d", shaper.release(), env.loop.cycle)
    await env.finish(clean=False, last=False)
    for txn in txns_of(env, "a", x_a):
        env.model.check(status_of(txn) == "SUCCESS", f"{txn.name()}: {status_of(txn)}")
    env.model.assert_clean()


# Case 3: a pull closed by a resync behind an RNR blocker


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_resync_closes_rnr_pull_behind_blocker(dut):
    """An RNR'd pull behind an RNR'd push on an ordered connection is resynced, then the push completes."""
    seed = 5301
    env = await start(dut, seed)
    rng = random.Random(seed)
    a_conn, b_conn = 40, peer_of(40)
    await env.connect(a_conn, b_conn, ordered=True)
    await set_params(env, rto_min=4000, probe_min=4000, retx_limit=2)
    env.watchdog_cycles = 200_000
    push_delay_us, pull_delay_us = 100, 250
    env.target("b").policy = retry_policy({(b_conn, 0): (1, push_delay_us)})
    env.target("b").forced_rnr_delay = pull_delay_us
    rx = RxWatch(env)
    tx = TxWatch(env)
    hold = UlpHold(env, "b", lambda item: item.dlv.conn == b_conn and item.dlv.rsn == 0
                   and not item.dlv.retry)
    paths = Paths(env)
    resync_rule, resynced = resync_watch(env, a_conn)
    state = {"drop_acks": False}

    def drop_acks(source, packet):
        if source == "b" and packet.is_ack() and packet.header.src_conn == b_conn and state["drop_acks"]:
            return []
        return None

    paths.rules += [resync_rule, drop_acks]

    # Push rsn 0 reaches the ULP and is reported received
    env.initiator("a").add(a_conn, lay.OP_PUSH, 512, rng.getrandbits(48))
    await wait_until(env, lambda: acks_covering(rx, "a", b_conn, 0), 20_000, "the ACK of psn 0")

    # Pull rsn 1 reaches the ULP too, and no later ACK reaches A
    state["drop_acks"] = True
    env.initiator("a").add(a_conn, lay.OP_PULL, 700, rng.getrandbits(48))
    await wait_until(env, lambda: env.model.initiator_txn("a", a_conn, 1), 20_000, "the pull")
    pull = env.model.initiator_txn("a", a_conn, 1)
    pull.expected = (lay.ST_RETRY_EXHAUSTED, 0, pull.length)
    await wait_until(env, lambda: pull.deliveries, 20_000, "the pull's delivery")
    hold.release()
    cocotb.log.info("ULP answers push rsn 0 RNR for %d us, then pull rsn 1 RNR for %d us, at cycle %d",
                    push_delay_us, pull_delay_us, env.loop.cycle)

    # A gives up on the pull request and resyncs it, then ACKs pass again
    await wait_until(env, lambda: resynced, 200_000, "the resync of the pull request", step=100)
    state["drop_acks"] = False
    env.target("b").rnr_pending.get(b_conn, set()).discard(1)
    resync_cycle = env.loop.cycle
    copies = [c for _, c in tx.find("a", lay.PT_PULL_REQ, a_conn)]
    cocotb.log.info("pull request copies at cycles %s, resync at %d", copies, resync_cycle)

    # Each resend comes within the doubled timeout, taken here as twice the push's ACK delay
    timeout_cycles = int(2 * 2500 / 2.5)
    for index, (earlier, later) in enumerate(zip(copies, copies[1:] + [resync_cycle])):
        bound = (2 << index) * max(timeout_cycles, int(4000 / 2.5)) + 400
        env.model.check(later - earlier <= bound, f"copy {index + 1} of the pull request resent "
                        f"{later - earlier} cycles after copy {index} at cycle {earlier}, past the "
                        f"doubled retransmit timeout of {bound} cycles")
    for _ in range(3):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 256, rng.getrandbits(48))

    # The push retry ends the block, and the held pushes follow without waiting for the pull's timer
    push = env.model.initiator_txn("a", a_conn, 0)
    await wait_until(env, lambda: len(push.answers) == 2, 200_000, "the answer to the push retry",
                     step=100)
    answer_cycle = env.loop.cycle
    later = env.model.initiator_txn("a", a_conn, 2)
    await wait_until(env, lambda: later.deliveries, 200_000, "the delivery of rsn 2", step=100)
    delivered_cycle = later.deliveries[0].cycle
    pull_due_ns = pull.answers[0].now_ns + pull_delay_us * 1000 if pull.answers else None
    cocotb.log.info("resync at cycle %d, push retry answered at %d, rsn 2 delivered at %d (%d ns), "
                    "the closed pull's RNR time %s ns", resync_cycle, answer_cycle, delivered_cycle,
                    later.deliveries[0].now_ns, pull_due_ns)
    if pull_due_ns is not None:
        env.model.check(lay.time_before_eq(later.deliveries[0].now_ns % lay.TIME_MOD,
                                           pull_due_ns % lay.TIME_MOD),
                        "rsn 2 was held until the RNR time of the pull that the resync closed")
    await env.finish(clean=False, last=False)
    for txn in txns_of(env, "a", a_conn):
        cocotb.log.info("%s: %s, delivered at cycles %s", txn.name(), status_of(txn),
                        [d.cycle for d in txn.deliveries])
    env.model.check(status_of(push) == "SUCCESS", f"{push.name()}: {status_of(push)}")
    env.model.check(status_of(pull) == "RETRY_EXHAUSTED", f"{pull.name()}: {status_of(pull)}")
    env.model.check(len(pull.deliveries) == 1, f"{pull.name()}: delivered {len(pull.deliveries)} times")
    env.model.assert_clean()


# Case 4: teardown with a closed pull on the target's RNR queue


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_teardown_with_closed_pull_on_rnr_queue(dut):
    """Teardown while a pull that a resync closed waits on the target RNR queue, then reuse."""
    seed = 5401
    env = await start(dut, seed)
    rng = random.Random(seed)
    a_conn, b_conn = 44, peer_of(44)
    others = connection_pairs(8, False)[1:]
    await env.connect_many([(a_conn, b_conn, False)] + others)
    await set_params(env, rto_min=4000, probe_min=4000, retx_limit=2)
    env.watchdog_cycles = 200_000
    rnr_delay_us = 300
    env.target("b").policy = retry_policy({(b_conn, 0): (1, rnr_delay_us)})
    tx = TxWatch(env)
    paths = Paths(env)
    resync_rule, resynced = resync_watch(env, a_conn)
    paths.rules += [resync_rule, lambda source, packet: [] if (
        source == "b" and packet.is_ack() and packet.header.src_conn == b_conn and not resynced)
        else None]

    # The pull is answered RNR and then closed by A's resync
    env.initiator("a").add(a_conn, lay.OP_PULL, 900, rng.getrandbits(48))
    await wait_until(env, lambda: env.model.initiator_txn("a", a_conn, 0), 20_000, "the pull")
    pull = env.model.initiator_txn("a", a_conn, 0)
    pull.expected = (lay.ST_RETRY_EXHAUSTED, 0, pull.length)
    await wait_until(env, lambda: resynced, 200_000, "the resync of the pull request", step=100)
    cocotb.log.info("pull request copies at cycles %s, resync at %d",
                    [c for _, c in tx.find("a", lay.PT_PULL_REQ, a_conn)], env.loop.cycle)
    await wait_until(env, lambda: pull.completion is not None, 100_000, "the pull's completion",
                     step=100)
    env.model.check(pull.answers and pull.answers[0].kind == lay.RSP_RNR,
                    f"{pull.name()}: answers {[a.kind for a in pull.answers]}")
    due_ns = pull.answers[0].now_ns + rnr_delay_us * 1000
    await ClockCycles(dut.clk, 4000)
    received = (await env.regs["b"].counters())[reg.CNT_RESYNC_RECEIVED]
    env.model.check(received >= 1, "B took no resync")
    cocotb.log.info("pull %s at cycle %d, B took %d resyncs, its RNR time is %d ns, now %d ns",
                    status_of(pull), env.loop.cycle, received, due_ns, env.loop.now_ns())
    env.model.require(due_ns - env.loop.now_ns() > 50_000, "the RNR time passed before the "
                      "teardown, so the case was not reached")

    # Tear down both ends and set the connection up again
    await tear_down_pair(env, a_conn, b_conn)
    levels = await env.regs["b"].levels()
    cocotb.log.info("torn down at %d ns, B pool levels %s", env.loop.now_ns(), levels)
    await env.connect(a_conn, b_conn, False)

    # Traffic with short RNR answers on the new connection past the old RNR time
    plan_rng = random.Random(seed + 1)

    def new_policy(txn, dlv):
        rnr_answers = sum(1 for answer in txn.answers if answer.kind == lay.RSP_RNR)
        if dlv.conn == b_conn and rnr_answers == 0 and plan_rng.random() < 0.3:
            return lay.RSP_RNR, 2, 0, 0, 0
        if dlv.op == lay.OP_PULL:
            return lay.RSP_SUCCESS, 0, 0, 0x5A5A5A, dlv.length
        return lay.RSP_SUCCESS, 0, 0, 0, 0

    env.target("b").policy = new_policy
    wave = 0
    while (due_ns + 30_000 - env.loop.now_ns()) > 0:
        wave += 1
        for _ in range(24):
            op = lay.OP_PULL if rng.random() < 0.6 else lay.OP_PUSH
            env.initiator("a").add(a_conn, op, rng.randint(0, 2048), rng.getrandbits(48))
        queue_random(env, rng, others, 24)
        await env.wait_traffic_done()
        cocotb.log.info("wave %d done at %d ns, %d ns before the old RNR time", wave,
                        env.loop.now_ns(), due_ns - env.loop.now_ns())
    await env.finish(clean=False)


# Case 5: RNR NACKs of two PSNs in quick succession, the second retry lost


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_rnr_receipts_of_two_psns_second_retry_lost(dut):
    """Two pushes answered RNR back to back, the retry of the second lost, on three connections."""
    seed = 5501
    env = await start(dut, seed)
    rng = random.Random(seed)
    cases = [(48, False, 1, True), (49, False, 2, True), (50, True, 1, True), (51, True, 2, True),
             (52, False, 2, False), (53, True, 2, False), (54, False, 3, True)]
    pairs = [(a, peer_of(a), ordered) for a, ordered, _, _ in cases]
    await env.connect_many(pairs)
    await set_params(env, rto_min=8000, probe_min=5000, lost_nack_timeout=12000)
    plan = {}
    for (a_conn, ordered, times, _), (_, b_conn, _) in zip(cases, pairs):
        plan[(b_conn, 0)] = (times, 1)
        plan[(b_conn, 1)] = (times, 1)
    env.target("b").policy = retry_policy(plan)
    env.target("b").latency = (4, 4)
    tx = TxWatch(env)
    rx = RxWatch(env)
    paths = Paths(env)
    a_conns = {a for a, _, _, lose in cases if lose}
    dropped = []

    def lose_second_retry(source, packet):
        h = packet.header
        if (source == "a" and packet.ptype == lay.PT_PUSH and h.src_conn in a_conns and h.retry
                and h.rsn == 1 and h.attempt == 1 and (h.src_conn, h.attempt) not in dropped):
            dropped.append((h.src_conn, h.attempt))
            return []
        return None

    paths.rules.append(lose_second_retry)
    for a_conn, _, _ in pairs:
        for _ in range(4):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 512, rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    cocotb.log.info("retries lost: %s", dropped)
    for (a_conn, ordered, times, lose), (_, b_conn, _) in zip(cases, pairs):
        txns = txns_of(env, "a", a_conn)
        nacks = [(p.header.psn, p.header.attempt, cycle) for p, _, cycle in rx.find("a", lay.PT_NACK, b_conn)
                 if p.header.nack_kind == lay.NK_RNR]
        pushes = [(p.header.psn, p.header.attempt, cycle) for p, cycle in tx.find("a", lay.PT_PUSH, a_conn)]
        receipts = [(p.header.retry_psn, p.header.retry_attempt, cycle) for p, _, cycle in
                    rx.find("a", lay.PT_BACK, b_conn) + rx.find("a", lay.PT_EACK, b_conn)
                    if p.header.retry_valid]
        cocotb.log.info("a:%d %s, RNR %d times, retry of rsn 1 lost %s: RNR NACKs taken (psn, "
                        "attempt, cycle) %s; retry receipts taken %s; pushes sent %s", a_conn,
                        "ordered" if ordered else "unordered", times, lose, nacks, receipts, pushes)
        env.model.check(not lose or (a_conn, 1) in dropped, f"a:{a_conn}: the retry of rsn 1 was "
                        "never lost")
        env.model.check(not tx.find("a", lay.PT_RESYNC, a_conn), f"a:{a_conn}: resync sent")
        for txn in txns:
            env.model.check(status_of(txn) == "SUCCESS", f"{txn.name()}: {status_of(txn)}")
            rnr = sum(1 for a in txn.answers if a.kind == lay.RSP_RNR)
            env.model.check(len(txn.deliveries) == rnr + 1, f"{txn.name()}: delivered "
                            f"{len(txn.deliveries)} times after {rnr} RNR answers")

        # A NACK or receipt of an attempt frees the copies up to it, so none is sent again
        for text, named in (("RNR NACK", nacks), ("retry receipt", receipts)):
            for psn, attempt, cycle in named:
                again = [(a, c) for p, a, c in pushes
                         if p == psn and 0 < a <= attempt and c > cycle + FREE_MARGIN]
                env.model.check(not again, f"a:{a_conn}: psn {psn} copies (attempt, cycle) {again} "
                                f"sent after the {text} of attempt {attempt} was taken at cycle "
                                f"{cycle}")
    env.model.assert_clean()


# Case 6: an ACK of everything crossing the send that arms the retransmit timer


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_ack_of_all_crosses_retransmit_arm(dut):
    """Each round an ACK of the only packet in flight is taken within cycles of the next send."""
    seed = 5601
    env = await start(dut, seed)
    rng = random.Random(seed)
    offsets = list(range(-72, 5, 4))
    rounds = [(offset, lose) for lose in (False, True) for offset in offsets]
    pairs = connection_pairs(len(rounds) + 1, False)
    await env.connect_many(pairs)
    rto_ns = 8000
    await set_params(env, rto_min=rto_ns, probe_min=5000)
    env.target("b").latency = (4, 4)
    tx = TxWatch(env)
    rx = RxWatch(env)
    paths = Paths(env)
    peer_of_b = {b: a for a, b, _ in pairs}
    plan = {}

    def route(source, packet):
        """Hold the round's first ACK of psn 0, and lose the first psn 1 when the round asks."""
        h = packet.header
        if source == "b" and packet.is_ack():
            entry = plan.get(peer_of_b.get(h.src_conn))
            if entry is not None and entry["hold"] and lay.seq_before(0, h.rcv_base):
                entry["ack_sent"] = env.loop.cycle
                return [entry["hold"] * 2.5]
            return None
        entry = plan.get(h.src_conn) if source == "a" else None
        if (entry is not None and entry["lose"] and packet.ptype == lay.PT_PUSH and h.psn == 1
                and len(tx.find("a", lay.PT_PUSH, h.src_conn, 1)) == 1):
            return []
        return None

    paths.rules.append(route)

    async def one_round(a_conn, offset, lose, latency):
        entry = {"lose": lose, "hold": 600, "ack_sent": None}
        plan[a_conn] = entry
        env.initiator("a").add(a_conn, lay.OP_PUSH, 128, rng.getrandbits(48))
        await wait_until(env, lambda: entry["ack_sent"] is not None, 20_000, f"the ACK of {a_conn}",
                         step=1)
        ack_due = entry["ack_sent"] + entry["hold"]
        entry["hold"] = None
        await wait_cycle(env, ack_due - latency - offset)
        add_cycle = env.loop.cycle
        env.initiator("a").add(a_conn, lay.OP_PUSH, 128, rng.getrandbits(48))
        await wait_until(env, lambda: tx.find("a", lay.PT_PUSH, a_conn, 1), 20_000,
                         f"psn 1 of {a_conn}", step=1)
        sent_cycle = tx.find("a", lay.PT_PUSH, a_conn, 1)[0][1]
        await wait_until(env, lambda: acks_covering(rx, "a", peer_of(a_conn), 0), 20_000,
                         f"the ACK of psn 0 of {a_conn}", step=1)
        ack_cycle = acks_covering(rx, "a", peer_of(a_conn), 0)[0]
        return add_cycle, sent_cycle, ack_cycle

    # Find the cycles from a request to its push
    calibration = pairs[0][0]
    await one_round(calibration, 0, False, 0)
    await env.wait_traffic_done()
    first = tx.find("a", lay.PT_PUSH, calibration, 1)[0][1]
    request = [t for t in env.model.transactions if t.inst == "a" and t.conn == calibration][1]
    latency = first - request.accept_cycle
    cocotb.log.info("calibration: a request reaches the transmit stream %d cycles after it is taken",
                    latency)

    records = []
    for index, (offset, lose) in enumerate(rounds):
        a_conn = pairs[index + 1][0]
        add_cycle, sent_cycle, ack_cycle = await one_round(a_conn, offset, lose, latency)
        records.append((a_conn, offset, lose, ack_cycle - sent_cycle))
        if lose:
            limit = env.loop.cycle + 3 * int(rto_ns / 2.5) + 4000
            while len(tx.find("a", lay.PT_PUSH, a_conn, 1)) < 2 and env.loop.cycle < limit:
                await ClockCycles(dut.clk, 100)
            copies = len(tx.find("a", lay.PT_PUSH, a_conn, 1))
            env.model.check(copies >= 2, f"a:{a_conn}: lost psn 1 (sent at cycle {sent_cycle}, ACK "
                            f"of psn 0 taken at {ack_cycle}) not resent within "
                            f"{limit - sent_cycle} cycles, so no timer was left armed")
            if copies < 2:
                break
        await env.wait_traffic_done()
    cocotb.log.info("rounds as (connection, offset, psn 1 lost, ACK taken minus send cycles): %s",
                    records)
    spread = sorted(r[3] for r in records)
    env.model.check(spread and spread[0] <= -10 and spread[-1] >= 10, f"ACK minus send cycles span "
                    f"only {spread[:1]} to {spread[-1:]}")

    # No copy of a PSN reported received, and no retransmission once idle
    await env.wait_quiet()
    for a_conn, offset, lose, _ in records:
        for psn in (0, 1):
            copies = tx.find("a", lay.PT_PUSH, a_conn, psn)
            expected = 1 if psn == 0 or not lose else 2
            env.model.check(len(copies) == expected, f"a:{a_conn} (offset {offset}, lost {lose}): "
                            f"psn {psn} sent {len(copies)} times, expected {expected}")
    before = (await env.regs["a"].counters())[reg.CNT_RETRANSMIT]
    await ClockCycles(dut.clk, 6 * int(rto_ns / 2.5))
    after = (await env.regs["a"].counters())[reg.CNT_RETRANSMIT]
    cocotb.log.info("A retransmissions %d at idle, %d after %d more cycles", before, after,
                    6 * int(rto_ns / 2.5))
    env.model.check(after == before, f"A counted {after - before} retransmissions at idle")
    await env.finish(clean=False)


# Case 7: back-to-back ACKs that each open the data window by 8


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_back_to_back_acks_to_decision(dut):
    """Four ACKs on consecutive cycles each open a different connection's window by 8 packets."""
    seed = 5701
    env = await start(dut, seed)
    rng = random.Random(seed)
    conns = [60, 61, 62, 63]
    peer = FastPeer(env)
    await connect_peer_flows(env, peer, conns, 128 * ONE_PACKET)
    flows = [peer.flows[conn] for conn in conns]
    rounds, step = 6, 8

    def fill(flow, record):
        peer.ack(flow, (record.psn + 1) % lay.SEQ_MOD, flow.ack_base, record.t1, delay_cycles=40)

    for flow in flows:
        flow.on_push = fill
    for _ in range(lay.DATA_WINDOW + rounds * step + step):
        for conn in conns:
            env.initiator("a").add(conn, lay.OP_PUSH, 128, rng.getrandbits(48))

    async def quiet(cycles=500, limit=200_000):
        start_cycle = env.loop.cycle
        while True:
            last = max((f.departures[-1].cycle for f in flows if f.departures), default=start_cycle)
            if env.loop.cycle - last >= cycles:
                return
            env.model.require(env.loop.cycle - start_cycle < limit, "the connections never went quiet")
            await ClockCycles(dut.clk, 50)

    await quiet()
    for flow in flows:
        env.model.check(lay.seq_distance(flow.next_psn, flow.ack_base) == lay.DATA_WINDOW,
                        f"connection {flow.conn}: window stopped at {flow.next_psn}")
    cocotb.log.info("data windows full at cycle %d", env.loop.cycle)

    samples = []
    for round_index in range(rounds):
        counts = [len(flow.departures) for flow in flows]
        acks = []
        for index, flow in enumerate(flows):
            newest = flow.departures[-1]
            base = (flow.ack_base + step) % lay.SEQ_MOD
            acks.append(peer.ack(flow, flow.rcv_base, base, newest.t1, delay_cycles=1 + index))
        await ClockCycles(dut.clk, 1000)
        taken = []
        for flow, ack, count in zip(flows, acks, counts):
            cycles = [c for c, p in flow.acks if p is ack]
            env.model.require(cycles, f"connection {flow.conn}: ACK never taken")
            taken.append(cycles[0])
            pushes = flow.departures[count:]
            env.model.check(len(pushes) <= step, f"connection {flow.conn}: {len(pushes)} pushes "
                            f"after an ACK that allows {step}")
            if pushes:
                samples.append((flow.conn, pushes[0].cycle - cycles[0]))
            else:
                env.model.check(False, f"connection {flow.conn}: no push within 1,000 cycles of "
                                f"the ACK taken at cycle {cycles[0]}")
        cocotb.log.info("round %d: ACKs taken at cycles %s, first pushes after %s cycles",
                        round_index, taken, [s for _, s in samples[-len(flows):]])
        env.model.check(taken == list(range(taken[0], taken[0] + len(flows))),
                        f"ACKs not taken on consecutive cycles: {taken}")
        await quiet()
    worst = max(s for _, s in samples) if samples else None
    cocotb.log.info("ACK to next push, cycles port to port: worst %s of %d samples, limit %d",
                    worst, len(samples), DECISION_CYCLES)
    late = [s for s in samples if s[1] > DECISION_CYCLES]
    env.model.check(not late, f"{len(late)} of {len(samples)} ACKs reached the next push in more "
                    f"than {DECISION_CYCLES} cycles (connection, cycles): {late[:8]}")

    # Acknowledge everything, so every push completes
    start_cycle = env.loop.cycle
    while env.outstanding():
        env.model.require(env.loop.cycle - start_cycle < 400_000, "pushes never all completed")
        for flow in flows:
            if flow.departures and flow.ack_base != flow.next_psn:
                peer.ack(flow, flow.next_psn, flow.next_psn, flow.departures[-1].t1)
        await ClockCycles(dut.clk, 500)
    await env.wait_pools_full()
    env.model.final_check()
    env.model.assert_clean()


# Case 8: teardown with a rate update in flight, then set-up with a one-packet window


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_teardown_during_rate_update_then_setup(dut):
    """Teardown a few cycles after an ACK, set-up at once, and no stale rate result applies."""
    seed = 5801
    env = await start(dut, seed)
    rng = random.Random(seed)
    a_conn, b_conn = 70, peer_of(70)
    await set_params(env, rto_min=100_000, probe_min=100_000)
    rx = RxWatch(env)
    tx = TxWatch(env)
    shaper = Shaper(env)
    gate = {"hold": False}
    shaper.rules.append(lambda source, packet: HOLD if (
        gate["hold"] and source == "b" and packet.is_ack() and packet.header.src_conn == b_conn)
        else None)
    await env.connect(a_conn, b_conn, False)
    offsets = [0, 2, 4, 6, 8, 12, 16, 20, 24, 32]
    for round_index, offset in enumerate(offsets):
        for _ in range(6):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 256, rng.getrandbits(48))
        await env.wait_traffic_done()
        await env.wait_quiet(quiet_cycles=500)

        # Tear down a set number of cycles after A takes an ACK of the connection
        seen = len(rx.find("a", lay.PT_BACK, b_conn) + rx.find("a", lay.PT_EACK, b_conn))
        env.initiator("a").add(a_conn, lay.OP_PUSH, 256, rng.getrandbits(48))
        await wait_until(env, lambda: len(rx.find("a", lay.PT_BACK, b_conn)
                                          + rx.find("a", lay.PT_EACK, b_conn)) > seen,
                         20_000, "an ACK", step=1)
        ack_cycle = max(c for _, _, c in rx.find("a", lay.PT_BACK, b_conn)
                        + rx.find("a", lay.PT_EACK, b_conn))
        await wait_cycle(env, ack_cycle + offset)
        teardown_cycle = env.loop.cycle
        await tear_down_pair(env, a_conn, b_conn)
        idle_cycle = env.loop.cycle
        await wait_until(env, lambda: not [t for t in env.model.open_transactions()
                                           if t.inst == "a" and t.conn == a_conn],
                         20_000, "the completions of the teardown")

        # Set up again with a one-packet window and hold B's ACKs
        gate["hold"] = True
        env.model_set_up("a", a_conn, b_conn, False, "b")
        env.model_set_up("b", b_conn, a_conn, False, "a")
        await env.regs["a"].set_up(a_conn, b_conn, False, cwnd=ONE_PACKET)
        await env.regs["b"].set_up(b_conn, a_conn, False)
        setup_cycle = env.loop.cycle
        start_sent = len(tx.find("a", lay.PT_PUSH, a_conn))
        for _ in range(4):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 256, rng.getrandbits(48))
        await ClockCycles(dut.clk, 3000)
        sent = len(tx.find("a", lay.PT_PUSH, a_conn)) - start_sent
        stale = (await env.regs["a"].counters())[reg.CNT_STALE_RATE]
        cocotb.log.info("round %d: ACK taken at cycle %d, teardown from cycle %d (offset %d), IDLE "
                        "at %d, set-up done at %d; %d pushes sent with a one-packet window, "
                        "stale rate results so far %d", round_index, ack_cycle, teardown_cycle,
                        offset, idle_cycle, setup_cycle, sent, stale)
        env.model.check(sent == 1, f"round {round_index} (teardown {offset} cycles after an ACK): "
                        f"{sent} pushes left a new connection with a one-packet window before "
                        "any ACK, so a rate result of the old connection applied")
        gate["hold"] = False
        shaper.release()
        await env.wait_traffic_done()
    await env.finish(clean=False)


# Pytest entries, one build of the pair harness for this module

# Known issues: these fail on the design as it stands
KNOWN_ISSUES = {
    "test_back_to_back_acks_to_decision": "four back-to-back ACKs that each open a data window by "
        "8 reach the next push in up to 69 cycles port to port, 19 of 24 above 40",
}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


FINDING_TESTS = [known(name) for name in [
    "test_ack_reports_lost_packet_before_resend",
    "test_retransmit_while_waiting_for_descriptor",
    "test_resync_closes_rnr_pull_behind_blocker",
    "test_teardown_with_closed_pull_on_rnr_queue",
    "test_rnr_receipts_of_two_psns_second_retry_lost",
    "test_ack_of_all_crosses_retransmit_arm",
    "test_back_to_back_acks_to_decision",
    "test_teardown_during_rate_update_then_setup",
]]


@pytest.mark.parametrize("testcase", FINDING_TESTS)
def test_findings_pair(testcase):
    run_harness("test_findings", "tb_pair", "top_findings", testcase, 256)
