"""Initiator recovery against a scripted peer"""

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
from model import rue_ref  # noqa: E402
from model.transport import Delivery  # noqa: E402

from env.agents import make_packet  # noqa: E402
from env.environment import START_NS, Environment  # noqa: E402
from env.harness import known_issue, run_harness  # noqa: E402
from test_findings import FREE_MARGIN, TxWatch, set_params  # noqa: E402
from test_lossy import Peer  # noqa: E402
from test_review import RxWatch, wait_state, wait_until  # noqa: E402
from test_top import CFG  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CYCLE_NS = 2.5

# Largest value of the 24-bit time parameters and of RETX_LIMIT, from the register table
PARAM_MAX = 0xFFFFFF
RETX_LIMIT_MAX = 15

# Cycles within which an event that the specification ties to an arrival must show
PROMPT_CYCLES = 400

# Lateness the specification allows a resend, probe or NACK query on an otherwise idle block
TIMER_SLACK_NS = 500


# Shared steps


def since(later, earlier):
    """Nanoseconds from one 32-bit time to a later one."""
    return (later - earlier) % lay.TIME_MOD


async def start(dut, seed, start_ns=START_NS):
    env = Environment(dut, CFG, seed, pair=False)
    await env.start(start_ns)

    # The peer goes silent on purpose for tens of microseconds
    env.watchdog_cycles = 1_000_000
    env.tx_watch = TxWatch(env)
    return env, RxWatch(env)


async def connect(env, conn, **congestion):
    """Set up a connection whose far end the test plays."""
    peer_id = 0x100 + conn
    env.model_set_up("u", conn, peer_id, False, "peer")
    env.wire.forget_flow("peer", peer_id)
    env.model.set_up("peer", peer_id, conn, False, "u")
    await env.regs["u"].set_up(conn, peer_id, False, **congestion)
    cocotb.log.info("connection %d set up with peer %#x", conn, peer_id)
    return Peer(env, conn, peer_id)


def sent(env, conn, ptype, psn=None, after=None):
    """Packets the block sent on a connection, as (packet, cycle)."""
    return [(p, cycle) for name, p, cycle in env.tx_watch.sent
            if p.ptype == ptype and p.header.src_conn == conn
            and (psn is None or p.header.psn == psn) and (after is None or cycle > after)]


async def push(env, peer, count, length=256):
    """Request pushes and wait until each first copy has left; returns their (packet, cycle)."""
    before = len(sent(env, peer.conn, lay.PT_PUSH))
    for _ in range(count):
        env.initiator("u").add(peer.conn, lay.OP_PUSH, length, env.rng.getrandbits(48))
    await wait_until(env, lambda: len(sent(env, peer.conn, lay.PT_PUSH)) >= before + count, 20_000,
                     f"{count} pushes on connection {peer.conn}", step=5)
    pushes = sent(env, peer.conn, lay.PT_PUSH)[before:before + count]
    cocotb.log.info("pushes of PSNs %s left at cycles %s", [p.header.psn for p, _ in pushes],
                    [cycle for _, cycle in pushes])
    return pushes


def txn_of(env, peer, packet):
    return env.model.initiator_txn("u", peer.conn, packet.header.rsn)


def delivered(env, peer, packet, retry=0):
    """Record in the model that the peer's ULP took this copy, as the test is that ULP."""
    txn = txn_of(env, peer, packet)
    txn.deliveries.append(Delivery(env.loop.cycle, env.loop.now_ns(), retry, 0, 0,
                                   packet.header.psn))
    return txn


def succeeds(env, peer, packet):
    """Expect success for a push that the peer will acknowledge."""
    txn = txn_of(env, peer, packet)
    txn.expected = (lay.ST_SUCCESS, 0, txn.length)
    return txn


async def wait_completed(env, txns, text, limit_cycles=4000):
    await wait_until(env, lambda: all(t.completion is not None for t in txns), limit_cycles,
                     f"completion of {text}")


def ack(peer, rcv_base, ack_base, echo_t1, rcv_bitmap=0, ack_bitmap=0, receipt=None, req_base=0):
    """A BACK, or an EACK when a bitmap is set, from the peer."""
    retry = {}
    if receipt is not None:
        retry = dict(retry_valid=1, retry_psn=receipt[0], retry_attempt=receipt[1])
    ptype = lay.PT_EACK if rcv_bitmap or ack_bitmap else lay.PT_BACK
    beats = [lay.HDR_ACK.pack(ptype=ptype, dst_conn=peer.conn, src_conn=peer.peer_id,
                              rcv_base=rcv_base % lay.SEQ_MOD, ack_base=ack_base % lay.SEQ_MOD,
                              req_base=req_base, echo_t1=echo_t1, **retry)]
    if ptype == lay.PT_EACK:
        beats.append(lay.HDR_EACK_EXT.pack(rcv_bitmap=rcv_bitmap, ack_bitmap=ack_bitmap))
    return make_packet(beats)


def nack(peer, kind, packet, attempt, delay=0, code=0):
    """An RNR or CIE NACK for a push copy."""
    h = packet.header
    return peer.header(lay.PT_NACK, nack_kind=kind, psn=h.psn, rsn=h.rsn, itt_idx=h.itt_idx,
                       attempt=attempt, delay=delay, code=code)


async def deliver(env, rx, packets, text):
    """Hand packets to the block back to back; returns the receive time and cycle of the last."""
    for packet in packets:
        env.feed.inject(packet)
    last = packets[-1]
    await wait_until(env, lambda: any(p is last for _, p, _, _ in rx.seen), 5000,
                     f"the block taking {text}", step=1)
    rx_ns, cycle = [(r, c) for _, p, r, c in rx.seen if p is last][0]
    cocotb.log.info("%s taken at cycle %d", text, cycle)
    return rx_ns, cycle


async def wait_cycles(env, cycles):
    if cycles > 0:
        await ClockCycles(env.dut.clk, cycles)


async def check_error_queue(env, expected, text):
    entries = [entry[:4] for entry in await env.regs["u"].error_queue()]
    cocotb.log.info("error queue: %s", entries)
    env.model.check(entries == expected, f"{text}: error queue holds (code, conn, psn, rsn) "
                    f"{entries}, expected {expected}")


async def end_checks(env):
    """Counters against the wire and the model's own end check; the pool check follows."""
    await env.wait_quiet()
    await env.check_counters("u", clean=False)
    env.model.final_check()
    env.model.assert_clean()


# Completion-in-error NACK


def check_prompt_completion(env, txn, taken_cycle, status, code, text):
    done = txn.completion
    if done is None:
        env.model.check(False, f"{text}: {txn.name()} not completed {env.loop.cycle - taken_cycle} "
                        f"cycles after the NACK was taken, expected {lay.STATUS_NAMES[status]} "
                        "at once")
        return
    delay = txn.completion_cycle - taken_cycle
    cocotb.log.info("%s: %s completed %s code %d, %d cycles after the NACK was taken", text,
                    txn.name(), lay.STATUS_NAMES[done.status], done.code, delay)
    env.model.check(done.status == status and done.code == code, f"{text}: {txn.name()} completed "
                    f"{lay.STATUS_NAMES[done.status]} code {done.code}, expected "
                    f"{lay.STATUS_NAMES[status]} code {code}")
    env.model.check(delay <= PROMPT_CYCLES, f"{text}: {txn.name()} completed {delay} cycles after "
                    f"the NACK was taken, expected within {PROMPT_CYCLES}")


def check_resync_resends(env, copies, taken_cycle, rto, earliest_t1, text):
    """The resync leaves at once and is resent at its retransmit timeout, doubled each time.

    The first resend is timed from earliest_t1, the send time of the oldest copy of the PSN
    that may still count as in flight, and from the resync itself for the upper bound.
    """
    times = [(p.header.t1, cycle) for p, cycle in copies]
    cocotb.log.info("%s: resync copies (T1, cycle) %s", text, times)
    if not copies:
        env.model.check(False, f"{text}: no resync sent")
        return
    env.model.check(copies[0][1] - taken_cycle <= PROMPT_CYCLES, f"{text}: first resync "
                    f"{copies[0][1] - taken_cycle} cycles after the NACK was taken")
    env.model.check(len(copies) >= 2, f"{text}: resync sent {len(copies)} times while the peer "
                    "was silent, expected resends at its retransmit timeout")
    for index in range(1, len(copies)):
        timeout = rto << (index - 1)
        gap = since(times[index][0], times[index - 1][0])
        low = since(times[index][0], earliest_t1) if index == 1 else gap
        env.model.check(low >= timeout and gap <= timeout + TIMER_SLACK_NS, f"{text}: resync "
                        f"resend {index} {gap} ns after the previous copy, expected a timeout "
                        f"of {timeout} ns")


async def check_only_resync_held(env, text):
    """Only the resync's descriptor is taken once the NACK has ended every copy of the push."""
    level = await env.regs["u"].read_ok(reg.DESC_LEVEL)
    env.model.check(level == CFG.pool - 1, f"{text}: DESC_LEVEL {level} while the resync is in "
                    f"flight, expected {CFG.pool - 1}")


async def close_psn(env, rx, peer, psn, echo_t1, text):
    """Acknowledge a PSN, then check that nothing of it is sent again."""
    _, cycle = await deliver(env, rx, [ack(peer, psn + 1, psn + 1, echo_t1)],
                             f"ACK of PSN {psn}")
    await wait_cycles(env, 2000)
    for ptype in (lay.PT_RESYNC, lay.PT_PUSH):
        late = sent(env, peer.conn, ptype, psn, after=cycle + FREE_MARGIN)
        env.model.check(not late, f"{text}: {lay.PACKET_NAMES[ptype]} of PSN {psn} sent at cycles "
                        f"{[c for _, c in late]} after the peer acknowledged it at cycle {cycle}")


async def check_push_ended(env, rx, peer, push, txn, taken, rto, fallback_t1, text,
                           from_resync=True):
    """Check a push that a NACK ended: its completion, the resends of its resync, no copy of the
    push after the NACK and only the resync holding a descriptor. Then close the PSN and end.

    The resends are timed from the first resync, or from fallback_t1 without one or when
    from_resync is false."""
    conn, psn, rsn = push
    status, code, _ = txn.expected
    check_prompt_completion(env, txn, taken, status, code, text)
    resyncs = sent(env, conn, lay.PT_RESYNC, psn)
    check_resync_resends(env, resyncs, taken, rto,
                         resyncs[0][0].header.t1 if from_resync and resyncs else fallback_t1,
                         text)
    again = sent(env, conn, lay.PT_PUSH, psn, after=taken + FREE_MARGIN)
    env.model.check(not again, f"{text}: push copies (attempt, cycle) "
                    f"{[(p.header.attempt, c) for p, c in again]} sent after the NACK at cycle "
                    f"{taken}")
    await check_only_resync_held(env, text)
    env.model.assert_clean()

    # Close the PSN, then check the error queue and counters
    await close_psn(env, rx, peer, psn, resyncs[-1][0].header.t1, text)
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, psn, rsn)], text)
    await end_checks(env)


