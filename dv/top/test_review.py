"""Design review cases at the top level"""

import random
import sys
import warnings
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402
from model.rue_ref import ONE_PACKET  # noqa: E402

from env.environment import Environment  # noqa: E402
from env.harness import known_issue, run_harness  # noqa: E402
from test_top import CFG, connection_pairs, peer_of, queue_random  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CYCLE_NS = 2.5
DROP = "drop"
HOLD = "hold"


class Shaper:
    """Drops or holds the packets that a rule picks on their way into the network."""

    def __init__(self, env):
        self.env = env
        self.rules = []
        self.dropped = []
        self.held = []
        self.forward = env.feed.send
        env.feed.send = self.send

    def send(self, source, packet):
        for rule in self.rules:
            verdict = rule(source, packet)
            if verdict == DROP:
                self.dropped.append((self.env.loop.cycle, source, packet))
                return
            if verdict == HOLD:
                self.held.append((source, packet))
                return
        self.forward(source, packet)

    def release(self):
        held, self.held = self.held, []
        for source, packet in held:
            self.forward(source, packet)
        return len(held)


class UlpHold:
    """Keeps the target ULP from answering the deliveries that a rule picks."""

    def __init__(self, env, name, rule):
        self.env = env
        self.target = env.target(name)
        self.rule = rule
        self.held = []
        self.make_eligible = self.target.make_eligible
        self.target.make_eligible = self.pick

    def pick(self, item, cycle):
        if self.rule(item):
            self.held.append(item)
        else:
            self.make_eligible(item, cycle)

    def release(self, item=None, delay_cycles=0):
        items = self.held if item is None else [item]
        for entry in list(items):
            self.held.remove(entry)
            self.make_eligible(entry, self.env.loop.cycle + delay_cycles)


class RxWatch:
    """Records the packets each instance takes from its receive stream."""

    def __init__(self, env):
        self.env = env
        self.seen = []
        self.on_rx = env.wire.on_rx
        env.wire.on_rx = self.record

    def record(self, inst, sender, packet, rx_ns):
        self.seen.append((inst, packet, rx_ns, self.env.loop.cycle))
        return self.on_rx(inst, sender, packet, rx_ns)

    def find(self, inst, ptype, src_conn):
        return [(p, rx_ns, cycle) for i, p, rx_ns, cycle in self.seen
                if i == inst and p.ptype == ptype and p.header.src_conn == src_conn]


async def start_pair(dut, seed):
    env = Environment(dut, CFG, seed, pair=True)
    await env.start()
    return env


async def set_params(env, names=("a", "b"), **params):
    for name in names:
        for key, value in params.items():
            await env.regs[name].write_ok(getattr(reg, key.upper()), value)
    cocotb.log.info("parameters on %s: %s", "/".join(names),
                    ", ".join(f"{k} {v}" for k, v in params.items()))


def sent_on(env, name, conn, ptype, kind=None):
    return [p for p in env.transmitted[name] if p.ptype == ptype and p.header.src_conn == conn
            and (kind is None or p.header.nack_kind == kind)]


def txns_of(env, name, conn):
    return sorted((t for t in env.model.transactions if t.inst == name and t.conn == conn),
                  key=lambda t: t.rsn)


def completed(env, name, conn):
    return [t for t in env.model.transactions if t.inst == name and t.conn == conn
            and t.completion is not None]


def status_of(txn):
    if txn.completion is None:
        return "open"
    return lay.STATUS_NAMES[txn.completion.status]


async def wait_until(env, condition, limit_cycles, text, step=50):
    start = env.loop.cycle
    while not condition():
        if env.loop.cycle - start > limit_cycles:
            env.model.fail(f"{text} not seen within {limit_cycles} cycles")
        await ClockCycles(env.dut.clk, step)
    return env.loop.cycle - start


async def wait_state(env, name, conn, state, limit_cycles=40_000):
    start = env.loop.cycle
    while True:
        result = await env.regs[name].read_connection(conn)
        if result["state"] == state:
            return result
        if env.loop.cycle - start > limit_cycles:
            env.model.fail(f"{name}:{conn} reads state {result['state']}, not {state}")
        await ClockCycles(env.dut.clk, 200)


