"""Reclaim and retry-limit tests with two instances"""

import fcntl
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
from env.harness import known_issue  # noqa: E402
from env.network import Impairments  # noqa: E402
from test_top import CFG, connection_pairs, peer_of, queue_random, top_sources  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

TIME_MASK = (1 << 32) - 1


class OneWayDrop:
    """Drops every packet that one instance sends on one connection."""

    def __init__(self, env, source, conn, ptypes=None):
        self.source = source
        self.conn = conn
        self.ptypes = ptypes
        self.dropped = 0
        self.forward = env.feed.send
        env.feed.send = self.send

    def send(self, source, packet):
        if source == self.source and packet.header.src_conn == self.conn and (
                self.ptypes is None or packet.ptype in self.ptypes):
            self.dropped += 1
            return
        self.forward(source, packet)


async def start_pair(dut, seed, **kwargs):
    env = Environment(dut, CFG, seed, pair=True, **kwargs)
    await env.start()
    return env


async def wait_state(env, name, conn, state, limit_cycles):
    """Poll the connection until it reads the state, and return its registers."""
    start = env.loop.cycle
    while True:
        result = await env.regs[name].read_connection(conn)
        if result["state"] == state:
            return result
        if env.loop.cycle - start > limit_cycles:
            env.model.fail(f"{name}:{conn} reads state {result['state']}, not {state}, "
                           f"{env.loop.cycle - start} cycles on")
        await ClockCycles(env.dut.clk, 500)


async def add_after_first_completion(env, name, conn, rng, count):
    """Queue more requests once the connection's first transaction has completed."""
    while not any(t.inst == name and t.conn == conn and t.completion is not None
                  for t in env.model.transactions):
        await ClockCycles(env.dut.clk, 20)
    cocotb.log.info("%s:%d first completion seen, queueing %d more requests", name, conn, count)
    for _ in range(count):
        env.initiator(name).add(conn, rng.choice((lay.OP_PUSH, lay.OP_PULL)), 512,
                                rng.getrandbits(48))


def error_entries(entries, conn):
    return [entry for entry in entries if entry[1] == conn]


# Retransmit limit


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_retransmit_limit_reclaim(dut):
    """A connection whose packets one way are all dropped is reclaimed on both ends."""
    seed = 1101
    env = await start_pair(dut, seed=seed)
    env.watchdog_cycles = 400_000
    rng = random.Random(seed)
    pairs = connection_pairs(6, lambda index: index % 2 == 0)
    await env.connect_many(pairs)
    for name in env.names:
        await env.regs[name].write_ok(reg.RTO_MIN, 4000)
        await env.regs[name].write_ok(reg.RETX_LIMIT, 2)
        env.target(name).latency = (4, 300)

    # Drop everything A sends on the first connection
    a_lost, b_lost, _ = pairs[0]
    drop = OneWayDrop(env, "a", a_lost)
    env.model.may_give_up("a", a_lost)
    env.model.may_give_up("b", b_lost)
    cocotb.log.info("dropping every packet of A's connection %d", a_lost)
    for _ in range(6):
        env.initiator("a").add(a_lost, rng.choice((lay.OP_PUSH, lay.OP_PULL)), 512,
                               rng.getrandbits(48))
        env.initiator("b").add(b_lost, rng.choice((lay.OP_PUSH, lay.OP_PULL)), 512,
                               rng.getrandbits(48))
    queue_random(env, rng, pairs[1:], 120)
    late = [cocotb.start_soon(add_after_first_completion(env, name, conn, rng, 6))
            for name, conn in (("a", a_lost), ("b", b_lost))]
    for task in late:
        await task
    await env.wait_traffic_done(limit_cycles=4_000_000)

    # Both ends end in ERROR, and every pool reads full at idle
    for name, conn in (("a", a_lost), ("b", b_lost)):
        await wait_state(env, name, conn, lay.CONN_ERROR, 400_000)
        env.model.reclaimed(name, conn)
        cocotb.log.info("%s:%d reads ERROR", name, conn)
    await env.finish(clean=False, last=False)
    cocotb.log.info("%d packets dropped", drop.dropped)

    # The error queue holds the limit entries, then one reclaim, on the lost connection only
    for name, conn in (("a", a_lost), ("b", b_lost)):
        entries = await env.regs[name].error_queue()
        cocotb.log.info("%s error queue: %s", name, [entry[:4] for entry in entries])
        others = [entry for entry in entries if entry[1] != conn]
        env.model.check(not others, f"{name}: error-queue entries of other connections {others}")
        codes = [entry[0] for entry in error_entries(entries, conn)]
        env.model.check(codes.count(reg.EQ_RECLAIMED) == 1,
                        f"{name}:{conn}: {codes.count(reg.EQ_RECLAIMED)} RECLAIMED entries")
        env.model.check(reg.EQ_RESYNC_FAILED in codes, f"{name}:{conn}: no RESYNC_FAILED entry")
        if reg.EQ_RECLAIMED in codes and reg.EQ_RESYNC_FAILED in codes:
            env.model.check(codes.index(reg.EQ_RESYNC_FAILED) < codes.index(reg.EQ_RECLAIMED),
                            f"{name}:{conn}: RECLAIMED before RESYNC_FAILED")
        exhausted = [t for t in env.model.transactions if t.inst == name and t.conn == conn
                     and t.completion.status == lay.ST_RETRY_EXHAUSTED]
        limits = {entry[3] for entry in error_entries(entries, conn)
                  if entry[0] == reg.EQ_RETRY_LIMIT}
        missing = [t.name() for t in exhausted if t.rsn not in limits]
        env.model.check(not missing, f"{name}: RETRY_EXHAUSTED without a RETRY_LIMIT entry: {missing}")
        statuses = {}
        for txn in env.model.transactions:
            if txn.inst == name and txn.conn == conn:
                status = lay.STATUS_NAMES[txn.completion.status]
                statuses[status] = statuses.get(status, 0) + 1
        cocotb.log.info("%s:%d completions %s", name, conn, statuses)
        env.model.check(statuses.get("RETRY_EXHAUSTED", 0) > 0 and statuses.get("RECLAIMED", 0) > 0,
                        f"{name}:{conn}: completions {statuses}, expected both kinds of give-up")
    env.model.assert_clean()


