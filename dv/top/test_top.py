"""Top-level tests of the transport"""

import heapq
import os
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
from model.wire import parse  # noqa: E402

from env.environment import Environment  # noqa: E402
from env.harness import known_issue, top_sources  # noqa: E402,F401
from env.regbus import OKAY, SLVERR  # noqa: E402

# Keep the AXI library's deprecation notices out of the log
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CFG = reg.CFG_DEFAULT if os.environ.get("ISZ_CONNS") == "2048" else reg.CFG_C256
CYCLE_NS = 2.5


def peer_of(conn):
    """B's connection for A's connection, a permutation so the two IDs differ."""
    return (conn * 37 + 11) % CFG.conns


def connection_pairs(count, ordered):
    """(a_conn, b_conn, ordered) for the first count connections of A."""
    step = max(1, CFG.conns // count)
    pairs = []
    for index in range(count):
        a_conn = (index * step) % CFG.conns
        flag = ordered(index) if callable(ordered) else ordered
        pairs.append((a_conn, peer_of(a_conn), flag))
    return pairs


def random_length(rng):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return lay.MAX_LENGTH
    if pick < 0.3:
        return rng.randint(1, 64)
    return rng.randint(0, lay.MAX_LENGTH)


def queue_random(env, rng, pairs, count, pull_fraction=0.5):
    """Queue count requests over the connections, half from each instance."""
    for _ in range(count):
        a_conn, b_conn, _ = rng.choice(pairs)
        side = rng.choice("ab")
        conn = a_conn if side == "a" else b_conn
        op = lay.OP_PULL if rng.random() < pull_fraction else lay.OP_PUSH
        env.initiator(side).add(conn, op, random_length(rng), rng.getrandbits(48))


def mixed_policy(rng, rnr=0.2, cie=0.15, max_rnr=2):
    """Answer RNR, CIE or success; a request is answered RNR at most max_rnr times."""

    def decide(txn, dlv):
        roll = rng.random()
        rnr_answers = sum(1 for answer in txn.answers if answer.kind == lay.RSP_RNR)
        if roll < rnr and rnr_answers < max_rnr:
            return lay.RSP_RNR, rng.randint(1, 3), 0, 0, 0
        if roll < rnr + cie:
            return lay.RSP_CIE, 0, rng.randint(1, 255), 0, 0
        if dlv.op == lay.OP_PULL:
            return lay.RSP_SUCCESS, 0, 0, rng.getrandbits(48), rng.randint(0, dlv.length)
        return lay.RSP_SUCCESS, 0, 0, 0, 0

    return decide


async def start_pair(dut, seed, **kwargs):
    env = Environment(dut, CFG, seed, pair=True, **kwargs)
    await env.start()
    return env


# Single instance


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_register_map(dut):
    """Reset values, access types, SLVERR, commands, error queue and counters."""
    env = Environment(dut, CFG, seed=101, pair=False)
    await env.start()
    bus = env.regs["u"]
    model = env.model
    regs = reg.register_map(CFG)

    # Check reset values
    cocotb.log.info("reset values of %d registers", len(regs))
    for r in regs:
        value, resp = await bus.read(r.offset)
        model.check(resp == OKAY, f"{r.name}: read returned {resp}")
        model.check(value == r.reset, f"{r.name}: reads {value:#010x} after reset, expected "
                    f"{r.reset:#010x}")
    for offset in (0x0314, 0x0380, 0x03FC):
        resp = await bus.write(offset, 0xFFFFFFFF)
        model.check(resp == OKAY, f"write of rate-update word {offset:#06x}: {resp}")
        value, resp = await bus.read(offset)
        model.check(resp == OKAY and value == 0, f"rate-update word {offset:#06x}: {value:#x} {resp}")

    # Check unmapped addresses
    cocotb.log.info("unmapped addresses")
    for offset in reg.unmapped_samples(CFG):
        value, resp = await bus.read(offset)
        model.check(resp == SLVERR and value == 0, f"read of unmapped {offset:#06x}: {value:#x} {resp}")
        resp = await bus.write(offset, 0xFFFFFFFF)
        model.check(resp == SLVERR, f"write of unmapped {offset:#06x}: {resp}")
    for r in regs:
        if r.access == "RW":
            value = await bus.read_ok(r.offset)
            model.check(value == r.reset, f"{r.name}: changed to {value:#x} by unmapped writes")

    # Check read-write registers
    cocotb.log.info("read-write registers and byte strobes")
    rng = random.Random(5)
    for r in regs:
        if r.access != "RW":
            continue
        for pattern in (0xFFFFFFFF, 0, rng.getrandbits(32), rng.getrandbits(32)):
            await bus.write_ok(r.offset, pattern)
            value = await bus.read_ok(r.offset)
            model.check(value == pattern & r.mask, f"{r.name}: wrote {pattern:#010x}, read "
                        f"{value:#010x}, expected {pattern & r.mask:#010x}")
        await bus.write_ok(r.offset, 0)
        for lane in range(4):
            resp = await bus.write_bytes(r.offset + lane, [0xA5])
            model.check(resp == OKAY, f"{r.name}: byte write returned {resp}")
        value = await bus.read_ok(r.offset)
        model.check(value == 0xA5A5A5A5 & r.mask, f"{r.name}: byte writes give {value:#010x}")
        resp = await bus.write_bytes(r.offset + 2, [0x00])
        value = await bus.read_ok(r.offset)
        model.check(value == 0xA500A5A5 & r.mask, f"{r.name}: strobe 0100 gives {value:#010x}")
        await bus.write_ok(r.offset, r.reset)

    # Check read-only and write-only registers
    cocotb.log.info("read-only and write-only registers")
    for r in regs:
        if r.access == "RO":
            before = await bus.read_ok(r.offset)
            await bus.write_ok(r.offset, ~before & 0xFFFFFFFF)
            after = await bus.read_ok(r.offset)
            model.check(after == before, f"{r.name}: read-only register changed to {after:#x}")
    for offset in (reg.CONTROL, reg.ERRQ_POP):
        await bus.write_ok(offset, 1)
        model.check(await bus.read_ok(offset) == 0, f"write-only {offset:#06x} reads nonzero")

    # Check that address bits [1:0] are ignored
    byte, resp = await bus.read_byte(reg.ID + 3)
    model.check(resp == OKAY and byte == reg.ID_VALUE >> 24, f"ID byte 3 reads {byte:#x}")
    byte, resp = await bus.read_byte(reg.VERSION + 2)
    model.check(resp == OKAY and byte == 0x01, f"VERSION byte 2 reads {byte:#x}")

    # Check ERRQ_CTRL access
    await bus.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE | reg.ERRQ_OVERFLOW)
    value = await bus.read_ok(reg.ERRQ_CTRL)
    model.check(value == reg.ERRQ_IRQ_ENABLE, f"ERRQ_CTRL reads {value:#x} after writing 3")
    await bus.write_ok(reg.ERRQ_CTRL, 0)

    await check_commands(env, bus, model)
    await check_error_queue(env, bus, model)

    # Check that a reset returns registers and connections to their reset state
    cocotb.log.info("reset after register writes")
    await bus.write_ok(reg.CMD_PEER, 0x77)
    await bus.write_ok(reg.ACK_COUNT, 3)
    await bus.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    await env.reset()
    for r in regs:
        value = await bus.read_ok(r.offset)
        model.check(value == r.reset, f"{r.name}: reads {value:#010x} after the second reset")
    result = await bus.read_connection(9)
    model.check(result["state"] == lay.CONN_IDLE and result["generation"] == 0,
                f"connection 9 after reset: {result}")
    model.assert_clean()


