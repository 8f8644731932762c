"""Context store unit tests."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from common import runner  # noqa: E402

HERE = Path(__file__).resolve().parent

PORTS = 6
MAX_HELD = 4
SLOT_W = 2
SEGS = 7
CONN_W = 11
SLICES = 2
CACHE_LINES = 16
LATENCY_BOUND = 400
WATCHDOG_CYCLES = 4 * LATENCY_BOUND
PROGRESS_EVERY = 2000


class Client:
    """One port's client: offers acquires, holds granted locks, releases them."""

    def __init__(self, port):
        self.port = port
        self.offer = None
        self.waiting = deque()
        self.slots = deque()
        self.held = []
        self.pinned = set()

    def clear(self):
        self.offer = None
        self.waiting.clear()
        self.slots.clear()
        self.held.clear()
        self.pinned.clear()

    def release_at(self, conn, cycle):
        """Release a pinned connection at the given cycle."""
        self.pinned.discard(conn)
        for h in self.held:
            if h[1] == conn:
                h[0] = cycle
                return
        raise AssertionError(f"port {self.port} does not hold {conn}")


class Bench:
    """Drives the six ports and checks every grant against a reference of released contexts."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.conns = int(os.environ.get("CTX_CONNS", "64"))
        views = os.environ.get("CTX_VIEWS", "")
        self.views = [int(v, 16) for v in views.split(",")] if views else [(1 << SEGS) - 1] * PORTS
        self.passing = int(os.environ.get("CTX_PASS", "2"), 16)
        self.passes = 0
        self.clients = [Client(p) for p in range(PORTS)]
        self.cycle = 0
        self.reset_model()
        self.ctx_w = 0
        self.seg_lsb = []
        self.seg_width = []
        self.gnt_ctx = [getattr(dut, f"gnt_ctx_{p}") for p in range(PORTS)]
        self.rel_ctx = [getattr(dut, f"rel_ctx_{p}") for p in range(PORTS)]
        self.picker = lambda client: None
        self.hold_range = (0, 8)
        self.full_masks = False
        self.latencies = []
        self.repeats = 0
        self.worst_latency = 0
        self.grants = 0
        self.accepted = [0] * SLICES
        self.peak_busy = [0] * SLICES

    def reset_model(self):
        self.model = {}
        self.holder = {}
        self.log = []
        for client in self.clients:
            client.clear()

    def read_layout(self):
        lsb = int(self.dut.seg_lsb.value)
        width = int(self.dut.seg_width.value)
        self.seg_lsb = [(lsb >> (16 * s)) & 0xFFFF for s in range(SEGS)]
        self.seg_width = [(width >> (16 * s)) & 0xFFFF for s in range(SEGS)]
        self.ctx_w = self.seg_lsb[-1] + self.seg_width[-1]
        self.view_bits = [self.merge(0, (1 << self.ctx_w) - 1, v) for v in self.views]

    def segment(self, value, s):
        return (value >> self.seg_lsb[s]) & ((1 << self.seg_width[s]) - 1)

    def merge(self, old, new, mask):
        for s in range(SEGS):
            if mask >> s & 1:
                field = ((1 << self.seg_width[s]) - 1) << self.seg_lsb[s]
                old = (old & ~field) | (new & field)
        return old

    async def start(self, reset_cycles=4):
        """Apply reset, hold an acquire on port 0 across it, and wait for the init sweep."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.acq_valid.value = 0
        dut.rel_valid.value = 0
        dut.acq_conn.value = 0
        dut.rel_conn.value = 0
        dut.rel_mask.value = 0
        self.reset_model()
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
            assert int(dut.acq_ready.value) == 0, "acq_ready high during reset"
        self.read_layout()

        # Offer an acquire from the first cycle after reset
        probe = self.rng.randrange(self.conns)
        dut.acq_conn.value = probe
        dut.acq_valid.value = 1
        dut.rst_n.value = 1
        sweep = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            sweep += 1
            ready = int(dut.acq_ready.value)
            done = int(dut.init_done.value)
            assert done or ready == 0, "acq_ready high before init_done"
            if ready & 1:
                break
            assert sweep < self.conns, "init sweep did not finish"
        self.clients[0].waiting.append((probe, self.cycle))
        self.clients[0].slots.append(self.slot_of(self.dut.acq_slot, 0))
        self.accepted[probe % SLICES] += 1
        cocotb.log.info("init sweep done after %d cycles, first acquire taken at once", sweep)

    async def step(self):
        """Run one cycle: check grants, drive releases and acquires."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        gnt_valid = int(dut.gnt_valid.value)
        ready = int(dut.acq_ready.value)
        if gnt_valid:
            gnt_conn = int(dut.gnt_conn.value)
            for p in range(PORTS):
                if gnt_valid >> p & 1:
                    self.check_grant(p, (gnt_conn >> (CONN_W * p)) & ((1 << CONN_W) - 1),
                                     self.slot_of(dut.gnt_slot, p))
        self.drive_releases()
        taken = sum(self.accepted)
        self.drive_acquires(ready)
        self.track_busy()
        self.check_progress(gnt_valid or sum(self.accepted) != taken)

    def check_progress(self, moved):
        """Fail when acquires wait or are offered and nothing is granted or taken for long."""
        if moved or not any(c.offer is not None or c.waiting for c in self.clients):
            self.last_progress = self.cycle
        stalled = self.cycle - getattr(self, "last_progress", self.cycle)
        assert stalled <= WATCHDOG_CYCLES, (
            f"watchdog: no grant and no acquire taken for {stalled} cycles at cycle {self.cycle}")

    def slot_of(self, signal, port):
        return (int(signal.value) >> (SLOT_W * port)) & ((1 << SLOT_W) - 1)

    def check_grant(self, port, conn, slot):
        client = self.clients[port]
        assert client.waiting, f"port {port}: grant of {conn} with no acquire outstanding"
        # A passing port keeps its request order per connection, the others keep it for all
        index = 0
        if self.passing >> port & 1:
            index = next((i for i, (c, _) in enumerate(client.waiting) if c == conn), 0)
        expect, accepted = client.waiting[index]
        assert conn == expect, f"port {port}: grant of {conn}, expected {expect} (request order)"
        assert slot == client.slots[index], (
            f"port {port}: grant of {conn} in lock slot {slot}, acquired in {client.slots[index]}")
        if index:
            self.passes += 1
            self.log.append(("pass", self.cycle, port, conn))
        del client.waiting[index]
        del client.slots[index]
        assert conn not in self.holder, (
            f"port {port}: grant of {conn} while port {self.holder[conn]} holds it")
        value = int(self.gnt_ctx[port].value)
        want = self.model.get(conn, 0) & self.view_bits[port]
        if value != want:
            segments = [s for s in range(SEGS) if self.segment(value, s) != self.segment(want, s)]
            raise AssertionError(f"port {port}: context of {conn} differs from the last release "
                                 f"in segments {segments} at cycle {self.cycle}")
        latency = self.cycle - accepted
        assert latency <= LATENCY_BOUND, f"port {port}: grant of {conn} took {latency} cycles"
        self.worst_latency = max(self.worst_latency, latency)
        self.latencies.append(latency)
        self.grants += 1
        self.holder[conn] = port
        self.log.append(("grant", self.cycle, port, conn))
        hold = self.rng.randint(*self.hold_range)
        if conn in client.pinned:
            hold = 1 << 30
        client.held.append([self.cycle + hold, conn])

    def drive_releases(self):
        valid = 0
        conns = 0
        masks = 0
        for client in self.clients:
            due = [h for h in client.held if h[0] <= self.cycle]
            if not due:
                continue
            release = self.rng.choice(due)
            client.held.remove(release)
            conn = release[1]
            p = client.port
            mask = (1 << SEGS) - 1 if self.full_masks else self.rng.getrandbits(SEGS)
            mask &= self.views[p]
            data = self.rng.getrandbits(self.ctx_w)
            valid |= 1 << p
            conns |= conn << (CONN_W * p)
            masks |= mask << (SEGS * p)
            self.rel_ctx[p].value = data
            self.model[conn] = self.merge(self.model.get(conn, 0), data, mask)
            del self.holder[conn]
            self.log.append(("release", self.cycle, p, conn))
        self.dut.rel_valid.value = valid
        if valid:
            self.dut.rel_conn.value = conns
            self.dut.rel_mask.value = masks

    def drive_acquires(self, ready):
        valid = 0
        conns = 0
        for client in self.clients:
            p = client.port
            if len(client.waiting) + len(client.held) >= MAX_HELD:
                assert not ready >> p & 1, f"port {p}: acq_ready high with {MAX_HELD} locks held"
            if client.offer is None:
                client.offer = self.picker(client)
            if client.offer is None:
                continue
            valid |= 1 << p
            conns |= client.offer << (CONN_W * p)
            if ready >> p & 1:
                if any(c == client.offer for c, _ in client.waiting) or any(
                        h[1] == client.offer for h in client.held):
                    self.repeats += 1
                client.waiting.append((client.offer, self.cycle))
                client.slots.append(self.slot_of(self.dut.acq_slot, p))
                self.accepted[client.offer % SLICES] += 1
                client.offer = None
        self.dut.acq_valid.value = valid
        self.dut.acq_conn.value = conns

    def track_busy(self):
        """Count distinct connections per slice that are held or awaited, which bounds cache use."""
        busy = [set() for _ in range(SLICES)]
        for client in self.clients:
            for conn, _ in client.waiting:
                busy[conn % SLICES].add(conn)
            for _, conn in client.held:
                busy[conn % SLICES].add(conn)
        for s in range(SLICES):
            self.peak_busy[s] = max(self.peak_busy[s], len(busy[s]))

    async def run(self, cycles, name):
        start = self.cycle
        for n in range(cycles):
            await self.step()
            if (n + 1) % PROGRESS_EVERY == 0:
                cocotb.log.info("%s: %d cycles, %d grants, worst latency %d",
                                name, n + 1, self.grants, self.worst_latency)
        return self.cycle - start

    async def drain(self, name, quiet=False):
        """Stop new acquires and wait until every lock is released."""
        self.picker = lambda client: None
        for _ in range(LATENCY_BOUND * 4):
            await self.step()
            if all(c.offer is None and not c.waiting and not c.held for c in self.clients):
                if not quiet:
                    cocotb.log.info("%s: drained at cycle %d", name, self.cycle)
                return
        raise AssertionError(f"{name}: locks still held or awaited after drain")

    async def single(self, port, conn):
        """Acquire one connection on an otherwise idle store and return the grant latency."""
        offers = deque([conn])
        count = len(self.latencies)
        self.picker = lambda client: offers.popleft() if client.port == port and offers else None
        while len(self.latencies) == count:
            await self.step()
        await self.drain("single", quiet=True)
        await self.run(4, "idle")
        return self.latencies[-1]

    def summary(self, name):
        mean = sum(self.latencies) / max(len(self.latencies), 1)
        cocotb.log.info("%s: %d grants, latency mean %.1f, worst %d cycles, %d passed",
                        name, self.grants, mean, self.worst_latency, self.passes)


async def setup(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    bench = Bench(dut, seed)
    await bench.start()
    return bench


def random_picker(bench, rate, conns):
    def pick(client):
        if bench.rng.random() >= rate:
            return None
        return bench.rng.choice(conns)
    return pick


@cocotb.test()
async def init_sweep(dut):
    """Every context reads zero after the sweep, over random initial RAM contents."""
    bench = await setup(dut, 11)
    order = deque(range(bench.conns))
    bench.hold_range = (0, 0)
    bench.picker = lambda client: order.popleft() if order else None
    while order:
        await bench.step()
    await bench.drain("init_sweep")
    assert bench.grants == bench.conns + 1
    cocotb.log.info("init_sweep: %d contexts read zero", bench.conns)


@cocotb.test()
async def latency(dut):
    """Grant latency on an idle store for a clean miss, a hit and a miss that writes back."""
    bench = await setup(dut, 17)
    bench.hold_range = (0, 0)
    bench.full_masks = True
    await bench.drain("latency")
    base = 2 * bench.rng.randrange(bench.conns // (2 * CACHE_LINES + 2))
    miss = await bench.single(1, base)
    hit = await bench.single(2, base)
    cocotb.log.info("latency: clean miss %d cycles, hit %d cycles", miss, hit)

    # Dirty every line of slice 0, then miss once more
    others = [base + 2 * (i + 1) for i in range(CACHE_LINES)]
    for conn in others[:-1]:
        await bench.single(3, conn)
    dirty_miss = await bench.single(4, others[-1])
    cocotb.log.info("latency: miss with a dirty victim %d cycles", dirty_miss)
    assert hit <= 2, f"hit took {hit} cycles"
    assert miss <= 5 and dirty_miss <= 5, f"misses took {miss} and {dirty_miss} cycles"


@cocotb.test()
async def random_traffic(dut):
    """Random acquires over every connection with random holds, masks and data."""
    bench = await setup(dut, 12)
    bench.picker = random_picker(bench, 0.5, list(range(bench.conns)))
    await bench.run(6000, "random_traffic")
    await bench.drain("random_traffic")
    bench.summary("random_traffic")


@cocotb.test()
async def all_lines_busy(dut):
    """Every port holds several connections of slice 0, so misses wait for a free line."""
    bench = await setup(dut, 13)
    even = [c for c in range(bench.conns) if c % SLICES == 0]
    bench.hold_range = (6, 8)
    bench.picker = random_picker(bench, 1.0, even)
    probe = SliceProbe(dut, 0)
    for n in range(4000):
        await step_probed(bench, [probe])
        if (n + 1) % PROGRESS_EVERY == 0:
            cocotb.log.info("all_lines_busy: %d cycles, %d grants, %d stalled admissions",
                            n + 1, bench.grants, probe.stalls)
    await bench.drain("all_lines_busy")
    bench.summary("all_lines_busy")
    cocotb.log.info("all_lines_busy: peak of %d connections busy in slice 0 (%d lines), "
                    "admission stalled %d cycles with no victim", bench.peak_busy[0], CACHE_LINES,
                    probe.stalls)
    assert bench.peak_busy[0] > CACHE_LINES, "traffic never needed more lines than the cache has"
    assert probe.stalls > 0, "admission never stalled for want of a victim"


@cocotb.test()
async def thrash(dut):
    """Back-to-back acquires over every connection with short holds; measures throughput."""
    bench = await setup(dut, 14)
    bench.hold_range = (0, 3)
    bench.picker = random_picker(bench, 1.0, list(range(bench.conns)))
    await bench.run(500, "thrash warm-up")
    before = list(bench.accepted)
    cycles = await bench.run(6000, "thrash")
    rates = [(bench.accepted[s] - before[s]) / cycles for s in range(SLICES)]
    await bench.drain("thrash")
    bench.summary("thrash")
    cocotb.log.info("thrash: %s acquires per cycle per slice over %d connections, worst latency %d",
                    ", ".join(f"{r:.3f}" for r in rates), bench.conns, bench.worst_latency)
    for r in rates:
        assert r >= 0.6, f"throughput {r:.3f} per slice is below 0.6"


@cocotb.test()
async def hot_spot(dut):
    """All six ports hammer three connections, re-acquiring ones they already hold."""
    bench = await setup(dut, 15)
    hot = bench.rng.sample(range(bench.conns), 3)
    cocotb.log.info("hot_spot: connections %s", hot)
    bench.picker = random_picker(bench, 1.0, hot)
    await bench.run(4000, "hot_spot")
    await bench.drain("hot_spot")
    bench.summary("hot_spot")
    cocotb.log.info("hot_spot: %d acquires of a connection the port already held or awaited",
                    bench.repeats)
    assert bench.repeats > 100, "too few repeated acquires from one port"
    for conn in hot:
        grants = sum(1 for e in bench.log if e[0] == "grant" and e[3] == conn)
        cocotb.log.info("hot_spot: connection %d granted %d times", conn, grants)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during heavy traffic, then traffic again from zeroed contexts."""
    bench = await setup(dut, 16)
    every = list(range(bench.conns))
    bench.picker = random_picker(bench, 0.8, every)
    await bench.run(1500 + bench.rng.randrange(200), "before reset")
    held = sum(len(c.held) + len(c.waiting) for c in bench.clients)
    cocotb.log.info("reset_mid_traffic: reset at cycle %d with %d acquires in flight",
                    bench.cycle, held)
    await bench.start(reset_cycles=3)
    bench.picker = random_picker(bench, 0.8, every)
    await bench.run(3000, "after reset")
    await bench.drain("reset_mid_traffic")
    bench.summary("reset_mid_traffic")


