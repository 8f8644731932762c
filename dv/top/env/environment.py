"""Top-level test environment"""

import functools
import inspect
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, SimTimeoutError, with_timeout

from model import layouts as lay
from model import registers as reg
from model.transport import Model
from model.wire import WireChecker

from env.agents import CompletionSink, Endpoint, Initiator, PacketSink, PacketSource, Target
from env.bench import (FLAG_CPL_VALID, FLAG_DLV_VALID, FLAG_IRQ, FLAG_PULL_CREDIT, FLAG_REQ_READY,
                       FLAG_RSP_READY, FLAG_RX_READY, FLAG_TX_VALID, CycleLoop, Ports)
from env.network import Impairments, Injector, Network
from env.regbus import RegisterBus

# NIC time at the start of a test, shortly before the low 32 bits wrap
START_NS = (1 << 32) - 300_000

INPUT_READIES = (("req_ready", FLAG_REQ_READY), ("rsp_ready", FLAG_RSP_READY),
                 ("rx_tready", FLAG_RX_READY))
OUTPUT_VALIDS = (("dlv_valid", FLAG_DLV_VALID), ("cpl_valid", FLAG_CPL_VALID),
                 ("tx_tvalid", FLAG_TX_VALID), ("pull_credit", FLAG_PULL_CREDIT), ("irq", FLAG_IRQ))
AXIL_READIES = ("awready", "wready", "arready")
AXIL_VALIDS = ("bvalid", "rvalid")


class InitWatcher:
    """Checks one instance from reset until every watched ready has been seen high."""

    def __init__(self, env, name, bound, watch_readies):
        self.env = env
        self.name = name
        self.ports = env.endpoints[name].ports
        self.release_cycle = None
        self.bound = bound
        self.watch = set(watch_readies)
        self.first_ready = {}
        self.done = False

    def __call__(self, loop, flags):
        if self.done:
            return
        readies = {name: bool(flags & bit) for name, bit in INPUT_READIES}
        for name in AXIL_READIES:
            readies[name] = bool(int(self.ports.axil[name].value))
        if self.release_cycle is None:
            high = [name for name, value in readies.items() if value]
            self.env.model.check(not high, f"{self.name}: {', '.join(high)} high while rst_n is low")
            elapsed = 0
        else:
            elapsed = loop.cycle - self.release_cycle
            for name, high in readies.items():
                if high and name not in self.first_ready:
                    self.first_ready[name] = elapsed
        if not self.first_ready:
            valids = [name for name, bit in OUTPUT_VALIDS if flags & bit]
            valids += [name for name in AXIL_VALIDS if int(self.ports.axil[name].value)]
            self.env.model.check(not valids, f"{self.name}: {', '.join(valids)} high {elapsed} "
                                 "cycles after reset, before any ready rose")
        if self.release_cycle is None:
            return
        missing = self.watch - set(self.first_ready)
        if not missing:
            self.done = True
        elif elapsed > self.bound:
            self.env.model.fail(f"{self.name}: {', '.join(sorted(missing))} still low {elapsed} "
                                f"cycles after reset, past the bound of {self.bound}")