async def expect_command(bus, model, opcode, conn, accepted, text):
    resp, value = await bus.command(opcode, conn)
    fields = value & (reg.COMMAND_BUSY - 1) & ~reg.COMMAND_ERROR
    model.check(fields == opcode | conn << 16, f"{text}: COMMAND reads {value:#010x}")
    if accepted:
        model.check(resp == OKAY, f"{text}: command returned {resp}")
        model.check(not value & reg.COMMAND_ERROR, f"{text}: ERROR set")
    else:
        model.check(resp == SLVERR, f"{text}: refused command returned {resp}")
        model.check(value & reg.COMMAND_ERROR, f"{text}: ERROR clear after a refused command")
    return value


async def check_commands(env, bus, model):
    cocotb.log.info("connection commands")
    await bus.write_ok(reg.CMD_PEER, 0x1234)
    await bus.write_ok(reg.CMD_FLAGS, 1)
    await bus.write_ok(reg.CMD_CWND, 128 << 16)
    await bus.write_ok(reg.CMD_FABRIC_TARGET, 1250)
    await bus.write_ok(reg.CMD_ENDPOINT_TARGET, 1250)
    await expect_command(bus, model, reg.OPCODE_SETUP, 5, True, "set-up of IDLE 5")
    env.model.set_up("u", 5, 0x1234, True, "peer")
    result = await bus.read_connection(5)
    expected = {"state": lay.CONN_ACTIVE, "ordered": 1, "generation": 1, "peer": 0x1234}
    for name, value in expected.items():
        model.check(result[name] == value, f"connection 5 after set-up: {name} {result[name]}")
    for name in ("next_psn", "next_req_psn", "peer_rcv_base", "peer_ack_base", "peer_req_base",
                 "rcv_base", "ack_base", "req_base"):
        model.check(result[name] == 0, f"connection 5 after set-up: {name} {result[name]}")

    # Refused commands
    await expect_command(bus, model, reg.OPCODE_SETUP, 5, False, "set-up of ACTIVE 5")
    await expect_command(bus, model, reg.OPCODE_READ, 5, True, "read of 5")
    await expect_command(bus, model, reg.OPCODE_MODIFY, 5, True, "modify of ACTIVE 5")
    result = await bus.read_connection(5)
    model.check(result["generation"] == 1, f"modify changed the generation: {result}")
    await expect_command(bus, model, reg.OPCODE_MODIFY, 6, False, "modify of IDLE 6")
    await expect_command(bus, model, reg.OPCODE_TEARDOWN, 6, False, "teardown of IDLE 6")
    for opcode in (0, 5, 6, 7):
        await expect_command(bus, model, opcode, 5, False, f"opcode {opcode}")
    for conn in [c for c in (CFG.conns, 2047) if CFG.conns <= c < 2048]:
        await expect_command(bus, model, reg.OPCODE_READ, conn, False, f"read of {conn}")
    await expect_command(bus, model, reg.OPCODE_READ, CFG.conns - 1, True, "read of the last")

    # A command refused for BUSY leaves ERROR alone
    await expect_command(bus, model, 0, 5, False, "opcode 0")
    word = reg.OPCODE_READ | 5 << 16
    first = cocotb.start_soon(bus.write(reg.COMMAND, word))
    second = cocotb.start_soon(bus.write(reg.COMMAND, word))
    first_resp = await first
    second_resp = await second
    model.check(first_resp == OKAY, f"first of two commands returned {first_resp}")
    value = await bus.read_ok(reg.COMMAND)
    while value & reg.COMMAND_BUSY:
        value = await bus.read_ok(reg.COMMAND)
    model.check(not value & reg.COMMAND_ERROR, "ERROR set after an accepted command and a second "
                f"one answered {second_resp}")
    cocotb.log.info("back-to-back command answered %s", second_resp)

    # Teardown and set-up again
    await bus.tear_down(5)
    for _ in range(200):
        result = await bus.read_connection(5)
        if result["state"] == lay.CONN_IDLE:
            break
        model.check(result["state"] == lay.CONN_RECLAIMING, f"connection 5 in teardown: {result}")
    model.check(result["state"] == lay.CONN_IDLE, f"connection 5 never IDLE: {result}")
    model.check(result["generation"] == 2, f"teardown left generation {result['generation']}")
    env.model.tear_down("u", 5)
    await expect_command(bus, model, reg.OPCODE_TEARDOWN, 5, False, "teardown of IDLE 5")
    await expect_command(bus, model, reg.OPCODE_SETUP, 5, True, "set-up of 5 again")
    env.model.set_up("u", 5, 0x1234, True, "peer")
    result = await bus.read_connection(5)
    model.check(result["generation"] == 3 and result["state"] == lay.CONN_ACTIVE,
                f"connection 5 after the second set-up: {result}")


