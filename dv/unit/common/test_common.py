"""Common parts tests."""

import json
import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from common import runner  # noqa: E402

HERE = Path(__file__).resolve().parent
MACRO_MODELS = sorted(str(path) for path in (runner.ROOT / "syn" / "macros").glob("*.sv"))

# Properties proved by make formal, bound into the common parts and checked here as well
PROPERTIES = sorted(str(path) for path in (runner.ROOT / "formal").glob("*_props.sv"))

# Case name: top, parameters, built with macros, cocotb test
CASES = {
    "fifo_depth1": ("tb_fifo", {"DEPTH": 1}, False, "fifo_random"),
    "fifo_depth2": ("tb_fifo", {"DEPTH": 2}, False, "fifo_random"),
    "fifo_depth5": ("tb_fifo", {"DEPTH": 5}, False, "fifo_random"),
    "fifo_ram_depth1": ("tb_fifo", {"DEPTH": 1, "USE_RAM": 1}, False, "fifo_random"),
    "fifo_ram_depth5": ("tb_fifo", {"DEPTH": 5, "USE_RAM": 1}, False, "fifo_random"),
    "fifo_ram_depth300_macros": ("tb_fifo", {"DEPTH": 300, "USE_RAM": 1}, True, "fifo_random"),
    "skid": ("tb_skid", {}, False, "skid_random"),
    "freelist_depth20": ("isz_freelist", {"DEPTH": 20, "IDX_W": 5}, False, "freelist_random"),
    "freelist_depth1024_macros": (
        "isz_freelist", {"DEPTH": 1024, "IDX_W": 13}, True, "freelist_random"),
    "arb_n5": ("isz_rr_arb", {"N": 5}, False, "arb_random"),
    "arb_n1": ("isz_rr_arb", {"N": 1}, False, "arb_random"),
    "rst_sync": ("isz_rst_sync", {"STAGES": 2}, False, "rst_sync_edges"),
    "ram_sp_64x24": ("isz_ram_sp", {"DEPTH": 64, "WIDTH": 24}, False, "ram_sp_random"),
    "ram_sp_1000x70_macros": ("isz_ram_sp", {"DEPTH": 1000, "WIDTH": 70}, True, "ram_sp_random"),
    "ram_sp_100x100_macros": ("isz_ram_sp", {"DEPTH": 100, "WIDTH": 100}, True, "ram_sp_random"),
    "ram_sp_64x512_macros": ("isz_ram_sp", {"DEPTH": 64, "WIDTH": 512}, True, "ram_sp_random"),
    "ram_sp_256x600_macros": ("isz_ram_sp", {"DEPTH": 256, "WIDTH": 600}, True, "ram_sp_random"),
    "ram_sp_8192x128_macros": ("isz_ram_sp", {"DEPTH": 8192, "WIDTH": 128}, True, "ram_sp_random"),
    "ram_1r1w_64x16": ("isz_ram_1r1w", {"DEPTH": 64, "WIDTH": 16}, False, "ram_1r1w_random"),
    "ram_1r1w_1000x13_macros": (
        "isz_ram_1r1w", {"DEPTH": 1000, "WIDTH": 13}, True, "ram_1r1w_random"),
    "ram_1r1w_300x100_macros": (
        "isz_ram_1r1w", {"DEPTH": 300, "WIDTH": 100}, True, "ram_1r1w_random"),
    "ram_1r1w_64x128_macros": (
        "isz_ram_1r1w", {"DEPTH": 64, "WIDTH": 128}, True, "ram_1r1w_random"),
    "ram_1r1w_32x200_macros": (
        "isz_ram_1r1w", {"DEPTH": 32, "WIDTH": 200}, True, "ram_1r1w_random"),
}


def config():
    return json.loads(os.environ["COMMON_CONFIG"])


def start_clock(dut):
    """Start the clock low, so the first rising edge comes after the inputs are set."""
    Clock(dut.clk, 10, unit="ns").start(start_high=False)


async def reset(dut, cycles=3):
    """Hold rst_n low for some cycles, returning at the falling edge that releases it."""
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


# FIFO


