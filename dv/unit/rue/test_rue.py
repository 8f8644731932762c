"""Rate-update engine unit tests."""

import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from common import runner  # noqa: E402
from model import rue_ref  # noqa: E402
from model.rue_ref import ACK, NACK, RETRANSMIT, Event, Params, State  # noqa: E402

HERE = Path(__file__).resolve().parent
LATENCY = 16
ONE = 1 << 16
MASK32 = (1 << 32) - 1

# Port layouts, most significant field first
STATE_FIELDS = [("fabric_cwnd", 24), ("endpoint_cwnd", 24), ("last_decrease", 32), ("rtt", 20),
                ("fabric_target", 14), ("endpoint_target", 14)]
EVENT_FIELDS = [("conn", 11), ("gen", 8), ("kind", 2), ("acked", 16), ("t1", 32),
                ("rx_time", 32), ("residence", 32), ("state", 128)]
RESULT_FIELDS = [("conn", 11), ("gen", 8), ("state", 128), ("cwnd", 24), ("pace", 24),
                 ("paced", 1)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values[name]
        assert 0 <= value < 1 << width, (name, value)
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_params(params):
    words = [
        params.cwnd_min,
        params.cwnd_max,
        params.additive_increase | params.max_decrease << 16,
        params.fabric_gain | params.endpoint_gain << 16,
        params.once_per_rtt,
    ]
    return sum(word << (32 * index) for index, word in enumerate(words))


def pack_event(conn, gen, event):
    state = pack(STATE_FIELDS, vars(event.state))
    return pack(EVENT_FIELDS, {
        "conn": conn, "gen": gen, "kind": event.kind, "acked": event.acked, "t1": event.t1,
        "rx_time": event.rx_time, "residence": event.residence, "state": state})


class Stimulus:
    """Random and corner-case events and parameters."""

    def __init__(self, rng):
        self.rng = rng

    def params(self, corner=None):
        rng = self.rng
        params = Params(
            cwnd_min=rng.choice([1, 64, 1_024, rng.randint(1, ONE), ONE]),
            cwnd_max=rng.choice([ONE, 8_388_608, rng.randint(ONE, (1 << 24) - 1), (1 << 24) - 1]),
            additive_increase=rng.choice([0, 1, 4_096, rng.randrange(1 << 16), (1 << 16) - 1]),
            max_decrease=rng.choice([0, 32_768, rng.randrange(1 << 16), (1 << 16) - 1]),
            fabric_gain=rng.choice([0, 671, rng.randrange(1 << 16), (1 << 16) - 1]),
            endpoint_gain=rng.choice([0, 1_342, rng.randrange(1 << 16), (1 << 16) - 1]),
            once_per_rtt=rng.choice([0, 1, 1, 1]),
        )
        if corner == "default":
            params = Params()
        return params

    def window(self, params):
        rng = self.rng
        return rng.choice([
            rng.randint(params.cwnd_min, ONE - 1) if params.cwnd_min < ONE else ONE,
            rng.randint(max(params.cwnd_min, ONE - 64), ONE + 64),
            rng.randint(ONE, 1 << 22),
            rng.randint(max(params.cwnd_max - 4_096, 0), params.cwnd_max),
            params.cwnd_min,
            params.cwnd_max,
            rng.randrange(1 << 24),
            rng.randint(1 << 15, (1 << 15) + 32) << rng.randint(0, 8),
        ])

    def state(self, params, rx_time):
        rng = self.rng
        rtt = rng.choice([0, rng.randint(1, 100_000), rng.randrange(1 << 20), (1 << 20) - 1])
        since = rng.choice([rtt, rtt - 1, rtt + 1, rng.randrange(1 << 32), 0,
                            rng.randint(0, 2 * rtt + 1)])
        return State(
            fabric_cwnd=self.window(params),
            endpoint_cwnd=self.window(params),
            last_decrease=(rx_time - since) & MASK32,
            rtt=rtt,
            fabric_target=rng.choice([0, rng.randrange(1 << 14), (1 << 14) - 1, 2_500]),
            endpoint_target=rng.choice([0, rng.randrange(1 << 14), (1 << 14) - 1, 1_250]),
        )

    def event(self, params):
        rng = self.rng
        rx_time = rng.randrange(1 << 32)
        round_trip = rng.choice([
            0, rng.randint(1, 200), rng.randint(1_000, 200_000), rng.randrange(1 << 20),
            (1 << 31) - 1, rng.randrange(1 << 32), -rng.randint(1, 1_000), 1 << 20])
        residence = rng.choice([
            0, rng.randint(0, 40_000), rng.randint(0, max(round_trip, 0) + 1),
            round_trip + rng.randint(1, 1_000), rng.randrange(1 << 32), MASK32])
        return Event(
            kind=rng.choice([ACK, ACK, ACK, NACK, RETRANSMIT]),
            acked=rng.choice([0, 1, rng.randint(1, 128), 255, 256, rng.randrange(1 << 16)]),
            t1=(rx_time - round_trip) & MASK32,
            rx_time=rx_time,
            residence=residence & MASK32,
            state=self.state(params, rx_time),
        )


class RueBench:
    """Drives events at full rate or with gaps and checks every result."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.expected = deque()
        self.results = 0
        self.worst = Counter()
        self.cases = Counter()
        self.errors = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2.5, unit="ns").start()
        dut.rst_n.value = 0
        dut.evt_valid.value = 0
        dut.evt.value = 0
        dut.params.value = pack_params(Params())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def set_params(self, params):
        self.params = params
        self.dut.params.value = pack_params(params)

    def note_cases(self, event, result):
        state = event.state
        previous = min(state.fabric_cwnd, state.endpoint_cwnd)
        if result.paced:
            self.cases["paced"] += 1
        if result.pace == rue_ref.PACE_MAX:
            self.cases["pace saturated"] += 1
        if result.paced and previous >= ONE:
            self.cases["falls below one packet"] += 1
        if event.kind == RETRANSMIT:
            self.cases["retransmit"] += 1
        if event.kind == ACK and rue_ref.clamp(previous, self.params) >= ONE:
            for name, old, new in (
                    ("fabric", state.fabric_cwnd, result.state.fabric_cwnd),
                    ("endpoint", state.endpoint_cwnd, result.state.endpoint_cwnd)):
                if new > rue_ref.clamp(old, self.params):
                    self.cases[f"{name} increase by divide"] += 1
        if self.params.cwnd_min in (result.state.fabric_cwnd, result.state.endpoint_cwnd):
            self.cases["at cwnd_min"] += 1
        if self.params.cwnd_max in (result.state.fabric_cwnd, result.state.endpoint_cwnd):
            self.cases["at cwnd_max"] += 1
        if result.state.last_decrease == state.last_decrease and event.kind == RETRANSMIT:
            self.cases["decrease held by once-per-RTT"] += 1
        if (result.state.last_decrease != state.last_decrease and
                result.state.fabric_cwnd < state.fabric_cwnd and
                event.rx_time - event.t1 - event.residence > 1 << 20):
            self.cases["huge fabric delay"] += 1
        if event.rx_time == event.t1 and event.residence == 0:
            self.cases["zero delays"] += 1

    def check(self, expected, got):
        conn, gen, event, reference, due = expected
        if self.cycle != due:
            self.errors.append(f"result at cycle {self.cycle}, expected at {due}")
        fields = unpack(RESULT_FIELDS, got)
        state = unpack(STATE_FIELDS, fields["state"])
        exact = {
            "conn": (fields["conn"], conn),
            "gen": (fields["gen"], gen),
            "paced": (fields["paced"], reference.paced),
            "last_decrease": (state["last_decrease"], reference.state.last_decrease),
            "rtt": (state["rtt"], reference.state.rtt),
            "fabric_target": (state["fabric_target"], reference.state.fabric_target),
            "endpoint_target": (state["endpoint_target"], reference.state.endpoint_target),
        }
        close = {
            "fabric_cwnd": (state["fabric_cwnd"], reference.state.fabric_cwnd),
            "endpoint_cwnd": (state["endpoint_cwnd"], reference.state.endpoint_cwnd),
            "cwnd": (fields["cwnd"], reference.cwnd),
            "pace": (fields["pace"], reference.pace),
        }
        for name, (value, want) in exact.items():
            if value != want:
                self.errors.append(f"{name} {value} != {want} for {event} with {self.params}")
        for name, (value, want) in close.items():
            error = abs(value - want)
            self.worst[name] = max(self.worst[name], error)
            if error > 1:
                self.errors.append(f"{name} {value} is {error} LSB from {want} for {event} "
                                   f"with {self.params}")
        self.note_cases(event, reference)
        self.results += 1

    async def step(self, offer=None):
        """One clock: check a result, then present an event if the engine is ready."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if int(dut.res_valid.value):
            if not self.expected:
                self.errors.append(f"unexpected result at cycle {self.cycle}")
            else:
                self.check(self.expected.popleft(), int(dut.res.value))
        elif self.expected and self.expected[0][4] == self.cycle:
            self.errors.append(f"missing result at cycle {self.cycle}")
            self.expected.popleft()
        if offer is None:
            dut.evt_valid.value = 0
            return False
        conn, gen, event = offer
        dut.evt_valid.value = 1
        dut.evt.value = pack_event(conn, gen, event)
        if not int(dut.evt_ready.value):
            return False
        reference = rue_ref.update(self.params, event)
        self.expected.append((conn, gen, event, reference, self.cycle + LATENCY))
        return True

    async def drain(self):
        for _ in range(LATENCY + 4):
            await self.step()
        if self.expected:
            self.errors.append(f"{len(self.expected)} results never came")

    async def burst(self, events, gap=0.0):
        """Send events back to back, or with random idle cycles."""
        for event in events:
            while self.rng.random() < gap:
                await self.step()
            offer = (self.rng.randrange(2048), self.rng.randrange(256), event)
            while not await self.step(offer):
                pass


def corner_events(stimulus, params):
    """Events aimed at one rule each."""
    rng = stimulus.rng
    events = []
    for _ in range(40):
        rx_time = rng.randrange(1 << 32)
        base = stimulus.state(params, rx_time)

        # Window below one packet, increasing and paced
        state = State(**vars(base))
        state.fabric_cwnd = rng.randint(params.cwnd_min, ONE - 1) if params.cwnd_min < ONE else ONE
        state.endpoint_cwnd = state.fabric_cwnd + rng.randint(0, 100)
        state.fabric_target = state.endpoint_target = (1 << 14) - 1
        events.append(Event(ACK, rng.randint(0, 3), (rx_time - 5_000) & MASK32, rx_time, 100,
                            state))

        # Zero delays, and huge or negative ones
        for round_trip, residence in ((0, 0), ((1 << 31) - 1, 0), (-1, 0), (100, MASK32),
                                      (1 << 24, (1 << 24) - 1)):
            events.append(Event(rng.choice([ACK, NACK]), rng.randint(0, 255),
                                (rx_time - round_trip) & MASK32, rx_time, residence,
                                State(**vars(base))))

        # Maximum decrease from a huge excess, and a retransmit
        state = State(**vars(base))
        state.rtt = 0
        events.append(Event(ACK, 1, (rx_time - 3_000_000) & MASK32, rx_time, 0, state))
        events.append(Event(RETRANSMIT, 0, 0, rx_time, 0, State(**vars(state))))

        # Clamps at cwnd_min and cwnd_max
        state = State(**vars(base))
        state.fabric_cwnd = state.endpoint_cwnd = params.cwnd_max
        state.fabric_target = state.endpoint_target = (1 << 14) - 1
        events.append(Event(ACK, 255, (rx_time - 1_000) & MASK32, rx_time, 0, state))
        state = State(**vars(base))
        state.fabric_cwnd = state.endpoint_cwnd = params.cwnd_min
        events.append(Event(RETRANSMIT, 0, 0, rx_time, 0, state))

        # Once per RTT: just before, at and after one round trip since the last decrease
        for since in (base.rtt - 1, base.rtt, base.rtt + 1):
            state = State(**vars(base))
            state.last_decrease = (rx_time - since) & MASK32
            events.append(Event(rng.choice([ACK, NACK, RETRANSMIT]), 10,
                                (rx_time - 400_000) & MASK32, rx_time, 0, state))

        # Divisors with a mantissa just above a power of two
        state = State(**vars(base))
        state.fabric_cwnd = state.endpoint_cwnd = rng.randint(1 << 15, (1 << 15) + 16)
        state.rtt = rng.randint((1 << 20) - 256, (1 << 20) - 1)
        events.append(Event(NACK, 0, (rx_time - state.rtt) & MASK32, rx_time, 0, state))
    return events


@cocotb.test()
async def rue_random(dut):
    """Random and corner events, back to back and with gaps, against the reference."""
    rng = random.Random(21)
    stimulus = Stimulus(rng)
    bench = RueBench(dut, rng)
    await bench.start()

    phases = 24
    for phase in range(phases):
        params = stimulus.params("default" if phase == 0 else None)
        bench.set_params(params)
        events = [stimulus.event(params) for _ in range(800)] + corner_events(stimulus, params)
        rng.shuffle(events)
        gap = 0.0 if phase % 2 == 0 else 0.3
        await bench.burst(events, gap)
        await bench.drain()
        cocotb.log.info("phase %d/%d: %d results, worst error %s LSB", phase + 1, phases,
                        bench.results, dict(bench.worst))
        if len(bench.errors) > 20:
            break

    cocotb.log.info("cases covered: %s", dict(bench.cases))
    cocotb.log.info("worst error against the reference: fabric_cwnd %d, endpoint_cwnd %d, "
                    "cwnd %d, pace %d LSB (limit 1)", bench.worst["fabric_cwnd"],
                    bench.worst["endpoint_cwnd"], bench.worst["cwnd"], bench.worst["pace"])
    assert not bench.errors, "\n".join(bench.errors[:20])
    for case in ("paced", "pace saturated", "falls below one packet", "retransmit",
                 "fabric increase by divide", "endpoint increase by divide",
                 "at cwnd_min", "at cwnd_max", "decrease held by once-per-RTT", "zero delays"):
        assert bench.cases[case] > 0, f"case not reached: {case}"


@cocotb.test()
async def rue_reset(dut):
    """Reset with events in flight, then an event in the first cycle after reset."""
    rng = random.Random(22)
    stimulus = Stimulus(rng)
    bench = RueBench(dut, rng)
    await bench.start()
    params = stimulus.params("default")
    bench.set_params(params)

    await bench.burst([stimulus.event(params) for _ in range(30)])
    cocotb.log.info("resetting with %d results in flight", len(bench.expected))
    dut.rst_n.value = 0
    bench.expected.clear()
    bench.results = 0
    first = (5, 6, stimulus.event(params))
    for _ in range(3):
        if await bench.step(first):
            bench.errors.append("event taken during reset")
    dut.rst_n.value = 1

    # Hold the event until ready rises
    waited = 0
    while not await bench.step(first):
        waited += 1
    cocotb.log.info("evt_ready rose %d cycle(s) after reset", waited + 1)
    await bench.burst([stimulus.event(params) for _ in range(100)])
    await bench.drain()
    cocotb.log.info("%d results after reset", bench.results)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert bench.results == 101


def test_rue():
    sources = runner.read_filelist("isz_rue.f")
    runner.run("isz_rue", "test_rue", sources, "rue", test_dir=str(HERE))
