"""Timer request order tests: four queued sources merged into the timer wheel."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from common import runner  # noqa: E402

HERE = Path(__file__).resolve().parent

CYCLE_NS = 2.5
LATE_LIMIT_NS = 128
SOURCES = 4
ID_W = 13
TIME_W = 64
# Sources in the order of the top level: receive, loss recovery, txn, scheduler
RX, LOSS, TXN, SCHED = range(SOURCES)
TK_RETX = 0
TK_RECLAIM = 3


def timer(conn, kind):
    return (conn << 2) | kind


class OrderBench:
    """Pushes requests into the source queues and records what the wheel takes and fires."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.pushed = {}
        self.taken = {}
        self.fires = []
        self.staged = [None] * SOURCES

    def now(self):
        return int(self.dut.now.value)

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CYCLE_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.push_valid.value = 0
        dut.push_id.value = 0
        dut.push_cancel.value = 0
        dut.push_deadline.value = 0
        dut.hold_wheel.value = 0
        dut.fire_ready.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        while not int(dut.init_done.value):
            await self.step()
        cocotb.log.info("wheel initialized after %d cycles", self.cycle)

    def stage(self, source, timer_id, cancel=False, deadline=0):
        assert self.staged[source] is None
        self.staged[source] = (timer_id, int(cancel), deadline)

    async def step(self):
        """Drive the staged pushes for one cycle and sample the wheel side."""
        dut = self.dut
        valid = ids = cancels = deadlines = 0
        for source, request in enumerate(self.staged):
            if request is None:
                continue
            timer_id, cancel, deadline = request
            valid |= 1 << source
            ids |= timer_id << (ID_W * source)
            cancels |= cancel << source
            deadlines |= deadline << (TIME_W * source)
            self.pushed.setdefault(timer_id, []).append((self.cycle, source, request))
        if valid:
            assert int(dut.push_room.value) & valid == valid, "source queue full"
        dut.push_valid.value = valid
        dut.push_id.value = ids
        dut.push_cancel.value = cancels
        dut.push_deadline.value = deadlines
        self.staged = [None] * SOURCES
        await FallingEdge(dut.clk)
        dut.push_valid.value = 0
        self.cycle += 1
        self.sample()

    def sample(self):
        dut = self.dut
        if int(dut.wheel_take.value):
            deadline = int(dut.wheel_arm_deadline.value)
            cancel = int(dut.wheel_arm_cancel.value)
            timer_id = int(dut.wheel_arm_id.value)
            self.taken.setdefault(timer_id, []).append((timer_id, cancel, deadline))
        if int(dut.fire_valid.value) and int(dut.fire_ready.value):
            self.fires.append((int(dut.fire_id.value), self.now()))

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    def fires_of(self, timer_id):
        return [at for fired, at in self.fires if fired == timer_id]


@cocotb.test()
async def cancel_then_arm(dut):
    """A cancel from loss recovery, then a scheduler arm under a later lock: the arm must win."""
    bench = OrderBench(dut)
    await bench.start()
    target = timer(5, TK_RETX)
    dut.hold_wheel.value = 1

    # Fill the receive queue, and put an older request of another timer ahead of the cancel
    for n in range(3):
        bench.stage(RX, timer(20 + n, TK_RECLAIM), deadline=bench.now() + 40_000)
        if n == 0:
            bench.stage(LOSS, timer(9, TK_RETX), deadline=bench.now() + 30_000)
        if n == 1:
            bench.stage(LOSS, target, cancel=True)
        await bench.step()

    # The scheduler sends under the next lock and arms
    await bench.idle(4)
    deadline = bench.now() + 2_000
    bench.stage(SCHED, target, deadline=deadline)
    await bench.step()
    await bench.idle(4)
    dut.hold_wheel.value = 0
    cocotb.log.info("requests of timer %d in lock order: %s", target,
                    [r for _, _, r in bench.pushed[target]])
    await bench.idle(1_200)

    cocotb.log.info("wheel took %s", bench.taken.get(target))
    fired = bench.fires_of(target)
    assert bench.taken[target] == [r for _, _, r in bench.pushed[target]], \
        f"wheel took {bench.taken[target]} against lock order {bench.pushed[target]}"
    assert len(fired) == 1, f"armed timer fired {len(fired)} times"
    assert deadline <= fired[0] <= deadline + LATE_LIMIT_NS, f"fired at {fired[0]}, due {deadline}"
    cocotb.log.info("scheduler arm after the cancel fired %d ns after its deadline",
                    fired[0] - deadline)


@cocotb.test()
async def skip_arm_after_walk(dut):
    """A walk's later arm, then the immediate arm of a skipped follow-up: the walk must follow."""
    bench = OrderBench(dut)
    await bench.start()
    target = timer(7, TK_RETX)
    dut.hold_wheel.value = 1

    # The walk releases with an arm for the head's loss time, behind an older request
    late = bench.now() + 50_000
    bench.stage(LOSS, timer(11, TK_RETX), deadline=bench.now() + 30_000)
    await bench.step()
    bench.stage(LOSS, target, deadline=late)
    await bench.step()

    # The receive side takes the lock next, skips the follow-up and arms for now
    await bench.idle(4)
    bench.stage(RX, target, deadline=bench.now())
    await bench.step()
    await bench.idle(4)
    dut.hold_wheel.value = 0
    released = bench.now()
    await bench.idle(400)

    cocotb.log.info("wheel took %s", bench.taken.get(target))
    fired = bench.fires_of(target)
    assert bench.taken[target] == [r for _, _, r in bench.pushed[target]], \
        f"wheel took {bench.taken[target]} against lock order {bench.pushed[target]}"
    assert fired and fired[0] <= released + LATE_LIMIT_NS, \
        f"immediate arm fired at {fired}, released at {released}, walk deadline {late}"
    cocotb.log.info("immediate arm fired %d ns after the wheel was released",
                    fired[0] - released)


@cocotb.test()
async def random_order(dut):
    """Random requests from every source: each timer's requests reach the wheel in push order."""
    bench = OrderBench(dut)
    await bench.start()
    rng = random.Random(3)
    timers = [timer(conn, kind) for conn in range(6) for kind in range(4)]
    for cycle in range(6_000):
        if cycle % 500 == 0:
            dut.hold_wheel.value = 1
        if cycle % 500 == 60:
            dut.hold_wheel.value = 0
        room = int(dut.push_room.value)
        for source in range(SOURCES):
            if room >> source & 1 and rng.random() < 0.3:
                cancel = rng.random() < 0.2
                bench.stage(source, rng.choice(timers), cancel=cancel,
                            deadline=bench.now() + rng.randint(0, 20_000))
        await bench.step()
    dut.hold_wheel.value = 0
    await bench.idle(200)

    wrong = []
    for timer_id, pushes in bench.pushed.items():
        expected = [r for _, _, r in pushes]
        if bench.taken.get(timer_id) != expected:
            wrong.append(timer_id)
    total = sum(len(p) for p in bench.pushed.values())
    cocotb.log.info("%d requests to %d timers, %d timers out of order", total, len(bench.pushed),
                    len(wrong))
    assert not wrong, f"timers taken out of push order: {wrong[:8]}"


def test_arm_order():
    sources = runner.read_filelist("isz_timer_wheel.f") + [
        str(runner.RTL / "isz_timer_wheel_order.sv"),
        str(HERE / "tb_arm_order.sv"),
    ]
    print("timer request order: four sources into a 64-connection wheel", flush=True)
    runner.run("tb_arm_order", "test_arm_order", sources, "timer_wheel/order", test_dir=str(HERE))
