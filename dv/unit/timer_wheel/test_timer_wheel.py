"""Timer wheel unit tests."""

import json
import os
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
SLOT_NS = 32
LATE_LIMIT_NS = 128
# A fire counts against the lateness limit only if fire_ready was high from this
# long before its deadline until it was taken.
CLEAN_WINDOW_NS = 1000
# Re-arms and cancels only touch timers due later than this, so a fire of the
# old deadline cannot already be on its way out.
GUARD_NS = 400
# Start close below a 2^40 ns boundary so the run crosses it.
WRAP_MARGIN_NS = 30_000
# Load that the specification says the wheel sustains within the lateness limit
LIMIT_PER_SLOT = 12
LIMIT_PER_BLOCK = 2816

CASES = {
    "small": {
        "params": {"CONNS": 64, "L0_SLOTS": 64, "L1_SLOTS": 16},
        "tests": ["wheel_random", "wheel_cascade_race", "wheel_reset", "wheel_walk_race"],
        "seed": 11,
        "first_arms": 256,
        "first_window": (300, 40_000),
        "first_from_start": False,
        "near": (300, 2_000),
        "mid": (2_000, 16_000),
        "far": (16_000, 60_000),
        "mix": (0.3, 0.4, 0.3),
        "cluster": 60,
        "cluster_at": 9_000,
        "run_ns": 90_000,
        "arm_rate": 0.5,
        "rearm_rate": 0.15,
        "cancel_rate": 0.05,
        "refire_rate": 0.6,
        "fresh_rate": 0.1,
        "backpressure_every": 4_000,
        "backpressure_cycles": (20, 300),
    },
    "full": {
        "params": {"CONNS": 2048, "L0_SLOTS": 512, "L1_SLOTS": 256},
        "tests": ["wheel_random", "wheel_load_limit"],
        "seed": 5,
        "first_arms": 8192,
        "first_window": (30_000, 150_000),
        "first_from_start": True,
        "near": (300, 16_000),
        "mid": (16_000, 60_000),
        "far": (60_000, 70_000),
        "mix": (0.2, 0.78, 0.02),
        "cluster": 1000,
        "cluster_at": 70_000,
        "run_ns": 150_000,
        "arm_rate": 0.8,
        "rearm_rate": 0.05,
        "cancel_rate": 0.01,
        "refire_rate": 0.0,
        "fresh_rate": 0.0,
        "backpressure_every": 20_000,
        "backpressure_cycles": (20, 200),
        "limit_slot": LIMIT_PER_SLOT,
        "limit_block": LIMIT_PER_BLOCK,
        "limit_churn": 0.25,
    },
}


def case():
    return json.loads(os.environ["WHEEL_CASE"])