def resync_packet(dst, src, psn, t1, code=lay.PT_PUSH):
    beat = lay.HDR_DATA.pack(ptype=lay.PT_RESYNC, dst_conn=dst, src_conn=src, psn=psn, rsn=psn,
                             itt_idx=psn % 8, t1=t1, code=code)
    return parse([beat], [0])


async def check_error_queue(env, bus, model):
    cocotb.log.info("error queue and counters")
    conn, peer = 9, 0x42
    await env.connect_peer(conn, peer, False)
    await bus.write_ok(reg.CONTROL, 1)
    counters = await bus.counters()
    model.check(not any(counters), f"counters after CNT_CLEAR: {counters}")
    sent_before = len(env.transmitted["u"])

    # Close 65 PSNs with resyncs, one more than the queue holds
    first_ns = env.loop.now_ns()
    for psn in range(reg.ERRQ_DEPTH + 1):
        env.feed.inject(resync_packet(conn, peer, psn, (first_ns + psn) % lay.TIME_MOD))
    while env.feed.in_flight() or env.endpoints["u"].packet_source.current:
        await ClockCycles(env.dut.clk, 50)
    await ClockCycles(env.dut.clk, 400)
    counters = await bus.counters()
    cocotb.log.info("after the resyncs: %s", ", ".join(
        f"{reg.COUNTER_NAMES[i]} {v}" for i, v in enumerate(counters) if v))
    count = await bus.read_ok(reg.ERRQ_COUNT)
    model.check(count == reg.ERRQ_DEPTH, f"ERRQ_COUNT {count} after 65 closing resyncs")
    control = await bus.read_ok(reg.ERRQ_CTRL)
    model.check(control == reg.ERRQ_OVERFLOW, f"ERRQ_CTRL {control:#x} after an overflow")
    model.check(dut_irq(env) == 0, "irq high with IRQ_ENABLE clear")
    await bus.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE | 0)
    model.check(await bus.read_ok(reg.ERRQ_CTRL) == reg.ERRQ_IRQ_ENABLE | reg.ERRQ_OVERFLOW,
                "writing 0 to OVERFLOW cleared it")
    model.check(dut_irq(env) == 1, "irq low with entries and IRQ_ENABLE set")

    # Pop the entries in event order
    now = env.loop.now_ns()
    for index in range(reg.ERRQ_DEPTH):
        words = [await bus.read_ok(reg.ERRQ_DATA0 + 4 * i) for i in range(4)]
        entry = (words[0] & 0xF, words[0] >> 16 & 0x7FF, words[1], words[2])
        model.check(entry == (reg.EQ_RESYNC_RECEIVED, conn, index, index),
                    f"error-queue entry {index}: {entry}")
        model.check(words[0] & ~0x07FF000F == 0, f"entry {index}: unused DATA0 bits {words[0]:#x}")
        stamp_age = (now - words[3]) % lay.TIME_MOD
        model.check(stamp_age < (now - first_ns), f"entry {index}: stamp {words[3]} is not "
                    "between the resync and the read")
        await bus.write_ok(reg.ERRQ_POP, 0)
        count = await bus.read_ok(reg.ERRQ_COUNT)
        model.check(count == reg.ERRQ_DEPTH - 1 - index, f"ERRQ_COUNT {count} after pop {index}")
    for i in range(4):
        value = await bus.read_ok(reg.ERRQ_DATA0 + 4 * i)
        model.check(value == 0, f"ERRQ_DATA{i} reads {value:#x} with the queue empty")
    await ClockCycles(env.dut.clk, 2)
    model.check(dut_irq(env) == 0, "irq high with the queue empty")
    await bus.write_ok(reg.ERRQ_POP, 0)
    model.check(await bus.read_ok(reg.ERRQ_COUNT) == 0, "POP on an empty queue changed the count")
    await bus.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE | reg.ERRQ_OVERFLOW)
    model.check(await bus.read_ok(reg.ERRQ_CTRL) == reg.ERRQ_IRQ_ENABLE, "OVERFLOW not cleared by 1")
    await bus.write_ok(reg.ERRQ_CTRL, 0)

    # Dropped packets
    cocotb.log.info("dropped packets")
    bad = [
        resync_packet(10, peer, 0, 0),
        resync_packet(conn, peer + 1, 70, 0),
        parse([lay.HDR_DATA.pack(ptype=9, dst_conn=conn, src_conn=peer)], [0]),
        parse([lay.HDR_DATA.pack(ptype=0, dst_conn=conn, src_conn=peer)], [0]),
        parse([lay.HDR_ACK.pack(ptype=lay.PT_BACK, dst_conn=conn, src_conn=peer), 0], [0, 0]),
        parse([lay.HDR_ACK.pack(ptype=lay.PT_EACK, dst_conn=conn, src_conn=peer)], [0]),
    ]
    for packet in bad:
        env.feed.inject(packet)
    while env.feed.in_flight() or env.endpoints["u"].packet_source.current:
        await ClockCycles(env.dut.clk, 50)
    await ClockCycles(env.dut.clk, 4000)
    counters = await bus.counters()
    acks = len(env.transmitted["u"]) - sent_before
    expected = {
        reg.CNT_RX_PACKETS: reg.ERRQ_DEPTH + 1 + len(bad),
        reg.CNT_RESYNC_RECEIVED: reg.ERRQ_DEPTH + 1,
        reg.CNT_RX_DROP_BAD_CONN: len(bad),
        reg.CNT_TX_PACKETS: acks,
    }
    for index, value in expected.items():
        model.check(counters[index] == value, f"{reg.COUNTER_NAMES[index]} reads {counters[index]}, "
                    f"expected {value}")
    model.check(acks > 0, "no ACK for the closing resyncs")
    last = env.transmitted["u"][-1]
    model.check(last.is_ack() and last.header.rcv_base == reg.ERRQ_DEPTH + 1
                and last.header.ack_base == reg.ERRQ_DEPTH + 1,
                f"last ACK does not cover the 65 resyncs: {last.describe()}")
    await bus.write_ok(reg.CONTROL, 1)
    counters = await bus.counters()
    model.check(not any(counters), f"counters after CNT_CLEAR: {counters}")


