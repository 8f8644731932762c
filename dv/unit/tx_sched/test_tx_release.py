"""Release buffer tests."""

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
CYCLE_NS = 2.5
T1_MOD = 1 << 32
PACE_W = 24
CONN_W = 11
LATE_NS = 64

# Offset of the beat data in a paced header, the identity's width there, and the offset of T1
DATA_LSB = 64 + 32 + CONN_W + PACE_W
IDENT_W = 28
T1_LSB = 120
GEN_LSB = DATA_LSB + 256
GEN_W = 8


def t1_before_eq(a, b):
    return ((b - a) % T1_MOD) < (1 << 31)


def paced_value(ident, due, conn, interval, gen=0):
    """Pack a paced header with its identity in the beat data and its due time as its T1."""
    due %= T1_MOD
    return (gen << GEN_LSB | (ident | due << T1_LSB) << DATA_LSB | due << (CONN_W + PACE_W)
            | conn << PACE_W | interval)


def paced_fields(value):
    return {
        "ident": value >> DATA_LSB & ((1 << IDENT_W) - 1),
        "t1": value >> (DATA_LSB + T1_LSB) & (T1_MOD - 1),
        "due": value >> (CONN_W + PACE_W) & (T1_MOD - 1),
        "conn": value >> PACE_W & ((1 << CONN_W) - 1),
        "interval": value & ((1 << PACE_W) - 1),
        "gen": value >> GEN_LSB & ((1 << GEN_W) - 1),
    }