async def cie_nack(dut, seed, reported, conn, rto=4000, lost_nack=PARAM_MAX):
    env, rx = await start(dut, seed)
    await set_params(env, rto_min=rto, probe_min=PARAM_MAX, lost_nack_timeout=lost_nack,
                     reorder_window=PARAM_MAX)
    peer = await connect(env, conn)
    ((first, _),) = await push(env, peer, 1, length=11)
    psn = first.header.psn
    txn = delivered(env, peer, first)
    if reported:
        await wait_cycles(env, 40)
        await deliver(env, rx, [ack(peer, psn + 1, psn, first.header.t1)],
                      "BACK reporting the push received, not acknowledged")
    await wait_cycles(env, 100)

    # Answer the push in error and stay silent
    txn.expected = (lay.ST_CIE, 77, 11)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_CIE, first, 0, code=77)],
                             "CIE NACK of attempt 0, code 77")
    watch_ns = 13_500 if reported else 25_000
    await wait_cycles(env, int(watch_ns / CYCLE_NS))
    text = "CIE NACK after a BACK" if reported else "CIE NACK of an unreported push"
    await check_push_ended(env, rx, peer, (conn, psn, first.header.rsn), txn, taken, rto,
                           first.header.t1, text, from_resync=reported)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_after_back(dut):
    """A CIE NACK for a push the peer reported received completes it at once, and the resync
    is resent at its retransmit timeout until the peer acknowledges the PSN."""
    await cie_nack(dut, 6101, reported=True, conn=30)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_after_back_lost_nack(dut):
    """The same with RTO_MIN 3,000 ns and a lost-NACK timeout of 8,000 ns, which runs from the
    BACK: the resync is resent at its own timeout, before the NACK query."""
    await cie_nack(dut, 6106, reported=True, conn=38, rto=3000, lost_nack=8000)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_unreported(dut):
    """The same without the BACK: the push completes at once and is never resent."""
    await cie_nack(dut, 6102, reported=False, conn=31)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_retry_limit(dut):
    """With RETX_LIMIT 1 and the peer silent after a CIE NACK, only the resync reaches the limit:
    the push completes once with CIE, and the error queue shows the resync, its failure and the
    reclaim."""
    env, rx = await start(dut, 6105)
    await set_params(env, rto_min=3000, retx_limit=1, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    conn = 37
    peer = await connect(env, conn)
    ((first, _),) = await push(env, peer, 1, length=11)
    psn, rsn = first.header.psn, first.header.rsn
    txn = delivered(env, peer, first)
    await wait_cycles(env, 100)
    txn.expected = (lay.ST_CIE, 77, 11)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_CIE, first, 0, code=77)],
                             "CIE NACK of attempt 0, code 77")

    # The resync is resent after 3 us and found lost again 6 us later
    text = "CIE NACK with RETX_LIMIT 1"
    await wait_state(env, "u", conn, lay.CONN_ERROR, limit_cycles=int(60_000 / CYCLE_NS))
    env.model.reclaimed("u", conn)
    cocotb.log.info("%s: connection %d in ERROR at cycle %d", text, conn, env.loop.cycle)
    check_prompt_completion(env, txn, taken, lay.ST_CIE, 77, text)
    again = sent(env, conn, lay.PT_PUSH, psn, after=taken + FREE_MARGIN)
    env.model.check(not again, f"{text}: push of PSN {psn} resent at cycles "
                    f"{[c for _, c in again]} after the NACK ended it at cycle {taken}")
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, psn, rsn),
                                  (reg.EQ_RESYNC_FAILED, conn, psn, rsn),
                                  (reg.EQ_RECLAIMED, conn, 0, 0)], text)
    env.model.assert_clean()

    # Tear the connection down
    await env.regs["u"].tear_down(conn)
    await wait_state(env, "u", conn, lay.CONN_IDLE)
    env.model.tear_down("u", conn)
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_on_rnr_retry(dut):
    """A CIE NACK for the RNR retry of a reported push completes it at once, and the resync is
    resent while the peer is silent."""
    env, rx = await start(dut, 6103)
    rto = 3000
    await set_params(env, rto_min=rto, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    conn = 32
    peer = await connect(env, conn)
    ((first, _),) = await push(env, peer, 1, length=11)
    psn = first.header.psn
    txn = delivered(env, peer, first)
    await deliver(env, rx, [ack(peer, psn + 1, psn, first.header.t1)],
                  "BACK reporting the push received, not acknowledged")
    await wait_cycles(env, 100)
    await deliver(env, rx, [nack(peer, lay.NK_RNR, first, 0, delay=1)], "RNR NACK of attempt 0")

    # Answer the retry in error and stay silent
    await wait_until(env, lambda: any(p.header.attempt == 1 for p, _ in
                                      sent(env, conn, lay.PT_PUSH, psn)), 4000, "RNR retry", step=5)
    retry = [p for p, _ in sent(env, conn, lay.PT_PUSH, psn) if p.header.attempt == 1][0]
    delivered(env, peer, retry, retry=1)
    await wait_cycles(env, 100)
    txn.expected = (lay.ST_CIE, 9, 11)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_CIE, retry, 1, code=9)],
                             "CIE NACK of attempt 1, code 9")
    await wait_cycles(env, int(24_000 / CYCLE_NS))
    text = "CIE NACK of an RNR retry"
    await check_push_ended(env, rx, peer, (conn, psn, first.header.rsn), txn, taken, rto, 0,
                           text)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rnr_nack_of_attempt_7(dut):
    """An RNR NACK of attempt 7 completes the push with RETRY_EXHAUSTED at once, and its resync
    is resent at its retransmit timeout until the peer acknowledges the PSN."""
    env, rx = await start(dut, 6107)
    rto = 4000
    await set_params(env, rto_min=rto, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    conn = 39
    peer = await connect(env, conn)
    ((first, _),) = await push(env, peer, 1, length=11)
    psn = first.header.psn
    txn = delivered(env, peer, first)
    await wait_cycles(env, 40)
    await deliver(env, rx, [ack(peer, psn + 1, psn, first.header.t1)],
                  "BACK reporting the push received, not acknowledged")

    # Answer every attempt RNR
    copy = first
    for attempt in range(lay.RNR_RETRY_LIMIT):
        await wait_cycles(env, 100)
        await deliver(env, rx, [nack(peer, lay.NK_RNR, copy, attempt, delay=1)],
                      f"RNR NACK of attempt {attempt}")
        await wait_until(env, lambda: any(p.header.attempt == attempt + 1 for p, _ in
                                          sent(env, conn, lay.PT_PUSH, psn)), 4000,
                         f"retry of attempt {attempt + 1}", step=5)
        copy = [p for p, _ in sent(env, conn, lay.PT_PUSH, psn)
                if p.header.attempt == attempt + 1][0]
        delivered(env, peer, copy, retry=1)
    await wait_cycles(env, 100)
    txn.expected = (lay.ST_RETRY_EXHAUSTED, 0, 11)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_RNR, copy, lay.RNR_RETRY_LIMIT, delay=1)],
                             f"RNR NACK of attempt {lay.RNR_RETRY_LIMIT}")
    await wait_cycles(env, int(13_500 / CYCLE_NS))
    text = "RNR NACK of attempt 7"
    await check_push_ended(env, rx, peer, (conn, psn, first.header.rsn), txn, taken, rto, 0,
                           text)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_behind_open_push(dut):
    """A CIE NACK for the second of two pushes completes it right after the first, which
    completes when the peer acknowledges it, never before."""
    env, rx = await start(dut, 6108)
    await set_params(env, rto_min=PARAM_MAX, probe_min=PARAM_MAX, lost_nack_timeout=PARAM_MAX,
                     reorder_window=PARAM_MAX)
    conn = 44
    peer = await connect(env, conn)
    (first, _), (second, _) = await push(env, peer, 2, length=11)
    psn = first.header.psn
    txns = [delivered(env, peer, first), delivered(env, peer, second)]
    await wait_cycles(env, 40)
    await deliver(env, rx, [ack(peer, psn + 2, psn, second.header.t1)],
                  "BACK reporting both pushes received, none acknowledged")
    await wait_cycles(env, 100)
    txns[1].expected = (lay.ST_CIE, 33, 11)
    await deliver(env, rx, [nack(peer, lay.NK_CIE, second, 0, code=33)],
                  "CIE NACK of the second push, code 33")
    await wait_cycles(env, 2000)
    env.model.check(txns[1].completion is None, "the second push completed before the first")
    resyncs = sent(env, conn, lay.PT_RESYNC, psn + 1)
    env.model.check(resyncs, "no resync for the second push")

    # Acknowledge the first push only
    txns[0].expected = (lay.ST_SUCCESS, 0, 11)
    _, acked = await deliver(env, rx, [ack(peer, psn + 2, psn + 1, second.header.t1)],
                             "ACK of the first push")
    await wait_cycles(env, PROMPT_CYCLES)
    for txn in txns:
        done = txn.completion
        cocotb.log.info("%s: %s at cycle %s", txn.name(),
                        lay.STATUS_NAMES[done.status] if done else "open",
                        txn.completion_cycle)
        env.model.check(done is not None, f"{txn.name()} not completed {PROMPT_CYCLES} cycles "
                        f"after the ACK of the first push at cycle {acked}")
    env.model.assert_clean()

    # Close the second PSN
    await close_psn(env, rx, peer, psn + 1, resyncs[-1][0].header.t1, "second push")
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_teardown_after_cie_nack(dut):
    """A teardown 0 to 3,000 cycles after a CIE NACK was counted leaves the push completed
    with CIE and its code, with and without a BACK before the NACK."""
    env, rx = await start(dut, 6104)
    await set_params(env, rto_min=4000, probe_min=PARAM_MAX, lost_nack_timeout=PARAM_MAX,
                     reorder_window=PARAM_MAX)
    bus = env.regs["u"]
    counter = reg.counter_address(reg.CNT_NACK_RECEIVED)
    for conn, reported, delay, code in ((33, True, 0, 77), (34, False, 0, 78), (35, True, 1000, 79),
                                        (36, False, 3000, 80)):
        text = (f"connection {conn}, {'BACK' if reported else 'no BACK'} before the NACK, "
                f"teardown {delay} cycles after it")
        peer = await connect(env, conn)
        ((first, _),) = await push(env, peer, 1, length=11)
        psn = first.header.psn
        txn = delivered(env, peer, first)
        if reported:
            await deliver(env, rx, [ack(peer, psn + 1, psn, first.header.t1)],
                          "BACK reporting the push received, not acknowledged")
        await wait_cycles(env, 100)

        # Take the NACK as counted, then tear down
        txn.expected = (lay.ST_CIE, code, 11)
        counted = await bus.read_ok(counter)
        env.feed.inject(nack(peer, lay.NK_CIE, first, 0, code=code))
        start_cycle = env.loop.cycle
        while await bus.read_ok(counter) == counted:
            env.model.require(env.loop.cycle - start_cycle < 4000, f"{text}: NACK_RECEIVED never "
                              "counted the NACK")
        taken = env.loop.cycle
        cocotb.log.info("%s: NACK counted at cycle %d", text, taken)
        await wait_cycles(env, delay)
        await bus.tear_down(conn)
        cocotb.log.info("%s: teardown command done at cycle %d", text, env.loop.cycle)
        await wait_state(env, "u", conn, lay.CONN_IDLE)
        env.model.tear_down("u", conn)
        done = txn.completion
        status = lay.STATUS_NAMES[done.status] if done else "open"
        cocotb.log.info("%s: push completed %s code %s", text, status, done.code if done else "-")
        env.model.check(done is not None and (done.status, done.code) == (lay.ST_CIE, code),
                        f"{text}: push completed {status} code {done.code if done else '-'}, "
                        f"expected CIE code {code}")
    await end_checks(env)


# CIE NACK against a queued resend

# Cycles after a NACK is taken in which a push header built before it may still leave
BUILT_HEADER_CYCLES = 8

# Request phase in cycles, 160 ns, so every push meets the 32 ns slots at the same point
PHASE_CYCLES = 64

# Offsets of the NACK before the resend, in cycles
NACK_LEADS = range(49)


async def phased_push(env, peer):
    """One push of 11 bytes, requested on a cycle of fixed phase; returns its copy and cycle."""
    await wait_cycles(env, -env.loop.cycle % PHASE_CYCLES)
    ((first, cycle),) = await push(env, peer, 1, length=11)
    return first, cycle


async def resend_delay(env, rx, conn, rto, timer="retransmit timeout"):
    """Cycles from a push to its resend by the given timer while the peer is silent."""
    peer = await connect(env, conn)
    first, cycle = await phased_push(env, peer)
    psn = first.header.psn
    limit_ns = 2 * rto
    resend, gap = await wait_resend(env, conn, first, limit_ns)
    check_timeout(env, resend, gap, rto, limit_ns, f"calibration push of PSN {psn}", timer)
    env.model.require(resend is not None, f"connection {conn}: no resend to time the NACKs by")
    resend_cycle = sent(env, conn, lay.PT_PUSH, psn)[1][1]
    delay = resend_cycle - cycle
    cocotb.log.info("connection %d: push at cycle %d resent %d cycles later", conn, cycle, delay)

    # Acknowledge it
    delivered(env, peer, first)
    txn = succeeds(env, peer, first)
    await deliver(env, rx, [ack(peer, psn + 1, psn + 1, resend.header.t1)],
                  f"ACK of PSN {psn}")
    await wait_completed(env, [txn], f"calibration push on connection {conn}")
    return delay


async def nack_before_resend(env, rx, conn, lead, delay):
    """Take a CIE NACK lead cycles before the push's resend is due; returns the cycles from the
    NACK to each later copy of the push."""
    text = f"connection {conn}, NACK {lead} cycles before the resend"
    peer = await connect(env, conn)
    first, cycle = await phased_push(env, peer)
    psn, rsn = first.header.psn, first.header.rsn
    txn = delivered(env, peer, first)
    txn.expected = (lay.ST_CIE, 77, 11)

    # Offer the NACK so that it is taken lead cycles before the resend
    cie = nack(peer, lay.NK_CIE, first, 0, code=77)
    env.feed.inject(cie, cycle=cycle + delay - lead)
    await wait_until(env, lambda: any(p is cie for _, p, _, _ in rx.seen), delay + 400,
                     f"{text}: the block taking the NACK", step=1)
    (taken,) = [c for _, p, _, c in rx.seen if p is cie]
    env.model.check(taken == cycle + delay - lead, f"{text}: NACK taken at cycle {taken}, "
                    f"{cycle + delay - taken} cycles before the resend, offered for {lead}")

    # Wait for the completion and the resync
    while env.loop.cycle - taken < PROMPT_CYCLES and not (
            txn.completion is not None and sent(env, conn, lay.PT_RESYNC, psn)):
        await wait_cycles(env, 1)
    await wait_cycles(env, 100)
    check_prompt_completion(env, txn, taken, lay.ST_CIE, 77, text)
    resyncs = sent(env, conn, lay.PT_RESYNC, psn)
    env.model.check(resyncs and resyncs[0][1] > taken, f"{text}: resyncs at cycles "
                    f"{[c for _, c in resyncs]}, expected one within {PROMPT_CYCLES} cycles after "
                    f"the NACK at cycle {taken}")

    # Close the PSN
    echo_t1 = resyncs[-1][0].header.t1 if resyncs else first.header.t1
    _, closed = await deliver(env, rx, [ack(peer, psn + 1, psn + 1, echo_t1)],
                              f"{text}: ACK of PSN {psn}")
    await wait_cycles(env, 300)
    late = sent(env, conn, lay.PT_RESYNC, psn, after=closed + FREE_MARGIN)
    env.model.check(not late, f"{text}: resync sent at cycles {[c for _, c in late]} after the "
                    f"ACK at cycle {closed}")
    copies = [c - taken for _, c in sent(env, conn, lay.PT_PUSH, psn, after=cycle)]
    cocotb.log.info("%s: push copies %s and resyncs %s cycles after the NACK", text, copies,
                    [c - taken for _, c in resyncs])
    late = [offset for offset in copies if offset > BUILT_HEADER_CYCLES]
    env.model.check(not late, f"{text}: push copies {late} cycles after the NACK was taken, "
                    f"expected none after {BUILT_HEADER_CYCLES}")
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, psn, rsn)], text)
    level = await free_descriptors(env)
    env.model.check(level == CFG.pool, f"{text}: DESC_LEVEL {level} after the ACK, expected "
                    f"{CFG.pool}")
    return copies


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_before_resend(dut):
    """A CIE NACK taken 0 to 48 cycles before the retransmit timeout would resend its push
    ends the push at once: no copy leaves after it beyond a header already built, the push
    completes once with CIE and its code, and the resync follows."""
    env, rx = await start(dut, 6109)
    rto = 3000
    await set_params(env, rto_min=rto, probe_min=PARAM_MAX, lost_nack_timeout=PARAM_MAX,
                     reorder_window=PARAM_MAX)

    # Time the resend on two connections
    delays = [await resend_delay(env, rx, conn, rto) for conn in (150, 151)]
    delay = delays[0]
    env.model.require(len(set(delays)) == 1, f"resend delays {delays} cycles differ at one phase, "
                      "so the NACK cannot be timed to the cycle")

    # Take the NACK earlier on each new connection
    copies = {}
    for lead in NACK_LEADS:
        copies[lead] = await nack_before_resend(env, rx, 160 + lead, lead, delay)
    cocotb.log.info("push copies after the NACK, in cycles from it, by lead: %s",
                    {lead: offsets for lead, offsets in copies.items() if offsets})
    await end_checks(env)


# CIE NACK inside the RNR queue

# Cycles from the first push to the RNR NACKs of attempt 0 that start the retries
RETRY_NACK_CYCLES = 120

# Retry delay, in us, that keeps an RNR push waiting well past the resend
RNR_WAIT_US = 3

# Cycles from the CIE NACK to the resend of its push, for first copies and for retries
QUEUE_LEADS = {False: (1, 8, 9, 10, 12, 13, 24, 35, 37, 41, 42, 160),
               True: (8, 9, 13, 35, 42)}


def check_completed_behind(env, txn, ahead, code, text):
    """An ended push completes with CIE right after the push ahead of it."""
    done = txn.completion
    behind = txn.completion_cycle - ahead.completion_cycle
    env.model.check((done.status, done.code) == (lay.ST_CIE, code)
                    and 0 < behind <= PROMPT_CYCLES, f"{text}: {txn.name()} completed "
                    f"{lay.STATUS_NAMES[done.status]} code {done.code}, {behind} cycles after the "
                    f"push ahead of it, expected CIE code {code} within {PROMPT_CYCLES}")


def copies_of(env, conn, psn, attempt, after):
    """Cycles of the copies of a PSN of at most the given attempt sent after a cycle."""
    return [cycle for p, cycle in sent(env, conn, lay.PT_PUSH, psn, after=after)
            if p.header.attempt <= attempt]


def retries_of(env, conn, packets, attempt):
    """The first copy of the given attempt of each packet's PSN, or None until all have left."""
    found = [[p for p, _ in sent(env, conn, lay.PT_PUSH, packet.header.psn)
              if p.header.attempt == attempt] for packet in packets]
    return [copies[0] for copies in found] if all(found) else None


async def queue_copies(env, peer, retried):
    """Three pushes on a cycle of fixed phase, each delivered to the peer. With retried, RNR
    NACKs of attempt 0 follow at a fixed cycle, and the returned copies are the retries."""
    await wait_cycles(env, -env.loop.cycle % PHASE_CYCLES)
    pushes = await push(env, peer, 3, length=11)
    first_cycle = pushes[0][1]
    copies = [packet for packet, _ in pushes]
    for packet in copies:
        delivered(env, peer, packet)
    if not retried:
        return copies, first_cycle

    # Retry all three after 1 us
    for packet in copies:
        env.feed.inject(nack(peer, lay.NK_RNR, packet, 0, delay=1),
                        cycle=first_cycle + RETRY_NACK_CYCLES)
    await wait_until(env, lambda: retries_of(env, peer.conn, copies, 1), 4000,
                     "retries of attempt 1", step=5)
    retries = retries_of(env, peer.conn, copies, 1)
    for packet in retries:
        delivered(env, peer, packet, retry=1)
    return retries, first_cycle