def check_refusals(env, watch, name, conn, peer_conn):
    """Check that no first copy was refused while its RSN was past every RSN that had arrived.

    Such a request is after the held tail, so it must be held or delivered, never refused.
    """
    arrivals = [(rx_ns, p.header.rsn) for p, rx_ns, _ in
                watch.find(name, lay.PT_PUSH, peer_conn) + watch.find(name, lay.PT_PULL_REQ, peer_conn)
                + watch.find(name, lay.PT_RESYNC, peer_conn)]
    arrivals.sort()
    bad = []
    for nack in sent_on(env, name, conn, lay.PT_NACK, lay.NK_ORDER_WAIT):
        rsn = nack.header.rsn
        before = [index for index, (rx_ns, r) in enumerate(arrivals)
                  if r == rsn and rx_ns <= nack.sent_ns]
        if not before:
            continue
        highest = None
        for _, earlier in arrivals[:before[-1]]:
            if highest is None or lay.seq_before(highest, earlier):
                highest = earlier
        if highest is None or lay.seq_before(highest, rsn):
            bad.append((rsn, nack.header.psn, highest, nack.sent_ns))
    env.model.check(not bad, f"{name}:{conn}: ORDER_WAIT refusals of requests past every RSN "
                    f"that had arrived (rsn, psn, highest earlier rsn, ns): {bad}")


def answer_rnr_once(conns, rsns=None, delay_us=1):
    """Answer RNR to the first delivery of the picked requests, success otherwise."""

    def decide(txn, dlv):
        picked = dlv.conn in conns and (rsns is None or dlv.rsn in rsns)
        if picked and not any(a.kind == lay.RSP_RNR for a in txn.answers):
            return lay.RSP_RNR, delay_us, 0, 0, 0
        if dlv.op == lay.OP_PULL:
            return lay.RSP_SUCCESS, 0, 0, 0x5A5A5A, dlv.length
        return lay.RSP_SUCCESS, 0, 0, 0, 0

    return decide


# TTT entry reused after a teardown


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_teardown_stale_answer(dut):
    """An answer held across teardown reaches a TTT entry reused by another connection."""
    seed = 2101
    env = await start_pair(dut, seed)
    rng = random.Random(seed)
    (a_old, b_old, _), (a_new, b_new, _) = pairs = [(20, peer_of(20), False), (21, peer_of(21), False)]
    await env.connect_many(pairs)
    state = {"reused": None}

    def rule(item):
        if item.dlv.conn == b_old:
            return True
        if item.dlv.conn == b_new and state["reused"] is None and stale and (
                item.dlv.ttt_idx == stale[0].dlv.ttt_idx):
            state["reused"] = item
            return True
        return False

    stale = []
    hold = UlpHold(env, "b", rule)

    # Hold one push of the old connection with the ULP
    env.initiator("a").add(a_old, lay.OP_PUSH, 256, rng.getrandbits(48))
    await wait_until(env, lambda: hold.held, 20_000, "delivery of the old push")
    stale.append(hold.held[0])
    old = stale[0].dlv
    cocotb.log.info("b:%d holds rsn %d in TTT %d tag %d", b_old, old.rsn, old.ttt_idx, old.atag)

    # Tear both ends down while the ULP holds it
    for name, conn in (("a", a_old), ("b", b_old)):
        env.model.tearing_down(name, conn)
        await env.regs[name].tear_down(conn)
        await wait_state(env, name, conn, lay.CONN_IDLE)
        env.model.tear_down(name, conn)
    cocotb.log.info("a:%d and b:%d torn down", a_old, b_old)
    stale_before = (await env.regs["b"].counters())[reg.CNT_STALE_ANSWER]
    cocotb.log.info("B's pool levels after the teardown: %s", await env.regs["b"].levels())

    # Push on the other connection until the TTT entry is given out again
    indices = set()
    on_delivery = env.model.delivery

    def record(inst, dlv, cycle, now_ns):
        if inst == "b" and dlv.conn == b_new:
            indices.add(dlv.ttt_idx)
        return on_delivery(inst, dlv, cycle, now_ns)

    env.model.delivery = record
    queued = 0
    while state["reused"] is None and queued < 2 * CFG.pool:
        for _ in range(64):
            env.initiator("a").add(a_new, lay.OP_PUSH, rng.randint(0, 512), rng.getrandbits(48))
        queued += 64
        while len(txns_of(env, "a", a_new)) < queued or any(
                not t.deliveries for t in txns_of(env, "a", a_new)):
            if state["reused"] is not None:
                break
            await ClockCycles(dut.clk, 100)
    env.model.require(state["reused"] is not None, f"TTT {old.ttt_idx} not given out again in "
                      f"{queued} pushes, which took {len(indices)} distinct entries")
    new = state["reused"].dlv
    cocotb.log.info("TTT %d given out again to b:%d rsn %d with tag %d after %d pushes",
                    new.ttt_idx, b_new, new.rsn, new.atag, queued)
    env.model.check(new.atag != old.atag, f"TTT {old.ttt_idx} given out again with the same tag "
                    f"{old.atag}")

    # Answer the old delivery first, then the new one
    hold.release(stale[0])
    await wait_until(env, lambda: env.target("b").stale_answered >= 1, 20_000, "stale answer")
    await ClockCycles(dut.clk, 200)
    hold.release()
    await env.finish(clean=False, last=False)
    stale_after = (await env.regs["b"].counters())[reg.CNT_STALE_ANSWER]
    txn = state["reused"].txn
    cocotb.log.info("CNT_STALE_ANSWER %d -> %d, reused entry's push %s", stale_before, stale_after,
                    status_of(txn))
    env.model.check(stale_after - stale_before == 1, f"b: CNT_STALE_ANSWER rose by "
                    f"{stale_after - stale_before}, expected 1")
    env.model.check(len(txn.deliveries) == 1 and status_of(txn) == "SUCCESS",
                    f"{txn.name()}: {len(txn.deliveries)} deliveries, {status_of(txn)}")
    env.model.assert_clean()


