"""Transaction sublayer unit tests against a Python model of its rules."""

import copy
import os
import sys
from pathlib import Path

import cocotb

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

from txn_bench import Bench  # noqa: E402
from txn_types import (  # noqa: E402
    CNT_STALE_ANSWER, CNT_STALE_TIMER, CONN_ACTIVE, CONN_ERROR, CONN_IDLE, CONN_RECLAIMING, CTX,
    DATA_WIN, DESC, EQ_RECLAIMED, ITT_COMPLETE, ITT_QUEUED, ITT_REPORTED, ITT_RESYNC_REPORTED,
    ITT_RESYNC_WAIT, ITT_SENT, NK_CIE, NK_RNR, OP_PULL, OP_PUSH, PT_PULL_DATA, PT_PUSH, RSP_CIE,
    RSP_RNR, RSP_SUCCESS, ST_CIE, ST_NOT_ACTIVE, ST_RECLAIMED, ST_RETRY_EXHAUSTED, ST_SUCCESS,
    ST_TORN_DOWN, TK_ACK, TK_RECLAIM, TK_RETX, TK_RNR,
    TTT_CLOSED, TTT_FREE, TTT_HELD, TTT_NACKED, TTT_PULL_QUEUED, TTT_RNR_WAIT, TTT_WITH_ULP,
    serial_lt, t1_before_eq)

from common import runner  # noqa: E402

MASK32 = 0xFFFFFFFF


def activate(bench, conn, ordered=False):
    ctl = bench.context(conn)["ctl"]
    ctl["state"] = CONN_ACTIVE
    ctl["ordered"] = int(ordered)


def walk_list(pool, head, count, link):
    """Follow `count` entries of a list from its head."""
    order = []
    idx = head
    for _ in range(count):
        order.append(idx)
        idx = pool.get(idx)[link]
    return order


def random_request(rng, conn, op=None):
    return {"conn": conn, "op": rng.choice([OP_PUSH, OP_PULL]) if op is None else op,
            "length": rng.randrange(1, 4096), "handle": rng.getrandbits(48),
            "tag": rng.getrandbits(16)}


def check_request_lists(bench, conn, sent):
    """Compare a connection's ITT list and queues with the requests it accepted, in order."""
    txn = bench.context(conn)["txn"]
    assert txn["next_rsn"] == len(sent), f"conn {conn}: next_rsn {txn['next_rsn']}"
    assert txn["itt_count"] == len(sent)
    if not sent:
        assert not txn["itt_list"]["valid"]
        return []
    order = walk_list(bench.itt, txn["itt_list"]["head"], len(sent), "rsn_next")
    assert order[-1] == txn["itt_list"]["tail"]
    for rsn, (idx, req) in enumerate(zip(order, sent)):
        entry = bench.itt.get(idx)
        for field in ["conn", "tag", "op", "length", "handle"]:
            assert entry["st"][field] == req[field], f"conn {conn} rsn {rsn}: {field}"
        assert entry["st"]["rsn"] == rsn
        assert entry["dyn"]["state"] == ITT_QUEUED
    for op, name in [(OP_PUSH, "push_q"), (OP_PULL, "pull_q")]:
        expected = [idx for idx, req in zip(order, sent) if req["op"] == op]
        queue = txn[name]
        assert queue["valid"] == bool(expected), f"conn {conn}: {name} valid"
        if expected:
            assert walk_list(bench.itt, queue["head"], len(expected), "q_next") == expected
            assert queue["tail"] == expected[-1]
    return order


