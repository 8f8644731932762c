"""Stale rate results of the transport"""

import os
import random
import sys
import warnings
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, Event  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402

from env.environment import Environment  # noqa: E402
from env.network import CYCLE_NS  # noqa: E402

# Keep the AXI library's deprecation notices out of the log
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CFG = reg.CFG_DEFAULT if os.environ.get("ISZ_CONNS") == "2048" else reg.CFG_C256
BUILD_NAME = "errq_pair"

# ACKs of the connection under test are held this long, so the teardown can be timed against them
ACK_HOLD_NS = 2000

# Teardown start, in cycles from the due cycle of the first held ACK
OFFSETS = list(range(-24, 64, 4))

def peer_of(conn):
    return (conn * 37 + 11) % CFG.conns

async def wait_state(env, name, conn, states, limit_cycles=200_000):
    start = env.loop.cycle
    while True:
        result = await env.regs[name].read_connection(conn)
        if result["state"] in states:
            return result
        if env.loop.cycle - start > limit_cycles:
            env.model.fail(f"{name}:{conn} still in state {result['state']}")
        await ClockCycles(env.dut.clk, 200)

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_stale_rate(dut):
    """A rate result that comes back after its connection was torn down is dropped and counted."""
    dut.a_hold_reset.value = 0
    dut.b_hold_reset.value = 0
    env = Environment(dut, CFG, seed=1401, pair=True)
    await env.start()
    model = env.model
    rng = random.Random(1401)
    bus = env.regs["a"]
    env.watchdog_cycles = 100_000
    pairs = [(8 + 2 * index, peer_of(8 + 2 * index), False) for index in range(len(OFFSETS))]
    await env.connect_many(pairs)
    stale_address = reg.counter_address(reg.CNT_STALE_RATE)
    start_count = await bus.read_ok(stale_address)
    model.check(start_count == 0, f"STALE_RATE reads {start_count} before any teardown")

    # Hold B's packets on the connection under test, noting when the first one is due at A
    held = {"conn": None, "due": None, "event": Event()}

    def shape(source, packet):
        if source != "b" or packet.header.dst_conn != held["conn"]:
            return None
        if held["due"] is None:
            held["due"] = env.loop.cycle + int(ACK_HOLD_NS / CYCLE_NS)
            held["event"].set()
        return [ACK_HOLD_NS]

    env.feed.shape = shape
    moved_at = []
    count = start_count
    for (a_conn, _, _), offset in zip(pairs, OFFSETS):
        held["conn"], held["due"] = a_conn, None
        held["event"] = Event()
        env.initiator("a").add(a_conn, lay.OP_PUSH, 256, rng.getrandbits(48))
        await held["event"].wait()

        # Tear A's end down close to the ACK's arrival
        wait = held["due"] + offset - env.loop.cycle
        if wait > 0:
            await ClockCycles(dut.clk, wait)
        model.tearing_down("a", a_conn)
        await bus.tear_down(a_conn)
        model.tear_down("a", a_conn)
        await wait_state(env, "a", a_conn, {lay.CONN_IDLE})
        await ClockCycles(dut.clk, 200)
        status = [t.completion.status for t in model.transactions
                  if t.inst == "a" and t.conn == a_conn and t.completion is not None]
        previous, count = count, await bus.read_ok(stale_address)
        cocotb.log.info("teardown at offset %+d: completion %s, STALE_RATE %d", offset,
                        [lay.STATUS_NAMES.get(s, s) for s in status], count)
        if count != previous:
            moved_at.append(offset)
    env.feed.shape = None

    model.check(bool(moved_at), f"STALE_RATE never moved over teardown offsets {OFFSETS}")
    cocotb.log.info("STALE_RATE moved at offsets %s", moved_at)

    # Close B's ends and finish with the pools full
    for _, b_conn, _ in pairs:
        await env.regs["b"].tear_down(b_conn)
        model.tear_down("b", b_conn)
    await env.finish(clean=False)

def test_errq_top():
    from env.harness import run_harness

    run_harness("test_errq", "tb_pair", BUILD_NAME, "test_stale_rate", 256)