# Resync while the ULP holds the request


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_resync_overtakes_answer(dut):
    """A resync reaches a request still with the ULP, which then answers RNR."""
    seed = 2201
    env = await start_pair(dut, seed)
    rng = random.Random(seed)
    pairs = [(22, peer_of(22), False), (23, peer_of(23), True)]
    await env.connect_many(pairs)
    await set_params(env, rto_min=4000, probe_min=4000, retx_limit=2)
    b_conns = {b for _, b, _ in pairs}
    watch = RxWatch(env)
    shaper = Shaper(env)

    def resync_seen(a_conn):
        return bool(watch.find("b", lay.PT_RESYNC, a_conn))

    # Lose every packet from B on the connection until its resync has reached B
    conn_of_b = {b: a for a, b, _ in pairs}
    shaper.rules.append(lambda source, packet: DROP if (
        source == "b" and packet.header.src_conn in b_conns
        and not resync_seen(conn_of_b[packet.header.src_conn])) else None)
    hold = UlpHold(env, "b", lambda item: item.dlv.conn in b_conns and item.dlv.rsn == 0)
    success = env.target("b").policy

    def policy(txn, dlv):
        if dlv.conn in b_conns and dlv.rsn == 0:
            return lay.RSP_RNR, 1, 0, 0, 0
        return success(txn, dlv)

    env.target("b").policy = policy
    for a_conn, b_conn, _ in pairs:
        env.model.may_give_up("a", a_conn)
        env.initiator("a").add(a_conn, lay.OP_PUSH, 512, rng.getrandbits(48))
    await wait_until(env, lambda: all(resync_seen(a) for a, _, _ in pairs), 200_000,
                     "resync at B on both connections")
    await ClockCycles(dut.clk, 1000)
    cocotb.log.info("resyncs reached B; %d packets from B lost; ULP answers RNR now",
                    len(shaper.dropped))
    nacks_before = {b: len(sent_on(env, "b", b, lay.PT_NACK)) for b in b_conns}
    answered = env.target("b").answered
    hold.release()
    await wait_until(env, lambda: env.target("b").answered >= answered + len(pairs), 20_000,
                     "RNR answers")
    for b_conn in b_conns:
        env.target("b").rnr_pending.get(b_conn, set()).discard(0)

    # Later requests go through in order
    for a_conn, _, _ in pairs:
        for index in range(6):
            op = lay.OP_PULL if index % 3 == 2 else lay.OP_PUSH
            env.initiator("a").add(a_conn, op, 256, rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    for a_conn, b_conn, ordered in pairs:
        txns = txns_of(env, "a", a_conn)
        first, later = txns[0], txns[1:]
        nacks = sent_on(env, "b", b_conn, lay.PT_NACK)
        for packet in nacks:
            cocotb.log.info("b:%d NACK kind %d psn %d rsn %d at %d ns", b_conn,
                            packet.header.nack_kind, packet.header.psn, packet.header.rsn,
                            packet.sent_ns)
        for packet in env.transmitted["a"]:
            if packet.header.src_conn == a_conn and not packet.is_ack():
                cocotb.log.info("a:%d %s retry %d at %d ns", a_conn, packet.describe(),
                                packet.header.retry, packet.sent_ns)
        for txn in txns:
            cocotb.log.info("%s delivered at %s", txn.name(), [d.now_ns for d in txn.deliveries])
        cocotb.log.info("a:%d (%s) first push %s, delivered %d, answers %s; later %s; NACKs from B "
                        "%d before the answer, %d after", a_conn, "ordered" if ordered else
                        "unordered", status_of(first), len(first.deliveries),
                        [a.kind for a in first.answers], [status_of(t) for t in later],
                        nacks_before[b_conn], len(nacks) - nacks_before[b_conn])
        env.model.check(status_of(first) == "RETRY_EXHAUSTED", f"a:{a_conn} rsn 0 {status_of(first)}")
        env.model.check(len(first.deliveries) == 1, f"a:{a_conn} rsn 0 delivered "
                        f"{len(first.deliveries)} times after its resync")
        closed = [p for p in nacks if p.header.rsn == 0 or p.header.nack_kind == lay.NK_RNR]
        env.model.check(not closed, f"b:{b_conn}: NACKs for the CLOSED entry or RNR NACKs: "
                        f"{[p.describe() for p in closed]}")
        if ordered:
            check_refusals(env, watch, "b", b_conn, a_conn)
        for txn in later:
            env.model.check(status_of(txn) == "SUCCESS" and len(txn.deliveries) == 1,
                            f"{txn.name()}: {status_of(txn)}, {len(txn.deliveries)} deliveries")
    env.model.assert_clean()


# Pull-data resync after the ITT entry was reused


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_pull_data_resync_after_reuse(dut):
    """The target resyncs completed pull data after the initiator gave its ITT entry out again."""
    seed = 2401
    env = await start_pair(dut, seed)
    rng = random.Random(seed)
    pairs = [(24 + index, peer_of(24 + index), False) for index in range(5)]
    (a_conn, b_conn, _), (a_other, _, _) = pairs[:2]
    await env.connect_many(pairs)
    await set_params(env, names=("b",), rto_min=60000, probe_min=60000, retx_limit=2)
    env.watchdog_cycles = 400_000
    watch = RxWatch(env)
    shaper = Shaper(env)

    def resync_at_a():
        return watch.find("a", lay.PT_RESYNC, b_conn)

    # Lose every ACK from A on the connection until B's resync has reached A
    shaper.rules.append(lambda source, packet: DROP if (
        source == "a" and packet.is_ack() and packet.header.src_conn == a_conn
        and not resync_at_a()) else None)
    hold = UlpHold(env, "b", lambda item: item.dlv.op == lay.OP_PULL and not (
        item.dlv.conn == b_conn and item.dlv.rsn == 0))

    # Complete the first pull
    env.initiator("a").add(a_conn, lay.OP_PULL, 512, rng.getrandbits(48))
    await wait_until(env, lambda: completed(env, "a", a_conn), 40_000,
                     "completion of the first pull")
    first = txns_of(env, "a", a_conn)[0]
    request = sent_on(env, "a", a_conn, lay.PT_PULL_REQ)[0]
    itt_idx = request.header.itt_idx
    cocotb.log.info("first pull completed %s with ITT %d", status_of(first), itt_idx)

    # Push on other connections until the ITT entries ahead of it have been given out
    push_conns = [a for a, _, _ in pairs[1:]]

    def pushes_sent():
        return sorted((p for a in push_conns for p in sent_on(env, "a", a, lay.PT_PUSH)),
                      key=lambda p: p.sent_ns)

    # Take every other entry once, which brings the entry back when free entries are handed out
    # in the order they were freed. The reuse is checked below, because no rule gives that order.
    pushed = CFG.pool - 1 - 24
    for index in range(pushed):
        env.initiator("a").add(push_conns[index % len(push_conns)], lay.OP_PUSH, 0,
                               rng.getrandbits(48))
    await wait_until(env, lambda: len(pushes_sent()) >= pushed, 100_000, "the pushes")
    cocotb.log.info("%d pushes sent, ITT %d to %d", pushed,
                    min(p.header.itt_idx for p in pushes_sent()),
                    max(p.header.itt_idx for p in pushes_sent()))

    # Post pulls until one takes the same ITT entry
    def reused():
        return [p for a in (a_conn, a_other) for p in sent_on(env, "a", a, lay.PT_PULL_REQ)
                if p.header.itt_idx == itt_idx and p is not request]

    posted = 0
    while not reused() and posted < 64 and not resync_at_a():
        for index in range(16):
            env.initiator("a").add((a_conn, a_other)[index % 2], lay.OP_PULL, 256,
                                   rng.getrandbits(48))
        posted += 16
        await ClockCycles(dut.clk, 400)
    env.model.require(reused(), f"ITT {itt_idx} not given out again after {posted} pulls")
    again = reused()[0]
    cocotb.log.info("ITT %d taken again by a:%d rsn %d at %d ns", itt_idx, again.header.src_conn,
                    again.header.rsn, again.sent_ns)
    await wait_until(env, resync_at_a, 200_000, "resync of the pull data at A")
    resync, rx_ns, _ = resync_at_a()[0]
    cocotb.log.info("resync psn %d rsn %d itt %d reached A at %d ns", resync.header.psn,
                    resync.header.rsn, resync.header.itt_idx, rx_ns)
    env.model.require(again.sent_ns < rx_ns, "the resync reached A before the ITT entry was "
                      "given out again")
    await ClockCycles(dut.clk, 400)
    hold.release()
    await env.finish(clean=False, last=False)
    pulls = [t for t in env.model.transactions if t.inst == "a" and t is not first]
    statuses = {}
    for txn in pulls:
        statuses[status_of(txn)] = statuses.get(status_of(txn), 0) + 1
    cocotb.log.info("later requests %s", statuses)
    env.model.check(status_of(first) == "SUCCESS", f"first pull {status_of(first)}")
    for txn in pulls:
        env.model.check(status_of(txn) == "SUCCESS", f"{txn.name()}: {status_of(txn)} after the "
                        "resync of an earlier pull's data")
    env.model.assert_clean()


# ACK owed by a paced connection


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_paced_ack_delay(dut):
    """A connection waiting for its pacing slot sends the ACKs it owes at once."""
    seed = 2501
    bound_ns = 1000
    env = await start_pair(dut, seed)
    rng = random.Random(seed)
    a_conn, b_conn = 26, peer_of(26)
    env.model_set_up("a", a_conn, b_conn, False, "b")
    env.model_set_up("b", b_conn, a_conn, False, "a")
    await env.regs["a"].set_up(a_conn, b_conn, False)
    await env.regs["b"].set_up(b_conn, a_conn, False, cwnd=ONE_PACKET // 32, fabric=16000,
                               endpoint=16000)
    await env.regs["b"].write_ok(reg.RUE_INCREASE, 32768 << 16)
    await set_params(env, names=("b",), ack_count=1)
    watch = RxWatch(env)

    # Give B's connection an RTT, so its pacing interval is set, then keep it busy
    env.initiator("b").add(b_conn, lay.OP_PUSH, 64, rng.getrandbits(48))
    await wait_until(env, lambda: completed(env, "b", b_conn), 40_000, "B's first push")
    for _ in range(4):
        env.initiator("b").add(b_conn, lay.OP_PUSH, 64, rng.getrandbits(48))
    await wait_until(env, lambda: len(sent_on(env, "b", b_conn, lay.PT_PUSH)) >= 2, 40_000,
                     "B's second push")
    await ClockCycles(dut.clk, 400)

    # Push from A every 4 µs while B waits for its slots
    for _ in range(20):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 64, rng.getrandbits(48))
        await ClockCycles(dut.clk, 1600)
    await env.finish(clean=False, last=False)

    b_pushes = sent_on(env, "b", b_conn, lay.PT_PUSH)
    gaps = [q.sent_ns - p.sent_ns for p, q in zip(b_pushes[1:], b_pushes[2:])]
    acks = [p for p in env.transmitted["b"] if p.is_ack() and p.header.src_conn == b_conn]
    delays = []

    # Measure only arrivals while a push of B waited for its slot
    last_push_ns = b_pushes[-1].sent_ns if b_pushes else 0
    for packet, rx_ns, _ in watch.find("b", lay.PT_PUSH, a_conn):
        if rx_ns >= last_push_ns:
            continue
        psn = packet.header.psn
        covering = [ack.sent_ns for ack in acks if ack.sent_ns >= rx_ns
                    and lay.seq_before(psn, ack.header.rcv_base)]
        delays.append(min(covering) - rx_ns if covering else None)
    cocotb.log.info("B's pacing gaps, ns: %s", gaps)
    cocotb.log.info("ACK delays after each push from A, ns: %s", delays)
    env.model.check(gaps and min(gaps) > 10 * bound_ns, f"B's connection not paced: gaps {gaps}")
    late = [d for d in delays if d is None or d > bound_ns]
    env.model.check(len(delays) >= 5, f"only {len(delays)} pushes of A arrived while B waited")
    env.model.check(not late, f"b:{b_conn}: ACKs later than {bound_ns} ns after the "
                    f"arrival: {late}")
    env.model.assert_clean()