class Bench:
    """Drives the buffer like the transmit output, with the departure table of the rate table."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.now = 0
        self.table = {}
        self.next_gap = 0
        self.pending = deque()
        self.sent = {}
        self.last_depart = {}
        self.inserted = 0
        self.ready_rate = 1.0
        self.late = []
        self.late_of = {}
        self.order = {}
        self.inserted_at = {}
        self.popped_at = {}
        self.conn_of = {}
        self.hold_gens = (0,)
        self.hold_seen = 0
        self.t1_moved = 0
        self.errors = []

    def fail(self, message):
        cocotb.log.error(message)
        self.errors.append(message)

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CYCLE_NS, unit="ns").start(start_high=False)
        dut.rst_n.value = 0
        dut.now_low.value = 0
        dut.paced_valid.value = 0
        dut.paced_beat.value = 0
        dut.head_pop.value = 0
        dut.gap.value = 0
        dut.hold_conn.value = 0
        dut.hold_gen.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def add(self, conn, due, interval, gen=0):
        ident = self.inserted + len(self.pending) + 1
        self.pending.append((ident, conn, due % T1_MOD, interval, gen))

    async def step(self):
        """Drive one cycle from its falling edge and check what the buffer did."""
        dut = self.dut
        self.cycle += 1
        self.now = int(self.cycle * CYCLE_NS)
        dut.now_low.value = self.now % T1_MOD
        dut.gap.value = self.next_gap

        # Take the held header when the stream is ready
        popped = None
        if self.rng.random() < self.ready_rate and int(dut.head_valid.value):
            popped = paced_fields(int(dut.head.value))
        dut.head_pop.value = int(popped is not None)

        # Ask whether a connection's generation still has a header here
        hold_conn = self.rng.randrange(16)
        hold_gen = self.rng.choice(self.hold_gens)
        dut.hold_conn.value = hold_conn
        dut.hold_gen.value = hold_gen

        # Insert while a place is free, as the reservation guarantees
        insert = bool(self.pending) and int(dut.level.value) < DEPTH
        if insert:
            ident, conn, due, interval, gen = self.pending.popleft()
            dut.paced_valid.value = 1
            dut.paced_beat.value = paced_value(ident, due, conn, interval, gen)
            self.order.setdefault((conn, gen), deque()).append(ident)
            self.inserted_at[ident] = self.cycle
            self.conn_of[ident] = (conn, gen)
            self.inserted += 1
        else:
            dut.paced_valid.value = 0

        # Answer the lookup in the next cycle from the table as it stands before this write
        await ReadOnly()
        if insert and not int(dut.paced_ready.value):
            self.fail(f"cycle {self.cycle}: insert without a free place")
        held = any(key == (hold_conn, hold_gen) and
                   self.popped_at.get(ident, self.cycle) + 1 >= self.cycle
                   for ident, key in self.conn_of.items())
        self.hold_seen += int(held)
        if int(dut.hold_found.value) != held:
            self.fail(f"cycle {self.cycle}: hold_found {int(dut.hold_found.value)} for conn "
                      f"{hold_conn} generation {hold_gen}, expected {int(held)}")
        conn = int(dut.gap_conn.value)
        if conn in self.table:
            gen, earliest = self.table[conn]
            self.next_gap = gen << 33 | 1 << 32 | earliest
        else:
            self.next_gap = 0
        if int(dut.depart_valid.value):
            self.table[int(dut.depart_conn.value)] = (int(dut.depart_gen.value),
                                                      int(dut.depart_earliest.value))
        if popped is not None:
            self.popped_at[popped["ident"]] = self.cycle
            self.depart(popped)
        await FallingEdge(dut.clk)

    def depart(self, head):
        """Check a header that goes on the stream in the next cycle."""
        leave = int((self.cycle + 1) * CYCLE_NS)
        conn = (head["conn"], head["gen"])
        expected = self.order[conn].popleft()
        if head["ident"] != expected:
            self.fail(f"conn {conn}: header {head['ident']} left before {expected}")
        if not t1_before_eq(head["due"], leave):
            self.fail(f"conn {conn}: header {head['ident']} left at {leave} ns, before its "
                      f"pacing time {head['due']} ns")
        start = leave - (leave - head["due"]) % T1_MOD
        t1 = head["t1"]
        due_t1 = start % T1_MOD
        if conn in self.last_depart:
            earliest = self.last_depart[conn] + self.sent[conn]
            if leave < earliest:
                self.fail(f"conn {conn}: header {head['ident']} left at {leave} ns, "
                          f"{earliest - leave} ns inside the previous header's interval")
            start = max(start, earliest)

            # A header still behind a paced one at its entry takes that one's pacing time as T1
            behind = self.last_depart[conn] > int((self.inserted_at[head["ident"]] + 2) * CYCLE_NS)
            if behind and self.sent[conn] and t1 != start % T1_MOD:
                self.fail(f"conn {conn}: header {head['ident']} carries T1 {t1}, expected its "
                          f"pacing time {start % T1_MOD} one interval after the header ahead")
        if t1 not in (due_t1, start % T1_MOD):
            self.fail(f"conn {conn}: header {head['ident']} carries T1 {t1}, neither its due "
                      f"time {due_t1} nor its pacing time {start % T1_MOD}")
        if not t1_before_eq(t1, leave):
            self.fail(f"conn {conn}: header {head['ident']} carries T1 {t1} after it left at "
                      f"{leave} ns")
        self.t1_moved += int(t1 != due_t1)
        self.late.append(leave - start)
        self.late_of[head["ident"]] = leave - start
        self.last_depart[conn] = leave
        self.sent[conn] = head["interval"]

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20_000):
        for _ in range(limit):
            if not self.pending and all(not q for q in self.order.values()):
                return
            await self.step()
        self.fail(f"{sum(len(q) for q in self.order.values())} headers still held after "
                  f"{limit} cycles")

    def finish(self, name, late_limit=None):
        if len(self.hold_gens) > 1 and not self.hold_seen:
            self.fail(f"{name}: no lookup found a header, so the lookup went unchecked")
        late = sorted(self.late)
        worst = late[-1] if late else None
        cocotb.log.info("%s: %d headers, lateness after the later of the pacing time and the "
                        "interval, ns: median %s, max %s; %d T1 moved to a later pacing time",
                        name, len(late), late[len(late) // 2] if late else None, worst,
                        self.t1_moved)
        if late_limit is not None and worst is not None and worst > late_limit:
            self.fail(f"{name}: a header left {worst} ns late, limit {late_limit} ns")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


@cocotb.test()
async def held_head(dut):
    """A header held by its connection's interval lets due headers of other connections pass."""
    bench = Bench(dut, seed=11)
    await bench.start()
    await bench.run(4)

    # Send two headers of one slow connection, then a due header of each of eight others
    base = bench.now + 40
    bench.add(7, base, 2000)
    bench.add(7, base, 2000)
    for conn in range(8, 16):
        bench.add(conn, base + 20 + 4 * conn, 500)
    cocotb.log.info("held head: connection 7 waits 2,000 ns between its two headers")
    await bench.drain()
    bench.finish("held_head", late_limit=LATE_NS)


@cocotb.test()
async def chained(dut):
    """Several headers of one connection leave in order, each one interval after the last."""
    bench = Bench(dut, seed=12)
    await bench.start()
    await bench.run(4)
    base = bench.now
    for index in range(6):
        bench.add(3, base, 40 + 10 * index)
        bench.add(4, base + 5 * index, 30)
    cocotb.log.info("chained: six headers each of connections 3 and 4, all due at once")
    await bench.drain()
    bench.finish("chained", late_limit=LATE_NS)


