"""Error queue tests."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common import runner  # noqa: E402

NUM_SRC = 4
DEPTH = 64

# Entry fields, most significant first
FIELDS = (("code", 4), ("conn", 11), ("psn", 24), ("rsn", 24), ("stamp", 32))


def pack(entry):
    value = 0
    for name, width in FIELDS:
        value = (value << width) | (entry[name] & ((1 << width) - 1))
    return value


def unpack(value):
    entry = {}
    for name, width in reversed(FIELDS):
        entry[name] = value & ((1 << width) - 1)
        value >>= width
    return entry


def make_entry(rng, conn=None, serial=0):
    return {"code": rng.randint(1, 5), "conn": rng.getrandbits(11) if conn is None else conn,
            "psn": rng.getrandbits(24), "rsn": rng.getrandbits(24), "stamp": serial}


class QueueModel:
    """The specified queue: entries of a cycle in source order, dropped only when full."""

    def __init__(self):
        self.entries = deque()
        self.overflow = False
        self.dropped = 0

    def step(self, arrivals, pop, clear):
        if pop and self.entries:
            self.entries.popleft()
        lost = False
        for entry in arrivals:
            if len(self.entries) < DEPTH:
                self.entries.append(entry)
            else:
                lost = True
                self.dropped += 1
        if lost:
            self.overflow = True
        elif clear:
            self.overflow = False


class Bench:
    """Drives the sources at the falling edge and checks the queue after each rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.model = QueueModel()
        # The queue registers its sources, so an offer lands one cycle later
        self.offered = []
        self.cycle = 0

    async def reset(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_entry.value = 0
        dut.pop.value = 0
        dut.clear_overflow.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def step(self, offers=(), pop=False, clear=False):
        """Run one cycle: offers is a list of (source, entry)."""
        dut = self.dut
        valid = 0
        packed = 0
        for source, entry in offers:
            valid |= 1 << source
            packed |= pack(entry) << (source * sum(w for _, w in FIELDS))
        dut.in_valid.value = valid
        dut.in_entry.value = packed
        dut.pop.value = int(pop)
        dut.clear_overflow.value = int(clear)
        await RisingEdge(dut.clk)
        landing = [entry for _, entry in sorted(self.offered, key=lambda item: item[0])]
        self.model.step(landing, pop, clear)
        self.offered = list(offers)
        await ReadOnly()
        self.check()
        await FallingEdge(dut.clk)
        dut.in_valid.value = 0
        dut.pop.value = 0
        dut.clear_overflow.value = 0
        self.cycle += 1

    def check(self):
        dut = self.dut
        model = self.model
        where = f"cycle {self.cycle}"
        level = int(dut.level.value)
        assert level == len(model.entries), f"{where}: level {level}, expected {len(model.entries)}"
        assert int(dut.head_valid.value) == int(bool(model.entries)), f"{where}: head_valid"
        if model.entries:
            head = unpack(int(dut.head.value))
            assert head == model.entries[0], f"{where}: head {head}, expected {model.entries[0]}"
        overflow = int(dut.overflow.value)
        assert overflow == int(model.overflow), f"{where}: overflow {overflow}, expected {model.overflow}"

    async def settle(self, cycles=2):
        for _ in range(cycles):
            await self.step()

    async def drain(self):
        popped = []
        while self.model.entries:
            popped.append(self.model.entries[0])
            await self.step(pop=True)
        return popped


def start(dut):
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    return Bench(dut)


@cocotb.test()
async def burst_with_room(dut):
    """Bursts from every source at once fill the queue exactly, with nothing lost and no OVERFLOW."""
    bench = start(dut)
    await bench.reset()
    rng = random.Random(11)
    shared = 0x2A5
    serial = 0
    sent = []

    # Offer four entries a cycle until the queue is full
    cocotb.log.info("offering %d entries, %d a cycle", DEPTH, NUM_SRC)
    for cycle in range(DEPTH // NUM_SRC):
        offers = []
        for source in range(NUM_SRC):
            # One connection moves from source to source in consecutive cycles
            conn = shared if source == NUM_SRC - 1 - cycle % NUM_SRC else None
            entry = make_entry(rng, conn, serial)
            serial += 1
            offers.append((source, entry))
        sent += [entry for _, entry in offers]
        await bench.step(offers)
    await bench.settle()
    assert int(dut.level.value) == DEPTH, f"level {int(dut.level.value)} after {DEPTH} entries"
    assert int(dut.overflow.value) == 0, "OVERFLOW set with room for every entry"
    assert bench.model.dropped == 0

    # Read every entry back in order
    popped = await bench.drain()
    assert popped == sent, "entries lost or out of order"
    shared_stamps = [entry["stamp"] for entry in popped if entry["conn"] == shared]
    assert shared_stamps == sorted(shared_stamps), f"connection {shared:#x} out of order"
    cocotb.log.info("all %d entries read back in order, OVERFLOW clear", len(popped))


@cocotb.test()
async def overflow_when_full(dut):
    """Entries that find the queue full are dropped and set OVERFLOW, the ones with room are kept."""
    bench = start(dut)
    await bench.reset()
    rng = random.Random(12)
    serial = 0

    # Fill to two short of full, then offer four at once
    cocotb.log.info("filling to %d and offering %d", DEPTH - 2, NUM_SRC)
    for _ in range(DEPTH - 2):
        await bench.step([(rng.randrange(NUM_SRC), make_entry(rng, serial=serial))])
        serial += 1
    await bench.settle()
    assert int(dut.overflow.value) == 0, "OVERFLOW set before the queue was full"
    burst = [(source, make_entry(rng, serial=serial + source)) for source in range(NUM_SRC)]
    serial += NUM_SRC
    await bench.step(burst)
    await bench.settle()
    assert int(dut.level.value) == DEPTH
    assert int(dut.overflow.value) == 1, "OVERFLOW clear after entries found the queue full"
    assert bench.model.dropped == NUM_SRC - 2

    # Check that clearing OVERFLOW holds while no entry is lost
    await bench.step(clear=True)
    await bench.settle()
    assert int(dut.overflow.value) == 0, "OVERFLOW still set after the clear"

    # Check that a pop frees a slot for an entry of the same cycle
    cocotb.log.info("pop and entry in one cycle at full")
    extra = make_entry(rng, serial=serial)
    await bench.step([(0, extra)])
    await bench.step(pop=True)
    await bench.settle()
    assert int(dut.level.value) == DEPTH and int(dut.overflow.value) == 0

    popped = await bench.drain()
    assert popped[-1] == extra and [e["stamp"] for e in popped[-3:-1]] == [serial - 4, serial - 3]
    cocotb.log.info("%d entries read back, %d dropped", len(popped), bench.model.dropped)


@cocotb.test()
async def random_traffic(dut):
    """Random bursts and pops, checked against the queue every cycle."""
    bench = start(dut)
    await bench.reset()
    rng = random.Random(13)
    serial = 0
    for phase, (rate, pop_rate) in enumerate(((0.3, 0.9), (0.6, 0.3), (0.2, 0.8), (0.9, 0.1))):
        for _ in range(1500):
            offers = []
            for source in range(NUM_SRC):
                if rng.random() < rate:
                    offers.append((source, make_entry(rng, rng.choice([1, 2, 3, None]), serial)))
                    serial += 1
            await bench.step(offers, pop=rng.random() < pop_rate, clear=rng.random() < 0.02)
        cocotb.log.info("phase %d: %d offered, %d dropped, level %d", phase, serial,
                        bench.model.dropped, len(bench.model.entries))
    await bench.settle()
    await bench.drain()
    assert bench.model.dropped > 0, "no overflow was reached"


MACRO_MODELS = sorted(str(path) for path in (runner.ROOT / "syn" / "macros").glob("*.sv"))


@pytest.mark.parametrize("macros", [False, True], ids=["flops", "macros"])
def test_errq_unit(macros):
    sources = [runner.RTL / name for name in
               ("isz_pkg.sv", "common/isz_ram_1r1w.sv", "isz_errq.sv")]
    defines = {}
    if macros:
        sources += MACRO_MODELS
        defines["ISZ_ASAP7_MACROS"] = 1
    runner.run("isz_errq", "test_errq_unit", sources, "errq_macros" if macros else "errq",
               parameters={"NUM_SRC": NUM_SRC, "DEPTH": DEPTH}, defines=defines, test_dir=HERE,
               extra_env={"PYTHONPATH": os.pathsep.join([str(HERE.parents[1]), str(HERE)])})