@cocotb.test()
async def fifo_random(dut):
    depth = config()["DEPTH"]
    rng = random.Random(100 + depth)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_data.value = 0
    dut.rst_n.value = 0
    start_clock(dut)
    await FallingEdge(dut.clk)
    await reset(dut)

    # The first sample below comes one edge after the reset release
    model = deque()
    since_reset = 1
    phases = [
        ("balanced", 0.7, 0.7, 600),
        ("filling", 0.9, 0.3, 300),
        ("draining", 0.3, 0.9, 300),
        ("reset under traffic", 0.8, 0.5, 300),
        ("full rate", 1.0, 1.0, 300),
    ]
    for name, push_rate, pop_rate, cycles in phases:
        cocotb.log.info("fifo depth %d: %s, %d cycles", depth, name, cycles)
        pushes = 0
        for cycle in range(cycles):
            await FallingEdge(dut.clk)

            # Reset halfway through with entries held
            if name == "reset under traffic" and cycle == cycles // 2:
                cocotb.log.info("fifo: reset with %d entries held", len(model))
                await reset(dut)
                model.clear()
                since_reset = 0

            # Drive both sides
            data = rng.getrandbits(16)
            s_valid = rng.random() < push_rate
            m_ready = rng.random() < pop_rate
            dut.s_valid.value = int(s_valid)
            dut.s_data.value = data
            dut.m_ready.value = int(m_ready)
            await ReadOnly()

            # Check against the model
            s_ready = bool(dut.s_ready.value)
            m_valid = bool(dut.m_valid.value)
            assert int(dut.level.value) == len(model), "level differs from model"
            assert m_valid == (len(model) > 0), "m_valid differs from model"
            expected_ready = since_reset > 0 and len(model) < depth
            assert s_ready == expected_ready, "s_ready differs from model"
            if m_valid:
                assert int(dut.m_data.value) == model[0], "m_data out of order"

            if m_valid and m_ready:
                model.popleft()
            if s_valid and s_ready:
                model.append(data)
                pushes += 1
            since_reset += 1

        # Check throughput
        if name == "full rate" and depth > 1:
            assert pushes >= cycles - 2, f"only {pushes} pushes in {cycles} cycles"
            cocotb.log.info("fifo: %d pushes in %d cycles at full rate", pushes, cycles)


# Skid buffer


@cocotb.test()
async def skid_random(dut):
    rng = random.Random(200)
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_data.value = 0
    dut.rst_n.value = 0
    start_clock(dut)
    await FallingEdge(dut.clk)
    await reset(dut)

    # The first sample below comes one edge after the reset release
    model = deque()
    offered = None
    since_reset = 1
    phases = [
        ("balanced", 0.7, 0.7, 600),
        ("stalled output", 0.9, 0.2, 300),
        ("reset under traffic", 0.8, 0.5, 300),
        ("full rate", 1.0, 1.0, 300),
    ]
    for name, push_rate, pop_rate, cycles in phases:
        cocotb.log.info("skid: %s, %d cycles", name, cycles)
        pushes = 0
        for cycle in range(cycles):
            await FallingEdge(dut.clk)

            # Reset halfway through with entries held
            if name == "reset under traffic" and cycle == cycles // 2:
                cocotb.log.info("skid: reset with %d entries held", len(model))
                await reset(dut)
                model.clear()
                offered = None
                since_reset = 0

            # Hold an offer until it is taken
            if offered is None and rng.random() < push_rate:
                offered = rng.getrandbits(16)
            m_ready = rng.random() < pop_rate
            dut.s_valid.value = int(offered is not None)
            dut.s_data.value = offered if offered is not None else 0
            dut.m_ready.value = int(m_ready)
            await ReadOnly()

            # Check against the model
            s_ready = bool(dut.s_ready.value)
            m_valid = bool(dut.m_valid.value)
            assert m_valid == (len(model) > 0), "m_valid differs from model"
            assert s_ready == (since_reset > 0 and len(model) < 2), "s_ready differs from model"
            if m_valid:
                assert int(dut.m_data.value) == model[0], "m_data out of order"

            if m_valid and m_ready:
                model.popleft()
            if offered is not None and s_ready:
                model.append(offered)
                offered = None
                pushes += 1
            since_reset += 1

        # Check throughput
        if name == "full rate":
            assert pushes >= cycles - 2, f"only {pushes} pushes in {cycles} cycles"
            cocotb.log.info("skid: %d pushes in %d cycles at full rate", pushes, cycles)


