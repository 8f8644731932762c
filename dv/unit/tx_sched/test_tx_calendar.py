"""Calendar tests."""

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

CONNS = 256
CONN_W = 11
CYCLE_NS = 2.5
T1_MOD = 1 << 32
SLOT_NS = 32
PACE_LEAD_NS = 128
FAR_NS = 1024 * SLOT_NS * 3 // 4
LIFT_CYCLES = 3
TAKE_BACK_CYCLES = 6
STALE_NS = 4000
PIPE_NS = 16


def log(message):
    cocotb.log.info(message)


class Bench:
    """Drives the calendar as the scheduler does and checks every connection it hands back.

    The scheduler inserts a connection only while it is not in the calendar, so the bench does
    the same. A hand of a connection that waits for its own pacing time must come no earlier
    than 128 ns before that time, or the scheduler would find it held and insert it again. Every
    set-up moves the connection's generation on by two, as a teardown and a set-up do, and an
    insert of another generation than the calendar's last is handed back at once. An insert that
    finds both copies stale in their slots takes the later one back. Where one of them may
    already be in the due list, or another take-back may be under way, the bench lets the
    connection leave early.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.now = 0
        self.inserts = deque()
        self.lifts = deque()
        self.waiting = {}
        self.stale = {}
        self.hands = []
        self.leads = []
        self.errors = []
        self.insert_rate = 1.0
        self.taken_at = {}
        self.lifted_at = {}
        self.gens = {}
        self.cal_gens = {}
        self.handed_back = 0
        self.taken_back = 0
        self.last_take_back = -100

    def fail(self, message):
        cocotb.log.error(message)
        self.errors.append(message)

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CYCLE_NS, unit="ns").start(start_high=False)
        dut.rst_n.value = 0
        dut.init_done.value = 0
        dut.now.value = 0
        dut.insert_valid.value = 0
        dut.insert_conn.value = 0
        dut.insert_due.value = 0
        dut.lift_valid.value = 0
        dut.lift_conn.value = 0
        dut.lift_gen.value = 0
        dut.insert_gen.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.init_done.value = 1
        for _ in range(4 * CONNS):
            await self.step()
            if int(dut.cal_init_done.value):
                break
        for _ in range(40):
            await self.step()
        log(f"calendar swept and running at {self.now} ns")

    def insert(self, conn, due, gen=None):
        self.inserts.append((conn, due, self.gens.get(conn, 0) if gen is None else gen))

    def lift(self, conn):
        self.gens[conn] = (self.gens.get(conn, 0) + 2) % 256
        self.lifts.append((conn, self.gens[conn]))

    def stale_copies(self, conn):
        """List the stale copies of a connection that may still wait in their slots."""
        copies = [at for at in self.stale.get(conn, []) if at + STALE_NS > self.now]
        self.stale[conn] = copies
        return copies

    def both_stale(self, conn):
        """Say how an insert that finds both copies stale is placed: taken back or pending."""
        copies = self.stale_copies(conn)
        if len(copies) < 2:
            return None
        chained = all(at - SLOT_NS - PACE_LEAD_NS - PIPE_NS > self.now for at in copies)
        if chained and self.cycle - self.last_take_back > TAKE_BACK_CYCLES:
            copies.remove(max(copies))
            self.last_take_back = self.cycle
            self.taken_back += 1
            return "taken back"
        return "pending" if not chained else "beside a take-back"

    async def step(self, drive_insert=True):
        """Drive one cycle from its falling edge and check what the calendar handed back."""
        dut = self.dut
        self.cycle += 1
        self.now = int(self.cycle * CYCLE_NS)
        dut.now.value = self.now

        # Keep an insert steady until it is taken
        insert = None
        if self.inserts and drive_insert and (int(dut.insert_valid.value) or
                                              self.rng.random() < self.insert_rate):
            insert = self.inserts[0]
        dut.insert_valid.value = int(insert is not None)
        if insert is not None:
            dut.insert_conn.value = insert[0]
            dut.insert_due.value = insert[1] % T1_MOD
            dut.insert_gen.value = insert[2]
        lift, lift_gen = self.lifts.popleft() if self.lifts else (None, 0)
        dut.lift_valid.value = int(lift is not None)
        dut.lift_conn.value = lift if lift is not None else 0
        dut.lift_gen.value = lift_gen

        await ReadOnly()
        taken = insert is not None and int(dut.insert_ready.value)
        handed = int(dut.ready_conn.value) if int(dut.ready_valid.value) else None
        await FallingEdge(dut.clk)

        # Check the hand, made in this cycle from operations picked in earlier cycles
        if handed is not None:
            self.hand(handed)

        # Record the insert and the lift in the order the calendar applies them
        if lift is not None:
            self.lifted_at[lift] = self.cycle
        if taken:
            conn, due, gen = self.inserts.popleft()
            self.taken_at[conn] = self.cycle
            if conn in self.waiting:
                self.fail(f"cycle {self.cycle}: bench inserted connection {conn} while it waits")
            placed = self.both_stale(conn)
            self.waiting[conn] = {"due": due, "at": self.now, "lifted": None,
                                  "pending": placed in ("pending", "beside a take-back"),
                                  "drains": placed == "pending",
                                  "taken back": placed == "taken back"}
            if gen != self.cal_gens.get(conn, 0):
                self.waiting[conn].update(lifted=self.cycle, pending=True)
                self.cal_gens[conn] = gen
                self.handed_back += 1
        if lift is not None:
            self.cal_gens[lift] = lift_gen
        if lift is not None and lift in self.waiting and self.waiting[lift]["lifted"] is None:
            entry = self.waiting[lift]
            entry["lifted"] = self.cycle
            if not entry["pending"]:
                self.stale.setdefault(lift, []).append(entry["due"] + SLOT_NS)

    def hand(self, conn):
        entry = self.waiting.pop(conn, None)
        if entry is None:
            self.fail(f"cycle {self.cycle}: connection {conn} handed while not in the calendar")
            return
        self.hands.append((self.cycle, conn))
        if entry["lifted"] is not None:
            allowed = LIFT_CYCLES + (TAKE_BACK_CYCLES if entry["taken back"] else 0)
            if self.cycle - entry["lifted"] > allowed:
                self.fail(f"cycle {self.cycle}: connection {conn} handed "
                          f"{self.cycle - entry['lifted']} cycles after its set-up")
            return
        if entry["pending"]:
            # Forget the stale copy that a pending connection most likely left with
            copies = self.stale_copies(conn)
            if entry["drains"] and copies and min(copies) <= self.now + PACE_LEAD_NS + SLOT_NS:
                copies.remove(min(copies))
            return
        lead = entry["due"] - self.now
        self.leads.append(lead)
        if lead > PACE_LEAD_NS:
            self.fail(f"cycle {self.cycle}: connection {conn} handed {lead} ns before its "
                      f"pacing time, so it would wait again")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def settle(self, limit=40_000):
        """Run until every connection has been handed back."""
        for _ in range(limit):
            if not self.waiting and not self.inserts and not self.lifts:
                return
            await self.step()
        self.fail(f"{len(self.waiting)} connections still in the calendar after {limit} cycles, "
                  f"for example {sorted(self.waiting)[:8]}")

    def finish(self, name):
        if self.leads:
            leads = sorted(self.leads)
            log(f"{name}: {len(self.hands)} hands, {len(leads)} at their pacing time, handed "
                f"from {leads[-1]} ns ahead to {-leads[0]} ns behind it, "
                f"{self.handed_back} inserts handed back for their generation, "
                f"{self.taken_back} stale copies taken back")
        if self.errors:
            raise AssertionError(f"{name}: {len(self.errors)} errors, first: {self.errors[0]}")


@cocotb.test()
async def setup_meets_insert(dut):
    """A set-up in the cycle of an insert, or next to one, lifts exactly what was inserted."""
    bench = Bench(dut, seed=11)
    await bench.start()

    # Set up a connection at each offset from its own insert and from another's insert
    seen = set()
    conn = 10
    for offset in (-2, -1, 0, 0, 0, 1, 2, 3):
        for same in (True, False):
            conn += 1
            other = conn + 100
            target = conn if same else other
            plan = {0: "lift" if offset < 0 else "insert",
                    abs(offset): "insert" if offset < 0 else "lift"}
            if offset == 0:
                plan = {0: "both"}
            for index in range(12):
                action = plan.get(index)
                if action in ("insert", "both"):
                    bench.insert(conn, bench.now + 2000)
                if action in ("lift", "both"):
                    bench.lift(target)
                await bench.step()
            taken = bench.taken_at.get(conn)
            lifted = bench.lifted_at.get(target)
            actual = lifted - taken
            seen.add((same, actual))
            state = "waits" if conn in bench.waiting else "handed"
            log(f"set-up of {'its own' if same else 'another'} connection {actual} cycles after "
                f"the insert of {conn}: {conn} {state}")
            if same and actual >= 0 and conn in bench.waiting:
                bench.fail(f"connection {conn} still waits after a set-up {actual} cycles after "
                           f"its insert")
            if (not same or actual < 0) and conn not in bench.waiting:
                bench.fail(f"connection {conn} handed by a set-up {actual} cycles after its "
                           f"insert, of connection {target}")
        await bench.settle()
    if (True, 0) not in seen:
        bench.fail(f"no set-up met the insert of its own connection in one cycle: {sorted(seen)}")

    # Insert behind held set-ups of other connections and of its own
    for conn in (60, 61, 62):
        bench.insert(conn, bench.now + 1500)
    bench.lift(200)
    bench.lift(60)
    bench.lift(201)
    await bench.settle()
    log(f"inserts behind held set-ups: {len(bench.hands)} hands in all")
    bench.finish("setup_meets_insert")


@cocotb.test()
async def setup_meets_drain(dut):
    """A set-up in the cycle a connection is drained from the due list hands it back once."""
    bench = Bench(dut, seed=12)
    await bench.start()
    u_dut = dut.u_dut
    mask = (1 << CONN_W) - 1
    due = bench.now + 3000
    crowd = list(range(1, 121))
    for conn in crowd:
        bench.insert(conn, due)
    await bench.run(200)

    # Lift the head of the due list in its drain cycle, or while an insert holds the drain back
    counts = {"drain": 0, "insert": 0}
    fresh = iter(range(200, CONNS))
    mode = "drain"
    while any(conn in bench.waiting for conn in crowd):
        head = int(u_dut.due_head.value) & mask
        ready = (int(u_dut.due_valid.value) and not int(u_dut.lift_held.value) and
                 not bench.lifts and not bench.inserts and head in bench.waiting)
        if ready and counts[mode] < 8 and bench.rng.random() < 0.3:
            bench.lift(head)
            if mode == "insert":
                bench.insert(next(fresh), bench.now + 6000)
            counts[mode] += 1
            mode = "insert" if mode == "drain" else "drain"
        await bench.step(drive_insert=bool(bench.inserts))
    log(f"set-ups at the head of the due list: {counts['drain']} in the drain cycle, "
        f"{counts['insert']} beside an insert")
    await bench.settle()

    # Lift connections that wait in the due list behind a long drain
    due = bench.now + 3000
    for conn in crowd:
        bench.insert(conn, due)
    while bench.inserts or not int(u_dut.due_valid.value):
        await bench.step()
    late = crowd[-8:]
    for conn in late:
        bench.lift(conn)
    await bench.run(len(late) + LIFT_CYCLES)
    if any(conn in bench.waiting for conn in late):
        bench.fail(f"set-ups left {[c for c in late if c in bench.waiting]} in the due list")
    await bench.settle()
    log(f"set-ups of {late} while they waited in the due list")
    bench.finish("setup_meets_drain")


@cocotb.test()
async def crowded_drain(dut):
    """Connections drained late from a crowded due list are never handed before their time."""
    bench = Bench(dut, seed=13)
    await bench.start()
    due = bench.now + 3000
    crowd = list(range(0, 160))
    for conn in crowd:
        bench.insert(conn, due + bench.rng.randrange(0, 2 * SLOT_NS))
    await bench.run(400)
    log(f"{len(crowd)} connections due within two slots of {due} ns, {due - bench.now} ns ahead")

    # Insert other connections in every other cycle while the due list drains
    others = list(range(160, CONNS))
    bench.insert_rate = 0.5
    for conn in others:
        bench.insert(conn, due + 8000 + bench.rng.randrange(0, 4000))
    while any(conn in bench.waiting for conn in crowd) and bench.cycle < 40_000:
        await bench.step()
    crowd_leads = bench.leads[:]
    latest = -min(crowd_leads)
    log(f"crowd handed from {max(crowd_leads)} ns before to {latest} ns after its pacing times, "
        f"{len(crowd_leads)} hands")
    await bench.settle()
    bench.finish("crowded_drain")


@cocotb.test()
async def random_setups(dut):
    """Random inserts and set-ups across the horizon keep one hand per insert."""
    bench = Bench(dut, seed=14)
    bench.insert_rate = 0.6
    await bench.start()
    rng = bench.rng
    for _ in range(60_000):
        if len(bench.inserts) < 4 and rng.random() < 0.3:
            conn = rng.randrange(CONNS)
            queued = {each for each, _, _ in bench.inserts}
            if conn not in bench.waiting and conn not in queued:
                bench.insert(conn, bench.now + rng.randrange(-200, rng.choice((400, 4000, FAR_NS))))
        if not bench.lifts and rng.random() < 0.01:
            waiting = sorted(bench.waiting)
            queued = [each for each, _, _ in bench.inserts]
            pick = rng.random()
            if waiting and pick < 0.6:
                bench.lift(rng.choice(waiting))
            elif queued and pick < 0.8:
                bench.lift(rng.choice(queued))
            else:
                bench.lift(rng.randrange(CONNS))
        await bench.step()
    await bench.settle()
    bench.finish("random_setups")


@cocotb.test()
async def insert_behind_setup(dut):
    """An insert decided before a set-up and taken after it is handed back at once."""
    bench = Bench(dut, seed=16)
    await bench.start()
    conn = 9
    old = bench.gens.get(conn, 0)
    bench.lift(conn)
    await bench.run(4)

    # Insert with the generation of the earlier incarnation, due 6 us ahead
    bench.insert(conn, bench.now + 6000, gen=old)
    await bench.run(LIFT_CYCLES + 2)
    if conn in bench.waiting:
        bench.fail(f"insert of generation {old} after the set-up of {bench.gens[conn]} waits")
    log(f"insert of generation {old} after a set-up of {bench.gens[conn]}: handed back at once")

    # The next insert of the new generation is handed back once more, then waits
    for attempt in range(2):
        bench.insert(conn, bench.now + 3000)
        await bench.run(LIFT_CYCLES + 2)
        state = "waits" if conn in bench.waiting else "handed back"
        log(f"insert {attempt + 1} of generation {bench.gens[conn]}: {state}")
    if conn not in bench.waiting:
        bench.fail("second insert of the new generation does not wait")
    await bench.settle()
    bench.finish("insert_behind_setup")


@cocotb.test()
async def both_copies_stale(dut):
    """A connection paced again after any number of set-ups that found it waiting keeps its time."""
    bench = Bench(dut, seed=15)
    await bench.start()
    conn = 5

    # Set up six times, each time while the connection waits for a later slot than the next one.
    # Two other connections share each slot, so the copy sits at the tail, in the middle or at
    # the head of its slot chain.
    stale = []
    positions = ("tail", "head", "middle")
    for round_number in range(6):
        due = bench.now + 9000 - 1000 * round_number
        others = [100 + 2 * round_number, 101 + 2 * round_number]
        order = [conn] + others
        for _ in range(round_number % 3):
            order.append(order.pop(0))
        for each in order:
            bench.insert(each, due)
        await bench.run(20)
        if conn not in bench.waiting:
            bench.fail(f"set-up {round_number + 1}: insert due {due} ns handed back at once")
        bench.lift(conn)
        await bench.run(20)
        stale.append(due)
        log(f"set-up {round_number + 1}: connection lifted from the "
            f"{positions[round_number % 3]} of its slot chain at {due} ns")

    # Pace again, to a time before every stale slot
    due = bench.now + 1000
    bench.insert(conn, due)
    await bench.run(4)
    entry = bench.waiting[conn]
    if entry["pending"] or not entry["taken back"]:
        bench.fail("bench does not see a stale copy taken back")
    await bench.settle()
    left = [cycle for cycle, each in bench.hands if each == conn][-1] * CYCLE_NS
    late = left - due
    log(f"connection handed {late:.0f} ns after its pacing time, the earliest stale slot "
        f"{min(stale) - due} ns after it, {bench.taken_back} stale copies taken back")
    if not -PACE_LEAD_NS <= late <= 0:
        bench.fail(f"connection handed {late:.0f} ns after its pacing time, expected within "
                   f"{PACE_LEAD_NS} ns before it")

    # Let the stale copies that were not taken back drain, and check that none is handed
    await bench.run(int((max(stale) - bench.now + 500) / CYCLE_NS))
    hands = len([hand for hand in bench.hands if hand[1] == conn])
    if hands != 7:
        bench.fail(f"connection {conn} handed {hands} times, expected 7")
    bench.finish("both_copies_stale")


@cocotb.test()
async def take_back_edges(dut):
    """An insert beside a take-back is handed back, and one behind a drained stale copy waits."""
    bench = Bench(dut, seed=17)
    await bench.start()

    # Leave two stale copies for each of two connections
    pair = (40, 41)
    for conn in pair:
        for offset in (6000, 7000):
            bench.insert(conn, bench.now + offset)
            await bench.run(10)
            bench.lift(conn)
            await bench.run(10)

    # Insert both in consecutive cycles, so the second meets the take-back of the first
    for conn in pair:
        bench.insert(conn, bench.now + 2000)
    await bench.run(4 + TAKE_BACK_CYCLES)
    placed = [conn for conn in pair if conn in bench.waiting]
    log(f"inserts of {pair} in consecutive cycles with both copies stale: {placed} placed")
    if placed != [pair[0]]:
        bench.fail(f"expected only {pair[0]} placed and {pair[1]} handed back, placed {placed}")
    bench.insert(pair[1], bench.now + 2000)
    await bench.run(4 + TAKE_BACK_CYCLES)
    if pair[1] not in bench.waiting:
        bench.fail(f"second insert of {pair[1]} handed back again")
    await bench.settle()

    # Leave one stale copy at the tail of a crowded slot and another in a later slot
    conn = 50
    soon = bench.now + 1500
    bench.insert(conn, soon)
    for other in range(60, 200):
        bench.insert(other, soon)
    while bench.inserts:
        await bench.step()
    bench.lift(conn)
    await bench.run(10)
    bench.insert(conn, bench.now + 6000)
    await bench.run(10)
    bench.lift(conn)
    await bench.run(10)

    # Insert while the first stale copy waits in the due list, so it leaves with that copy
    while bench.now < soon - PACE_LEAD_NS + SLOT_NS + 8:
        await bench.step()
    due = bench.now + 3000
    bench.insert(conn, due)
    await bench.run(4)
    if not bench.waiting[conn]["pending"]:
        bench.fail("bench does not see a stale copy in the due list")
    for _ in range(400):
        if conn not in bench.waiting:
            break
        await bench.step()
    early = due - bench.now
    log(f"insert behind a stale copy in the due list handed {early} ns before its pacing time")
    if conn in bench.waiting:
        bench.fail("insert behind a stale copy in the due list not handed with it")

    # Its next insert takes the freed copy and keeps its pacing time
    bench.insert(conn, due)
    await bench.run(4)
    entry = bench.waiting[conn]
    if entry["pending"] or entry["taken back"]:
        bench.fail("insert after the drain of a stale copy does not find a free copy")
    await bench.settle()
    bench.finish("take_back_edges")


def test_tx_calendar():
    sources = [runner.RTL / name for name in
               ("isz_pkg.sv", "isz_rue_pkg.sv", "isz_tx_pkg.sv", "common/isz_ram_1r1w.sv",
                "isz_tx_list.sv", "isz_tx_calendar.sv")] + [HERE / "tb_tx_calendar.sv"]
    runner.run("tb_tx_calendar", "test_tx_calendar", sources, "tx_sched/calendar",
               parameters={"CONNS": CONNS}, test_dir=HERE,
               extra_build_args=[str(runner.ROOT / "lint" / "verilator.vlt")])