def dut_irq(env):
    return env.endpoints["u"].ports.flags >> 6 & 1


# Two instances


async def read_both(env, a_conn, b_conn):
    return await env.regs["a"].read_connection(a_conn), await env.regs["b"].read_connection(b_conn)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_single_push(dut):
    """One push from A to B, answered with success."""
    env = await start_pair(dut, seed=201)
    await env.connect(3, peer_of(3), ordered=False)
    env.initiator("a").add(3, lay.OP_PUSH, 1000, 0x123456789ABC)
    await env.finish()
    a, b = await read_both(env, 3, peer_of(3))
    cocotb.log.info("A connection 3: %s", a)
    cocotb.log.info("B connection %d: %s", peer_of(3), b)
    for name, value in (("next_psn", 1), ("next_req_psn", 0), ("peer_rcv_base", 1),
                        ("peer_ack_base", 1)):
        env.model.check(a[name] == value, f"A after one push: {name} {a[name]}, expected {value}")
    for name, value in (("rcv_base", 1), ("ack_base", 1), ("req_base", 0), ("next_psn", 0)):
        env.model.check(b[name] == value, f"B after one push: {name} {b[name]}, expected {value}")
    env.model.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_single_pull(dut):
    """One pull from A, answered by B with a shorter payload."""
    env = await start_pair(dut, seed=202)
    await env.connect(3, peer_of(3), ordered=False)

    def answer(txn, dlv):
        return lay.RSP_SUCCESS, 0, 0, 0xFEDCBA987654, 1500

    env.target("b").policy = answer
    env.initiator("a").add(3, lay.OP_PULL, 2000, 0x0000DEADBEEF)
    await env.finish()
    txn = env.model.transactions[0]
    env.model.check(txn.completion.length == 1500, f"pull completed with length {txn.completion.length}")
    a, b = await read_both(env, 3, peer_of(3))
    for name, value in (("next_psn", 0), ("next_req_psn", 1), ("peer_req_base", 1), ("rcv_base", 1),
                        ("ack_base", 1)):
        env.model.check(a[name] == value, f"A after one pull: {name} {a[name]}, expected {value}")
    for name, value in (("next_psn", 1), ("req_base", 1), ("peer_rcv_base", 1)):
        env.model.check(b[name] == value, f"B after one pull: {name} {b[name]}, expected {value}")
    env.model.assert_clean()