# Free list


class FreeListModel:
    """Free indices in list order, each with the cycle it was written."""

    # A written index can be allocated this many cycles later
    LATENCY = 3

    def __init__(self, depth):
        self.depth = depth
        self.free = deque()
        self.allocated = []
        self.cycle = 0

    def restart(self):
        self.free.clear()
        self.allocated.clear()
        self.cycle = 0


async def freelist_sweep(dut, model):
    """Check the init sweep cycle by cycle after a reset release."""
    model.restart()
    dut.alloc_ready.value = 0
    dut.free_valid.value = 0
    for cycle in range(model.depth + FreeListModel.LATENCY + 1):
        if cycle > 0:
            await FallingEdge(dut.clk)
        await ReadOnly()
        assert bool(dut.init_done.value) == (cycle >= model.depth), f"init_done wrong in cycle {cycle}"
        assert int(dut.level.value) == min(cycle, model.depth), f"level wrong in cycle {cycle}"
        if cycle < model.depth:
            assert not bool(dut.alloc_valid.value), "alloc_valid before init_done"
            model.free.append((cycle, cycle))
    await FallingEdge(dut.clk)
    model.cycle = model.depth + FreeListModel.LATENCY + 1


async def freelist_cycle(dut, model, alloc_ready, free_idx):
    """Drive one cycle at a falling edge and check it against the model; return the allocation."""
    dut.alloc_ready.value = int(alloc_ready)
    dut.free_valid.value = int(free_idx is not None)
    dut.free_idx.value = free_idx if free_idx is not None else 0
    await ReadOnly()

    alloc_valid = bool(dut.alloc_valid.value)
    assert int(dut.level.value) == len(model.free), "level differs from model"
    if alloc_valid:
        assert model.free, "alloc_valid with nothing free"
        assert int(dut.alloc_idx.value) == model.free[0][0], "alloc_idx out of list order"
    elif model.free:
        assert model.free[0][1] > model.cycle - FreeListModel.LATENCY, "free index not offered"

    allocated = None
    if alloc_valid and alloc_ready:
        allocated = model.free.popleft()[0]
        model.allocated.append(allocated)
    if free_idx is not None:
        model.allocated.remove(free_idx)
        model.free.append((free_idx, model.cycle))
    model.cycle += 1
    await FallingEdge(dut.clk)
    return allocated


@cocotb.test()
async def freelist_random(dut):
    depth = config()["DEPTH"]
    rng = random.Random(300 + depth)
    model = FreeListModel(depth)
    dut.alloc_ready.value = 0
    dut.free_valid.value = 0
    dut.free_idx.value = 0
    dut.rst_n.value = 0
    start_clock(dut)
    await FallingEdge(dut.clk)
    await reset(dut)

    cocotb.log.info("free list depth %d: init sweep", depth)
    await freelist_sweep(dut, model)

    async def random_traffic(cycles, reset_at=None):
        for cycle in range(cycles):
            if cycle == reset_at:
                cocotb.log.info("free list: reset with %d allocated", len(model.allocated))
                await reset(dut)
                await freelist_sweep(dut, model)
            free_idx = None
            if model.allocated and rng.random() < 0.5:
                free_idx = rng.choice(model.allocated)
            await freelist_cycle(dut, model, rng.random() < 0.5, free_idx)

    cocotb.log.info("free list: random alloc and free")
    await random_traffic(1500)

    # Allocate everything
    cocotb.log.info("free list: drain")
    while model.free:
        await freelist_cycle(dut, model, True, None)
    for _ in range(5):
        await freelist_cycle(dut, model, True, None)
    assert sorted(model.allocated) == list(range(depth)), "allocations are not every index once"

    # Free everything in random order
    cocotb.log.info("free list: refill in random order")
    while model.allocated:
        free_idx = rng.choice(model.allocated) if rng.random() < 0.8 else None
        await freelist_cycle(dut, model, False, free_idx)

    # Hold half allocated, then alloc and free every cycle
    cocotb.log.info("free list: one alloc and one free per cycle")
    while len(model.allocated) < depth // 2 + 1:
        await freelist_cycle(dut, model, True, None)
    cycles = 400
    allocations = 0
    for _ in range(cycles):
        if await freelist_cycle(dut, model, True, model.allocated[0]) is not None:
            allocations += 1
    assert allocations == cycles, f"only {allocations} allocations in {cycles} cycles"
    cocotb.log.info("free list: %d allocations in %d cycles", allocations, cycles)

    cocotb.log.info("free list: reset under traffic")
    await random_traffic(600, reset_at=300)