@cocotb.test()
async def requests_and_inactive(dut):
    """Requests on active connections are listed in RSN order; inactive ones complete at once."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = bench.rng
    activate(bench, 1)
    activate(bench, 2, ordered=True)
    free_before = len(bench.itt.free)

    sent = {1: [], 2: [], 3: []}
    for _ in range(90):
        req = random_request(rng, rng.choice([1, 2, 3]))
        sent[req["conn"]].append(req)
        bench.req_q.append(req)
    start = bench.cycle
    await bench.settle()
    cocotb.log.info("90 requests taken in %d cycles", bench.cycle - start)

    for conn in [1, 2]:
        check_request_lists(bench, conn, sent[conn])
        wakes = [w for w in bench.wakes if w["conn"] == conn]
        assert len(wakes) == len(sent[conn]) and all(w["ack"] == 0 for w in wakes)
    cocotb.log.info("ITT lists and queues match on connections 1 and 2")

    inactive = [c for c in bench.cpl if c["conn"] == 3]
    assert len(inactive) == len(sent[3])
    for cpl, req in zip(inactive, sent[3]):
        assert cpl["status"] == ST_NOT_ACTIVE
        assert (cpl["tag"], cpl["op"], cpl["length"]) == (req["tag"], req["op"], req["length"])
    pulls = sum(1 for req in sent[3] if req["op"] == OP_PULL)
    assert bench.pull_credits == pulls, f"{bench.pull_credits} pull credits, expected {pulls}"
    assert len(bench.itt.free) == free_before - len(sent[1]) - len(sent[2])
    cocotb.log.info("%d requests on the idle connection completed NOT_ACTIVE", len(sent[3]))

    # Pulls wait while the ITT level is at the push reserve
    bench.params["itt_push_reserve"] = len(bench.itt.free)
    bench.req_q.append(random_request(rng, 1, OP_PULL))
    free_before = len(bench.itt.free)
    await bench.cycles(60)
    assert len(bench.itt.free) == free_before, "pull took an ITT entry below the push reserve"
    assert bench.context(1)["txn"]["itt_count"] == len(sent[1])
    bench.req_q.append(random_request(rng, 1, OP_PUSH))
    bench.params["itt_push_reserve"] = 0
    await bench.settle()
    assert bench.context(1)["txn"]["itt_count"] == len(sent[1]) + 2
    assert not bench.errors
    cocotb.log.info("pull held back by the push reserve, then taken")


@cocotb.test()
async def request_throughput(dut):
    """Requests spread over many connections are taken every few cycles."""
    bench = Bench(dut, seed=16, ready=1.0)
    await bench.start()
    rng = bench.rng
    conns = list(range(100, 164))
    for conn in conns:
        activate(bench, conn)
    sent = {conn: [] for conn in conns}
    for _ in range(256):
        req = random_request(rng, rng.choice(conns), OP_PUSH)
        sent[req["conn"]].append(req)
        bench.req_q.append(req)
    start = bench.cycle
    while bench.req_q or len(bench.wakes) < 256:
        await bench.cycles(1)
    spent = bench.cycle - start
    cocotb.log.info("256 pushes over 64 connections: %.2f cycles per request", spent / 256)
    await bench.settle()
    for conn in conns:
        check_request_lists(bench, conn, sent[conn])
    assert spent <= 3 * 256, f"{spent} cycles for 256 requests"


# Completion walk


def expected_walk(bench, ctx, budget=8):
    """Completions, frees and the new ITT list of one walk, from the rules."""
    txn = ctx["txn"]
    peer = ctx["peer"]
    ordered = ctx["ctl"]["ordered"]
    reports, frees = [], []
    head, valid, count = txn["itt_list"]["head"], txn["itt_list"]["valid"], txn["itt_count"]
    steps = 0
    while valid and steps < budget:
        entry = bench.itt.get(head)
        st, dyn = entry["st"], entry["dyn"]
        delta = (dyn["psn"] - peer["ack_base"]) & 0xFFFFFF
        acked = serial_lt(dyn["psn"], peer["ack_base"]) or \
            (delta < DATA_WIN and (peer["ack_bitmap"] >> delta) & 1)
        silent = dyn["state"] == ITT_REPORTED
        if st["op"] == OP_PUSH:
            report = dyn["state"] == ITT_COMPLETE or \
                (acked and dyn["state"] not in (ITT_QUEUED, ITT_REPORTED))
        else:
            report = dyn["state"] == ITT_COMPLETE or \
                (ordered and dyn["data_received"] and not silent)
        if not (report or silent):
            break
        if report:
            # A successful pull reports the data length received, anything else its request
            received = st["op"] == OP_PULL and dyn["data_received"] and dyn["status"] == ST_SUCCESS
            reports.append({"conn": st["conn"], "op": st["op"], "tag": st["tag"],
                            "rsn": st["rsn"], "status": dyn["status"], "code": dyn["code"],
                            "length": dyn["received_length"] if received else st["length"]})
        frees.append((head, st["op"]))
        steps += 1
        count -= 1
        if head == txn["itt_list"]["tail"]:
            valid = 0
        else:
            head = entry["rsn_next"]
    more = int(valid and steps == budget)
    return reports, frees, (head, valid, count), more


@cocotb.test()
async def completion_walk(dut):
    """The walk reports pushes by acknowledgement and ordered pulls by data, in RSN order."""
    bench = Bench(dut, seed=12, ready=0.7)
    await bench.start()
    rng = bench.rng
    activate(bench, 4)
    activate(bench, 5, ordered=True)
    sent = {4: [], 5: []}
    for _ in range(60):
        req = random_request(rng, rng.choice([4, 5]))
        sent[req["conn"]].append(req)
        bench.req_q.append(req)
    await bench.settle()
    orders = {conn: check_request_lists(bench, conn, sent[conn]) for conn in sent}

    # Send every entry: pushes get consecutive PSNs from 200
    psn = {4: 200, 5: 200}
    for conn, order in orders.items():
        bench.context(conn)["peer"]["ack_base"] = 200
        for idx in order:
            entry = bench.itt.get(idx)
            entry["dyn"]["state"] = ITT_SENT
            if entry["st"]["op"] == OP_PUSH:
                entry["dyn"]["psn"] = psn[conn]
                psn[conn] += 1
            bench.itt.put(idx, entry)

    rounds = 0
    expected_cpl = []
    while any(bench.context(conn)["txn"]["itt_list"]["valid"] for conn in sent):
        rounds += 1
        assert rounds < 40, "walks made no progress"
        for conn, order in orders.items():
            ctx = bench.context(conn)
            peer = ctx["peer"]

            # Acknowledge a few more pushes, some out of order, and finish some pulls
            step = rng.randrange(0, 7)
            peer["ack_base"] = (peer["ack_base"] + step) & 0xFFFFFF
            peer["ack_bitmap"] = 0
            for bit in range(1, 6):
                if rng.random() < 0.4:
                    peer["ack_bitmap"] |= 1 << bit
            for idx in order:
                entry = bench.itt.get(idx)
                if entry["st"]["op"] == OP_PULL and entry["dyn"]["state"] == ITT_SENT and \
                        rng.random() < 0.3:
                    if conn == 4:
                        entry["dyn"]["state"] = ITT_REPORTED
                    else:
                        entry["dyn"]["data_received"] = 1
                        entry["dyn"]["received_length"] = (entry["st"]["length"] * 7 + 1) % 4097
                elif entry["st"]["op"] == OP_PUSH and entry["dyn"]["state"] == ITT_SENT and \
                        rng.random() < 0.03:
                    entry["dyn"]["state"] = ITT_COMPLETE
                    entry["dyn"]["status"] = ST_RETRY_EXHAUSTED
                bench.itt.put(idx, entry)

            while True:
                await bench.settle(quiet=5)
                before = copy.deepcopy(bench.context(conn))
                reports, frees, _, _ = expected_walk(bench, before)
                free_before = len(bench.itt_frees)
                credits_before = bench.pull_credits
                txn, more = await bench.walk(conn)
                await bench.settle(quiet=5)
                steps = len(bench.itt_frees) - free_before
                assert steps <= len(frees)
                assert bench.itt_frees[free_before:] == [idx for idx, _ in frees[:steps]]
                taken = [bench.itt.get(i)["st"]["rsn"] for i, _ in frees[:steps]]
                expected_cpl += [r for r in reports if r["rsn"] in taken]
                assert bench.pull_credits - credits_before == sum(op for _, op in frees[:steps])
                _, _, (head, valid, count), _ = expected_walk(bench, before, steps)
                assert txn["itt_list"]["valid"] == valid and txn["itt_count"] == count
                if valid:
                    assert txn["itt_list"]["head"] == head
                if steps < len(frees) or steps == 8:
                    assert more == valid, f"conn {conn}: a short walk must ask for more"
                else:
                    assert not more, f"conn {conn}: more after a complete walk"
                if not more:
                    break
    await bench.settle()
    assert bench.cpl == expected_cpl, "completions differ"
    cocotb.log.info("both ITT lists emptied in %d rounds of walks", rounds)

    # With completions held back, the second walk has no credits and asks for more
    cpl_before = len(bench.cpl)
    for _ in range(12):
        bench.req_q.append(random_request(rng, 4, OP_PUSH))
    await bench.settle()
    ctx = bench.context(4)
    order = walk_list(bench.itt, ctx["txn"]["itt_list"]["head"], 12, "rsn_next")
    for n, idx in enumerate(order):
        entry = bench.itt.get(idx)
        entry["dyn"]["state"] = ITT_SENT
        entry["dyn"]["psn"] = 500 + n
        bench.itt.put(idx, entry)
    ctx["peer"]["ack_base"] = 600
    bench.stall.add("cpl")
    txn, more = await bench.walk(4)
    assert more and txn["itt_count"] == 4
    txn, more = await bench.walk(4)
    assert more and txn["itt_count"] == 4
    bench.stall.clear()
    await bench.settle()
    txn, more = await bench.walk(4)
    assert not more and not txn["itt_list"]["valid"]
    await bench.settle()
    assert [c["rsn"] for c in bench.cpl[cpl_before:]] == \
        [bench.itt.get(idx)["st"]["rsn"] for idx in order]
    cocotb.log.info("walk without completion credits answered at once with more set")
    assert not bench.itt.out, f"entries never freed: {sorted(bench.itt.out)}"
    assert not bench.errors


@cocotb.test()
async def completion_walk_resync(dut):
    """A push that a CIE NACK ended is reported when the walk reaches it and stays listed until
    its resync has left. A later walk frees it without a second report."""
    bench = Bench(dut, seed=13, ready=0.6)
    await bench.start()
    activate(bench, 6)
    bench.req_q.extend(random_request(bench.rng, 6, OP_PUSH) for _ in range(3))
    await bench.settle()
    ctx = bench.context(6)
    order = walk_list(bench.itt, ctx["txn"]["itt_list"]["head"], 3, "rsn_next")
    for n, idx in enumerate(order):
        entry = bench.itt.get(idx)
        entry["dyn"]["state"] = ITT_RESYNC_WAIT if n == 1 else ITT_SENT
        entry["dyn"]["psn"] = 40 + n
        if n == 1:
            entry["dyn"]["status"], entry["dyn"]["code"] = ST_CIE, 0x4D
        bench.itt.put(idx, entry)
    ctx["peer"]["ack_base"] = 43

    txn, more = await bench.walk(6)
    await bench.settle()
    cocotb.log.info("first walk: completions %s", [(c["rsn"], c["status"]) for c in bench.cpl])
    assert [(c["rsn"], c["status"], c["code"]) for c in bench.cpl] == [(0, 0, 0), (1, ST_CIE, 0x4D)]
    assert bench.itt_frees == order[:1] and not more
    assert txn["itt_list"]["head"] == order[1] and txn["itt_count"] == 2
    assert bench.itt.get(order[1])["dyn"]["state"] == ITT_RESYNC_REPORTED

    cocotb.log.info("a walk before the resync leaves reports nothing")
    txn, more = await bench.walk(6)
    await bench.settle()
    assert len(bench.cpl) == 2 and bench.itt_frees == order[:1]

    cocotb.log.info("the resync has left: the entry is freed silently")
    entry = bench.itt.get(order[1])
    entry["dyn"]["state"] = ITT_REPORTED
    bench.itt.put(order[1], entry)
    txn, more = await bench.walk(6)
    await bench.settle()
    assert [c["rsn"] for c in bench.cpl] == [0, 1, 2]
    assert bench.itt_frees == order and not txn["itt_list"]["valid"]


# Target answers


def build_targets(bench, conn, specs, start_idx):
    """Place TTT entries on the connection's TTT list in arrival order."""
    indices = list(range(start_idx, start_idx + len(specs)))
    for i, (idx, spec) in enumerate(zip(indices, specs)):
        bench.ttt.out.add(idx)
        entry = {
            "st": {"conn": conn, "op": spec.get("op", OP_PUSH), "rsn": spec["rsn"],
                   "psn": spec.get("psn", 0), "itt_idx": 7, "length": 100 + i,
                   "handle": 0xABC000 + idx, "attempt": 0, "start_time": 0,
                   "atag": (idx * 7) & 0xFF},
            "dyn": {"state": spec.get("state", TTT_WITH_ULP), "nack_kind": 0, "code": 0,
                    "delay": spec.get("delay", 0), "reply_handle": 0, "reply_length": 0,
                    "desc_idx": 0, "due": spec.get("due", 0), "nack_sent": 0},
            "nack_next": 0, "nack_prev": 0, "work_next": spec.get("work_next", 0),
            "list_next": indices[i + 1] if i + 1 < len(indices) else 0,
            "list_prev": indices[i - 1] if i else 0,
        }
        bench.ttt.put(idx, entry)
    txn = bench.context(conn)["txn"]
    txn["ttt_list"] = {"head": indices[0], "tail": indices[-1], "valid": 1}
    txn["ttt_count"] = len(indices)
    return indices


def answer(bench, idx, kind, delay=0, code=0, handle=0, length=0, atag=None):
    entry = bench.ttt.get(idx)
    return {"ttt_idx": idx, "atag": entry["st"]["atag"] if atag is None else atag, "kind": kind,
            "rnr_delay": delay, "code": code, "handle": handle, "length": length}


def list_order(bench, lst, link, limit=64):
    if not lst["valid"]:
        return []
    order = [lst["head"]]
    while order[-1] != lst["tail"]:
        order.append(bench.ttt.get(order[-1])[link])
        assert len(order) < limit, "list does not reach its tail"
    return order


def check_ttt_list(bench, conn, expected):
    txn = bench.context(conn)["txn"]
    assert txn["ttt_count"] == len(expected)
    assert list_order(bench, txn["ttt_list"], "list_next") == expected
    backward = list(reversed(expected))
    if expected:
        back = [txn["ttt_list"]["tail"]]
        while back[-1] != txn["ttt_list"]["head"]:
            back.append(bench.ttt.get(back[-1])["list_prev"])
        assert back == backward, "TTT list back links differ"


