"""TTT allocation tag tests."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common import runner  # noqa: E402

DEPTH = 16
TAG_MASK = 0xFF


async def reset(dut):
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def pool_tag_reuse(dut):
    """Every allocation of an entry carries its own generation, starting at zero."""
    rng = random.Random(7)
    free = deque(range(DEPTH))
    allocated = []
    generation = [0] * DEPTH
    last_tag = {}
    repeats = 0

    dut.pool_valid.value = 0
    dut.pool_idx.value = 0
    dut.pool_level.value = 0
    dut.alloc_ready.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    await FallingEdge(dut.clk)
    await reset(dut)
    for _ in range(DEPTH):
        await ReadOnly()
        assert not int(dut.init_done.value), "init_done before the sweep ends"
        await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.init_done.value), "init_done low after the sweep"
    await FallingEdge(dut.clk)

    # Take one entry every cycle from a full pool
    cocotb.log.info("pool tag: %d entries, back-to-back allocations", DEPTH)
    dut.alloc_ready.value = 1
    first = None
    for cycle in range(DEPTH + 4):
        dut.pool_valid.value = int(bool(free))
        dut.pool_idx.value = free[0] if free else 0
        dut.pool_level.value = len(free)
        await ReadOnly()
        if int(dut.pool_ready.value) and free:
            free.popleft()
        if int(dut.alloc_valid.value):
            first = cycle if first is None else first
            idx = int(dut.alloc_idx.value)
            assert int(dut.alloc_tag.value) == generation[idx], f"entry {idx} tag wrong"
            generation[idx] += 1
            last_tag[idx] = 0
            allocated.append(idx)
        elif first is not None and len(allocated) < DEPTH:
            raise AssertionError(f"allocation gap in cycle {cycle}")
        await FallingEdge(dut.clk)
    assert len(allocated) == DEPTH, f"{len(allocated)} of {DEPTH} allocated"
    free.extend(allocated)
    allocated.clear()

    cocotb.log.info("pool tag: random allocations and frees")
    held = 0
    for cycle in range(10000):
        alloc_ready = rng.random() < 0.7
        dut.pool_valid.value = int(bool(free))
        dut.pool_idx.value = free[0] if free else 0
        dut.pool_level.value = len(free)
        dut.alloc_ready.value = int(alloc_ready)
        await ReadOnly()

        assert int(dut.level.value) == len(free) + held, f"level wrong in cycle {cycle}"
        if int(dut.pool_valid.value) and int(dut.pool_ready.value):
            free.popleft()
            held += 1
        if int(dut.alloc_valid.value) and alloc_ready:
            idx = int(dut.alloc_idx.value)
            tag = int(dut.alloc_tag.value)
            assert idx not in allocated, f"entry {idx} given out twice"
            assert tag == generation[idx], f"entry {idx} tag {tag}, expected {generation[idx]}"
            if idx in last_tag:
                assert tag != last_tag[idx], f"entry {idx} reallocated with the same tag {tag}"
                repeats += 1
            last_tag[idx] = tag
            generation[idx] = (generation[idx] + 1) & TAG_MASK
            allocated.append(idx)
            held -= 1
        await FallingEdge(dut.clk)

        # Free a random entry now and then, in an order unlike the allocation order
        if allocated and rng.random() < 0.6:
            free.append(allocated.pop(rng.randrange(len(allocated))))
        if cycle % 1000 == 999:
            cocotb.log.info("pool tag: cycle %d, %d reallocations checked", cycle + 1, repeats)

    assert repeats > 1000, f"only {repeats} reallocations"
    cocotb.log.info("pool tag: %d reallocations checked", repeats)


def test_pool_tag():
    sources = [runner.RTL / name for name in
               ("isz_pkg.sv", "common/isz_fifo.sv", "common/isz_ram_1r1w.sv", "isz_pool_tag.sv")]
    runner.run("isz_pool_tag", "test_pool_tag", sources, "pool_tag", parameters={"DEPTH": DEPTH},
               test_dir=HERE, extra_env={"PYTHONPATH": os.pathsep.join([str(HERE.parents[1]), str(HERE)])})