@cocotb.test()
async def grant_passes_held(dut):
    """The transmit port's acquire of a free connection passes its acquire of a held one."""
    bench = await setup(dut, 18)
    tx, holder = 1, 2
    assert bench.passing >> tx & 1, "the transmit port does not let grants pass"
    bench.hold_range = (2, 4)
    await bench.drain("grant_passes_held", quiet=True)
    clients = bench.clients
    offers = {p: deque() for p in range(PORTS)}
    worst = 0
    for round_number in range(8):
        bench.picker = lambda client: offers[client.port].popleft() if offers[client.port] else None
        held, free = bench.rng.sample(range(bench.conns), 2)
        if round_number % 2:
            free = held ^ 2

        # Lock one connection on another port
        offers[holder].append(held)
        clients[holder].pinned.add(held)
        await wait_for(bench, lambda: any(h[1] == held for h in clients[holder].held),
                       "lock of the held connection")

        # Ask for held, free, held, free on the transmit port
        start = len(bench.log)
        offers[tx].extend([held, free, held, free])
        await wait_for(bench, lambda: sum(1 for e in bench.log[start:]
                                          if e[0] == "grant" and e[2] == tx) == 2,
                       "grants of the free connection")
        frees = [e for e in bench.log[start:] if e[0] == "grant" and e[2] == tx]
        assert [e[3] for e in frees] == [free, free], (
            f"round {round_number}: transmit grants {[e[3] for e in frees]} while {held} is held")
        assert len(clients[tx].waiting) == 2, "acquires of the held connection not waiting"
        worst = max(worst, bench.latencies[-2])

        # Free the held connection and check both of its grants follow, in order
        clients[holder].release_at(held, bench.cycle)
        await bench.drain("grant_passes_held", quiet=True)
        grants = [e[3] for e in bench.log[start:] if e[0] == "grant" and e[2] == tx]
        assert grants == [free, free, held, held], f"round {round_number}: grants {grants}"
        cocotb.log.info("grant_passes_held: round %d, %d passed %d, first grant of it in %d cycles",
                        round_number, free, held, bench.latencies[-4])
    cocotb.log.info("grant_passes_held: %d grants passed an older acquire, worst first grant of "
                    "the free connection %d cycles", bench.passes, worst)
    assert bench.passes >= 16, f"only {bench.passes} grants passed an older acquire"
    assert worst <= 6, f"a grant that passed took {worst} cycles"


