"""Retry receipts against a scripted peer"""

import sys
import warnings
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402

from env.harness import known_issue, run_harness  # noqa: E402
from test_findings import FREE_MARGIN, set_params  # noqa: E402
from test_lossy import Peer  # noqa: E402
from test_review import wait_state, wait_until  # noqa: E402
from test_sender_recovery import (CYCLE_NS, PARAM_MAX, RETX_LIMIT_MAX, TIMER_SLACK_NS,  # noqa: E402
                                  ack, check_error_queue, check_only_resync_held,
                                  check_prompt_completion, check_resync_resends, connect, deliver,
                                  delivered, end_checks, free_descriptors, nack, push, sent, since,
                                  start, succeeds, txn_of, wait_completed, wait_cycles)
from test_top import CFG  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

RTO_NS = 3000

# Silence after the receipts, several retransmit timeouts long
SILENCE_NS = 20_000


# Shared steps


async def begin(dut, seed):
    env, rx = await start(dut, seed)
    await set_params(env, rto_min=RTO_NS, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX)
    return env, rx


async def connect_at(env, conn, ordered=False, psn=0):
    """Set up a connection whose far end the test plays, sending from a chosen data PSN."""
    peer_id = 0x100 + conn
    env.model_set_up("u", conn, peer_id, ordered, "peer", send_psns=(psn, 0))
    env.wire.forget_flow("peer", peer_id)
    env.model.set_up("peer", peer_id, conn, ordered, "u")
    await env.regs["u"].set_up(conn, peer_id, ordered, initial=(psn, 0, 0, 0))
    cocotb.log.info("%s connection %d set up with peer %#x, first PSN %#x",
                    "ordered" if ordered else "unordered", conn, peer_id, psn)
    return Peer(env, conn, peer_id)


def copy_of(env, conn, psn, attempt):
    copies = [p for p, _ in sent(env, conn, lay.PT_PUSH, psn) if p.header.attempt == attempt]
    return copies[0] if copies else None


def copies_since(env, conn, psn, cycle, attempts):
    """Push copies of the given attempts sent after a cycle, as (attempt, cycle)."""
    return [(p.header.attempt, c) for p, c in sent(env, conn, lay.PT_PUSH, psn,
                                                  after=cycle + FREE_MARGIN)
            if p.header.attempt in attempts]


def taken_at(rx, packet):
    """Receive time and cycle of a packet the block took."""
    return [(rx_ns, cycle) for _, p, rx_ns, cycle in rx.seen if p is packet][0]


async def answer_rnr(env, rx, groups):
    """Report the pushes of each group received, answer the chosen ones RNR, all in one burst,
    and wait for their retries.

    A group is (peer, first copies, indices answered RNR, indices whose retry the peer's ULP
    takes). Returns the retries of attempt 1 of each group, None where not answered RNR.
    """
    packets = []
    for peer, firsts, rnr, _ in groups:
        for packet in firsts:
            delivered(env, peer, packet)
        base, end = firsts[0].header.psn, firsts[-1].header.psn + 1
        packets.append(ack(peer, end, base, firsts[-1].header.t1))
        packets += [nack(peer, lay.NK_RNR, firsts[index], 0, delay=1) for index in rnr]
    await deliver(env, rx, packets, f"BACKs reporting {len(groups)} connections received, then "
                  f"{len(packets) - len(groups)} RNR NACKs of attempt 0")

    def missing():
        return [(peer.conn, index) for peer, firsts, rnr, _ in groups for index in rnr
                if not copy_of(env, peer.conn, firsts[index].header.psn, 1)]

    await wait_until(env, lambda: not missing(), 8000, "retries of attempt 1", step=5)
    result = []
    for peer, firsts, rnr, accepted in groups:
        retries = [None] * len(firsts)
        for index in rnr:
            retries[index] = copy_of(env, peer.conn, firsts[index].header.psn, 1)
            if index in accepted:
                delivered(env, peer, retries[index], retry=1)
        cocotb.log.info("connection %d: retries of PSNs %s sent", peer.conn,
                        [r.header.psn for r in retries if r])
        result.append(retries)
    return result


async def first_retries(env, rx, peer, count, rnr=None, accepted=None, length=256):
    """Send pushes, report them received, answer the chosen ones RNR and wait for their retries.

    The peer's ULP takes the retries listed in accepted, by default every one. Returns the first
    copies and the retries of attempt 1.
    """
    firsts = [p for p, _ in await push(env, peer, count, length)]
    rnr = range(count) if rnr is None else rnr
    accepted = rnr if accepted is None else accepted
    (retries,) = await answer_rnr(env, rx, [(peer, firsts, rnr, accepted)])
    return firsts, retries


async def check_level(env, expected, text):
    level = await free_descriptors(env)
    cocotb.log.info("%s: DESC_LEVEL %d of %d", text, level, CFG.pool)
    env.model.check(level == expected, f"{text}: DESC_LEVEL {level}, expected {expected}")


def check_not_resent(env, conn, psn, cycle, attempts, text):
    again = copies_since(env, conn, psn, cycle, attempts)
    env.model.check(not again, f"{text}: PSN {psn} copies (attempt, cycle) {again} sent after "
                    f"cycle {cycle}")


def log_pushes(env, conn):
    cocotb.log.info("pushes sent (PSN, attempt, cycle): %s", [
        (p.header.psn, p.header.attempt, cycle) for p, cycle in sent(env, conn, lay.PT_PUSH)])