async def check_order_wait_resends(env, pairs):
    """Check that no copy refused with NK_ORDER_WAIT is resent sooner than rto_min_ns after
    the NACK arrived, and return the number of refusals checked."""
    checked = 0
    data_types = (lay.PT_PUSH, lay.PT_PULL_REQ, lay.PT_PULL_DATA, lay.PT_RESYNC)
    for sender, peer in (("a", "b"), ("b", "a")):
        rto_min = await env.regs[sender].read_ok(reg.RTO_MIN)
        for a_conn, b_conn, _ in pairs:
            conn = a_conn if sender == "a" else b_conn
            arrivals = [n for n in env.wire.flow(sender, conn).nacks if n[0] == lay.NK_ORDER_WAIT]
            sent = [p for p in env.transmitted[sender]
                    if p.ptype in data_types and p.header.src_conn == conn]
            for nack in env.transmitted[peer]:
                h = nack.header
                if nack.ptype != lay.PT_NACK or h.nack_kind != lay.NK_ORDER_WAIT or \
                        h.dst_conn != conn:
                    continue
                rx_ns = next((n[4] for n in arrivals if n[1] == h.psn and n[4] >= nack.sent_ns),
                             None)
                if rx_ns is None:
                    continue
                resend = next((p for p in sent if p.sent_ns > rx_ns and p.header.psn == h.psn and
                               p.header.req_window == h.req_window and p.ptype == h.code), None)
                if resend is None:
                    continue
                checked += 1
                gap = resend.sent_ns - rx_ns
                env.model.check(gap >= rto_min, f"{sender}:{conn} psn {h.psn} resent {gap} ns "
                                f"after its order-wait NACK, rto_min_ns is {rto_min}")
    return checked