class Environment:
    # The environment of the running test, for the pool check at its end
    current = None

    def __init__(self, dut, cfg, seed, pair=True, impairments=None):
        Environment.current = self
        self.dut = dut
        self.log = cocotb.log
        self.cfg = cfg
        self.seed = seed
        self.rng = random.Random(seed)
        self.pair = pair
        self.model = Model(cfg, self.log)
        self.wire = WireChecker(self.model)
        self.loop = CycleLoop(dut)
        self.names = ("a", "b") if pair else ("u",)
        if pair:
            self.feed = Network(self.loop, random.Random(seed + 1), impairments or Impairments())
        else:
            self.feed = Injector()
        self.transmitted = {name: [] for name in self.names}
        self.endpoints = {}
        self.regs = {}
        for index, name in enumerate(self.names):
            rng = random.Random(seed * 7 + index + 11)
            ports = Ports(dut, name + "_")
            self.endpoints[name] = Endpoint(
                name, ports,
                Initiator(name, ports, self.model, rng, cfg.pull_credits),
                Target(name, ports, self.model, self.wire, rng),
                CompletionSink(name, ports, self.model, rng),
                PacketSink(name, ports, self.wire, rng, self.forward),
                PacketSource(name, ports, self.wire, self.feed),
            )
            self.loop.agents.append(self.endpoints[name])
            self.regs[name] = RegisterBus(dut, name + "_", self.log)
        self.watchdog_cycles = 40_000
        self.last_progress = (0, 0)
        self.last_tx_cycle = 0
        self.started = False

    # Plumbing

    def forward(self, name, packet):
        self.last_tx_cycle = self.loop.cycle
        self.transmitted[name].append(packet)
        if self.pair:
            self.feed.send(name, packet)

    def initiator(self, name):
        return self.endpoints[name].initiator

    def target(self, name):
        return self.endpoints[name].target

    def set_backpressure(self, probability):
        """Make every output stream ready with the given probability each cycle."""
        for endpoint in self.endpoints.values():
            endpoint.target.readiness.probability = probability
            endpoint.completions.readiness.probability = probability
            endpoint.packet_sink.readiness.probability = probability

    def set_register_backpressure(self, probability):
        def pauses():
            while True:
                yield self.rng.random() >= probability

        for bus in self.regs.values():
            bus.master.write_if.b_channel.set_pause_generator(pauses())
            bus.master.read_if.r_channel.set_pause_generator(pauses())

    # Start and reset

    async def start(self, start_ns=START_NS, first_access=None):
        """Start the clock and the agents, load NIC time and reset the block."""
        self.dut.rst_n.value = 0
        if self.pair:
            self.dut.a_hold_reset.value = 0
            self.dut.b_hold_reset.value = 0
        self.dut.time_load.value = 1
        self.dut.time_load_ns.value = start_ns
        cocotb.start_soon(Clock(self.dut.clk, 2500, unit="ps").start())
        await ClockCycles(self.dut.clk, 2)
        self.dut.time_load.value = 0
        cocotb.start_soon(self.loop.run())
        cocotb.start_soon(self.watchdog())
        self.started = True
        await self.reset(first_access=first_access)

    async def reset(self, hold_cycles=8, first_access=None):
        """Pulse rst_n and wait for the init sweep.

        first_access(name) is called as rst_n rises. It offers transfers from the first
        cycle after the reset and names the readies that must then rise within the bound.
        """
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        watchers = []
        for name in self.names:
            self.endpoints[name].reset()
            self.model.reset(name)
            self.regs[name].forget_staging()
            self.transmitted[name] = []
            watcher = InitWatcher(self, name, self.cfg.init_bound, ["arready"])
            self.endpoints[name].watchers = [watcher]
            watchers.append(watcher)
        self.wire.forget_all()
        await ClockCycles(self.dut.clk, hold_cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for watcher in watchers:
            watcher.release_cycle = self.loop.cycle
            if first_access:
                watcher.watch.update(first_access(watcher.name))
        self.release_cycle = self.loop.cycle
        self.log.info("reset released at cycle %d, init sweep bound %d cycles", self.loop.cycle,
                      self.cfg.init_bound)

        # Read STATUS at once, so the read waits for the end of the sweep
        reads = [cocotb.start_soon(self.regs[name].read_ok(reg.STATUS)) for name in self.names]
        for name, read in zip(self.names, reads):
            status = await read
            assert status & 1, f"{name}: first STATUS read shows INIT_DONE clear"
        while not all(w.done for w in watchers):
            await ClockCycles(self.dut.clk, 16)
        for watcher in watchers:
            self.log.info("%s: readies rose after %s cycles", watcher.name,
                          ", ".join(f"{k} {v}" for k, v in sorted(watcher.first_ready.items())))
            self.endpoints[watcher.name].watchers = []

    # Connections

    def model_set_up(self, inst, conn, peer, ordered, peer_inst, send_psns=(0, 0)):
        self.model.set_up(inst, conn, peer, ordered, peer_inst)
        self.wire.forget_flow(inst, conn)
        if any(send_psns):
            self.wire.start_flow(inst, conn, *send_psns)

    async def connect(self, a_conn, b_conn, ordered, a_psns=None, b_psns=None):
        """Set up one connection on both instances.

        a_psns and b_psns are the (data, request) PSNs each end starts sending at, else zero.
        """
        a_send = tuple(a_psns or (0, 0))
        b_send = tuple(b_psns or (0, 0))
        self.model_set_up("a", a_conn, b_conn, ordered, "b", a_send)
        self.model_set_up("b", b_conn, a_conn, ordered, "a", b_send)
        a_initial = a_send + b_send if a_psns or b_psns else None
        b_initial = b_send + a_send if a_psns or b_psns else None
        await self.regs["a"].set_up(a_conn, b_conn, ordered, initial=a_initial)
        await self.regs["b"].set_up(b_conn, a_conn, ordered, initial=b_initial)

    async def connect_many(self, pairs):
        """Set up (a_conn, b_conn, ordered) connections, both instances in parallel."""
        for a_conn, b_conn, ordered in pairs:
            self.model_set_up("a", a_conn, b_conn, ordered, "b")
            self.model_set_up("b", b_conn, a_conn, ordered, "a")

        async def side(name, items):
            for conn, peer, ordered in items:
                await self.regs[name].set_up(conn, peer, ordered)

        task_a = cocotb.start_soon(side("a", [(a, b, o) for a, b, o in pairs]))
        task_b = cocotb.start_soon(side("b", [(b, a, o) for a, b, o in pairs]))
        await task_a
        await task_b
        self.log.info("%d connections set up", len(pairs))

    async def connect_peer(self, conn, peer_id, ordered):
        """Set up a connection of the single instance to a peer played by the test."""
        self.model_set_up("u", conn, peer_id, ordered, "peer")
        self.wire.forget_flow("peer", peer_id)
        await self.regs["u"].set_up(conn, peer_id, ordered)

    # Progress

    def outstanding(self):
        work = []
        for name, endpoint in self.endpoints.items():
            if not endpoint.initiator.idle():
                work.append(f"{name}: {len(endpoint.initiator.queue)} requests not yet taken")
            if not endpoint.target.idle():
                work.append(f"{name}: answers pending")
        open_txns = self.model.open_transactions()
        if open_txns:
            listing = ", ".join(t.name() for t in open_txns[:6])
            work.append(f"{len(open_txns)} transactions open ({listing})")
        return work

    def progress_line(self):
        parts = []
        for name, endpoint in self.endpoints.items():
            parts.append(f"{name}: {endpoint.initiator.accepted} requests, "
                         f"{getattr(endpoint.target, 'delivered', 0)} deliveries, "
                         f"{endpoint.completions.completed} completions, "
                         f"{endpoint.packet_sink.packets} packets sent")
        return f"cycle {self.loop.cycle}: " + "; ".join(parts)

    async def watchdog(self):
        last_value = -1
        last_cycle = 0
        report_cycle = 0
        while True:
            await ClockCycles(self.dut.clk, 1000)
            cycle = self.loop.cycle
            if self.model.progress != last_value:
                last_value = self.model.progress
                last_cycle = cycle
            elif self.outstanding() and cycle - last_cycle > self.watchdog_cycles:
                message = (f"no progress for {cycle - last_cycle} cycles: "
                           + "; ".join(self.outstanding()))
                await self.dump_state()
                self.model.fail(message)
            if cycle - report_cycle >= 20_000:
                report_cycle = cycle
                self.log.info(self.progress_line())

    async def dump_state(self):
        """Log what a hang leaves behind: open transactions, connection state, counters and pools."""
        for txn in self.model.open_transactions()[:4]:
            self.log.info("open %s: psn %s itt_idx %s, deliveries at %s, answers %s", txn.name(),
                          txn.psn, txn.itt_idx, [d.now_ns for d in txn.deliveries],
                          [(a.kind, a.now_ns) for a in txn.answers])
        # Show both ends of each connection left with open transactions
        stuck = sorted({(txn.inst, txn.conn) for txn in self.model.open_transactions()})
        for inst, conn in stuck[:4]:
            peer_inst, peer_conn = self.model.peer_of(inst, conn)
            for name, number in ((inst, conn), (peer_inst, peer_conn)):
                if name not in self.regs:
                    continue
                # Stop after 20 us without an answer, because a stalled context store never
                # answers and every later register access would queue behind the read
                try:
                    state = await with_timeout(self.regs[name].read_connection(number), 20, "us")
                except SimTimeoutError:
                    self.log.info("%s:%d state: no answer to the read command", name, number)
                    return
                self.log.info("%s:%d state: %s", name, number, ", ".join(
                    f"{key} {value}" for key, value in state.items() if key != "ctl"))
        for name in self.names:
            counters = await self.regs[name].counters()
            self.log.info("%s counters: %s; pool levels %s", name, ", ".join(
                f"{reg.COUNTER_NAMES[i]} {v}" for i, v in enumerate(counters) if v),
                await self.regs[name].levels())

    async def wait_traffic_done(self, limit_cycles=2_000_000):
        """Wait until every request has been taken and completed and every delivery answered."""
        start = self.loop.cycle
        while self.outstanding():
            assert self.loop.cycle - start < limit_cycles, "traffic did not finish: " + "; ".join(
                self.outstanding())
            await ClockCycles(self.dut.clk, 200)
        self.log.info("traffic done at cycle %d: %s", self.loop.cycle, self.progress_line())

    # End of test

    async def wait_pools_full(self, limit_cycles=120_000):
        start = self.loop.cycle
        full = self.cfg.pool
        while True:
            levels = {name: await self.regs[name].levels() for name in self.names}
            if all(level == (full, full, full) for level in levels.values()):
                return levels
            if self.loop.cycle - start > limit_cycles:
                text = "; ".join(f"{name}: descriptors {d}, ITT {i}, TTT {t}"
                                 for name, (d, i, t) in levels.items())
                self.model.fail(f"pools not full {self.loop.cycle - start} cycles after the "
                                f"traffic ended (pool {full}): {text}")
            await ClockCycles(self.dut.clk, 2000)

    async def wait_quiet(self, quiet_cycles=2000, limit_cycles=200_000):
        start = self.loop.cycle
        while True:
            busy = self.feed.in_flight() or self.loop.cycle - self.last_tx_cycle < quiet_cycles
            if not busy:
                return
            assert self.loop.cycle - start < limit_cycles, "the packet path never went quiet"
            await ClockCycles(self.dut.clk, 500)

    async def finish(self, clean=True, last=True):
        """Wait for the traffic to end, then check pools, counters and the model.

        A finish that is not the test's last leaves failed checks to be reported at the end.
        """
        await self.wait_traffic_done()
        await self.wait_pools_full()
        await self.wait_quiet()
        self.model.final_check()
        for name in self.names:
            await self.check_counters(name, clean)
        if last:
            self.model.assert_clean()
        self.log.info("end of traffic checks done: %s", self.progress_line())

    async def check_pools_at_idle(self):
        """Wait for the traffic and the packet path to end, then for every pool to read full."""
        if self.outstanding():
            await self.wait_traffic_done(limit_cycles=400_000)
        await self.wait_quiet()
        levels = await self.wait_pools_full()
        self.log.info("end of test: every pool full at idle %s", levels)

    async def check_counters(self, name, clean):
        bus = self.regs[name]
        counters = await bus.counters()
        sent = self.wire.tx_packets.get(name, 0)
        received = self.wire.rx_packets.get(name, 0)
        self.log.info("%s counters: %s", name, ", ".join(
            f"{reg.COUNTER_NAMES[i]} {v}" for i, v in enumerate(counters) if v))
        checks = [
            (reg.CNT_TX_PACKETS, sent),
            (reg.CNT_RX_PACKETS, received),
            (reg.CNT_NACK_SENT, self.sent_of(name, lay.PT_NACK)),
            (reg.CNT_RESYNC_SENT, self.sent_of(name, lay.PT_RESYNC)),
        ]
        received_types = self.wire.rx_types
        checks += [
            (reg.CNT_NACK_RECEIVED, received_types.get((name, lay.PT_NACK), 0)),
            (reg.CNT_RESYNC_RECEIVED, received_types.get((name, lay.PT_RESYNC), 0)),
            (reg.CNT_STALE_ANSWER, self.endpoints[name].target.stale_answered),
        ]
        if clean:
            checks += [(reg.CNT_RX_DROP_BAD_CONN, 0), (reg.CNT_RX_OUT_OF_WINDOW, 0),
                       (reg.CNT_RESYNC_SENT, 0)]
        for index, expected in checks:
            self.model.check(counters[index] == expected, f"{name}: counter "
                             f"{reg.COUNTER_NAMES[index]} reads {counters[index]}, expected "
                             f"{expected}")
        if clean:
            count = await bus.read_ok(reg.ERRQ_COUNT)
            self.model.check(count == 0, f"{name}: {count} error-queue entries after clean traffic")

    async def clear_counters(self):
        """Clear the counters and the testbench's own counts, with the packet path quiet."""
        await self.wait_quiet()
        for name in self.names:
            await self.regs[name].write_ok(reg.CONTROL, 1)
            self.transmitted[name] = []
            self.endpoints[name].target.stale_answered = 0
        self.wire.tx_packets = {}
        self.wire.rx_packets = {}
        self.wire.rx_types = {}

    def sent_of(self, name, ptype):
        return sum(1 for packet in self.transmitted[name] if packet.ptype == ptype)


# End-of-test pool check

# Tests whose last phase leaves traffic in flight on purpose, so their pools are not full
# when the test body returns
POOL_CHECK_EXEMPT = {
    "test_pacing": "the testbench's peer stops acknowledging when the measurement ends, with "
                   "paced pushes of every connection still in flight",
    "test_ack_to_decision": "the probes end with the data and congestion windows held full by "
                            "the testbench's peer",
    "test_ack_to_decision_quiet": "the probes end with the data and congestion windows held full "
                                  "by the testbench's peer",
}


def with_pool_check(function):
    """Run the test body, then the pool check on the environment it started."""

    @functools.wraps(function)
    async def run(dut, *args, **kwargs):
        Environment.current = None
        await function(dut, *args, **kwargs)
        env = Environment.current
        if env is None or not env.started:
            return
        reason = POOL_CHECK_EXEMPT.get(function.__name__)
        if reason:
            env.log.info("end of test: pool check at idle skipped, because %s", reason)
            return
        await env.check_pools_at_idle()

    return run


def register_with_pool_check(obj=None, **options):
    """cocotb.test, with the pool check added after the body of every test it registers.

    Every module that builds an environment imports this one before its tests are defined,
    so each of them ends with the check without a call of its own.
    """
    if obj is not None:
        return REGISTER_TEST(with_pool_check(obj) if inspect.iscoroutinefunction(obj) else obj)
    register = REGISTER_TEST(**options)
    return lambda function: register(with_pool_check(function)
                                     if inspect.iscoroutinefunction(function) else function)


REGISTER_TEST = getattr(cocotb.test, "registers", cocotb.test)
register_with_pool_check.registers = REGISTER_TEST
register_with_pool_check.__test__ = False
cocotb.test = register_with_pool_check