# Round-robin arbiter


@cocotb.test()
async def arb_random(dut):
    count = config()["N"]
    rng = random.Random(400 + count)
    dut.req.value = 0
    dut.advance.value = 0
    dut.rst_n.value = 0
    start_clock(dut)
    await FallingEdge(dut.clk)
    await reset(dut)

    pointer = 0
    phases = [
        ("random requests", 0.5, 0.7, 1500, False),
        ("held requests", 0.6, 0.8, 1500, True),
        ("all requesting", 1.0, 1.0, 200, False),
        ("reset under traffic", 0.5, 0.7, 400, False),
    ]
    for name, request_rate, advance_rate, cycles, hold in phases:
        cocotb.log.info("arbiter n=%d: %s, %d cycles", count, name, cycles)
        request = 0
        waiting = [0] * count
        worst_wait = 0
        winners = []
        for cycle in range(cycles):
            await FallingEdge(dut.clk)

            if name == "reset under traffic" and cycle == cycles // 2:
                cocotb.log.info("arbiter: reset")
                await reset(dut)
                pointer = 0

            # Keep a request until it is granted when holding
            fresh = sum(1 << i for i in range(count) if rng.random() < request_rate)
            request = request | fresh if hold else fresh

            order = list(range(pointer, count)) + list(range(pointer))
            winner = next((i for i in order if request >> i & 1), None)
            advance = winner is not None and rng.random() < advance_rate
            dut.req.value = request
            dut.advance.value = int(advance)
            await ReadOnly()

            expected = 0 if winner is None else 1 << winner
            assert int(dut.gnt.value) == expected, f"grant {int(dut.gnt.value):#x}, expected {expected:#x}"

            if advance:
                pointer = (winner + 1) % count
                winners.append(winner)
                request &= ~(1 << winner)
                for i in range(count):
                    waiting[i] = waiting[i] + 1 if request >> i & 1 and i != winner else 0
                    worst_wait = max(worst_wait, waiting[i])

        # Check fairness
        if hold:
            assert worst_wait <= count - 1, f"a held request waited {worst_wait} grants"
            cocotb.log.info("arbiter: worst wait %d grants", worst_wait)
        if name == "all requesting":
            assert winners == [(winners[0] + i) % count for i in range(len(winners))], "not round-robin"


# Reset synchronizer


@cocotb.test()
async def rst_sync_edges(dut):
    stages = config()["STAGES"]
    rng = random.Random(500)
    dut.rst_n_in.value = 0
    start_clock(dut)
    await Timer(15, unit="ns")
    assert not bool(dut.rst_n_out.value), "rst_n_out high during reset"

    for trial in range(20):
        cocotb.log.info("reset synchronizer: trial %d", trial)

        # Release between edges and count edges to rst_n_out
        await FallingEdge(dut.clk)
        await Timer(rng.randint(1, 4), unit="ns")
        dut.rst_n_in.value = 1
        for edge in range(stages):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert bool(dut.rst_n_out.value) == (edge == stages - 1), f"rst_n_out wrong after edge {edge}"

        # Assert between edges and expect rst_n_out low at once
        for _ in range(rng.randint(1, 5)):
            await RisingEdge(dut.clk)
        await Timer(rng.randint(1, 4), unit="ns")
        dut.rst_n_in.value = 0
        await Timer(1, unit="ps")
        assert not bool(dut.rst_n_out.value), "rst_n_out still high after reset assertion"
        await Timer(rng.randint(10, 30), unit="ns")


