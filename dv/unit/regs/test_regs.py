"""Register unit tests."""

import logging
import os
import random
import re
import sys
import warnings
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "rx_proc"))
sys.path.insert(0, str(HERE.parents[1]))

from common import runner  # noqa: E402
from model import registers as reg  # noqa: E402
from svtypes import Package  # noqa: E402

# Keep the AXI library's deprecation notices out of the log
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

P = Package("isz_pkg.sv", "isz_rue_pkg.sv")
T = P.types

CYCLE_NS = 4
CONNS = int(os.environ.get("REGS_CONNS", "256"))
CFG = reg.Config(CONNS)
HEADER = HERE.parents[2] / "include" / "isz_regs.h"

OKAY = 0
SLVERR = 2
IDLE, ACTIVE, RECLAIMING, ERROR = 0, 1, 2, 3
STATE_NAMES = {IDLE: "IDLE", ACTIVE: "ACTIVE", RECLAIMING: "RECLAIMING", ERROR: "ERROR"}

# Segments of ctx_t in seg_mask_t bit order
SEGMENTS = ["ctl", "snd", "peer", "rwin", "rcv", "txn", "cc"]

# Staging registers and the field each one holds
STAGING = {
    "CMD_PEER": reg.CMD_PEER, "CMD_FLAGS": reg.CMD_FLAGS, "CMD_CWND": reg.CMD_CWND,
    "CMD_FABRIC_TARGET": reg.CMD_FABRIC_TARGET, "CMD_ENDPOINT_TARGET": reg.CMD_ENDPOINT_TARGET,
    "CMD_SEND_PSN": reg.CMD_SEND_PSN, "CMD_SEND_REQ_PSN": reg.CMD_SEND_REQ_PSN,
    "CMD_RECV_PSN": reg.CMD_RECV_PSN, "CMD_RECV_REQ_PSN": reg.CMD_RECV_REQ_PSN,
}

# Result registers and the context field each one shows
RESULTS = [
    (reg.RES_NEXT_PSN, "RES_NEXT_PSN", ("snd", "next_psn")),
    (reg.RES_NEXT_REQ_PSN, "RES_NEXT_REQ_PSN", ("snd", "next_req_psn")),
    (reg.RES_PEER_RCV_BASE, "RES_PEER_RCV_BASE", ("peer", "rcv_base")),
    (reg.RES_PEER_ACK_BASE, "RES_PEER_ACK_BASE", ("peer", "ack_base")),
    (reg.RES_PEER_REQ_BASE, "RES_PEER_REQ_BASE", ("peer", "req_base")),
    (reg.RES_RCV_BASE, "RES_RCV_BASE", ("rwin", "rcv_base")),
    (reg.RES_ACK_BASE, "RES_ACK_BASE", ("rwin", "ack_base")),
    (reg.RES_REQ_BASE, "RES_REQ_BASE", ("rwin", "req_base")),
]

# Parameter registers and the field of params_t or rue_param_t that carries each one
PARAM_FIELDS = {
    "ACK_COUNT": ["ack_count"], "ACK_TIMEOUT": ["ack_timeout_ns"],
    "REORDER_WINDOW": ["reorder_window_ns"], "RTO_MIN": ["rto_min_ns"],
    "PROBE_MIN": ["probe_min_ns"], "RETX_LIMIT": ["retx_limit"],
    "LOST_NACK_TIMEOUT": ["lost_nack_timeout_ns"], "RECLAIM_TIMEOUT": ["reclaim_timeout_ns"],
    "DESC_REQ_RESERVE": ["desc_req_reserve"], "ITT_PUSH_RESERVE": ["itt_push_reserve"],
    "TTT_ORDER_RESERVE": ["ttt_order_reserve"],
}
RUE_FIELDS = {
    "RUE_CWND_MIN": [("cwnd_min", 0)], "RUE_CWND_MAX": [("cwnd_max", 0)],
    "RUE_INCREASE": [("additive_increase", 0), ("max_decrease", 16)],
    "RUE_GAIN": [("fabric_gain", 0), ("endpoint_gain", 16)],
    "RUE_FLAGS": [("once_per_rtt", 0)],
}
RUE_SPARE = [0x0314, 0x0318, 0x0380, 0x03FC]

# Error-queue sources
ERRQ_SOURCES = 4


def header_defines():
    text = HEADER.read_text()
    return {name: int(value, 0) for name, value in
            re.findall(r"#define\s+(ISZ_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", text)}


def header_mask(defines, name):
    """Writable bits of a register from the field masks of the C header."""
    group = reg.SHARED_FIELD.get(name, name)
    mask = 0
    for key, value in defines.items():
        if key == f"ISZ_{group}_MASK" or (key.startswith(f"ISZ_{group}_") and key.endswith("_MASK")
                                          and key[len(f"ISZ_{group}_"):-5] in
                                          {f.name for f in reg.fields_of(name)}):
            mask |= value
    return mask


def read_write_registers():
    return [r for r in reg.register_map(CFG) if r.access == "RW"]


def by_name(name):
    return next(r for r in reg.register_map(CFG) if r.name == name)


def field_of(value, width, lsb=0):
    return (value >> lsb) & ((1 << width) - 1)


# Contexts as the store holds them


def pack_ctx(ctx):
    return T["ctx_t"].pack(ctx)


def unpack_ctx(value):
    return T["ctx_t"].unpack(value)


def cc_state(ctx):
    return T["cc_state_t"].unpack(ctx["cc"]["state"])


def merge_segments(old, new, mask):
    for index, name in enumerate(SEGMENTS):
        if mask >> index & 1:
            lsb, width = T["ctx_t"].field_range(name)
            field = ((1 << width) - 1) << lsb
            old = (old & ~field) | (new & field)
    return old


def random_ctx(rng, state, gen=None):
    """A context of random bits in a given state."""
    ctx = unpack_ctx(rng.getrandbits(T["ctx_t"].width))
    ctx["ctl"]["state"] = state
    if gen is not None:
        ctx["ctl"]["gen"] = gen
    return pack_ctx(ctx)