async def acknowledge_all(env, rx, peer, firsts, echo_t1, text):
    """Acknowledge every push and wait for their completions."""
    txns = [succeeds(env, peer, packet) for packet in firsts]
    end = firsts[-1].header.psn + 1
    await deliver(env, rx, [ack(peer, end, end, echo_t1)], f"{text}: ACK of every push")
    await wait_completed(env, txns, text)


# Send both receipts


async def receipt_burst(env, rx, conns, count, text):
    """Retries of count pushes on each connection, then one ACK per retry on consecutive cycles,
    each with that retry's receipt. Every retry is freed and none is sent again."""
    groups = []
    for conn in conns:
        peer = await connect(env, conn)
        firsts = [p for p, _ in await push(env, peer, count)]
        groups.append((peer, firsts, range(count), range(count)))
    retries = await answer_rnr(env, rx, groups)
    rounds = [(peer, firsts, each) for (peer, firsts, _, _), each in zip(groups, retries)]
    await wait_cycles(env, 40)

    # Send one receipt per ACK
    acks = []
    for index in range(count):
        for peer, firsts, retries in rounds:
            retry = retries[index]
            acks.append(ack(peer, firsts[-1].header.psn + 1, firsts[0].header.psn,
                            retry.header.t1, receipt=(retry.header.psn, 1)))
    _, taken = await deliver(env, rx, acks, f"{text}: {len(acks)} ACKs with one receipt each")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool, f"{text}: 1,000 cycles after the receipts")

    # Stay silent past the timeouts
    await wait_cycles(env, int(SILENCE_NS / CYCLE_NS))
    for peer, firsts, retries in rounds:
        log_pushes(env, peer.conn)
        for retry in retries:
            check_not_resent(env, peer.conn, retry.header.psn, taken, (0, 1), text)
    env.model.assert_clean()

    for peer, firsts, retries in rounds:
        await acknowledge_all(env, rx, peer, firsts, retries[-1].header.t1, text)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_four_retry_receipts(dut):
    """Four ACKs on consecutive cycles, each with the receipt of another retry, free all four
    retries, and none is sent again."""
    env, rx = await begin(dut, 7101)
    await receipt_burst(env, rx, [70], 4, "four receipts")
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_many_retry_receipts(dut):
    """The same with 16 retries of one connection, then with two retries on each of eight
    connections, more receipts than the follow-ups that loss recovery keeps waiting."""
    env, rx = await begin(dut, 7107)
    await receipt_burst(env, rx, [77], 16, "16 receipts on one connection")
    await receipt_burst(env, rx, range(80, 88), 2, "two receipts on each of eight connections")
    await receipt_burst(env, rx, range(90, 106), 4, "four receipts on each of 16 connections")
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_many_nacks_of_retries(dut):
    """RNR NACKs of 32 retries on 16 connections, on consecutive cycles, free all 32, so only
    the 32 new retries hold descriptors, and their receipts then free those."""
    env, rx = await begin(dut, 7115)
    text = "32 NACKs of retries"
    groups = []
    for conn in range(120, 136):
        peer = await connect(env, conn)
        firsts = [p for p, _ in await push(env, peer, 2)]
        groups.append((peer, firsts, range(2), range(2)))
    retries = [retry for each in await answer_rnr(env, rx, groups) for retry in each]
    peers = [peer for peer, _, _, _ in groups for _ in range(2)]
    await wait_cycles(env, 40)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_RNR, retry, 1, delay=1)
                                       for peer, retry in zip(peers, retries)],
                             f"{text}: RNR NACKs of attempt 1")

    def second(peer, retry):
        return copy_of(env, peer.conn, retry.header.psn, 2)

    await wait_until(env, lambda: all(second(p, r) for p, r in zip(peers, retries)), 8000,
                     f"{text}: retries of attempt 2", step=5)
    again = [second(p, r) for p, r in zip(peers, retries)]
    for peer, packet in zip(peers, again):
        delivered(env, peer, packet, retry=1)
    await wait_cycles(env, 200)
    await check_level(env, CFG.pool - len(again), f"{text}, retries of attempt 2 out")

    # Free the new retries
    pushes = {peer.conn: firsts for peer, firsts, _, _ in groups}
    acks = []
    for peer, packet in zip(peers, again):
        firsts = pushes[peer.conn]
        acks.append(ack(peer, firsts[-1].header.psn + 1, firsts[0].header.psn, packet.header.t1,
                        receipt=(packet.header.psn, 2)))
    _, receipts = await deliver(env, rx, acks, f"{text}: ACKs with the receipts of attempt 2")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool, f"{text}, after the receipts")
    await wait_cycles(env, int(SILENCE_NS / CYCLE_NS))
    for peer, retry in zip(peers, retries):
        check_not_resent(env, peer.conn, retry.header.psn, taken, (0, 1), text)
        check_not_resent(env, peer.conn, retry.header.psn, receipts, (2,), text)
    env.model.assert_clean()

    for peer, firsts, _, _ in groups:
        await acknowledge_all(env, rx, peer, firsts, firsts[-1].header.t1, text)
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipts_after_timeout(dut):
    """Receipts that arrive after the retransmit timeout has begun to resend the retries free
    every retry, with 4 and with 12 retries, and none is sent again."""
    env, rx = await begin(dut, 7109)
    for conn, count in ((110, 4), (111, 12)):
        text = f"connection {conn}, {count} retries past their timeout"
        peer = await connect(env, conn)
        firsts, retries = await first_retries(env, rx, peer, count)
        first = retries[0].header.psn
        await wait_until(env, lambda: len(copies_since(env, conn, first, 0, (1,))) >= 2,
                         int(2 * RTO_NS / CYCLE_NS), f"{text}: resend of PSN {first}", step=5)
        await wait_cycles(env, 400)
        log_pushes(env, conn)

        # Send one receipt per ACK
        base, end = firsts[0].header.psn, firsts[-1].header.psn + 1
        _, taken = await deliver(env, rx, [
            ack(peer, end, base, retry.header.t1, receipt=(retry.header.psn, 1))
            for retry in retries], f"{text}: {count} ACKs with one receipt each")
        await wait_cycles(env, 1000)
        await check_level(env, CFG.pool, f"{text}, 1,000 cycles after the receipts")
        await wait_cycles(env, int(SILENCE_NS / CYCLE_NS))
        log_pushes(env, conn)
        for retry in retries:
            check_not_resent(env, conn, retry.header.psn, taken, (0, 1), text)
        env.model.assert_clean()

        await acknowledge_all(env, rx, peer, firsts, retries[-1].header.t1, text)
    await end_checks(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_receipt_at_the_timeout(dut):
    """A receipt taken from 60 cycles before to 60 cycles after its retry's retransmit timeout
    frees the retry exactly once, and no copy leaves after it."""
    env, rx = await begin(dut, 7116)
    timeout_cycles = int(RTO_NS / CYCLE_NS)
    for round_index, offset in enumerate(range(-60, 61, 6)):
        conn = 140 + round_index
        text = f"connection {conn}, receipt {offset} cycles from the timeout"
        peer = await connect(env, conn)
        firsts, (retry,) = await first_retries(env, rx, peer, 1)
        psn = retry.header.psn
        (sent_cycle,) = [c for p, c in sent(env, conn, lay.PT_PUSH, psn) if p is retry]
        await wait_cycles(env, sent_cycle + timeout_cycles + offset - env.loop.cycle)
        _, taken = await deliver(env, rx, [ack(peer, psn + 1, psn, retry.header.t1,
                                               receipt=(psn, 1))], f"{text}: receipt")
        await wait_cycles(env, 1000)
        copies = [c - sent_cycle for p, c in sent(env, conn, lay.PT_PUSH, psn)
                  if p.header.attempt == 1][1:]
        cocotb.log.info("%s: taken %d cycles after the retry, resends at %s", text,
                        taken - sent_cycle, copies)
        await check_level(env, CFG.pool, text)
        check_not_resent(env, conn, psn, taken, (0, 1), text)
        await acknowledge_all(env, rx, peer, firsts, retry.header.t1, text)
    await wait_cycles(env, int(SILENCE_NS / CYCLE_NS))
    await check_level(env, CFG.pool, "every round acknowledged")
    env.model.assert_clean()
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipts_behind_unreported_pushes(dut):
    """Receipts of two retries queued behind pushes the peer has not reported free both retries
    at once, with 2 and with 9 such pushes, and neither retry is sent again after the head
    moves."""
    env, rx = await start(dut, 7108)
    rto = 8000
    await set_params(env, rto_min=rto, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)
    for conn, unreported in ((78, 2), (79, 9)):
        text = f"connection {conn}, {unreported} unreported pushes ahead"
        peer = await connect(env, conn)
        firsts = [p for p, _ in await push(env, peer, unreported + 2)]
        base = firsts[0].header.psn
        answered = firsts[unreported:]
        bitmap = sum(1 << (unreported + index) for index in range(2))
        for packet in answered:
            delivered(env, peer, packet)
        await deliver(env, rx, [ack(peer, base, base, answered[-1].header.t1, rcv_bitmap=bitmap)]
                      + [nack(peer, lay.NK_RNR, packet, 0, delay=1) for packet in answered],
                      f"{text}: EACK reporting the last two received, then their RNR NACKs")
        await wait_until(env, lambda: all(copy_of(env, conn, p.header.psn, 1) for p in answered),
                         4000, f"{text}: retries of attempt 1", step=5)
        retries = [copy_of(env, conn, p.header.psn, 1) for p in answered]
        for retry in retries:
            delivered(env, peer, retry, retry=1)
        await wait_cycles(env, 40)

        # Send both receipts
        _, taken = await deliver(env, rx, [
            ack(peer, base, base, retry.header.t1, rcv_bitmap=bitmap,
                receipt=(retry.header.psn, 1)) for retry in retries],
            f"{text}: ACKs with the receipts of both retries")
        await wait_cycles(env, 1000)
        await check_level(env, CFG.pool - unreported, f"{text}, 1,000 cycles after the receipts")

        # Report the first pushes
        for packet in firsts[:unreported]:
            delivered(env, peer, packet)
            succeeds(env, peer, packet)
        end = firsts[-1].header.psn + 1
        await deliver(env, rx, [ack(peer, end, answered[0].header.psn, retries[-1].header.t1)],
                      f"{text}: ACK of the unreported pushes")
        await wait_cycles(env, 1000)
        await check_level(env, CFG.pool, f"{text}, head moved")
        await wait_cycles(env, int((rto + 2 * TIMER_SLACK_NS) / CYCLE_NS))
        log_pushes(env, conn)
        for retry in retries:
            check_not_resent(env, conn, retry.header.psn, taken, (0, 1), text)
        env.model.assert_clean()

        await acknowledge_all(env, rx, peer, firsts, retries[-1].header.t1, text)
    await end_checks(env)


# Receipts beside NACKs


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipt_after_rnr_nack(dut):
    """An RNR NACK of one retry and, at once, an ACK with the receipt of another free both
    retries. Only the new retry of the first is sent, once."""
    env, rx = await begin(dut, 7102)
    conn = 71
    peer = await connect(env, conn)
    firsts, (retry_a, retry_b) = await first_retries(env, rx, peer, 2)
    psn_a, psn_b = retry_a.header.psn, retry_b.header.psn
    base, end = psn_a, psn_b + 1
    await wait_cycles(env, 40)
    _, taken = await deliver(env, rx, [
        nack(peer, lay.NK_RNR, retry_a, 1, delay=1),
        ack(peer, end, base, retry_b.header.t1, receipt=(psn_b, 1))],
        f"RNR NACK of PSN {psn_a} attempt 1, then an ACK with the receipt of PSN {psn_b}")

    # Count the held descriptors
    await wait_until(env, lambda: copy_of(env, conn, psn_a, 2), 4000, "retry of attempt 2",
                     step=5)
    retry_a2 = copy_of(env, conn, psn_a, 2)
    delivered(env, peer, retry_a2, retry=1)
    await wait_cycles(env, 100)
    await check_level(env, CFG.pool - 1, "retry of attempt 2 in flight")

    # Free the new retry, then stay silent
    await deliver(env, rx, [ack(peer, end, base, retry_a2.header.t1, receipt=(psn_a, 2))],
                  f"ACK with the receipt of PSN {psn_a} attempt 2")
    await wait_cycles(env, int(SILENCE_NS / CYCLE_NS))
    log_pushes(env, conn)
    await check_level(env, CFG.pool, "after the receipt of attempt 2")
    check_not_resent(env, conn, psn_a, taken, (0, 1), "RNR NACK beside a receipt")
    check_not_resent(env, conn, psn_b, taken, (0, 1), "RNR NACK beside a receipt")
    count = len(copies_since(env, conn, psn_a, taken, (2,)))
    env.model.check(count == 1, f"retry of PSN {psn_a} attempt 2 sent {count} times, expected once")
    env.model.assert_clean()

    await acknowledge_all(env, rx, peer, firsts, retry_a2.header.t1, "RNR NACK beside a receipt")
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipt_after_cie_nack(dut):
    """A CIE NACK of one retry and, in the next cycle, an ACK with the receipt of another: the
    first push completes with CIE and is closed by a resync, and the second retry is freed."""
    env, rx = await begin(dut, 7103)
    conn = 72
    peer = await connect(env, conn)
    firsts, (retry_a, retry_b) = await first_retries(env, rx, peer, 2, length=11)
    psn_a, psn_b = retry_a.header.psn, retry_b.header.psn
    base, end = psn_a, psn_b + 1
    txn_a = txn_of(env, peer, retry_a)
    txn_a.expected = (lay.ST_CIE, 21, 11)
    await wait_cycles(env, 40)
    cie = nack(peer, lay.NK_CIE, retry_a, 1, code=21)
    await deliver(env, rx, [cie, ack(peer, end, base, retry_b.header.t1, receipt=(psn_b, 1))],
                  f"CIE NACK of PSN {psn_a} attempt 1, code 21, then an ACK with the receipt of "
                  f"PSN {psn_b}")
    _, taken = taken_at(rx, cie)

    # Watch the resync
    text = "CIE NACK beside a receipt"
    await wait_cycles(env, int(10_000 / CYCLE_NS))
    log_pushes(env, conn)
    check_prompt_completion(env, txn_a, taken, lay.ST_CIE, 21, text)
    resyncs = sent(env, conn, lay.PT_RESYNC, psn_a)
    check_resync_resends(env, resyncs, taken, RTO_NS,
                         resyncs[0][0].header.t1 if resyncs else 0, text)
    check_not_resent(env, conn, psn_a, taken, range(8), text)
    check_not_resent(env, conn, psn_b, taken, range(8), text)
    await check_only_resync_held(env, text)
    env.model.assert_clean()

    # Acknowledge both PSNs
    txn_b = succeeds(env, peer, firsts[1])
    last_t1 = resyncs[-1][0].header.t1 if resyncs else retry_b.header.t1
    _, closed = await deliver(env, rx, [ack(peer, end, end, last_t1)], "ACK of both PSNs")
    await wait_completed(env, [txn_b], text)
    await wait_cycles(env, 2000)
    late = sent(env, conn, lay.PT_RESYNC, psn_a, after=closed + FREE_MARGIN)
    env.model.check(not late, f"{text}: resync sent at cycles {[c for _, c in late]} after the "
                    f"ACK of its PSN at cycle {closed}")
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, psn_a, retry_a.header.rsn)], text)
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_mixed_answers_to_retries(dut):
    """Four retries answered in one burst by an RNR NACK, a CIE NACK, an ACK with a receipt
    repeated in a second ACK, and another RNR NACK: each retry is freed, the two new retries
    are sent once each, and the CIE push is closed by a resync."""
    env, rx = await begin(dut, 7110)
    conn = 112
    text = "mixed answers"
    peer = await connect(env, conn)
    firsts, retries = await first_retries(env, rx, peer, 4, length=11)
    retry_a, retry_b, retry_c, retry_d = retries
    base, end = firsts[0].header.psn, firsts[-1].header.psn + 1
    txn_b = txn_of(env, peer, retry_b)
    txn_b.expected = (lay.ST_CIE, 33, 11)
    await wait_cycles(env, 40)
    receipt = (retry_c.header.psn, 1)
    first = nack(peer, lay.NK_RNR, retry_a, 1, delay=1)
    await deliver(env, rx, [
        first,
        nack(peer, lay.NK_CIE, retry_b, 1, code=33),
        ack(peer, end, base, retry_c.header.t1, receipt=receipt),
        ack(peer, end, base, retry_c.header.t1, receipt=receipt),
        nack(peer, lay.NK_RNR, retry_d, 1, delay=1)],
        f"{text}: RNR NACK, CIE NACK, two ACKs with one receipt, RNR NACK")
    _, taken = taken_at(rx, first)

    # Count the held descriptors
    psn_a, psn_b, psn_c, psn_d = (r.header.psn for r in retries)
    await wait_until(env, lambda: copy_of(env, conn, psn_a, 2) and copy_of(env, conn, psn_d, 2),
                     4000, f"{text}: retries of attempt 2", step=5)
    again = [copy_of(env, conn, psn, 2) for psn in (psn_a, psn_d)]
    for packet in again:
        delivered(env, peer, packet, retry=1)
    await wait_cycles(env, 100)
    resyncs = sent(env, conn, lay.PT_RESYNC, psn_b)
    env.model.check(resyncs, f"{text}: no resync for PSN {psn_b}")
    await check_level(env, CFG.pool - 3, f"{text}, two retries of attempt 2 and a resync out")

    # Free the new retries, then stay silent
    await deliver(env, rx, [ack(peer, end, base, packet.header.t1, receipt=(packet.header.psn, 2))
                            for packet in again], f"{text}: ACKs with the receipts of attempt 2")
    await wait_cycles(env, 400)
    await check_level(env, CFG.pool - 1, f"{text}, only the resync out")
    await wait_cycles(env, int(10_000 / CYCLE_NS))
    log_pushes(env, conn)
    for psn in (psn_a, psn_d):
        check_not_resent(env, conn, psn, taken, (0, 1), text)
        count = len(copies_since(env, conn, psn, taken, (2,)))
        env.model.check(count == 1, f"{text}: retry of PSN {psn} attempt 2 sent {count} times, "
                        "expected once")
    for psn in (psn_b, psn_c):
        check_not_resent(env, conn, psn, taken, range(8), text)
    env.model.check(txn_b.completion is None, f"{text}: CIE push completed before the push ahead")
    env.model.assert_clean()

    # Acknowledge every PSN
    txns = [succeeds(env, peer, firsts[index]) for index in (0, 2, 3)]
    resyncs = sent(env, conn, lay.PT_RESYNC, psn_b)
    await deliver(env, rx, [ack(peer, end, end, resyncs[-1][0].header.t1)], f"{text}: ACK of all")
    await wait_completed(env, txns + [txn_b], text)
    await check_error_queue(env, [(reg.EQ_RESYNC_SENT, conn, psn_b, retry_b.header.rsn)], text)
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rnr_nacks_of_first_copies(dut):
    """RNR NACKs of four first copies on consecutive cycles, with no ACK, free all four copies,
    because each NACK names its PSN. Receipts of the retries then free those."""
    env, rx = await begin(dut, 7111)
    conn = 113
    text = "NACKs of first copies"
    peer = await connect(env, conn)
    firsts = [p for p, _ in await push(env, peer, 4)]
    for packet in firsts:
        delivered(env, peer, packet)
    await wait_cycles(env, 40)
    _, taken = await deliver(env, rx, [nack(peer, lay.NK_RNR, packet, 0, delay=1)
                                       for packet in firsts], f"{text}: four RNR NACKs, no ACK")
    await wait_until(env, lambda: all(copy_of(env, conn, p.header.psn, 1) for p in firsts), 4000,
                     f"{text}: retries of attempt 1", step=5)
    retries = [copy_of(env, conn, p.header.psn, 1) for p in firsts]
    for retry in retries:
        delivered(env, peer, retry, retry=1)
    await wait_cycles(env, 100)
    await check_level(env, CFG.pool - 4, f"{text}, four retries out")

    # Send receipts with no base moved
    base = firsts[0].header.psn
    _, receipts = await deliver(env, rx, [
        ack(peer, base, base, retry.header.t1, receipt=(retry.header.psn, 1))
        for retry in retries], f"{text}: four ACKs with one receipt each")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool, f"{text}, after the receipts")
    await wait_cycles(env, int(SILENCE_NS / CYCLE_NS))
    log_pushes(env, conn)
    for packet in firsts:
        check_not_resent(env, conn, packet.header.psn, taken, (0,), text)
        check_not_resent(env, conn, packet.header.psn, receipts, (1,), text)
    env.model.assert_clean()

    await acknowledge_all(env, rx, peer, firsts, retries[-1].header.t1, text)
    await end_checks(env)