async def push_pull(dut, seed, ordered):
    env = await start_pair(dut, seed=seed)
    rng = random.Random(seed)
    pairs = connection_pairs(8, ordered)
    await env.connect_many(pairs)
    for endpoint in env.endpoints.values():
        endpoint.target.latency = (4, 400)
    queue_random(env, rng, pairs, 200)
    await env.finish(last=False)

    # Fill A's data window with pushes that B answers late, then let it drain
    cocotb.log.info("filling the data window of A's connection %d", pairs[0][0])
    env.target("b").latency = (6000, 6200)
    for _ in range(160):
        env.initiator("a").add(pairs[0][0], lay.OP_PUSH, 256, rng.getrandbits(48))
    env.initiator("a").add(pairs[0][0], lay.OP_PULL, 512, rng.getrandbits(48))
    await env.finish()
    peak = env.wire.flow("a", pairs[0][0]).data_window_peak
    cocotb.log.info("data window peak %d of %d PSNs", peak, lay.DATA_WINDOW)
    env.model.check(peak >= lay.DATA_WINDOW - 8, f"the data window never filled (peak {peak})")
    if ordered:
        refusals = await check_order_wait_resends(env, pairs)
        cocotb.log.info("%d order-wait refusals and their resends checked", refusals)
    env.model.assert_clean()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_push_pull_ordered(dut):
    """Pushes and pulls both ways on ordered connections."""
    await push_pull(dut, 301, True)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_push_pull_unordered(dut):
    """Pushes and pulls both ways on unordered connections."""
    await push_pull(dut, 302, False)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_mixed(dut):
    """Random pushes and pulls on many connections, random answer latency, success only."""
    seed = 401
    env = await start_pair(dut, seed=seed)
    rng = random.Random(seed)
    pairs = connection_pairs(96, lambda index: index % 3 == 0)
    await env.connect_many(pairs)
    for endpoint in env.endpoints.values():
        endpoint.target.latency = (1, 1000)
    for wave in range(3):
        queue_random(env, rng, pairs, 300)
        cocotb.log.info("wave %d queued", wave)
        await env.wait_traffic_done()
    await env.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_backpressure(dut):
    """Random backpressure on every output stream and gaps on the request stream."""
    seed = 501
    env = await start_pair(dut, seed=seed)
    rng = random.Random(seed)
    pairs = connection_pairs(24, lambda index: index % 2 == 0)
    await env.connect_many(pairs)
    env.set_backpressure(0.4)
    env.set_register_backpressure(0.5)
    for endpoint in env.endpoints.values():
        endpoint.initiator.gap_probability = 0.3
        endpoint.target.latency = (1, 200)
    queue_random(env, rng, pairs, 400)
    await env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_not_active(dut):
    """Requests to IDLE and torn-down connections complete at once with NOT_ACTIVE."""
    seed = 601
    env = await start_pair(dut, seed=seed)
    rng = random.Random(seed)
    pairs = connection_pairs(4, lambda index: index % 2 == 1)
    await env.connect_many(pairs)
    idle = [conn for conn in (1, 100, CFG.conns - 1) if conn not in [p[0] for p in pairs]]
    for _ in range(60):
        if rng.random() < 0.4:
            conn = rng.choice(idle)
        else:
            conn = rng.choice(pairs)[0]
        op = rng.choice((lay.OP_PUSH, lay.OP_PULL))
        env.initiator("a").add(conn, op, random_length(rng), rng.getrandbits(48))
    await env.finish()
    not_active = [t for t in env.model.transactions if t.not_active]
    cocotb.log.info("%d of %d requests were NOT_ACTIVE", len(not_active), len(env.model.transactions))
    env.model.check(not_active, "no request went to an IDLE connection")

    # Tear one connection down on both ends, then request on it
    a_conn, b_conn, _ = pairs[0]
    await env.regs["a"].tear_down(a_conn)
    await env.regs["b"].tear_down(b_conn)
    for name, conn in (("a", a_conn), ("b", b_conn)):
        for _ in range(200):
            result = await env.regs[name].read_connection(conn)
            if result["state"] == lay.CONN_IDLE:
                break
        env.model.check(result["state"] == lay.CONN_IDLE, f"{name}:{conn} not IDLE after teardown")
        env.model.tear_down(name, conn)
    before = len(env.transmitted["a"])
    for op in (lay.OP_PUSH, lay.OP_PULL, lay.OP_PUSH):
        env.initiator("a").add(a_conn, op, 64, rng.getrandbits(48))
    env.initiator("a").add(pairs[1][0], lay.OP_PUSH, 64, rng.getrandbits(48))
    await env.finish()
    sent = [p.describe() for p in env.transmitted["a"][before:] if p.header.src_conn == a_conn]
    env.model.check(not sent, f"packets sent on a torn-down connection: {sent}")
    env.model.assert_clean()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_answers_rnr_cie(dut):
    """RNR and CIE answers on ordered and unordered connections."""
    seed = 701
    env = await start_pair(dut, seed=seed)
    rng = random.Random(seed)
    pairs = connection_pairs(12, lambda index: index % 2 == 0)
    await env.connect_many(pairs)

    # Shorten the wait before an order-wait resend, so the run stays short
    for name in env.names:
        await env.regs[name].write_ok(reg.RTO_MIN, 5000)
        env.target(name).policy = mixed_policy(random.Random(seed + ord(name)), cie=0.05)
        env.target(name).latency = (4, 300)
    queue_random(env, rng, pairs, 200)
    await env.finish(clean=False, last=False)

    # Each push completed in error was closed by a resync
    for name in env.names:
        entries = await env.regs[name].error_queue()
        cie_pushes = [t for t in env.model.transactions if t.inst == name and t.op == lay.OP_PUSH
                      and t.completion.status == lay.ST_CIE]
        sent = sorted((e[1], e[2], e[3]) for e in entries if e[0] == reg.EQ_RESYNC_SENT)
        expected = sorted((t.conn, t.psn, t.rsn) for t in cie_pushes)
        cocotb.log.info("%s: %d CIE pushes, error queue %s", name, len(cie_pushes),
                        [e[:4] for e in entries])
        env.model.check(sent == expected, f"{name}: RESYNC_SENT entries {sent}, expected {expected}")
        rnr = sum(1 for t in env.model.transactions if t.inst != name
                  for a in t.answers if a.kind == lay.RSP_RNR)
        cocotb.log.info("%s answered RNR %d times, %d forced by order", name, rnr,
                        env.target(name).forced_rnr)
    env.model.assert_clean()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_init_and_first_access(dut):
    """Init bound and transfers offered from the first cycle after each reset, mid-traffic too."""
    seed = 801
    env = Environment(dut, CFG, seed, pair=True)
    rng = random.Random(seed)
    first_writes = {}

    def first_access(name):
        endpoint = env.endpoints[name]

        # Offer a pull and a push to IDLE connections, a stale answer and a packet
        endpoint.initiator.add(5, lay.OP_PULL, 100, 0xABC)
        endpoint.initiator.add(6, lay.OP_PUSH, 200, 0xDEF)
        endpoint.target.offer_stale(3, 1)
        packet = parse([lay.HDR_DATA.pack(ptype=lay.PT_PUSH, dst_conn=7, src_conn=9, length=10)], [0])
        heapq.heappush(env.feed.queues[name], (0, -1, env.feed.other(name), packet))

        # Write a register at once as well; STATUS is read at once by the reset sequence
        first_writes[name] = cocotb.start_soon(env.regs[name].write(reg.CMD_PEER, 0x5A5A))
        return ["req_ready", "rsp_ready", "rx_tready", "awready", "wready"]

    pairs = connection_pairs(16, lambda index: index % 2 == 0)
    await env.start(first_access=first_access)
    await check_first_access(env, first_writes)
    await env.connect_many(pairs)
    queue_random(env, rng, pairs, 100)
    await env.finish(last=False)

    # Reset in the middle of traffic
    queue_random(env, rng, pairs, 200)
    await ClockCycles(dut.clk, 4000)
    cocotb.log.info("reset in mid-traffic: %s, %d packets in the network", env.progress_line(),
                    env.feed.in_flight())
    await env.reset(first_access=first_access)
    await check_first_access(env, first_writes)

    # Packets of the old connections have drained, so set them up again
    await env.connect_many(pairs)
    queue_random(env, rng, pairs, 100)
    await env.finish()