def expected_command(opcode, conn, before, staged):
    """Return (accepted, context after) for a command, from the command tables of the spec."""
    if not 1 <= opcode <= 4 or conn >= CONNS:
        return False, before
    ctx = unpack_ctx(before)
    state = ctx["ctl"]["state"]
    if opcode == reg.OPCODE_SETUP:
        if state != IDLE:
            return False, before
        cc = T["cc_state_t"].pack(
            fabric_cwnd=staged["CMD_CWND"], endpoint_cwnd=staged["CMD_CWND"], last_decrease=0,
            rtt=0, fabric_target=staged["CMD_FABRIC_TARGET"],
            endpoint_target=staged["CMD_ENDPOINT_TARGET"])
        send, send_req = staged["CMD_SEND_PSN"], staged["CMD_SEND_REQ_PSN"]
        recv, recv_req = staged["CMD_RECV_PSN"], staged["CMD_RECV_REQ_PSN"]
        after = unpack_ctx(0)
        after["ctl"].update(state=ACTIVE, ordered=staged["CMD_FLAGS"], peer_conn=staged["CMD_PEER"],
                            gen=(ctx["ctl"]["gen"] + 1) & 0xFF)
        after["snd"].update(next_psn=send, next_req_psn=send_req)
        after["peer"].update(rcv_base=send, ack_base=send, req_base=send_req)
        after["rwin"].update(rcv_base=recv, ack_base=recv, req_base=recv_req)
        after["cc"]["state"] = cc
        return True, pack_ctx(after)
    if opcode == reg.OPCODE_MODIFY:
        if state != ACTIVE:
            return False, before
        cc = cc_state(ctx)
        cc.update(fabric_target=staged["CMD_FABRIC_TARGET"],
                  endpoint_target=staged["CMD_ENDPOINT_TARGET"])
        ctx["cc"]["state"] = T["cc_state_t"].pack(cc)
        return True, pack_ctx(ctx)
    if opcode == reg.OPCODE_TEARDOWN:
        if state in (IDLE, RECLAIMING):
            return False, before
        ctx["ctl"].update(state=RECLAIMING, gen=(ctx["ctl"]["gen"] + 1) & 0xFF)
        return True, pack_ctx(ctx)
    return True, before


def result_words(value):
    """RES_CTL and the result PSNs that show a context."""
    ctx = unpack_ctx(value)
    ctl = ctx["ctl"]
    words = {"RES_CTL": ctl["state"] | ctl["ordered"] << 4 | ctl["gen"] << 8 | ctl["peer_conn"] << 16}
    for _, name, (segment, field) in RESULTS:
        words[name] = ctx[segment][field]
    return words


def describe_ctx(value):
    ctl = unpack_ctx(value)["ctl"]
    return f"{STATE_NAMES[ctl['state']]} gen {ctl['gen']} peer {ctl['peer_conn']:#x}"


# Testbench


class Bench:
    """Drives the context port, status inputs and, by hand or through a bus master, the bus."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.master = None
        self.ctx = {}
        self.errq_offers = deque()
        self.cnt_offers = deque()
        self.acq_ready_rate = 1.0
        self.teardown_ready_rate = 1.0
        self.grant_delay = (1, 3)
        self.hold_acquire = False
        self.reset_log()

    def reset_log(self):
        self.acquires = []
        self.releases = []
        self.teardowns = []
        self.setups = []
        self.lock = None
        self.grant_at = None
        self.last_acq = None
        self.last_teardown = None
        self.b_rises = []
        self.aw_taken = []
        self.w_taken = []
        self.b_pending = False

    async def start(self, master=True, init_cycles=20, release=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CYCLE_NS, unit="ns").start())
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready",
                     "s_axil_rready", "s_axil_awaddr", "s_axil_awprot", "s_axil_wdata",
                     "s_axil_wstrb", "s_axil_araddr", "s_axil_arprot"):
            getattr(dut, name).value = 0
        self.drive_idle_inputs()
        dut.desc_level.value = CFG.pool
        dut.itt_level.value = CFG.pool
        dut.ttt_level.value = CFG.pool
        if master:
            bus = AxiLiteBus.from_prefix(dut, "s_axil")
            for channel in (bus.write.aw, bus.read.ar):
                logging.getLogger(f"cocotb.{channel._entity._name}.{channel._name}").setLevel(logging.WARNING)
            self.master = AxiLiteMaster(bus, dut.clk, dut.rst_n, reset_active_level=False)
        cocotb.start_soon(self.run())
        await self.reset(init_cycles, release)

    def drive_idle_inputs(self):
        dut = self.dut
        dut.init_done.value = 0
        dut.acq_ready.value = 0
        dut.gnt_valid.value = 0
        dut.gnt_conn.value = 0
        dut.gnt_ctx.value = 0
        dut.teardown_ready.value = 0
        dut.cnt.value = 0
        dut.errq_valid.value = 0
        dut.errq.value = 0

    async def reset(self, init_cycles=20, release=True):
        """Reset, then hold init_done low and check that the bus takes nothing meanwhile."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.init_done.value = 0
        self.reset_log()
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(init_cycles):
            await FallingEdge(dut.clk)
            await ReadOnly()
            for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
                assert int(getattr(dut, f"s_axil_{name}").value) == 0, f"s_axil_{name} high before init_done"
            assert int(dut.acq_valid.value) == 0, "acq_valid high before init_done"
            assert int(dut.irq.value) == 0, "irq high after reset"
        if release:
            await FallingEdge(dut.clk)
            dut.init_done.value = 1

    # Clocked model of the store, status inputs and bus monitors

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.drive_status()
            if int(dut.rst_n.value) == 0:
                self.drive_idle_inputs()
                continue
            self.drive_store()
            await ReadOnly()
            self.sample_store()
            self.sample_bus()

    def drive_status(self):
        dut = self.dut
        offers = self.errq_offers.popleft() if self.errq_offers else []
        valid = 0
        packed = 0
        for source, entry in offers:
            valid |= 1 << source
            packed |= T["errq_entry_t"].pack(entry) << (T["errq_entry_t"].width * source)
        dut.errq_valid.value = valid
        dut.errq.value = packed
        dut.cnt.value = self.cnt_offers.popleft() if self.cnt_offers else 0

    def drive_store(self):
        dut = self.dut
        ready = not self.hold_acquire and self.rng.random() < self.acq_ready_rate
        dut.acq_ready.value = int(ready)
        grant = self.lock is not None and self.grant_at is not None and self.cycle >= self.grant_at
        dut.gnt_valid.value = int(grant)
        if grant:
            dut.gnt_conn.value = self.lock
            dut.gnt_ctx.value = self.ctx[self.lock]
            self.grant_at = None
        dut.teardown_ready.value = int(self.rng.random() < self.teardown_ready_rate)

    def sample_store(self):
        dut = self.dut
        acq_valid = int(dut.acq_valid.value)
        acq_conn = int(dut.acq_conn.value)

        # Check the acquire handshake, one lock at a time
        if self.last_acq is not None:
            assert acq_valid and acq_conn == self.last_acq, (
                f"acquire of {self.last_acq} withdrawn before acq_ready (now {acq_valid}, {acq_conn})")
        self.last_acq = None
        if acq_valid:
            assert self.lock is None, f"acquire of {acq_conn} while {self.lock} is held"
            assert acq_conn < CONNS, f"acquire of connection {acq_conn}, above the count {CONNS}"
            if int(dut.acq_ready.value):
                self.ctx.setdefault(acq_conn, random_ctx(self.rng, IDLE, 0))
                self.lock = acq_conn
                self.grant_at = self.cycle + self.rng.randint(*self.grant_delay)
                self.acquires.append((self.cycle, acq_conn))
            else:
                self.last_acq = acq_conn

        # Apply a release to the held context
        if int(dut.rel_valid.value):
            conn = int(dut.rel_conn.value)
            assert self.lock == conn and self.grant_at is None, (
                f"release of {conn} without its grant (lock {self.lock})")
            mask = int(dut.rel_mask.value)
            before = self.ctx[conn]
            self.ctx[conn] = merge_segments(before, int(dut.rel_ctx.value), mask)
            self.releases.append((self.cycle, conn, mask))
            self.lock = None

        # Take the set-up notice, which comes only with a release and names the new generation
        if int(dut.setup_valid.value):
            conn = int(dut.setup_conn.value)
            gen = int(dut.setup_gen.value)
            assert self.releases and self.releases[-1][:2] == (self.cycle, conn), (
                f"set-up of {conn} named without its release")
            released = unpack_ctx(self.ctx[conn])["ctl"]["gen"]
            assert gen == released, f"set-up of {conn} named generation {gen}, released {released}"
            self.setups.append((self.cycle, conn))

        # Check the teardown handshake
        valid = int(dut.teardown_valid.value)
        conn = int(dut.teardown_conn.value)
        if self.last_teardown is not None:
            assert valid and conn == self.last_teardown, (
                f"teardown of {self.last_teardown} withdrawn before teardown_ready")
        self.last_teardown = None
        if valid:
            if int(dut.teardown_ready.value):
                self.teardowns.append((self.cycle, conn))
            else:
                self.last_teardown = conn

    def sample_bus(self):
        dut = self.dut
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            self.aw_taken.append(self.cycle)
        if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
            self.w_taken.append(self.cycle)
        bvalid = int(dut.s_axil_bvalid.value)
        if bvalid and not self.b_pending:
            self.b_rises.append(self.cycle)
        self.b_pending = bvalid and not int(dut.s_axil_bready.value)

    async def wait_idle(self):
        """Wait until every queued status input has been offered."""
        while self.errq_offers or self.cnt_offers:
            await FallingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 3)

    # Bus master accesses

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value):
        response = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)

    async def write_bytes(self, address, data):
        response = await self.master.write(address, bytes(data))
        return int(response.resp)

    async def read_ok(self, address, what=None):
        value, resp = await self.read(address)
        assert resp == OKAY, f"read of {what or hex(address)} returned {resp}"
        return value

    async def write_ok(self, address, value, what=None):
        resp = await self.write(address, value)
        assert resp == OKAY, f"write of {what or hex(address)} returned {resp}"

    def set_backpressure(self, probability):
        """Hold bready and rready low at random, and space the master's AW, W and AR."""
        rng = self.rng

        def pauses():
            while True:
                yield rng.random() < probability

        self.master.write_if.b_channel.set_pause_generator(pauses())
        self.master.read_if.r_channel.set_pause_generator(pauses())
        self.master.write_if.aw_channel.set_pause_generator(pauses())
        self.master.write_if.w_channel.set_pause_generator(pauses())
        self.master.read_if.ar_channel.set_pause_generator(pauses())

    # Outputs that carry the parameters

    def params(self):
        return T["params_t"].unpack(int(self.dut.params.value))

    def rue_params(self):
        return T["rue_param_t"].unpack(int(self.dut.rue_params.value))

    def check_param_outputs(self, values, text):
        """Check params and rue_params against the register values given by name."""
        params = self.params()
        rue = self.rue_params()
        for name, value in values.items():
            for field in PARAM_FIELDS.get(name, []):
                assert params[field] == value, (
                    f"{text}: params.{field} is {params[field]:#x}, {name} holds {value:#x}")
            for field, lsb in RUE_FIELDS.get(name, []):
                width = T["rue_param_t"].field_range(field)[1]
                expect = field_of(value, width, lsb)
                assert rue[field] == expect, (
                    f"{text}: rue_params.{field} is {rue[field]:#x}, {name} holds {value:#x}")