# Pull waiting for a descriptor


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_descriptor_pool_wait(dut):
    """A pull on an idle connection waits for the exhausted descriptor pool, then goes out."""
    seed = 2601
    env = await start_pair(dut, seed)
    rng = random.Random(seed)
    pairs = connection_pairs(17, False)
    idle_a, idle_b, _ = pairs[-1]
    push_pairs, pull_pairs = pairs[:8], pairs[8:16]
    await env.connect_many(pairs)
    shaper = Shaper(env)
    gate = {"closed": True}
    shaper.rules.append(lambda source, packet: HOLD if (
        gate["closed"] and source == "b" and packet.is_ack()
        and packet.header.src_conn != idle_b) else None)

    # Fill A's descriptors with its pushes and its pull data for B
    per_conn = CFG.pool // 16
    for a_conn, _, _ in push_pairs:
        for _ in range(per_conn):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 64, rng.getrandbits(48))
    for _, b_conn, _ in pull_pairs:
        for _ in range(per_conn):
            env.initiator("b").add(b_conn, lay.OP_PULL, 64, rng.getrandbits(48))

    async def desc_level():
        return await env.regs["a"].read_ok(reg.DESC_LEVEL)

    start = env.loop.cycle
    while await desc_level() != 0:
        env.model.require(env.loop.cycle - start < 200_000, "A's descriptor pool never ran out")
        await ClockCycles(dut.clk, 500)
    cocotb.log.info("A's descriptor pool empty after %d cycles, %d ACKs held", env.loop.cycle - start,
                    len(shaper.held))

    # Post the pull and check that it waits
    env.initiator("a").add(idle_a, lay.OP_PULL, 128, rng.getrandbits(48))
    await ClockCycles(dut.clk, 4000)
    early = sent_on(env, "a", idle_a, lay.PT_PULL_REQ)
    env.model.check(not early, "the pull request left with no descriptor free")
    gate["closed"] = False
    release_ns = env.loop.now_ns()
    cocotb.log.info("releasing %d ACKs", shaper.release())
    await env.finish(clean=False, last=False)
    requests = sent_on(env, "a", idle_a, lay.PT_PULL_REQ)
    env.model.check(requests, "the pull request never left")
    if requests:
        cocotb.log.info("pull request left %d ns after the ACKs were released",
                        requests[0].sent_ns - release_ns)
    txn = txns_of(env, "a", idle_a)[0]
    env.model.check(status_of(txn) == "SUCCESS", f"{txn.name()}: {status_of(txn)}")
    env.model.assert_clean()