# Target entries


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_target_reclaim(dut):
    """A target whose initiator was torn down reclaims its TTT entries after the timeout."""
    seed = 1201
    timeout_ns = 150_000
    env = await start_pair(dut, seed=seed)
    env.watchdog_cycles = 200_000
    rng = random.Random(seed)
    pairs = connection_pairs(3, False)
    await env.connect_many(pairs)
    a_conn, b_conn, _ = pairs[0]
    for name in env.names:
        await env.regs[name].write_ok(reg.RECLAIM_TIMEOUT, timeout_ns)
        env.target(name).latency = (4, 200)

    # B's answers back to A on this connection never arrive
    OneWayDrop(env, "b", b_conn)
    first_rx = []
    on_rx = env.wire.on_rx

    def record_rx(inst, sender, packet, rx_ns):
        if inst == "b" and packet.header.src_conn == a_conn and not first_rx:
            first_rx.append(rx_ns)
        return on_rx(inst, sender, packet, rx_ns)

    env.wire.on_rx = record_rx

    # Hold every third request with the ULP, answer other pushes RNR and pulls with data
    target = env.target("b")
    make_eligible = target.make_eligible
    held = []

    def hold(item, cycle):
        if item.dlv.conn == b_conn and item.txn.rsn % 3 == 0:
            held.append(item)
        else:
            make_eligible(item, cycle)

    target.make_eligible = hold
    success = target.policy

    def policy(txn, dlv):
        if dlv.conn != b_conn:
            return success(txn, dlv)
        if dlv.op == lay.OP_PUSH:
            return lay.RSP_RNR, 2, 0, 0, 0
        return lay.RSP_SUCCESS, 0, 0, rng.getrandbits(48), dlv.length

    target.policy = policy
    for index in range(12):
        op = lay.OP_PUSH if index % 2 else lay.OP_PULL
        env.initiator("a").add(a_conn, op, 256, rng.getrandbits(48))
    queue_random(env, rng, pairs[1:], 60)

    # Once B holds every request, tear A's end down
    while sum(1 for t in env.model.transactions if t.inst == "a" and t.conn == a_conn
              and t.deliveries) < 12 or target.eligible:
        await ClockCycles(env.dut.clk, 500)
    levels = await env.regs["b"].levels()
    cocotb.log.info("B holds the 12 requests: pool levels %s, %d with the ULP", levels, len(held))
    env.model.tearing_down("a", a_conn)
    await env.regs["a"].tear_down(a_conn)
    await wait_state(env, "a", a_conn, lay.CONN_IDLE, 20_000)
    env.model.tear_down("a", a_conn)
    env.model.may_give_up("b", b_conn)

    # B reclaims once its oldest entry has waited the timeout
    await wait_state(env, "b", b_conn, lay.CONN_ERROR, 200_000)
    env.model.reclaimed("b", b_conn)
    cocotb.log.info("B's connection %d reclaimed; answering the %d held requests", b_conn, len(held))
    for item in held:
        make_eligible(item, env.loop.cycle)
    await env.finish(clean=False, last=False)
    env.model.check(env.target("b").stale_answered >= len(held),
                    f"{env.target('b').stale_answered} stale answers for {len(held)} held requests")

    entries = await env.regs["b"].error_queue()
    cocotb.log.info("B error queue: %s", [entry[:4] for entry in entries])
    reclaims = [entry for entry in entries if entry[0] == reg.EQ_RECLAIMED]
    env.model.check(len(reclaims) == 1 and reclaims[0][1] == b_conn,
                    f"B: RECLAIMED entries {reclaims}, expected one for {b_conn}")
    if reclaims and first_rx:
        age = (reclaims[0][4] - first_rx[0]) & TIME_MASK
        first_delivery = min(d.now_ns for t in env.model.transactions
                             if t.inst == "a" and t.conn == a_conn for d in t.deliveries)
        bound = (first_delivery - first_rx[0]) + timeout_ns + 1000
        cocotb.log.info("reclaim started %d ns after the first arrival (timeout %d ns)", age,
                        timeout_ns)
        env.model.check(timeout_ns <= age <= bound, f"B: reclaim {age} ns after the first "
                        f"arrival, outside [{timeout_ns}, {bound}]")
    env.model.assert_clean()