class RawPort:
    """Drives the AXI4-Lite port cycle by cycle, for handshake orders the bus master never makes."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut

    def sig(self, name):
        return getattr(self.dut, "s_axil_" + name)

    def take(self):
        """Hold the bus master's channels in reset, so only this port drives the bus."""
        master = self.bench.master
        for channel in (master.write_if.aw_channel, master.write_if.w_channel,
                        master.write_if.b_channel, master.read_if.ar_channel,
                        master.read_if.r_channel):
            channel.assert_reset(True)
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            self.sig(name).value = 0

    async def write(self, address, data, aw_at=0, w_at=0, b_hold=0, strobe=0xF):
        """One write with AW and W first offered at the given cycles and B held off b_hold cycles."""
        where = f"write of {address:#06x} (AW at {aw_at}, W at {w_at}, B held {b_hold})"
        aw_done = w_done = False
        b_first = None
        b_resp = None
        for cycle in range(400):
            await FallingEdge(self.dut.clk)
            both_taken = aw_done and w_done
            offer_aw = not aw_done and cycle >= aw_at
            offer_w = not w_done and cycle >= w_at
            self.sig("awvalid").value = int(offer_aw)
            self.sig("awaddr").value = address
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
                resp = int(self.sig("bresp").value)
                assert both_taken, f"{where}: bvalid before AW and W were both taken"
                if b_first is None:
                    b_first, b_resp = cycle, resp
                assert resp == b_resp, f"{where}: bresp changed from {b_resp} to {resp} under bready low"
                if ready_b:
                    await FallingEdge(self.dut.clk)
                    self.sig("bready").value = 0
                    self.sig("awvalid").value = 0
                    self.sig("wvalid").value = 0
                    return resp
            else:
                assert b_first is None, f"{where}: bvalid fell before bready rose"
        raise AssertionError(f"{where}: no write response in 400 cycles (AW {aw_done}, W {w_done})")

    async def read(self, address, r_hold=0):
        where = f"read of {address:#06x} (R held {r_hold})"
        ar_done = False
        r_first = None
        r_value = None
        for cycle in range(400):
            await FallingEdge(self.dut.clk)
            taken = ar_done
            offer_ar = not ar_done
            self.sig("arvalid").value = int(offer_ar)
            self.sig("araddr").value = address
            ready_r = r_first is not None and cycle - r_first >= r_hold
            self.sig("rready").value = int(ready_r)
            await ReadOnly()
            if offer_ar and int(self.sig("arready").value):
                ar_done = True
            if int(self.sig("rvalid").value):
                value = (int(self.sig("rdata").value), int(self.sig("rresp").value))
                assert taken, f"{where}: rvalid before AR was taken"
                if r_first is None:
                    r_first, r_value = cycle, value
                assert value == r_value, f"{where}: R changed from {r_value} to {value} under rready low"
                if ready_r:
                    await FallingEdge(self.dut.clk)
                    self.sig("rready").value = 0
                    self.sig("arvalid").value = 0
                    return value
            else:
                assert r_first is None, f"{where}: rvalid fell before rready rose"
        raise AssertionError(f"{where}: no read data in 400 cycles (AR {ar_done})")


# Shared checks


async def check_registers(bench, expect, text):
    """Read every register named in expect and compare."""
    for name, value in expect.items():
        got = await bench.read_ok(by_name(name).offset, name)
        assert got == value, f"{text}: {name} reads {got:#010x}, expected {value:#010x}"


def reset_words():
    return {r.name: r.reset for r in read_write_registers()}


async def stage(bench, staged, values):
    for name, value in values.items():
        await bench.write_ok(STAGING[name], value, name)
        staged[name] = value & by_name(name).mask