# Unordered completions around a slow push


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_unordered_mixed_completion(dut):
    """Unordered pulls complete on arrival behind a push the target ULP answers late."""
    seed = 2701
    env = await start_pair(dut, seed)
    rng = random.Random(seed)
    pairs = connection_pairs(6, False)
    await env.connect_many(pairs)
    b_conns = {b for _, b, _ in pairs}
    hold = UlpHold(env, "b", lambda item: item.dlv.conn in b_conns and item.dlv.rsn == 0)
    for a_conn, _, _ in pairs:
        env.initiator("a").add(a_conn, lay.OP_PUSH, 1024, rng.getrandbits(48))
    for _ in range(20):
        for a_conn, _, _ in pairs:
            op = lay.OP_PULL if rng.random() < 0.6 else lay.OP_PUSH
            env.initiator("a").add(a_conn, op, rng.randint(0, 1024), rng.getrandbits(48))
    queue_random(env, rng, pairs, 80)
    await wait_until(env, lambda: len(hold.held) == len(pairs), 40_000, "the slow pushes")
    await ClockCycles(dut.clk, 16_000)
    cocotb.log.info("releasing the %d slow pushes at cycle %d", len(hold.held), env.loop.cycle)
    hold.release()

    # More requests once the heads have gone
    queue_random(env, rng, pairs, 80)
    await env.finish(clean=True, last=False)
    for a_conn, _, _ in pairs:
        txns = txns_of(env, "a", a_conn)
        head = txns[0]
        early = [t for t in txns[1:] if t.op == lay.OP_PULL
                 and t.completion_cycle < head.completion_cycle]
        cocotb.log.info("a:%d: %d pulls completed before the slow push at rsn 0", a_conn, len(early))
        env.model.check(early, f"a:{a_conn}: no pull completed while the push at the head was open")
    env.model.assert_clean()


