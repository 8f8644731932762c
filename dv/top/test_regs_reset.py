"""Register, command, error-queue, counter and reset tests of the transport"""

import heapq
import os
import random
import re
import sys
import warnings
from collections import deque
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402
from model.wire import Sent, parse  # noqa: E402

from env.bench import FLAG_DLV_VALID, FLAG_RSP_READY  # noqa: E402
from env.environment import Environment, InitWatcher  # noqa: E402
from env.harness import known_issue  # noqa: E402
from env.regbus import OKAY, SLVERR  # noqa: E402

# Keep the AXI library's deprecation notices out of the log
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CFG = reg.CFG_DEFAULT if os.environ.get("ISZ_CONNS") == "2048" else reg.CFG_C256
ROOT = HERE.parents[1]

# Short loss-recovery settings, so a given-up transaction ends within tens of microseconds
QUICK = {"RETX_LIMIT": 2, "RTO_MIN": 4000, "PROBE_MIN": 2000}
DEFAULTS = {"RETX_LIMIT": 7, "RTO_MIN": 20000, "PROBE_MIN": 10000, "RECLAIM_TIMEOUT": 10_000_000}


# Shared steps


def peer_of(conn):
    return (conn * 37 + 11) % CFG.conns


def connection_pairs(count, ordered):
    step = max(1, CFG.conns // count)
    pairs = []
    for index in range(count):
        a_conn = (index * step + 3) % CFG.conns
        flag = ordered(index) if callable(ordered) else ordered
        pairs.append((a_conn, peer_of(a_conn), flag))
    return pairs


def queue_random(env, rng, pairs, count, sides="ab", pull_fraction=0.4):
    for _ in range(count):
        a_conn, b_conn, _ = rng.choice(pairs)
        side = rng.choice(sides)
        conn = a_conn if side == "a" else b_conn
        op = lay.OP_PULL if rng.random() < pull_fraction else lay.OP_PUSH
        env.initiator(side).add(conn, op, rng.randint(0, lay.MAX_LENGTH), rng.getrandbits(48))


async def start_pair(dut, seed):
    dut.a_hold_reset.value = 0
    dut.b_hold_reset.value = 0
    env = Environment(dut, CFG, seed, pair=True)
    await env.start()
    return env


async def program(env, names, values):
    for name in names:
        for register, value in values.items():
            await env.regs[name].write_ok(getattr(reg, register), value)


def allow_give_up(env, inst, conn):
    """Let a connection's transactions end in RETRY_EXHAUSTED or RECLAIMED, answered or not."""
    env.model.may_give_up(inst, conn)


async def wait_state(env, name, conn, states, limit_cycles=200_000):
    start = env.loop.cycle
    while True:
        result = await env.regs[name].read_connection(conn)
        if result["state"] in states:
            return result
        if env.loop.cycle - start > limit_cycles:
            env.model.fail(f"{name}:{conn} still in state {result['state']} after "
                           f"{env.loop.cycle - start} cycles, expected one of {sorted(states)}")
        await ClockCycles(env.dut.clk, 500)


async def command_expect(env, name, opcode, conn, accepted, text):
    """Issue a command and check its response and the COMMAND read-back."""
    model = env.model
    resp, value = await env.regs[name].command(opcode, conn)
    fields = value & ~(reg.COMMAND_BUSY | reg.COMMAND_ERROR)
    model.check(fields == opcode | conn << 16, f"{name}: {text}: COMMAND reads {value:#010x}")
    if accepted:
        model.check(resp == OKAY, f"{name}: {text}: returned {resp}, expected OKAY")
        model.check(not value & reg.COMMAND_ERROR, f"{name}: {text}: ERROR set")
    else:
        model.check(resp == SLVERR, f"{name}: {text}: returned {resp}, expected SLVERR")
        model.check(value & reg.COMMAND_ERROR, f"{name}: {text}: ERROR clear after a refusal")
    return resp


async def wait_drained(env, name, extra_cycles=400):
    """Wait until the network has handed every queued packet to instance name."""
    source = env.endpoints[name].packet_source
    while env.feed.queues[name] or source.current:
        await ClockCycles(env.dut.clk, 20)
    await ClockCycles(env.dut.clk, extra_cycles)


def completions_of(env, inst, conn, status=None):
    return [t for t in env.model.transactions if t.inst == inst and t.conn == conn
            and t.completion is not None and (status is None or t.completion.status == status)]


def dut_irq(env, name):
    return int(getattr(env.dut, f"{name}_irq").value)


# Hand-driven register port


class RawRegisterPort:
    """Drives one instance's AXI4-Lite port cycle by cycle, with the bus master held in reset."""

    def __init__(self, env, name):
        self.env = env
        self.dut = env.dut
        self.prefix = f"{name}_s_axil_"
        master = env.regs[name].master
        self.channels = [master.write_if.aw_channel, master.write_if.w_channel,
                         master.write_if.b_channel, master.read_if.ar_channel,
                         master.read_if.r_channel]

    def sig(self, name):
        return getattr(self.dut, self.prefix + name)

    def take(self):
        for channel in self.channels:
            channel.assert_reset(True)
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            self.sig(name).value = 0

    def give_back(self):
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            self.sig(name).value = 0
        for channel in self.channels:
            channel.assert_reset(False)

    async def write(self, address, data, aw_at=0, w_at=0, b_hold=0, strobe=0xF):
        """One write with AW and W first offered at the given cycles and B held off b_hold cycles."""
        model = self.env.model
        where = f"write of {address:#06x} (AW at {aw_at}, W at {w_at}, B held {b_hold})"
        aw_done = w_done = False
        b_first = None
        b_resp = None
        for cycle in range(600):
            await FallingEdge(self.dut.clk)
            both_taken = aw_done and w_done
            offer_aw = not aw_done and cycle >= aw_at
            offer_w = not w_done and cycle >= w_at
            self.sig("awvalid").value = int(offer_aw)
            self.sig("awaddr").value = address
            self.sig("awprot").value = 0
            self.sig("wvalid").value = int(offer_w)
            self.sig("wdata").value = data
            self.sig("wstrb").value = strobe
            ready_b = b_first is not None and cycle - b_first >= b_hold
            self.sig("bready").value = int(ready_b)
            await ReadOnly()
            if offer_aw and int(self.sig("awready").value):
                aw_done = True
            if offer_w and int(self.sig("wready").value):
                w_done = True
            if int(self.sig("bvalid").value):
                resp = self.sig("bresp").value.to_unsigned()
                model.check(both_taken, f"{where}: bvalid before AW and W were both taken")
                if b_first is None:
                    b_first, b_resp = cycle, resp
                model.check(resp == b_resp, f"{where}: bresp changed from {b_resp} to {resp} "
                            "while bready was low")
                if ready_b:
                    await FallingEdge(self.dut.clk)
                    self.sig("bready").value = 0
                    return resp
            else:
                model.check(b_first is None, f"{where}: bvalid fell before bready rose")
        model.fail(f"{where}: no write response in 600 cycles (AW taken {aw_done}, W taken {w_done})")

    async def read(self, address, r_hold=0):
        model = self.env.model
        where = f"read of {address:#06x} (R held {r_hold})"
        ar_done = False
        r_first = None
        r_value = None
        for cycle in range(600):
            await FallingEdge(self.dut.clk)
            taken = ar_done
            offer_ar = not ar_done
            self.sig("arvalid").value = int(offer_ar)
            self.sig("araddr").value = address
            self.sig("arprot").value = 0
            ready_r = r_first is not None and cycle - r_first >= r_hold
            self.sig("rready").value = int(ready_r)
            await ReadOnly()
            if offer_ar and int(self.sig("arready").value):
                ar_done = True
            if int(self.sig("rvalid").value):
                value = (self.sig("rdata").value.to_unsigned(), self.sig("rresp").value.to_unsigned())
                model.check(taken, f"{where}: rvalid before AR was taken")
                if r_first is None:
                    r_first, r_value = cycle, value
                model.check(value == r_value, f"{where}: R changed from {r_value} to {value} while "
                            "rready was low")
                if ready_r:
                    await FallingEdge(self.dut.clk)
                    self.sig("rready").value = 0
                    return value
            else:
                model.check(r_first is None, f"{where}: rvalid fell before rready rose")
        model.fail(f"{where}: no read data in 600 cycles (AR taken {ar_done})")


# Register map and AXI4-Lite protocol


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_register_protocol(dut):
    """AW and W in any order, held B and R, SLVERR and concurrent read and write, by hand."""
    env = await start_pair(dut, seed=1101)
    model = env.model
    rng = random.Random(1101)
    port = RawRegisterPort(env, "a")
    port.take()

    # Write and read back with every AW and W order and held responses
    cases = [(0, 0, 0), (0, 0, 5), (0, 1, 0), (0, 6, 2), (1, 0, 0), (7, 0, 3), (0, 20, 1),
             (15, 0, 0), (3, 3, 12)]
    for index, (aw_at, w_at, b_hold) in enumerate(cases):
        value = rng.getrandbits(32)
        target = (reg.CMD_PEER, 0xFFFF) if index % 2 else (reg.ACK_TIMEOUT, 0xFFFFFF)
        resp = await port.write(target[0], value, aw_at, w_at, b_hold)
        model.check(resp == OKAY, f"write case {index}: response {resp}")
        data, resp = await port.read(target[0], r_hold=index % 4 * 3)
        model.check(resp == OKAY and data == value & target[1], f"write case {index}: read back "
                    f"{data:#x} ({resp}), expected {value & target[1]:#x}")
    cocotb.log.info("%d AW/W orderings written and read back", len(cases))

    # Write one byte lane with W ahead of AW
    await port.write(reg.CMD_PEER, 0, 0, 0)
    await port.write(reg.CMD_PEER, 0x1234_5678, aw_at=4, w_at=0, strobe=0b0010)
    data, _ = await port.read(reg.CMD_PEER)
    model.check(data == 0x5600, f"CMD_PEER reads {data:#x} after a strobe-0010 write, expected 0x5600")

    # Access unmapped addresses with W first and R held
    for address in (0x0014, 0x0144, 0x050C, 0x0640, 0xFFFC):
        resp = await port.write(address, 0xFFFFFFFF, aw_at=3, w_at=0, b_hold=4)
        model.check(resp == SLVERR, f"write of unmapped {address:#06x}: {resp}")
        data, resp = await port.read(address, r_hold=4)
        model.check(resp == SLVERR and data == 0, f"read of unmapped {address:#06x}: {data:#x} {resp}")

    # Issue a refused and an accepted command, with AW and W in either order
    resp = await port.write(reg.COMMAND, reg.OPCODE_TEARDOWN | 9 << 16, aw_at=0, w_at=5, b_hold=6)
    model.check(resp == SLVERR, f"teardown of IDLE 9 by hand: {resp}")
    resp = await port.write(reg.COMMAND, reg.OPCODE_READ | 9 << 16, aw_at=5, w_at=0, b_hold=2)
    model.check(resp == OKAY, f"read command of 9 by hand: {resp}")

    # Offer a read and a write in the same cycles
    for r_hold, b_hold in ((0, 0), (6, 0), (0, 6), (9, 9)):
        value = rng.getrandbits(24)
        write = cocotb.start_soon(port.write(reg.REORDER_WINDOW, value, 0, 0, b_hold))
        read = cocotb.start_soon(port.read(reg.ID, r_hold))
        resp = await write
        data, read_resp = await read
        model.check(resp == OKAY, f"concurrent write: {resp}")
        model.check(read_resp == OKAY and data == reg.ID_VALUE, f"concurrent read of ID: {data:#x}")
        data, _ = await port.read(reg.REORDER_WINDOW)
        model.check(data == value, f"REORDER_WINDOW reads {data:#x} after a concurrent write of "
                    f"{value:#x}")
    port.give_back()
    await ClockCycles(dut.clk, 4)

    # Restore the registers through the bus master, with random B and R backpressure
    env.set_register_backpressure(0.3)
    bus = env.regs["a"]
    for r in reg.register_map(CFG):
        if r.access == "RW":
            await bus.write_ok(r.offset, r.reset)
    for r in reg.register_map(CFG):
        if r.access == "RW" or r.name in ("ID", "VERSION", "CONFIG", "STATUS"):
            value = await bus.read_ok(r.offset)
            model.check(value == r.reset, f"{r.name}: reads {value:#010x} after restoring, "
                        f"expected {r.reset:#010x}")
    model.assert_clean()


def header_defines():
    text = (ROOT / "include" / "isz_regs.h").read_text()
    defines = {}
    for name, value in re.findall(r"#define\s+(ISZ_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", text):
        defines[name] = int(value, 0)
    return defines


def header_mismatches():
    """Differences between the C header and the register map of the specification."""
    header = header_defines()
    problems = []

    def expect(name, value):
        if header.get(name) != value:
            found = header.get(name)
            problems.append(f"{name} is {found if found is None else hex(found)}, the specification "
                            f"gives {value:#x}")

    # Check offsets, and reset values of the parameters
    for r in reg.register_map(CFG):
        if r.name.startswith("CNT"):
            continue
        expect(f"ISZ_{r.name}", r.offset)
        if r.offset >= reg.ACK_COUNT and r.access == "RW" and not r.name.endswith("_RESERVE"):
            expect(f"ISZ_{r.name}_RESET", r.reset)

    # Check the shift and mask of every field, and that the fields cover the writable bits
    for field in reg.FIELDS:
        expect(f"{field.prefix}_SHIFT", field.shift)
        expect(f"{field.prefix}_MASK", field.mask)
    for r in reg.register_map(CFG):
        covered = 0
        for field in reg.fields_of(r.name):
            covered |= field.mask
        if r.access == "RW" and covered != r.mask:
            problems.append(f"{r.name}: fields cover {covered:#x}, writable bits are {r.mask:#x}")

    # Check constants and codes
    for index, name in enumerate(reg.COUNTER_NAMES):
        expect(f"ISZ_CNT_{name}", index)
    for name, value in lay.STATUS_NAMES.items():
        expect(f"ISZ_ST_{value}", name)
    expect("ISZ_CNT_BASE", reg.CNT_BASE)
    expect("ISZ_NUM_COUNTERS", reg.NUM_COUNTERS)
    expect("ISZ_ID_VALUE", reg.ID_VALUE)
    expect("ISZ_VERSION_VALUE", reg.VERSION_VALUE)
    expect("ISZ_RUE_BASE", 0x0300)
    expect("ISZ_RUE_END", 0x03FC)
    expect("ISZ_ERRQ_DEPTH", reg.ERRQ_DEPTH)
    expect("ISZ_ERRQ_CTRL_IRQ_ENABLE_MASK", reg.ERRQ_IRQ_ENABLE)
    expect("ISZ_ERRQ_CTRL_OVERFLOW_MASK", reg.ERRQ_OVERFLOW)
    for name in ("RETRY_LIMIT", "RECLAIMED", "RESYNC_SENT", "RESYNC_RECEIVED", "RESYNC_FAILED"):
        expect(f"ISZ_EQ_{name}", getattr(reg, f"EQ_{name}"))
    for name in ("SETUP", "MODIFY", "TEARDOWN", "READ"):
        expect(f"ISZ_OPCODE_{name}", getattr(reg, f"OPCODE_{name}"))
    expect("ISZ_COMMAND_ERROR_MASK", reg.COMMAND_ERROR)
    expect("ISZ_COMMAND_BUSY_MASK", reg.COMMAND_BUSY)
    for state in ("IDLE", "ACTIVE", "RECLAIMING", "ERROR"):
        expect(f"ISZ_STATE_{state}", getattr(lay, f"CONN_{state}"))
    return problems


# Connection commands


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_commands(dut):
    """Set-up, modify, read and teardown, refused in the wrong state, with their effects at the ports."""
    env = await start_pair(dut, seed=1201)
    model = env.model
    rng = random.Random(1201)
    bus_a, bus_b = env.regs["a"], env.regs["b"]
    env.watchdog_cycles = 100_000
    slow, fast = 7, 19
    slow_peer, fast_peer = peer_of(slow), peer_of(fast)

    # Set up, rewriting the staging registers at once
    cocotb.log.info("set-up of A:%d, staging registers rewritten while BUSY", slow)
    await bus_a.write_ok(reg.CMD_PEER, slow_peer)
    await bus_a.write_ok(reg.CMD_FLAGS, 0)
    await bus_a.write_ok(reg.CMD_CWND, 128 << 16)
    await bus_a.write_ok(reg.CMD_FABRIC_TARGET, 1250)
    await bus_a.write_ok(reg.CMD_ENDPOINT_TARGET, 1250)
    resp = await bus_a.write(reg.COMMAND, reg.OPCODE_SETUP | slow << 16)
    model.check(resp == OKAY, f"set-up of IDLE {slow}: {resp}")
    await bus_a.write_ok(reg.CMD_PEER, 0x7777)
    await bus_a.write_ok(reg.CMD_FLAGS, 1)
    bus_a.forget_staging()
    env.model_set_up("a", slow, slow_peer, False, "b")
    env.model_set_up("b", slow_peer, slow, False, "a")
    await bus_b.set_up(slow_peer, slow, False)
    result = await bus_a.read_connection(slow)
    expected = {"state": lay.CONN_ACTIVE, "ordered": 0, "generation": 1, "peer": slow_peer}
    for name, value in expected.items():
        model.check(result[name] == value, f"A:{slow} after set-up: {name} {result[name]}, "
                    f"expected {value}")
    await env.connect(fast, fast_peer, ordered=False)
    for _ in range(12):
        env.initiator("a").add(slow, lay.OP_PUSH, 512, rng.getrandbits(48))
    await env.wait_traffic_done()
    sent = [p for p in env.transmitted["a"] if p.header.src_conn == slow]
    model.check(sent and all(p.header.dst_conn == slow_peer for p in sent),
                f"A:{slow} sent to {sorted({p.header.dst_conn for p in sent})}, expected {slow_peer}")

    # Modify the targets, which keeps the generation and the traffic
    await bus_a.write_ok(reg.CMD_FABRIC_TARGET, 600)
    await bus_a.write_ok(reg.CMD_ENDPOINT_TARGET, 900)
    bus_a.forget_staging()
    await command_expect(env, "a", reg.OPCODE_MODIFY, slow, True, "modify of ACTIVE")
    result = await bus_a.read_connection(slow)
    model.check(result["generation"] == 1 and result["state"] == lay.CONN_ACTIVE
                and result["peer"] == slow_peer, f"A:{slow} after modify: {result}")
    for _ in range(6):
        env.initiator("a").add(slow, rng.choice((lay.OP_PUSH, lay.OP_PULL)), 300, rng.getrandbits(48))
    await env.finish(last=False)

    # Check commands refused for the state, with the connection ACTIVE and IDLE
    await command_expect(env, "a", reg.OPCODE_SETUP, slow, False, "set-up of ACTIVE")
    await command_expect(env, "a", reg.OPCODE_MODIFY, 30, False, "modify of IDLE")
    await command_expect(env, "a", reg.OPCODE_TEARDOWN, 30, False, "teardown of IDLE")
    await command_expect(env, "a", reg.OPCODE_READ, 30, True, "read of IDLE")

    # Hold a teardown walk in RECLAIMING with completion backpressure
    cocotb.log.info("teardown of A:%d with %d transactions outstanding", fast, 48)
    env.target("b").latency = (10**9, 10**9)
    for index in range(48):
        op = lay.OP_PULL if index % 6 == 5 else lay.OP_PUSH
        env.initiator("a").add(fast, op, 200, rng.getrandbits(48))
    while env.target("b").delivered < env.target("b").answered + 48:
        await ClockCycles(dut.clk, 200)
    completions = env.endpoints["a"].completions
    completions.readiness.probability = 0.0
    await ClockCycles(dut.clk, 4)
    before = completions.completed
    await command_expect(env, "a", reg.OPCODE_TEARDOWN, fast, True, "teardown of ACTIVE")
    model.tear_down("a", fast)
    result = await bus_a.read_connection(fast)
    model.check(result["state"] == lay.CONN_RECLAIMING and result["generation"] == 2,
                f"A:{fast} after teardown with completions held: {result}")
    held = result["state"] == lay.CONN_RECLAIMING
    if held:
        await command_expect(env, "a", reg.OPCODE_SETUP, fast, False, "set-up of RECLAIMING")
        await command_expect(env, "a", reg.OPCODE_MODIFY, fast, False, "modify of RECLAIMING")
        await command_expect(env, "a", reg.OPCODE_TEARDOWN, fast, False, "teardown of RECLAIMING")
        await command_expect(env, "a", reg.OPCODE_READ, fast, True, "read of RECLAIMING")
    env.initiator("a").add(fast, lay.OP_PUSH, 64, rng.getrandbits(48))
    env.initiator("a").add(fast, lay.OP_PULL, 64, rng.getrandbits(48))
    await ClockCycles(dut.clk, 200)
    model.check(completions.completed == before, "completions taken with cpl_ready low")
    completions.readiness.probability = 1.0
    result = await wait_state(env, "a", fast, {lay.CONN_IDLE})
    model.check(result["generation"] == 2, f"A:{fast} IDLE with generation {result['generation']}")
    await ClockCycles(dut.clk, 400)
    torn = completions_of(env, "a", fast, lay.ST_TORN_DOWN)
    not_active = completions_of(env, "a", fast, lay.ST_NOT_ACTIVE)
    cocotb.log.info("A:%d: %d TORN_DOWN and %d NOT_ACTIVE completions", fast, len(torn),
                    len(not_active))
    model.check(len(torn) == 48, f"A:{fast}: {len(torn)} TORN_DOWN completions for 48 outstanding")
    model.check(len(not_active) == 2, f"A:{fast}: {len(not_active)} NOT_ACTIVE for 2 requests in "
                "RECLAIMING")

    # Tear down B's end and let its late answers go stale
    answered = env.target("b").answered
    await command_expect(env, "b", reg.OPCODE_TEARDOWN, fast_peer, True, "teardown of B's end")
    model.tear_down("b", fast_peer)
    await wait_state(env, "b", fast_peer, {lay.CONN_IDLE})
    answer_now(env, "b")
    env.target("b").latency = (4, 40)
    while not env.target("b").idle():
        await ClockCycles(dut.clk, 100)
    stale = env.target("b").answered - answered
    await ClockCycles(dut.clk, 100)
    count = await bus_b.read_ok(reg.counter_address(reg.CNT_STALE_ANSWER))
    model.check(count == stale, f"B: STALE_ANSWER reads {count} after {stale} answers to a "
                "torn-down connection")

    # Set up both ends again, and reclaim one connection
    await env.connect(fast, fast_peer, ordered=True)
    result = await bus_a.read_connection(fast)
    model.check(result["generation"] == 3 and result["ordered"] == 1,
                f"A:{fast} after the second set-up: {result}")
    timeout_ns = 40_000
    await bus_a.write_ok(reg.RECLAIM_TIMEOUT, timeout_ns)
    await bus_a.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    env.target("b").latency = (10**9, 10**9)
    answered = env.target("b").answered
    allow_give_up(env, "a", fast)
    for index in range(5):
        env.initiator("a").add(fast, index % 2, 100, rng.getrandbits(48))
    result = await wait_state(env, "a", fast, {lay.CONN_ERROR})
    model.reclaimed("a", fast)
    model.check(result["generation"] == 4, f"A:{fast} in ERROR with generation {result['generation']}")
    await ClockCycles(dut.clk, 400)
    reclaimed = completions_of(env, "a", fast, lay.ST_RECLAIMED)
    model.check(len(reclaimed) == 5, f"A:{fast}: {len(reclaimed)} RECLAIMED completions of 5")

    # Check that irq follows the queue and IRQ_ENABLE
    count = await bus_a.read_ok(reg.ERRQ_COUNT)
    model.check(count > 0 and dut_irq(env, "a") == 1, f"irq {dut_irq(env, 'a')} with {count} "
                "entries and IRQ_ENABLE set")
    await bus_a.write_ok(reg.ERRQ_CTRL, 0)
    await ClockCycles(dut.clk, 2)
    model.check(dut_irq(env, "a") == 0, "irq high with IRQ_ENABLE clear")
    await bus_a.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    await ClockCycles(dut.clk, 2)
    model.check(dut_irq(env, "a") == 1, "irq low after IRQ_ENABLE was set again")
    entries = await bus_a.error_queue()
    oldest = min(t.accept_ns for t in reclaimed) % lay.TIME_MOD if reclaimed else 0
    mine = [e for e in entries if e[1] == fast]
    model.check([e[:4] for e in mine] == [(reg.EQ_RECLAIMED, fast, 0, 0)],
                f"A:{fast}: error queue {[e[:4] for e in entries]} after a reclaim")
    if mine:
        late = (mine[0][4] - oldest) % lay.TIME_MOD
        model.check(timeout_ns <= late <= timeout_ns + 1000, f"reclaim entry {late} ns after the "
                    f"oldest request, expected {timeout_ns} to {timeout_ns + 1000}")
    await ClockCycles(dut.clk, 2)
    model.check(dut_irq(env, "a") == 0, "irq high after the queue was emptied")
    await command_expect(env, "a", reg.OPCODE_SETUP, fast, False, "set-up of ERROR")
    await command_expect(env, "a", reg.OPCODE_MODIFY, fast, False, "modify of ERROR")
    await command_expect(env, "a", reg.OPCODE_READ, fast, True, "read of ERROR")
    env.initiator("a").add(fast, lay.OP_PUSH, 64, rng.getrandbits(48))
    await ClockCycles(dut.clk, 300)
    model.check(len(completions_of(env, "a", fast, lay.ST_NOT_ACTIVE)) == 3,
                "a request to an ERROR connection did not complete NOT_ACTIVE")
    model.tear_down("a", fast)
    await command_expect(env, "a", reg.OPCODE_TEARDOWN, fast, True, "teardown of ERROR")
    result = await wait_state(env, "a", fast, {lay.CONN_IDLE})
    model.check(result["generation"] == 5, f"A:{fast} IDLE with generation {result['generation']}")

    # Close B's end, then set up both again and run traffic
    await bus_a.write_ok(reg.RECLAIM_TIMEOUT, 10_000_000)
    await bus_b.tear_down(fast_peer)
    model.tear_down("b", fast_peer)
    await wait_state(env, "b", fast_peer, {lay.CONN_IDLE})
    answer_now(env, "b")
    env.target("b").latency = (4, 40)
    while not env.target("b").idle():
        await ClockCycles(dut.clk, 100)
    await env.wait_quiet()
    await env.clear_counters()
    await env.connect(fast, fast_peer, ordered=True)
    for _ in range(20):
        env.initiator("a").add(rng.choice((fast, slow)), rng.choice((lay.OP_PUSH, lay.OP_PULL)), 128,
                               rng.getrandbits(48))
        env.initiator("b").add(rng.choice((fast_peer, slow_peer)), rng.choice((lay.OP_PUSH,
                               lay.OP_PULL)), 128, rng.getrandbits(48))
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_setup_window(dut):
    """A set-up with a congestion window of two packets sends two pushes before the first ACK."""
    env = await start_pair(dut, seed=1251)
    model = env.model
    rng = random.Random(1251)
    conn, peer = 7, peer_of(7)
    env.model_set_up("a", conn, peer, False, "b")
    env.model_set_up("b", peer, conn, False, "a")
    await env.regs["a"].set_up(conn, peer, False, cwnd=2 << 16)
    await env.regs["b"].set_up(peer, conn, False)

    # Record when A's first ACK arrives
    arrivals = []
    plain_rx = env.wire.on_rx

    def on_rx(inst, sender, packet, rx_ns):
        arrivals.append((inst, packet, rx_ns))
        plain_rx(inst, sender, packet, rx_ns)

    env.wire.on_rx = on_rx
    for _ in range(12):
        env.initiator("a").add(conn, lay.OP_PUSH, 512, rng.getrandbits(48))
    await env.wait_traffic_done()
    first_ack = min(rx for inst, packet, rx in arrivals
                    if inst == "a" and packet.is_ack() and packet.header.dst_conn == conn)
    early = [p.header.psn for p in env.transmitted["a"]
             if p.ptype == lay.PT_PUSH and p.header.src_conn == conn and p.sent_ns < first_ack]
    cocotb.log.info("pushes sent before the first ACK: %s", early)
    model.check(0 < len(early) <= 2, f"A:{conn} sent PSNs {early} before its first ACK with a "
                "congestion window of 2 packets")
    await env.finish()


def answer_now(env, name):
    """Make every delivery waiting at a target due at once."""
    target = env.target(name)
    target.eligible = [(env.loop.cycle, sequence, item) for _, sequence, item in target.eligible]
    heapq.heapify(target.eligible)
    for item in (i for fifo in target.fifos.values() for i in fifo):
        item.due = env.loop.cycle


# Error queue


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_error_queue_order(dut):
    """A network that drops two connections' packets from A fills A's error queue in event order."""
    env = await start_pair(dut, seed=1301)
    model = env.model
    rng = random.Random(1301)
    # Allow the longest gap the retransmit timeout allows: with no RTT sample only the timeout
    # resends, and it backs off to 64 x rto_min (256 us at QUICK) before the first give-up
    env.watchdog_cycles = 200_000
    pairs = connection_pairs(4, lambda index: index == 1)
    await env.connect_many(pairs)
    await program(env, "a", QUICK)
    dropped = {pairs[0][0], pairs[1][0]}
    for conn in dropped:
        allow_give_up(env, "a", conn)

    # Drop every packet A sends on the two connections
    plain_send = env.feed.send

    def send(source, packet):
        if source == "a" and packet.header.src_conn in dropped:
            env.feed.dropped += 1
            return
        plain_send(source, packet)

    env.feed.send = send
    bus = env.regs["a"]
    await bus.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    model.check(dut_irq(env, "a") == 0, "irq high with the error queue empty")
    for conn in dropped:
        for index in range(5):
            env.initiator("a").add(conn, lay.OP_PULL if index == 2 else lay.OP_PUSH, 64 * index,
                                   rng.getrandbits(48))
    # Only B pushes on the clean connections, so A's short limits never give up on them
    queue_random(env, rng, pairs[2:], 40, sides="b", pull_fraction=0.0)
    await env.wait_traffic_done()
    for conn in dropped:
        await wait_state(env, "a", conn, {lay.CONN_ERROR})
    await ClockCycles(dut.clk, 400)

    # Check that irq follows the queue and IRQ_ENABLE
    count = await bus.read_ok(reg.ERRQ_COUNT)
    model.check(0 < count < reg.ERRQ_DEPTH, f"ERRQ_COUNT {count}")
    model.check(dut_irq(env, "a") == 1, f"irq low with {count} entries and IRQ_ENABLE set")
    await bus.write_ok(reg.ERRQ_CTRL, 0)
    await ClockCycles(dut.clk, 2)
    model.check(dut_irq(env, "a") == 0, "irq high with IRQ_ENABLE clear")
    await bus.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    await ClockCycles(dut.clk, 2)
    model.check(dut_irq(env, "a") == 1, "irq low after IRQ_ENABLE was set again")
    control = await bus.read_ok(reg.ERRQ_CTRL)
    model.check(control == reg.ERRQ_IRQ_ENABLE, f"ERRQ_CTRL {control:#x} without an overflow")
    entries = await bus.error_queue()
    await ClockCycles(dut.clk, 2)
    model.check(dut_irq(env, "a") == 0, "irq high after every entry was popped")
    cocotb.log.info("A's error queue: %s", [e[:4] for e in entries])

    # Check the entries of each connection against the wire
    for conn in dropped:
        check_event_order(env, conn, [e for e in entries if e[1] == conn])
    others = [e[:4] for e in entries if e[1] not in dropped]
    model.check(not others, f"entries for connections with clean traffic: {others}")

    # Close both ends and run clean traffic again on the same connections
    env.feed.send = plain_send
    await program(env, "a", DEFAULTS)
    for a_conn, b_conn, _ in pairs[:2]:
        await bus.tear_down(a_conn)
        await env.regs["b"].tear_down(b_conn)
        model.tear_down("a", a_conn)
        model.tear_down("b", b_conn)
        await wait_state(env, "a", a_conn, {lay.CONN_IDLE})
        await wait_state(env, "b", b_conn, {lay.CONN_IDLE})
    await env.finish(clean=False, last=False)
    await env.clear_counters()
    await env.connect_many(pairs[:2])
    queue_random(env, rng, pairs, 60)
    await env.finish()


def check_event_order(env, conn, entries):
    model = env.model
    sent = [p for p in env.transmitted["a"] if p.header.src_conn == conn and not p.is_ack()]
    where = f"A:{conn}"
    codes = [e[0] for e in entries]
    stamps = [e[4] for e in entries]
    for earlier, later in zip(stamps, stamps[1:]):
        model.check(lay.time_before_eq(earlier, later), f"{where}: stamps out of order {stamps}")

    # Match RESYNC_SENT entries with the first resync copies on the wire
    first_resyncs = []
    for packet in sent:
        if packet.ptype == lay.PT_RESYNC:
            key = (packet.header.psn, packet.header.rsn)
            if key not in first_resyncs:
                first_resyncs.append(key)
    resync_entries = [(e[2], e[3]) for e in entries if e[0] == reg.EQ_RESYNC_SENT]
    model.check(resync_entries == first_resyncs, f"{where}: RESYNC_SENT entries {resync_entries}, "
                f"first resyncs on the wire {first_resyncs}")

    # Check that each given-up packet's RETRY_LIMIT comes before its resync
    data = {(p.header.psn, p.header.rsn) for p in sent
            if p.ptype in (lay.PT_PUSH, lay.PT_PULL_REQ)}
    limits = [(e[2], e[3]) for e in entries if e[0] == reg.EQ_RETRY_LIMIT]
    for key in limits:
        model.check(key in data, f"{where}: RETRY_LIMIT for {key}, never sent")
        position = entries.index(next(e for e in entries if e[0] == reg.EQ_RETRY_LIMIT
                                      and (e[2], e[3]) == key))
        later = [(e[2], e[3]) for e in entries[position + 1:] if e[0] == reg.EQ_RESYNC_SENT]
        if key in resync_entries:
            model.check(key in later, f"{where}: RESYNC_SENT for {key} before its RETRY_LIMIT")
    exhausted = sorted(t.rsn for t in completions_of(env, "a", conn, lay.ST_RETRY_EXHAUSTED))
    model.check(sorted(rsn for _, rsn in limits) == exhausted, f"{where}: RETRY_LIMIT entries for "
                f"RSNs {sorted(rsn for _, rsn in limits)}, RETRY_EXHAUSTED completions {exhausted}")

    # Check that the first failed resync starts the reclaim and that nothing follows it
    failed = [index for index, code in enumerate(codes) if code == reg.EQ_RESYNC_FAILED]
    reclaims = [index for index, code in enumerate(codes) if code == reg.EQ_RECLAIMED]
    model.check(len(reclaims) == 1, f"{where}: {len(reclaims)} RECLAIMED entries in {codes}")
    if failed and reclaims:
        model.check(failed[0] < reclaims[0], f"{where}: RECLAIMED before the first RESYNC_FAILED "
                    f"({codes})")
        model.check(reclaims[0] == len(codes) - 1, f"{where}: entries after RECLAIMED ({codes})")
        model.check(entries[reclaims[0]][2:4] == (0, 0), f"{where}: RECLAIMED with psn and rsn "
                    f"{entries[reclaims[0]][2:4]}")
    for index in failed:
        key = (entries[index][2], entries[index][3])
        model.check(key in first_resyncs, f"{where}: RESYNC_FAILED for {key}, never resynced")
    total = len(completions_of(env, "a", conn))
    cocotb.log.info("%s: %d entries %s, %d completions", where, len(entries), codes, total)


# Counters


class ManualTarget:
    """Target ULP played by the test: takes deliveries while taking is set, answers from a queue."""

    def __init__(self, ports):
        self.ports = ports
        self.taking = False
        self.ready = 0
        self.deliveries = []
        self.answers = deque()
        self.offered = None
        self.answered = 0
        self.stale_answered = 0

    def idle(self):
        return self.offered is None and not self.answers

    def reset(self):
        self.answers.clear()
        self.offered = None
        self.ports.rsp_valid.set(0)

    def answer(self, dlv, atag=None, ttt_idx=None):
        self.answers.append(dict(ttt_idx=dlv.ttt_idx if ttt_idx is None else ttt_idx,
                                 atag=dlv.atag if atag is None else atag, kind=lay.RSP_SUCCESS,
                                 rnr_delay=0, code=0, handle=0, length=0))

    def drive(self, loop):
        self.ready = 1 if self.taking else 0
        self.ports.dlv_ready.set(self.ready)
        if self.offered is None and self.answers:
            self.offered = self.answers.popleft()
            self.ports.rsp.set(lay.RSP.pack(**self.offered))
        self.ports.rsp_valid.set(1 if self.offered is not None else 0)

    def sample(self, loop, flags):
        if self.offered is not None and flags & FLAG_RSP_READY:
            self.offered = None
            self.answered += 1
        if self.ready and flags & FLAG_DLV_VALID:
            self.deliveries.append(lay.DLV.unpack(self.ports.dlv.value.to_unsigned()))


class ScriptedPeer:
    """Sends packets to instance A as a peer that A's instance B knows nothing about."""

    def __init__(self, env):
        self.env = env
        self.sent = 0

    def data(self, ptype, dst, src, psn, **fields):
        fields.setdefault("rsn", psn)
        fields.setdefault("itt_idx", psn % 64)
        fields.setdefault("t1", self.env.loop.now_ns() % lay.TIME_MOD)
        if ptype in (lay.PT_PUSH, lay.PT_PULL_DATA):
            fields.setdefault("length", 100 + psn % 50)
            fields.setdefault("handle", 0x1000 + psn)
        return parse([lay.HDR_DATA.pack(ptype=ptype, dst_conn=dst, src_conn=src, psn=psn, **fields)],
                     [0])

    def send(self, packet):
        env = self.env
        h = packet.header
        if packet.ptype in (lay.PT_PUSH, lay.PT_PULL_REQ, lay.PT_PULL_DATA):
            flow = env.wire.flow("peer", h.src_conn)
            window = flow.req if packet.ptype == lay.PT_PULL_REQ else flow.data
            window.setdefault(h.psn, Sent(packet.ptype, h.rsn, h.itt_idx, h.length, h.handle, h.code,
                                          env.loop.now_ns()))
        env.feed.sequence += 1
        heapq.heappush(env.feed.queues["a"], (env.loop.cycle, env.feed.sequence, "peer", packet))
        self.sent += 1


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_counters_by_cause(dut):
    """Drops by cause, duplicates, out-of-window arrivals, stale answers and NACKs, counted at A."""
    await counters(dut, hold_deliveries=False)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_delivery_slot_drops(dut):
    """A burst of twenty pushes with deliveries held: sixteen slots, four drops."""
    await counters(dut, hold_deliveries=True, burst=True)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_delivery_slot_drops_spaced(dut):
    """Twenty pushes one at a time with deliveries held: sixteen slots, four drops."""
    await counters(dut, hold_deliveries=True, burst=False)


async def counters(dut, hold_deliveries, burst=False):
    env = await start_pair(dut, seed=1401)
    model = env.model
    bus = env.regs["a"]
    target = ManualTarget(env.endpoints["a"].ports)
    env.endpoints["a"].target = target
    peer = ScriptedPeer(env)
    loose, strict, idle = 20, 40, 60
    loose_peer, strict_peer = 0x101, 0x102
    for conn, peer_id, ordered in ((loose, loose_peer, False), (strict, strict_peer, True)):
        env.model_set_up("a", conn, peer_id, ordered, "peer")
        env.wire.forget_flow("peer", peer_id)
        await bus.set_up(conn, peer_id, ordered)
    await bus.write_ok(reg.CONTROL, 1)

    async def settle():
        await wait_drained(env, "a")
        while not target.idle():
            await ClockCycles(dut.clk, 20)
        await ClockCycles(dut.clk, 200)

    async def take(count):
        target.taking = True
        start = env.loop.cycle
        while len(target.deliveries) < count and env.loop.cycle - start < 5000:
            await ClockCycles(dut.clk, 20)
        await ClockCycles(dut.clk, 100)

    def acknowledge(dlv):
        env.wire.flow("peer", loose_peer if dlv.conn == loose else strict_peer).ackable.add(dlv.psn)
        target.answer(dlv)

    expected = {index: 0 for index in range(reg.NUM_COUNTERS)}

    async def check(step):
        counters = await bus.counters()
        for index, value in expected.items():
            if index in (reg.CNT_TX_PACKETS, reg.CNT_RX_PACKETS, reg.CNT_STALE_RATE,
                         reg.CNT_STALE_TIMER, reg.CNT_NACK_SENT):
                continue
            model.check(counters[index] == value, f"after {step}: {reg.COUNTER_NAMES[index]} reads "
                        f"{counters[index]}, expected {value}")
        cocotb.log.info("after %s: %s", step, ", ".join(
            f"{reg.COUNTER_NAMES[i]} {v}" for i, v in enumerate(counters) if v))
        return counters

    # Send twenty new pushes, one at a time or in a burst with deliveries held
    if not hold_deliveries:
        cocotb.log.info("20 pushes, one at a time")
        target.taking = True
        for psn in range(20):
            peer.send(peer.data(lay.PT_PUSH, loose, loose_peer, psn))
            await wait_drained(env, "a", 50)
        await take(20)
        for dlv in target.deliveries:
            acknowledge(dlv)
        await settle()
        await check("20 pushes")
    else:
        cocotb.log.info("20 pushes %s with the delivery stream held",
                        "in a burst" if burst else "one at a time")
        for psn in range(20):
            peer.send(peer.data(lay.PT_PUSH, loose, loose_peer, psn))
            if not burst:
                await wait_drained(env, "a", 50)
        await settle()
        expected[reg.CNT_RX_DROP_NO_SLOT] = 4
        await check("20 pushes with deliveries held")
        await take(16)
        taken = sorted(d.psn for d in target.deliveries)
        model.check(taken == list(range(16)), f"deliveries of PSNs {taken} after 16 slots, "
                    "expected 0-15")
        for dlv in target.deliveries:
            acknowledge(dlv)
        await settle()
        await ClockCycles(dut.clk, 1000)
        acks = [p for p in env.transmitted["a"] if p.is_ack() and p.header.src_conn == loose]
        if acks:
            last = acks[-1]
            bitmap = last.extension.rcv_bitmap if last.extension else 0
            model.check(last.header.rcv_base == 16 and bitmap == 0, f"ACK after 16 of 20 pushes: "
                        f"{last.describe()} bitmap {bitmap:#x}")
        model.check(acks, "no ACK for 16 answered pushes")

        # Send the dropped four again, which are then new
        for psn in range(16, 20):
            peer.send(peer.data(lay.PT_PUSH, loose, loose_peer, psn))
        await take(20)
        for dlv in target.deliveries[16:]:
            acknowledge(dlv)
        await settle()
        await check("the four dropped pushes again")
        model.assert_clean()
        return
    for dlv in target.deliveries:
        model.check((dlv.conn, dlv.rsn, dlv.length, dlv.handle, dlv.retry) ==
                    (loose, dlv.psn, 100 + dlv.psn % 50, 0x1000 + dlv.psn, 0),
                    f"delivery fields {dlv}")

    # Send duplicates, stale pull data and an arrival above the window
    cocotb.log.info("duplicates, stale pull data and an arrival above the window")
    peer.send(peer.data(lay.PT_PUSH, loose, loose_peer, 3))
    peer.send(peer.data(lay.PT_PUSH, loose, loose_peer, 25))
    await wait_drained(env, "a")
    peer.send(peer.data(lay.PT_PUSH, loose, loose_peer, 25))
    peer.send(peer.data(lay.PT_PULL_DATA, loose, loose_peer, 26, itt_idx=5))
    peer.send(peer.data(lay.PT_PUSH, loose, loose_peer, 20 + lay.DATA_WINDOW + 5))
    await take(21)
    expected[reg.CNT_RX_DUPLICATE] = 3
    expected[reg.CNT_RX_OUT_OF_WINDOW] = 1
    model.check([d.psn for d in target.deliveries[20:]] == [25], "deliveries "
                f"{[d.psn for d in target.deliveries[20:]]} after the duplicates, expected [25]")
    for dlv in target.deliveries[20:]:
        acknowledge(dlv)
    await settle()
    await check("duplicates")

    # Hold, refuse and drop for the hold reserve on the ordered connection
    cocotb.log.info("ordered connection: held, refused and reserve drops")
    peer.send(peer.data(lay.PT_PUSH, strict, strict_peer, 2))
    await wait_drained(env, "a")
    peer.send(peer.data(lay.PT_PUSH, strict, strict_peer, 1))
    await wait_drained(env, "a")
    expected[reg.CNT_RX_DROP_ORDER] = 1
    await bus.write_ok(reg.TTT_ORDER_RESERVE, CFG.pool)
    peer.send(peer.data(lay.PT_PUSH, strict, strict_peer, 3))
    await wait_drained(env, "a")
    expected[reg.CNT_RX_DROP_NO_TTT] = 1
    await bus.write_ok(reg.TTT_ORDER_RESERVE, CFG.pool // 4)
    await check("held, refused and reserve-dropped pushes")
    for psn in (0, 1, 3):
        peer.send(peer.data(lay.PT_PUSH, strict, strict_peer, psn))
        await wait_drained(env, "a", 100)
    await take(25)
    order = [d.rsn for d in target.deliveries if d.conn == strict]
    model.check(order == [0, 1, 2, 3], f"ordered deliveries {order}, expected [0, 1, 2, 3]")
    for dlv in target.deliveries[21:]:
        acknowledge(dlv)
    await settle()
    await check("ordered deliveries")

    # Answer a delivery again, with a wrong tag, and for a free entry
    cocotb.log.info("stale answers")
    first = target.deliveries[0]
    target.answer(first)
    peer.send(peer.data(lay.PT_PUSH, loose, loose_peer, 27))
    await take(26)
    late = target.deliveries[25]
    target.answer(late, atag=late.atag ^ 0x5A)
    acknowledge(late)
    await settle()
    levels = await bus.levels()
    model.check(levels[2] == CFG.pool, f"TTT level {levels[2]} with every delivery answered")
    target.answer(first, ttt_idx=CFG.pool - 1, atag=0x33)
    await settle()
    expected[reg.CNT_STALE_ANSWER] = 3
    await check("stale answers")

    # Send NACKs and resyncs to active and inactive connections, and packets to bad ones
    cocotb.log.info("NACK received and bad connections")
    peer.send(peer.data(lay.PT_NACK, loose, loose_peer, 0, nack_kind=lay.NK_NONE_PENDING, rsn=0,
                        itt_idx=0, t1=0))
    peer.send(peer.data(lay.PT_NACK, idle, loose_peer, 0, nack_kind=lay.NK_NONE_PENDING, rsn=0,
                        itt_idx=0, t1=0))
    peer.send(peer.data(lay.PT_RESYNC, idle, loose_peer, 0, code=lay.PT_PUSH))
    peer.send(peer.data(lay.PT_PUSH, CFG.conns + 44, loose_peer, 30))
    peer.send(peer.data(lay.PT_PUSH, loose, loose_peer + 7, 30))
    await settle()
    expected[reg.CNT_NACK_RECEIVED] = 1
    expected[reg.CNT_RX_DROP_BAD_CONN] = 4
    counters = await check("NACKs and bad connections")

    # Compare the packet and NACK counts with the wire
    await env.wait_quiet()
    counters = await bus.counters()
    nacks = [p.header.nack_kind for p in env.transmitted["a"] if p.ptype == lay.PT_NACK]
    model.check(sorted(nacks) == [lay.NK_OUT_OF_WINDOW, lay.NK_ORDER_WAIT], f"NACKs sent: {nacks}")
    for index, value in ((reg.CNT_NACK_SENT, len(nacks)), (reg.CNT_RX_PACKETS, peer.sent),
                         (reg.CNT_TX_PACKETS, len(env.transmitted["a"]))):
        model.check(counters[index] == value, f"{reg.COUNTER_NAMES[index]} reads {counters[index]}, "
                    f"expected {value}")
    await bus.write_ok(reg.CONTROL, 1)
    counters = await bus.counters()
    model.check(not any(counters), f"counters after CNT_CLEAR: {counters}")
    model.assert_clean()


# Reset


def forget_side(env, name):
    """Apply a reset of one instance to the model, keeping its old state for the peer's checks.

    The old connections and flows move to a ghost instance, so packets and deliveries of the
    old transactions that are still on their way to the peer are checked as before.
    """
    ghost = f"{name}_old_{env.loop.cycle}"
    model = env.model
    wire = env.wire
    for key in [k for k in model.conns if k[0] == name]:
        connection = model.conns.pop(key)
        connection.inst = ghost
        model.conns[(ghost, key[1])] = connection
    for connection in model.conns.values():
        if connection.peer_inst == name:
            connection.peer_inst = ghost
    for txn in model.transactions:
        if txn.target and txn.target[0] == name:
            txn.target = (ghost, txn.target[1])
        if txn.inst == name:
            txn.inst = ghost
    model.transactions = [t for t in model.transactions if t.inst != ghost]
    model.not_active_open = {k: v for k, v in model.not_active_open.items() if k[0] != name}
    for counts in (model.pulls_accepted, model.pull_credits_returned, model.pull_completions,
                   model.not_active_pulls):
        counts[name] = 0
    model.open_ttt = {k: v for k, v in model.open_ttt.items() if k[0] != name}
    for key in [k for k in wire.flows if k[0] == name]:
        wire.flows[(ghost, key[1])] = wire.flows.pop(key)
    wire.itt_holders = {k: v for k, v in wire.itt_holders.items() if k[0] != name}
    wire.tx_packets[name] = 0
    wire.rx_packets[name] = 0
    wire.rx_types = {k: v for k, v in wire.rx_types.items() if k[0] != name}

    # Hand packets already on their way from the reset instance to the ghost
    other = env.feed.other(name)
    queue = [(due, sequence, ghost if source == name else source, packet)
             for due, sequence, source, packet in env.feed.queues[other]]
    heapq.heapify(queue)
    env.feed.queues[other] = queue
    source = env.endpoints[other].packet_source
    if source.current is not None and source.current[0] == name:
        source.current = (ghost, source.current[1])
    return ghost


async def reset_one(env, name, offer=None, hold_cycles=8):
    """Reset one instance of the pair and wait for its init sweep.

    offer(name) is called while the reset is low. It offers transfers that must wait until the
    sweep ends and names the readies that must rise within the bound.
    """
    dut = env.dut
    await FallingEdge(dut.clk)
    getattr(dut, f"{name}_hold_reset").value = 1
    env.endpoints[name].reset()
    ghost = forget_side(env, name)
    env.regs[name].forget_staging()
    env.transmitted[name] = []
    watcher = InitWatcher(env, name, CFG.init_bound, ["arready"])
    env.endpoints[name].watchers = [watcher]
    tasks = offer(name) if offer else []
    await ClockCycles(dut.clk, hold_cycles)
    await FallingEdge(dut.clk)
    getattr(dut, f"{name}_hold_reset").value = 0
    watcher.release_cycle = env.loop.cycle
    watcher.watch.update(["req_ready", "rsp_ready", "awready", "wready"] if offer else [])
    cocotb.log.info("%s reset released at cycle %d", name, env.loop.cycle)
    status = await env.regs[name].read_ok(reg.STATUS)
    env.model.check(status & 1, f"{name}: first STATUS read shows INIT_DONE clear")
    while not watcher.done:
        await ClockCycles(dut.clk, 16)
    cocotb.log.info("%s: readies rose after %s cycles", name,
                    ", ".join(f"{k} {v}" for k, v in sorted(watcher.first_ready.items())))
    env.endpoints[name].watchers = []
    return ghost, tasks


def offer_in_reset(env):
    """Offer a request, a stale answer and a register write while the reset is low."""

    def offer(name):
        endpoint = env.endpoints[name]
        endpoint.initiator.add(5, lay.OP_PULL, 100, 0xABC)
        endpoint.initiator.add(6, lay.OP_PUSH, 200, 0xDEF)
        endpoint.target.offer_stale(3, 1)
        return [cocotb.start_soon(env.regs[name].write(reg.CMD_PEER, 0x5A5A))]

    return offer


async def check_reset_registers(env, name, written):
    """Every register reads its reset value, except those the first accesses changed."""
    model = env.model
    for r in reg.register_map(CFG):
        if r.name.startswith(("CNT", "RES_", "COMMAND")) or r.name.endswith("_LEVEL"):
            continue
        value = await env.regs[name].read_ok(r.offset)
        expected = written.get(r.offset, r.reset)
        model.check(value == expected, f"{name}: {r.name} reads {value:#010x} after reset, expected "
                    f"{expected:#010x}")


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_reset_peer_mid_traffic(dut):
    """Reset B alone in mid-traffic: A's transactions end, then both run clean traffic again."""
    env = await start_pair(dut, seed=1501)
    model = env.model
    rng = random.Random(1501)
    env.watchdog_cycles = 120_000
    pairs = connection_pairs(8, lambda index: index % 2 == 0)
    await env.connect_many(pairs)
    await env.regs["b"].write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    await env.regs["b"].write_ok(reg.ACK_COUNT, 4)
    await env.regs["b"].write_ok(reg.CMD_FLAGS, 1)

    # Fill B's error queue past its depth, so the reset has an overflow and irq to clear
    stray, stray_peer = 200, 0x1FF
    env.model_set_up("b", stray, stray_peer, False, "peer")
    env.wire.forget_flow("peer", stray_peer)
    await env.regs["b"].set_up(stray, stray_peer, False)
    start = env.loop.cycle
    for psn in range(reg.ERRQ_DEPTH + 1):
        beat = lay.HDR_DATA.pack(ptype=lay.PT_RESYNC, dst_conn=stray, src_conn=stray_peer, psn=psn,
                                 rsn=psn, itt_idx=psn % 8, t1=env.loop.now_ns() % lay.TIME_MOD,
                                 code=lay.PT_PUSH)
        env.feed.sequence += 1
        heapq.heappush(env.feed.queues["b"], (start + 20 * psn, env.feed.sequence, "peer",
                                              parse([beat], [0])))
    await wait_drained(env, "b", 1000)
    count = await env.regs["b"].read_ok(reg.ERRQ_COUNT)
    control = await env.regs["b"].read_ok(reg.ERRQ_CTRL)
    model.check(count == reg.ERRQ_DEPTH and control == reg.ERRQ_IRQ_ENABLE | reg.ERRQ_OVERFLOW
                and dut_irq(env, "b") == 1, f"B before its reset: ERRQ_COUNT {count}, ERRQ_CTRL "
                f"{control:#x}, irq {dut_irq(env, 'b')}")

    # Let A give up quickly on what B will lose
    await program(env, "a", dict(QUICK, RECLAIM_TIMEOUT=100_000))
    for a_conn, _, _ in pairs:
        allow_give_up(env, "a", a_conn)
    queue_random(env, rng, pairs, 160)
    await ClockCycles(dut.clk, 3000)
    env.initiator("a").queue.clear()
    open_a = [t for t in model.open_transactions() if t.inst == "a"]
    cocotb.log.info("reset of B in mid-traffic: %s, %d of A's transactions open, %d packets in "
                    "the network", env.progress_line(), len(open_a), env.feed.in_flight())
    _, tasks = await reset_one(env, "b", offer_in_reset(env))

    # Check B after its reset
    for task in tasks:
        resp = await task
        model.check(resp == OKAY, f"B: write offered in reset returned {resp}")
    await ClockCycles(dut.clk, 200)
    await check_reset_registers(env, "b", {reg.CMD_PEER: 0x5A5A})
    for _, b_conn, _ in pairs:
        result = await env.regs["b"].read_connection(b_conn)
        model.check(result["state"] == lay.CONN_IDLE and result["generation"] == 0,
                    f"B:{b_conn} after reset: {result}")
    levels = await env.regs["b"].levels()
    model.check(levels == (CFG.pool,) * 3, f"B: pool levels {levels} after reset")

    # Wait one reclaim timeout for A's transactions to end
    limit = env.loop.cycle + 60_000
    while env.loop.cycle < limit and any(t.completion is None for t in open_a + [
            t for t in model.open_transactions() if t.inst == "a"]):
        await ClockCycles(dut.clk, 500)
    stuck = [t.name() for t in model.open_transactions() if t.inst == "a"]
    model.check(not stuck, f"A: {len(stuck)} transactions open 150 us after the peer's reset, with "
                f"a reclaim timeout of 100 us: {', '.join(stuck[:6])}")

    # Tear A's ends down, which also ends any transaction left open
    for a_conn, _, _ in pairs:
        result = await env.regs["a"].read_connection(a_conn)
        model.check(result["state"] in (lay.CONN_ACTIVE, lay.CONN_ERROR),
                    f"A:{a_conn} in state {result['state']} once its transactions ended")
        model.tear_down("a", a_conn)
        await env.regs["a"].tear_down(a_conn)
    for a_conn, _, _ in pairs:
        await wait_state(env, "a", a_conn, {lay.CONN_IDLE})
    await env.wait_traffic_done()
    await env.wait_quiet()
    statuses = {}
    for txn in open_a:
        statuses[txn.completion.status] = statuses.get(txn.completion.status, 0) + 1
    cocotb.log.info("A's transactions open at the reset ended: %s", ", ".join(
        f"{lay.STATUS_NAMES[k]} {v}" for k, v in sorted(statuses.items())))
    entries = await env.regs["a"].error_queue()
    codes = {e[0] for e in entries}
    model.check(codes <= {reg.EQ_RETRY_LIMIT, reg.EQ_RESYNC_SENT, reg.EQ_RESYNC_FAILED,
                          reg.EQ_RECLAIMED}, f"A: error-queue codes {sorted(codes)}")
    completions = env.endpoints["b"].completions.by_status
    model.check(completions.get(lay.ST_NOT_ACTIVE, 0) == 2, f"B's completions after reset "
                f"{completions}, expected 2 NOT_ACTIVE")
    counters = await env.regs["b"].counters()
    model.check(counters[reg.CNT_STALE_ANSWER] == 1, "B: STALE_ANSWER reads "
                f"{counters[reg.CNT_STALE_ANSWER]} after the answer offered in reset")
    model.check(counters[reg.CNT_TX_PACKETS] == 0, f"B sent {counters[reg.CNT_TX_PACKETS]} packets "
                "with no connection")
    model.check(counters[reg.CNT_RX_DROP_BAD_CONN] == counters[reg.CNT_RX_PACKETS],
                f"B: {counters[reg.CNT_RX_PACKETS]} packets received, "
                f"{counters[reg.CNT_RX_DROP_BAD_CONN]} dropped for their connection")
    model.final_check()

    # Set up the same connections and run traffic to completion
    await program(env, "a", DEFAULTS)
    await env.clear_counters()
    await env.connect_many(pairs)
    for _, b_conn, _ in pairs:
        result = await env.regs["b"].read_connection(b_conn)
        model.check(result["generation"] == 1, f"B:{b_conn} set up with generation "
                    f"{result['generation']}")
    queue_random(env, rng, pairs, 160)
    await env.finish()


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_reset_both_mid_traffic(dut):
    """Reset both in mid-traffic and again during the init sweep, then run clean traffic."""
    env = await start_pair(dut, seed=1601)
    model = env.model
    rng = random.Random(1601)
    pairs = connection_pairs(12, lambda index: index % 3 == 0)
    await env.connect_many(pairs)
    queue_random(env, rng, pairs, 200)
    await ClockCycles(dut.clk, 2500)
    cocotb.log.info("reset of both in mid-traffic: %s, %d packets in the network",
                    env.progress_line(), env.feed.in_flight())

    # Reset both and cut the init sweep short
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    watchers = []
    for name in env.names:
        env.endpoints[name].reset()
        model.reset(name)
        env.regs[name].forget_staging()
        env.transmitted[name] = []
        watcher = InitWatcher(env, name, CFG.init_bound, ["arready"])
        env.endpoints[name].watchers = [watcher]
        watchers.append(watcher)
    env.wire.forget_all()
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for watcher in watchers:
        watcher.release_cycle = env.loop.cycle
    await ClockCycles(dut.clk, 300)

    # Reset again, with transfers offered from the first cycle after it
    first_writes = {}

    def first_access(name):
        endpoint = env.endpoints[name]
        endpoint.initiator.add(5, lay.OP_PULL, 100, 0xABC)
        endpoint.initiator.add(6, lay.OP_PUSH, 200, 0xDEF)
        endpoint.target.offer_stale(3, 1)
        packet = parse([lay.HDR_DATA.pack(ptype=lay.PT_PUSH, dst_conn=7, src_conn=9, length=10)], [0])
        heapq.heappush(env.feed.queues[name], (0, -1, env.feed.other(name), packet))
        first_writes[name] = cocotb.start_soon(env.regs[name].write(reg.CMD_PEER, 0x5A5A))
        return ["req_ready", "rsp_ready", "rx_tready", "awready", "wready"]

    await env.reset(first_access=first_access)
    for name in env.names:
        resp = await first_writes[name]
        model.check(resp == OKAY, f"{name}: first-cycle write returned {resp}")
        env.regs[name].forget_staging()
    await env.wait_traffic_done()
    await env.wait_quiet()
    for name in env.names:
        await check_reset_registers(env, name, {reg.CMD_PEER: 0x5A5A})
        counters = await env.regs[name].counters()
        received = env.wire.rx_packets.get(name, 0)
        for index, value in ((reg.CNT_STALE_ANSWER, 1), (reg.CNT_RX_PACKETS, received),
                             (reg.CNT_RX_DROP_BAD_CONN, received), (reg.CNT_TX_PACKETS, 0)):
            model.check(counters[index] == value, f"{name}: {reg.COUNTER_NAMES[index]} reads "
                        f"{counters[index]} after the first-cycle accesses, expected {value}")
        levels = await env.regs[name].levels()
        model.check(levels == (CFG.pool,) * 3, f"{name}: pool levels {levels} after the reset")
        for a_conn, b_conn, _ in pairs:
            result = await env.regs[name].read_connection(a_conn if name == "a" else b_conn)
            model.check(result["state"] == lay.CONN_IDLE and result["generation"] == 0,
                        f"{name}: connection after reset: {result}")
    model.final_check()
    await env.clear_counters()

    # Set the same connections up again and run traffic to completion
    await env.connect_many(pairs)
    queue_random(env, rng, pairs, 200)
    await env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_start(dut):
    """Start from the random state of the run's Verilator seed, then run traffic to completion."""
    env = await start_pair(dut, seed=1701)
    rng = random.Random(1701)
    pairs = connection_pairs(6, lambda index: index % 2 == 0)
    await env.connect_many(pairs)
    queue_random(env, rng, pairs, 80)
    await env.finish()


# Pytest entries, one build shared by every case

BUILD_NAME = "regreset_pair"

# Verilator seed of the random start state for the cases above. The random-start cases
# cover the other start states.
START_SEED = 7
RANDOM_START_SEEDS = [1, 2, 3, 4, 5, 6]
KNOWN_SEEDS = []

TESTS = [
    "test_register_protocol",
    "test_commands",
    "test_setup_window",
    "test_error_queue_order",
    "test_counters_by_cause",
    "test_delivery_slot_drops",
    "test_delivery_slot_drops_spaced",
    "test_reset_peer_mid_traffic",
    "test_reset_both_mid_traffic",
]
# Known issues: these fail on the design as it stands
KNOWN_ISSUES = {}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


def known_seed(seed):
    table = KNOWN_ISSUES if seed in KNOWN_SEEDS else {}
    return known_issue(table, seed, "test_random_start")


def test_regs_header():
    """The C register header agrees with the specification's register map."""
    problems = header_mismatches()
    assert not problems, "; ".join(problems)


def run_case(testcase, verilator_seed):
    """Build the split-reset pair once and run one case from the given random start state."""
    import fcntl

    from common import runner
    from env.harness import top_sources

    build = runner.BUILD / BUILD_NAME
    build.mkdir(parents=True, exist_ok=True)
    with open(build.parent / f"{BUILD_NAME}.lock", "w") as lock:
        # Cases of one build run one at a time, because they share its folder
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.run(
            "tb_pair",
            "test_regs_reset",
            top_sources() + [str(HERE / "tb_pair.sv")],
            BUILD_NAME,
            testcase=testcase,
            test_dir=str(HERE),
            extra_env={"ISZ_CONNS": str(CFG.conns)},
            plusargs=[f"+verilator+seed+{verilator_seed}"],
        )


@pytest.mark.parametrize("testcase", [known(name) for name in TESTS])
def test_regs_reset(testcase):
    run_case(testcase, START_SEED)


@pytest.mark.parametrize("verilator_seed", [known_seed(seed) for seed in RANDOM_START_SEEDS])
def test_regs_random_start(verilator_seed):
    run_case("test_random_start", verilator_seed)