@cocotb.test()
async def random_traffic(dut):
    """Random paced headers on few connections with a stalling stream never leave early."""
    bench = Bench(dut, seed=13)
    await bench.start()
    await bench.run(4)
    rng = bench.rng
    for phase, rate in enumerate((1.0, 0.4, 0.9)):
        bench.ready_rate = rate
        for _ in range(400):
            if len(bench.pending) < 4 and rng.random() < 0.3:
                conn = rng.randrange(12)
                bench.add(conn, bench.now + rng.randrange(-60, 200), rng.choice((0, 20, 64, 150)))
            await bench.step()
        cocotb.log.info("random traffic: phase %d with the stream ready %.0f %% of cycles, "
                        "%d headers out", phase + 1, 100 * rate, len(bench.late))
    bench.ready_rate = 1.0
    await bench.drain()
    bench.finish("random_traffic")


@cocotb.test()
async def late_ahead(dut):
    """A header behind one that a stalled stream holds up takes that one's pacing time as T1."""
    bench = Bench(dut, seed=16)
    await bench.start()
    await bench.run(4)

    # Plan each header one interval after the planned time of the one ahead, as the build does
    base = bench.now + 40
    for index in range(4):
        bench.add(21, base + 300 * index, 300)
    bench.add(22, base, 0)
    bench.add(22, base, 0)
    bench.ready_rate = 0.0
    await bench.run(200)
    cocotb.log.info("late ahead: stream held for 500 ns from before the first pacing time")
    bench.ready_rate = 1.0
    await bench.drain()
    if bench.t1_moved < 3:
        bench.fail(f"late ahead: {bench.t1_moved} T1 moved, expected 3")
    bench.finish("late_ahead")


@cocotb.test()
async def old_departure(dut):
    """A departure left in the table from long ago does not hold a new header."""
    bench = Bench(dut, seed=14)
    await bench.start()
    bench.table[5] = (0, (bench.now + (1 << 31) + 1000) % T1_MOD)
    await bench.run(4)
    bench.add(5, bench.now + 30, 100)
    await bench.drain()
    bench.finish("old_departure", late_limit=LATE_NS)


@cocotb.test()
async def new_generation(dut):
    """A header of a connection set up again passes the waiting header of its earlier generation."""
    bench = Bench(dut, seed=17)
    bench.hold_gens = (3, 4)
    await bench.start()
    await bench.run(4)

    # Send two headers of generation 3 that leave 10 us apart
    base = bench.now + 20
    bench.add(6, base, 10_000, gen=3)
    bench.add(6, base, 10_000, gen=3)
    await bench.run(40)
    cocotb.log.info("new generation: header 2 of generation 3 waits 10 us behind header 1")

    # Set the connection up again and send at once, unpaced
    bench.add(6, bench.now + 20, 0, gen=4)
    bench.add(6, bench.now + 20, 0, gen=4)
    await bench.run(100)
    for ident in (3, 4):
        late = bench.late_of.get(ident)
        cocotb.log.info("new generation: header %d of generation 4 left %s ns late", ident, late)
        if late is None or late > LATE_NS:
            bench.fail(f"new generation: header {ident} left {late} ns late behind a header of "
                       f"generation 3, limit {LATE_NS} ns")
    await bench.drain()
    bench.finish("new_generation")


@cocotb.test()
async def stale_due(dut):
    """Headers due long ago still wait for the interval of the header ahead of them."""
    bench = Bench(dut, seed=15)
    await bench.start()
    await bench.run(4)

    # Queue three headers of one connection due a second ago behind a 900 ns interval
    past = bench.now - (1 << 30)
    for _ in range(3):
        bench.add(9, past, 900)
    bench.add(10, bench.now + 3000, 0)
    bench.add(10, past, 0)
    cocotb.log.info("stale due: three headers of connection 9 due 2^30 ns ago, 900 ns apart")
    await bench.drain()

    # Judge lateness only after an interval, because the first header is late by its age
    for ident in (2, 3, 5):
        late = bench.late_of.get(ident)
        cocotb.log.info("stale due: header %d left %s ns after its interval", ident, late)
        if late is None or late > LATE_NS:
            bench.fail(f"stale due: header {ident} left {late} ns after its interval, "
                       f"limit {LATE_NS} ns")
    bench.finish("stale_due")


def test_tx_release():
    sources = [runner.RTL / name for name in
               ("isz_pkg.sv", "isz_rue_pkg.sv", "isz_tx_pkg.sv", "common/isz_fifo.sv",
                "common/isz_ram_1r1w.sv", "isz_tx_release.sv")]
    runner.run("isz_tx_release", "test_tx_release", sources, "tx_sched/release",
               test_dir=HERE, extra_env={"PYTHONPATH": os.pathsep.join([str(HERE.parents[1]),
                                                                        str(HERE)])})