async def check_first_access(env, first_writes):
    model = env.model
    for name in env.names:
        resp = await first_writes.pop(name)
        model.check(resp == OKAY, f"{name}: first-cycle write returned {resp}")
        value = await env.regs[name].read_ok(reg.CMD_PEER)
        model.check(value == 0x5A5A, f"{name}: CMD_PEER reads {value:#x} after the first-cycle write")
        env.regs[name].forget_staging()
    await env.wait_traffic_done()
    await env.wait_quiet()
    for name in env.names:
        counters = await env.regs[name].counters()
        received = env.wire.rx_packets.get(name, 0)
        for index, expected in ((reg.CNT_STALE_ANSWER, 1),
                                (reg.CNT_RX_PACKETS, received),
                                (reg.CNT_RX_DROP_BAD_CONN, received),
                                (reg.CNT_TX_PACKETS, 0)):
            model.check(counters[index] == expected, f"{name}: {reg.COUNTER_NAMES[index]} reads "
                        f"{counters[index]} after the first-cycle accesses, expected {expected}")
        levels = await env.regs[name].levels()
        model.check(levels == (CFG.pool,) * 3, f"{name}: pool levels {levels} after first access")
        cocotb.log.info("%s: first-cycle accesses taken, %d packets dropped for IDLE connections",
                        name, received)
    not_active = [t for t in env.model.transactions if t.not_active and t.completion]
    model.check(len(not_active) == 2 * len(env.names), f"{len(not_active)} NOT_ACTIVE completions")
    model.final_check()
    await env.clear_counters()