async def long_list(env, rx, peer, text, stages=3, kept=7):
    """Stages of kept pushes the peer never reports, each followed by one push that it reports
    received and answers RNR, so each retry lies behind the kept pushes of every stage.

    Returns the pushes, the answered ones, their retries and the EACK bitmap reporting them.
    """
    conn = peer.conn
    pushes, answered, retries = [], [], []
    for stage in range(stages):
        pushes += [p for p, _ in await push(env, peer, kept + 1)]
        answered.append(pushes[-1])
        delivered(env, peer, pushes[-1])
        base = pushes[0].header.psn
        bitmap = sum(1 << (packet.header.psn - base) for packet in answered)
        await deliver(env, rx, [ack(peer, base, base, pushes[-1].header.t1, rcv_bitmap=bitmap),
                                nack(peer, lay.NK_RNR, pushes[-1], 0, delay=1)],
                      f"{text}: EACK reporting PSN {pushes[-1].header.psn}, then its RNR NACK")
        psn = pushes[-1].header.psn
        await wait_until(env, lambda: copy_of(env, conn, psn, 1), 4000,
                         f"{text}: retry of PSN {psn}", step=5)
        retries.append(copy_of(env, conn, psn, 1))
        delivered(env, peer, retries[-1], retry=1)
    return pushes, answered, retries, bitmap