async def wait_for(bench, condition, what, limit=LATENCY_BOUND):
    """Step until the condition holds."""
    for _ in range(limit):
        if condition():
            return
        await bench.step()
    raise AssertionError(f"{what} did not happen within {limit} cycles")


def direct_ports(views, widths):
    """Ports that write the line RAM from their release bus: widest view first, disjoint views."""
    chosen = []
    taken = 0
    while True:
        best, best_width = None, 0
        for p in reversed(range(PORTS)):
            width = sum(widths[s] for s in range(SEGS) if views[p] >> s & 1)
            if p not in chosen and views[p] & taken == 0 and width > best_width:
                best, best_width = p, width
        if best is None:
            return chosen
        chosen.append(best)
        taken |= views[best]


class SliceProbe:
    """Counts what one slice's line RAM does each cycle."""

    def __init__(self, dut, index):
        self.slice = dut.u_store.g_slice[index].u_slice
        self.fills = 0
        self.drains = 0
        self.met = 0
        self.peak_parked = 0
        self.parked_cycles = 0
        self.stalls = 0
        self.fill_cycles = set()
        self.bench_cycle = lambda: 0

    def sample(self):
        sl = self.slice
        fill = int(sl.fill_write_valid.value)
        drain = int(sl.write_valid.value)
        parked = bin(int(sl.drain_valid.value)).count("1")
        self.fills += fill
        self.drains += drain
        if fill:
            self.fill_cycles.add(self.bench_cycle())
        self.met += bool(fill and drain)
        self.peak_parked = max(self.peak_parked, parked)
        self.parked_cycles += parked > 1
        picked = int(sl.admit_pick.value)
        if picked and not int(sl.hit.value) and int(sl.victim_vector.value) == 0:
            self.stalls += 1