@cocotb.test()
async def target_answers(dut):
    """Each answer kind changes the entry, the lists and the windows as the rules say."""
    bench = Bench(dut, seed=13)
    await bench.start()
    conn = 9
    activate(bench, conn)
    bench.context(conn)["rwin"]["ack_base"] = 1000
    bench.context(conn)["rwin"]["rcv_base"] = 1010
    specs = [{"rsn": r, "psn": 1000 + r, "op": OP_PULL if r in (4, 5, 8) else OP_PUSH}
             for r in range(10)]
    specs[6]["state"] = TTT_CLOSED
    idx = build_targets(bench, conn, specs, 400)
    alive = list(idx)
    stale = 0

    async def send(rsp):
        bench.rsp_q.append(rsp)
        await bench.settle()

    def window():
        return bench.context(conn)["rwin"]

    # Push success out of order, then the base slides over acknowledged PSNs
    await send(answer(bench, idx[2], RSP_SUCCESS))
    alive.remove(idx[2])
    assert window()["ack_base"] == 1000 and window()["ack_bitmap"] == 1 << 2
    await send(answer(bench, idx[0], RSP_SUCCESS))
    alive.remove(idx[0])
    assert window()["ack_base"] == 1001 and window()["ack_bitmap"] == 1 << 1
    await send(answer(bench, idx[1], RSP_SUCCESS))
    alive.remove(idx[1])
    assert window()["ack_base"] == 1003 and window()["ack_bitmap"] == 0
    rcv = bench.context(conn)["rcv"]
    assert rcv["ack_owed"] == 1
    assert [w for w in bench.wakes] == [{"conn": conn, "ack": 1}] * 3
    assert bench.ttt_frees == [idx[2], idx[0], idx[1]]
    for i in (0, 1, 2):
        assert bench.ttt.get(idx[i])["dyn"]["state"] == TTT_FREE
    check_ttt_list(bench, conn, alive)
    cocotb.log.info("push successes set acknowledged bits and free their entries")

    # Push RNR and CIE go on the NACK list
    await send(answer(bench, idx[3], RSP_RNR, delay=25))
    await send(answer(bench, idx[7], RSP_CIE, code=0x42))
    rcv = bench.context(conn)["rcv"]
    assert list_order(bench, rcv["nack"], "nack_next") == [idx[3], idx[7]]
    assert bench.ttt.get(idx[7])["nack_prev"] == idx[3]
    assert rcv["nack_cursor_valid"] and rcv["nack_cursor"] == idx[3]
    e3, e7 = bench.ttt.get(idx[3])["dyn"], bench.ttt.get(idx[7])["dyn"]
    assert (e3["state"], e3["nack_kind"], e3["delay"]) == (TTT_NACKED, NK_RNR, 25)
    assert (e7["state"], e7["nack_kind"], e7["code"]) == (TTT_NACKED, NK_CIE, 0x42)
    assert bench.wakes[-2:] == [{"conn": conn, "ack": 1}] * 2
    assert not rcv["rnr_blocked"], "unordered connection blocked"
    cocotb.log.info("push RNR and CIE appended to the NACK list")

    # Pull success and CIE queue pull data
    await send(answer(bench, idx[4], RSP_SUCCESS, handle=0x1234, length=777))
    await send(answer(bench, idx[8], RSP_CIE, code=9, handle=0x99, length=55))
    txn = bench.context(conn)["txn"]
    assert list_order(bench, txn["pull_data_q"], "work_next") == [idx[4], idx[8]]
    e4, e8 = bench.ttt.get(idx[4])["dyn"], bench.ttt.get(idx[8])["dyn"]
    assert (e4["state"], e4["reply_handle"], e4["reply_length"], e4["code"]) == \
        (TTT_PULL_QUEUED, 0x1234, 777, 0)
    assert (e8["state"], e8["reply_length"], e8["code"]) == (TTT_PULL_QUEUED, 0, 9)
    assert bench.wakes[-2:] == [{"conn": conn, "ack": 0}] * 2

    # Pull RNR waits on the target RNR queue with the timer armed
    before = bench.now()
    await send(answer(bench, idx[5], RSP_RNR, delay=3))
    e5 = bench.ttt.get(idx[5])["dyn"]
    assert e5["state"] == TTT_RNR_WAIT
    low = (before + 3000) & MASK32
    assert t1_before_eq(low, e5["due"]) and t1_before_eq(e5["due"], (low + 200) & MASK32)
    assert list_order(bench, bench.context(conn)["txn"]["target_rnr_q"], "work_next") == [idx[5]]
    arm = bench.arms[-1]
    assert arm["id"] == (conn << 2) | TK_RNR
    assert arm["deadline"] & MASK32 == e5["due"] and arm["deadline"] >> 32 == before >> 32
    cocotb.log.info("pull answers queued pull data and the target RNR queue")

    # A closed entry in the middle of the list is freed with no other effect
    await send(answer(bench, idx[6], RSP_RNR, delay=5))
    alive.remove(idx[6])
    assert bench.ttt_frees[-1] == idx[6]
    assert list_order(bench, bench.context(conn)["rcv"]["nack"], "nack_next") == [idx[3], idx[7]]
    check_ttt_list(bench, conn, alive)

    # Stale answers: wrong tag, freed entry, entry no longer with the ULP, index out of range
    frees = len(bench.ttt_frees)
    await send(answer(bench, idx[9], RSP_SUCCESS, atag=bench.ttt.get(idx[9])["st"]["atag"] ^ 1))
    await send(answer(bench, idx[0], RSP_SUCCESS, atag=bench.ttt.get(idx[0])["st"]["atag"]))
    await send(answer(bench, idx[3], RSP_SUCCESS))
    await send({"ttt_idx": 8191, "atag": 0, "kind": 0, "rnr_delay": 0, "code": 0, "handle": 0,
                "length": 0})
    stale += 4
    assert bench.counts.get(CNT_STALE_ANSWER, 0) == stale
    assert len(bench.ttt_frees) == frees
    assert bench.ttt.get(idx[3])["dyn"]["state"] == TTT_NACKED
    cocotb.log.info("four stale answers dropped and counted")

    # A burst over several connections, with the same connection twice
    conns = [20, 21, 22, 23]
    groups = {}
    for n, c in enumerate(conns):
        activate(bench, c)
        bench.context(c)["rwin"]["ack_base"] = 50
        groups[c] = build_targets(bench, c, [{"rsn": r, "psn": 50 + r} for r in range(3)],
                                  600 + 10 * n)
    for r in range(3):
        for c in conns:
            bench.rsp_q.append(answer(bench, groups[c][r], RSP_SUCCESS))
    start = bench.cycle
    await bench.settle()
    cocotb.log.info("12 answers over 4 connections done in %d cycles", bench.cycle - start)
    for c in conns:
        assert bench.context(c)["rwin"]["ack_base"] == 53
        assert not bench.context(c)["txn"]["ttt_list"]["valid"]
    assert not bench.errors


@cocotb.test()
async def answer_throughput(dut):
    """Push successes spread over many connections are applied every few cycles."""
    bench = Bench(dut, seed=18, ready=1.0)
    await bench.start()
    conns = list(range(300, 364))
    targets = {}
    for n, conn in enumerate(conns):
        activate(bench, conn)
        bench.context(conn)["rwin"]["ack_base"] = 77
        targets[conn] = build_targets(bench, conn, [{"rsn": r, "psn": 77 + r} for r in range(4)],
                                      2000 + 4 * n)
    for r in range(4):
        for conn in conns:
            bench.rsp_q.append(answer(bench, targets[conn][r], RSP_SUCCESS))
    start = bench.cycle
    while bench.rsp_q or len(bench.ttt_frees) < 256:
        await bench.cycles(1)
    spent = bench.cycle - start
    cocotb.log.info("256 push successes over 64 connections: %.2f cycles per answer", spent / 256)
    await bench.settle()
    for conn in conns:
        assert bench.context(conn)["rwin"]["ack_base"] == 81
        assert not bench.context(conn)["txn"]["ttt_list"]["valid"]
    assert spent <= 4 * 256, f"{spent} cycles for 256 answers"


# Ordered connections