# RAM wrappers


@cocotb.test()
async def ram_sp_random(dut):
    depth = config()["DEPTH"]
    width = config()["WIDTH"]
    rng = random.Random(600 + depth)
    hot = [rng.randrange(depth) for _ in range(8)]
    memory = {}
    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    start_clock(dut)

    expected = None
    reads = 0
    phases = [("sparse writes", 0.3, depth), ("random", 0.5, 3000), ("mostly reads", 0.1, 1000)]
    for name, write_rate, cycles in phases:
        cocotb.log.info("ram_sp %dx%d: %s, %d cycles", depth, width, name, cycles)
        for _ in range(cycles):
            await FallingEdge(dut.clk)

            # Check the read issued last cycle
            if expected is not None:
                assert int(dut.rdata.value) == expected, "read data differs from model"
                reads += 1

            enable = rng.random() < 0.85
            write = rng.random() < write_rate
            address = rng.choice(hot) if rng.random() < 0.3 else rng.randrange(depth)
            data = rng.getrandbits(width)
            dut.en.value = int(enable)
            dut.we.value = int(write)
            dut.addr.value = address
            dut.wdata.value = data

            expected = None
            if enable and write:
                memory[address] = data
            elif enable:
                expected = memory.get(address)
    cocotb.log.info("ram_sp: %d reads checked, %d addresses written", reads, len(memory))


@cocotb.test()
async def ram_1r1w_random(dut):
    depth = config()["DEPTH"]
    width = config()["WIDTH"]
    rng = random.Random(700 + depth)
    hot = [rng.randrange(depth) for _ in range(8)]
    memory = {}
    dut.re.value = 0
    dut.we.value = 0
    dut.raddr.value = 0
    dut.waddr.value = 0
    dut.wdata.value = 0
    start_clock(dut)

    expected = None
    reads = 0
    collisions = 0
    phases = [("sparse writes", 0.3, depth), ("random", 0.6, 3000), ("colliding", 0.9, 1000)]
    for name, write_rate, cycles in phases:
        cocotb.log.info("ram_1r1w %dx%d: %s, %d cycles", depth, width, name, cycles)
        collide_rate = 0.7 if name == "colliding" else 0.2
        for _ in range(cycles):
            await FallingEdge(dut.clk)

            # Check the read issued last cycle
            if expected is not None:
                assert int(dut.rdata.value) == expected, "read data differs from model"
                reads += 1

            read = rng.random() < 0.8
            write = rng.random() < write_rate
            waddr = rng.choice(hot) if rng.random() < 0.3 else rng.randrange(depth)
            raddr = waddr if rng.random() < collide_rate else rng.randrange(depth)
            data = rng.getrandbits(width)
            dut.re.value = int(read)
            dut.raddr.value = raddr
            dut.we.value = int(write)
            dut.waddr.value = waddr
            dut.wdata.value = data

            # Read before write, so a collision returns the old word
            expected = memory.get(raddr) if read else None
            if read and write and raddr == waddr and expected is not None:
                collisions += 1
            if write:
                memory[waddr] = data
    assert collisions > 100, f"only {collisions} read-during-write collisions"
    cocotb.log.info("ram_1r1w: %d reads checked, %d collisions", reads, collisions)


# Build and run each case


@pytest.mark.parametrize("case", CASES)
def test_common(case):
    top, parameters, macros, testcase = CASES[case]
    sources = runner.read_filelist("common.f") + PROPERTIES
    if top.startswith("tb_"):
        sources.append(str(HERE / f"{top}.sv"))
    defines = {}
    if macros:
        sources += MACRO_MODELS
        defines["ISZ_ASAP7_MACROS"] = 1
    build_name = f"common/{case}"
    runner.run(
        top,
        "test_common",
        sources,
        build_name,
        parameters=parameters,
        testcase=testcase,
        test_dir=runner.BUILD / build_name,
        defines=defines,
        extra_env={
            "PYTHONPATH": os.pathsep.join([str(runner.ROOT / "dv"), str(HERE)]),
            "COMMON_CONFIG": json.dumps(parameters),
        },
    )