async def long_list_parameters(env, rto):
    await set_params(env, rto_min=rto, retx_limit=RETX_LIMIT_MAX, probe_min=PARAM_MAX,
                     lost_nack_timeout=PARAM_MAX, reorder_window=PARAM_MAX)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipts_across_a_long_list(dut):
    """Retries placed 8, 16 and 24 deep in the send order, each behind seven pushes the peer
    has not reported, are freed by receipts in consecutive ACKs taken in another order."""
    env, rx = await start(dut, 7112)
    rto = 20_000
    await long_list_parameters(env, rto)
    conn = 114
    text = "long send order"
    peer = await connect(env, conn)
    pushes, answered, retries, bitmap = await long_list(env, rx, peer, text)
    base = pushes[0].header.psn
    await wait_cycles(env, 100)
    unreported = len(pushes) - len(answered)
    await check_level(env, CFG.pool - unreported - 3, f"{text}, three retries out")

    # Send receipts out of order
    order = [retries[2], retries[0], retries[1]]
    _, taken = await deliver(env, rx, [
        ack(peer, base, base, retry.header.t1, rcv_bitmap=bitmap, receipt=(retry.header.psn, 1))
        for retry in order], f"{text}: ACKs with the receipts of PSNs "
        f"{[r.header.psn for r in order]}")
    await wait_cycles(env, 2000)
    await check_level(env, CFG.pool - unreported, f"{text}, 2,000 cycles after the receipts")

    # Report the other pushes
    for packet in pushes:
        if packet not in answered:
            delivered(env, peer, packet)
    end = pushes[-1].header.psn + 1
    await deliver(env, rx, [ack(peer, end, base, retries[-1].header.t1)],
                  f"{text}: BACK reporting every push received")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool, f"{text}, every push reported")
    await wait_cycles(env, int((rto + 2 * TIMER_SLACK_NS) / CYCLE_NS))
    log_pushes(env, conn)
    for retry in retries:
        check_not_resent(env, conn, retry.header.psn, taken, (0, 1), text)
    env.model.assert_clean()

    await acknowledge_all(env, rx, peer, pushes, retries[-1].header.t1, text)
    await end_checks(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_teardown_behind_receipts(dut):
    """A teardown 0 to 200 cycles after receipts for retries deep in the send order ends every
    push TORN_DOWN and gives every descriptor back, and the connection set up again works."""
    env, rx = await start(dut, 7113)
    await long_list_parameters(env, 20_000)
    bus = env.regs["u"]
    for conn, delay in ((115, 0), (116, 40), (117, 200)):
        text = f"connection {conn}, teardown {delay} cycles after the receipts"
        peer = await connect(env, conn)
        pushes, _, retries, bitmap = await long_list(env, rx, peer, text)
        base = pushes[0].header.psn
        await wait_cycles(env, 40)
        await deliver(env, rx, [
            ack(peer, base, base, retry.header.t1, rcv_bitmap=bitmap,
                receipt=(retry.header.psn, 1)) for retry in reversed(retries)],
            f"{text}: ACKs with the receipts of the retries, last first")

        # Tear down while the walks run
        await wait_cycles(env, delay)
        env.model.tearing_down("u", conn)
        await bus.tear_down(conn)
        await wait_state(env, "u", conn, lay.CONN_IDLE)
        env.model.tear_down("u", conn)
        env.model.tear_down("peer", peer.peer_id)
        txns = [txn_of(env, peer, packet) for packet in pushes]
        await wait_completed(env, txns, text)
        statuses = {lay.STATUS_NAMES[t.completion.status] for t in txns}
        cocotb.log.info("%s: pushes completed %s", text, statuses)
        env.model.check(statuses == {"TORN_DOWN"}, f"{text}: pushes completed {statuses}")
        await wait_cycles(env, 1000)
        await check_level(env, CFG.pool, f"{text}, connection IDLE")

        # Set the connection up again
        peer = await connect(env, conn)
        again = [p for p, _ in await push(env, peer, 2)]
        for packet in again:
            delivered(env, peer, packet)
        await acknowledge_all(env, rx, peer, again, again[-1].header.t1, f"{text}, set up again")
        await wait_cycles(env, 1000)
        await check_level(env, CFG.pool, f"{text}, set up again and acknowledged")
        env.model.assert_clean()
    await end_checks(env)


# Receipts of other attempts


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipt_of_older_attempt(dut):
    """A repeated NACK and a receipt for an earlier attempt free nothing, so the retry is resent
    at its timeout, and the receipt of the retry's own attempt then frees it."""
    env, rx = await begin(dut, 7104)
    conn = 73
    peer = await connect(env, conn)
    firsts, (retry_a,) = await first_retries(env, rx, peer, 1)
    psn = retry_a.header.psn
    end = psn + 1
    await wait_cycles(env, 40)
    await deliver(env, rx, [nack(peer, lay.NK_RNR, retry_a, 1, delay=1)],
                  f"RNR NACK of PSN {psn} attempt 1")
    await wait_until(env, lambda: copy_of(env, conn, psn, 2), 4000, "retry of attempt 2", step=5)
    retry_a2 = copy_of(env, conn, psn, 2)
    delivered(env, peer, retry_a2, retry=1)
    await wait_cycles(env, 100)
    await check_level(env, CFG.pool - 1, "retry of attempt 2 in flight, attempt 1 NACKed")

    # Repeat the NACK and receipt of attempt 1
    await deliver(env, rx, [nack(peer, lay.NK_RNR, retry_a, 1, delay=1),
                            ack(peer, end, psn, retry_a2.header.t1, receipt=(psn, 1))],
                  f"RNR NACK of attempt 1 again, then an ACK with the receipt of PSN {psn} "
                  "attempt 1")
    await wait_cycles(env, 400)
    await check_level(env, CFG.pool - 1, "after the receipt of attempt 1")

    # Wait for the timeout resend
    limit_ns = 3 * RTO_NS
    start_cycle = env.loop.cycle
    while (len([p for p, _ in sent(env, conn, lay.PT_PUSH, psn) if p.header.attempt == 2]) < 2
           and env.loop.cycle - start_cycle < limit_ns / CYCLE_NS):
        await wait_cycles(env, 10)
    copies = [p for p, _ in sent(env, conn, lay.PT_PUSH, psn) if p.header.attempt == 2]
    log_pushes(env, conn)
    later = [p.header.attempt for p, _ in sent(env, conn, lay.PT_PUSH, psn) if p.header.attempt > 2]
    env.model.check(not later, f"attempts {later} sent after a repeated NACK of attempt 1")
    if len(copies) < 2:
        env.model.check(False, f"retry of attempt 2 not resent within {limit_ns} ns after the "
                        f"receipt of attempt 1, expected at its timeout of {RTO_NS} ns")
        resend = retry_a2
    else:
        resend = copies[1]
        gap = since(resend.header.t1, retry_a2.header.t1)
        cocotb.log.info("retry of attempt 2 resent %d ns after it left", gap)
        env.model.check(RTO_NS <= gap <= RTO_NS + TIMER_SLACK_NS, f"retry of attempt 2 resent "
                        f"{gap} ns after it left, expected at its timeout of {RTO_NS} ns")

    # Send the receipt of attempt 2
    _, taken = await deliver(env, rx, [ack(peer, end, psn, resend.header.t1, receipt=(psn, 2))],
                             f"ACK with the receipt of PSN {psn} attempt 2")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool, "after the receipt of attempt 2")
    await wait_cycles(env, int(SILENCE_NS / CYCLE_NS))
    check_not_resent(env, conn, psn, taken, range(8), "receipt of attempt 2")
    env.model.assert_clean()

    await acknowledge_all(env, rx, peer, firsts, resend.header.t1, "receipt of attempt 2")
    await end_checks(env)