@cocotb.test()
async def ordered_block_and_held_walk(dut):
    """The lowest RNR'd RSN blocks ordered delivery until no request waits for redelivery."""
    bench = Bench(dut, seed=14)
    await bench.start()
    conn = 30
    activate(bench, conn, ordered=True)
    rcv = bench.context(conn)["rcv"]

    # RSNs 9 and 10 are with the ULP, 11 to 23 wait on the held list with 15 closed
    specs = [{"rsn": 9, "psn": 9}, {"rsn": 10, "psn": 10}]
    specs += [{"rsn": r, "psn": r, "state": TTT_CLOSED if r == 15 else TTT_HELD}
              for r in range(11, 24)]
    idx = build_targets(bench, conn, specs, 700)
    held = idx[2:]
    for a, b in zip(held, held[1:]):
        entry = bench.ttt.get(a)
        entry["work_next"] = b
        bench.ttt.put(a, entry)
    rcv["next_dlv_rsn"] = 11
    rcv["held"] = {"head": held[0], "tail": held[-1], "valid": 1}
    rcv["held_tail_rsn"] = 23

    bench.rsp_q.append(answer(bench, idx[1], RSP_RNR, delay=4))
    bench.rsp_q.append(answer(bench, idx[0], RSP_RNR, delay=4))
    await bench.settle()
    rcv = bench.context(conn)["rcv"]
    assert rcv["rnr_blocked"] and rcv["rnr_blocked_rsn"] == 9
    cocotb.log.info("RNR on RSNs 10 and 9 blocked the connection at RSN 9")

    # A walk while blocked delivers nothing
    bench.held_q.append(conn)
    await bench.settle()
    assert not bench.dlv

    # The receive side delivers the retry of RSN 9: off the NACK list, block ended
    def redeliver(i):
        rcv = bench.context(conn)["rcv"]
        order = [n for n in list_order(bench, rcv["nack"], "nack_next") if n != i]
        for a, b in zip(order, order[1:]):
            entry = bench.ttt.get(a)
            entry["nack_next"] = b
            bench.ttt.put(a, entry)
        rcv["nack"] = {"head": order[0], "tail": order[-1], "valid": 1} if order else \
            {"head": 0, "tail": 0, "valid": 0}
        rcv["nack_cursor_valid"] = 0
        rcv["rnr_blocked"] = 0
        entry = bench.ttt.get(i)
        entry["dyn"]["state"] = TTT_WITH_ULP
        bench.ttt.put(i, entry)
        bench.held_q.append(conn)

    redeliver(idx[0])
    await bench.settle()
    rcv = bench.context(conn)["rcv"]
    assert rcv["rnr_blocked"] and rcv["rnr_blocked_rsn"] == 10 and not bench.dlv
    cocotb.log.info("block moved to RSN 10, which still waits")

    # RSN 9 is accepted, then RSN 10 comes back and the held entries go out
    bench.rsp_q.append(answer(bench, idx[0], RSP_SUCCESS))
    await bench.settle()
    assert bench.context(conn)["rcv"]["rnr_blocked_rsn"] == 10 and not bench.dlv
    bench.stall.add("dlv")
    redeliver(idx[1])
    await bench.cycles(300)
    assert not bench.dlv, "delivery went out while the ULP held the stream"
    bench.stall.clear()
    await bench.settle()
    rcv = bench.context(conn)["rcv"]
    assert not rcv["rnr_blocked"]
    got = [d["rsn"] for d in bench.dlv]
    expected = [r for r in range(11, 24) if r != 15]
    assert got == expected, f"delivered {got}"
    assert all(d["conn"] == conn and not d["retry"] for d in bench.dlv)
    assert rcv["next_dlv_rsn"] == 24 and not rcv["held"]["valid"]
    assert idx[6] in bench.ttt_frees, "closed held entry not freed"
    for d in bench.dlv:
        assert bench.ttt.get(d["ttt_idx"])["dyn"]["state"] == TTT_WITH_ULP
        assert d["atag"] == bench.ttt.get(d["ttt_idx"])["st"]["atag"]
    check_ttt_list(bench, conn, [i for i in idx if i not in (idx[0], idx[6])])
    cocotb.log.info("block ended, %d held entries delivered in RSN order", len(got))

    # The walk finds the lowest waiting RSN on both lists, and a CIE NACK does not wait
    conn = 31
    activate(bench, conn, ordered=True)
    idx = build_targets(bench, conn, [
        {"rsn": 4, "state": TTT_NACKED}, {"rsn": 5, "state": TTT_NACKED},
        {"rsn": 7, "op": OP_PULL, "state": TTT_RNR_WAIT}, {"rsn": 9, "state": TTT_HELD}], 760)
    for i, kind in ((idx[0], NK_CIE), (idx[1], NK_RNR)):
        entry = bench.ttt.get(i)
        entry["dyn"]["nack_kind"] = kind
        entry["nack_next"] = idx[1]
        bench.ttt.put(i, entry)
    ctx = bench.context(conn)
    ctx["rcv"]["nack"] = {"head": idx[0], "tail": idx[1], "valid": 1}
    ctx["txn"]["target_rnr_q"] = {"head": idx[2], "tail": idx[2], "valid": 1}
    ctx["rcv"]["next_dlv_rsn"] = 9
    ctx["rcv"]["held"] = {"head": idx[3], "tail": idx[3], "valid": 1}
    delivered = len(bench.dlv)
    bench.held_q.append(conn)
    await bench.settle()
    rcv = bench.context(conn)["rcv"]
    assert rcv["rnr_blocked"] and rcv["rnr_blocked_rsn"] == 5 and len(bench.dlv) == delivered
    # RSN 5 leaves the NACK list for the ULP and RSN 7 is answered, so nothing waits. The block
    # stays on RSN 5 while it is with the ULP, and a resync that closes it ends the block.
    ctx = bench.context(conn)
    ctx["rcv"]["nack"] = {"head": idx[0], "tail": idx[0], "valid": 1}
    ctx["txn"]["target_rnr_q"] = {"head": 0, "tail": 0, "valid": 0}
    bench.held_q.append(conn)
    await bench.settle()
    rcv = bench.context(conn)["rcv"]
    assert rcv["rnr_blocked"] and rcv["rnr_blocked_rsn"] == 5 and len(bench.dlv) == delivered
    rcv["rnr_blocked"] = 0
    bench.held_q.append(conn)
    await bench.settle()
    assert not bench.context(conn)["rcv"]["rnr_blocked"]
    assert [d["rsn"] for d in bench.dlv[delivered:]] == [9]
    cocotb.log.info("walk blocked at the lowest RNR wait, then delivered once none waited")
    assert not bench.errors


@cocotb.test()
async def held_walk_long_lists(dut):
    """A scan and a held list longer than 8 entries are read at most 8 entries per lock."""
    bench = Bench(dut, seed=16)
    await bench.start()
    conn = 40
    activate(bench, conn, ordered=True)

    # Three pulls wait for redelivery, twelve NACKs follow with the lowest RSN last
    waits = [{"rsn": 50 + i, "op": OP_PULL, "state": TTT_RNR_WAIT} for i in range(3)]
    nacks = [{"rsn": 31 - i, "state": TTT_NACKED} for i in range(12)]
    held_specs = [{"rsn": 60 + i, "state": TTT_HELD} for i in range(13)]
    idx = build_targets(bench, conn, waits + nacks + held_specs, 300)
    wait_idx, nack_idx, held_idx = idx[:3], idx[3:15], idx[15:]
    for order, link in ((wait_idx, "work_next"), (nack_idx, "nack_next"),
                        (held_idx, "work_next")):
        for a, b in zip(order, order[1:]):
            entry = bench.ttt.get(a)
            entry[link] = b
            bench.ttt.put(a, entry)
    for position, i in enumerate(nack_idx):
        entry = bench.ttt.get(i)
        entry["dyn"]["nack_kind"] = NK_RNR if position in (3, 11) else NK_CIE
        bench.ttt.put(i, entry)
    ctx = bench.context(conn)
    ctx["txn"]["target_rnr_q"] = {"head": wait_idx[0], "tail": wait_idx[-1], "valid": 1}
    ctx["rcv"]["nack"] = {"head": nack_idx[0], "tail": nack_idx[-1], "valid": 1}
    ctx["rcv"]["next_dlv_rsn"] = 60
    ctx["rcv"]["held"] = {"head": held_idx[0], "tail": held_idx[-1], "valid": 1}
    ctx["rcv"]["held_tail_rsn"] = 72
    plan = {"itt": [], "ttt": idx, "descs": []}

    since = bench.cycle
    bench.held_q.append(conn)
    await bench.settle()
    rcv = bench.context(conn)["rcv"]
    reads = steps_per_lock(bench, conn, plan, since)
    cocotb.log.info("scan of 15 entries: reads per lock %s", reads)
    assert rcv["rnr_blocked"] and rcv["rnr_blocked_rsn"] == 20, \
        f"blocked {rcv['rnr_blocked']} at RSN {rcv['rnr_blocked_rsn']}"
    assert not bench.dlv
    assert len(reads) >= 2 and max(reads) <= 8 and sum(reads) >= 15, f"reads per lock {reads}"

    # The blocker comes back and is answered, and the answer's walk moves the block to RSN 28
    blocker = nack_idx[-1]
    nack_idx = nack_idx[:-1]
    bench.context(conn)["rcv"]["nack"]["tail"] = nack_idx[-1]
    entry = bench.ttt.get(blocker)
    entry["dyn"]["state"] = TTT_WITH_ULP
    bench.ttt.put(blocker, entry)
    bench.rsp_q.append(answer(bench, blocker, RSP_SUCCESS))
    await bench.settle()
    rcv = bench.context(conn)["rcv"]
    assert rcv["rnr_blocked"] and rcv["rnr_blocked_rsn"] == 28, \
        f"blocked {rcv['rnr_blocked']} at RSN {rcv['rnr_blocked_rsn']} after the blocker's answer"
    assert not bench.dlv
    idx = [i for i in idx if i != blocker]
    plan = {"itt": [], "ttt": idx, "descs": []}

    # With nothing waiting, the scan clears the block and the held entries go out in order
    for i in nack_idx:
        entry = bench.ttt.get(i)
        entry["dyn"]["nack_kind"] = NK_CIE
        bench.ttt.put(i, entry)
    for i in wait_idx:
        entry = bench.ttt.get(i)
        entry["dyn"]["state"] = TTT_PULL_QUEUED
        bench.ttt.put(i, entry)
    bench.context(conn)["txn"]["target_rnr_q"] = {"head": 0, "tail": 0, "valid": 0}
    # A resync closes the blocker at RSN 28, which ends the block at the receive side
    bench.context(conn)["rcv"]["rnr_blocked"] = 0
    since = bench.cycle
    bench.held_q.append(conn)
    await bench.settle()
    rcv = bench.context(conn)["rcv"]
    reads = steps_per_lock(bench, conn, plan, since)
    cocotb.log.info("scan of 11 entries and 13 held entries: reads per lock %s", reads)
    assert not rcv["rnr_blocked"]
    assert [d["rsn"] for d in bench.dlv] == list(range(60, 73)), \
        f"delivered {[d['rsn'] for d in bench.dlv]}"
    assert rcv["next_dlv_rsn"] == 73 and not rcv["held"]["valid"]
    assert len(reads) >= 3 and max(reads) <= 8 and sum(reads) >= 24, f"reads per lock {reads}"
    assert not bench.errors


# Timer fires