async def acknowledge_all(env, rx, peer, copies, text):
    """Acknowledge every PSN up to the last copy's and wait for the pushes to complete."""
    end = copies[-1].header.psn + 1
    newest = sent(env, peer.conn, lay.PT_PUSH)[-1][0]
    _, cycle = await deliver(env, rx, [ack(peer, end, end, newest.header.t1)],
                             f"{text}: ACK of all")
    await wait_completed(env, [txn_of(env, peer, p) for p in copies], text)
    return cycle


async def middle_resend(env, rx, conn, rto, retried):
    """Cycles from the first of three pushes to the timeout resend of the middle copy."""
    peer = await connect(env, conn)
    copies, first_cycle = await queue_copies(env, peer, retried)
    middle = copies[1]
    before = 2 if retried else 1
    await wait_until(env, lambda: len(sent(env, conn, lay.PT_PUSH, middle.header.psn)) > before,
                     int(4 * rto / CYCLE_NS), f"resend of PSN {middle.header.psn}", step=5)
    resend = sent(env, conn, lay.PT_PUSH, middle.header.psn)[-1][1] - first_cycle
    cocotb.log.info("connection %d: pushes (PSN, attempt, cycles after the first) %s", conn,
                    [(p.header.psn, p.header.attempt, c - first_cycle)
                     for p, c in sent(env, conn, lay.PT_PUSH)])

    # Acknowledge all three
    for packet in copies:
        succeeds(env, peer, packet)
    await acknowledge_all(env, rx, peer, copies, f"calibration on connection {conn}")
    return resend