# Receipts beside order-wait NACKs


def order_wait(peer, packet):
    h = packet.header
    return peer.header(lay.PT_NACK, nack_kind=lay.NK_ORDER_WAIT, psn=h.psn, rsn=h.rsn,
                       itt_idx=h.itt_idx, attempt=h.attempt, code=lay.PT_PUSH)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipt_beside_order_wait(dut):
    """On an ordered connection the peer accepts the retry of its blocker and refuses the
    retries behind it. The receipt frees the first, and each refused copy is held for RTO_MIN
    after its order-wait NACK and then resent once. The NACK comes before or after the
    receipt, or two NACKs come on either side of it."""
    env, rx = await begin(dut, 7105)
    for conn, pattern in ((74, "NR"), (75, "RN"), (119, "NRN")):
        text = f"connection {conn}, order-wait NACKs and receipt in the order {pattern}"
        peer = await connect_at(env, conn, ordered=True)
        count = pattern.count("N") + 1
        firsts, retries = await first_retries(env, rx, peer, count, accepted=[0])
        psn_a = retries[0].header.psn
        base, end = psn_a, firsts[-1].header.psn + 1
        await wait_cycles(env, 40)
        receipt = ack(peer, end, base, retries[0].header.t1, receipt=(psn_a, 1))
        refusals = [order_wait(peer, retry) for retry in retries[1:]]
        queue = list(refusals)
        packets = [receipt if kind == "R" else queue.pop(0) for kind in pattern]
        await deliver(env, rx, packets, f"{text}: order-wait NACKs of PSNs "
                      f"{[r.header.psn for r in retries[1:]]} and the receipt of PSN {psn_a}")
        _, taken = taken_at(rx, receipt)
        await wait_cycles(env, 400)
        await check_level(env, CFG.pool - len(refusals), f"{text}, refused retries held")

        # Wait for each hold to end
        limit_ns = RTO_NS + 4 * TIMER_SLACK_NS
        for retry, refusal in zip(retries[1:], refusals):
            psn = retry.header.psn
            refused_ns, refused = taken_at(rx, refusal)
            await wait_until(env, lambda: copies_since(env, conn, psn, refused, (1,)),
                             int(limit_ns / CYCLE_NS), f"{text}: resend of PSN {psn}", step=5)
            resend = [p for p, c in sent(env, conn, lay.PT_PUSH, psn, after=refused + FREE_MARGIN)
                      if p.header.attempt == 1][0]
            held = since(resend.header.t1, refused_ns % lay.TIME_MOD)
            cocotb.log.info("%s: PSN %d resent %d ns after its NACK", text, psn, held)
            env.model.check(RTO_NS <= held <= RTO_NS + TIMER_SLACK_NS, f"{text}: PSN {psn} resent "
                            f"{held} ns after its order-wait NACK, expected after {RTO_NS} ns")
            delivered(env, peer, resend, retry=1)
        await wait_cycles(env, 400)
        log_pushes(env, conn)
        check_not_resent(env, conn, psn_a, taken, (0, 1), text)
        for retry, refusal in zip(retries[1:], refusals):
            count = len(copies_since(env, conn, retry.header.psn, taken_at(rx, refusal)[1], (1,)))
            env.model.check(count == 1, f"{text}: PSN {retry.header.psn} resent {count} times")
        env.model.assert_clean()

        await acknowledge_all(env, rx, peer, firsts, retries[-1].header.t1, text)
    await end_checks(env)


