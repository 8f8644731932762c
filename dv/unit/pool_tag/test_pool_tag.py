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


async def sweep(dut):
    """Wait for the init sweep, which reads and writes back every tag."""
    for _ in range(DEPTH + 1):
        await ReadOnly()
        assert not int(dut.init_done.value), "init_done before the sweep ends"
        await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.init_done.value), "init_done low after the sweep"
    await FallingEdge(dut.clk)


async def allocate_all(dut):
    """Allocate every entry once from a full pool and return the tag of each."""
    free = deque(range(DEPTH))
    tags = {}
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
            assert idx not in tags, f"entry {idx} given out twice"
            tags[idx] = int(dut.alloc_tag.value)
        elif first is not None and len(tags) < DEPTH:
            raise AssertionError(f"allocation gap in cycle {cycle}")
        await FallingEdge(dut.clk)
    assert len(tags) == DEPTH, f"{len(tags)} of {DEPTH} allocated"
    return tags


@cocotb.test()
async def pool_tag_reuse(dut):
    """Every allocation of an entry steps its tag by one, from whatever the RAM held."""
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
    await sweep(dut)

    # Take one entry every cycle from a full pool. The RAM starts with random contents.
    cocotb.log.info("pool tag: %d entries, back-to-back allocations", DEPTH)
    for idx, tag in (await allocate_all(dut)).items():
        last_tag[idx] = tag
        generation[idx] = (tag + 1) & TAG_MASK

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

    # Reset with entries given out and held. The sweep steps every tag once more.
    cocotb.log.info("pool tag: reset in mid-traffic")
    dut.pool_valid.value = 0
    await reset(dut)
    await sweep(dut)
    for idx, tag in (await allocate_all(dut)).items():
        expected = (generation[idx] + 1) & TAG_MASK
        assert tag == expected, f"entry {idx} tag {tag} after reset, expected {expected}"
        generation[idx] = (tag + 1) & TAG_MASK

    # A reset in the sweep leaves each tag stepped by one or two sweeps
    cocotb.log.info("pool tag: reset in the init sweep")
    dut.pool_valid.value = 0
    await reset(dut)
    for _ in range(DEPTH // 2):
        await FallingEdge(dut.clk)
    await reset(dut)
    await sweep(dut)
    stepped = [0, 0]
    for idx, tag in (await allocate_all(dut)).items():
        steps = (tag - generation[idx]) & TAG_MASK
        assert steps in (1, 2), f"entry {idx} tag {tag} after two resets, base {generation[idx]}"
        stepped[steps - 1] += 1
    cocotb.log.info("pool tag: %d entries stepped once, %d twice", *stepped)
    assert stepped[0] and stepped[1], "the first sweep was not cut short"


def test_pool_tag():
    sources = [runner.RTL / name for name in
               ("isz_pkg.sv", "common/isz_fifo.sv", "common/isz_ram_1r1w.sv", "isz_pool_tag.sv")]
    runner.run("isz_pool_tag", "test_pool_tag", sources, "pool_tag", parameters={"DEPTH": DEPTH},
               test_dir=HERE, extra_env={"PYTHONPATH": os.pathsep.join([str(HERE.parents[1]), str(HERE)])})