# Full size


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_full_size_smoke(dut):
    """A few pushes and pulls with 2,048 connections."""
    seed = 901
    env = await start_pair(dut, seed=seed)
    rng = random.Random(seed)
    pairs = [(0, peer_of(0), False), (1, peer_of(1), True), (CFG.conns - 1, peer_of(CFG.conns - 1), False),
             (1024, peer_of(1024), True)]
    await env.connect_many(pairs)
    queue_random(env, rng, pairs, 60)
    await env.finish()


# Pytest entries, one per harness build

SINGLE_TESTS = ["test_register_map"]
# Known issues: these fail on the design as it stands and are listed in the README
KNOWN_ISSUES = {}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


PAIR_TESTS = [known(name) for name in [
    "test_single_push",
    "test_single_pull",
    "test_push_pull_ordered",
    "test_push_pull_unordered",
    "test_random_mixed",
    "test_backpressure",
    "test_not_active",
    "test_answers_rnr_cie",
    "test_init_and_first_access",
]]
FULL_TESTS = ["test_full_size_smoke"]


def run_harness(toplevel, build_name, testcase, conns, full_size=False):
    from env.harness import run_harness as run_top

    run_top("test_top", toplevel, build_name, testcase, conns, full_size)


@pytest.mark.parametrize("testcase", SINGLE_TESTS)
def test_top_single(testcase):
    run_harness("tb_single", "top_single", testcase, 256)


@pytest.mark.parametrize("testcase", PAIR_TESTS)
def test_top_pair(testcase):
    run_harness("tb_pair", "top_pair", testcase, 256)


@pytest.mark.parametrize("testcase", FULL_TESTS)
def test_top_full(testcase):
    run_harness("tb_pair", "top_full", testcase, 2048, full_size=True)