# Late receipts


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipt_behind_ack_base(dut):
    """A receipt in a duplicate or older ACK, for a PSN the acknowledged base has passed, frees
    nothing more, while later pushes hold descriptors."""
    env, rx = await begin(dut, 7106)
    conn = 76
    peer = await connect(env, conn)
    firsts, (retry_a, _) = await first_retries(env, rx, peer, 2, rnr=[0])
    psn_a = retry_a.header.psn
    end = firsts[-1].header.psn + 1
    await wait_cycles(env, 40)

    # Acknowledge the first push with its receipt
    txn_a = succeeds(env, peer, firsts[0])
    await deliver(env, rx, [ack(peer, end, psn_a + 1, retry_a.header.t1, receipt=(psn_a, 1))],
                  f"ACK of PSN {psn_a} with its receipt")
    await wait_completed(env, [txn_a], "the first push")
    await wait_cycles(env, 400)
    await check_level(env, CFG.pool, "first push acknowledged, second reported")

    # Repeat the receipt late
    later = [p for p, _ in await push(env, peer, 2)]
    await wait_cycles(env, 100)
    await check_level(env, CFG.pool - 2, "two later pushes in flight")
    await deliver(env, rx, [
        ack(peer, end, psn_a + 1, retry_a.header.t1, receipt=(psn_a, 1)),
        ack(peer, end, psn_a, retry_a.header.t1, receipt=(psn_a, 1))],
        f"duplicate ACK and older ACK, both with the receipt of PSN {psn_a}")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool - 2, "after the late receipts")
    env.model.assert_clean()

    # Acknowledge everything
    for packet in later:
        delivered(env, peer, packet)
    await acknowledge_all(env, rx, peer, firsts + later, later[-1].header.t1, "late receipts")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool, "every push acknowledged")
    await end_checks(env)