async def step_probed(bench, probes, cycles=1):
    for _ in range(cycles):
        await bench.step()
        for probe in probes:
            probe.sample()


async def wait_probed(bench, probes, condition, what, limit=LATENCY_BOUND):
    for _ in range(limit):
        if condition():
            return
        await step_probed(bench, probes)
    raise AssertionError(f"{what} did not happen within {limit} cycles")


async def drain_probed(bench, probes, name):
    """Stop new acquires and step, sampling the probes, until every lock is released."""
    bench.picker = lambda client: None
    for _ in range(LATENCY_BOUND * 4):
        await step_probed(bench, probes)
        if all(c.offer is None and not c.waiting and not c.held for c in bench.clients):
            return
    raise AssertionError(f"{name}: locks still held or awaited after drain")


async def read_back(bench, port, conns, name):
    """Acquire every connection once with no hold, so each grant is checked against the model."""
    offers = deque(conns)
    bench.hold_range = (0, 0)
    bench.picker = lambda client: offers.popleft() if client.port == port and offers else None
    await wait_for(bench, lambda: not offers and bench.clients[port].offer is None,
                   f"{name}: read-back acquires", limit=4 * LATENCY_BOUND)
    await bench.drain(name, quiet=True)


@cocotb.test()
async def release_meets_fill(dut):
    """A release and a fill on one slice's segments in one cycle, with a waiter on the released
    line and every other line busy, so the released line is the only victim once its waiter is
    done. The releasing ports alternate between buffered ports and a direct one."""
    bench = await setup(dut, 18)
    probe = SliceProbe(dut, 0)
    probe.bench_cycle = lambda: bench.cycle
    direct = direct_ports(bench.views, bench.seg_width)
    cocotb.log.info("release_meets_fill: direct ports %s", direct)
    arrivals = 0
    met_total = 0
    parked_total = 0
    for offset in range(8):
        await bench.start()
        bench.full_masks = True
        bench.hold_range = (2, 2)
        await bench.drain("release_meets_fill", quiet=True)
        even = [c for c in range(bench.conns) if c % SLICES == 0]
        lines = even[:CACHE_LINES]
        first, second, spare = lines[0], lines[4], lines[-1]
        missing, late = even[CACHE_LINES], even[CACHE_LINES + 1]
        offers = {p: deque() for p in range(PORTS)}
        bench.picker = lambda client: offers[client.port].popleft() if offers[client.port] else None
        clients = bench.clients

        # Lock every line of slice 0, four per port, with the direct port among the holders on
        # odd offsets
        holders = [0, 1, 2, 3]
        misser, waiter = 5, 4
        if offset % 2 and direct:
            holders[0] = direct[0]
            misser = next(p for p in range(PORTS) if p not in holders and p != waiter)
        for k, p in enumerate(holders):
            for conn in lines[4 * k:4 * k + 4]:
                offers[p].append(conn)
                clients[p].pinned.add(conn)
        await wait_probed(bench, [probe], lambda: sum(len(c.held) for c in clients) == CACHE_LINES,
                          "locking every line")

        # Free one line, then queue waiters on two locked lines
        clients[holders[3]].release_at(spare, bench.cycle)
        await wait_probed(bench, [probe], lambda: spare not in bench.holder, "release of the spare line")
        await step_probed(bench, [probe], 4)
        offers[waiter].extend([first, second])
        await wait_probed(bench, [probe], lambda: len(clients[waiter].waiting) == 2,
                          "waiters on locked lines")
        await step_probed(bench, [probe], 4)

        # Miss into the spare line, and release both waited-on lines around its fill, from the
        # cycle the miss is accepted on
        start = bench.cycle
        met_before, parked_before = probe.met, probe.parked_cycles
        offers[misser].extend([missing, late])
        clients[misser].pinned.update([missing, late])
        clients[holders[0]].release_at(first, start + offset // 2)
        clients[holders[1]].release_at(second, start + offset // 2)
        await step_probed(bench, [probe])
        assert any(c == missing for c, _ in clients[misser].waiting), "missing connection not accepted"
        await step_probed(bench, [probe], 12)
        await wait_probed(bench, [probe], lambda: any(h[1] == late for h in clients[misser].held),
                          "grant of the late connection")
        order = [e for e in bench.log if e[3] in (first, second, late)]
        late_grant = next(e[1] for e in order if e[0] == "grant" and e[3] == late)
        freed = [e[1] for e in order if e[0] == "release" and e[2] == waiter]
        assert freed and min(freed) < late_grant, (
            f"offset {offset}: {late} granted at {late_grant} before a waited-on line was free")
        released = [e[1] for e in order if e[0] == "release" and e[3] in (first, second) and e[1] >= start]
        arrived = sum(1 for c in released if c in probe.fill_cycles)
        arrivals += arrived
        met = probe.met - met_before
        parked = probe.parked_cycles - parked_before
        cocotb.log.info("release_meets_fill: offset %d, holders %s, %d releases arrived in a fill "
                        "cycle, %d drain writes met a fill write, %d cycles with two parked "
                        "releases, late miss granted at +%d",
                        offset, holders, arrived, met, parked, late_grant - start)
        met_total += met
        parked_total += parked

        # Release everything, then read every touched context back through misses
        for client in clients:
            for conn in list(client.pinned):
                client.release_at(conn, bench.cycle)
        await bench.drain("release_meets_fill", quiet=True)
        # Twice the cache's worth of other connections evicts every touched line first
        await read_back(bench, 2, even[CACHE_LINES + 2:3 * CACHE_LINES + 2] + lines + [missing, late],
                        "release_meets_fill")
    cocotb.log.info("release_meets_fill: %d releases arrived in a fill cycle, %d drain writes met "
                    "a fill write, %d cycles with two parked releases", arrivals, met_total,
                    parked_total)
    assert arrivals > 0, "no release arrived in the cycle of a fill write"
    assert met_total > 0, "no drain write met a fill write"
    assert parked_total > 0, "no two releases waited for the write port together"


@cocotb.test()
async def burst_release(dut):
    """Three ports release into slice 0 in one cycle and the other three in the next, twice over,
    with a waiter on every released line. Every waiter must see the data of its line's release."""
    bench = await setup(dut, 19)
    probe = SliceProbe(dut, 0)
    for rounds in range(3):
        await bench.start()
        bench.full_masks = rounds != 1
        bench.hold_range = (1, 3)
        await bench.drain("burst_release", quiet=True)
        even = [c for c in range(bench.conns) if c % SLICES == 0]
        conns = bench.rng.sample(even[:CACHE_LINES + 4], 2 * PORTS)
        offers = {p: deque() for p in range(PORTS)}
        bench.picker = lambda client: offers[client.port].popleft() if offers[client.port] else None
        clients = bench.clients

        # Each port locks two connections of slice 0
        for p in range(PORTS):
            for conn in conns[2 * p:2 * p + 2]:
                offers[p].append(conn)
                clients[p].pinned.add(conn)
        await wait_probed(bench, [probe], lambda: sum(len(c.held) for c in clients) == 2 * PORTS,
                          "locking twelve lines")

        # Queue a waiter from the next port on every locked line
        for p in range(PORTS):
            offers[(p + 1) % PORTS].extend(conns[2 * p:2 * p + 2])
        await wait_probed(bench, [probe], lambda: all(len(c.waiting) == 2 for c in clients),
                          "waiters on every locked line")
        await step_probed(bench, [probe], 4)

        # Release three ports a cycle, each port twice in a row
        start = bench.cycle + 1
        for p in range(PORTS):
            group = 0 if p < PORTS // 2 else 1
            clients[p].release_at(conns[2 * p], start + group)
            clients[p].release_at(conns[2 * p + 1], start + 2 + group)
        peak_before = probe.peak_parked
        probe.peak_parked = 0
        await drain_probed(bench, [probe], "burst_release")
        releases = [e for e in bench.log if e[0] == "release" and start <= e[1] <= start + 3]
        per_cycle = [sum(1 for e in releases if e[1] == start + k) for k in range(4)]
        cocotb.log.info("burst_release: round %d, releases per cycle %s, peak of %d parked "
                        "releases in slice 0", rounds, per_cycle, probe.peak_parked)
        assert per_cycle == [3, 3, 3, 3], f"releases per cycle {per_cycle}, expected three each"
        assert probe.peak_parked >= 2, "releases never queued for the write port"
        probe.peak_parked = max(probe.peak_parked, peak_before)
        await read_back(bench, rounds % PORTS, conns, "burst_release")
    direct = direct_ports(bench.views, bench.seg_width)
    directs = sum(1 for e in bench.log if e[0] == "release" and e[2] in direct and e[3] % SLICES == 0)
    cocotb.log.info("burst_release: %d drains from buffers and %d direct releases in slice 0",
                    probe.drains, directs)


@cocotb.test()
async def views_back_to_back(dut):
    """Two ports of disjoint views, then two of overlapping views, acquire one connection in
    consecutive cycles and release at once. Each sees the other's segments of its own view."""
    bench = await setup(dut, 20)
    views = bench.views
    pairs = [(p, q) for p in range(PORTS) for q in range(PORTS) if p < q]
    disjoint = [pq for pq in pairs if views[pq[0]] & views[pq[1]] == 0]
    overlap = [pq for pq in pairs if views[pq[0]] & views[pq[1]] and views[pq[0]] != views[pq[1]]]
    overlap = overlap or [pq for pq in pairs if views[pq[0]] & views[pq[1]]]
    cocotb.log.info("views_back_to_back: views %s, disjoint pairs %s, overlapping pairs %s",
                    [f"{v:02x}" for v in views], disjoint, overlap[:4])
    if not disjoint:
        cocotb.log.info("views_back_to_back: no two ports of this build have disjoint views, so "
                        "only overlapping pairs run here")
    bench.full_masks = False
    bench.hold_range = (0, 1)
    await bench.drain("views_back_to_back", quiet=True)
    checked = 0
    for first, second in disjoint[:3] + overlap[:3]:
        for conn in bench.rng.sample(range(bench.conns), 4):
            # Acquire in consecutive cycles: first, second, second, first
            start = bench.cycle
            pending = {first: [start + 1, start + 4], second: [start + 2, start + 3]}

            def pick(client, pending=pending, conn=conn):
                times = pending.get(client.port)
                if times and bench.cycle >= times[0]:
                    times.pop(0)
                    return conn
                return None

            before = bench.grants
            bench.picker = pick
            await wait_for(bench, lambda: not pending[first] and not pending[second],
                           "acquires of one connection")
            await bench.drain("views_back_to_back", quiet=True)
            grants = [e[2] for e in bench.log if e[0] == "grant" and e[3] == conn][-4:]
            assert bench.grants - before == 4, f"{bench.grants - before} grants of {conn}"
            assert grants == [first, second, second, first], (
                f"connection {conn} granted to ports {grants}, expected admission order")
            checked += 1
    cocotb.log.info("views_back_to_back: %d connection runs checked", checked)


# Build and run at a small connection count, and at the default one on the macro models


# Narrow views, one segment mask a port. In the first set the configuration port alone writes
# from its bus, and in the second three ports of disjoint views do.
VIEWS = [0x1F, 0x7F, 0x23, 0x40, 0x31, 0x7F]
SPLIT_VIEWS = [0x1F, 0x1F, 0x03, 0x40, 0x20, 0x1F]

# Ports whose grants may pass older acquires: the transmit port, as built, or every port
TX_PASS = 0x02
ALL_PASS = (1 << PORTS) - 1

CASES = {
    "conns64": (64, False, None, TX_PASS),
    "conns2048_macros": (2048, True, None, TX_PASS),
    "conns64_views": (64, False, VIEWS, TX_PASS),
    "conns64_split_views": (64, False, SPLIT_VIEWS, TX_PASS),
    "conns64_all_pass": (64, False, None, ALL_PASS),
}


@pytest.mark.parametrize("case", CASES)
def test_ctx_store(case):
    conns, macros, views, passing = CASES[case]
    sources = runner.read_filelist("isz_ctx_store.f")
    defines = {}
    if macros:
        sources += sorted(str(path) for path in (runner.ROOT / "syn" / "macros").glob("*.sv"))
        defines["ISZ_ASAP7_MACROS"] = 1
    sources.append(str(HERE / "tb_ctx_store.sv"))
    build_name = f"ctx_store/{case}"
    parameters = {"CONNS": conns, "PASS": f"{PORTS}'h{passing:x}"}
    if views:
        packed = sum(v << (SEGS * p) for p, v in enumerate(views))
        parameters["VIEWS"] = f"{PORTS * SEGS}'h{packed:x}"
    runner.run(
        "tb_ctx_store",
        "test_ctx_store",
        sources,
        build_name,
        parameters=parameters,
        test_dir=runner.BUILD / build_name,
        defines=defines,
        extra_env={
            "PYTHONPATH": os.pathsep.join([str(runner.ROOT / "dv"), str(HERE)]),
            "CTX_CONNS": str(conns),
            "CTX_VIEWS": ",".join(f"{v:x}" for v in views) if views else "",
            "CTX_PASS": f"{passing:x}",
        },
    )