async def issue(bench, opcode, conn, staged, text):
    """Write COMMAND and check its response, the store, the walk hand-over and the read-back."""
    if conn < CONNS:
        bench.ctx.setdefault(conn, random_ctx(bench.rng, IDLE, 0))
    before = bench.ctx.get(conn, 0)
    accepted, after = expected_command(opcode, conn, before, staged)
    marks = (len(bench.acquires), len(bench.releases), len(bench.teardowns), len(bench.b_rises),
             len(bench.setups))
    resp = await bench.write(reg.COMMAND, opcode | conn << 16)
    acquires = bench.acquires[marks[0]:]
    releases = bench.releases[marks[1]:]
    teardowns = bench.teardowns[marks[2]:]
    b_rise = bench.b_rises[marks[3]]
    setups = bench.setups[marks[4]:]

    # Check the response and the store
    expect_resp = OKAY if accepted else SLVERR
    assert resp == expect_resp, f"{text}: COMMAND returned {resp}, expected {expect_resp}"
    if conn >= CONNS:
        assert not acquires, f"{text}: connection {conn} acquired, above the count {CONNS}"
    assert len(acquires) <= 1 and len(releases) == len(acquires), (
        f"{text}: {len(acquires)} acquires and {len(releases)} releases")
    if releases:
        assert b_rise > releases[0][0], f"{text}: write response before the release"
    if conn < CONNS:
        now = bench.ctx[conn]
        assert now == after, (f"{text}: context after the command is {describe_ctx(now)}, "
                              f"expected {describe_ctx(after)}, differing bits {now ^ after:#x}")

    # Check the teardown hand-over
    if opcode == reg.OPCODE_TEARDOWN and accepted:
        assert [c for _, c in teardowns] == [conn], f"{text}: teardowns {teardowns}"
        assert b_rise > teardowns[0][0], f"{text}: write response before the walk was taken"
    else:
        assert not teardowns, f"{text}: teardown requested {teardowns}"

    # Check the set-up notice to the scheduler
    if opcode == reg.OPCODE_SETUP and accepted:
        assert [c for _, c in setups] == [conn], f"{text}: set-ups named {setups}"
    else:
        assert not setups, f"{text}: set-up named {setups}"

    # Check COMMAND and the result registers
    command = await bench.read_ok(reg.COMMAND, "COMMAND")
    expect = opcode | conn << 16 | (0 if accepted else reg.COMMAND_ERROR)
    assert command == expect, f"{text}: COMMAND reads {command:#010x}, expected {expect:#010x}"
    if acquires:
        for name, value in result_words(after).items():
            got = await bench.read_ok(by_name(name).offset, name)
            assert got == value, f"{text}: {name} reads {got:#x}, expected {value:#x}"
    return accepted


