"""Top-level tests under packet loss"""

import random
import sys
import warnings
from pathlib import Path
from types import SimpleNamespace

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402
from model.transport import Delivery, Transaction  # noqa: E402

from env.agents import make_packet  # noqa: E402
from env.environment import Environment  # noqa: E402
from env.harness import known_issue  # noqa: E402
from env.network import Impairments  # noqa: E402
from test_top import CFG, connection_pairs, mixed_policy, peer_of, queue_random  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

async def start_lossy(dut, seed, impairments=None):
    env = Environment(dut, CFG, seed, pair=True, impairments=impairments)
    dump_state = env.dump_state

    async def dump_with_history():
        await dump_state()
        log_history(env)

    env.dump_state = dump_with_history
    env.watchdog_cycles = 50_000
    await env.start()
    return env


def log_history(env, limit=60):
    """Log the network's record of the connections that have open transactions."""
    stuck = set()
    for txn in env.model.open_transactions()[:3]:
        peer_inst, peer_conn = env.model.peer_of(txn.inst, txn.conn)
        stuck.update({(txn.inst, txn.conn), (peer_inst, peer_conn)})
    lines = [(cycle, source, packet, copies) for cycle, source, packet, copies in env.feed.history
             if (source, packet.header.src_conn) in stuck]
    for cycle, source, packet, copies in lines[-limit:]:
        h = packet.header
        extra = (f" t1 {h.t1} attempt {h.attempt} retry {h.retry}" if not packet.is_ack()
                 else f" echo {h.echo_t1} retry_valid {h.retry_valid}")
        cocotb.log.info("cycle %d %s: %s%s, %s", cycle, source, packet.describe(), extra,
                        "dropped" if copies == 0 else f"{copies} copies")


async def set_params(env, **params):
    """Write global parameters on both instances, by register name."""
    for name in env.names:
        for key, value in params.items():
            await env.regs[name].write_ok(getattr(reg, key.upper()), value)
    cocotb.log.info("parameters on both instances: %s", ", ".join(f"{k} {v}" for k, v in
                                                                 params.items()))


def sent_on(env, name, conn, ptype, kind=None):
    """Packets of one type that an instance sent on one of its connections."""
    return [p for p in env.transmitted[name] if p.ptype == ptype and p.header.src_conn == conn
            and (kind is None or p.header.nack_kind == kind)]


def log_network(env):
    net = env.feed
    cocotb.log.info("network: %d packets sent, %d dropped, %d duplicated", net.sent, net.dropped,
                    net.duplicated)


def status_counts(env, inst, conn):
    counts = {}
    for txn in env.model.transactions:
        if txn.inst == inst and txn.conn == conn and txn.completion is not None:
            name = lay.STATUS_NAMES[txn.completion.status]
            counts[name] = counts.get(name, 0) + 1
    return counts


async def wait_state(env, name, conn, states, limit=400):
    for _ in range(limit):
        result = await env.regs[name].read_connection(conn)
        if result["state"] in states:
            return result
        await ClockCycles(env.dut.clk, 200)
    env.model.fail(f"{name}:{conn} never reached state {states}: {result}")


# Random traffic under loss