@cocotb.test()
async def rnr_fires(dut):
    """RNR fires redeliver due target entries, wake for due retries and re-arm for the rest."""
    bench = Bench(dut, seed=15)
    await bench.start()
    conn = 40
    activate(bench, conn)
    now = bench.now() & MASK32
    past, later = (now - 100) & MASK32, (now + 40000) & MASK32
    idx = build_targets(bench, conn, [
        {"rsn": 1, "op": OP_PULL, "state": TTT_RNR_WAIT, "due": past},
        {"rsn": 2, "op": OP_PULL, "state": TTT_RNR_WAIT, "due": later}], 800)
    first = bench.ttt.get(idx[0])
    first["work_next"] = idx[1]
    bench.ttt.put(idx[0], first)
    txn = bench.context(conn)["txn"]
    txn["target_rnr_q"] = {"head": idx[0], "tail": idx[1], "valid": 1}

    # An initiator retry due a little after the second target entry
    own = bench.itt.take()
    entry = bench.itt.get(own)
    entry["dyn"]["due"] = (later + 500) & MASK32
    bench.itt.put(own, entry)
    txn["rnr_q"] = {"head": own, "tail": own, "valid": 1}

    bench.fire_q.append((conn, TK_RNR))
    await bench.settle()
    assert [d["rsn"] for d in bench.dlv] == [1] and bench.dlv[0]["retry"] == 1
    assert bench.ttt.get(idx[0])["dyn"]["state"] == TTT_WITH_ULP
    assert list_order(bench, bench.context(conn)["txn"]["target_rnr_q"], "work_next") == [idx[1]]
    assert not bench.wakes
    assert bench.arms[-1]["deadline"] & MASK32 == later
    cocotb.log.info("due target entry redelivered, timer re-armed for the next one")

    # The redelivered pull is then answered
    redelivered = bench.dlv[0]
    bench.rsp_q.append({"ttt_idx": redelivered["ttt_idx"], "atag": redelivered["atag"],
                        "kind": RSP_SUCCESS, "rnr_delay": 0, "code": 0, "handle": 0x5151,
                        "length": 503})
    await bench.settle()
    dyn = bench.ttt.get(idx[0])["dyn"]
    assert (dyn["state"], dyn["reply_handle"], dyn["reply_length"], dyn["code"]) == \
        (TTT_PULL_QUEUED, 0x5151, 503, 0)
    assert list_order(bench, bench.context(conn)["txn"]["pull_data_q"], "work_next") == [idx[0]]
    wakes = len(bench.wakes)

    # Make the initiator retry due: the fire wakes the scheduler
    entry["dyn"]["due"] = past
    bench.itt.put(own, entry)
    bench.fire_q.append((conn, TK_RNR))
    await bench.settle()
    assert bench.wakes[wakes:] == [{"conn": conn, "ack": 0}]
    assert bench.arms[-1]["deadline"] & MASK32 == later
    assert len(bench.dlv) == 1

    # Stale fires: both kinds on a connection that is not set up
    bench.fire_q.append((41, TK_RECLAIM))
    bench.fire_q.append((41, TK_RNR))
    await bench.settle()
    assert bench.counts.get(CNT_STALE_TIMER, 0) == 2
    cocotb.log.info("stale reclaim and RNR fires counted")

    # Ordered and blocked at RSN 5: a due later RSN moves behind the blocked one
    conn = 42
    activate(bench, conn, ordered=True)
    rcv = bench.context(conn)["rcv"]
    rcv["rnr_blocked"], rcv["rnr_blocked_rsn"] = 1, 5
    now = bench.now() & MASK32
    idx = build_targets(bench, conn, [
        {"rsn": 6, "op": OP_PULL, "state": TTT_RNR_WAIT, "due": (now - 10) & MASK32, "delay": 2},
        {"rsn": 5, "op": OP_PULL, "state": TTT_RNR_WAIT, "due": (now - 5) & MASK32}], 820)
    first = bench.ttt.get(idx[0])
    first["work_next"] = idx[1]
    bench.ttt.put(idx[0], first)
    bench.context(conn)["txn"]["target_rnr_q"] = {"head": idx[0], "tail": idx[1], "valid": 1}
    delivered = len(bench.dlv)
    bench.fire_q.append((conn, TK_RNR))
    await bench.settle()
    queue = bench.context(conn)["txn"]["target_rnr_q"]
    assert list_order(bench, queue, "work_next") == [idx[1], idx[0]]
    assert len(bench.dlv) == delivered
    moved = bench.ttt.get(idx[0])["dyn"]["due"]
    assert not t1_before_eq(moved, now + 1999) and t1_before_eq(moved, now + 2000 + 400)
    cocotb.log.info("blocked RSN 6 moved behind RSN 5")

    # The re-armed fire then redelivers RSN 5
    bench.fire_q.append((conn, TK_RNR))
    await bench.settle()
    assert [d["rsn"] for d in bench.dlv[delivered:]] == [5]
    assert list_order(bench, bench.context(conn)["txn"]["target_rnr_q"], "work_next") == [idx[0]]
    assert bench.arms[-1]["deadline"] & MASK32 == moved
    assert not bench.errors


@cocotb.test()
async def rnr_fire_after_cleared_block(dut):
    """An RNR fire between the clearing of a block and the held-list walk redelivers nothing on
    an ordered connection, and the blocker the walk then names is redelivered first."""
    bench = Bench(dut, seed=16)
    await bench.start()
    conn = 44
    activate(bench, conn, ordered=True)
    rcv = bench.context(conn)["rcv"]
    rcv["rnr_blocked"], rcv["rnr_blocked_rsn"] = 0, 5
    now = bench.now() & MASK32
    idx = build_targets(bench, conn, [
        {"rsn": 7, "op": OP_PULL, "state": TTT_RNR_WAIT, "due": (now - 10) & MASK32, "delay": 2},
        {"rsn": 6, "op": OP_PULL, "state": TTT_RNR_WAIT, "due": (now - 5) & MASK32}], 840)
    first = bench.ttt.get(idx[0])
    first["work_next"] = idx[1]
    bench.ttt.put(idx[0], first)
    bench.context(conn)["txn"]["target_rnr_q"] = {"head": idx[0], "tail": idx[1], "valid": 1}
    delivered = len(bench.dlv)
    bench.fire_q.append((conn, TK_RNR))
    await bench.settle()
    cocotb.log.info("fire with the block cleared: delivered %s",
                    [d["rsn"] for d in bench.dlv[delivered:]])
    assert len(bench.dlv) == delivered
    assert list_order(bench, bench.context(conn)["txn"]["target_rnr_q"], "work_next") == \
        [idx[1], idx[0]]

    # The walk names RSN 6, and the next fire redelivers it
    rcv = bench.context(conn)["rcv"]
    rcv["rnr_blocked"], rcv["rnr_blocked_rsn"] = 1, 6
    bench.fire_q.append((conn, TK_RNR))
    await bench.settle()
    assert [d["rsn"] for d in bench.dlv[delivered:]] == [6]
    assert list_order(bench, bench.context(conn)["txn"]["target_rnr_q"], "work_next") == [idx[0]]
    assert not bench.errors


@cocotb.test()
async def rnr_fire_frees_closed(dut):
    """A pull that a resync closed while it waited for redelivery is freed by the RNR fire and
    never reaches the ULP again."""
    bench = Bench(dut, seed=17)
    await bench.start()
    now = bench.now() & MASK32
    past = (now - 100) & MASK32
    for conn, ordered in [(46, False), (47, True)]:
        activate(bench, conn, ordered=ordered)

        # Place RSN 3 in the middle of the TTT list, closed on the target RNR queue
        idx = build_targets(bench, conn, [
            {"rsn": 2, "op": OP_PUSH},
            {"rsn": 3, "op": OP_PULL, "state": TTT_CLOSED, "due": past},
            {"rsn": 4, "op": OP_PUSH}], 860 + 4 * conn)
        bench.context(conn)["txn"]["target_rnr_q"] = {"head": idx[1], "tail": idx[1], "valid": 1}
        delivered = len(bench.dlv)
        bench.fire_q.append((conn, TK_RNR))
        await bench.settle()
        seen = [d["rsn"] for d in bench.dlv[delivered:]]
        cocotb.log.info("conn %d ordered %d: fire on a closed pull delivered %s", conn, ordered,
                        seen)
        assert seen == [], "closed pull redelivered"
        assert idx[1] in bench.ttt_frees, "closed pull not freed"
        assert not bench.context(conn)["txn"]["target_rnr_q"]["valid"]
        check_ttt_list(bench, conn, [idx[0], idx[2]])

        # Answer the other two, then every entry is back in its pool
        for i in (idx[0], idx[2]):
            bench.rsp_q.append(answer(bench, i, RSP_SUCCESS))
        await bench.settle()
        check_ttt_list(bench, conn, [])
    assert not bench.ttt.out and not bench.itt.out and not bench.desc.out, "pool not full at idle"
    assert not bench.errors
    cocotb.log.info("closed pulls freed, every pool full at idle")