async def nack_in_queue(env, rx, conn, lead, resend, retried, code):
    """RNR, CIE and RNR NACKs of three pushes on consecutive beats, the CIE NACK taken lead
    cycles before the resend of its copy."""
    attempt = 1 if retried else 0
    text = f"connection {conn}, attempt {attempt}, CIE NACK {lead} cycles before the resend"
    peer = await connect(env, conn)
    copies, first_cycle = await queue_copies(env, peer, retried)
    head, middle, tail = copies
    txns = [txn_of(env, peer, packet) for packet in copies]
    txns[1].expected = (lay.ST_CIE, code, 11)
    nacks = [nack(peer, lay.NK_RNR, head, attempt, delay=RNR_WAIT_US),
             nack(peer, lay.NK_CIE, middle, attempt, code=code),
             nack(peer, lay.NK_RNR, tail, attempt, delay=RNR_WAIT_US)]
    due = first_cycle + resend - lead
    for packet in nacks:
        env.feed.inject(packet, cycle=due - 1)
    await wait_cycles(env, due + 4 - env.loop.cycle)
    taken = [[c for _, p, _, c in rx.seen if p is packet] for packet in nacks]
    env.model.require(all(taken), f"{text}: NACKs not taken by cycle {env.loop.cycle}")
    taken = [cycles[0] for cycles in taken]
    env.model.check(taken == [due - 1, due, due + 1], f"{text}: NACKs taken at cycles {taken}, "
                    f"offered for {due - 1} to {due + 1}")

    # Wait for the retries of the RNR pushes, then check every copy sent since the NACKs
    await wait_until(env, lambda: retries_of(env, conn, (head, tail), attempt + 1),
                     int(RNR_WAIT_US * 1000 / CYCLE_NS) + PROMPT_CYCLES,
                     f"{text}: retries of attempt {attempt + 1}", step=5)
    for packet in retries_of(env, conn, (head, tail), attempt + 1):
        delivered(env, peer, packet, retry=1)
    ended = [c - taken[1] for c in copies_of(env, conn, middle.header.psn, lay.RNR_RETRY_LIMIT,
                                                taken[1] + BUILT_HEADER_CYCLES)]
    env.model.check(not ended, f"{text}: copies of the CIE push sent {ended} cycles after its "
                    f"NACK, expected none after {BUILT_HEADER_CYCLES}")
    for packet, cycle in ((head, taken[0]), (tail, taken[2])):
        stale = [c - cycle for c in copies_of(env, conn, packet.header.psn, attempt,
                                                cycle + BUILT_HEADER_CYCLES)]
        env.model.check(not stale, f"{text}: copies of attempt {attempt} or earlier of PSN "
                        f"{packet.header.psn} sent {stale} cycles after its RNR NACK, expected "
                        f"only its retry after {RNR_WAIT_US} us")
    resyncs = sent(env, conn, lay.PT_RESYNC, middle.header.psn)
    env.model.check(resyncs and 0 < resyncs[0][1] - taken[1] <= PROMPT_CYCLES, f"{text}: resyncs "
                    f"at cycles {[c - taken[1] for _, c in resyncs]} after the CIE NACK, expected "
                    f"one within {PROMPT_CYCLES}")
    env.model.check(txns[1].completion is None, f"{text}: the CIE push completed before the "
                    "RNR push ahead of it")

    # Acknowledge all three, then the CIE push completes right behind the first
    for index in (0, 2):
        succeeds(env, peer, copies[index])
    acked = await acknowledge_all(env, rx, peer, copies, text)
    cocotb.log.info("%s: completions at cycles %s, pushes (PSN, attempt, cycles after the CIE "
                    "NACK) %s, resyncs %s", text, [t.completion_cycle - taken[1] for t in txns],
                    [(p.header.psn, p.header.attempt, c - taken[1])
                     for p, c in sent(env, conn, lay.PT_PUSH, after=due - PROMPT_CYCLES)],
                    [c - taken[1] for _, c in sent(env, conn, lay.PT_RESYNC)])
    check_completed_behind(env, txns[1], txns[0], code, text)
    await wait_cycles(env, 300)
    late = sent(env, conn, lay.PT_RESYNC, middle.header.psn, after=acked + FREE_MARGIN)
    env.model.check(not late, f"{text}: resync sent at cycles {[c for _, c in late]} after the "
                    f"ACK at cycle {acked}")
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, middle.header.psn,
                                   middle.header.rsn)], text)
    level = await free_descriptors(env)
    env.model.check(level == CFG.pool, f"{text}: DESC_LEVEL {level} after the ACK, expected "
                    f"{CFG.pool}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_middle_of_rnr_queue(dut):
    """A CIE NACK taken between two RNR NACKs, shortly before the timeout would resend its push,
    ends the push: no copy leaves after it beyond a header already built, the push completes
    once with CIE right behind the RNR push ahead of it, and both RNR pushes are retried only
    after their delay and complete with success. Run on first copies and on retries."""
    env, rx = await start(dut, 6110)
    rto = 2000
    await set_params(env, rto_min=rto, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    conn = 70
    for retried, leads in QUEUE_LEADS.items():
        # Time the resend of the middle copy on two connections
        resends = [await middle_resend(env, rx, conn + index, rto, retried) for index in (0, 1)]
        env.model.require(len(set(resends)) == 1, f"resends {resends} cycles after the first "
                          "push differ at one phase, so the NACKs cannot be timed to the cycle")
        conn += 2

        # Take the NACKs earlier on each new connection
        for lead in leads:
            await nack_in_queue(env, rx, conn, lead, resends[0], retried, 100 + conn % 100)
            conn += 1
    await end_checks(env)


# Receipt replaced after a CIE NACK

# Retry delay, in us, of the RNR NACK that carries the newer receipt
RECEIPT_WAIT_US = 5

# Kinds of the ended copy, as (attempt of the CIE NACK, newer receipt by ACK)
ENDED_COPIES = ((0, False), (1, False), (1, True))

# Runs as (unreported pushes ahead, other push first, cycles from the CIE NACK to the newer
# receipt or None for right after the resync left)
RECEIPT_RUNS = ([(0, False, gap) for gap in (1, 5, None)] + [(0, True, gap) for gap in (1, None)]
                + [(6, False, gap) for gap in (1, None)])


async def wait_taken(env, rx, packet, limit_cycles, text):
    await wait_until(env, lambda: any(p is packet for _, p, _, _ in rx.seen), limit_cycles,
                     f"the block taking {text}", step=1)
    return [c for _, p, _, c in rx.seen if p is packet][0]


def resent_after(env, conn, cycle):
    """Pushes and resyncs sent after a cycle that repeat an earlier copy, as (type, PSN, cycle)."""
    seen = set()
    repeats = []
    for packet, sent_cycle in sorted(sent(env, conn, lay.PT_PUSH) + sent(env, conn, lay.PT_RESYNC),
                                     key=lambda item: item[1]):
        key = (packet.ptype, packet.header.psn, packet.header.attempt)
        if key in seen and sent_cycle > cycle:
            repeats.append((lay.PACKET_NAMES[packet.ptype], packet.header.psn, sent_cycle))
        seen.add(key)
    return repeats


async def receipt_replaced(env, rx, conn, rto, run, attempt, by_ack, code):
    """A CIE NACK ends one of two pushes behind unreported ones, a newer receipt for the other
    push's retry follows, and the retransmit timer fires while the peer is silent."""
    ahead, other_first, gap = run
    when = "after the resync" if gap is None else f"{gap} cycles after the NACK"
    text = (f"connection {conn}, {ahead} pushes ahead, {'other' if other_first else 'ended'} "
            f"push first, CIE NACK of attempt {attempt}, receipt by "
            f"{'ACK' if by_ack else 'RNR NACK'} {when}")
    peer = await connect(env, conn)
    pushes = [packet for packet, _ in await push(env, peer, ahead + 2, length=11)]
    kept, pair = pushes[:ahead], pushes[ahead:]
    ended, other = reversed(pair) if other_first else pair
    psn, rsn = ended.header.psn, ended.header.rsn
    for packet in pair:
        delivered(env, peer, packet)

    # Retry the other push, and the ended one too when its retry is to be answered
    answered = (ended, other) if attempt else (other,)
    await deliver(env, rx, [nack(peer, lay.NK_RNR, packet, 0, delay=1) for packet in answered],
                  "RNR NACKs of attempt 0")
    await wait_until(env, lambda: retries_of(env, conn, answered, 1), 4000,
                     "retries of attempt 1", step=5)
    retries = retries_of(env, conn, answered, 1)
    for packet in retries:
        delivered(env, peer, packet, retry=1)
    copy, other_retry = (retries[0] if attempt else ended), retries[-1]
    await wait_cycles(env, 40)

    # End the push, then carry a receipt for the other retry
    txn = txn_of(env, peer, ended)
    txn.expected = (lay.ST_CIE, code, 11)
    cie = nack(peer, lay.NK_CIE, copy, attempt, code=code)
    retry_receipt = (other.header.psn, 1)
    if not by_ack:
        receipt = nack(peer, lay.NK_RNR, other_retry, 1, delay=RECEIPT_WAIT_US)
    elif ahead:
        base = kept[0].header.psn
        receipt = ack(peer, base, base, other_retry.header.t1, rcv_bitmap=3 << ahead,
                      receipt=retry_receipt)
    else:
        base = pair[0].header.psn
        receipt = ack(peer, base + 2, base, other_retry.header.t1, receipt=retry_receipt)
    due = env.loop.cycle + 2
    env.feed.inject(cie, cycle=due)
    if gap is not None:
        env.feed.inject(receipt, cycle=due + gap)
    taken = await wait_taken(env, rx, cie, 400, "the CIE NACK")
    if gap is None:
        while not sent(env, conn, lay.PT_RESYNC, psn) and env.loop.cycle - taken < PROMPT_CYCLES:
            await wait_cycles(env, 1)
        env.feed.inject(receipt)
    received = await wait_taken(env, rx, receipt, 400, "the receipt")
    await wait_cycles(env, taken + PROMPT_CYCLES - env.loop.cycle)
    resyncs = sent(env, conn, lay.PT_RESYNC, psn)
    cocotb.log.info("%s: CIE NACK taken at cycle %d, receipt at %d, resyncs at %s", text, taken,
                    received, [c for _, c in resyncs])
    env.model.check(resyncs and resyncs[0][1] - taken <= PROMPT_CYCLES, f"{text}: resyncs at "
                    f"cycles {[c - taken for _, c in resyncs]} after the CIE NACK, expected one "
                    f"within {PROMPT_CYCLES}")
    earlier = pushes[:pushes.index(ended)]
    if not earlier:
        check_prompt_completion(env, txn, taken, lay.ST_CIE, code, text)

    # Wait two retransmit timeouts past the ended copy
    copy_cycle = [c for p, c in sent(env, conn, lay.PT_PUSH, psn) if p is copy][0]
    await wait_cycles(env, copy_cycle + int(2 * rto / CYCLE_NS) - env.loop.cycle)
    resends = resent_after(env, conn, received)
    cocotb.log.info("%s: resends after the receipt (type, PSN, cycle) %s", text, resends)
    env.model.check(resends, f"{text}: nothing resent between the receipt at cycle {received} "
                    f"and cycle {env.loop.cycle}, expected the retransmit timer to fire")
    level = await free_descriptors(env)
    env.model.check(level == CFG.pool - ahead - 1, f"{text}: DESC_LEVEL {level} after the "
                    f"timer fired, expected {CFG.pool - ahead - 1} with {ahead} pushes and the "
                    "resync in flight")

    # Acknowledge every push, after the other push's next retry when it has one
    if not by_ack:
        await wait_until(env, lambda: retries_of(env, conn, (other,), 2),
                         int(RECEIPT_WAIT_US * 1000 / CYCLE_NS) + PROMPT_CYCLES,
                         f"{text}: retry of attempt 2", step=5)
        delivered(env, peer, retries_of(env, conn, (other,), 2)[0], retry=1)
    for packet in kept:
        delivered(env, peer, packet)
    for packet in kept + [other]:
        succeeds(env, peer, packet)
    acked = await acknowledge_all(env, rx, peer, pushes, text)
    if earlier:
        check_completed_behind(env, txn, txn_of(env, peer, earlier[-1]), code, text)
    await wait_cycles(env, 300)
    again = [(p.header.attempt, c - taken) for p, c in
             sent(env, conn, lay.PT_PUSH, psn, after=taken + BUILT_HEADER_CYCLES)]
    cocotb.log.info("%s: pushes (PSN, attempt, cycles after the CIE NACK) %s, resyncs %s", text,
                    [(p.header.psn, p.header.attempt, c - taken)
                     for p, c in sent(env, conn, lay.PT_PUSH)],
                    [c - taken for _, c in sent(env, conn, lay.PT_RESYNC)])
    env.model.check(not again, f"{text}: copies (attempt, cycles) {again} of the ended push "
                    f"after its CIE NACK, expected none after {BUILT_HEADER_CYCLES}")
    late = sent(env, conn, lay.PT_RESYNC, psn, after=acked + FREE_MARGIN)
    env.model.check(not late, f"{text}: resync sent at cycles {[c for _, c in late]} after the "
                    f"ACK at cycle {acked}")
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, psn, rsn)], text)
    level = await free_descriptors(env)
    env.model.check(level == CFG.pool, f"{text}: DESC_LEVEL {level} after the ACK, expected "
                    f"{CFG.pool}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_receipt_replaced(dut):
    """A CIE NACK ends a push whose copy is unacknowledged, and a newer receipt for another
    push's retry, by RNR NACK or by ACK, follows it on the next beats or after the resync: the
    ended copy is never resent, each push completes once and the descriptors come back."""
    env, rx = await start(dut, 6111)
    rto = 2000
    await set_params(env, rto_min=rto, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    conn = 100
    for run in RECEIPT_RUNS:
        for attempt, by_ack in ENDED_COPIES:
            await receipt_replaced(env, rx, conn, rto, run, attempt, by_ack, 100 + conn % 100)
            conn += 1
    await end_checks(env)


# Retransmit timer


def resends(env, conn, pushes):
    """Later copies of the given pushes, as (packet, cycle) in send order."""
    psns = {p.header.psn for p, _ in pushes}
    last = pushes[-1][1]
    return [(p, cycle) for p, cycle in sent(env, conn, lay.PT_PUSH, after=last)
            if p.header.psn in psns]


async def probe_round(env, rx, peer, probe, text):
    """Two pushes that the peer never answers are probed, newest first, every probe time."""
    pushes = await push(env, peer, 2)
    newest = pushes[-1][0]
    watch_ns = 2 * (probe + TIMER_SLACK_NS) + 500
    await wait_cycles(env, int(watch_ns / CYCLE_NS))
    copies = resends(env, peer.conn, pushes)
    cocotb.log.info("%s: resends (PSN, T1 after the newest push) %s", text,
                    [(p.header.psn, since(p.header.t1, newest.header.t1)) for p, _ in copies])
    env.model.check(len(copies) >= 2, f"{text}: {len(copies)} resends in {watch_ns} ns, "
                    f"expected a probe every {probe} ns")
    previous = newest.header.t1
    for index, (copy, _) in enumerate(copies[:2]):
        gap = since(copy.header.t1, previous)
        env.model.check(copy.header.psn == newest.header.psn, f"{text}: resend {index} is PSN "
                        f"{copy.header.psn}, expected a probe of the newest, {newest.header.psn}")
        env.model.check(probe <= gap <= probe + TIMER_SLACK_NS, f"{text}: resend {index} "
                        f"{gap} ns after the previous copy, expected a probe after {probe} ns")
        previous = copy.header.t1

    # Acknowledge both
    for packet, _ in pushes:
        delivered(env, peer, packet)
        succeeds(env, peer, packet)
    end = pushes[-1][0].header.psn + 1
    last_t1 = copies[-1][0].header.t1 if copies else newest.header.t1
    await deliver(env, rx, [ack(peer, end, end, last_t1)], f"{text}: ACK of both pushes")
    await wait_completed(env, [txn_of(env, peer, p) for p, _ in pushes], text)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_probe_after_send(dut):
    """Two unanswered pushes are probed every PROBE_MIN, after an RTT sample and without one."""
    env, rx = await start(dut, 6201)
    probe = 3000
    await set_params(env, probe_min=probe, rto_min=60_000, lost_nack_timeout=PARAM_MAX)

    # Take an RTT sample of about 150 ns from a completed push
    peer = await connect(env, 40)
    ((first, _),) = await push(env, peer, 1)
    delivered(env, peer, first)
    txn = succeeds(env, peer, first)
    await wait_cycles(env, 60)
    psn = first.header.psn
    await deliver(env, rx, [ack(peer, psn + 1, psn + 1, first.header.t1)], "ACK of the first push")
    await wait_completed(env, [txn], "the first push")
    await probe_round(env, rx, peer, probe, "after an RTT sample")

    # Probe a connection that has no RTT sample, with the retransmit timeout at its maximum
    probe = 6000
    await set_params(env, probe_min=probe, rto_min=PARAM_MAX)
    peer = await connect(env, 41)
    await probe_round(env, rx, peer, probe, "without an RTT sample")
    env.model.assert_clean()
    await end_checks(env)


async def wait_resend(env, conn, packet, limit_ns):
    """Wait for the next copy of a push; returns it with the gap between the two T1s."""
    psn = packet.header.psn
    start_cycle = env.loop.cycle
    while (len(sent(env, conn, lay.PT_PUSH, psn)) < 2
           and env.loop.cycle - start_cycle < limit_ns / CYCLE_NS):
        await wait_cycles(env, 10)
    copies = sent(env, conn, lay.PT_PUSH, psn)
    if len(copies) < 2:
        return None, None
    return copies[1][0], since(copies[1][0].header.t1, packet.header.t1)


def check_timeout(env, resend, gap, rto, limit_ns, text, timer="retransmit timeout"):
    if resend is None:
        env.model.check(False, f"{text}: not resent within {limit_ns} ns, expected at the "
                        f"{timer} of {rto} ns")
        return
    cocotb.log.info("%s: resent %d ns after it left", text, gap)
    env.model.check(rto <= gap <= rto + TIMER_SLACK_NS, f"{text}: resent {gap} ns after it left, "
                    f"expected at the {timer} of {rto} ns")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_timeout_behind_reorder_window(dut):
    """A push whose successor is reported received is resent at RTO_MIN, not after the reorder
    window."""
    env, rx = await start(dut, 6202)
    rto = 2500
    await set_params(env, rto_min=rto, reorder_window=5 * rto, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX)
    peer = await connect(env, 42)
    (first, _), (second, _) = await push(env, peer, 2)
    psn = first.header.psn
    delivered(env, peer, second)
    await wait_cycles(env, 40)
    await deliver(env, rx, [ack(peer, psn, psn, second.header.t1, rcv_bitmap=1 << 1)],
                  "EACK reporting the second push received")
    limit_ns = 20_000
    resend, gap = await wait_resend(env, peer.conn, first, limit_ns)
    check_timeout(env, resend, gap, rto, limit_ns, f"PSN {psn} behind a reported PSN")

    # Acknowledge both
    delivered(env, peer, first)
    txns = [succeeds(env, peer, first), succeeds(env, peer, second)]
    await deliver(env, rx, [ack(peer, psn + 2, psn + 2, second.header.t1)], "ACK of both pushes")
    await wait_completed(env, txns, "both pushes")
    env.model.assert_clean()
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_timeout_behind_lost_nack_time(dut):
    """A push sent while the peer's acknowledged base trails is resent at its retransmit
    timeout, not at the lost-NACK time, and the NACK query still leaves at the lost-NACK time."""
    env, rx = await start(dut, 6203)
    rto = 4000
    lost_nack = 5 * rto
    await set_params(env, rto_min=rto, lost_nack_timeout=lost_nack, reorder_window=PARAM_MAX,
                     probe_min=PARAM_MAX)
    peer = await connect(env, 43)
    ((first, _),) = await push(env, peer, 1)
    psn = first.header.psn
    delivered(env, peer, first)
    await wait_cycles(env, 60)
    trailing_ns, _ = await deliver(env, rx, [ack(peer, psn + 1, psn, first.header.t1)],
                                   "BACK reporting the first push received, not acknowledged")
    await wait_cycles(env, 300)
    ((second, _),) = await push(env, peer, 1)
    limit_ns = 30_000
    resend, gap = await wait_resend(env, peer.conn, second, limit_ns)
    check_timeout(env, resend, gap, rto, limit_ns, f"PSN {second.header.psn} behind a trailing "
                  "acknowledged base")

    # Wait for the NACK query, which the resends at 4 and 12 us must not hold back
    await wait_cycles(env, int((trailing_ns + lost_nack + TIMER_SLACK_NS - env.loop.now_ns())
                               / CYCLE_NS) + 1)
    queries = sent(env, peer.conn, lay.PT_NACK_QUERY)
    if queries:
        query = queries[0][0]
        after = query.sent_ns - trailing_ns
        cocotb.log.info("NACK query for PSN %d %d ns after the acknowledged base began to trail",
                        query.header.psn, after)
        env.model.check(lost_nack <= after <= lost_nack + TIMER_SLACK_NS, f"NACK query {after} ns "
                        f"after the acknowledged base began to trail, expected {lost_nack} ns")
        env.model.check(query.header.psn == psn, f"NACK query for PSN {query.header.psn}, "
                        f"expected the acknowledged base {psn}")
    else:
        env.model.check(False, f"no NACK query {lost_nack + TIMER_SLACK_NS} ns after the "
                        "acknowledged base began to trail")

    # Acknowledge both
    delivered(env, peer, second)
    txns = [succeeds(env, peer, first), succeeds(env, peer, second)]
    await deliver(env, rx, [ack(peer, psn + 2, psn + 2, second.header.t1)], "ACK of both pushes")
    await wait_completed(env, txns, "both pushes")
    env.model.assert_clean()
    await end_checks(env)


# Descriptor frees


async def free_descriptors(env):
    return await env.regs["u"].read_ok(reg.DESC_LEVEL)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_eack_frees_behind_head(dut):
    """Pushes reported received behind an unreported first push, or behind an unreported pull
    request, give their descriptors back."""
    env, rx = await start(dut, 6301)
    await set_params(env, rto_min=PARAM_MAX, probe_min=PARAM_MAX, lost_nack_timeout=PARAM_MAX,
                     reorder_window=PARAM_MAX)
    pool = CFG.pool
    for count, conn in ((2, 50), (4, 51), (7, 52)):
        text = f"{count} pushes, all but the first reported received"
        peer = await connect(env, conn)
        pushes = await push(env, peer, count)
        head = pushes[0][0]
        psn = head.header.psn
        for packet, _ in pushes[1:]:
            delivered(env, peer, packet)
        bitmap = sum(1 << index for index in range(1, count))
        await deliver(env, rx, [ack(peer, psn, psn, pushes[-1][0].header.t1, rcv_bitmap=bitmap)],
                      f"EACK with rcv_base {psn} and bits 1 to {count - 1}")
        await wait_cycles(env, 2000)
        level = await free_descriptors(env)
        cocotb.log.info("%s: DESC_LEVEL %d of %d", text, level, pool)
        env.model.check(level == pool - 1, f"{text}: DESC_LEVEL {level} 2,000 cycles after the "
                        f"EACK, expected {pool - 1} with only the first push unreported")

        # Acknowledge every push
        delivered(env, peer, head)
        txns = [succeeds(env, peer, packet) for packet, _ in pushes]
        end = psn + count
        await deliver(env, rx, [ack(peer, end, end, pushes[-1][0].header.t1)],
                      f"ACK of all {count} pushes")
        await wait_completed(env, txns, text)
        await env.wait_pools_full(limit_cycles=10_000)

    # Send a pull request, then ten pushes, and report only the pushes received
    text = "10 pushes reported received behind an unreported pull request"
    conn = 53
    peer = await connect(env, conn)
    env.initiator("u").add(conn, lay.OP_PULL, 512, env.rng.getrandbits(48))
    pushes = await push(env, peer, 10)
    requests = sent(env, conn, lay.PT_PULL_REQ)
    env.model.require(requests, f"{text}: the pull request was not sent")
    request, request_cycle = requests[0]
    env.model.check(request_cycle < pushes[0][1], f"{text}: the pull request left at cycle "
                    f"{request_cycle}, after the first push at cycle {pushes[0][1]}")
    for packet, _ in pushes:
        delivered(env, peer, packet)
    psn = pushes[0][0].header.psn
    end = psn + 10
    await deliver(env, rx, [ack(peer, end, psn, pushes[-1][0].header.t1)],
                  f"BACK with rcv_base {end}, ack_base {psn} and req_base 0")
    await wait_cycles(env, 2000)
    level = await free_descriptors(env)
    cocotb.log.info("%s: DESC_LEVEL %d of %d", text, level, pool)
    env.model.check(level == pool - 1, f"{text}: DESC_LEVEL {level} 2,000 cycles after the BACK, "
                    f"expected {pool - 1} with only the pull request unreported")

    # Acknowledge the pushes and the pull request, then answer the pull, which is RSN 0
    txns = [succeeds(env, peer, packet) for packet, _ in pushes]
    await deliver(env, rx, [ack(peer, end, end, pushes[-1][0].header.t1, req_base=1)],
                  "ACK of the pushes and the pull request")
    pull = txn_of(env, peer, request)
    length = 300
    pull.deliveries.append(Delivery(env.loop.cycle, env.loop.now_ns(), 0, 0, 0, request.header.psn))
    pull.expected = (lay.ST_SUCCESS, 0, length)
    await deliver(env, rx, [peer.header(lay.PT_PULL_DATA, psn=0, rsn=pull.rsn,
                                        itt_idx=request.header.itt_idx, length=length,
                                        handle=env.rng.getrandbits(48))], "pull data")
    await wait_completed(env, [pull] + txns, "the pull and the pushes")
    env.model.assert_clean()
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_two_retry_receipts(dut):
    """Retry receipts for two PSNs in consecutive ACKs free both retries, and neither is sent
    again."""
    env, rx = await start(dut, 6302)
    await set_params(env, rto_min=3000, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX)
    pool = CFG.pool
    conn = 54
    peer = await connect(env, conn)
    (first_a, _), (first_b, _) = await push(env, peer, 2)
    psn_a, psn_b = first_a.header.psn, first_b.header.psn
    for packet in (first_a, first_b):
        delivered(env, peer, packet)
    _, reported = await deliver(env, rx, [
        ack(peer, psn_b + 1, psn_a, first_b.header.t1),
        nack(peer, lay.NK_RNR, first_a, 0, delay=1),
        nack(peer, lay.NK_RNR, first_b, 0, delay=1)],
        "BACK reporting both received, then RNR NACKs of attempt 0 for both")

    def retry_of(psn, attempt):
        copies = [p for p, _ in sent(env, conn, lay.PT_PUSH, psn) if p.header.attempt == attempt]
        return copies[0] if copies else None

    await wait_until(env, lambda: retry_of(psn_a, 1) and retry_of(psn_b, 1), 4000,
                     "retries of attempt 1", step=5)
    retry_a, retry_b = retry_of(psn_a, 1), retry_of(psn_b, 1)
    for packet in (retry_a, retry_b):
        delivered(env, peer, packet, retry=1)
    await wait_cycles(env, 40)
    _, receipts = await deliver(env, rx, [
        ack(peer, psn_b + 1, psn_a, retry_a.header.t1, receipt=(psn_a, 1)),
        ack(peer, psn_b + 1, psn_a, retry_b.header.t1, receipt=(psn_b, 1))],
        f"ACKs with the retry receipts of PSN {psn_a} and then PSN {psn_b}, attempt 1")
    await wait_cycles(env, 1000)
    level = await free_descriptors(env)
    cocotb.log.info("DESC_LEVEL %d of %d after both receipts", level, pool)
    env.model.check(level == pool, f"DESC_LEVEL {level} 1,000 cycles after both receipts, "
                    f"expected {pool}")

    # Answer the first retry RNR again and stay silent
    await deliver(env, rx, [nack(peer, lay.NK_RNR, retry_a, 1, delay=1)], "RNR NACK of attempt 1")
    await wait_until(env, lambda: retry_of(psn_a, 2), 4000, "retry of attempt 2", step=5)
    retry_a2 = retry_of(psn_a, 2)
    delivered(env, peer, retry_a2, retry=1)
    await wait_cycles(env, int(18_000 / CYCLE_NS))
    for psn, text, after in ((psn_a, "a", receipts), (psn_b, "b", receipts)):
        again = [(p.header.attempt, cycle) for p, cycle in
                 sent(env, conn, lay.PT_PUSH, psn, after=after + FREE_MARGIN)
                 if p.header.attempt <= 1]
        env.model.check(not again, f"push {text} (PSN {psn}): copies (attempt, cycle) {again} "
                        f"sent after its receipt was taken at cycle {after}")
    cocotb.log.info("pushes sent (PSN, attempt, cycle): %s", [
        (p.header.psn, p.header.attempt, cycle) for p, cycle in sent(env, conn, lay.PT_PUSH)])
    env.model.assert_clean()

    # Acknowledge both
    txns = [succeeds(env, peer, first_a), succeeds(env, peer, first_b)]
    await deliver(env, rx, [ack(peer, psn_b + 1, psn_b + 1, retry_a2.header.t1)],
                  "ACK of both pushes")
    await wait_completed(env, txns, "both pushes")
    await end_checks(env)


# Rate event of an RNR NACK

HALF_PACKET = 1 << 15
TARGET_MAX = 0x3FFF
RATE = rue_ref.Params(additive_increase=0, max_decrease=16_384, fabric_gain=2000,
                      endpoint_gain=2000, once_per_rtt=0)

# Tolerance on a measured pacing interval: one LSB of the engine and one of the T1 field
PACE_TOLERANCE_NS = 2


def interval_bounds(earlier, later):
    """Bounds on the pacing interval between two consecutive paced pushes.

    The next pacing time is one interval after the earlier push went on the transmit stream,
    and a paced push carries its pacing time as T1. Timing from the earlier push's departure
    gives the interval, and timing from its T1 can only give more.
    """
    low = since(later[0].header.t1, earlier[0].sent_ns % lay.TIME_MOD)
    high = since(later[0].header.t1, earlier[0].header.t1)
    return low, high


def check_interval(env, bounds, reference, text):
    low, high = bounds
    env.model.check(low - PACE_TOLERANCE_NS <= reference <= high + PACE_TOLERANCE_NS,
                    f"{text}: pacing interval between {low} and {high} ns, reference "
                    f"{reference} ns")


async def rate_connection(env, conn):
    """Set the rate parameters of the rate cases and set up a connection of half a packet."""
    await set_params(env, rto_min=PARAM_MAX, probe_min=PARAM_MAX, lost_nack_timeout=PARAM_MAX,
                     reorder_window=PARAM_MAX)
    bus = env.regs["u"]
    await bus.write_ok(reg.RUE_INCREASE, RATE.max_decrease << 16 | RATE.additive_increase)
    await bus.write_ok(reg.RUE_GAIN, RATE.endpoint_gain << 16 | RATE.fabric_gain)
    await bus.write_ok(reg.RUE_FLAGS, RATE.once_per_rtt)
    peer = await connect(env, conn, cwnd=HALF_PACKET, fabric=TARGET_MAX, endpoint=TARGET_MAX)
    return bus, peer


async def tear_down_when_idle(env, bus, conn):
    """Tear the connection down once the initiator has nothing open, then run the end checks."""
    while not env.initiator("u").idle():
        await wait_cycles(env, 10)
    env.model.tearing_down("u", conn)
    await bus.tear_down(conn)
    await wait_state(env, "u", conn, lay.CONN_IDLE)
    env.model.tear_down("u", conn)
    await end_checks(env)


async def nack_rate(dut, seed, start_ns):
    env, rx = await start(dut, seed, start_ns)
    conn = 60
    bus, peer = await rate_connection(env, conn)
    cocotb.log.info("NIC time %#x, bit 31 %s", env.loop.now_ns() % lay.TIME_MOD,
                    "set" if env.loop.now_ns() >> 31 & 1 else "clear")

    # Acknowledge the first push 400 cycles after it left
    total = 10
    for _ in range(total):
        env.initiator("u").add(conn, lay.OP_PUSH, 256, env.rng.getrandbits(48))
    await wait_until(env, lambda: sent(env, conn, lay.PT_PUSH), 4000, "first push", step=1)
    first, first_cycle = sent(env, conn, lay.PT_PUSH)[0]
    await wait_cycles(env, first_cycle + 400 - env.loop.cycle)
    delivered(env, peer, first)
    succeeds(env, peer, first)
    ack_ns, _ = await deliver(env, rx, [ack(peer, 1, 1, first.header.t1)], "ACK of the first push")
    state = rue_ref.State(HALF_PACKET, HALF_PACKET, 0, 0, TARGET_MAX, TARGET_MAX)
    ack_event = dict(t1=first.header.t1, rx_time=ack_ns % lay.TIME_MOD, residence=0)
    paced = rue_ref.update(RATE, rue_ref.Event(kind=rue_ref.ACK, acked=1, state=state, **ack_event))
    cocotb.log.info("ACK sample %d ns, expected pacing interval %d ns",
                    since(ack_event["rx_time"], first.header.t1), paced.pace)
    env.model.require(paced.paced, f"the reference does not pace the connection: {paced}")

    # Two paced pushes, then the NACK between two departures
    await wait_until(env, lambda: len(sent(env, conn, lay.PT_PUSH)) >= 3, 4000, "two paced pushes",
                     step=1)
    pushes = sent(env, conn, lay.PT_PUSH)
    before = interval_bounds(pushes[1], pushes[2])
    cocotb.log.info("paced interval before the NACK %s ns, reference %d ns", before, paced.pace)
    await wait_cycles(env, pushes[2][1] + 320 - env.loop.cycle)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_RNR, pushes[1][0], 0, delay=50)],
                             f"RNR NACK of PSN {pushes[1][0].header.psn}, delay 50 us")

    # The NACK event repeats the last ACK's send time, receive time and residence
    expected = rue_ref.update(RATE, rue_ref.Event(kind=rue_ref.NACK, acked=0, state=paced.state,
                                                  **ack_event))
    await wait_cycles(env, int(4 * paced.pace / CYCLE_NS))
    later = [(p, cycle) for p, cycle in sent(env, conn, lay.PT_PUSH) if cycle > taken]
    after = [interval_bounds(a, b) for a, b in zip(later, later[1:])]
    cocotb.log.info("after the NACK: %d pushes in %d ns, intervals %s ns, reference %d ns",
                    len(later), 4 * paced.pace, after, expected.pace)
    cocotb.log.info("pushes (PSN, T1, departure, cycle): %s", [
        (p.header.psn, p.header.t1, p.sent_ns % lay.TIME_MOD, cycle)
        for p, cycle in sent(env, conn, lay.PT_PUSH)])
    check_interval(env, before, paced.pace, "before the NACK")
    env.model.check(len(later) >= 3, f"{len(later)} pushes in the {4 * paced.pace} ns after the "
                    f"NACK, expected one every {expected.pace} ns")
    for index, bounds in enumerate(after[:2]):
        check_interval(env, bounds, expected.pace, f"interval {index} after the NACK")
        env.model.check(before[0] / 1.5 <= bounds[0] and bounds[1] <= 1.5 * before[1],
                        f"interval {index} after the NACK {bounds} ns, not within a factor of 1.5 "
                        f"of the {before} ns before it")
    env.model.assert_clean()

    # Tear the connection down before the retry is due
    await tear_down_when_idle(env, bus, conn)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nack_rate_time_bit31_clear(dut):
    """An RNR NACK leaves the pacing interval as the last ACK set it, at a NIC time with bit 31
    clear."""
    await nack_rate(dut, 6401, 1 << 29)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nack_rate_time_bit31_set(dut):
    """The same at a NIC time with bit 31 set."""
    await nack_rate(dut, 6402, (1 << 31) + (1 << 29))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nack_rate_before_first_ack(dut):
    """An RNR NACK before the connection's first ACK makes no rate event, so the first ACK alone
    sets the pacing interval."""
    env, rx = await start(dut, 6403, 1 << 29)
    conn = 61
    bus, peer = await rate_connection(env, conn)
    for _ in range(10):
        env.initiator("u").add(conn, lay.OP_PUSH, 256, env.rng.getrandbits(48))
    await wait_until(env, lambda: sent(env, conn, lay.PT_PUSH), 4000, "first push", step=1)
    first, first_cycle = sent(env, conn, lay.PT_PUSH)[0]
    delivered(env, peer, first)

    # Answer the first push RNR before any ACK, then acknowledge its retry
    await wait_cycles(env, first_cycle + 200 - env.loop.cycle)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_RNR, first, 0, delay=1)],
                             "RNR NACK of attempt 0")
    while not any(p.header.attempt == 1 for p, _ in sent(env, conn, lay.PT_PUSH, first.header.psn)):
        env.model.require(env.loop.cycle - taken < 4000, "the RNR retry, due 1 us after the NACK, "
                          "was not sent within 10 us")
        await wait_cycles(env, 1)
    retry, retry_cycle = [(p, c) for p, c in sent(env, conn, lay.PT_PUSH, first.header.psn)
                          if p.header.attempt == 1][0]
    delivered(env, peer, retry, retry=1)
    succeeds(env, peer, first)
    await wait_cycles(env, retry_cycle + 400 - env.loop.cycle)
    ack_ns, _ = await deliver(env, rx, [ack(peer, 1, 1, retry.header.t1,
                                            receipt=(first.header.psn, 1))],
                              "ACK of the retry with its receipt")
    state = rue_ref.State(HALF_PACKET, HALF_PACKET, 0, 0, TARGET_MAX, TARGET_MAX)
    paced = rue_ref.update(RATE, rue_ref.Event(kind=rue_ref.ACK, acked=1, t1=retry.header.t1,
                                               rx_time=ack_ns % lay.TIME_MOD, residence=0,
                                               state=state))
    cocotb.log.info("ACK sample %d ns, expected pacing interval %d ns",
                    since(ack_ns % lay.TIME_MOD, retry.header.t1), paced.pace)

    # Two paced pushes at the interval of the ACK alone
    await wait_cycles(env, int(3 * paced.pace / CYCLE_NS))
    later = [(p, c) for p, c in sent(env, conn, lay.PT_PUSH) if p.header.psn != first.header.psn]
    cocotb.log.info("pushes after the ACK (PSN, T1, departure): %s", [
        (p.header.psn, p.header.t1, p.sent_ns % lay.TIME_MOD) for p, _ in later])
    env.model.check(len(later) >= 2, f"{len(later)} pushes in the {3 * paced.pace} ns after the "
                    f"ACK, expected one every {paced.pace} ns")
    if len(later) >= 2:
        check_interval(env, interval_bounds(later[0], later[1]), paced.pace,
                       "first interval after the ACK")
    env.model.assert_clean()

    # Tear the connection down
    await tear_down_when_idle(env, bus, conn)