# Sequence wrap


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_receipts_across_psn_wrap(dut):
    """Receipts for four retries whose PSNs run across the wrap free all four, and a late
    receipt from an older ACK after the acknowledged base passed the wrap frees nothing more."""
    env, rx = await begin(dut, 7114)
    conn = 118
    text = "receipts across the wrap"
    peer = await connect_at(env, conn, psn=lay.SEQ_MOD - 2)
    firsts, retries = await first_retries(env, rx, peer, 4)
    base, end = firsts[0].header.psn, (firsts[-1].header.psn + 1) % lay.SEQ_MOD
    cocotb.log.info("%s: PSNs %s", text, [p.header.psn for p in firsts])
    await wait_cycles(env, 40)
    _, taken = await deliver(env, rx, [
        ack(peer, end, base, retry.header.t1, receipt=(retry.header.psn, 1))
        for retry in retries], f"{text}: four ACKs with one receipt each")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool, f"{text}, 1,000 cycles after the receipts")
    await wait_cycles(env, int(SILENCE_NS / CYCLE_NS))
    log_pushes(env, conn)
    for retry in retries:
        check_not_resent(env, conn, retry.header.psn, taken, (0, 1), text)
    await acknowledge_all(env, rx, peer, firsts, retries[-1].header.t1, text)

    # Repeat a receipt late
    later = [p for p, _ in await push(env, peer, 2)]
    await wait_cycles(env, 100)
    await check_level(env, CFG.pool - 2, f"{text}, two later pushes out")
    second = retries[1]
    await deliver(env, rx, [ack(peer, end, base, second.header.t1,
                                receipt=(second.header.psn, 1))],
                  f"{text}: older ACK with the receipt of PSN {second.header.psn}")
    await wait_cycles(env, 1000)
    await check_level(env, CFG.pool - 2, f"{text}, after the late receipt")
    env.model.assert_clean()
    for packet in later:
        delivered(env, peer, packet)
    await acknowledge_all(env, rx, peer, later, later[-1].header.t1, text)
    await end_checks(env)


# Pytest entries, one build of the single-instance harness for this module

# Known issues: these fail on the design as it stands
KNOWN_ISSUES = {}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


TESTS = [
    "test_four_retry_receipts",
    "test_many_retry_receipts",
    "test_many_nacks_of_retries",
    "test_receipts_after_timeout",
    "test_receipt_at_the_timeout",
    "test_receipts_behind_unreported_pushes",
    "test_receipt_after_rnr_nack",
    "test_receipt_after_cie_nack",
    "test_mixed_answers_to_retries",
    "test_rnr_nacks_of_first_copies",
    "test_receipts_across_a_long_list",
    "test_teardown_behind_receipts",
    "test_receipts_across_psn_wrap",
    "test_receipt_of_older_attempt",
    "test_receipt_beside_order_wait",
    "test_receipt_behind_ack_base",
]


@pytest.mark.parametrize("testcase", [known(name) for name in TESTS])
def test_retry_receipts(testcase):
    run_harness("test_retry_receipts", "tb_single", "top_retry_receipts", testcase, 256)