async def lossy_random(dut, seed, impairments, count, connections=32):
    env = await start_lossy(dut, seed, impairments)
    rng = random.Random(seed)
    pairs = connection_pairs(connections, lambda index: index % 2 == 0)
    await env.connect_many(pairs)

    # Shorten the loss timers, so recovery fits the run time
    await set_params(env, rto_min=8000, probe_min=5000, lost_nack_timeout=12000)
    for name in env.names:
        env.target(name).policy = mixed_policy(random.Random(seed + ord(name)), rnr=0.08, cie=0.04)
        env.target(name).latency = (4, 400)
    for wave in range(2):
        queue_random(env, rng, pairs, count // 2)
        cocotb.log.info("wave %d queued, %d requests", wave, count // 2)
        await env.wait_traffic_done()
    await env.finish(clean=False, last=False)
    log_network(env)
    retransmits = [(await env.regs[name].counters())[reg.CNT_RETRANSMIT] for name in env.names]
    cocotb.log.info("retransmissions: %s", retransmits)
    env.model.check(sum(retransmits) > 0, "no retransmission under loss")
    env.model.assert_clean()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_lossy_random(dut):
    """Random pushes and pulls on ordered and unordered connections with 3 % loss."""
    await lossy_random(dut, 1001, Impairments(delay_ns=(100, 2500), drop=0.03, duplicate=0.03,
                                              ack_burst=0.02), 600)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_lossy_random_heavy(dut):
    """The same with 8 % loss, more duplicates and longer bursts of lost ACKs."""
    await lossy_random(dut, 1002, Impairments(delay_ns=(100, 4000), drop=0.08, duplicate=0.06,
                                              ack_burst=0.05, ack_burst_length=(2, 6)), 400)


def answer_rnr(times, delay_us=1):
    """Answer each request RNR a number of times, then with success."""

    def decide(txn, dlv):
        rnr_answers = sum(1 for answer in txn.answers if answer.kind == lay.RSP_RNR)
        if rnr_answers < times:
            return lay.RSP_RNR, delay_us, 0, 0, 0
        if dlv.op == lay.OP_PULL:
            return lay.RSP_SUCCESS, 0, 0, 0x5A5A5A, dlv.length
        return lay.RSP_SUCCESS, 0, 0, 0, 0

    return decide


def is_nack(packet, kind):
    return packet.ptype == lay.PT_NACK and packet.header.nack_kind == kind


def check_single_success(env, txns, deliveries=None):
    for txn in txns:
        env.model.check(txn.completion is not None and txn.completion.status == lay.ST_SUCCESS,
                        f"{txn.name()}: completion {txn.completion}")
        if deliveries is not None:
            env.model.check(len(txn.deliveries) == deliveries, f"{txn.name()}: delivered "
                            f"{len(txn.deliveries)} times, expected {deliveries}")


# Corner cases


# Lose first copies at the edges of a full data window. The same losses across the 24-bit
# wrap, with initial PSNs staged at set-up, are in test_hazard.py (test_psn_wrap_edge_loss).


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_window_edge_loss(dut):
    """Losses of the first copies at the edges of a full data window."""
    env = await start_lossy(dut, 1101)
    a_conn = 5
    await env.connect(a_conn, peer_of(a_conn), ordered=False)
    await set_params(env, rto_min=8000, probe_min=5000)
    env.target("b").latency = (3000, 3200)
    edges = {0, 126, 127, 128, 129, 254, 255}
    dropped = set()

    def shape(source, packet):
        h = packet.header
        if (source == "a" and packet.ptype == lay.PT_PUSH and h.src_conn == a_conn
                and h.psn in edges and h.psn not in dropped):
            dropped.add(h.psn)
            return []
        return None

    env.feed.shape = shape
    for _ in range(256):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 128, env.rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    peak = env.wire.flow("a", a_conn).data_window_peak
    cocotb.log.info("dropped first copies of PSNs %s, data window peak %d", sorted(dropped), peak)
    env.model.check(dropped == edges, f"only PSNs {sorted(dropped)} of {sorted(edges)} were sent")
    env.model.check(peak >= lay.DATA_WINDOW - 2, f"the data window never filled (peak {peak})")
    pushes = sent_on(env, "a", a_conn, lay.PT_PUSH)
    for psn in sorted(edges):
        copies = [p for p in pushes if p.header.psn == psn]
        env.model.check(len(copies) >= 2, f"PSN {psn} sent {len(copies)} times after its loss")
    check_single_success(env, env.model.transactions, deliveries=1)
    env.model.assert_clean()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_retransmit_echo_t1(dut):
    """An ACK that answers a retransmission echoes that copy's T1."""
    env = await start_lossy(dut, 1102)
    a_conn, b_conn = 7, peer_of(7)
    await env.connect(a_conn, b_conn, ordered=False)
    await set_params(env, rto_min=6000, probe_min=4000)
    state = {"case": None, "dropped": 0}

    def copies(psn):
        return [p for p in sent_on(env, "a", a_conn, lay.PT_PUSH) if p.header.psn == psn]

    def shape(source, packet):
        h = packet.header
        if state["case"] == "first copy" and source == "a" and packet.ptype == lay.PT_PUSH:
            if h.psn == 0 and len(copies(0)) == 1:
                state["dropped"] += 1
                return []
        if state["case"] == "acks" and source == "b" and packet.is_ack() and len(copies(1)) < 2:
            state["dropped"] += 1
            return []
        return None

    env.feed.shape = shape
    for psn, case in ((0, "first copy"), (1, "acks")):
        state["case"] = case
        state["dropped"] = 0
        start = len(env.transmitted["b"])
        env.initiator("a").add(a_conn, lay.OP_PUSH, 512, env.rng.getrandbits(48))
        await env.wait_traffic_done()
        await env.wait_quiet()
        sent = copies(psn)
        cocotb.log.info("loss of the %s of PSN %d: %d packets dropped, %d copies sent with T1 %s",
                        case, psn, state["dropped"], len(sent), [p.header.t1 for p in sent])
        env.model.check(len(sent) >= 2, f"PSN {psn} was not retransmitted after the loss of the "
                        f"{case}")
        if len(sent) < 2:
            continue
        first_t1 = sent[0].header.t1
        resent = {p.header.t1 for p in sent[1:]}
        t1_rx = env.wire.flow("a", a_conn).t1_rx
        resend_rx = min(t1_rx[t1] for t1 in resent if t1 in t1_rx)
        later = [p for p in env.transmitted["b"][start:]
                 if p.is_ack() and p.header.src_conn == b_conn
                 and (p.sent_ns - resend_rx) % lay.TIME_MOD < lay.TIME_HALF]
        env.model.check(later, f"no ACK from B after the resend of PSN {psn} arrived")
        for ack in later:
            echo = ack.header.echo_t1
            cocotb.log.info("B ACK at %d ns echoes T1 %d, residence %d ns", ack.sent_ns, echo,
                            ack.header.residence)
            env.model.check(echo != first_t1, f"ACK after the resend of PSN {psn} echoes the "
                            f"first copy's T1 {echo}")
            env.model.check(echo in resent, f"ACK after the resend of PSN {psn} echoes T1 {echo}, "
                            f"not a resent copy's ({sorted(resent)})")
        if later:
            echo = later[0].header.echo_t1
            if echo in t1_rx:
                bound = (later[0].sent_ns - t1_rx[echo]) % lay.TIME_MOD
                env.model.check(later[0].header.residence <= bound, f"residence "
                                f"{later[0].header.residence} ns, only {bound} ns since the copy")
    await env.finish(clean=False)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_tail_loss_probe(dut):
    """The last two pushes of a burst are lost, and the probe resends the tail before the
    retransmit timeout, after which RACK finds the other one."""
    env = await start_lossy(dut, 1104)
    a_conn = 11
    await env.connect(a_conn, peer_of(a_conn), ordered=False)
    rto_min, probe_min = 60000, 5000
    await set_params(env, rto_min=rto_min, probe_min=probe_min)
    burst = 8
    tail = {burst - 2, burst - 1}
    dropped = set()

    def shape(source, packet):
        h = packet.header
        if (source == "a" and packet.ptype == lay.PT_PUSH and h.src_conn == a_conn
                and h.psn in tail and h.psn not in dropped):
            dropped.add(h.psn)
            return []
        return None

    env.feed.shape = shape
    for _ in range(burst):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 256, env.rng.getrandbits(48))
    await env.finish(clean=False, last=False)

    pushes = sent_on(env, "a", a_conn, lay.PT_PUSH)
    copies = {psn: [p.sent_ns for p in pushes if p.header.psn == psn] for psn in tail}
    cocotb.log.info("dropped first copies of PSNs %s, copies sent at %s ns", sorted(dropped),
                    copies)
    env.model.check(dropped == tail, f"only PSNs {sorted(dropped)} of {sorted(tail)} were sent")
    check_single_success(env, env.model.transactions, deliveries=1)
    if any(len(sent) < 2 for sent in copies.values()):
        env.model.fail(f"a lost push was never resent: {copies}")
    first, last = burst - 2, burst - 1

    def since(later, earlier):
        return (later - earlier) % lay.TIME_MOD

    # The probe resends the most recently sent packet first, no earlier than the probe wait
    probe = since(copies[last][1], copies[first][0])
    cocotb.log.info("probe of PSN %d %d ns after the first send of PSN %d (probe_min %d, "
                    "rto_min %d)", last, probe, first, probe_min, rto_min)
    env.model.check(since(copies[first][1], copies[last][1]) < lay.TIME_HALF,
                    f"PSN {first} was resent before the probe of the tail PSN {last}")
    env.model.check(probe_min <= probe < rto_min, f"probe {probe} ns after the first loss, "
                    f"expected between probe_min {probe_min} and rto_min {rto_min}")
    resend = since(copies[first][1], copies[first][0])
    cocotb.log.info("PSN %d resent %d ns after its first send", first, resend)
    env.model.check(resend < rto_min, f"PSN {first} resent {resend} ns after its first send, "
                    f"not before the retransmit timeout {rto_min}")
    env.model.assert_clean()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rnr_nack_lost_twice(dut):
    """An RNR NACK lost twice is recovered through the NACK query."""
    env = await start_lossy(dut, 1103)
    a_conn, b_conn = 9, peer_of(9)
    await env.connect(a_conn, b_conn, ordered=False)
    await set_params(env, lost_nack_timeout=10000)
    env.target("b").policy = answer_rnr(1)
    lost = []

    def shape(source, packet):
        if source == "b" and is_nack(packet, lay.NK_RNR) and len(lost) < 2:
            lost.append(packet.sent_ns)
            return []
        return None

    env.feed.shape = shape
    env.initiator("a").add(a_conn, lay.OP_PUSH, 300, env.rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    queries = sent_on(env, "a", a_conn, lay.PT_NACK_QUERY)
    rnr = [p for p in sent_on(env, "b", b_conn, lay.PT_NACK) if p.header.nack_kind == lay.NK_RNR]
    cocotb.log.info("RNR NACKs sent %d (lost %d), NACK queries sent %d", len(rnr), len(lost),
                    len(queries))
    env.model.check(len(lost) == 2, f"{len(lost)} RNR NACKs lost, expected 2")
    env.model.check(len(rnr) >= 3, f"{len(rnr)} RNR NACKs sent, expected the first and two "
                    "answers to queries")
    env.model.check(len(queries) >= 2, f"{len(queries)} NACK queries sent")
    check_single_success(env, env.model.transactions, deliveries=2)
    env.model.assert_clean()


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_teardown_armed(dut):
    """Teardown with timers armed and a rate update in flight, then set-up and traffic again."""
    seed = 1104
    env = await start_lossy(dut, seed, Impairments(delay_ns=(100, 1500), drop=0.03))
    rng = random.Random(seed)
    pairs = connection_pairs(8, lambda index: index % 2 == 1)
    await env.connect_many(pairs)
    await set_params(env, rto_min=8000, probe_min=5000)
    for name in env.names:
        env.target(name).latency = (200, 3000)
    a_conn, b_conn, ordered = pairs[0]
    queue_random(env, rng, pairs, 160)
    for _ in range(40):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 1024, rng.getrandbits(48))
        env.initiator("b").add(b_conn, lay.OP_PULL, 1024, rng.getrandbits(48))

    # Tear down just after an ACK on the connection reaches A, so its rate update is in flight
    ack_due = []

    def shape(source, packet):
        if source == "b" and packet.is_ack() and packet.header.src_conn == b_conn:
            delay = rng.uniform(100, 1500)
            ack_due.append(env.loop.cycle + max(1, int(delay / 2.5)))
            return [delay]
        return None

    env.feed.shape = shape
    while not (env.initiator("a").idle() and env.initiator("b").idle()):
        await ClockCycles(dut.clk, 100)
    await ClockCycles(dut.clk, 2000)
    while not ack_due or ack_due[-1] < env.loop.cycle:
        await ClockCycles(dut.clk, 1)
    while env.loop.cycle < ack_due[-1]:
        await ClockCycles(dut.clk, 1)
    open_a = [t for t in env.model.open_transactions() if t.inst == "a" and t.conn == a_conn]
    open_b = [t for t in env.model.open_transactions() if t.inst == "b" and t.conn == b_conn]
    cocotb.log.info("teardown of a:%d and b:%d at cycle %d, ACK taken at cycle %d, %d and %d "
                    "transactions open", a_conn, b_conn, env.loop.cycle, ack_due[-1], len(open_a),
                    len(open_b))
    env.model.check(open_a and open_b, "no transaction open at the teardown")
    env.model.tearing_down("a", a_conn)
    env.model.tearing_down("b", b_conn)
    teardown_ns = env.loop.now_ns()
    first = cocotb.start_soon(env.regs["a"].tear_down(a_conn))
    second = cocotb.start_soon(env.regs["b"].tear_down(b_conn))
    await first
    await second
    for name, conn in (("a", a_conn), ("b", b_conn)):
        result = await wait_state(env, name, conn, (lay.CONN_IDLE,))
        cocotb.log.info("%s:%d IDLE with generation %d", name, conn, result["generation"])
        env.model.tear_down(name, conn)
    env.feed.shape = None
    await env.wait_traffic_done()
    await env.wait_pools_full()
    await env.wait_quiet()
    env.model.final_check()
    for name, conn in (("a", a_conn), ("b", b_conn)):
        cocotb.log.info("%s:%d completions %s", name, conn, status_counts(env, name, conn))

    # Answers after the teardown may be dropped as stale, no others
    for name in env.names:
        late = sum(1 for t in env.model.transactions for a in t.answers
                   if t.target == (name, b_conn if name == "b" else a_conn)
                   and a.now_ns >= teardown_ns) + env.model.stale_answers.get(name, 0)
        stale = (await env.regs[name].counters())[reg.CNT_STALE_ANSWER]
        cocotb.log.info("%s: %d stale answers, %d answers after the teardown", name, stale, late)
        env.model.check(stale <= late, f"{name}: {stale} stale answers, only {late} answers to "
                        "the torn-down connection after the teardown")
    await env.clear_counters()

    # Same connection again, without loss
    env.feed.impairments = Impairments(delay_ns=(100, 1500))
    await env.connect(a_conn, b_conn, ordered)
    queue_random(env, rng, [(a_conn, b_conn, ordered)], 60)
    queue_random(env, rng, pairs, 60)
    await env.finish(clean=False)


# Retransmit limit


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_retransmit_limit(dut):
    """Every packet of one connection from A is lost while the other connections run."""
    seed = 1201
    env = await start_lossy(dut, seed)
    rng = random.Random(seed)
    pairs = connection_pairs(8, lambda index: index % 2 == 1)
    await env.connect_many(pairs)
    await set_params(env, rto_min=3000, probe_min=2000, retx_limit=2)
    env.watchdog_cycles = 100_000
    a_conn, b_conn, _ = pairs[2]
    others = [p for p in pairs if p[0] != a_conn]
    lost = []

    def shape(source, packet):
        if source == "a" and packet.header.src_conn == a_conn:
            lost.append(packet)
            return []
        return None

    env.feed.shape = shape
    env.model.may_give_up("a", a_conn)
    for op in (lay.OP_PUSH, lay.OP_PULL, lay.OP_PUSH, lay.OP_PULL, lay.OP_PUSH):
        env.initiator("a").add(a_conn, op, 700, rng.getrandbits(48))
    queue_random(env, rng, others, 200)
    await env.wait_traffic_done(limit_cycles=3_000_000)

    # Outcomes on the lost connection
    txns = [t for t in env.model.transactions if t.inst == "a" and t.conn == a_conn]
    counts = status_counts(env, "a", a_conn)
    cocotb.log.info("a:%d completions %s, %d packets lost: %s", a_conn, counts, len(lost),
                    {lay.PACKET_NAMES[t]: sum(1 for p in lost if p.ptype == t)
                     for t in {p.ptype for p in lost}})
    for txn in txns:
        cocotb.log.info("%s psn %s: %s", txn.name(), txn.psn,
                        lay.STATUS_NAMES.get(txn.completion.status) if txn.completion else "open")
    start = env.loop.cycle
    while env.loop.cycle - start < 100_000:
        if (await env.regs["a"].read_connection(a_conn))["state"] == lay.CONN_ERROR:
            break
        await ClockCycles(dut.clk, 2000)
    cocotb.log.info("a:%d state %s after %d cycles; last lost packets %s", a_conn,
                    (await env.regs["a"].read_connection(a_conn))["state"], env.loop.cycle - start,
                    [(p.describe(), p.header.t1) for p in lost[-8:]])
    env.model.reclaimed("a", a_conn)
    for txn in txns:
        status = txn.completion.status if txn.completion else None
        env.model.check(status == lay.ST_RETRY_EXHAUSTED, f"{txn.name()}: completed with "
                        f"{lay.STATUS_NAMES.get(status)}, expected RETRY_EXHAUSTED")
    result = await env.regs["a"].read_connection(a_conn)
    env.model.check(result["state"] == lay.CONN_ERROR, f"a:{a_conn} in state {result['state']} "
                    "after a resync reached the limit, expected ERROR")
    resyncs = [p for p in lost if p.ptype == lay.PT_RESYNC]
    env.model.check(resyncs, "no resync sent after the retransmit limit")

    # Error queue: a limit entry and a resync per exhausted packet, then the failed resync
    entries = await env.regs["a"].error_queue()
    mine = [e for e in entries if e[1] == a_conn]
    cocotb.log.info("a error queue for %d: %s", a_conn, [(e[0], e[2], e[3]) for e in mine])
    env.model.check(len(mine) == len(entries), f"error-queue entries of other connections: "
                    f"{[e[:4] for e in entries if e[1] != a_conn]}")
    limit = sorted((e[2], e[3]) for e in mine if e[0] == reg.EQ_RETRY_LIMIT)
    exhausted = sorted((t.psn, t.rsn) for t in txns
                       if t.completion and t.completion.status == lay.ST_RETRY_EXHAUSTED)
    env.model.check(limit == exhausted, f"EQ_RETRY_LIMIT entries {limit}, expected {exhausted}")
    sent = sorted((e[2], e[3]) for e in mine if e[0] == reg.EQ_RESYNC_SENT)
    first_resyncs = sorted({(p.header.psn, p.header.rsn) for p in resyncs})
    env.model.check(sent == first_resyncs, f"EQ_RESYNC_SENT entries {sent}, resyncs sent "
                    f"{first_resyncs}")
    codes = [e[0] for e in mine]
    env.model.check(codes.count(reg.EQ_RESYNC_FAILED) >= 1, f"no EQ_RESYNC_FAILED entry: {codes}")
    env.model.check(codes.count(reg.EQ_RECLAIMED) == 1, f"{codes.count(reg.EQ_RECLAIMED)} "
                    "EQ_RECLAIMED entries, expected 1")
    if reg.EQ_RESYNC_FAILED in codes and reg.EQ_RECLAIMED in codes:
        env.model.check(codes.index(reg.EQ_RESYNC_FAILED) < codes.index(reg.EQ_RECLAIMED),
                        f"EQ_RECLAIMED before EQ_RESYNC_FAILED: {codes}")
    b_entries = await env.regs["b"].error_queue()
    env.model.check(not b_entries, f"B error queue: {[e[:4] for e in b_entries]}")
    await env.wait_quiet()
    for name in env.names:
        await env.check_counters(name, clean=False)
    env.model.final_check()
    await env.wait_pools_full(limit_cycles=30_000)

    # Tear the connection down on both ends and use it again
    await env.regs["a"].tear_down(a_conn)
    await env.regs["b"].tear_down(b_conn)
    for name, conn in (("a", a_conn), ("b", b_conn)):
        await wait_state(env, name, conn, (lay.CONN_IDLE,))
        env.model.tear_down(name, conn)
    env.feed.shape = None
    await env.clear_counters()
    await env.connect(a_conn, b_conn, False)
    queue_random(env, rng, [(a_conn, b_conn, False)], 40)
    await env.finish(clean=False)


# RNR attempts


def duplicate_nacks(env, rng, conns, late_ns=(3000, 9000)):
    """Deliver every RNR NACK from B twice, the second copy late."""
    stats = {"nacks": 0}

    def shape(source, packet):
        if source == "b" and is_nack(packet, lay.NK_RNR) and packet.header.src_conn in conns:
            stats["nacks"] += 1
            delay = rng.uniform(100, 800)
            return [delay, delay + rng.uniform(*late_ns)]
        return None

    env.feed.shape = shape
    return stats


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_rnr_attempt_wrap(dut):
    """A push answered RNR ten times, with duplicated and late NACKs, completes once."""
    seed = 1301
    env = await start_lossy(dut, seed)
    rng = random.Random(seed)
    pairs = [(11, peer_of(11), False), (12, peer_of(12), True)]
    await env.connect_many(pairs)
    env.target("b").policy = answer_rnr(10)
    stats = duplicate_nacks(env, rng, {b for _, b, _ in pairs})
    for a_conn, _, _ in pairs:
        env.initiator("a").add(a_conn, lay.OP_PUSH, 2048, rng.getrandbits(48))
    await env.finish(clean=False, last=False)

    # The RNR answer on attempt 7 ends the push with a resync instead of a wrapped retry
    limit = lay.RNR_RETRY_LIMIT
    for a_conn, _, _ in pairs:
        pushes = sent_on(env, "a", a_conn, lay.PT_PUSH)
        attempts = [p.header.attempt for p in pushes if p.header.retry]
        resyncs = sent_on(env, "a", a_conn, lay.PT_RESYNC)
        cocotb.log.info("a:%d retry attempts on the wire %s, %d resyncs", a_conn, attempts,
                        len(resyncs))
        env.model.check(sorted(set(attempts)) == list(range(1, limit + 1)), f"a:{a_conn}: retry "
                        f"attempts {sorted(set(attempts))}, expected 1 to {limit}")
        env.model.check(resyncs, f"a:{a_conn}: no resync after RNR on attempt {limit}")
    cocotb.log.info("%d RNR NACKs each delivered twice", stats["nacks"])
    for txn in env.model.transactions:
        status = txn.completion.status if txn.completion else None
        env.model.check(status == lay.ST_RETRY_EXHAUSTED, f"{txn.name()}: completed with "
                        f"{lay.STATUS_NAMES.get(status)}, expected RETRY_EXHAUSTED")
        env.model.check(len(txn.deliveries) == limit + 1, f"{txn.name()}: delivered "
                        f"{len(txn.deliveries)} times, expected {limit + 1}")
    env.model.assert_clean()


# Review cases


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rnr_nack_duplicate(dut):
    """A late duplicate of an RNR NACK, arriving after the retry was sent, has no effect."""
    seed = 1401
    env = await start_lossy(dut, seed)
    rng = random.Random(seed)
    pairs = [(13, peer_of(13), False), (14, peer_of(14), True)]
    await env.connect_many(pairs)
    env.target("b").policy = answer_rnr(1)
    env.target("b").latency = (4, 20)
    stats = duplicate_nacks(env, rng, {b for _, b, _ in pairs}, late_ns=(4000, 6000))
    for a_conn, _, _ in pairs:
        for _ in range(3):
            env.initiator("a").add(a_conn, lay.OP_PUSH, 256, rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    for a_conn, _, _ in pairs:
        pushes = sent_on(env, "a", a_conn, lay.PT_PUSH)
        retries = [(p.header.psn, p.header.attempt) for p in pushes if p.header.retry]
        cocotb.log.info("a:%d retries on the wire %s", a_conn, retries)
        env.model.check(all(attempt == 1 for _, attempt in retries), f"a:{a_conn}: a retry past "
                        f"attempt 1 after a duplicated NACK: {retries}")
    cocotb.log.info("%d RNR NACKs each delivered twice", stats["nacks"])
    check_single_success(env, env.model.transactions, deliveries=2)
    env.model.assert_clean()


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_pull_flood_push_progress(dut):
    """Pulls that take every pull credit and wait at the target leave the ITT reserve to pushes."""
    seed = 1402
    env = await start_lossy(dut, seed)
    rng = random.Random(seed)
    pairs = connection_pairs(8, False)
    await env.connect_many(pairs)

    # Keep 64 pull credits, so the flood fits the request windows of two connections
    credits = 64
    await set_params(env, itt_push_reserve=CFG.pool - credits)
    initiator = env.initiator("a")
    initiator.full_credits = initiator.credits = credits
    env.target("b").latency_of = lambda dlv: (15000, 16000) if dlv.op == lay.OP_PULL else (20, 200)
    pull_conns = [a for a, _, _ in pairs[:2]]
    push_conns = [a for a, _, _ in pairs[2:6]]
    for index in range(credits):
        initiator.add(pull_conns[index % 2], lay.OP_PULL, 64, rng.getrandbits(48))
    for index in range(48):
        initiator.add(push_conns[index % 4], lay.OP_PUSH, 128, rng.getrandbits(48))
    for index in range(16):
        initiator.add(pull_conns[index % 2], lay.OP_PULL, 64, rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    pulls = sorted((t for t in env.model.transactions if t.op == lay.OP_PULL),
                   key=lambda t: t.accept_cycle)
    pushes = [t for t in env.model.transactions if t.op == lay.OP_PUSH]
    first_flood = min(t.completion_cycle for t in pulls[:credits])
    pushes_done = max(t.completion_cycle for t in pushes)
    cocotb.log.info("%d pulls, %d pushes, pushes done at cycle %d, first pull of the flood done "
                    "at cycle %d, %d cycles stalled on credit", len(pulls), len(pushes),
                    pushes_done, first_flood, initiator.stalled_on_credit)
    env.model.check(pushes_done < first_flood, "pushes completed only after the pull flood")
    env.model.check(initiator.stalled_on_credit > 0, "the pulls never ran out of credits")
    env.model.assert_clean()


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_slow_ulp_queries(dut):
    """A slow target ULP causes NACK queries and NONE_PENDING, never a retry-exhausted completion."""
    seed = 1403
    env = await start_lossy(dut, seed)
    rng = random.Random(seed)
    pairs = [(15, peer_of(15), False), (16, peer_of(16), True)]
    await env.connect_many(pairs)
    await set_params(env, lost_nack_timeout=8000, rto_min=6000, probe_min=4000)
    env.target("b").latency = (9000, 10000)
    env.target("b").policy = answer_rnr(1)
    env.watchdog_cycles = 100_000
    for push in range(4):
        env.initiator("a").add(pairs[0][0], lay.OP_PUSH, 512, rng.getrandbits(48))
    env.initiator("a").add(pairs[0][0], lay.OP_PULL, 512, rng.getrandbits(48))
    for push in range(2):
        env.initiator("a").add(pairs[1][0], lay.OP_PUSH, 512, rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    for a_conn, b_conn, _ in pairs:
        queries = len(sent_on(env, "a", a_conn, lay.PT_NACK_QUERY))
        none = len(sent_on(env, "b", b_conn, lay.PT_NACK, lay.NK_NONE_PENDING))
        cocotb.log.info("a:%d sent %d NACK queries, b:%d answered NONE_PENDING %d times", a_conn,
                        queries, b_conn, none)
        env.model.check(queries > 0 and none > 0, f"a:{a_conn}: {queries} queries, {none} "
                        "NONE_PENDING answers while the target ULP was slow")
    check_single_success(env, env.model.transactions, deliveries=2)
    env.model.assert_clean()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_lost_final_ack(dut):
    """The lost final ACK of a burst is replaced through the NACK query."""
    seed = 1404
    env = await start_lossy(dut, seed)
    rng = random.Random(seed)
    a_conn, b_conn = 17, peer_of(17)
    await env.connect(a_conn, b_conn, ordered=False)
    await set_params(env, lost_nack_timeout=8000)
    env.target("b").latency = (2000, 2100)
    burst = 12
    dropped = []

    def shape(source, packet):
        if (source == "b" and packet.is_ack() and packet.header.src_conn == b_conn
                and packet.header.ack_base == burst
                and not sent_on(env, "a", a_conn, lay.PT_NACK_QUERY)):
            dropped.append(packet)
            return []
        return None

    env.feed.shape = shape
    for _ in range(burst):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 1024, rng.getrandbits(48))
    await env.finish(clean=False, last=False)
    queries = sent_on(env, "a", a_conn, lay.PT_NACK_QUERY)
    none = sent_on(env, "b", b_conn, lay.PT_NACK, lay.NK_NONE_PENDING)
    resent = len(sent_on(env, "a", a_conn, lay.PT_PUSH)) - burst
    cocotb.log.info("%d final ACKs dropped, %d queries, %d NONE_PENDING, %d pushes resent",
                    len(dropped), len(queries), len(none), resent)
    env.model.check(dropped, "no final ACK was dropped")
    env.model.check(queries and none, "the final ACK was not replaced through a NACK query")
    check_single_success(env, env.model.transactions, deliveries=1)
    env.model.assert_clean()


# Receive bursts on one instance


class Peer:
    """The far end of one connection, played by the test: builds headers and acknowledges."""

    def __init__(self, env, conn, peer_id):
        self.env = env
        self.conn = conn
        self.peer_id = peer_id
        self.data_base = 0
        self.req_base = 0
        self.last_t1 = 0
        self.seen = 0
        self.pull_requests = []
        self.pull_data = []
        self.next_rsn = 0
        self.tx_data_psn = 0

    def header(self, ptype, **fields):
        t1 = self.env.loop.now_ns() % lay.TIME_MOD
        beat = lay.HDR_DATA.pack(ptype=ptype, dst_conn=self.conn, src_conn=self.peer_id,
                                 t1=t1 if ptype in (lay.PT_PUSH, lay.PT_PULL_REQ, lay.PT_PULL_DATA,
                                                    lay.PT_RESYNC) else 0, **fields)
        return make_packet([beat])

    def ack(self, ptype=lay.PT_BACK):
        beat = lay.HDR_ACK.pack(ptype=ptype, dst_conn=self.conn, src_conn=self.peer_id,
                                rcv_base=self.data_base, ack_base=self.data_base,
                                req_base=self.req_base, echo_t1=self.last_t1)
        if ptype == lay.PT_EACK:
            return make_packet([beat, lay.HDR_EACK_EXT.pack(rcv_bitmap=0, ack_bitmap=0)])
        return make_packet([beat])

    def request(self, op, length, handle, psn, itt_idx):
        """A request of the peer, entered in the model as if the peer's initiator took it."""
        model = self.env.model
        connection = model.connection("peer", self.peer_id)
        txn = Transaction("peer", self.peer_id, op, length, handle, self.next_rsn % (1 << 16),
                          self.env.loop.cycle, self.env.loop.now_ns(), rsn=self.next_rsn,
                          target=("u", self.conn), psn=psn, itt_idx=itt_idx)
        connection.initiated[txn.rsn] = txn
        connection.next_rsn = self.next_rsn = self.next_rsn + 1
        model.transactions.append(txn)
        return txn

    def respond(self):
        """Acknowledge in order what the block sent since the last call."""
        sent = self.env.transmitted["u"][self.seen:]
        self.seen += len(sent)
        fresh = False
        for packet in sent:
            h = packet.header
            if packet.is_ack() or packet.ptype in (lay.PT_NACK, lay.PT_NACK_QUERY):
                continue
            self.last_t1 = h.t1
            if packet.ptype == lay.PT_PULL_REQ:
                if h.psn == self.req_base:
                    self.req_base += 1
                    self.pull_requests.append(packet)
                    fresh = True
            elif h.psn == self.data_base:
                self.data_base += 1
                if packet.ptype == lay.PT_PULL_DATA:
                    self.pull_data.append(packet)
                fresh = True
        if fresh:
            self.env.feed.inject(self.ack())

    async def run(self):
        while True:
            await ClockCycles(self.env.dut.clk, 40)
            self.respond()


def busy(env):
    endpoint = env.endpoints["u"]
    open_txns = [t for t in env.model.open_transactions() if t.inst != "peer"]
    return (env.feed.in_flight() or endpoint.packet_source.current or open_txns
            or not endpoint.initiator.idle() or not endpoint.target.idle())


async def drain(env, limit=400_000):
    start = env.loop.cycle
    while busy(env):
        env.model.require(env.loop.cycle - start < limit, "burst never drained: "
                          + "; ".join(env.outstanding()))
        await ClockCycles(env.dut.clk, 100)
    await ClockCycles(env.dut.clk, 2000)
    cocotb.log.info("drained at cycle %d, pool levels %s, %d pull credits returned",
                    env.loop.cycle, await env.regs["u"].levels(),
                    env.model.pull_credits_returned.get("u", 0))


async def burst_of(env, packets, text, counted=None):
    counters_before = await env.regs["u"].counters()
    for packet in packets:
        env.feed.inject(packet)
    start = env.loop.cycle
    while env.feed.in_flight() or env.endpoints["u"].packet_source.current:
        await ClockCycles(env.dut.clk, 10)
    cycles = env.loop.cycle - start

    # Let the receive pipeline finish the headers it has taken before the counters are read
    await ClockCycles(env.dut.clk, 1000)
    counters = await env.regs["u"].counters()
    change = [after - before for after, before in zip(counters, counters_before)]
    cocotb.log.info("%s: %d headers taken in %d cycles, counters moved %s", text, len(packets),
                    cycles, ", ".join(f"{reg.COUNTER_NAMES[i]} {v}" for i, v in enumerate(change)
                                      if v))
    for index in (reg.CNT_RX_DROP_NO_SLOT, reg.CNT_RX_DROP_NO_TTT):
        env.model.check(change[index] == 0, f"{text}: {reg.COUNTER_NAMES[index]} moved by "
                        f"{change[index]}")
    env.model.check(change[reg.CNT_RX_PACKETS] >= len(packets), f"{text}: RX_PACKETS moved by "
                    f"{change[reg.CNT_RX_PACKETS]} for {len(packets)} headers")
    if counted is not None:
        env.model.check(change[counted] == len(packets), f"{text}: {reg.COUNTER_NAMES[counted]} "
                        f"moved by {change[counted]} for {len(packets)} headers")
    return change


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_receive_bursts(dut):
    """256 back-to-back headers of each type to one connection, the ULP taking all at once."""
    env = Environment(dut, CFG, 1501, pair=False)
    await env.start()
    conn, peer_id = 20, 0x155
    await env.connect_peer(conn, peer_id, False)
    env.model.set_up("peer", peer_id, conn, False, "u")
    env.target("u").latency = (1, 4)
    env.watchdog_cycles = 10_000_000
    peer = Peer(env, conn, peer_id)
    cocotb.start_soon(peer.run())
    rng = random.Random(1501)
    count = 256

    # Pushes, resent by the test until each is in the window
    txns = [peer.request(lay.OP_PUSH, 256, rng.getrandbits(48), psn, psn) for psn in range(count)]
    peer.tx_data_psn = count
    for attempt in range(4):
        waiting = [t for t in txns if not t.deliveries]
        if not waiting:
            break
        packets = [peer.header(lay.PT_PUSH, psn=t.psn, rsn=t.rsn, itt_idx=t.itt_idx,
                               length=t.length, handle=t.handle) for t in waiting]
        await burst_of(env, packets, f"pushes, pass {attempt}")
        await drain(env)
    env.model.check(all(len(t.deliveries) == 1 for t in txns), "pushes not delivered exactly once")

    # Pull requests, answered with pull data that the test acknowledges
    pulls = [peer.request(lay.OP_PULL, 512, rng.getrandbits(48), psn, count + psn)
             for psn in range(count)]
    packets = [peer.header(lay.PT_PULL_REQ, psn=t.psn, rsn=t.rsn, itt_idx=t.itt_idx,
                           length=t.length, handle=t.handle, req_window=1) for t in pulls]
    await burst_of(env, packets, "pull requests")
    await drain(env)
    start = env.loop.cycle
    while len(peer.pull_data) < count and env.loop.cycle - start < 100_000:
        await ClockCycles(dut.clk, 500)
    env.model.check(all(len(t.deliveries) == 1 for t in pulls), "pull requests not delivered "
                    "exactly once")
    env.model.check(len(peer.pull_data) == count, f"{len(peer.pull_data)} pull data sent for "
                    f"{count} pulls")

    # Pull data for pulls of the block
    for _ in range(count):
        env.initiator("u").add(conn, lay.OP_PULL, 300, rng.getrandbits(48))
    while len(peer.pull_requests) < count:
        env.model.require(env.loop.cycle < 3_000_000, "pull requests never all sent")
        await ClockCycles(dut.clk, 200)
    packets = []
    for index, request in enumerate(peer.pull_requests):
        txn = env.model.initiator_txn("u", conn, request.header.rsn)
        length = rng.randint(0, txn.length)
        txn.expected = (lay.ST_SUCCESS, 0, length)
        # The test is the target ULP here, so the delivery is recorded on its behalf
        txn.deliveries.append(Delivery(env.loop.cycle, env.loop.now_ns(), 0, 0, 0, txn.psn))
        packets.append(peer.header(lay.PT_PULL_DATA, psn=peer.tx_data_psn + index, rsn=txn.rsn,
                                   itt_idx=request.header.itt_idx, length=length,
                                   handle=rng.getrandbits(48)))
    await burst_of(env, packets, "pull data")
    await drain(env)

    # Resyncs that close fresh PSNs, then NACKs, queries and ACKs
    peer.tx_data_psn += count
    base = peer.tx_data_psn
    packets = [peer.header(lay.PT_RESYNC, psn=base + i, rsn=5000 + i, itt_idx=i, code=lay.PT_PUSH)
               for i in range(count)]
    for packet in packets:
        env.wire.flow("peer", peer_id).ackable.add(packet.header.psn)
    await burst_of(env, packets, "resyncs", reg.CNT_RESYNC_RECEIVED)
    await drain(env)
    await burst_of(env, [peer.header(lay.PT_NACK, nack_kind=lay.NK_NONE_PENDING, psn=peer.data_base)
                         for _ in range(count)], "NACKs", reg.CNT_NACK_RECEIVED)
    await burst_of(env, [peer.header(lay.PT_NACK_QUERY, psn=base + count) for _ in range(count)],
                   "NACK queries")
    await burst_of(env, [peer.ack() for _ in range(count)], "BACKs")
    await burst_of(env, [peer.ack(lay.PT_EACK) for _ in range(count)], "EACKs")
    await drain(env)

    # Close the peer's side in the model, whose completions the test does not see
    for txn in txns + pulls:
        txn.completion = SimpleNamespace(status=lay.ST_SUCCESS)
    cocotb.log.info("peer: data base %d, request base %d, %d pull data, %d pull requests; "
                    "block: %s", peer.data_base, peer.req_base, len(peer.pull_data),
                    len(peer.pull_requests), await env.regs["u"].read_connection(conn))
    levels = await env.wait_pools_full(limit_cycles=30_000)
    cocotb.log.info("pool levels at idle %s", levels)
    env.model.final_check()
    counters = await env.regs["u"].counters()
    env.model.check(counters[reg.CNT_RX_DROP_NO_SLOT] == 0, "RX_DROP_NO_SLOT reads "
                    f"{counters[reg.CNT_RX_DROP_NO_SLOT]}")
    env.model.assert_clean()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_ack_base_jump(dut):
    """ACKs that move the acknowledged base by 1 to 26 PSNs at once complete every push below it."""
    env = Environment(dut, CFG, 1502, pair=False)
    await env.start()
    conn, peer_id = 21, 0x166
    await env.connect_peer(conn, peer_id, False)
    env.model.set_up("peer", peer_id, conn, False, "u")
    env.watchdog_cycles = 10_000_000
    peer = Peer(env, conn, peer_id)
    steps = [1, 4, 8, 9, 16, 26]
    total = sum(steps)
    for _ in range(total):
        env.initiator("u").add(conn, lay.OP_PUSH, 64, env.rng.getrandbits(48))
    while len(sent_on(env, "u", conn, lay.PT_PUSH)) < total:
        env.model.require(env.loop.cycle < 100_000, "pushes never all sent")
        await ClockCycles(dut.clk, 100)
    txns = [env.model.initiator_txn("u", conn, rsn) for rsn in range(total)]
    for txn in txns:
        # The test is the target ULP here, so the delivery and answer are recorded on its behalf
        txn.expected = (lay.ST_SUCCESS, 0, txn.length)
        txn.deliveries.append(Delivery(env.loop.cycle, env.loop.now_ns(), 0, 0, 0, txn.psn))
        env.wire.flow("u", conn).ackable.add(txn.psn)
    pushes = sent_on(env, "u", conn, lay.PT_PUSH)
    acked = 0
    for step in steps:
        acked += step
        peer.data_base = acked
        peer.last_t1 = [p.header.t1 for p in pushes if p.header.psn == acked - 1][-1]
        env.feed.inject(peer.ack())
        await ClockCycles(dut.clk, 1500)
        done = sum(1 for t in txns if t.completion is not None)
        levels = await env.regs["u"].levels()
        cocotb.log.info("ACK moves the base by %d to %d: %d pushes completed, pool levels %s",
                        step, acked, done, levels)
        env.model.check(done == acked, f"base moved by {step} to {acked}: {done} pushes completed")
        env.model.check(levels[0] == CFG.pool - (total - acked), f"base moved by {step} to "
                        f"{acked}: {CFG.pool - levels[0]} descriptors taken, expected {total - acked}")
    await ClockCycles(dut.clk, 1000)
    env.model.final_check()
    env.model.assert_clean()


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_order_wait_slot(dut):
    """Two copies refused for order close together on an ordered connection: each is held by its
    own order-wait NACK and none reaches the retransmit limit."""
    env = await start_lossy(dut, 1209)
    a_conn, b_conn = 9, peer_of(9)
    await env.connect(a_conn, b_conn, ordered=True)
    await set_params(env, rto_min=3000, probe_min=2000, retx_limit=2)
    env.target("b").latency = (4, 8)

    # Block the connection, answering rsn 0 with RNR once and a long retry delay
    def policy(txn, dlv):
        if dlv.rsn == 0 and not any(answer.kind == lay.RSP_RNR for answer in txn.answers):
            return lay.RSP_RNR, 60, 0, 0, 0
        return lay.RSP_SUCCESS, 0, 0, 0, 0

    env.target("b").policy = policy
    plain_deliver = env.feed.deliver
    stored = {}
    copies = {1: 0}

    # Let rsn 3 overtake rsn 1 and 2, and follow every copy of rsn 1 5 ns later by a late
    # duplicate of rsn 2, so both are refused before the order-wait NACK is built
    def shape(source, packet):
        header = packet.header
        if source != "a" or packet.ptype != lay.PT_PUSH or header.src_conn != a_conn:
            return None
        if header.rsn == 2 and 2 not in stored:
            stored[2] = packet
            return [1500.0]
        if header.rsn == 1:
            copies[1] += 1
            delay = 1500.0 if copies[1] == 1 else 200.0
            if 2 in stored:
                plain_deliver(source, stored[2], [delay + 5.0])
            return [delay]
        return [100.0]

    env.feed.shape = shape
    for _ in range(4):
        env.initiator("a").add(a_conn, lay.OP_PUSH, 300, env.rng.getrandbits(48))
    await env.wait_traffic_done(limit_cycles=200_000)
    refused = [p.header.rsn for p in sent_on(env, "b", b_conn, lay.PT_NACK, lay.NK_ORDER_WAIT)]
    cocotb.log.info("copies of rsn 1 sent %d, order-wait NACKs for rsn %s", copies[1], refused)
    for txn in env.model.transactions:
        status = txn.completion.status if txn.completion else None
        cocotb.log.info("%s: %s", txn.name(), lay.STATUS_NAMES.get(status, "open"))
        env.model.check(status == lay.ST_SUCCESS, f"{txn.name()}: completed with "
                        f"{lay.STATUS_NAMES.get(status)}, expected SUCCESS")
    env.model.assert_clean()


# Pytest entries

# Known issues: these fail on the design as it stands
KNOWN_ISSUES = {
    "test_order_wait_slot": "the target keeps one order-wait slot, so a second refusal before the NACK is "
        "built replaces the first, and the first push completes RETRY_EXHAUSTED",
}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


PAIR_TESTS = [
    "test_lossy_random",
    "test_lossy_random_heavy",
    "test_window_edge_loss",
    "test_retransmit_echo_t1",
    "test_tail_loss_probe",
    "test_rnr_nack_lost_twice",
    "test_teardown_armed",
    "test_retransmit_limit",
    "test_rnr_attempt_wrap",
    "test_rnr_nack_duplicate",
    "test_pull_flood_push_progress",
    "test_slow_ulp_queries",
    "test_lost_final_ack",
    "test_order_wait_slot",
]
SINGLE_TESTS = [
    "test_receive_bursts",
    "test_ack_base_jump",
]


@pytest.mark.parametrize("testcase", [known(name) for name in PAIR_TESTS])
def test_lossy_pair(testcase):
    from env.harness import run_harness

    run_harness("test_lossy", "tb_pair", "top_lossy", testcase, 256)


@pytest.mark.parametrize("testcase", [known(name) for name in SINGLE_TESTS])
def test_lossy_single(testcase):
    from env.harness import run_harness

    run_harness("test_lossy", "tb_single", "top_lossy_single", testcase, 256)
