"""Entry pool tests."""

import fcntl
import json
import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common import runner  # noqa: E402
from top.env.harness import known_issue  # noqa: E402

NPORT = 3
NFREE = 2
IDX_W = 13

# Free list lag: a free accepted in cycle t is counted in level by cycle t + 3
LEVEL_LAG = 2

# No latency is specified from a free to its offer, so this loose bound only finds lost entries
OFFER_LAG = 8


def config():
    return json.loads(os.environ["POOL_CONFIG"])


def pack(values, width):
    word = 0
    for position, value in enumerate(values):
        word |= value << (position * width)
    return word


def unpack(word, count, width):
    return [(word >> (position * width)) & ((1 << width) - 1) for position in range(count)]


class Bench:
    """Drives the pool one cycle at a time and checks every cycle against a model."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        settings = config()
        self.depth = settings["depth"]
        self.widths = settings["widths"]
        self.groups = len(self.widths)
        self.width = sum(self.widths)
        self.group_bits = []
        low = 0
        for width in self.widths:
            self.group_bits.append(((1 << width) - 1) << low)
            low += width

        self.cycle = 0
        self.rst_n = 0
        self.requests = [None] * NPORT
        self.frees = [None] * NFREE
        self.alloc_ready = False
        self.grants = []
        self.responses = []
        self.allocated = []
        self.reads = 0
        self.writes = 0
        self.collisions = 0
        self.alloc_count = 0
        self.free_count = 0
        self.offer_delay = 0
        self.empty_cycles = 0
        self.clear()

    def clear(self):
        """Return the model to the state a reset leaves."""
        self.entries = [0] * self.depth
        self.expected = {}
        self.outstanding = set()
        self.allocs_done = 0
        self.frees_done = 0
        self.recent_frees = deque()
        self.offer_wait = 0
        self.last_read = None
        self.last_write = None
        self.last_free = None
        self.initialized = False
        self.init_cycle = None
        self.frees = [None] * NFREE

    def merge(self, old, new, mask):
        for group in range(self.groups):
            if mask >> group & 1:
                old = (old & ~self.group_bits[group]) | (new & self.group_bits[group])
        return old

    def full_mask(self):
        return (1 << self.groups) - 1

    def random_entry(self):
        return self.rng.getrandbits(self.width)

    # Drive one cycle, check the outputs, advance the model

    async def step(self):
        dut = self.dut
        valid = write = 0
        idx = [0] * NPORT
        mask = [0] * NPORT
        data = [0] * NPORT
        for port, request in enumerate(self.requests):
            if request is None:
                continue
            valid |= 1 << port
            write |= int(request[0]) << port
            idx[port], mask[port], data[port] = request[1:]
        free_valid = 0
        free_idx = [0] * NFREE
        for port, entry in enumerate(self.frees):
            if entry is not None:
                free_valid |= 1 << port
                free_idx[port] = entry

        dut.rst_n.value = self.rst_n
        dut.req_valid.value = valid
        dut.req_write.value = write
        dut.req_idx.value = pack(idx, IDX_W)
        dut.req_mask.value = pack(mask, self.groups)
        dut.req_wdata.value = pack(data, self.width)
        dut.alloc_ready.value = int(self.alloc_ready)
        dut.free_valid.value = free_valid
        dut.free_idx.value = pack(free_idx, IDX_W)
        await ReadOnly()

        if self.rst_n:
            self.check(valid, write)
        else:
            self.clear()
        await FallingEdge(dut.clk)
        self.cycle += 1

    def check(self, valid, write):
        dut = self.dut
        cycle = self.cycle
        init_done = int(dut.init_done.value)
        granted = int(dut.req_ready.value) & valid

        # Hold every request until the sweep ends
        if not init_done:
            assert not self.initialized, f"init_done fell in cycle {cycle} without a reset"
            assert granted == 0, f"request granted before init_done in cycle {cycle}"
        elif not self.initialized:
            self.initialized = True
            self.init_cycle = cycle
            cocotb.log.info("pool: init_done in cycle %d", cycle)

        # Grant one read and one write a cycle, round robin among the requesters of each
        reads = [p for p in range(NPORT) if granted >> p & 1 and not write >> p & 1]
        writes = [p for p in range(NPORT) if granted >> p & 1 and write >> p & 1]
        read_valid = [p for p in range(NPORT) if valid >> p & 1 and not write >> p & 1]
        write_valid = [p for p in range(NPORT) if valid >> p & 1 and write >> p & 1]
        assert len(reads) <= 1, f"reads of ports {reads} granted in cycle {cycle}"
        assert len(writes) <= 1, f"writes of ports {writes} granted in cycle {cycle}"
        if init_done:
            assert not read_valid or reads, f"no read granted in cycle {cycle}, {read_valid} waiting"
            assert not write_valid or writes, f"no write granted in cycle {cycle}, {write_valid} waiting"
        self.last_read = self.check_turn("read", read_valid, reads, self.last_read)
        self.last_write = self.check_turn("write", write_valid, writes, self.last_write)

        # Check the responses of the reads granted two cycles ago
        expected = self.expected.pop(cycle, {})
        rsp_valid = int(dut.rsp_valid.value)
        rsp_rdata = int(dut.rsp_rdata.value) if rsp_valid else 0
        for port in range(NPORT):
            if not rsp_valid >> port & 1:
                assert port not in expected, f"port {port} response missing in cycle {cycle}"
                continue
            assert port in expected, f"port {port} response in cycle {cycle} without a read"
            seen = unpack(rsp_rdata, NPORT, self.width)[port]
            idx, value = expected[port]
            assert seen == value, (f"port {port} read of entry {idx} returned {seen:#x} in cycle {cycle}, "
                                   f"expected {value:#x}")
            self.responses.append((cycle, port, idx, seen))

        # Apply the grants, the read taking a write of the same cycle
        write_request = self.requests[writes[0]] if writes else None
        for port in reads:
            _, idx, _, _ = self.requests[port]
            value = self.entries[idx]
            if write_request is not None and write_request[1] == idx:
                value = self.merge(value, write_request[3], write_request[2])
                self.collisions += 1
            self.expected.setdefault(cycle + 2, {})[port] = (idx, value)
            self.grants.append((cycle, port, False, idx))
            self.requests[port] = None
            self.reads += 1
        if write_request is not None:
            _, idx, mask, data = write_request
            self.entries[idx] = self.merge(self.entries[idx], data, mask)
            self.grants.append((cycle, writes[0], True, idx))
            self.requests[writes[0]] = None
            self.writes += 1

        if init_done:
            self.check_free_list(cycle)

    def check_turn(self, kind, waiting, granted, last):
        """Check that a grant goes to the first waiting port after the last winner."""
        if not granted:
            return last
        if last is not None:
            order = [(last + 1 + step) % NPORT for step in range(NPORT)]
            first = next(port for port in order if port in waiting)
            assert granted[0] == first, (f"{kind} granted to port {granted[0]} in cycle {self.cycle}, "
                                         f"ports {waiting} waiting after port {last}")
        return granted[0]

    def check_free_list(self, cycle):
        dut = self.dut

        # Count every allocation at once and a free within the lag
        while self.recent_frees and self.recent_frees[0] < cycle - OFFER_LAG:
            self.recent_frees.popleft()
        exact = self.depth - self.allocs_done + self.frees_done
        lowest = exact - sum(1 for freed in self.recent_frees if freed >= cycle - LEVEL_LAG)
        level = int(dut.level.value)
        assert lowest <= level <= exact, f"level {level} in cycle {cycle}, expected {lowest} to {exact}"

        # Offer an entry once one has been free a while, and never one that is held
        alloc_valid = int(dut.alloc_valid.value)
        settled = exact - len(self.recent_frees)
        assert alloc_valid or settled <= 0, f"alloc_valid low in cycle {cycle}, {settled} entries long free"
        self.offer_wait = self.offer_wait + 1 if exact and not alloc_valid else 0
        self.offer_delay = max(self.offer_delay, self.offer_wait)
        if exact == 0:
            self.empty_cycles += 1
            assert not alloc_valid, f"alloc_valid high in cycle {cycle} with every entry held"
        if alloc_valid and self.alloc_ready:
            idx = int(dut.alloc_idx.value)
            assert idx < self.depth, f"entry {idx} allocated in cycle {cycle}, past the depth"
            assert idx not in self.outstanding, f"entry {idx} allocated twice, again in cycle {cycle}"
            self.outstanding.add(idx)
            self.allocated.append(idx)
            self.allocs_done += 1
            self.alloc_count += 1

        # Accept a waiting free, round robin among the free ports
        free_ready = int(dut.free_ready.value)
        waiting = [port for port in range(NFREE) if self.frees[port] is not None]
        accepted = [port for port in waiting if free_ready >> port & 1]
        assert not waiting or accepted, f"no free accepted in cycle {cycle}, ports {waiting} waiting"
        if len(accepted) == 1:
            self.last_free = self.check_turn("free", waiting, accepted, self.last_free)
        for port in accepted:
            self.outstanding.discard(self.frees[port])
            self.frees[port] = None
            self.frees_done += 1
            self.free_count += 1
            self.recent_frees.append(cycle)

    # Sequences

    async def reset(self):
        self.rst_n = 0
        for _ in range(3):
            await self.step()
        self.rst_n = 1

    async def wait_init(self, limit=None):
        """Step until init_done shows at the start of a cycle, with no request granted."""
        limit = limit or 4 * self.depth + 20
        for _ in range(limit):
            if int(self.dut.init_done.value):
                return
            await self.step()
        raise AssertionError(f"init_done still low {limit} cycles after reset")

    async def settle(self, limit=100):
        """Step until every request is granted and every response has arrived."""
        for _ in range(limit):
            if not any(self.requests) and not self.expected:
                return
            await self.step()
        raise AssertionError(f"requests or responses still open after {limit} cycles")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    def read(self, port, idx):
        self.requests[port] = (False, idx, 0, 0)

    def write(self, port, idx, data, mask=None):
        self.requests[port] = (True, idx, self.full_mask() if mask is None else mask, data)

    def grant_of(self, port, idx, write):
        return [cycle for cycle, p, w, i in self.grants if p == port and i == idx and w == write][-1]

    def response_of(self, port, cycle):
        found = [value for seen, p, _, value in self.responses if seen == cycle and p == port]
        assert found, f"no port {port} response in cycle {cycle}"
        return found[0]


async def start(dut, seed=1):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    await FallingEdge(dut.clk)
    bench = Bench(dut, seed)
    cocotb.log.info("pool: depth %d, groups %s", bench.depth, bench.widths)
    await bench.reset()
    return bench


@cocotb.test()
async def pool_directed(dut):
    """Sweep to zero, then reads and writes in chosen cycles."""
    bench = await start(dut)

    # Hold a read through the sweep, which every entry leaves as zero
    bench.read(0, 1)
    await bench.wait_init()
    await bench.settle()
    for idx in range(bench.depth):
        bench.read(idx % NPORT, idx)
        await bench.settle()
        assert bench.response_of(idx % NPORT, bench.grant_of(idx % NPORT, idx, False) + 2) == 0
    cocotb.log.info("pool: %d entries read as zero after the sweep", bench.depth)

    # Read after a write
    first = bench.random_entry()
    bench.write(0, 5, first)
    await bench.settle()
    bench.read(1, 5)
    await bench.settle()
    assert bench.response_of(1, bench.grant_of(1, 5, False) + 2) == first
    cocotb.log.info("pool: read after write")

    # Read and write one entry in the same cycle, with each partial mask
    full = bench.full_mask()
    value = first
    for mask in sorted({0b101 & full, 0b010 & full, 0b001, full - 1}):
        data = bench.random_entry()
        bench.read(2, 5)
        bench.write(0, 5, data, mask)
        await bench.settle()
        read_cycle = bench.grant_of(2, 5, False)
        assert read_cycle == bench.grant_of(0, 5, True), "read and write not granted together"
        value = bench.merge(value, data, mask)
        seen = bench.response_of(2, read_cycle + 2)
        assert seen == value, f"mask {mask:#b}: read {seen:#x}, expected {value:#x}"
    cocotb.log.info("pool: same-cycle read and write with partial masks")

    # Write, read in the next cycle, and write again before the response
    later = bench.random_entry()
    final = bench.random_entry()
    bench.write(1, 9, later)
    await bench.step()
    bench.read(0, 9)
    await bench.step()
    bench.write(2, 9, final, 0b1)
    await bench.settle()
    write_cycle = bench.grant_of(1, 9, True)
    read_cycle = bench.grant_of(0, 9, False)
    assert read_cycle == write_cycle + 1, "read not granted in the cycle after the write"
    assert bench.grant_of(2, 9, True) == read_cycle + 1, "second write not granted after the read"
    seen = bench.response_of(0, read_cycle + 2)
    assert seen == later, f"read in the next cycle returned {seen:#x}, expected {later:#x}"
    bench.read(1, 9)
    await bench.settle()
    expected = bench.merge(later, final, 0b1)
    assert bench.response_of(1, bench.grant_of(1, 9, False) + 2) == expected
    cocotb.log.info("pool: write then read in the next cycle, later write unseen")

    # Read back to back on every port
    values = {idx: bench.random_entry() for idx in range(bench.depth)}
    for idx, data in values.items():
        bench.write(idx % NPORT, idx, data)
        await bench.settle()
    first_grant = len(bench.grants)
    for _ in range(8 * NPORT):
        for port in range(NPORT):
            if bench.requests[port] is None:
                bench.read(port, bench.rng.randrange(bench.depth))
        await bench.step()
    for port in range(NPORT):
        bench.requests[port] = None
    await bench.settle()
    grants = bench.grants[first_grant:]
    cycles = [cycle for cycle, _, _, _ in grants]
    assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), "a cycle without a read grant"
    ports = [port for _, port, _, _ in grants]
    assert all(ports[n] == (ports[0] + n) % NPORT for n in range(len(ports))), f"grant order {ports}"
    for cycle, port, _, idx in grants:
        assert bench.response_of(port, cycle + 2) == values[idx]
    cocotb.log.info("pool: %d back-to-back reads over %d ports", len(grants), NPORT)


async def random_traffic(bench, cycles, hot):
    """Random reads, writes, allocations and frees, checked against the model every cycle."""
    rng = bench.rng
    for cycle in range(cycles):
        for port in range(NPORT):
            if bench.requests[port] is None and rng.random() < 0.6:
                idx = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(bench.depth)
                if rng.random() < 0.45:
                    bench.write(port, idx, bench.random_entry(), rng.randrange(bench.full_mask() + 1))
                else:
                    bench.read(port, idx)
        # Alternate phases that drain the pool and phases that keep it full
        free_rate = 0.1 if cycle // 500 % 2 else 0.4
        bench.alloc_ready = rng.random() < 0.5
        pending = {entry for entry in bench.frees if entry is not None}
        held = sorted(bench.outstanding - pending)
        for port in range(NFREE):
            if bench.frees[port] is None and held and rng.random() < free_rate:
                bench.frees[port] = held.pop(rng.randrange(len(held)))
        await bench.step()
        if cycle % 1000 == 999:
            cocotb.log.info("pool: cycle %d, %d reads, %d writes, %d same-cycle, %d allocations, %d frees",
                            cycle + 1, bench.reads, bench.writes, bench.collisions,
                            bench.alloc_count, bench.free_count)


@cocotb.test()
async def pool_random(dut):
    """A few thousand cycles of random traffic on every port."""
    bench = await start(dut, seed=11)
    await bench.wait_init()
    hot = bench.rng.sample(range(bench.depth), 3)
    await random_traffic(bench, 4000, hot)
    bench.alloc_ready = False
    bench.requests = [None] * NPORT
    await bench.settle()
    cocotb.log.info("pool: %d reads checked, %d with a write of the same cycle, %d allocations, "
                    "%d cycles with the pool empty", bench.reads, bench.collisions, bench.alloc_count,
                    bench.empty_cycles)
    assert bench.reads > 2000, f"only {bench.reads} reads"
    assert bench.collisions > 50, f"only {bench.collisions} same-cycle reads and writes of one entry"
    assert bench.alloc_count > 200 and bench.free_count > 200, "too few allocations and frees"
    assert bench.empty_cycles > 100, f"the pool was empty in only {bench.empty_cycles} cycles"


@cocotb.test()
async def pool_reset_mid_traffic(dut):
    """Reset with traffic open, then requests in the first cycle of init_done."""
    bench = await start(dut, seed=23)
    await bench.wait_init()
    hot = bench.rng.sample(range(bench.depth), 3)
    await random_traffic(bench, 600, hot)

    # Reset with requests waiting, entries held and frees open
    cocotb.log.info("pool: reset in mid-traffic, %d entries held", len(bench.outstanding))
    bench.read(0, 4)
    bench.requests[1] = None
    bench.requests[2] = None
    bench.alloc_ready = False
    await bench.reset()
    await bench.wait_init()

    # Write in the first cycle, with the held read granted beside it
    data = bench.random_entry()
    first = bench.cycle
    before = len(bench.allocated)
    bench.write(1, 4, data)
    bench.read(2, 4)
    bench.alloc_ready = True
    await bench.step()
    assert bench.init_cycle == first, "init_done seen late"
    assert bench.grant_of(0, 4, False) == first, "held read not granted in the first cycle"
    assert bench.grant_of(1, 4, True) == first, "write not granted in the first cycle"
    assert len(bench.allocated) == before + 1, "no allocation in the first cycle"
    bench.alloc_ready = False
    await bench.settle()
    assert bench.response_of(0, first + 2) == data
    assert bench.response_of(2, bench.grant_of(2, 4, False) + 2) == data

    # Check that every other entry is zero again and the free list is whole
    for idx in range(bench.depth):
        bench.read(idx % NPORT, idx)
        await bench.settle()
        expected = data if idx == 4 else 0
        assert bench.response_of(idx % NPORT, bench.grant_of(idx % NPORT, idx, False) + 2) == expected
    bench.alloc_ready = True
    await bench.idle(bench.depth + 4)
    bench.alloc_ready = False
    given = bench.allocated[before:]
    assert sorted(given) == list(range(bench.depth)), f"after reset allocated {sorted(given)}"
    cocotb.log.info("pool: reset checked, %d entries allocated after it", len(given))


@cocotb.test()
async def pool_allocation(dut):
    """Allocate every entry, free them all, and allocate them again."""
    bench = await start(dut, seed=37)
    await bench.wait_init()

    for round_number in range(3):
        start_count = len(bench.allocated)
        bench.alloc_ready = True
        await bench.idle(bench.depth + 4)
        bench.alloc_ready = False
        given = bench.allocated[start_count:]
        assert sorted(given) == list(range(bench.depth)), f"round {round_number}: allocated {given}"
        assert not int(bench.dut.alloc_valid.value), "alloc_valid high with the pool empty"
        cocotb.log.info("pool: round %d, %d entries allocated", round_number, len(given))

        # Free every entry in a random order over both free ports
        order = list(given)
        bench.rng.shuffle(order)
        for _ in range(4 * bench.depth):
            for port in range(NFREE):
                if bench.frees[port] is None and order:
                    bench.frees[port] = order.pop()
            if not order and not any(entry is not None for entry in bench.frees):
                break
            await bench.step()
        assert not order and bench.outstanding == set(), "frees left open"
        await bench.idle(LEVEL_LAG + 1)
        assert int(bench.dut.level.value) == bench.depth, "level short after every free"

    # Free part of a half-allocated pool, then allocate every free entry
    bench.alloc_ready = True
    await bench.idle(bench.depth // 2)
    bench.alloc_ready = False
    part = sorted(bench.outstanding)[: bench.depth // 4]
    for idx in part:
        bench.frees[0] = idx
        await bench.step()
    kept = set(bench.outstanding)
    start_count = len(bench.allocated)
    bench.alloc_ready = True
    await bench.idle(bench.depth + 4)
    bench.alloc_ready = False
    given = bench.allocated[start_count:]
    assert sorted(given) == sorted(set(range(bench.depth)) - kept), f"allocated {given}, held {kept}"
    cocotb.log.info("pool: %d allocations and %d frees checked, an entry offered up to %d cycles "
                    "after the pool left empty", bench.alloc_count, bench.free_count, bench.offer_delay)


# Build and run each configuration

CONFIGS = {
    "depth16_struct": {"depth": 16, "widths": [5, 7, 4]},
    "depth32_vector": {"depth": 32, "widths": [6, 10]},
}

TESTS = ["pool_directed", "pool_random", "pool_reset_mid_traffic", "pool_allocation"]

# Known issues by case name, the configuration and the test
KNOWN_ISSUES = {}

CASES = [f"{name}-{test}" for name in CONFIGS for test in TESTS]


@pytest.mark.parametrize("case", [known_issue(KNOWN_ISSUES, case) for case in CASES])
def test_pool(case):
    name, test = case.split("-")
    settings = CONFIGS[name]
    widths = settings["widths"]
    parameters = {"DEPTH": settings["depth"], "NGROUP": len(widths)}
    parameters.update({f"GROUP{group}_W": width for group, width in enumerate(widths)})
    sources = [runner.RTL / "isz_pkg.sv"] + runner.read_filelist("common.f")
    sources += [runner.RTL / "isz_pool.sv", HERE / "tb_pool.sv"]
    build_name = f"pool/{name}"
    build = runner.BUILD / build_name
    build.mkdir(parents=True, exist_ok=True)
    with open(build.parent / f"{name}.lock", "w") as lock:
        # Tests of one build run one at a time, because they share its folder
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.run(
            "tb_pool",
            "test_pool",
            sources,
            build_name,
            parameters=parameters,
            testcase=test,
            test_dir=build,
            extra_env={
                "PYTHONPATH": os.pathsep.join([str(runner.ROOT / "dv"), str(HERE)]),
                "POOL_CONFIG": json.dumps(settings),
            },
        )