# Burst of RNR NACKs

BURST_CONNS = 32
BURST_PUSHES = 8

# Cycles allowed for the whole burst, 0.245 NACKs a cycle
BURST_CYCLES = 1045


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_rnr_nack_burst_rate(dut):
    """RNR NACKs of attempt 0 for eight pushes on each of 32 connections, offered back to back
    once all 256 pushes have left, are all taken within 1,045 cycles."""
    env, rx = await start(dut, 6404)
    await set_params(env, rto_min=PARAM_MAX, probe_min=PARAM_MAX, lost_nack_timeout=PARAM_MAX,
                     reorder_window=PARAM_MAX)
    peers = [await connect(env, 200 + index, fabric=TARGET_MAX, endpoint=TARGET_MAX)
             for index in range(BURST_CONNS)]
    total = BURST_CONNS * BURST_PUSHES
    for peer in peers:
        for _ in range(BURST_PUSHES):
            env.initiator("u").add(peer.conn, lay.OP_PUSH, 256, env.rng.getrandbits(48))
    await wait_until(env, lambda: all(len(sent(env, peer.conn, lay.PT_PUSH)) == BURST_PUSHES
                                      for peer in peers), 20_000, f"all {total} pushes", step=5)
    pushes = {peer.conn: sent(env, peer.conn, lay.PT_PUSH) for peer in peers}
    cycles = sorted(cycle for items in pushes.values() for _, cycle in items)
    cocotb.log.info("%d pushes left in cycles %d to %d", total, cycles[0], cycles[-1])

    # Answer every push RNR on consecutive beats, the connections taking turns
    order = [(peer, pushes[peer.conn][index][0]) for index in range(BURST_PUSHES)
             for peer in peers]
    nacks = []
    for peer, packet in order:
        delivered(env, peer, packet)
        nacks.append(nack(peer, lay.NK_RNR, packet, 0, delay=1000))
    await wait_cycles(env, 100)
    offered = env.loop.cycle + 2
    for packet in nacks:
        env.feed.inject(packet, cycle=offered)
    last = await wait_taken(env, rx, nacks[-1], 40 * BURST_CYCLES, f"the last of {total} NACKs")
    first = [cycle for _, p, _, cycle in rx.seen if p is nacks[0]][0]
    cycles = last - offered + 1
    cocotb.log.info("%d RNR NACKs offered from cycle %d, the first taken at %d, the last at %d: "
                    "%d cycles, %.3f NACKs a cycle, against %d cycles (%.3f a cycle)", total,
                    offered, first, last, cycles, total / cycles, BURST_CYCLES,
                    total / BURST_CYCLES)
    env.model.check(cycles <= BURST_CYCLES, f"{total} RNR NACKs taken in {cycles} cycles "
                    f"({total / cycles:.3f} a cycle), expected within {BURST_CYCLES} "
                    f"({total / BURST_CYCLES:.3f} a cycle)")
    env.model.assert_clean()

    # Tear every connection down before the retries are due
    txns = [txn_of(env, peer, packet) for peer, packet in order]
    await tear_down(env, [peer.conn for peer in peers], "RNR NACK burst")
    await wait_completed(env, txns, "the torn-down pushes", limit_cycles=20_000)
    await end_checks(env)


# CIE NACK against the retransmit limit

# Offsets of the NACK before the timeout resend, in cycles
LIMIT_LEADS = (0, 4, 9, 10, 20)

# Resync timeouts the peer sits through before it answers, at most
WATCHED_RESENDS = 3


def taken_at(rx, packet):
    """Cycle in which the block took an injected packet, or None."""
    cycles = [cycle for _, p, _, cycle in rx.seen if p is packet]
    return cycles[0] if cycles else None


async def wait_copies(env, conn, ptype, psn, count, limit_cycles, attempt=None):
    """Wait until count copies of a PSN have left, or until the limit; returns the copies."""

    def copies():
        return [(p, cycle) for p, cycle in sent(env, conn, ptype, psn)
                if attempt is None or p.header.attempt == attempt]

    start_cycle = env.loop.cycle
    while len(copies()) < count and env.loop.cycle - start_cycle < limit_cycles:
        await wait_cycles(env, 5)
    return copies()


async def check_idle_connection(env, conn, text):
    """The connection is still ACTIVE and every pool reads full."""
    state = (await env.regs["u"].read_connection(conn))["state"]
    env.model.check(state == lay.CONN_ACTIVE, f"{text}: connection {conn} in state {state}, "
                    f"expected ACTIVE ({lay.CONN_ACTIVE})")
    levels = await env.regs["u"].levels()
    cocotb.log.info("%s: pool levels %s", text, levels)
    env.model.check(levels == (CFG.pool,) * 3, f"{text}: pool levels (descriptors, ITT, TTT) "
                    f"{levels}, expected {CFG.pool} each")