# Tests


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_values(dut):
    """Reset values of every register, the parameter outputs, and the wait for init_done."""
    bench = Bench(dut, seed=1)
    defines = header_defines()
    regs = reg.register_map(CFG)

    # Check the register map against the C header
    cocotb.log.info("register map of %d registers against %s", len(regs), HEADER.name)
    for r in regs:
        if r.name.startswith("CNT"):
            assert defines["ISZ_CNT_BASE"] + 4 * int(r.name[3:]) == r.offset, r.name
            continue
        assert defines.get(f"ISZ_{r.name}") == r.offset, f"{r.name}: offset differs from the header"
        if r.access == "RW":
            assert header_mask(defines, r.name) == r.mask, f"{r.name}: mask differs from the header"
            reset = defines.get(f"ISZ_{r.name}_RESET")
            if reset is not None:
                assert reset == r.reset, f"{r.name}: reset value differs from the header"

    # Offer a read before init_done, which must wait and then be taken
    await bench.start(release=False)
    first = cocotb.start_soon(bench.read(reg.STATUS))
    for _ in range(30):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.s_axil_arready.value) == 0, "arready high before init_done"
        assert int(dut.s_axil_rvalid.value) == 0, "rvalid high before init_done"
    await FallingEdge(dut.clk)
    dut.init_done.value = 1
    value, resp = await first
    assert resp == OKAY and value == 1, f"first STATUS read: {value:#x} {resp}"
    cocotb.log.info("read offered before init_done taken after it, STATUS reads 1")

    # Check every register and the outputs
    for r in regs:
        value, resp = await bench.read(r.offset)
        assert resp == OKAY, f"{r.name}: read returned {resp}"
        assert value == r.reset, f"{r.name}: reads {value:#010x} after reset, expected {r.reset:#010x}"
    for offset in RUE_SPARE:
        value, resp = await bench.read(offset)
        assert resp == OKAY and value == 0, f"rate-update word {offset:#06x}: {value:#x} {resp}"
    bench.check_param_outputs(reset_words(), "after reset")
    assert int(dut.irq.value) == 0, "irq high after reset"
    cocotb.log.info("%d registers and the parameter outputs hold their reset values", len(regs))

    # Write every read-write register, reset, and check the values again
    rng = random.Random(2)
    for r in read_write_registers():
        await bench.write_ok(r.offset, rng.getrandbits(32) | 1, r.name)
    await bench.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    await bench.reset()
    for r in regs:
        value = await bench.read_ok(r.offset, r.name)
        assert value == r.reset, f"{r.name}: reads {value:#010x} after the second reset"
    bench.check_param_outputs(reset_words(), "after the second reset")
    cocotb.log.info("a second reset returns every register to its reset value")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def read_write(dut):
    """Write and read back every staging and parameter register, whole and by byte lane."""
    bench = Bench(dut, seed=3)
    await bench.start()
    rng = random.Random(4)
    values = reset_words()
    for r in read_write_registers():
        patterns = [0xFFFFFFFF, 0, 0xA5A5A5A5, 0x5A5A5A5A, rng.getrandbits(32), rng.getrandbits(32)]
        for pattern in patterns:
            await bench.write_ok(r.offset, pattern, r.name)
            value = await bench.read_ok(r.offset, r.name)
            assert value == pattern & r.mask, (
                f"{r.name}: wrote {pattern:#010x}, read {value:#010x}, expected {pattern & r.mask:#010x}")
            values[r.name] = value
            bench.check_param_outputs({r.name: value}, f"{r.name} written {pattern:#010x}")

        # Write each byte lane alone
        await bench.write_ok(r.offset, 0, r.name)
        expect = 0
        for lane in rng.sample(range(4), 4):
            byte = rng.randint(1, 255)
            resp = await bench.write_bytes(r.offset + lane, [byte])
            assert resp == OKAY, f"{r.name}: byte write of lane {lane} returned {resp}"
            expect |= byte << (8 * lane)
            value = await bench.read_ok(r.offset, r.name)
            assert value == expect & r.mask, (
                f"{r.name}: lane {lane} written {byte:#04x}, reads {value:#010x}, "
                f"expected {expect & r.mask:#010x}")
        resp = await bench.write_bytes(r.offset + 1, [0, 0])
        expect &= ~0x00FFFF00
        value = await bench.read_ok(r.offset, r.name)
        assert value == expect & r.mask, f"{r.name}: lanes 1 and 2 cleared, reads {value:#010x}"
        await bench.write_ok(r.offset, r.reset, r.name)
        cocotb.log.info("%s: %d patterns and four byte lanes read back", r.name, len(patterns))

    # Check the spare rate-update words
    for offset in RUE_SPARE:
        resp = await bench.write(offset, 0xFFFFFFFF)
        value, read_resp = await bench.read(offset)
        assert resp == OKAY and read_resp == OKAY and value == 0, (
            f"rate-update word {offset:#06x}: write {resp}, reads {value:#x} ({read_resp})")
    await check_registers(bench, reset_words(), "after the spare rate-update words")
    cocotb.log.info("spare rate-update words read zero and ignore writes")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def write_decode(dut):
    """A write to one register leaves every other register unchanged."""
    bench = Bench(dut, seed=5)
    await bench.start()
    rng = random.Random(6)
    regs = read_write_registers()
    expect = reset_words()

    # Write each register with a value of its own, then read all of them
    for r in regs:
        value = rng.getrandbits(32)
        while value & r.mask == expect[r.name]:
            value = rng.getrandbits(32)
        await bench.write_ok(r.offset, value, r.name)
        expect[r.name] = value & r.mask
        await check_registers(bench, expect, f"after writing {r.name}")
        bench.check_param_outputs(expect, f"after writing {r.name}")
    cocotb.log.info("%d registers written one at a time, the others unchanged", len(regs))

    # Write read-only, write-only and unmapped addresses and the spare words
    for r in reg.register_map(CFG):
        if r.access == "RO":
            resp = await bench.write(r.offset, 0xFFFFFFFF)
            assert resp == OKAY, f"write of read-only {r.name} returned {resp}"
    for offset in RUE_SPARE:
        await bench.write_ok(offset, 0xFFFFFFFF)
    for offset in reg.unmapped_samples(CFG):
        resp = await bench.write(offset, rng.getrandbits(32))
        assert resp == SLVERR, f"write of unmapped {offset:#06x} returned {resp}"
        value, resp = await bench.read(offset)
        assert resp == SLVERR and value == 0, f"read of unmapped {offset:#06x}: {value:#x} {resp}"
    await check_registers(bench, expect, "after writes to other addresses")
    bench.check_param_outputs(expect, "after writes to other addresses")
    cocotb.log.info("read-only, spare and %d unmapped addresses leave the registers unchanged",
                    len(reg.unmapped_samples(CFG)))

    # Write each register at its address with bits [1:0] set, by hand
    port = RawPort(bench)
    port.take()
    for r in rng.sample(regs, 8):
        value = rng.getrandbits(32)
        low = rng.randint(1, 3)
        resp = await port.write(r.offset + low, value)
        assert resp == OKAY, f"{r.name} at +{low}: write returned {resp}"
        expect[r.name] = value & r.mask
        for other in regs:
            got, resp = await port.read(other.offset + rng.randint(0, 3))
            assert resp == OKAY and got == expect[other.name], (
                f"after writing {r.name} at +{low}: {other.name} reads {got:#x}, "
                f"expected {expect[other.name]:#x}")
    cocotb.log.info("address bits [1:0] ignored on writes and reads")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def handshakes(dut):
    """AW and W in either order or together, with B and R held, and a read beside a write."""
    bench = Bench(dut, seed=7)
    await bench.start(master=False)
    port = RawPort(bench)
    rng = random.Random(8)
    targets = [by_name(n) for n in ("CMD_PEER", "CMD_FLAGS", "CMD_SEND_PSN", "ACK_TIMEOUT",
                                    "RECLAIM_TIMEOUT", "RUE_GAIN")]

    # Write and read back with every AW and W order and held responses
    cases = [(0, 0, 0), (0, 0, 5), (0, 1, 0), (0, 6, 2), (1, 0, 0), (7, 0, 3), (0, 20, 1),
             (15, 0, 0), (3, 3, 12), (2, 9, 0), (9, 2, 7)]
    for index, (aw_at, w_at, b_hold) in enumerate(cases):
        r = targets[index % len(targets)]
        value = rng.getrandbits(32)
        resp = await port.write(r.offset, value, aw_at, w_at, b_hold)
        assert resp == OKAY, f"{r.name}: case {index} returned {resp}"
        data, resp = await port.read(r.offset, r_hold=index % 4 * 3)
        assert resp == OKAY and data == value & r.mask, (
            f"{r.name}: case {index} reads {data:#x} ({resp}), expected {value & r.mask:#x}")
    cocotb.log.info("%d AW and W orders written and read back with B and R held", len(cases))

    # Write byte lanes with W ahead of AW
    await port.write(reg.CMD_PEER, 0)
    await port.write(reg.CMD_PEER, 0x1234_5678, aw_at=4, w_at=0, strobe=0b0010)
    data, _ = await port.read(reg.CMD_PEER)
    assert data == 0x5600, f"CMD_PEER reads {data:#x} after a strobe-0010 write, expected 0x5600"
    await port.write(reg.CMD_FLAGS, 1, aw_at=0, w_at=3, strobe=0b1110)
    data, _ = await port.read(reg.CMD_FLAGS)
    assert data == 0, f"CMD_FLAGS reads {data:#x} after a write with lane 0 clear"
    await port.write(reg.CMD_FLAGS, 1, aw_at=2, w_at=0, strobe=0b0001)
    data, _ = await port.read(reg.CMD_FLAGS)
    assert data == 1, f"CMD_FLAGS reads {data:#x} after a write of 1 on lane 0"
    cocotb.log.info("byte strobes honoured with W ahead of AW")

    # Access unmapped addresses with W first and R held
    for address in (0x0014, 0x0144, 0x050C, 0x0640, 0xFFFC):
        resp = await port.write(address, 0xFFFFFFFF, aw_at=3, w_at=0, b_hold=4)
        assert resp == SLVERR, f"write of unmapped {address:#06x}: {resp}"
        data, resp = await port.read(address, r_hold=4)
        assert resp == SLVERR and data == 0, f"read of unmapped {address:#06x}: {data:#x} {resp}"
    cocotb.log.info("unmapped addresses return SLVERR under held responses")

    # Offer a read and a write in the same cycles
    for r_hold, b_hold in ((0, 0), (6, 0), (0, 6), (9, 9)):
        value = rng.getrandbits(24)
        write = cocotb.start_soon(port.write(reg.REORDER_WINDOW, value, 0, 0, b_hold))
        read = cocotb.start_soon(port.read(reg.ID, r_hold))
        resp = await write
        data, read_resp = await read
        assert resp == OKAY, f"concurrent write: {resp}"
        assert read_resp == OKAY and data == reg.ID_VALUE, f"concurrent read of ID: {data:#x}"
        data, _ = await port.read(reg.REORDER_WINDOW)
        assert data == value, f"REORDER_WINDOW reads {data:#x} after a concurrent write of {value:#x}"
    cocotb.log.info("reads and writes offered together complete")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_access(dut):
    """Random accesses through the bus master under random back-pressure on every channel."""
    bench = Bench(dut, seed=9)
    await bench.start()
    bench.set_backpressure(0.4)
    rng = random.Random(10)
    regs = read_write_registers()
    expect = reset_words()
    for step in range(1500):
        r = rng.choice(regs)
        if rng.random() < 0.5:
            value = rng.getrandbits(32)
            lanes = rng.choice([None, None, (0, 1), (1, 2), (2, 2), (3, 1), (0, 3)])
            if lanes is None:
                await bench.write_ok(r.offset, value, r.name)
                expect[r.name] = value & r.mask
            else:
                lane, count = lanes
                data = [rng.getrandbits(8) for _ in range(count)]
                resp = await bench.write_bytes(r.offset + lane, data)
                assert resp == OKAY, f"{r.name}: byte write returned {resp}"
                word = expect[r.name]
                for index, byte in enumerate(data):
                    shift = 8 * (lane + index)
                    word = (word & ~(0xFF << shift)) | byte << shift
                expect[r.name] = word & r.mask
        else:
            value = await bench.read_ok(r.offset, r.name)
            assert value == expect[r.name], (
                f"step {step}: {r.name} reads {value:#010x}, expected {expect[r.name]:#010x}")
        if step % 500 == 499:
            cocotb.log.info("random accesses: %d done", step + 1)
    await check_registers(bench, expect, "after the random accesses")
    bench.check_param_outputs(expect, "after the random accesses")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def status_and_counters(dut):
    """Read-only registers, write-only registers, counters, pool levels and CNT_CLEAR."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = random.Random(12)

    # Check that read-only registers ignore writes and write-only ones read zero
    for r in reg.register_map(CFG):
        if r.access != "RO":
            continue
        before = await bench.read_ok(r.offset, r.name)
        await bench.write_ok(r.offset, ~before & 0xFFFFFFFF, r.name)
        after = await bench.read_ok(r.offset, r.name)
        assert after == before, f"{r.name}: read-only register changed from {before:#x} to {after:#x}"
    for offset, name in ((reg.CONTROL, "CONTROL"), (reg.ERRQ_POP, "ERRQ_POP")):
        await bench.write_ok(offset, 0xFFFFFFFF, name)
        value = await bench.read_ok(offset, name)
        assert value == 0, f"write-only {name} reads {value:#x}"
    cocotb.log.info("read-only registers ignore writes, write-only registers read zero")

    # Check the pool levels
    for _ in range(6):
        levels = [rng.randint(0, CFG.pool) for _ in range(3)]
        dut.desc_level.value, dut.itt_level.value, dut.ttt_level.value = levels
        for offset, name, level in zip((reg.DESC_LEVEL, reg.ITT_LEVEL, reg.TTT_LEVEL),
                                       ("DESC_LEVEL", "ITT_LEVEL", "TTT_LEVEL"), levels):
            value = await bench.read_ok(offset, name)
            assert value == level, f"{name} reads {value}, input {level}"
    cocotb.log.info("pool levels read back")

    # Count random events on every counter
    counts = [0] * reg.NUM_COUNTERS
    for _ in range(400):
        pulses = rng.getrandbits(reg.NUM_COUNTERS) & rng.getrandbits(reg.NUM_COUNTERS)
        bench.cnt_offers.append(pulses)
        for index in range(reg.NUM_COUNTERS):
            counts[index] += pulses >> index & 1
    await bench.wait_idle()
    for index in range(reg.NUM_COUNTERS):
        value = await bench.read_ok(reg.counter_address(index), f"CNT{index}")
        assert value == counts[index], f"CNT{index} reads {value}, expected {counts[index]}"
    cocotb.log.info("16 counters counted %d events", sum(counts))

    # Check that CONTROL clears the counters on a 1 only
    await bench.write_ok(reg.CONTROL, 0, "CONTROL")
    for index in range(reg.NUM_COUNTERS):
        value = await bench.read_ok(reg.counter_address(index), f"CNT{index}")
        assert value == counts[index], f"CNT{index} reads {value} after CONTROL written 0"
    await bench.write_ok(reg.CONTROL, 1, "CONTROL")
    for index in range(reg.NUM_COUNTERS):
        value = await bench.read_ok(reg.counter_address(index), f"CNT{index}")
        assert value == 0, f"CNT{index} reads {value} after CNT_CLEAR"
    bench.cnt_offers.extend([1 << 3, 1 << 3 | 1 << 15, 0, 1 << 15])
    await bench.wait_idle()
    assert await bench.read_ok(reg.counter_address(3)) == 2, "CNT3 after two events"
    assert await bench.read_ok(reg.counter_address(15)) == 2, "CNT15 after two events"
    cocotb.log.info("CNT_CLEAR clears every counter, and counting resumes")


def errq_entry(rng, serial):
    return {"code": rng.randint(1, 5), "conn": rng.randrange(CONNS), "psn": rng.getrandbits(24),
            "rsn": rng.getrandbits(24), "stamp": serial}


async def read_head(bench):
    words = []
    for offset in (reg.ERRQ_DATA0, reg.ERRQ_DATA1, reg.ERRQ_DATA2, reg.ERRQ_DATA3):
        words.append(await bench.read_ok(offset))
    return words


def entry_words(entry):
    return [entry["code"] | entry["conn"] << 16, entry["psn"], entry["rsn"], entry["stamp"]]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def error_queue(dut):
    """Error-queue count, head, POP, IRQ_ENABLE and the write-one-to-clear OVERFLOW."""
    bench = Bench(dut, seed=13)
    await bench.start()
    rng = random.Random(14)

    # Check the empty queue
    assert await bench.read_ok(reg.ERRQ_COUNT) == 0, "ERRQ_COUNT after reset"
    assert await read_head(bench) == [0, 0, 0, 0], "head of the empty queue"
    await bench.write_ok(reg.ERRQ_POP, 0, "ERRQ_POP")
    assert await bench.read_ok(reg.ERRQ_COUNT) == 0, "ERRQ_COUNT after a POP of the empty queue"
    await bench.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    assert int(dut.irq.value) == 0, "irq high with an empty queue"

    # Queue entries one or several a cycle, up to the depth
    groups = []
    serial = 0
    total = 0
    while total < reg.ERRQ_DEPTH:
        size = min(rng.choice([1, 1, 2, 3, 4]), reg.ERRQ_DEPTH - total)
        sources = rng.sample(range(ERRQ_SOURCES), size)
        group = []
        for source in sources:
            serial += 1
            group.append((source, errq_entry(rng, serial)))
        groups.append(group)
        bench.errq_offers.append(group)
        bench.errq_offers.extend([[]] * rng.randint(0, 2))
        total += size
    await bench.wait_idle()
    count = await bench.read_ok(reg.ERRQ_COUNT)
    assert count == reg.ERRQ_DEPTH, f"ERRQ_COUNT reads {count} after {total} entries"
    control = await bench.read_ok(reg.ERRQ_CTRL)
    assert control == reg.ERRQ_IRQ_ENABLE, f"ERRQ_CTRL reads {control:#x} with a full queue"
    assert int(dut.irq.value) == 1, "irq low with entries queued and IRQ_ENABLE set"
    cocotb.log.info("%d entries queued in %d groups", total, len(groups))

    # Overflow the full queue, then clear OVERFLOW with a 0 (no effect) and a 1
    bench.errq_offers.append([(s, errq_entry(rng, 1000 + s)) for s in range(ERRQ_SOURCES)])
    bench.errq_offers.append([(1, errq_entry(rng, 2000))])
    await bench.wait_idle()
    count = await bench.read_ok(reg.ERRQ_COUNT)
    assert count == reg.ERRQ_DEPTH, f"ERRQ_COUNT reads {count} after the overflow"
    control = await bench.read_ok(reg.ERRQ_CTRL)
    assert control == reg.ERRQ_IRQ_ENABLE | reg.ERRQ_OVERFLOW, f"ERRQ_CTRL reads {control:#x} after overflow"
    await bench.write_bytes(reg.ERRQ_CTRL + 1, [0xFF, 0xFF, 0xFF])
    control = await bench.read_ok(reg.ERRQ_CTRL)
    assert control == reg.ERRQ_IRQ_ENABLE | reg.ERRQ_OVERFLOW, (
        f"ERRQ_CTRL reads {control:#x} after a write with lane 0 clear")
    await bench.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    control = await bench.read_ok(reg.ERRQ_CTRL)
    assert control == reg.ERRQ_IRQ_ENABLE | reg.ERRQ_OVERFLOW, (
        f"ERRQ_CTRL reads {control:#x} after writing 0 to OVERFLOW")
    await bench.write_ok(reg.ERRQ_CTRL, reg.ERRQ_OVERFLOW)
    control = await bench.read_ok(reg.ERRQ_CTRL)
    assert control == 0, f"ERRQ_CTRL reads {control:#x} after writing 1 to OVERFLOW and 0 to IRQ_ENABLE"
    assert int(dut.irq.value) == 0, "irq high with IRQ_ENABLE clear"
    await bench.write_ok(reg.ERRQ_CTRL, reg.ERRQ_IRQ_ENABLE)
    cocotb.log.info("OVERFLOW set by a full queue, kept by a 0 and cleared by a 1")

    # Read and pop every entry, in cycle order and in any order within a cycle
    popped = 0
    for group in groups:
        left = [entry for _, entry in group]
        while left:
            words = await read_head(bench)
            match = [entry for entry in left if entry_words(entry) == words]
            assert match, (f"head {[hex(w) for w in words]} is not one of the entries of its "
                           f"cycle {[entry_words(e) for e in left]}")
            left.remove(match[0])
            count = await bench.read_ok(reg.ERRQ_COUNT)
            assert count == reg.ERRQ_DEPTH - popped, f"ERRQ_COUNT reads {count} before pop {popped}"
            assert int(dut.irq.value) == 1, "irq low with entries queued"
            lane = rng.randrange(4)
            resp = await bench.write_bytes(reg.ERRQ_POP + lane, [0])
            assert resp == OKAY, f"ERRQ_POP by lane {lane} returned {resp}"
            popped += 1
    assert await bench.read_ok(reg.ERRQ_COUNT) == 0, "ERRQ_COUNT after popping every entry"
    assert await read_head(bench) == [0, 0, 0, 0], "head after popping every entry"
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq high with an empty queue"
    cocotb.log.info("%d entries read and popped in order, the lost ones absent", popped)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def commands(dut):
    """Set-up, modify, teardown and read commands with their staged fields, refusals included."""
    bench = Bench(dut, seed=15)
    await bench.start()
    bench.acq_ready_rate = 0.5
    bench.teardown_ready_rate = 0.3
    bench.grant_delay = (1, 6)
    rng = random.Random(16)
    staged = {name: 0 for name in STAGING}

    # Seed the store with connections in every state
    conns = rng.sample(range(CONNS), 12)
    states = [IDLE, IDLE, IDLE, ACTIVE, ACTIVE, RECLAIMING, ERROR, IDLE, ACTIVE, ERROR, IDLE, IDLE]
    for conn, state in zip(conns, states):
        bench.ctx[conn] = random_ctx(rng, state, gen=rng.choice([0, 0xFF, rng.getrandbits(8)]))

    # Set up without writing the staging registers, so every window starts at PSN 0
    conn = conns[0]
    assert await issue(bench, reg.OPCODE_SETUP, conn, staged, "set-up with reset staging")
    cocotb.log.info("set-up of %d with the reset staging values: %s", conn,
                    describe_ctx(bench.ctx[conn]))

    # Set up with every staged field, ordered and unordered
    for index, conn in enumerate(conns[1:3]):
        values = {
            "CMD_PEER": rng.getrandbits(16), "CMD_FLAGS": index, "CMD_CWND": rng.getrandbits(24),
            "CMD_FABRIC_TARGET": rng.getrandbits(14), "CMD_ENDPOINT_TARGET": rng.getrandbits(14),
            "CMD_SEND_PSN": rng.getrandbits(24), "CMD_SEND_REQ_PSN": rng.getrandbits(24),
            "CMD_RECV_PSN": rng.getrandbits(24), "CMD_RECV_REQ_PSN": 0xFFFFFF - index,
        }
        await stage(bench, staged, values)
        assert await issue(bench, reg.OPCODE_SETUP, conn, staged, f"set-up of {conn}")
        await check_registers(bench, dict(staged), "staging registers after a set-up")
        cocotb.log.info("set-up of %d: %s", conn, describe_ctx(bench.ctx[conn]))

    # Set up with the flag and the PSNs written by byte lanes and reserved bits set
    conn = conns[7]
    await bench.write_ok(reg.CMD_FLAGS, 0xFFFFFFFE, "CMD_FLAGS")
    await bench.write_bytes(reg.CMD_FLAGS, [0x01])
    await bench.write_bytes(reg.CMD_SEND_PSN + 2, [0xAB])
    await bench.write_ok(reg.CMD_RECV_PSN, 0xFF00_0001, "CMD_RECV_PSN")
    await bench.write_ok(reg.CMD_CWND, 0xFFFF_FFFF, "CMD_CWND")
    staged["CMD_FLAGS"] = 1
    staged["CMD_SEND_PSN"] = (staged["CMD_SEND_PSN"] & 0x00FFFF) | 0xAB0000
    staged["CMD_RECV_PSN"] = 1
    staged["CMD_CWND"] = 0xFFFFFF
    await check_registers(bench, dict(staged), "staging registers after byte writes")
    assert await issue(bench, reg.OPCODE_SETUP, conn, staged, f"set-up of {conn} after byte writes")
    assert unpack_ctx(bench.ctx[conn])["ctl"]["ordered"] == 1, "ordered flag not set up"
    cocotb.log.info("set-up of %d with byte-lane staging: %s", conn, describe_ctx(bench.ctx[conn]))

    # Refuse a second set-up, and set-ups of RECLAIMING and ERROR connections
    for conn, text in ((conns[1], "second set-up"), (conns[5], "set-up of RECLAIMING"),
                       (conns[6], "set-up of ERROR")):
        assert not await issue(bench, reg.OPCODE_SETUP, conn, staged, text)
    cocotb.log.info("set-ups of connections that are not IDLE refused")

    # Modify the targets of ACTIVE connections and refuse the others
    for conn in (conns[3], conns[1]):
        await stage(bench, staged, {"CMD_FABRIC_TARGET": rng.getrandbits(14),
                                    "CMD_ENDPOINT_TARGET": rng.getrandbits(14),
                                    "CMD_CWND": rng.getrandbits(24), "CMD_PEER": rng.getrandbits(16)})
        assert await issue(bench, reg.OPCODE_MODIFY, conn, staged, f"modify of {conn}")
    for conn in (conns[10], conns[5], conns[6]):
        assert not await issue(bench, reg.OPCODE_MODIFY, conn, staged, f"modify of {conn}")
    cocotb.log.info("modify of ACTIVE connections writes the targets only, others refused")

    # Read connections in every state
    for conn in conns:
        assert await issue(bench, reg.OPCODE_READ, conn, staged, f"read of {conn}")
    cocotb.log.info("read commands of %d connections", len(conns))

    # Tear down ACTIVE and ERROR connections and refuse IDLE and RECLAIMING ones
    for conn in (conns[4], conns[6], conns[2]):
        assert await issue(bench, reg.OPCODE_TEARDOWN, conn, staged, f"teardown of {conn}")
        assert await issue(bench, reg.OPCODE_READ, conn, staged, f"read after teardown of {conn}")
    for conn in (conns[4], conns[5], conns[11]):
        assert not await issue(bench, reg.OPCODE_TEARDOWN, conn, staged, f"teardown of {conn}")
    cocotb.log.info("teardowns handed to the walk, refusals for IDLE and RECLAIMING")

    # Refuse unknown opcodes and connections above the count
    for opcode in (0, 5, 6, 7):
        assert not await issue(bench, opcode, conns[3], staged, f"opcode {opcode}")
    if CONNS < 2048:
        for conn in (CONNS, 2047):
            assert not await issue(bench, reg.OPCODE_READ, conn, staged, f"read of {conn}")
            assert not await issue(bench, reg.OPCODE_SETUP, conn, staged, f"set-up of {conn}")
    assert await issue(bench, reg.OPCODE_READ, conns[3], staged, "read after refusals")
    cocotb.log.info("unknown opcodes and connections above %d refused, ERROR cleared after", CONNS)

    # Set up a connection again after its walk has set it IDLE
    conn = conns[2]
    ctx = unpack_ctx(bench.ctx[conn])
    ctx["ctl"]["state"] = IDLE
    bench.ctx[conn] = pack_ctx(ctx)
    await stage(bench, staged, {"CMD_SEND_PSN": 0xFFFFFF, "CMD_RECV_REQ_PSN": 7})
    assert await issue(bench, reg.OPCODE_SETUP, conn, staged, f"second set-up of {conn}")
    cocotb.log.info("set-up after the walk: %s", describe_ctx(bench.ctx[conn]))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def command_busy(dut):
    """BUSY while a command waits for its grant, and no other write taken meanwhile."""
    bench = Bench(dut, seed=17)
    await bench.start()
    rng = random.Random(18)
    staged = {name: 0 for name in STAGING}
    conn = 5
    bench.ctx[conn] = random_ctx(rng, ACTIVE, gen=3)

    for opcode in (reg.OPCODE_READ, reg.OPCODE_TEARDOWN):
        # Hold the acquire or the walk, then write COMMAND and another register behind it
        if opcode == reg.OPCODE_TEARDOWN:
            bench.teardown_ready_rate = 0.0
        else:
            bench.hold_acquire = True
        before = bench.ctx[conn]
        accepted, after = expected_command(opcode, conn, before, staged)
        marks = (len(bench.aw_taken), len(bench.w_taken), len(bench.b_rises))
        command = cocotb.start_soon(bench.write(reg.COMMAND, opcode | conn << 16))
        await ClockCycles(dut.clk, 10)
        other = cocotb.start_soon(bench.write(reg.CMD_PEER, 0x1234))

        # Read COMMAND while the write waits
        for _ in range(3):
            value = await bench.read_ok(reg.COMMAND, "COMMAND")
            expect = reg.COMMAND_BUSY | opcode | conn << 16
            assert value == expect, f"COMMAND reads {value:#010x} while the command waits, expected {expect:#010x}"
        await ClockCycles(dut.clk, 40)
        assert not command.done() and not other.done(), "a write completed while the command waits"
        assert len(bench.aw_taken) - marks[0] == 1 and len(bench.w_taken) - marks[1] == 1, (
            "a second write was taken while the command waits")
        assert len(bench.b_rises) == marks[2], "write response before the command finished"
        cocotb.log.info("opcode %d: BUSY read back, second write held for 50 cycles", opcode)

        # Let the command finish, then the held write
        bench.hold_acquire = False
        bench.teardown_ready_rate = 1.0
        assert await command == OKAY, f"opcode {opcode} returned an error"
        assert await other == OKAY, "held CMD_PEER write returned an error"
        assert bench.ctx[conn] == after, f"opcode {opcode}: context {describe_ctx(bench.ctx[conn])}"
        value = await bench.read_ok(reg.COMMAND, "COMMAND")
        assert value == opcode | conn << 16, f"COMMAND reads {value:#010x} after the command"
        assert await bench.read_ok(reg.CMD_PEER) == 0x1234, "held CMD_PEER write lost"
        await bench.write_ok(reg.CMD_PEER, 0)
    cocotb.log.info("commands finished and the held writes taken after them")

    # Queue a second command behind a held one, which waits and is not refused
    bench.ctx[6] = random_ctx(rng, IDLE, gen=9)
    bench.hold_acquire = True
    first = cocotb.start_soon(bench.write(reg.COMMAND, reg.OPCODE_READ | conn << 16))
    await ClockCycles(dut.clk, 10)
    second = cocotb.start_soon(bench.write(reg.COMMAND, reg.OPCODE_SETUP | 6 << 16))
    await ClockCycles(dut.clk, 30)
    assert not first.done() and not second.done(), "a command completed while its acquire was held"
    bench.hold_acquire = False
    assert await first == OKAY, "first command returned an error"
    assert await second == OKAY, "second command, queued behind the first, returned an error"
    value = await bench.read_ok(reg.COMMAND, "COMMAND")
    assert value == reg.OPCODE_SETUP | 6 << 16, f"COMMAND reads {value:#010x} after both commands"
    assert unpack_ctx(bench.ctx[6])["ctl"]["state"] == ACTIVE, "queued set-up did not take effect"
    assert [c for _, c in bench.acquires[-2:]] == [conn, 6], f"acquires {bench.acquires[-2:]}"
    cocotb.log.info("a command queued behind a held one waits and is accepted")


# Build and run at the layout and the default connection count


@pytest.mark.parametrize("conns", [256, 2048])
def test_regs(conns):
    sources = runner.read_filelist("isz_regs.f") + [str(HERE / "tb_regs.sv")]
    build_name = f"regs/conns{conns}"
    runner.run(
        "tb_regs",
        "test_regs",
        sources,
        build_name,
        parameters={"CONNS": conns},
        test_dir=runner.BUILD / build_name,
        extra_env={
            "PYTHONPATH": os.pathsep.join([str(runner.ROOT / "dv"), str(HERE), str(HERE.parent / "rx_proc")]),
            "REGS_CONNS": str(conns),
        },
    )