# Lost RNR retry


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_rnr_retry_lost(dut):
    """The first copy of every RNR retry is lost, on unordered and ordered connections."""
    seed = 2801
    env = await start_pair(dut, seed)
    rng = random.Random(seed)
    pairs = [(28, peer_of(28), False), (29, peer_of(29), True)]
    await env.connect_many(pairs)
    await set_params(env, lost_nack_timeout=10000, rto_min=8000)
    a_conns = {a for a, _, _ in pairs}
    env.target("b").policy = answer_rnr_once({b for _, b, _ in pairs}, rsns={0, 2})
    shaper = Shaper(env)
    lost = set()

    def rule(source, packet):
        h = packet.header
        if (source == "a" and packet.ptype == lay.PT_PUSH and h.src_conn in a_conns and h.retry
                and (h.src_conn, h.psn) not in lost):
            lost.add((h.src_conn, h.psn))
            return DROP
        return None

    shaper.rules.append(rule)
    for a_conn in a_conns:
        for _ in range(4):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 512, rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    cocotb.log.info("first retry copies lost: %s", sorted(lost))
    for a_conn, _, ordered in pairs:
        txns = txns_of(env, "a", a_conn)
        cocotb.log.info("a:%d %s: %s", a_conn, "ordered" if ordered else "unordered",
                        [(t.rsn, status_of(t), len(t.deliveries)) for t in txns])
        env.model.check(any(conn == a_conn for conn, _ in lost), f"a:{a_conn}: no retry lost")
        for txn in txns:
            env.model.check(status_of(txn) == "SUCCESS", f"{txn.name()}: {status_of(txn)}")
            rnr = sum(1 for a in txn.answers if a.kind == lay.RSP_RNR)
            env.model.check(len(txn.deliveries) == rnr + 1, f"{txn.name()}: delivered "
                            f"{len(txn.deliveries)} times after {rnr} RNR answers")
    env.model.assert_clean()