class WheelBench:
    """Drives arms, takes fires and checks each fire against the armed timers."""

    def __init__(self, dut, config, rng):
        self.dut = dut
        self.config = config
        self.rng = rng
        self.timers = config["params"]["CONNS"] * 4
        self.l0_slots = config["params"]["L0_SLOTS"]
        self.block_ns = SLOT_NS * self.l0_slots // 2
        self.time_start = (7 << 40) - WRAP_MARGIN_NS
        self.cycles = 0
        self.armed = {}
        self.pending_arm = None
        self.queue = []
        self.fires = 0
        self.arms = 0
        self.cancels = 0
        self.rearms = 0
        self.peak_armed = 0
        self.worst_clean = 0
        self.worst_any = 0
        self.last_backpressure_ns = -10**18
        self.backpressure_left = 0
        self.next_backpressure_ns = 0
        self.errors = []
        self.history = {}

    def now(self):
        return self.time_start + (5 * self.cycles) // 2

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CYCLE_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.time_rst_n.value = 0
        dut.time_start.value = self.time_start
        dut.arm_valid.value = 0
        dut.arm_id.value = 0
        dut.arm_cancel.value = 0
        dut.arm_deadline.value = 0
        dut.fire_ready.value = 1
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.time_rst_n.value = 1
        dut.rst_n.value = 1
        self.cycles = 0
        self.next_backpressure_ns = self.now() + self.config["backpressure_every"]

    async def wait_init(self):
        """Return the cycles from reset release to init_done, checking arm_ready stays low."""
        waited = 0
        while True:
            await self.step()
            waited += 1
            if int(self.dut.init_done.value):
                return waited
            if int(self.dut.arm_ready.value):
                self.errors.append("arm_ready high before init_done")
            if waited > 4 * self.timers + 1000:
                raise AssertionError("init_done never rose")

    def deadline_for(self, kind):
        low, high = self.config[kind]
        return self.now() + self.rng.randint(low, high)

    def pick_deadline(self):
        near, mid, _ = self.config["mix"]
        draw = self.rng.random()
        if draw < near:
            return self.deadline_for("near")
        if draw < near + mid:
            return self.deadline_for("mid")
        return self.deadline_for("far")

    def fire_ready_now(self):
        """Hold fire_ready low in bursts."""
        now = self.now()
        if self.backpressure_left == 0 and now >= self.next_backpressure_ns:
            low, high = self.config["backpressure_cycles"]
            self.backpressure_left = self.rng.randint(low, high)
            every = self.config["backpressure_every"]
            self.next_backpressure_ns = now + self.rng.randint(every // 2, 3 * every // 2)
        if self.backpressure_left:
            self.backpressure_left -= 1
            self.last_backpressure_ns = now
            return 0
        return 1

    def take_fire(self, timer, now):
        deadline = self.armed.pop(timer, None)
        if deadline is None:
            self.errors.append(f"timer {timer} fired at {now} while not armed")
            return
        late = now - deadline
        if late < 0:
            self.errors.append(f"timer {timer} fired {-late} ns early at {now}: {self.history.get(timer)}")
        self.fires += 1
        self.worst_any = max(self.worst_any, late)
        if self.last_backpressure_ns < deadline - CLEAN_WINDOW_NS:
            self.worst_clean = max(self.worst_clean, late)
            if late > LATE_LIMIT_NS:
                self.errors.append(f"timer {timer} fired {late} ns late with fire_ready high")
        if self.rng.random() < self.config["refire_rate"]:
            self.queue.append((timer, 0, self.pick_deadline()))

    def apply_arm(self, request):
        timer, cancel, deadline = request
        self.history.setdefault(timer, []).append((self.now(), "cancel" if cancel else "arm", deadline))
        if cancel:
            self.armed.pop(timer, None)
            self.cancels += 1
        else:
            if timer in self.armed:
                self.rearms += 1
            self.armed[timer] = deadline
            self.arms += 1
        self.peak_armed = max(self.peak_armed, len(self.armed))

    def random_change(self):
        """Re-arm earlier or later, or cancel, a timer that is not close to firing."""
        if not self.armed:
            return None
        timer = self.rng.choice(list(self.armed)) if len(self.armed) < 64 else \
            self.rng.choice(self.armed_sample())
        deadline = self.armed[timer]
        now = self.now()
        if deadline < now + 2 * GUARD_NS:
            return None
        draw = self.rng.random()
        if draw < self.config["cancel_rate"] / (self.config["cancel_rate"] + self.config["rearm_rate"]):
            return (timer, 1, deadline)
        if self.rng.random() < 0.5:
            return (timer, 0, self.rng.randint(now + GUARD_NS, deadline))
        return (timer, 0, self.pick_deadline())

    def armed_sample(self):
        keys = list(self.armed.keys())
        return [keys[self.rng.randrange(len(keys))] for _ in range(8)]

    async def step(self, offer=None):
        """One clock: drive fire_ready and the arm request, then record the transfers."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycles += 1
        now = self.now()

        # Take a fire
        ready = self.fire_ready_now()
        dut.fire_ready.value = ready
        if ready and int(dut.fire_valid.value):
            timer = int(dut.fire_id.value)
            seen = int(dut.now.value)
            if seen != now:
                raise AssertionError(f"time model {now} differs from now {seen}")
            self.take_fire(timer, now)

        # Present an arm
        if self.pending_arm is None and offer is not None:
            self.pending_arm = offer
            timer, cancel, deadline = offer
            dut.arm_valid.value = 1
            dut.arm_id.value = timer
            dut.arm_cancel.value = cancel
            dut.arm_deadline.value = deadline
        elif self.pending_arm is None:
            dut.arm_valid.value = 0
        if self.pending_arm is not None and int(dut.arm_ready.value):
            self.apply_arm(self.pending_arm)
            self.pending_arm = None

    async def arm(self, request):
        """Present one request until it is taken."""
        await self.step(request)
        while self.pending_arm is not None:
            await self.step()

    def next_offer(self, first_arms):
        if self.pending_arm is not None:
            return None
        if self.queue:
            return self.queue.pop(0)
        if first_arms:
            return first_arms.pop()
        total = self.config["rearm_rate"] + self.config["cancel_rate"]
        if self.rng.random() < total:
            return self.random_change()
        if self.rng.random() < self.config["fresh_rate"]:
            timer = self.rng.randrange(self.timers)
            if timer not in self.armed:
                return (timer, 0, self.pick_deadline())
        return None

    def first_arms(self):
        """Arm every timer once, with a cluster in one level-1 slot."""
        order = list(range(self.config["first_arms"]))
        self.rng.shuffle(order)
        cluster_block = (self.now() + self.config["cluster_at"]) // self.block_ns
        requests = []
        low, high = self.config["first_window"]
        for position, timer in enumerate(order):
            if position < self.config["cluster"]:
                deadline = cluster_block * self.block_ns + self.rng.randrange(self.block_ns)
            elif self.config["first_from_start"]:
                deadline = self.now() + self.rng.randint(low, high)
            else:
                deadline = None
            requests.append((timer, deadline))
        return requests, cluster_block

    async def run_traffic(self):
        log = cocotb.log
        requests, cluster_block = self.first_arms()
        log.info("arming %d timers, %d of them in the level-1 slot of block %d",
                 len(requests), self.config["cluster"], cluster_block)
        first = []
        for timer, deadline in reversed(requests):
            first.append((timer, 0, deadline))
        end_ns = self.now() + self.config["run_ns"]
        report_ns = self.now() + 10_000
        cascade_start_ns = (cluster_block - 1) * self.block_ns
        while self.now() < end_ns:
            if cascade_start_ns and self.now() >= cascade_start_ns:
                cascade_start_ns = 0
                block_start = cluster_block * self.block_ns
                held = sum(1 for deadline in self.armed.values()
                           if block_start <= deadline < block_start + self.block_ns)
                log.info("level-1 slot of block %d holds %d timers as its cascade starts",
                         cluster_block, held)
            offer = None
            if self.rng.random() < self.config["arm_rate"]:
                offer = self.next_offer(first)
                if offer is not None and offer[2] is None:
                    low, high = self.config["first_window"]
                    offer = (offer[0], 0, self.now() + self.rng.randint(low, high))
            await self.step(offer)
            if self.now() >= report_ns:
                report_ns += 10_000
                log.info("t=%d us: %d armed, %d fired, worst lateness %d ns (%d ns with backpressure)",
                         (self.now() - self.time_start) // 1000, len(self.armed), self.fires,
                         self.worst_clean, self.worst_any)
            if len(self.errors) > 20:
                break

    async def drain(self):
        """Stop arming and wait until every armed timer has fired."""
        while self.pending_arm is not None:
            await self.step()
        last = max(self.armed.values(), default=self.now())
        while self.now() < last + 4_000 and len(self.errors) < 20:
            await self.step()
        for _ in range(2000):
            await self.step()
        if self.armed:
            timer = min(self.armed)
            self.errors.append(f"{len(self.armed)} armed timers never fired, e.g. timer {timer}: "
                               f"{self.history.get(timer)} now {self.now()}")


@cocotb.test()
async def wheel_random(dut):
    """Arm, re-arm and cancel at random and check every fire."""
    config = case()
    bench = WheelBench(dut, config, random.Random(config["seed"]))
    await bench.start()
    init_cycles = await bench.wait_init()
    cocotb.log.info("init sweep took %d cycles", init_cycles)
    await bench.run_traffic()
    await bench.drain()
    cocotb.log.info("%d arms (%d re-arms), %d cancels, %d fires, peak %d armed",
                    bench.arms, bench.rearms, bench.cancels, bench.fires, bench.peak_armed)
    cocotb.log.info("worst lateness %d ns with fire_ready high (limit %d ns), %d ns overall",
                    bench.worst_clean, LATE_LIMIT_NS, bench.worst_any)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert bench.peak_armed >= min(config["first_arms"], bench.timers) - 1


@cocotb.test()
async def wheel_cascade_race(dut):
    """Re-arm and cancel timers at the head of a level-1 slot while it cascades."""
    config = case()
    bench = WheelBench(dut, config, random.Random(config["seed"] + 2))
    bench.config = dict(config, backpressure_every=10**9)
    await bench.start()
    await bench.wait_init()
    block_ns = bench.block_ns
    target_block = bench.now() // block_ns + 4
    count = min(bench.timers, 6 * config["params"]["L0_SLOTS"] // 2)

    for rounds in range(3):
        # Fill one level-1 slot; the last armed timer heads its list
        members = list(range(count))
        for timer in members:
            deadline = target_block * block_ns + bench.rng.randrange(block_ns)
            await bench.arm((timer, 0, deadline))

        # Chase the cascade from the head of the list, one change a cycle
        cascade_start = (target_block - 1) * block_ns + 2 * SLOT_NS
        while bench.now() < cascade_start:
            await bench.step()
        changed = 0
        for timer in reversed(members):
            if bench.rng.random() < 0.3:
                continue
            if bench.armed.get(timer, 0) < bench.now() + GUARD_NS:
                continue
            if bench.rng.random() < 0.2:
                request = (timer, 1, 0)
            else:
                request = (timer, 0, bench.now() + bench.rng.randint(GUARD_NS, block_ns))
            await bench.arm(request)
            changed += 1
        cocotb.log.info("round %d: %d timers in the slot of block %d, %d changed during its cascade",
                        rounds + 1, count, target_block, changed)
        await bench.drain()
        target_block = bench.now() // block_ns + 4

    cocotb.log.info("%d fires, worst lateness %d ns", bench.fires, bench.worst_clean)
    assert not bench.errors, "\n".join(bench.errors[:20])


@cocotb.test()
async def wheel_reset(dut):
    """Reset in mid-traffic, then arm in the first cycle after init."""
    config = case()
    bench = WheelBench(dut, config, random.Random(config["seed"] + 1))
    await bench.start()
    expected_init = max(bench.timers, config["params"]["L0_SLOTS"])
    init_cycles = await bench.wait_init()
    cocotb.log.info("init sweep took %d cycles", init_cycles)
    assert init_cycles == expected_init, f"init took {init_cycles} cycles, expected {expected_init}"

    # Arm near timers and let some fire
    for timer in range(bench.timers):
        await bench.arm((timer, 0, bench.now() + bench.rng.randint(300, 3_000)))
    for _ in range(200):
        await bench.step()
    cocotb.log.info("resetting with %d armed and %d fired", len(bench.armed), bench.fires)

    # Reset with an arm on the bus and fires pending
    dut.rst_n.value = 0
    bench.armed.clear()
    bench.pending_arm = None
    early = (1, 0, bench.now() + 5_000)
    for _ in range(3):
        await bench.step(early)
    if bench.pending_arm is None:
        bench.errors.append("arm taken during reset")
    dut.rst_n.value = 1

    # Hold the arm until the sweep ends, so it goes in the first cycle after
    waited = 0
    while not int(dut.init_done.value):
        if int(dut.fire_valid.value):
            bench.errors.append("fire during the init sweep")
        await bench.step()
        waited += 1
        if bench.pending_arm is None and not int(dut.init_done.value):
            bench.errors.append("arm taken before init_done")
    cocotb.log.info("init after reset took %d cycles, arm taken: %s", waited,
                    bench.pending_arm is None)

    # Run a fresh set and check that nothing armed before the reset fires
    for timer in range(2, bench.timers, 3):
        await bench.arm((timer, 0, bench.pick_deadline()))
    await bench.drain()
    cocotb.log.info("%d fires after reset, worst lateness %d ns", bench.fires, bench.worst_clean)
    assert not bench.errors, "\n".join(bench.errors[:20])


@cocotb.test()
async def wheel_load_limit(dut):
    """Arm every timer with two level-1 slots at the stated load and check the worst lateness."""
    config = case()
    bench = WheelBench(dut, config, random.Random(config["seed"] + 3))
    bench.config = dict(config, backpressure_every=10**15)
    await bench.start()
    await bench.wait_init()
    log = cocotb.log
    per_slot = config["limit_slot"]
    per_block = config["limit_block"]
    block_ns = bench.block_ns
    slots_per_block = block_ns // SLOT_NS
    first_block = bench.now() // block_ns + 5
    order = list(range(bench.timers))
    bench.rng.shuffle(order)

    # Fill two adjacent level-1 slots from their first level-0 slot on, each
    # level-0 slot to its limit, with every deadline at the start of its slot
    requests = []
    for block in (first_block, first_block + 1):
        for position in range(per_block):
            slot = position // per_slot
            requests.append((order.pop(), block * block_ns + slot * SLOT_NS))

    # Spread the rest over the next four level-1 slots, within the same limits
    counts = {}
    spread_start = (first_block + 2) * block_ns
    while order:
        slot = bench.rng.randrange(4 * slots_per_block)
        if counts.get(slot, 0) < per_slot:
            counts[slot] = counts.get(slot, 0) + 1
            offset = bench.rng.randrange(SLOT_NS)
            requests.append((order.pop(), spread_start + slot * SLOT_NS + offset))
    spread = [timer for timer, deadline in requests if deadline >= spread_start]
    log.info("arming %d timers: %d in each of the level-1 slots of blocks %d and %d at %d per "
             "level-0 slot, the rest over the next four", len(requests), per_block, first_block,
             first_block + 1, per_slot)
    bench.rng.shuffle(requests)
    for timer, deadline in requests:
        await bench.arm((timer, 0, deadline))
    cascade_ns = (first_block - 1) * block_ns
    log.info("armed %d at t=%d us, %d ns before the first cascade starts", len(bench.armed),
             (bench.now() - bench.time_start) // 1000, cascade_ns - bench.now())
    assert len(bench.armed) == bench.timers
    assert bench.now() < cascade_ns - SLOT_NS, "arming ran into the first cascade"

    # Re-arm spread timers into sparse far slots while both slots cascade and fire
    far_start = (first_block + 8) * block_ns
    end_ns = (first_block + 2) * block_ns + 2_000
    report_ns = bench.now() + 10_000
    while bench.now() < end_ns and len(bench.errors) < 20:
        offer = None
        if bench.rng.random() < config["limit_churn"]:
            timer = spread[bench.rng.randrange(len(spread))]
            if bench.armed.get(timer, 0) > bench.now() + GUARD_NS:
                offer = (timer, 0, far_start + bench.rng.randrange(16 * block_ns))
        await bench.step(offer)
        if bench.now() >= report_ns:
            report_ns += 10_000
            log.info("t=%d us: %d armed, %d fired, %d re-armed, worst lateness %d ns",
                     (bench.now() - bench.time_start) // 1000, len(bench.armed), bench.fires,
                     bench.rearms, bench.worst_any)
    await bench.drain()
    log.info("%d fires, %d re-arms while loaded, worst lateness %d ns (limit %d ns) at %d per "
             "level-0 slot and %d per level-1 slot", bench.fires, bench.rearms, bench.worst_any,
             LATE_LIMIT_NS, per_slot, per_block)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert bench.worst_any <= LATE_LIMIT_NS


class RaceBench(WheelBench):
    """Logs every accepted request and fire per timer, to be judged at the end."""

    def __init__(self, dut, config, rng):
        super().__init__(dut, config, rng)
        self.events = {}

    def take_fire(self, timer, now):
        self.fires += 1
        self.events.setdefault(timer, []).append(("fire", now, None))

    def apply_arm(self, request):
        timer, cancel, deadline = request
        self.events.setdefault(timer, []).append(("cancel" if cancel else "arm", self.now(), deadline))

    def judge(self, window_ns):
        """Match each timer's fires to the requests accepted before them."""
        worst = 0
        for timer, events in self.events.items():
            requests = []
            fired_for = set()
            for position, (kind, when, deadline) in enumerate(events):
                if kind != "fire":
                    requests.append((kind, when, deadline))
                    continue
                latest = len(requests) - 1

                def due(index, when=when):
                    return (index >= 0 and requests[index][0] == "arm" and index not in fired_for
                            and when >= requests[index][2])

                # A fire soon after a request may still belong to the request before it. It does
                # when a later fire, before the next request, can serve the latest.
                later = []
                for kind_after, when_after, _ in events[position + 1:]:
                    if kind_after != "fire":
                        break
                    later.append(when_after)
                stale = (latest >= 1 and when - requests[latest][1] <= window_ns and due(latest - 1)
                         and (not due(latest) or any(due(latest, after) for after in later)))
                chosen = latest - 1 if stale else latest
                if not due(chosen):
                    self.errors.append(f"timer {timer} fired at {when} with no due arm: {events}")
                    continue
                fired_for.add(chosen)
                # An arm for a past deadline counts from its acceptance
                worst = max(worst, when - max(requests[chosen][1], requests[chosen][2]))
            if requests and requests[-1][0] == "arm" and len(requests) - 1 not in fired_for:
                self.errors.append(f"timer {timer} never fired for its last arm: {events}")
        return worst


@cocotb.test()
async def wheel_walk_race(dut):
    """Re-arm and cancel the timers of a level-0 slot while the fire walk takes them."""
    config = case()
    bench = RaceBench(dut, config, random.Random(config["seed"] + 4))
    bench.config = dict(config, backpressure_every=10**15)
    await bench.start()
    await bench.wait_init()
    count = min(bench.timers, 24)
    for rounds in range(30):
        # Fill one level-0 slot
        tick = bench.now() // SLOT_NS + 24
        members = bench.rng.sample(range(bench.timers), count)
        for timer in members:
            await bench.arm((timer, 0, tick * SLOT_NS + bench.rng.randrange(SLOT_NS)))

        # Change each timer around the moment the slot is walked
        start = (tick + 1) * SLOT_NS + bench.rng.randint(-25, 25)
        while bench.now() < start:
            await bench.step()
        bench.rng.shuffle(members)
        for timer in members:
            if bench.rng.random() < 0.2:
                await bench.arm((timer, 1, 0))
            else:
                await bench.arm((timer, 0, bench.now() + bench.rng.randint(-100, 1_500)))
        for _ in range(800):
            await bench.step()
    worst = bench.judge(window_ns=50)
    for error in bench.errors[:20]:
        cocotb.log.error("%s", error)
    cocotb.log.info("%d fires, worst lateness %d ns", bench.fires, worst)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert worst <= LATE_LIMIT_NS


def test_timer_wheel():
    sources = runner.read_filelist("isz_timer_wheel.f") + [str(HERE / "tb_timer_wheel.sv")]
    for name, config in CASES.items():
        print(f"timer wheel: {name} configuration {config['params']}", flush=True)
        runner.run(
            "tb_timer_wheel",
            "test_timer_wheel",
            sources,
            f"timer_wheel/{name}",
            parameters=config["params"],
            testcase=config["tests"],
            test_dir=str(HERE),
            extra_env={"WHEEL_CASE": json.dumps(config)},
        )