@cocotb.test()
async def ordered_blocker_with_ulp(dut):
    """A blocker delivered again keeps the block until its answer, so a later RSN that waits for
    redelivery does not reach the ULP ahead of the blocker's next RNR."""
    bench = Bench(dut, seed=18)
    await bench.start()
    conn = 44
    activate(bench, conn, ordered=True)
    now = bench.now() & MASK32

    # Push RSN 5 is with the ULP after its retry, pull RSN 6 and push RSN 7 wait
    idx = build_targets(bench, conn, [
        {"rsn": 5, "psn": 5},
        {"rsn": 6, "psn": 6, "op": OP_PULL, "state": TTT_RNR_WAIT, "due": (now - 10) & MASK32,
         "delay": 1},
        {"rsn": 7, "psn": 7, "state": TTT_NACKED}], 860)
    entry = bench.ttt.get(idx[2])
    entry["dyn"]["nack_kind"] = NK_RNR
    bench.ttt.put(idx[2], entry)
    ctx = bench.context(conn)
    ctx["rcv"]["rnr_blocked"], ctx["rcv"]["rnr_blocked_rsn"] = 1, 5
    ctx["rcv"]["nack"] = {"head": idx[2], "tail": idx[2], "valid": 1}
    ctx["txn"]["target_rnr_q"] = {"head": idx[1], "tail": idx[1], "valid": 1}
    ctx["rcv"]["next_dlv_rsn"] = 8

    def blocked_at():
        rcv = bench.context(conn)["rcv"]
        return rcv["rnr_blocked"], rcv["rnr_blocked_rsn"]

    # A walk and a due fire while RSN 5 is with the ULP move nothing
    bench.held_q.append(conn)
    await bench.settle()
    assert blocked_at() == (1, 5), f"block {blocked_at()} while RSN 5 is with the ULP"
    bench.fire_q.append((conn, TK_RNR))
    await bench.settle()
    assert not bench.dlv, f"redelivered {[d['rsn'] for d in bench.dlv]} ahead of RSN 5"
    cocotb.log.info("block kept at RSN 5 while it is with the ULP")

    # RNR again on RSN 5 keeps the block there
    bench.rsp_q.append(answer(bench, idx[0], RSP_RNR, delay=1))
    await bench.settle()
    assert blocked_at() == (1, 5)
    assert bench.ttt.get(idx[0])["dyn"]["state"] == TTT_NACKED
    assert not bench.dlv

    # The next retry of RSN 5 is accepted (the receive side leaves the block) and succeeds
    rcv = bench.context(conn)["rcv"]
    order = [n for n in list_order(bench, rcv["nack"], "nack_next") if n != idx[0]]
    assert order == [idx[2]]
    rcv["nack"] = {"head": idx[2], "tail": idx[2], "valid": 1}
    rcv["nack_cursor_valid"] = 0
    entry = bench.ttt.get(idx[0])
    entry["dyn"]["state"] = TTT_WITH_ULP
    bench.ttt.put(idx[0], entry)
    bench.held_q.append(conn)
    await bench.settle()
    assert blocked_at() == (1, 5)
    bench.rsp_q.append(answer(bench, idx[0], RSP_SUCCESS))
    await bench.settle()
    assert blocked_at() == (1, 6), f"block {blocked_at()} after RSN 5 succeeded"
    cocotb.log.info("block moved to RSN 6 on the answer of RSN 5")

    # The fire after RSN 6 is due redelivers it, and only it
    await bench.cycles(1500 // 4)
    bench.fire_q.append((conn, TK_RNR))
    await bench.settle()
    assert [(d["rsn"], d["retry"]) for d in bench.dlv] == [(6, 1)]
    assert blocked_at() == (1, 6)
    assert not bench.errors


# Teardown and reclaim walks


def desc_order(bench, lst):
    order = []
    if lst["valid"]:
        order.append(lst["head"])
        while order[-1] != lst["tail"]:
            order.append(bench.desc.get(order[-1])["next"])
            assert len(order) < 256, "descriptor list does not reach its tail"
    return order


def build_descs(bench, conn, count, start_idx):
    """Link `count` descriptors of a connection into a list and return the list."""
    indices = list(range(start_idx, start_idx + count))
    for i, idx in enumerate(indices):
        bench.desc.out.add(idx)
        entry = DESC.zero()
        entry["st"]["conn"] = conn
        entry["st"]["ptype"] = PT_PULL_DATA if i % 4 == 3 else PT_PUSH
        entry["st"]["psn"] = 100 + i
        entry["next"] = indices[i + 1] if i + 1 < count else 0
        bench.desc.put(idx, entry)
    if not indices:
        return {"head": 0, "tail": 0, "valid": 0}
    return {"head": indices[0], "tail": indices[-1], "valid": 1}


def itt_order(bench, lst):
    order = []
    if lst["valid"]:
        order.append(lst["head"])
        while order[-1] != lst["tail"]:
            order.append(bench.itt.get(order[-1])["rsn_next"])
            assert len(order) < 512, "ITT list does not reach its tail"
    return order


def walk_plan(bench, conn, status):
    """Completions and frees a walk of the connection owes, from the lists in its context."""
    ctx = bench.context(conn)
    itt = itt_order(bench, ctx["txn"]["itt_list"])
    reports = []
    for idx in itt:
        entry = bench.itt.get(idx)
        dyn = entry["dyn"]
        # A teardown keeps the outcome of an entry that was ended before it
        ended = status == ST_TORN_DOWN and dyn["state"] in (ITT_RESYNC_WAIT, ITT_COMPLETE)
        if dyn["state"] not in (ITT_REPORTED, ITT_RESYNC_REPORTED):
            reports.append({"conn": conn, "op": entry["st"]["op"], "tag": entry["st"]["tag"],
                            "rsn": entry["st"]["rsn"], "status": dyn["status"] if ended else status,
                            "code": dyn["code"] if ended else 0,
                            "length": entry["st"]["length"]})
    return {
        "itt": itt,
        "reports": reports,
        "pulls": sum(bench.itt.get(idx)["st"]["op"] for idx in itt),
        "ttt": list_order(bench, ctx["txn"]["ttt_list"], "list_next", limit=4096),
        "descs": desc_order(bench, ctx["snd"]["send_order"]) + desc_order(bench, ctx["snd"]["retx"]),
    }


def steps_per_lock(bench, conn, plan, since):
    """Pool reads of the connection's entries within each of its locks after cycle `since`."""
    owned = {"itt": set(plan["itt"]), "ttt": set(plan["ttt"]), "desc": set(plan["descs"])}
    counts, start = [], None
    for cycle, locked, event in bench.lock_log:
        if locked != conn or cycle < since:
            continue
        if event == "grant":
            start = cycle
        elif start is not None:
            counts.append(sum(1 for when, port, idx in bench.read_log
                              if start <= when <= cycle and idx in owned.get(port, ())))
            start = None
    return counts


def check_walked(bench, conn, plan, state, status):
    """The connection is empty in the given state, and everything the plan names is back."""
    statuses = {status} | {r["status"] for r in plan["reports"]}
    got = [c for c in bench.cpl if c["conn"] == conn and c["status"] in statuses]
    assert got == plan["reports"], f"conn {conn}: walk completions differ"
    assert not set(plan["itt"]) & bench.itt.out, f"conn {conn}: ITT entries left"
    assert not set(plan["ttt"]) & bench.ttt.out, f"conn {conn}: TTT entries left"
    assert not set(plan["descs"]) & bench.desc.out, f"conn {conn}: descriptors left"
    for idx in plan["ttt"]:
        assert bench.ttt.get(idx)["dyn"]["state"] == TTT_FREE
    cancels = sorted(a["id"] & 3 for a in bench.arms if a["id"] >> 2 == conn and a["cancel"])
    assert cancels == [TK_RETX, TK_RNR, TK_ACK, TK_RECLAIM], f"conn {conn}: cancels {cancels}"
    ctx = bench.context(conn)
    assert ctx["ctl"]["state"] == state
    for name in ["itt_list", "push_q", "pull_q", "rnr_q", "ttt_list", "pull_data_q",
                 "target_rnr_q"]:
        assert not ctx["txn"][name]["valid"], f"conn {conn}: {name} left valid"
    assert ctx["txn"]["itt_count"] == 0 and ctx["txn"]["ttt_count"] == 0
    assert not ctx["snd"]["send_order"]["valid"] and not ctx["snd"]["retx"]["valid"]
    assert not ctx["snd"]["retx_timer_armed"] and not ctx["rcv"]["ack_timer_armed"]
    assert not ctx["rcv"]["held"]["valid"] and not ctx["rcv"]["nack"]["valid"]
    assert not ctx["rcv"]["nack_cursor_valid"] and not ctx["rcv"]["ack_owed"]
    assert ctx["snd"]["receipt_walks"] == 0 and not ctx["snd"]["ended_hold"], \
        f"conn {conn}: receipt count {ctx['snd']['receipt_walks']} left"
    assert not ctx["txn"]["rnr_tail_resync"]


def start_teardown(bench, conn):
    """Do what the command port does: RECLAIMING, a new generation, then the walk request."""
    ctl = bench.context(conn)["ctl"]
    ctl["state"] = CONN_RECLAIMING
    ctl["gen"] = (ctl["gen"] + 1) & 0xFF
    bench.teardown_q.append(conn)


@cocotb.test()
async def teardown_walk(dut):
    """Teardown completes, frees and cancels everything of its connections, 8 steps per lock."""
    bench = Bench(dut, seed=22, ready=0.7)
    await bench.start()
    rng = bench.rng
    counts = {70: 19, 71: 9, 72: 4}
    ordered = {70: False, 71: True, 72: False}
    sent = {}
    for conn, count in counts.items():
        activate(bench, conn, ordered[conn])
        bench.context(conn)["ctl"]["gen"] = 5
        sent[conn] = [random_request(rng, conn) for _ in range(count)]
        bench.req_q.extend(sent[conn])
    await bench.settle()
    orders = {conn: check_request_lists(bench, conn, sent[conn]) for conn in counts}

    # Give the entries the states they reach in traffic
    for conn, order in orders.items():
        for n, idx in enumerate(order):
            entry = bench.itt.get(idx)
            pick = rng.random()
            if pick < 0.5:
                entry["dyn"]["state"] = ITT_SENT
                entry["dyn"]["psn"] = n
            elif pick < 0.65:
                entry["dyn"]["state"] = ITT_COMPLETE
                entry["dyn"]["status"] = ST_RETRY_EXHAUSTED
            elif pick < 0.75 and entry["st"]["op"] == OP_PUSH:
                entry["dyn"]["state"] = ITT_RESYNC_WAIT if pick < 0.7 else ITT_RESYNC_REPORTED
                entry["dyn"]["status"] = ST_CIE
                entry["dyn"]["code"] = 0x5A
            elif entry["st"]["op"] == OP_PULL and not ordered[conn]:
                entry["dyn"]["state"] = ITT_REPORTED
            bench.itt.put(idx, entry)

    # Target entries, some with the ULP, and descriptors on both send lists
    targets = {
        70: build_targets(bench, 70, [{"rsn": r, "psn": r, "state": TTT_WITH_ULP if r % 3 else
                                       TTT_HELD} for r in range(13)], 900),
        71: build_targets(bench, 71, [{"rsn": r, "psn": r} for r in range(3)], 920),
    }
    for conn, (sends, retx, start) in {70: (6, 3, 1000), 71: (0, 2, 1020), 72: (11, 0, 1040)}.items():
        snd = bench.context(conn)["snd"]
        snd["send_order"] = build_descs(bench, conn, sends, start)
        snd["retx"] = build_descs(bench, conn, retx, start + 12)
        snd["retx_timer_armed"] = 1
        # Receipts whose walks the teardown overtakes
        snd["receipt_walks"], snd["ended_hold"] = 3, 1
        bench.context(conn)["txn"]["rnr_tail_resync"] = 1
    for conn in targets:
        rcv = bench.context(conn)["rcv"]
        rcv["ack_owed"], rcv["ack_timer_armed"] = 1, 1
        rcv["held"] = {"head": targets[conn][0], "tail": targets[conn][0], "valid": 1}
        rcv["nack"] = {"head": targets[conn][-1], "tail": targets[conn][-1], "valid": 1}
        rcv["nack_cursor"], rcv["nack_cursor_valid"] = targets[conn][-1], 1

    # An answer admitted before the teardown is applied
    bench.rsp_q.append(answer(bench, targets[70][1], RSP_SUCCESS))
    await bench.settle()
    assert targets[70][1] in bench.ttt_frees
    late = [targets[70][2], targets[71][0]]
    late_answers = [answer(bench, idx, RSP_SUCCESS) for idx in late]

    plans = {conn: walk_plan(bench, conn, ST_TORN_DOWN) for conn in counts}
    assert len(plans[70]["itt"]) + len(plans[70]["ttt"]) + len(plans[70]["descs"]) > 32
    cocotb.log.info("walk plans: %s", {c: {k: len(v) if isinstance(v, list) else v
                                           for k, v in p.items()} for c, p in plans.items()})

    # Tear all three down together with completions held back for a while
    since = bench.cycle
    credits_before = bench.pull_credits
    bench.stall.add("cpl")
    for conn in counts:
        start_teardown(bench, conn)
    refused = [random_request(rng, 70) for _ in range(4)]
    bench.req_q.extend(refused)
    await bench.cycles(300)
    assert bench.context(70)["ctl"]["state"] == CONN_RECLAIMING, "walk ended with completions held"
    bench.stall.clear()
    await bench.settle()

    for conn, plan in plans.items():
        check_walked(bench, conn, plan, CONN_IDLE, ST_TORN_DOWN)
        assert bench.context(conn)["ctl"]["gen"] == 6
        assert bench.context(conn)["txn"]["next_rsn"] == counts[conn]
        steps = steps_per_lock(bench, conn, plan, since)
        total = len(plan["itt"]) + len(plan["ttt"]) + len(plan["descs"])
        assert sum(steps) == total and max(steps) <= 8, f"conn {conn}: steps per lock {steps}"
        cocotb.log.info("conn %d: %d entries walked in %d locks", conn, total, len(steps))
    pulls = sum(p["pulls"] for p in plans.values()) + sum(r["op"] for r in refused)
    assert bench.pull_credits - credits_before == pulls
    not_active = [c for c in bench.cpl if c["status"] == ST_NOT_ACTIVE]
    assert [c["tag"] for c in not_active] == [r["tag"] for r in refused]
    cocotb.log.info("completions in RSN order, every entry freed, timers cancelled")

    # Answers to entries the walk freed are dropped by their tag
    stale = bench.counts.get(CNT_STALE_ANSWER, 0)
    frees, wakes = len(bench.ttt_frees), len(bench.wakes)
    contexts = {conn: copy.deepcopy(bench.context(conn)) for conn in counts}
    bench.rsp_q.extend(late_answers)
    await bench.settle()
    assert bench.counts.get(CNT_STALE_ANSWER, 0) == stale + 2
    assert len(bench.ttt_frees) == frees and len(bench.wakes) == wakes
    assert all(bench.context(conn) == contexts[conn] for conn in counts)
    assert all(bench.ttt.get(idx)["dyn"]["state"] == TTT_FREE for idx in late)
    assert not bench.errors and not bench.errq
    cocotb.log.info("late answers dropped as stale")


@cocotb.test()
async def reclaim_timer(dut):
    """The reclaim timer follows the oldest entry and reclaims a connection past the timeout."""
    bench = Bench(dut, seed=23, ready=0.8)
    bench.errq_expected = True
    await bench.start()
    rng = bench.rng
    timeout = 20_000
    bench.params["reclaim_timeout_ns"] = timeout
    conn = 80
    activate(bench, conn, ordered=True)
    bench.context(conn)["ctl"]["gen"] = 9
    timer = (conn << 2) | TK_RECLAIM

    def reclaim_arms():
        return [a for a in bench.arms if a["id"] == timer and not a["cancel"]]

    # The first request of an empty connection arms the timer for its deadline, later ones do not
    sent = [random_request(rng, conn, OP_PUSH)]
    bench.req_q.extend(sent)
    await bench.settle()
    first = bench.itt.get(check_request_lists(bench, conn, sent)[0])
    arms = reclaim_arms()
    assert len(arms) == 1
    deadline = arms[0]["deadline"]
    assert deadline & MASK32 == (first["st"]["start_time"] + timeout) & MASK32
    assert 0 < deadline - bench.now() <= timeout
    sent += [random_request(rng, conn, OP_PULL), random_request(rng, conn, OP_PUSH)]
    bench.req_q.extend(sent[1:])
    await bench.settle()
    assert len(reclaim_arms()) == 1
    cocotb.log.info("reclaim timer armed once, for %d ns after the first request", timeout)

    # An early fire re-arms for the same deadline
    bench.fire_q.append((conn, TK_RECLAIM))
    await bench.settle()
    assert len(reclaim_arms()) == 2 and reclaim_arms()[-1]["deadline"] == deadline
    assert bench.context(conn)["ctl"]["state"] == CONN_ACTIVE
    assert bench.counts.get(CNT_STALE_TIMER, 0) == 0

    # An older target entry moves the deadline earlier
    target = build_targets(bench, conn, [{"rsn": 0, "psn": 0, "state": TTT_WITH_ULP}], 1500)[0]
    entry = bench.ttt.get(target)
    entry["st"]["start_time"] = (bench.now() - 15_000) & MASK32
    bench.ttt.put(target, entry)
    bench.fire_q.append((conn, TK_RECLAIM))
    await bench.settle()
    rearm = reclaim_arms()[-1]["deadline"]
    assert rearm & MASK32 == (entry["st"]["start_time"] + timeout) & MASK32
    assert rearm < deadline and bench.context(conn)["ctl"]["state"] == CONN_ACTIVE
    cocotb.log.info("fire before the deadline re-armed for the oldest entry")

    # Past the timeout the next fire reclaims, with receipts still waiting for their walks
    entry["st"]["start_time"] = (bench.now() - timeout - 40) & MASK32
    bench.ttt.put(target, entry)
    bench.context(conn)["snd"].update(receipt_walks=2, ended_hold=1)
    plan = walk_plan(bench, conn, ST_RECLAIMED)
    credits_before = bench.pull_credits
    bench.fire_q.append((conn, TK_RECLAIM))
    await bench.settle()
    check_walked(bench, conn, plan, CONN_ERROR, ST_RECLAIMED)
    assert bench.context(conn)["ctl"]["gen"] == 10
    assert bench.pull_credits - credits_before == 1
    assert [(e["code"], e["conn"], e["psn"], e["rsn"]) for e in bench.errq] == \
        [(EQ_RECLAIMED, conn, 0, 0)]
    assert bench.counts.get(CNT_STALE_TIMER, 0) == 0
    cocotb.log.info("connection reclaimed into ERROR with %d completions", len(plan["reports"]))

    # Requests to the reclaimed connection complete NOT_ACTIVE, and fires find nothing
    arms = len(bench.arms)
    bench.req_q.append(random_request(rng, conn))
    bench.fire_q.append((conn, TK_RECLAIM))
    activate(bench, 81)
    bench.fire_q.append((81, TK_RECLAIM))
    await bench.settle()
    assert bench.cpl[-1]["status"] == ST_NOT_ACTIVE and bench.cpl[-1]["conn"] == conn
    assert bench.counts.get(CNT_STALE_TIMER, 0) == 2 and len(bench.arms) == arms
    assert len(bench.errq) == 1

    # A teardown of the ERROR connection walks empty lists into IDLE
    cpl_before = len(bench.cpl)
    bench.arms.clear()
    start_teardown(bench, conn)
    await bench.settle()
    check_walked(bench, conn, walk_plan(bench, conn, ST_TORN_DOWN), CONN_IDLE, ST_TORN_DOWN)
    assert len(bench.cpl) == cpl_before and bench.context(conn)["ctl"]["gen"] == 11
    cocotb.log.info("ERROR connection torn down into IDLE")

    # The oldest ITT entry alone also triggers a reclaim
    conn = 82
    activate(bench, conn)
    sent = [random_request(rng, conn) for _ in range(11)]
    bench.req_q.extend(sent)
    await bench.settle()
    head = check_request_lists(bench, conn, sent)[0]
    entry = bench.itt.get(head)
    entry["st"]["start_time"] = (bench.now() - timeout) & MASK32
    bench.itt.put(head, entry)
    plan = walk_plan(bench, conn, ST_RECLAIMED)
    bench.fire_q.append((conn, TK_RECLAIM))
    await bench.settle()
    check_walked(bench, conn, plan, CONN_ERROR, ST_RECLAIMED)
    assert [e["conn"] for e in bench.errq] == [80, 82]

    # Loss recovery asks for reclaims: the active connection is reclaimed, the idle one is not
    conn = 83
    activate(bench, conn)
    sent = [random_request(rng, conn) for _ in range(6)]
    bench.req_q.extend(sent)
    await bench.settle()
    build_targets(bench, conn, [{"rsn": r, "psn": r} for r in range(10)], 1600)
    bench.context(conn)["snd"]["retx"] = build_descs(bench, conn, 5, 1700)
    plan = walk_plan(bench, conn, ST_RECLAIMED)
    bench.reclaim_q.extend([conn, 84])
    await bench.settle()
    check_walked(bench, conn, plan, CONN_ERROR, ST_RECLAIMED)
    assert [e["conn"] for e in bench.errq] == [80, 82, 83]
    assert bench.context(84) == CTX.zero()
    assert not [a for a in bench.arms if a["id"] >> 2 == 84]
    assert not bench.errors
    cocotb.log.info("reclaims from the ITT head and from loss recovery done")


# Everything at once


def expected_answers(bench, ack_base, entries, answers):
    """Final TTT states, lists and window of an unordered connection after its answers."""
    bitmap = 0
    alive = list(entries)
    nack, pull_data, target_rnr, states = [], [], [], {}
    wakes = {0: 0, 1: 0}
    for rsp in answers:
        idx = rsp["ttt_idx"]
        entry = bench.ttt.get(idx)
        if rsp["atag"] != entry["st"]["atag"] or idx in states:
            continue
        if entry["st"]["op"] == OP_PUSH:
            wakes[1] += 1
            if rsp["kind"] == RSP_SUCCESS:
                bitmap |= 1 << (entry["st"]["psn"] - ack_base)
                while bitmap & 1:
                    bitmap >>= 1
                    ack_base += 1
                alive.remove(idx)
                states[idx] = TTT_FREE
            else:
                nack.append(idx)
                states[idx] = TTT_NACKED
        elif rsp["kind"] == RSP_RNR:
            target_rnr.append(idx)
            states[idx] = TTT_RNR_WAIT
        else:
            wakes[0] += 1
            pull_data.append(idx)
            states[idx] = TTT_PULL_QUEUED
    return ack_base, bitmap, alive, nack, pull_data, target_rnr, states, wakes


@cocotb.test()
async def mixed_traffic(dut):
    """Requests, answers, held walks, completion walks and fires interleave under backpressure."""
    for run, (seed, ready) in enumerate([(17, 0.7), (19, 0.35)]):
        cocotb.log.info("mixed traffic, seed %d, ready %.2f", seed, ready)
        await mixed_run(dut, seed, ready, clock=run == 0)


async def mixed_run(dut, seed, ready, clock):
    bench = Bench(dut, seed=seed, ready=ready)
    await bench.start(clock)
    rng = bench.rng
    answer_conns = list(range(200, 216))
    ordered_conns = list(range(216, 220))
    request_conns = list(range(220, 228))
    targets, answers = {}, {}
    for n, conn in enumerate(answer_conns):
        activate(bench, conn)
        bench.context(conn)["rwin"]["ack_base"] = 3000 + n
        specs = [{"rsn": r, "psn": 3000 + n + r, "op": rng.choice([OP_PUSH, OP_PULL])}
                 for r in range(6)]
        targets[conn] = build_targets(bench, conn, specs, 1000 + 8 * n)
        answers[conn] = []
    held_order = {}
    for n, conn in enumerate(ordered_conns):
        activate(bench, conn, ordered=True)
        specs = [{"rsn": 40 + r, "psn": 40 + r,
                  "state": TTT_CLOSED if rng.random() < 0.15 else TTT_HELD} for r in range(11)]
        idx = build_targets(bench, conn, specs, 1200 + 16 * n)
        for a, b in zip(idx, idx[1:]):
            entry = bench.ttt.get(a)
            entry["work_next"] = b
            bench.ttt.put(a, entry)
        rcv = bench.context(conn)["rcv"]
        rcv["next_dlv_rsn"] = 40
        rcv["held"] = {"head": idx[0], "tail": idx[-1], "valid": 1}
        held_order[conn] = [40 + r for r, spec in enumerate(specs) if spec["state"] == TTT_HELD]
    for conn in request_conns:
        activate(bench, conn)
    sent = {conn: [] for conn in request_conns + [228]}

    # Answer every target entry once, in a random order, with some stale copies
    plan = [(conn, idx) for conn in answer_conns for idx in targets[conn]]
    rng.shuffle(plan)
    stale = 0
    for step in range(400):
        pick = rng.random()
        if pick < 0.3:
            conn = rng.choice(request_conns + [228])
            req = random_request(rng, conn)
            sent[conn].append(req)
            bench.req_q.append(req)
        elif pick < 0.6 and plan:
            conn, idx = plan.pop()
            kind = rng.choice([RSP_SUCCESS, RSP_SUCCESS, RSP_RNR, RSP_CIE])
            rsp = answer(bench, idx, kind, delay=60, code=3, handle=idx, length=64)
            answers[conn].append(rsp)
            bench.rsp_q.append(rsp)
            if rng.random() < 0.1:
                bench.rsp_q.append(dict(rsp, atag=rsp["atag"] ^ 0x80))
                stale += 1
        elif pick < 0.7:
            bench.held_q.append(rng.choice(ordered_conns))
        elif pick < 0.75:
            bench.fire_q.append((rng.choice(answer_conns), TK_RNR))
        elif pick < 0.8:
            bench.cw_q.append(rng.choice(request_conns))
        await bench.cycles(rng.randrange(0, 3))
    for conn, idx in plan:
        rsp = answer(bench, idx, RSP_SUCCESS)
        answers[conn].append(rsp)
        bench.rsp_q.append(rsp)
    for conn in ordered_conns:
        bench.held_q.append(conn)
    await bench.settle(quiet=60)
    cocotb.log.info("mixed traffic settled at cycle %d", bench.cycle)

    for conn in request_conns:
        check_request_lists(bench, conn, sent[conn])
    assert [c["tag"] for c in bench.cpl] == [r["tag"] for r in sent[228]]

    for conn in ordered_conns:
        got = [d["rsn"] for d in bench.dlv if d["conn"] == conn]
        assert got == held_order[conn], f"conn {conn}: delivered {got}"
        assert bench.context(conn)["rcv"]["next_dlv_rsn"] == 51
        assert not bench.context(conn)["rcv"]["held"]["valid"]

    for conn in answer_conns:
        ack_base, bitmap, alive, nack, pull_data, target_rnr, states, wakes = \
            expected_answers(bench, 3000 + answer_conns.index(conn), targets[conn],
                             answers[conn])
        ctx = bench.context(conn)
        assert (ctx["rwin"]["ack_base"], ctx["rwin"]["ack_bitmap"]) == (ack_base, bitmap)
        check_ttt_list(bench, conn, alive)
        assert list_order(bench, ctx["rcv"]["nack"], "nack_next") == nack
        assert list_order(bench, ctx["txn"]["pull_data_q"], "work_next") == pull_data
        assert list_order(bench, ctx["txn"]["target_rnr_q"], "work_next") == target_rnr
        for idx, state in states.items():
            assert bench.ttt.get(idx)["dyn"]["state"] == state
        for ack in (0, 1):
            got = sum(1 for w in bench.wakes if w["conn"] == conn and w["ack"] == ack)
            assert got == wakes[ack], f"conn {conn}: {got} wakes with ack {ack}"
    arms = sum(1 for arm in bench.arms if arm["id"] & 3 == TK_RNR)
    assert bench.counts.get(CNT_STALE_ANSWER, 0) == stale
    assert not bench.ttt.out - set(i for c in answer_conns for i in targets[c]) - \
        set(i for c in ordered_conns for i in range(1200, 1300)), "unexpected TTT frees"
    assert not bench.errors
    cocotb.log.info("all connections match the model, %d arms, %d stale answers", arms, stale)
    bench.stop()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in the middle of traffic leaves the unit ready for a clean start."""
    bench = Bench(dut, seed=20, ready=0.6)
    await bench.start()
    rng = bench.rng
    for conn in range(400, 408):
        activate(bench, conn)
    for _ in range(60):
        bench.req_q.append(random_request(rng, rng.choice(range(400, 409))))
    conn = 420
    activate(bench, conn)
    idx = build_targets(bench, conn, [{"rsn": r, "psn": r} for r in range(6)], 3000)
    for i in idx:
        bench.rsp_q.append(answer(bench, i, rng.choice([RSP_SUCCESS, RSP_RNR])))
    bench.fire_q.append((conn, TK_RNR))
    await bench.cycles(70)
    assert bench.req_q and bench.outstanding, "reset came after the traffic ended"
    bench.stop()
    cocotb.log.info("reset with %d requests waiting and %d locks out", len(bench.req_q),
                    bench.outstanding)

    # Start again from clean models, with requests offered in the first cycle
    bench = Bench(dut, seed=21, ready=0.6)
    activate(bench, 1)
    sent = [random_request(bench.rng, 1) for _ in range(20)]
    bench.req_q.extend(sent)
    await bench.start(clock=False)
    await bench.settle()
    check_request_lists(bench, 1, sent)
    assert len(bench.wakes) == 20 and not bench.cpl and not bench.dlv
    cocotb.log.info("20 requests after the reset listed correctly")


def test_txn():
    sources = runner.read_filelist("isz_txn.f")
    build = runner.BUILD / "txn" / "unit"
    runner.run("isz_txn", "test_txn", sources, "txn/unit", test_dir=build,
               extra_env={"PYTHONPATH": os.pathsep.join([str(runner.ROOT / "dv"), str(HERE)])})