# Slow ULP after an accepted RNR retry


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_slow_ulp_rnr_retry(dut):
    """The ULP answers an accepted RNR retry only after the retransmit limit would have passed."""
    seed = 2901
    hold_cycles = 60_000
    env = await start_pair(dut, seed)
    env.watchdog_cycles = 3 * hold_cycles
    rng = random.Random(seed)
    pairs = [(30, peer_of(30), False), (31, peer_of(31), True)]
    await env.connect_many(pairs)
    await set_params(env, rto_min=4000, probe_min=4000, retx_limit=2, lost_nack_timeout=8000)
    b_conns = {b for _, b, _ in pairs}
    env.target("b").policy = answer_rnr_once(b_conns, rsns={0})
    hold = UlpHold(env, "b", lambda item: item.dlv.conn in b_conns and item.dlv.retry
                   and item.dlv.rsn == 0)
    for a_conn, _, _ in pairs:
        for _ in range(3):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 512, rng.getrandbits(48))
    await wait_until(env, lambda: len(hold.held) == len(pairs), 40_000, "the accepted retries")
    cocotb.log.info("ULP holds the %d retries for %d cycles", len(hold.held), hold_cycles)
    await ClockCycles(dut.clk, hold_cycles)
    hold.release()
    await env.finish(clean=False, last=False)
    for a_conn, b_conn, ordered in pairs:
        txns = txns_of(env, "a", a_conn)
        copies = [p for p in sent_on(env, "a", a_conn, lay.PT_PUSH) if p.header.rsn == 0]
        queries = sent_on(env, "a", a_conn, lay.PT_NACK_QUERY)
        none = sent_on(env, "b", b_conn, lay.PT_NACK, lay.NK_NONE_PENDING)
        # Answer with the head of the NACK list while a later RNR'd push waits behind rsn 0
        later_rnr = [p for p in sent_on(env, "b", b_conn, lay.PT_NACK, lay.NK_RNR) if p.header.rsn != 0]
        answers = len(none) + (max(len(later_rnr) - 1, 0) if ordered else 0)
        cocotb.log.info("a:%d %s: %s; %d copies of rsn 0, %d NACK queries, %d NONE_PENDING",
                        a_conn, "ordered" if ordered else "unordered",
                        [(t.rsn, status_of(t), len(t.deliveries)) for t in txns], len(copies),
                        len(queries), len(none))
        acks = [(p.sent_ns, p.header.rcv_base, p.header.ack_base) for p in env.transmitted["b"]
                if p.is_ack() and p.header.src_conn == b_conn]
        cocotb.log.info("b:%d ACKs as (ns, rcv_base, ack_base): %s", b_conn, acks)
        env.model.check(not sent_on(env, "a", a_conn, lay.PT_RESYNC), f"a:{a_conn}: resync sent")
        env.model.check(queries and answers, f"a:{a_conn}: {len(queries)} NACK queries, {len(none)} "
                        f"NONE_PENDING and {len(later_rnr)} later RNR NACKs while the ULP held the retry")
        for txn in txns:
            env.model.check(status_of(txn) == "SUCCESS", f"{txn.name()}: {status_of(txn)}")
        env.model.check(len(txns[0].deliveries) == 2, f"a:{a_conn} rsn 0 delivered "
                        f"{len(txns[0].deliveries)} times")
    env.model.assert_clean()