async def cie_nack_at_limit(env, rx, conn, lead, delay, rto, resends, code):
    """Take a CIE NACK lead cycles before a push's timeout resend and an RNR NACK for a second
    push, then let the resync of the first time out the given number of times."""
    text = f"connection {conn}, CIE NACK {lead} cycles before the resend"
    peer = await connect(env, conn)
    first, cycle = await phased_push(env, peer)
    psn, rsn = first.header.psn, first.header.rsn
    txn = delivered(env, peer, first)
    txn.expected = (lay.ST_CIE, code, 11)

    # Offer the CIE NACK so that it is taken lead cycles before the resend
    cie = nack(peer, lay.NK_CIE, first, 0, code=code)
    env.feed.inject(cie, cycle=cycle + delay - lead)
    await wait_until(env, lambda: taken_at(rx, cie) is not None, delay + 400,
                     f"{text}: the block taking the NACK", step=1)
    taken = taken_at(rx, cie)
    env.model.check(taken == cycle + delay - lead, f"{text}: NACK taken at cycle {taken}, "
                    f"{cycle + delay - taken} cycles before the resend, offered for {lead}")

    # Answer a second push RNR, with its retry due after the resync is answered
    env.initiator("u").add(conn, lay.OP_PUSH, 11, env.rng.getrandbits(48))
    copies = await wait_copies(env, conn, lay.PT_PUSH, psn + 1, 1, 4000)
    env.model.require(copies, f"{text}: the second push was not sent")
    second = copies[0][0]
    second_txn = delivered(env, peer, second)
    await wait_cycles(env, 40)
    retry_us = (rto * ((1 << resends) - 1) + 3 * rto // 2 + resends * TIMER_SLACK_NS) // 1000 + 1
    rnr_ns, _ = await deliver(env, rx, [nack(peer, lay.NK_RNR, second, 0, delay=retry_us)],
                              f"{text}: RNR NACK of PSN {psn + 1}, delay {retry_us} us")

    # Sit through the resync's timeouts, then close the PSN half way to the next one
    limit_ns = rto * ((1 << resends) - 1) + resends * TIMER_SLACK_NS + 2000
    resyncs = await wait_copies(env, conn, lay.PT_RESYNC, psn, resends + 1,
                                int(limit_ns / CYCLE_NS))
    cocotb.log.info("%s: resyncs %s cycles after the NACK, T1 gaps %s ns", text,
                    [c - taken for _, c in resyncs],
                    [since(later.header.t1, earlier.header.t1)
                     for (earlier, _), (later, _) in zip(resyncs, resyncs[1:])])
    env.model.check(len(resyncs) >= resends + 1, f"{text}: resync sent {len(resyncs)} times in "
                    f"{limit_ns} ns of silence, expected {resends + 1}")
    last_cycle = resyncs[-1][1] if resyncs else env.loop.cycle
    await wait_cycles(env, last_cycle + int(1.5 * rto / CYCLE_NS) - env.loop.cycle)
    echo_t1 = resyncs[-1][0].header.t1 if resyncs else first.header.t1
    _, closed = await deliver(env, rx, [ack(peer, psn + 2, psn + 1, echo_t1)],
                              f"{text}: BACK closing PSN {psn}, PSN {psn + 1} received")

    # Acknowledge the retry of the second push with its receipt
    retries = await wait_copies(env, conn, lay.PT_PUSH, psn + 1, 1,
                                int((retry_us * 1000 + 2000) / CYCLE_NS), attempt=1)
    env.model.check(retries, f"{text}: no retry of PSN {psn + 1} within {retry_us + 2} us of its "
                    "RNR NACK")
    receipt = None
    echo_t1 = second.header.t1
    if retries:
        retry = retries[0][0]
        cocotb.log.info("%s: retry of PSN %d sent %d ns after its RNR NACK", text, psn + 1,
                        retry.sent_ns - rnr_ns)
        delivered(env, peer, retry, retry=1)
        receipt = (psn + 1, 1)
        echo_t1 = retry.header.t1
    second_txn.expected = (lay.ST_SUCCESS, 0, 11)
    await wait_cycles(env, 40)
    await deliver(env, rx, [ack(peer, psn + 2, psn + 2, echo_t1, receipt=receipt)],
                  f"{text}: ACK of PSN {psn + 1}")
    await wait_completed(env, [second_txn], f"{text}: the second push")
    await wait_cycles(env, 1000)

    # Check the first push, its resync and the error queue
    cocotb.log.info("%s: data packets (type, PSN, attempt, cycles after the NACK) %s", text, [
        (lay.PACKET_NAMES[p.ptype], p.header.psn, p.header.attempt, c - taken)
        for _, p, c in env.tx_watch.sent if p.header.src_conn == conn and c > cycle
        and p.ptype in (lay.PT_PUSH, lay.PT_RESYNC)])
    check_prompt_completion(env, txn, taken, lay.ST_CIE, code, text)
    again = sent(env, conn, lay.PT_PUSH, psn, after=taken + BUILT_HEADER_CYCLES)
    env.model.check(not again, f"{text}: push copies of PSN {psn} (attempt, cycles after the "
                    f"NACK) {[(p.header.attempt, c - taken) for p, c in again]}, expected none "
                    f"after {BUILT_HEADER_CYCLES}")
    late = sent(env, conn, lay.PT_RESYNC, psn, after=closed + FREE_MARGIN)
    env.model.check(not late, f"{text}: resync of PSN {psn} sent at cycles "
                    f"{[c for _, c in late]} after the BACK closed it at cycle {closed}")
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, psn, rsn)], text)
    await check_idle_connection(env, conn, text)


async def cie_nack_retx_limit(dut, seed, retx_limit, first_conn):
    env, rx = await start(dut, seed)
    rto = 3000
    await set_params(env, rto_min=rto, retx_limit=retx_limit, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)

    # Time the resend on two connections
    delays = [await resend_delay(env, rx, conn, rto) for conn in (first_conn, first_conn + 1)]
    env.model.require(len(set(delays)) == 1, f"resend delays {delays} cycles differ at one phase, "
                      "so the NACK cannot be timed to the cycle")

    # Take the NACK earlier on each new connection
    resends = min(retx_limit, WATCHED_RESENDS)
    for index, lead in enumerate(LIMIT_LEADS):
        await cie_nack_at_limit(env, rx, first_conn + 2 + index, lead, delays[0], rto, resends,
                                code=90 + index)
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_retx_limit(dut):
    """With RETX_LIMIT 1, a CIE NACK taken 0 to 20 cycles before the timeout resend ends the
    push for good: it completes once with CIE and its code, no copy follows the NACK, only the
    resync is written to the error queue and resent, and an RNR NACK for a second push, which
    replaces the latest receipt, leaves no stale copy to reach the limit."""
    await cie_nack_retx_limit(dut, 6501, retx_limit=1, first_conn=70)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_retx_limit_7(dut):
    """The same with RETX_LIMIT 7, the peer sitting through three resync timeouts."""
    await cie_nack_retx_limit(dut, 6502, retx_limit=7, first_conn=80)


# CIE NACKs with their ACK and resyncs lost


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nacks_resyncs_lost(dut):
    """Two pushes of an unordered connection answered by CIE NACKs, with the ACK reporting both
    received lost and both resyncs lost on their first send: each push completes once with CIE,
    neither is resent, the resyncs are resent and answered, and the connection stays ACTIVE with
    every pool full. RETX_LIMIT 1 leaves each resync one resend."""
    env, rx = await start(dut, 6503)
    rto = 3000
    await set_params(env, rto_min=rto, retx_limit=1, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    conn = 90
    peer = await connect(env, conn)
    pushes = [packet for packet, _ in await push(env, peer, 2, length=11)]
    psns = [packet.header.psn for packet in pushes]
    txns = [delivered(env, peer, packet) for packet in pushes]
    await wait_cycles(env, 100)

    # Answer both in error, the ACK between the NACKs being lost
    nacks = []
    for index, (packet, txn) in enumerate(zip(pushes, txns)):
        code = 51 + index
        txn.expected = (lay.ST_CIE, code, 11)
        nacks.append(nack(peer, lay.NK_CIE, packet, 0, code=code))
        env.feed.inject(nacks[-1])
    await wait_until(env, lambda: all(taken_at(rx, n) is not None for n in nacks), 2000,
                     "the block taking both CIE NACKs", step=1)
    taken = [taken_at(rx, n) for n in nacks]
    cocotb.log.info("CIE NACKs taken at cycles %s", taken)

    # Drop the first resync of each PSN, then close each PSN on its resend
    limit_cycles = int((3 * rto + 2 * TIMER_SLACK_NS + 4000) / CYCLE_NS)
    start_cycle = env.loop.cycle
    closed = {}
    while len(closed) < 2 and env.loop.cycle - start_cycle < limit_cycles:
        await wait_cycles(env, 5)
        for psn in psns:
            resyncs = sent(env, conn, lay.PT_RESYNC, psn)
            if psn in closed or len(resyncs) < 2:
                continue

            # Acknowledge what the resyncs closed, the second PSN by bitmap if it goes first
            done = set(closed) | {psn}
            ack_base = next((p for p in psns if p not in done), psns[1] + 1)
            bitmap = 1 << 1 if ack_base == psns[0] and psns[1] in done else 0
            _, closed[psn] = await deliver(env, rx, [ack(peer, psns[1] + 1, ack_base,
                                                         resyncs[1][0].header.t1,
                                                         ack_bitmap=bitmap)],
                                           f"ACK of the resync resend of PSN {psn}")
    for psn in psns:
        cocotb.log.info("resyncs of PSN %d at cycles %s", psn,
                        [c for _, c in sent(env, conn, lay.PT_RESYNC, psn)])
    missing = [psn for psn in psns if psn not in closed]
    env.model.check(not missing, f"no resync resend of PSNs {missing} within {limit_cycles} "
                    "cycles of the NACKs, expected one at the retransmit timeout")
    if missing:
        _, cycle = await deliver(env, rx, [ack(peer, psns[1] + 1, psns[1] + 1,
                                               pushes[1].header.t1)], "ACK of both PSNs")
        closed.update({psn: cycle for psn in missing})
    await wait_cycles(env, 2000)

    # Check the pushes, the resyncs and the error queue
    text = "CIE NACKs with the ACK and first resyncs lost"
    for packet, txn, cycle in zip(pushes, txns, taken):
        psn = packet.header.psn
        check_prompt_completion(env, txn, cycle, txn.expected[0], txn.expected[1], text)
        again = sent(env, conn, lay.PT_PUSH, psn, after=cycle + BUILT_HEADER_CYCLES)
        env.model.check(not again, f"{text}: push of PSN {psn} resent at cycles "
                        f"{[c for _, c in again]} after its NACK at cycle {cycle}")
        late = sent(env, conn, lay.PT_RESYNC, psn, after=closed[psn] + FREE_MARGIN)
        env.model.check(not late, f"{text}: resync of PSN {psn} sent at cycles "
                        f"{[c for _, c in late]} after the ACK at cycle {closed[psn]}")
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, packet.header.psn, packet.header.rsn)
                                  for packet in pushes], text)
    await check_idle_connection(env, conn, text)
    await end_checks(env)


# CIE NACK against a tail-loss probe

# Offsets of the NACK before the probe, in cycles
PROBE_LEADS = tuple(range(20)) + (24, 32, 48)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_before_probe(dut):
    """A CIE NACK taken 0 to 48 cycles before the probe timer would resend its push, the newest
    and only packet in flight, ends the push: no copy leaves after it beyond a header already
    built, the push completes once with CIE and its code, and the resync follows."""
    env, rx = await start(dut, 6601)
    probe = 1500
    await set_params(env, rto_min=PARAM_MAX, probe_min=probe, lost_nack_timeout=PARAM_MAX,
                     reorder_window=PARAM_MAX)

    # Time the probe on two connections
    delays = [await resend_delay(env, rx, conn, probe, "probe time") for conn in (110, 111)]
    env.model.require(len(set(delays)) == 1, f"probe delays {delays} cycles differ at one phase, "
                      "so the NACK cannot be timed to the cycle")

    # Take the NACK earlier on each new connection
    copies = {}
    for index, lead in enumerate(PROBE_LEADS):
        copies[lead] = await nack_before_resend(env, rx, 112 + index, lead, delays[0])
    cocotb.log.info("push copies after the NACK, in cycles from it, by lead: %s",
                    {lead: offsets for lead, offsets in copies.items() if offsets})
    await end_checks(env)


# CIE NACK against a paced resend

# Window at set-up, a quarter packet, so the first ACK paces the connection at four round trips
QUARTER_PACKET = 1 << 14

# Cycles from the first push to its ACK, which sets a round trip of about 760 ns
PACED_ACK_CYCLES = 300

# Offsets of the NACK before the paced resend leaves, in cycles
PACED_LEADS = (0, 4, 8, 9, 10, 12, 16, 20, 24, 28, 32, 40, 48, 64, 160, 300)


async def paced_push(env, rx, conn):
    """Pace a new connection by the ACK of its first push, then send a second push as its first
    paced packet; returns the peer, that push with its cycle, the interval and the round trip."""
    peer = await connect(env, conn, cwnd=QUARTER_PACKET, fabric=TARGET_MAX, endpoint=TARGET_MAX)
    first, cycle = await phased_push(env, peer)
    delivered(env, peer, first)
    txn = succeeds(env, peer, first)
    await wait_cycles(env, cycle + PACED_ACK_CYCLES - env.loop.cycle)
    psn = first.header.psn
    ack_ns, _ = await deliver(env, rx, [ack(peer, psn + 1, psn + 1, first.header.t1)],
                              f"connection {conn}: ACK of the first push")
    await wait_completed(env, [txn], f"the first push on connection {conn}")
    state = rue_ref.State(QUARTER_PACKET, QUARTER_PACKET, 0, 0, TARGET_MAX, TARGET_MAX)
    sample = since(ack_ns % lay.TIME_MOD, first.header.t1)
    paced = rue_ref.update(RATE, rue_ref.Event(kind=rue_ref.ACK, acked=1, t1=first.header.t1,
                                               rx_time=ack_ns % lay.TIME_MOD, residence=0,
                                               state=state))
    env.model.require(paced.paced, f"the reference does not pace connection {conn}: {paced}")

    # Send the second push, which may leave at once
    second, second_cycle = await phased_push(env, peer)
    return peer, second, second_cycle, paced.pace, sample


def pacing_early(packet, previous, pace):
    """Nanoseconds by which a paced packet left before one interval after the previous one."""
    return pace - (packet.sent_ns - previous.sent_ns)


async def paced_resend_delay(env, rx, conn, rto_min):
    """Cycles from a paced push to its timeout resend, which waits for its pacing time."""
    peer, second, cycle, pace, sample = await paced_push(env, rx, conn)
    psn = second.header.psn
    rto = max(rto_min, 2 * sample)
    cocotb.log.info("connection %d: round trip %d ns, interval %d ns, retransmit timeout %d ns",
                    conn, sample, pace, rto)
    env.model.require(pace > rto + 2 * TIMER_SLACK_NS, f"connection {conn}: interval {pace} ns "
                      f"is not well past the retransmit timeout of {rto} ns, so the resend would "
                      "not wait for its pacing time")
    txn = delivered(env, peer, second)
    copies = await wait_copies(env, conn, lay.PT_PUSH, psn, 2, int(2 * pace / CYCLE_NS))
    env.model.require(len(copies) >= 2, f"connection {conn}: push of PSN {psn} not resent within "
                      f"{2 * pace} ns")
    resend, resend_cycle = copies[1]
    early = pacing_early(resend, second, pace)
    cocotb.log.info("connection %d: resend %d cycles after the push, %d ns after its pacing time",
                    conn, resend_cycle - cycle, -early)
    env.model.check(early <= PACE_TOLERANCE_NS, f"connection {conn}: resend left {early} ns "
                    "before its pacing time")

    # Acknowledge it
    txn.expected = (lay.ST_SUCCESS, 0, txn.length)
    await deliver(env, rx, [ack(peer, psn + 1, psn + 1, resend.header.t1)],
                  f"connection {conn}: ACK of PSN {psn}")
    await wait_completed(env, [txn], f"the calibration push on connection {conn}")
    return resend_cycle - cycle, pace