# RNR retry limit


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rnr_retry_limit(dut):
    """A push answered RNR every time ends after its last attempt, with NACKs duplicated and late."""
    seed = 1301
    impairments = Impairments(delay_ns=(100, 5000), duplicate=0.4)
    env = await start_pair(dut, seed=seed, impairments=impairments)
    rng = random.Random(seed)
    a_conn, b_conn = 3, peer_of(3)
    await env.connect(a_conn, b_conn, ordered=False)
    success = env.target("b").policy

    def policy(txn, dlv):
        if txn.rsn == 0:
            return lay.RSP_RNR, 1, 0, 0, 0
        return success(txn, dlv)

    env.target("b").policy = policy
    env.initiator("a").add(a_conn, lay.OP_PUSH, 1000, rng.getrandbits(48))
    for _ in range(3):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 200, rng.getrandbits(48))
    await env.finish(clean=False, last=False)

    txn = env.model.initiator_txn("a", a_conn, 0)
    rnr = sum(1 for answer in txn.answers if answer.kind == lay.RSP_RNR)
    cocotb.log.info("push delivered %d times, answered RNR %d times, completed %s",
                    len(txn.deliveries), rnr, lay.STATUS_NAMES[txn.completion.status])
    env.model.check(len(txn.deliveries) == lay.RNR_RETRY_LIMIT + 1,
                    f"push delivered {len(txn.deliveries)} times")
    env.model.check(txn.completion.status == lay.ST_RETRY_EXHAUSTED, "push did not exhaust")
    later = [env.model.initiator_txn("a", a_conn, rsn) for rsn in (1, 2, 3)]
    env.model.check(all(t.completion.status == lay.ST_SUCCESS for t in later),
                    "pushes after the exhausted one did not succeed")
    state = (await env.regs["a"].read_connection(a_conn))["state"]
    env.model.check(state == lay.CONN_ACTIVE, f"A's connection reads state {state}")
    env.model.assert_clean()


# Pytest entries, one build of the pair harness for this module

KNOWN_ISSUES = {}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


RECLAIM_TESTS = [known(name) for name in [
    "test_retransmit_limit_reclaim",
    "test_target_reclaim",
    "test_rnr_retry_limit",
]]


@pytest.mark.parametrize("testcase", RECLAIM_TESTS)
def test_reclaim_pair(testcase):
    from common import runner

    build_name = "top_reclaim"
    build = runner.BUILD / build_name
    build.mkdir(parents=True, exist_ok=True)
    with open(build.parent / f"{build_name}.lock", "w") as lock:
        # Cases of one build run one at a time, because they share its folder
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.run(
            "tb_pair",
            "test_reclaim",
            top_sources() + [str(HERE / "tb_pair.sv")],
            build_name,
            testcase=testcase,
            test_dir=str(HERE),
            extra_env={"ISZ_CONNS": "256"},
        )