# Loss behind an RNR'd request on an ordered connection


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_ordered_loss_behind_rnr(dut):
    """A push lost behind an RNR'd one is refused with order-wait NACKs until the RNR clears."""
    seed = 3001
    rnr_delay_us = 80
    retx_limit = 2
    env = await start_pair(dut, seed)
    env.watchdog_cycles = 100_000
    rng = random.Random(seed)
    a_conn, b_conn = 32, peer_of(32)
    await env.connect(a_conn, b_conn, ordered=True)
    await set_params(env, rto_min=4000, probe_min=4000, retx_limit=retx_limit)
    env.target("b").policy = answer_rnr_once({b_conn}, rsns={0}, delay_us=rnr_delay_us)
    watch = RxWatch(env)
    shaper = Shaper(env)
    shaper.rules.append(lambda source, packet: DROP if (
        source == "a" and packet.ptype == lay.PT_PUSH and packet.header.src_conn == a_conn
        and packet.header.psn == 1 and not shaper.dropped) else None)
    for _ in range(4):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 512, rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    txns = txns_of(env, "a", a_conn)
    copies = [p for p in sent_on(env, "a", a_conn, lay.PT_PUSH) if p.header.psn == 1]
    order_wait = sent_on(env, "b", b_conn, lay.PT_NACK, lay.NK_ORDER_WAIT)
    cocotb.log.info("%s; %d copies of psn 1, %d ORDER_WAIT NACKs from B",
                    [(t.rsn, status_of(t), len(t.deliveries)) for t in txns], len(copies),
                    len(order_wait))
    env.model.check(len(copies) > retx_limit + 1, f"only {len(copies)} copies of psn 1 were sent, "
                    "so the case never reached the retransmit limit")
    env.model.check(order_wait, "no ORDER_WAIT NACK from B")
    env.model.check(not sent_on(env, "a", a_conn, lay.PT_RESYNC), "A sent a resync")
    for txn in txns:
        env.model.check(status_of(txn) == "SUCCESS", f"{txn.name()}: {status_of(txn)}")
    env.model.check(len(txns[1].deliveries) == 1, f"rsn 1 delivered {len(txns[1].deliveries)} times")
    check_refusals(env, watch, "b", b_conn, a_conn)
    env.model.assert_clean()


# Pytest entries, one build of the pair harness for this module

KNOWN_ISSUES = {
}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


REVIEW_TESTS = [known(name) for name in [
    "test_teardown_stale_answer",
    "test_resync_overtakes_answer",
    "test_pull_data_resync_after_reuse",
    "test_paced_ack_delay",
    "test_descriptor_pool_wait",
    "test_unordered_mixed_completion",
    "test_rnr_retry_lost",
    "test_slow_ulp_rnr_retry",
    "test_ordered_loss_behind_rnr",
]]


@pytest.mark.parametrize("testcase", REVIEW_TESTS)
def test_review_pair(testcase):
    run_harness("test_review", "tb_pair", "top_review", testcase, 256)