async def nack_before_paced_resend(env, rx, conn, lead, delay, code):
    """Take a CIE NACK lead cycles before the paced resend of its push would leave."""
    text = f"connection {conn}, NACK {lead} cycles before the paced resend"
    peer, second, cycle, pace, _ = await paced_push(env, rx, conn)
    psn, rsn = second.header.psn, second.header.rsn
    txn = delivered(env, peer, second)
    txn.expected = (lay.ST_CIE, code, 11)

    # Offer the NACK so that it is taken lead cycles before the resend
    cie = nack(peer, lay.NK_CIE, second, 0, code=code)
    env.feed.inject(cie, cycle=cycle + delay - lead)
    taken = await wait_taken(env, rx, cie, delay + 400, f"{text}: the NACK")
    env.model.check(taken == cycle + delay - lead, f"{text}: NACK taken at cycle {taken}, "
                    f"{cycle + delay - taken} cycles before the resend, offered for {lead}")

    # The resync waits for the pacing time too
    resyncs = await wait_copies(env, conn, lay.PT_RESYNC, psn, 1,
                                int((2 * pace + TIMER_SLACK_NS) / CYCLE_NS))
    await wait_cycles(env, 100)
    check_prompt_completion(env, txn, taken, lay.ST_CIE, code, text)
    env.model.check(resyncs, f"{text}: no resync within {2 * pace} ns of the NACK")
    if resyncs:
        early = pacing_early(resyncs[0][0], second, pace)
        env.model.check(early <= PACE_TOLERANCE_NS, f"{text}: resync left {early} ns before the "
                        "pacing time the push set")

    # Close the PSN
    echo_t1 = resyncs[-1][0].header.t1 if resyncs else second.header.t1
    _, closed = await deliver(env, rx, [ack(peer, psn + 1, psn + 1, echo_t1)],
                              f"{text}: ACK of PSN {psn}")
    await wait_cycles(env, 300)
    late = sent(env, conn, lay.PT_RESYNC, psn, after=closed + FREE_MARGIN)
    env.model.check(not late, f"{text}: resync sent at cycles {[c for _, c in late]} after the "
                    f"ACK at cycle {closed}")
    copies = [c - taken for _, c in sent(env, conn, lay.PT_PUSH, psn, after=cycle)]
    cocotb.log.info("%s: push copies %s and resyncs %s cycles after the NACK", text, copies,
                    [c - taken for _, c in resyncs])
    late = [offset for offset in copies if offset > BUILT_HEADER_CYCLES]
    env.model.check(not late, f"{text}: push copies {late} cycles after the NACK was taken, "
                    f"expected none after {BUILT_HEADER_CYCLES}")
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, psn, rsn)], text)
    level = await free_descriptors(env)
    env.model.check(level == CFG.pool, f"{text}: DESC_LEVEL {level} after the ACK, expected "
                    f"{CFG.pool}")
    return copies


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_paced_resend(dut):
    """On a connection paced at four round trips, a CIE NACK taken 0 to 300 cycles before the
    timeout resend of its push leaves at its pacing time ends the push: no copy leaves after it
    beyond a header already built, the push completes once with CIE and its code, and the resync
    takes the pacing time instead, never before it."""
    env, rx = await start(dut, 6602)
    rto_min = 1000
    await set_params(env, rto_min=rto_min, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    bus = env.regs["u"]
    await bus.write_ok(reg.RUE_INCREASE, RATE.max_decrease << 16 | RATE.additive_increase)
    await bus.write_ok(reg.RUE_GAIN, RATE.endpoint_gain << 16 | RATE.fabric_gain)
    await bus.write_ok(reg.RUE_FLAGS, RATE.once_per_rtt)

    # Time the paced resend on two connections
    timing = [await paced_resend_delay(env, rx, conn, rto_min) for conn in (120, 121)]
    env.model.require(len(set(timing)) == 1, f"resend delays and intervals {timing} differ at "
                      "one phase, so the NACK cannot be timed to the cycle")

    # Take the NACK earlier on each new connection
    copies = {}
    for index, lead in enumerate(PACED_LEADS):
        copies[lead] = await nack_before_paced_resend(env, rx, 122 + index, lead, timing[0][0],
                                                      code=60 + index)
    cocotb.log.info("push copies after the NACK, in cycles from it, by lead: %s",
                    {lead: offsets for lead, offsets in copies.items() if offsets})
    await end_checks(env)


# Stale CIE NACK

# Connections whose pushes step the ITT entries on, and the pushes each is given at once
FILLER_CONNS = (240, 241, 242, 243)
FILLER_BATCH = 64

# Pushes tried for one ITT entry, at most
ENTRY_TRIES = 4

# Rounds as (how the old push ended, new push on another connection)
STALE_ROUNDS = (("acknowledged", False), ("ended", False), ("acknowledged", True))


async def fill_entries(env, fillers, count, text):
    """Take and free count ITT entries with pushes that the peers acknowledge at once; returns
    the entry of the last push requested."""
    last = None
    while count > 0:
        size = min(count, FILLER_BATCH * len(fillers))
        before = {peer.conn: len(sent(env, peer.conn, lay.PT_PUSH)) for peer in fillers}
        wanted = {peer.conn: 0 for peer in fillers}
        for index in range(size):
            conn = fillers[index % len(fillers)].conn
            env.initiator("u").add(conn, lay.OP_PUSH, 11, env.rng.getrandbits(48))
            wanted[conn] += 1
        await wait_until(env, lambda: all(len(sent(env, conn, lay.PT_PUSH)) >= before[conn] + n
                                          for conn, n in wanted.items()), 20_000,
                         f"{text}: {size} filler pushes", step=10)

        # Acknowledge them all
        txns = []
        for peer in fillers:
            packets = [p for p, _ in sent(env, peer.conn, lay.PT_PUSH)[before[peer.conn]:]]
            if not packets:
                continue
            for packet in packets:
                delivered(env, peer, packet)
                txns.append(succeeds(env, peer, packet))
            end = packets[-1].header.psn + 1
            env.feed.inject(ack(peer, end, end, packets[-1].header.t1))
            if peer is fillers[(size - 1) % len(fillers)]:
                last = packets[-1].header.itt_idx
        await wait_completed(env, txns, f"{text}: {size} filler pushes", limit_cycles=20_000)
        count -= size
    return last


async def push_on_entry(env, rx, peer, fillers, entry, last, text):
    """Push on a connection until its push takes the given ITT entry, stepping the entries on
    with filler pushes first; returns the push, which the peer holds unanswered."""
    for _ in range(ENTRY_TRIES):
        # Aim at the entry, in case the entries are taken in turn
        gap = (entry - last - 1) % CFG.pool
        if gap:
            last = await fill_entries(env, fillers, gap, text)
        ((packet, _),) = await push(env, peer, 1, length=11)
        delivered(env, peer, packet)
        if packet.header.itt_idx == entry:
            return packet
        txn = succeeds(env, peer, packet)
        last = packet.header.itt_idx
        psn = packet.header.psn
        await deliver(env, rx, [ack(peer, psn + 1, psn + 1, packet.header.t1)],
                      f"{text}: ACK of PSN {psn}, which took ITT entry {last}")
        await wait_completed(env, [txn], f"{text}: push of PSN {psn}")
    env.model.fail(f"{text}: no push of connection {peer.conn} took ITT entry {entry} in "
                   f"{ENTRY_TRIES} tries")


async def stale_nack(env, rx, fillers, conn, ended, elsewhere):
    """A push completes, a new push takes its ITT entry, then a CIE NACK for the old push
    arrives: the new push still takes an RNR NACK, is retried and completes with success."""
    text = (f"connection {conn}, old push {ended}, new push on "
            f"{'another' if elsewhere else 'the same'} connection")
    peer = await connect(env, conn)
    ((old, _),) = await push(env, peer, 1, length=11)
    psn, rsn, entry = old.header.psn, old.header.rsn, old.header.itt_idx
    txn = delivered(env, peer, old)
    await wait_cycles(env, 40)
    if ended == "acknowledged":
        txn.expected = (lay.ST_SUCCESS, 0, 11)
        await deliver(env, rx, [ack(peer, psn + 1, psn + 1, old.header.t1)],
                      f"{text}: ACK of PSN {psn}")
        resyncs = []
    else:
        txn.expected = (lay.ST_CIE, 41, 11)
        await deliver(env, rx, [nack(peer, lay.NK_CIE, old, 0, code=41)],
                      f"{text}: CIE NACK of PSN {psn}, code 41")
        resyncs = await wait_copies(env, conn, lay.PT_RESYNC, psn, 1, PROMPT_CYCLES)
        env.model.check(resyncs, f"{text}: no resync within {PROMPT_CYCLES} cycles")
        echo_t1 = resyncs[0][0].header.t1 if resyncs else old.header.t1
        await deliver(env, rx, [ack(peer, psn + 1, psn + 1, echo_t1)],
                      f"{text}: ACK of the resync of PSN {psn}")
    await wait_completed(env, [txn], f"{text}: the old push")
    cocotb.log.info("%s: old push PSN %d RSN %d on ITT entry %d completed %s", text, psn, rsn,
                    entry, lay.STATUS_NAMES[txn.completion.status])

    # Let a new push take the entry and stay unanswered
    other = await connect(env, conn + 1) if elsewhere else peer
    new = await push_on_entry(env, rx, other, fillers, entry, entry, text)
    new_psn = new.header.psn
    new_txn = txn_of(env, other, new)
    cocotb.log.info("%s: new push PSN %d RSN %d on connection %d took ITT entry %d", text,
                    new_psn, new.header.rsn, other.conn, entry)
    await wait_cycles(env, 40)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_CIE, old, 0, code=42)],
                             f"{text}: stale CIE NACK of PSN {psn}, code 42")
    await wait_cycles(env, PROMPT_CYCLES)
    env.model.check(new_txn.completion is None, f"{text}: new push completed "
                    f"{lay.STATUS_NAMES[new_txn.completion.status] if new_txn.completion else ''}"
                    " before the peer acknowledged it")

    # Answer the new push RNR, so that it is retried after 1 us
    rnr_ns, _ = await deliver(env, rx, [nack(other, lay.NK_RNR, new, 0, delay=1)],
                              f"{text}: RNR NACK of PSN {new_psn}, delay 1 us")
    retries = await wait_copies(env, other.conn, lay.PT_PUSH, new_psn, 1,
                                int(1000 / CYCLE_NS) + PROMPT_CYCLES, attempt=1)
    env.model.check(retries, f"{text}: no retry of PSN {new_psn} within 1 us and "
                    f"{PROMPT_CYCLES} cycles of its RNR NACK")
    for check_conn, check_psn, before in ((other.conn, new_psn, 0), (conn, psn, len(resyncs))):
        extra = sent(env, check_conn, lay.PT_RESYNC, check_psn)[before:]
        env.model.check(not extra, f"{text}: resyncs of PSN {check_psn} on connection "
                        f"{check_conn} at cycles {[c for _, c in extra]} after the stale NACK at "
                        f"cycle {taken}")

    # Acknowledge the retry with its receipt
    new_txn.expected = (lay.ST_SUCCESS, 0, 11)
    receipt, echo_t1 = None, new.header.t1
    if retries:
        retry = retries[0][0]
        delay = retry.sent_ns - rnr_ns
        cocotb.log.info("%s: retry of PSN %d sent %d ns after its RNR NACK", text, new_psn, delay)
        env.model.check(delay >= 1000, f"{text}: retry sent {delay} ns after its RNR NACK, "
                        "expected 1 us or more")
        delivered(env, other, retry, retry=1)
        receipt, echo_t1 = (new_psn, 1), retry.header.t1
        await wait_cycles(env, 40)
    await deliver(env, rx, [ack(other, new_psn + 1, new_psn + 1, echo_t1, receipt=receipt)],
                  f"{text}: ACK of PSN {new_psn}")
    await wait_completed(env, [new_txn], f"{text}: the new push")
    expected = [(reg.EQ_RESYNC_SENT, conn, psn, rsn)] if resyncs else []
    await check_error_queue(env, expected, text)
    level = await free_descriptors(env)
    env.model.check(level == CFG.pool, f"{text}: DESC_LEVEL {level} after the ACK, expected "
                    f"{CFG.pool}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nack_stale(dut):
    """A CIE NACK for a push that was acknowledged, or already ended by a CIE NACK and closed,
    arrives after a new push took the old push's ITT entry, on the same connection or another:
    the NACK is ignored, so the new push gets no resync, is retried after an RNR NACK and
    completes with success."""
    env, rx = await start(dut, 6603)
    await set_params(env, rto_min=PARAM_MAX, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    fillers = [await connect(env, conn) for conn in FILLER_CONNS]
    for index, (ended, elsewhere) in enumerate(STALE_ROUNDS):
        await stale_nack(env, rx, fillers, 130 + 2 * index, ended, elsewhere)
    await end_checks(env)


# Many CIE NACKs, then teardown

MANY_CONNS = (140, 141, 142, 143)
MANY_PUSHES = 8


def check_ended_copies(env, conn, packets, taken, text):
    """No copy of an ended push leaves after its NACK beyond a header already built."""
    for packet, cycle in zip(packets, taken):
        psn = packet.header.psn
        again = sent(env, conn, lay.PT_PUSH, psn, after=cycle + BUILT_HEADER_CYCLES)
        env.model.check(not again, f"{text}: push of PSN {psn} sent at cycles "
                        f"{[c - cycle for _, c in again]} after its NACK, expected none after "
                        f"{BUILT_HEADER_CYCLES}")


async def tear_down(env, conns, text):
    """Tear connections down back to back, then wait until each reads IDLE."""
    for conn in conns:
        env.model.tearing_down("u", conn)
        await env.regs["u"].tear_down(conn)
        cocotb.log.info("%s: teardown command of connection %d done at cycle %d", text, conn,
                        env.loop.cycle)
    for conn in conns:
        await wait_state(env, "u", conn, lay.CONN_IDLE)
        env.model.tear_down("u", conn)
    cocotb.log.info("%s: connections %s IDLE at cycle %d", text, list(conns), env.loop.cycle)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cie_nacks_then_teardown(dut):
    """Eight pushes on each of four connections, every one ended by a CIE NACK, the NACKs of the
    connections interleaved: each push completes once with CIE and its code and is never resent.
    Two connections are torn down at once, one after the peer closed every PSN and one with its
    resyncs in flight. Every descriptor and ITT entry is then back in its pool, and the four
    connections, set up again, carry pushes that complete with success."""
    env, rx = await start(dut, 6604)
    await set_params(env, rto_min=20_000, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    bus = env.regs["u"]
    peers = [await connect(env, conn) for conn in MANY_CONNS]
    pushes = {}
    for peer in peers:
        pushes[peer.conn] = [packet for packet, _ in await push(env, peer, MANY_PUSHES, length=11)]
        for packet in pushes[peer.conn]:
            delivered(env, peer, packet)
    await wait_cycles(env, 100)

    # Answer every push in error, the connections taking turns
    counter = reg.counter_address(reg.CNT_NACK_RECEIVED)
    counted = await bus.read_ok(counter)
    nacks = {}
    for index in range(MANY_PUSHES):
        for number, peer in enumerate(peers):
            packet = pushes[peer.conn][index]
            code = 1 + number * MANY_PUSHES + index
            txn_of(env, peer, packet).expected = (lay.ST_CIE, code, 11)
            nacks[packet.header.psn, peer.conn] = nack(peer, lay.NK_CIE, packet, 0, code=code)
            env.feed.inject(nacks[packet.header.psn, peer.conn])
    await wait_until(env, lambda: all(taken_at(rx, n) is not None for n in nacks.values()), 2000,
                     "the block taking every CIE NACK", step=1)
    text = "32 CIE NACKs"
    taken = {peer.conn: [taken_at(rx, nacks[p.header.psn, peer.conn]) for p in pushes[peer.conn]]
             for peer in peers}
    cocotb.log.info("%s taken at cycles %s", text, taken)

    # Tear the first two down as soon as every NACK is counted
    while await bus.read_ok(counter) - counted < len(nacks):
        env.model.require(env.loop.cycle - max(max(t) for t in taken.values()) < 4000,
                          f"{text}: NACK_RECEIVED never counted every NACK")
    cocotb.log.info("%s counted by cycle %d", text, env.loop.cycle)
    await tear_down(env, MANY_CONNS[:2], f"{text}, at once")

    # Wait for the resyncs of the other two, then check the pools
    closing = MANY_CONNS[2:]
    await wait_until(env, lambda: all(len(sent(env, conn, lay.PT_RESYNC)) >= MANY_PUSHES
                                      for conn in closing), 4000, "the resyncs", step=5)
    held = len(closing) * MANY_PUSHES
    start_cycle = env.loop.cycle
    levels = await bus.levels()
    while levels[:2] != (CFG.pool - held, CFG.pool) and env.loop.cycle - start_cycle < 4000:
        await wait_cycles(env, 100)
        levels = await bus.levels()
    cocotb.log.info("%s: pool levels %s with the resyncs of connections %s in flight, %d "
                    "cycles after the last resync", text, levels, list(closing),
                    env.loop.cycle - max(c for conn in closing for _, c in
                                         sent(env, conn, lay.PT_RESYNC)))
    env.model.check(levels[:2] == (CFG.pool - held, CFG.pool), f"{text}: DESC_LEVEL and ITT_LEVEL "
                    f"{levels[:2]} with {held} resyncs in flight, expected "
                    f"{(CFG.pool - held, CFG.pool)}")

    # Close every PSN of the third, then tear down the last two
    peer = peers[2]
    resyncs = sent(env, peer.conn, lay.PT_RESYNC)
    end = pushes[peer.conn][-1].header.psn + 1
    _, closed = await deliver(env, rx, [ack(peer, end, end, resyncs[-1][0].header.t1)],
                              f"ACK of every PSN of connection {peer.conn}")
    held = MANY_PUSHES
    level = await free_descriptors(env)
    while level != CFG.pool - held and env.loop.cycle - closed < 2000:
        await wait_cycles(env, 100)
        level = await free_descriptors(env)
    cocotb.log.info("%s: DESC_LEVEL %d %d cycles after the ACK closed connection %d", text,
                    level, env.loop.cycle - closed, peer.conn)
    env.model.check(level == CFG.pool - held, f"{text}: DESC_LEVEL {level} with the {held} "
                    f"resyncs of connection {closing[1]} in flight, expected {CFG.pool - held}")
    late = sent(env, peer.conn, lay.PT_RESYNC, after=closed + FREE_MARGIN)
    env.model.check(not late, f"{text}: resyncs of PSNs {[p.header.psn for p, _ in late]} sent "
                    f"after the ACK at cycle {closed}")
    await tear_down(env, closing, f"{text}, after the resyncs")
    levels = await bus.levels()
    cocotb.log.info("%s: pool levels %s after every teardown", text, levels)
    env.model.check(levels == (CFG.pool,) * 3, f"{text}: pool levels (descriptors, ITT, TTT) "
                    f"{levels} with every connection IDLE, expected {CFG.pool} each")

    # Check every push, those torn down after the NACK for status and code only
    last_taken = max(max(cycles) for cycles in taken.values())
    for peer in peers:
        conn = peer.conn
        for packet, cycle in zip(pushes[conn], taken[conn]):
            txn = txn_of(env, peer, packet)
            done = txn.completion
            seen = (lay.STATUS_NAMES[done.status], done.code) if done else ("open", "-")
            env.model.check(seen == ("CIE", txn.expected[1]), f"{text}, connection {conn}: "
                            f"{txn.name()} completed {seen[0]} code {seen[1]}, expected CIE code "
                            f"{txn.expected[1]}")
            if done and conn in closing:
                env.model.check(cycle < txn.completion_cycle <= last_taken + PROMPT_CYCLES,
                                f"{text}, connection {conn}: {txn.name()} completed at cycle "
                                f"{txn.completion_cycle}, its NACK taken at {cycle}, expected "
                                f"within {PROMPT_CYCLES} cycles of the last NACK at {last_taken}")
        check_ended_copies(env, conn, pushes[conn], taken[conn], f"{text}, connection {conn}")
        cocotb.log.info("%s: connection %d resyncs at cycles %s", text, conn,
                        [c for _, c in sent(env, conn, lay.PT_RESYNC)])
    entries = [entry[:4] for entry in await bus.error_queue()]
    cocotb.log.info("%s: error queue %s", text, entries)
    written = {(code, conn, psn, rsn) for code, conn, psn, rsn in entries}
    for peer in peers:
        conn = peer.conn
        expected = {(reg.EQ_RESYNC_SENT, conn, p.header.psn, p.header.rsn) for p in pushes[conn]}
        mine = {entry for entry in written if entry[1] == conn}
        sent_psns = {p.header.psn for p, _ in sent(env, conn, lay.PT_RESYNC)}
        sent_entries = {entry for entry in expected if entry[2] in sent_psns}
        env.model.check(mine == sent_entries, f"{text}: error-queue entries of connection {conn} "
                        f"{sorted(mine)}, expected one EQ_RESYNC_SENT for each resync sent, "
                        f"{sorted(sent_entries)}")
    env.model.check(len(entries) == len(written), f"{text}: error queue repeats entries: "
                    f"{entries}")
    env.model.assert_clean()

    # Set every connection up again and push on it
    for index, peer in enumerate(peers):
        env.model.tear_down("peer", peer.peer_id)
        peer = peers[index] = await connect(env, peer.conn)
        packets = [packet for packet, _ in await push(env, peer, 2, length=11)]
        for packet in packets:
            delivered(env, peer, packet)
        txns = [succeeds(env, peer, packet) for packet in packets]
        end = packets[-1].header.psn + 1
        await deliver(env, rx, [ack(peer, end, end, packets[-1].header.t1)],
                      f"ACK of both pushes on connection {peer.conn} after the new set-up")
        await wait_completed(env, txns, f"the pushes on connection {peer.conn}")
    await end_checks(env)

# CIE NACKs while lost pushes are resent

DEEP_PUSHES = 24

# Push named by the first CIE NACK in each round, and by the second
DEEP_FIRST_ENDED = (18, 19, 20)
DEEP_SECOND_ENDED = 21

# Push answered RNR ahead of the CIE NACKs, and its retry delay in us
DEEP_RNR_PUSH = 8
DEEP_RNR_US = 200

# Cycles from the EACK to the RNR NACK (2.5 us), and between the NACKs
DEEP_NACK_CYCLES = 1000
DEEP_NACK_GAP = 40

# Cycles after the EACK in which the resends are watched, about 40 us
DEEP_WATCH_CYCLES = 16_000

# Cycles after a NACK in which a paced header built before it may still leave, 128 ns
PACED_HEADER_CYCLES = 52


def late_copies(env, conn, psn, taken):
    """Copies of a PSN that left later than a header built before the NACK may leave.

    Cycles in which the stream carried another packet are not counted.
    """
    late = []
    for packet, cycle in sent(env, conn, lay.PT_PUSH, psn, after=taken):
        others = sum(1 for name, p, c in env.tx_watch.sent if taken < c < cycle)
        if cycle - taken - others > PACED_HEADER_CYCLES:
            late.append((packet.header.attempt, cycle - taken))
    return late


async def ended_during_resends(env, rx, conn, first_ended):
    """Lose pushes 1 to 22 of 24 and cut the window to half a packet, then send an RNR NACK
    for push 8 and CIE NACKs for two later pushes while the resends run."""
    text = f"connection {conn}, CIE NACKs for pushes {first_ended} and {DEEP_SECOND_ENDED}"
    peer = await connect(env, conn, fabric=1, endpoint=TARGET_MAX)
    pushes = await push(env, peer, DEEP_PUSHES, length=11)
    copies = [packet for packet, _ in pushes]
    head, newest = copies[0], copies[-1]
    base = head.header.psn
    for packet in (head, newest):
        delivered(env, peer, packet)

    # Report the first push and the newest received, 500 ns after the newest left
    while since(env.loop.now_ns() % lay.TIME_MOD, newest.header.t1) < 500:
        await wait_cycles(env, 1)
    _, reported = await deliver(env, rx, [ack(peer, base + 1, base, newest.header.t1,
                                              rcv_bitmap=1 << (DEEP_PUSHES - 2))],
                                f"{text}: EACK with rcv_base {base + 1}, ack_base {base} and the "
                                f"bit of push {DEEP_PUSHES - 1}, echoing it")

    # Answer one push RNR, then end two later ones by CIE NACKs
    waiting, first, second = (copies[DEEP_RNR_PUSH], copies[first_ended],
                              copies[DEEP_SECOND_ENDED])
    for packet in (waiting, first, second):
        delivered(env, peer, packet)
    txn_of(env, peer, first).expected = (lay.ST_CIE, 77, 11)
    txn_of(env, peer, second).expected = (lay.ST_CIE, 78, 11)
    nacks = [nack(peer, lay.NK_RNR, waiting, 0, delay=DEEP_RNR_US),
             nack(peer, lay.NK_CIE, first, 0, code=77),
             nack(peer, lay.NK_CIE, second, 0, code=78)]
    for index, packet in enumerate(nacks):
        env.feed.inject(packet, cycle=reported + DEEP_NACK_CYCLES + index * DEEP_NACK_GAP)
    taken = [await wait_taken(env, rx, packet, DEEP_NACK_CYCLES + 400, f"{text}: NACK {index}")
             for index, packet in enumerate(nacks)]
    cocotb.log.info("%s: NACKs taken %s cycles after the EACK", text,
                    [cycle - reported for cycle in taken])

    # Watch the resends until the last lost push is resent
    last_lost = copies[DEEP_PUSHES - 2].header.psn
    while (len(sent(env, conn, lay.PT_PUSH, last_lost)) < 2
           and env.loop.cycle - reported < DEEP_WATCH_CYCLES):
        await wait_cycles(env, 50)
    await wait_cycles(env, 800)
    resends = [(p.header.psn - base, p.header.attempt, c - taken[1])
               for p, c in sent(env, conn, lay.PT_PUSH, after=reported)]
    cocotb.log.info("%s: pushes sent after the EACK (push, attempt, cycles after the first CIE "
                    "NACK) %s", text, resends)
    cocotb.log.info("%s: resyncs (push, cycles after the first CIE NACK) %s", text,
                    [(p.header.psn - base, c - taken[1]) for p, c in sent(env, conn,
                                                                          lay.PT_RESYNC)])
    for packet, cycle, index in ((first, taken[1], first_ended),
                                 (second, taken[2], DEEP_SECOND_ENDED)):
        late = late_copies(env, conn, packet.header.psn, cycle)
        env.model.check(not late, f"{text}: push {index} (PSN {packet.header.psn}) copies "
                        f"(attempt, cycles after its NACK) {late}, expected none after a header "
                        f"built before the NACK")

    # Tear the connection down before the retry is due
    txns = [txn_of(env, peer, packet) for packet in copies]
    await tear_down(env, [conn], text)
    await wait_completed(env, txns, f"{text}: the torn-down pushes")
    env.model.tear_down("peer", peer.peer_id)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cie_nack_during_deep_resends(dut):
    """While 22 lost pushes are resent one per pacing interval and an RNR retry waits, CIE
    NACKs for push 18, 19 or 20 and then for push 21 end their pushes: no copy of either
    leaves after its NACK beyond a header already built."""
    env, rx = await start(dut, 6605)
    await set_params(env, rto_min=PARAM_MAX, probe_min=PARAM_MAX, lost_nack_timeout=PARAM_MAX,
                     reorder_window=100, rue_cwnd_min=HALF_PACKET)
    bus = env.regs["u"]
    gain = await bus.read_ok(reg.RUE_GAIN)
    await bus.write_ok(reg.RUE_INCREASE, 0xFFFF << 16)
    await bus.write_ok(reg.RUE_GAIN, gain & 0xFFFF0000 | 0xFFFF)
    for index, first_ended in enumerate(DEEP_FIRST_ENDED):
        await ended_during_resends(env, rx, 144 + index, first_ended)
    env.model.assert_clean()
    await end_checks(env)


# Pytest entries, one build of the single-instance harness for this module

# Known issues: these fail on the design as it stands
KNOWN_ISSUES = {
    "test_cie_nack_paced_resend": "on a connection paced at 3,040 ns, a CIE NACK taken 9 to 28 "
        "cycles before the timeout resend leaves at its pacing time lets the push copy leave at "
        "that time, 9 to 28 cycles after the NACK, and the resync waits one more interval "
        "(7 of 16 leads)",
}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


TESTS = [
    "test_cie_nack_after_back",
    "test_cie_nack_after_back_lost_nack",
    "test_cie_nack_unreported",
    "test_cie_nack_retry_limit",
    "test_cie_nack_on_rnr_retry",
    "test_rnr_nack_of_attempt_7",
    "test_cie_nack_behind_open_push",
    "test_teardown_after_cie_nack",
    "test_cie_nack_before_resend",
    "test_cie_nack_middle_of_rnr_queue",
    "test_cie_nack_receipt_replaced",
    "test_probe_after_send",
    "test_timeout_behind_reorder_window",
    "test_timeout_behind_lost_nack_time",
    "test_eack_frees_behind_head",
    "test_two_retry_receipts",
    "test_nack_rate_time_bit31_clear",
    "test_nack_rate_time_bit31_set",
    "test_nack_rate_before_first_ack",
    "test_rnr_nack_burst_rate",
    "test_cie_nack_retx_limit",
    "test_cie_nack_retx_limit_7",
    "test_cie_nacks_resyncs_lost",
    "test_cie_nack_before_probe",
    "test_cie_nack_paced_resend",
    "test_cie_nack_stale",
    "test_cie_nacks_then_teardown",
    "test_cie_nack_during_deep_resends",
]


@pytest.mark.parametrize("testcase", [known(name) for name in TESTS])
def test_sender_recovery(testcase):
    run_harness("test_sender_recovery", "tb_single", "top_sender_recovery", testcase, 256)
