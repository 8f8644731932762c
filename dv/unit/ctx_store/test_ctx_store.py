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
SEGS = 7
CONN_W = 11
SLICES = 2
CACHE_LINES = 16
LATENCY_BOUND = 400
PROGRESS_EVERY = 2000


class Client:
    """One port's client: offers acquires, holds granted locks, releases them."""

    def __init__(self, port):
        self.port = port
        self.offer = None
        self.waiting = deque()
        self.held = []
        self.pinned = set()

    def clear(self):
        self.offer = None
        self.waiting.clear()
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
                    self.check_grant(p, (gnt_conn >> (CONN_W * p)) & ((1 << CONN_W) - 1))
        self.drive_releases()
        self.drive_acquires(ready)
        self.track_busy()

    def check_grant(self, port, conn):
        client = self.clients[port]
        assert client.waiting, f"port {port}: grant of {conn} with no acquire outstanding"
        expect, accepted = client.waiting.popleft()
        assert conn == expect, f"port {port}: grant of {conn}, expected {expect} (request order)"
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
        cocotb.log.info("%s: %d grants, latency mean %.1f, worst %d cycles",
                        name, self.grants, mean, self.worst_latency)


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
    await bench.run(4000, "all_lines_busy")
    await bench.drain("all_lines_busy")
    bench.summary("all_lines_busy")
    cocotb.log.info("all_lines_busy: peak of %d connections busy in slice 0 (%d lines)",
                    bench.peak_busy[0], CACHE_LINES)
    assert bench.peak_busy[0] > CACHE_LINES, "traffic never needed more lines than the cache has"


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


async def wait_for(bench, condition, what, limit=LATENCY_BOUND):
    """Step until the condition holds."""
    for _ in range(limit):
        if condition():
            return
        await bench.step()
    raise AssertionError(f"{what} did not happen within {limit} cycles")


@cocotb.test()
async def release_meets_fill(dut):
    """A parked release and a fill on one slice in one cycle, with a waiter on the released line
    and every other line busy, so the released line is the only victim once its waiter is done."""
    bench = await setup(dut, 18)
    slice0 = dut.u_store.g_slice[0].u_slice
    met_total = 0
    parked_total = 0
    for offset in range(7):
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

        # Lock every line of slice 0, four per port
        for p in range(4):
            for conn in lines[4 * p:4 * p + 4]:
                offers[p].append(conn)
                clients[p].pinned.add(conn)
        await wait_for(bench, lambda: sum(len(c.held) for c in clients) == CACHE_LINES,
                       "locking every line")

        # Free one line, then queue waiters on two locked lines
        clients[3].release_at(spare, bench.cycle)
        await wait_for(bench, lambda: spare not in bench.holder, "release of the spare line")
        await bench.run(4, "settle")
        offers[4].extend([first, second])
        await wait_for(bench, lambda: len(clients[4].waiting) == 2, "waiters on locked lines")
        await bench.run(4, "settle")

        # Miss into the spare line, and release both waited-on lines around its fill
        offers[5].extend([missing, late])
        clients[5].pinned.update([missing, late])
        await wait_for(bench, lambda: any(c == missing for c, _ in clients[5].waiting),
                       "acquire of the missing connection")
        start = bench.cycle
        clients[0].release_at(first, start + offset)
        clients[1].release_at(second, start + offset)
        met = 0
        parked = 0
        for _ in range(12):
            await bench.step()
            fill = int(slice0.fill_write_valid.value)
            drain = int(slice0.drain_write_valid.value)
            waiting = bin(int(slice0.drain_valid.value)).count("1")
            met += fill and drain
            parked += waiting > 1
        await wait_for(bench, lambda: any(h[1] == late for h in clients[5].held),
                       "grant of the late connection")
        order = [e for e in bench.log if e[3] in (first, second, late)]
        late_grant = next(e[1] for e in order if e[0] == "grant" and e[3] == late)
        freed = [e[1] for e in order if e[0] == "release" and e[2] == 4]
        assert freed and min(freed) < late_grant, (
            f"offset {offset}: {late} granted at {late_grant} before a waited-on line was free")
        cocotb.log.info("release_meets_fill: offset %d, release and fill in one cycle %d times, "
                        "%d cycles with a parked release, late miss granted at +%d",
                        offset, met, parked, late_grant - start)
        met_total += met
        parked_total += parked

        # Release everything, then read every touched context back through misses
        for client in clients:
            for conn in list(client.pinned):
                client.release_at(conn, bench.cycle)
        await bench.drain("release_meets_fill", quiet=True)
        bench.hold_range = (0, 0)
        bench.picker = lambda client: offers[client.port].popleft() if offers[client.port] else None
        offers[2].extend(even[CACHE_LINES + 2:] + lines + [missing, late])
        await wait_for(bench, lambda: not offers[2] and clients[2].offer is None,
                       "read-back acquires", limit=4 * LATENCY_BOUND)
        await bench.drain("release_meets_fill", quiet=True)
    cocotb.log.info("release_meets_fill: %d cycles with a release and a fill together, "
                    "%d with a parked release", met_total, parked_total)
    assert met_total > 0, "no release met a fill in one cycle"
    assert parked_total > 0, "no release waited for the write port"


# Build and run at a small connection count, and at the default one on the macro models


# Narrow views of the third case, one segment mask a port
VIEWS = [0x1F, 0x7F, 0x23, 0x40, 0x31, 0x7F]

CASES = {
    "conns64": (64, False, None),
    "conns2048_macros": (2048, True, None),
    "conns64_views": (64, False, VIEWS),
}


@pytest.mark.parametrize("case", CASES)
def test_ctx_store(case):
    conns, macros, views = CASES[case]
    sources = runner.read_filelist("isz_ctx_store.f")
    defines = {}
    if macros:
        sources += sorted(str(path) for path in (runner.ROOT / "syn" / "macros").glob("*.sv"))
        defines["ISZ_ASAP7_MACROS"] = 1
    sources.append(str(HERE / "tb_ctx_store.sv"))
    build_name = f"ctx_store/{case}"
    parameters = {"CONNS": conns}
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
        },
    )
