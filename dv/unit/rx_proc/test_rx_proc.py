"""Receive processor unit tests."""

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

from common import runner  # noqa: E402
from harness import E, P, T, Harness  # noqa: E402

WITH_ULP = E["TTT_WITH_ULP"]

# The rate case runs on its own build with more connections
RATE_CONNS = int(os.environ.get("RX_RATE_CONNS", "0"))


def bits(value, count=128):
    return [i for i in range(count) if value >> i & 1]


class WindowModel:
    """Receiver window of one connection, from the protocol rules."""

    def __init__(self, ordered=False):
        self.rcv_base = 0
        self.received = set()
        self.acked = set()
        self.ack_base = 0
        self.ordered = ordered
        self.next_rsn = 0

    def push(self, psn):
        """Return the outcome of a push on an unordered connection."""
        if psn < self.ack_base:
            return "duplicate"
        if psn >= self.ack_base + 128:
            return "oow"
        if psn < self.rcv_base or psn in self.received:
            return "duplicate"
        self.received.add(psn)
        while self.rcv_base in self.received:
            self.received.discard(self.rcv_base)
            self.rcv_base += 1
        return "deliver"

    def rcv_bitmap(self):
        return sum(1 << (psn - self.rcv_base) for psn in self.received)


@cocotb.test()
async def rx_unordered_push(dut):
    """In-order, out-of-order, duplicate and out-of-window pushes on an unordered connection."""
    tb = Harness(dut, seed=3)
    tb.activate(1)
    await tb.start()

    cocotb.log.info("ten pushes in order")
    for psn in range(10):
        tb.push(1, psn=psn, rsn=psn, itt_idx=psn, t1=500 + psn, length=64, handle=0x1000 + psn)
    await tb.settle()
    assert [d["psn"] for d in tb.dlv] == list(range(10))
    assert [d["handle"] for d in tb.dlv] == [0x1000 + p for p in range(10)]
    assert len({d["ttt_idx"] for d in tb.dlv}) == 10
    for d in tb.dlv:
        entry = tb.ttt.get(d["ttt_idx"])
        assert entry["dyn"]["state"] == WITH_ULP
        assert entry["st"]["psn"] == d["psn"] and entry["st"]["conn"] == 1
        assert entry["st"]["atag"] == d["atag"]
    ctx = tb.get_ctx(1)
    assert ctx["rwin"]["rcv_base"] == 10 and ctx["rwin"]["rcv_bitmap"] == 0
    assert ctx["rcv"]["ack_owed"] == 1
    assert ctx["rcv"]["echo_t1"] == 509
    assert ctx["txn"]["ttt_count"] == 10
    assert ctx["txn"]["ttt_list"]["valid"] == 1
    assert sorted(a["id"] & 3 for a in tb.out["arm"]) == sorted([E["TK_ACK"], E["TK_RECLAIM"]])
    reclaim = [a for a in tb.out["arm"] if a["id"] & 3 == E["TK_RECLAIM"]][0]
    assert reclaim["id"] >> 2 == 1
    assert 50_000 < reclaim["deadline"] - tb.now() <= 100_000, "reclaim deadline"

    # Walk the TTT list
    idx = ctx["txn"]["ttt_list"]["head"]
    order = []
    for _ in range(10):
        order.append(tb.ttt.get(idx)["st"]["psn"])
        if idx == ctx["txn"]["ttt_list"]["tail"]:
            break
        idx = tb.ttt.get(idx)["list_next"]
    assert order == list(range(10))

    cocotb.log.info("duplicate, gap and out-of-window pushes")
    tb.push(1, psn=3, rsn=3)
    tb.push(1, psn=12, rsn=12)
    tb.push(1, psn=200, rsn=200)
    await tb.settle()
    assert [d["psn"] for d in tb.dlv[10:]] == [12]
    ctx = tb.get_ctx(1)
    assert ctx["rwin"]["rcv_base"] == 10 and ctx["rwin"]["rcv_bitmap"] == 1 << 2
    assert ctx["rcv"]["oow_owed"] == 1 and ctx["rcv"]["oow_psn"] == 200
    assert tb.count("CNT_RX_DUPLICATE") == 1
    assert tb.count("CNT_RX_OUT_OF_WINDOW") == 1
    assert tb.count("CNT_RX_PACKETS") == 13


@cocotb.test()
async def rx_ordered_hold(dut):
    """Ordered delivery holds above the gap, drops below the held tail and asks for held walks."""
    tb = Harness(dut, seed=4)
    tb.activate(2, ordered=1)
    await tb.start()

    for psn, rsn in ((0, 0), (2, 2), (3, 3)):
        tb.push(2, psn=psn, rsn=rsn)
    await tb.settle()
    assert [d["rsn"] for d in tb.dlv] == [0]
    ctx = tb.get_ctx(2)
    held = ctx["rcv"]["held"]
    assert held["valid"] == 1 and ctx["rcv"]["held_tail_rsn"] == 3
    assert tb.ttt.get(held["head"])["dyn"]["state"] == E["TTT_HELD"]
    assert tb.ttt.get(held["head"])["work_next"] == held["tail"]
    assert ctx["rcv"]["next_dlv_rsn"] == 1

    cocotb.log.info("the missing RSN arrives")
    tb.push(2, psn=1, rsn=1)
    await tb.settle()
    assert [d["rsn"] for d in tb.dlv] == [0, 1]
    assert tb.out["held"] == [2]
    assert tb.get_ctx(2)["rcv"]["next_dlv_rsn"] == 2

    cocotb.log.info("an arrival below the held tail is dropped")
    tb.push(2, psn=5, rsn=5)
    tb.push(2, psn=4, rsn=4)
    await tb.settle()
    ctx = tb.get_ctx(2)
    assert ctx["rcv"]["held_tail_rsn"] == 5
    assert ctx["rcv"]["order_wait_owed"] == 1 and ctx["rcv"]["order_wait_psn"] == 4
    assert ctx["rcv"]["order_wait_rsn"] == 4 and ctx["rcv"]["order_wait_code"] == E["PT_PUSH"]
    assert not ctx["rwin"]["rcv_bitmap"] >> 2 & 1
    assert tb.count("CNT_RX_DROP_ORDER") == 1

    cocotb.log.info("resyncs above the held tail, of a held PSN and below the tail")
    tb.push(2, ptype="PT_RESYNC", psn=6, rsn=6)
    tb.push(2, ptype="PT_RESYNC", psn=3, rsn=3)
    tb.push(2, ptype="PT_RESYNC", psn=4, rsn=4)
    await tb.settle()
    ctx = tb.get_ctx(2)
    marker = ctx["rcv"]["held"]["tail"]
    assert ctx["rcv"]["held_tail_rsn"] == 6
    assert tb.ttt.get(marker)["dyn"]["state"] == E["TTT_CLOSED"]
    assert tb.ttt.get(marker)["st"]["psn"] == 6
    held3 = [d for d in range(16) if tb.ttt.get(d)["st"]["psn"] == 3 and
             tb.ttt.get(d)["st"]["conn"] == 2]
    assert tb.ttt.get(held3[0])["dyn"]["state"] == E["TTT_CLOSED"]
    base = ctx["rwin"]["rcv_base"]
    assert base == 4 and ctx["rwin"]["rcv_bitmap"] == 0b110
    assert ctx["rwin"]["ack_bitmap"] >> (6 - ctx["rwin"]["ack_base"]) & 1
    assert tb.count("CNT_RX_DROP_ORDER") == 2
    assert tb.count("CNT_RESYNC_RECEIVED") == 3
    assert [e["psn"] for e in tb.errq] == [6, 3]


@cocotb.test()
async def rx_ack(dut):
    """An EACK updates the peer state, RACK and RTT, and sends one rate event."""
    tb = Harness(dut, seed=5)
    tb.activate(1)
    tb.set_ctx(1, snd=dict(tx_blocked=1))
    await tb.start()

    rx_time = tb.now() + 4000
    echo = (rx_time - 1500) & 0xFFFFFFFF
    ext = dict(rcv_bitmap=0b1010, ack_bitmap=0b10)
    tb.ack(1, ext=ext, rx_time=rx_time, rcv_base=5, ack_base=3, req_base=2, req_bitmap=0b100,
           echo_t1=echo, residence=300, retry_valid=1, retry_psn=7, retry_attempt=1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    peer = ctx["peer"]
    assert (peer["rcv_base"], peer["ack_base"], peer["req_base"]) == (5, 3, 2)
    assert peer["rcv_bitmap"] == 0b1010 and peer["ack_bitmap"] == 0b10
    assert peer["req_bitmap"] == 0b100
    assert (peer["retry_valid"], peer["retry_psn"], peer["retry_attempt"]) == (1, 7, 1)
    assert ctx["snd"]["rack_t1"] == echo and ctx["snd"]["rack_rtt"] == 1200
    assert ctx["snd"]["srtt"] == 1200 and ctx["snd"]["tx_blocked"] == 0
    assert ctx["cc"]["pending"] == 1
    assert len(tb.out["rue"]) == 1
    assert [w["ack"] for w in tb.out["wake"]] == [0]
    assert [f[0] for f in tb.out["fu"]] == [1]
    stamp = ctx["snd"]["last_ack_time"]
    assert 0 < (tb.now() - stamp) % (1 << 32) < 500

    cocotb.log.info("a second ACK while the rate event is pending")
    tb.ack(1, rx_time=rx_time + 100, rcv_base=7, ack_base=3, req_base=2,
           echo_t1=echo + 50, residence=100)
    await tb.settle()
    ctx = tb.get_ctx(1)
    # The acknowledged base stayed behind, so the lost-NACK wait goes on
    assert ctx["snd"]["last_ack_time"] == stamp
    assert ctx["peer"]["rcv_base"] == 7 and ctx["peer"]["rcv_bitmap"] == 0
    assert ctx["peer"]["ack_bitmap"] == 0b10
    assert ctx["cc"]["retrigger"] == 1 and ctx["cc"]["sample_acked"] == 2
    assert ctx["snd"]["srtt"] == 1200 + (1450 - 1200) // 8
    assert len(tb.out["rue"]) == 1
    assert len(tb.out["fu"]) == 2

    cocotb.log.info("an older ACK changes no base")
    tb.ack(1, rcv_base=4, ack_base=2, req_base=1, echo_t1=echo - 10)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert (ctx["peer"]["rcv_base"], ctx["peer"]["ack_base"], ctx["peer"]["req_base"]) == (7, 3, 2)
    assert ctx["snd"]["rack_t1"] == echo + 50
    assert ctx["snd"]["last_ack_time"] == stamp

    cocotb.log.info("an ACK that moves the acknowledged base restarts the lost-NACK wait")
    tb.ack(1, rcv_base=7, ack_base=4, req_base=2, echo_t1=echo + 60)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert ctx["peer"]["ack_base"] == 4
    assert ctx["snd"]["last_ack_time"] != stamp
    assert (tb.now() - ctx["snd"]["last_ack_time"]) % (1 << 32) < 500


@cocotb.test()
async def rx_first_sample_before_zero(dut):
    """The first ACK gives the RTT sample also when its echo lies before zero in serial order,
    and an older echo after it gives none."""
    tb = Harness(dut, seed=6)
    tb.activate(2)
    await tb.start()

    rx_time = tb.now() + 4000
    echo = (1 << 32) - 700
    tb.ack(2, rx_time=(1 << 32) + 500, rcv_base=1, ack_base=1, echo_t1=echo, residence=200)
    await tb.settle()
    snd = tb.get_ctx(2)["snd"]
    cocotb.log.info("first echo %d: RACK time %d, RTT %d, smoothed %d", echo, snd["rack_t1"],
                    snd["rack_rtt"], snd["srtt"])
    assert snd["rack_t1"] == echo and snd["rack_rtt"] == 1000 and snd["srtt"] == 1000

    tb.ack(2, rx_time=rx_time, rcv_base=1, ack_base=1, echo_t1=echo - 100, residence=200)
    await tb.settle()
    snd = tb.get_ctx(2)["snd"]
    assert snd["rack_t1"] == echo and snd["srtt"] == 1000


def rate_event(word):
    """Split a rate event into its sample fields."""
    return dict(kind=word >> 240 & 3, acked=word >> 224 & 0xFFFF, t1=word >> 192 & 0xFFFFFFFF,
                rx_time=word >> 160 & 0xFFFFFFFF, residence=word >> 128 & 0xFFFFFFFF)


@cocotb.test()
async def rx_nack_rate_sample(dut):
    """An RNR NACK repeats the delay sample of the last ACK, at either half of the time range."""
    tb = Harness(dut, seed=7)
    await tb.start()
    for conn, high in ((1, 0), (2, 1 << 31)):
        tb.activate(conn)
        rx_time = high | (tb.now() + 4000)
        echo = rx_time - 1010
        sample = dict(t1=echo, rx_time=rx_time, residence=250)
        tb.itt.put(conn, st=dict(conn=conn, rsn=3, op=0, tag=conn),
                   dyn=dict(state=E["ITT_SENT"], psn=40, attempt=0))
        tb.ack(conn, rx_time=rx_time, rcv_base=1, ack_base=1, echo_t1=echo, residence=250)
        await tb.settle()
        assert rate_event(tb.out["rue"][-1]) == dict(sample, kind=E["RUE_ACK"], acked=1)

        cocotb.log.info("RNR NACK on connection %d after its rate result", conn)
        tb.set_ctx(conn, cc=dict(pending=0))
        tb.push(conn, ptype="PT_NACK", nack_kind=E["NK_RNR"], itt_idx=conn, rsn=3, psn=40,
                attempt=0, delay=50, rx_time=rx_time + 3000)
        await tb.settle()
        event = rate_event(tb.out["rue"][-1])
        cocotb.log.info("NACK event %s", event)
        assert len(tb.out["rue"]) == 2 * conn
        assert event == dict(sample, kind=E["RUE_NACK"], acked=0)
        assert tb.get_ctx(conn)["cc"]["pending"] == 1


@cocotb.test()
async def rx_nack(dut):
    """RNR NACKs queue their ITT entries at the tail of the RNR queue and CIE NACKs at its head,
    stale NACKs are ignored, others go to loss."""
    tb = Harness(dut, seed=6)
    tb.activate(1)
    await tb.start()
    for idx, rsn in ((3, 7), (4, 8)):
        tb.itt.put(idx, st=dict(conn=1, rsn=rsn, op=0, tag=0x40 + idx),
                   dyn=dict(state=E["ITT_SENT"], psn=20 + idx, attempt=0))

    tb.push(1, ptype="PT_NACK", nack_kind=E["NK_RNR"], itt_idx=3, rsn=7, psn=23, attempt=0,
            delay=5)
    await tb.settle()
    entry = tb.itt.get(3)
    assert entry["dyn"]["state"] == E["ITT_RNR_WAIT"]
    arm = tb.out["arm"][-1]
    assert arm["id"] & 3 == E["TK_RNR"] and arm["id"] >> 2 == 1
    assert entry["dyn"]["due"] == arm["deadline"] & 0xFFFFFFFF
    assert 5000 <= arm["deadline"] - tb.now() + 200 <= 5400
    ctx = tb.get_ctx(1)
    assert ctx["txn"]["rnr_q"] == dict(head=3, tail=3, valid=1)
    assert ctx["peer"]["retry_valid"] == 1 and ctx["peer"]["retry_psn"] == 23
    # No ACK has given a delay sample yet, so the NACK makes no rate event
    assert ctx["cc"]["pending"] == 0 and len(tb.out["rue"]) == 0

    cocotb.log.info("CIE NACK, stale NACK and order-wait NACK")
    tb.push(1, ptype="PT_NACK", nack_kind=E["NK_CIE"], itt_idx=4, rsn=8, psn=24, attempt=0,
            code=0x33)
    tb.push(1, ptype="PT_NACK", nack_kind=E["NK_RNR"], itt_idx=4, rsn=8, psn=24, attempt=2)
    tb.push(1, ptype="PT_NACK", nack_kind=E["NK_ORDER_WAIT"], psn=30, req_window=1, rsn=12,
            itt_idx=7, attempt=0, code=E["PT_PULL_REQ"])
    await tb.settle()
    entry = tb.itt.get(4)
    assert entry["dyn"]["state"] == E["ITT_RESYNC_WAIT"]
    assert entry["dyn"]["status"] == E["ST_CIE"] and entry["dyn"]["code"] == 0x33
    # The resync goes ahead of the retry, which is not yet due
    assert tb.itt.get(4)["q_next"] == 3
    assert tb.get_ctx(1)["txn"]["rnr_q"] == dict(head=4, tail=3, valid=1)
    assert tb.count("CNT_NACK_RECEIVED") == 4
    note = tb.out["fu"][-1][1]
    assert note == dict(valid=1, req_window=1, psn=30, rsn=12, itt_idx=7, attempt=0,
                        code=E["PT_PULL_REQ"], receipt=dict(valid=0, psn=0, attempt=0))
    assert [w["ack"] for w in tb.out["wake"]] == [0]


@cocotb.test()
async def rx_resync_order(dut):
    """Ending NACKs queue their resyncs at the tail of the RNR queue while its tail is a resync,
    so the resyncs leave in NACK order, and at its head while a retry waits at the tail. Every
    RNR or CIE NACK that matches returns the retransmit timeout to its base value."""
    tb = Harness(dut, seed=8)
    tb.activate(2)
    await tb.start()
    tb.set_ctx(2, snd=dict(rto_backoff=3))
    for idx in (5, 6, 9, 10):
        tb.itt.put(idx, st=dict(conn=2, rsn=idx, op=0, tag=idx),
                   dyn=dict(state=E["ITT_SENT"], psn=50 + idx, attempt=0))

    # Two CIE NACKs, an RNR NACK to retry and a CIE NACK, each taken on its own
    steps = [("NK_CIE", 5, dict(head=5, tail=5, valid=1), 1),
             ("NK_CIE", 6, dict(head=5, tail=6, valid=1), 1),
             ("NK_RNR", 9, dict(head=5, tail=9, valid=1), 0),
             ("NK_CIE", 10, dict(head=10, tail=9, valid=1), 0)]
    for kind, idx, queue, tail_resync in steps:
        tb.push(2, ptype="PT_NACK", nack_kind=E[kind], itt_idx=idx, rsn=idx, psn=50 + idx,
                attempt=0, code=0x44, delay=5)
        await tb.settle()
        txn, snd = tb.get_ctx(2)["txn"], tb.get_ctx(2)["snd"]
        cocotb.log.info("%s of ITT entry %d: rnr_q %s, rnr_tail_resync %d, rto_backoff %d", kind,
                        idx, txn["rnr_q"], txn["rnr_tail_resync"], snd["rto_backoff"])
        assert txn["rnr_q"] == queue and txn["rnr_tail_resync"] == tail_resync
        assert snd["rto_backoff"] == 0
        tb.set_ctx(2, snd=dict(rto_backoff=2))

    # Follow the links from the head
    order = [10]
    while order[-1] != 9:
        order.append(tb.itt.get(order[-1])["q_next"])
    cocotb.log.info("RNR queue %s", order)
    assert order == [10, 5, 6, 9]

    # A stale NACK leaves the backoff alone
    tb.push(2, ptype="PT_NACK", nack_kind=E["NK_CIE"], itt_idx=5, rsn=5, psn=55, attempt=0,
            code=0x44)
    await tb.settle()
    assert tb.get_ctx(2)["snd"]["rto_backoff"] == 2


@cocotb.test()
async def rx_ending_nacks(dut):
    """A CIE NACK, or an RNR NACK of attempt 7, shows in the intake's table from the cycle after
    its beat is taken until it is decided, and the intake holds the stream while the table is
    full. Every RNR and CIE NACK that matches counts its receipt, and an ending one sets the
    resend hold."""
    tb = Harness(dut, seed=9)
    tb.activate(1)
    tb.activate(2)
    await tb.start()
    for idx in range(1, 7):
        tb.itt.put(idx, st=dict(conn=1, rsn=idx, op=0, tag=idx),
                   dyn=dict(state=E["ITT_SENT"], psn=40 + idx, attempt=7 if idx == 2 else 0))

    # Hold the acquires so the table fills, then let them go
    tb.acq_block = lambda cycle: cycle < 200
    nacks = [(1, "NK_CIE", 1, 0), (1, "NK_RNR", 2, 7), (1, "NK_RNR", 3, 0), (2, "NK_CIE", 9, 0),
             (1, "NK_CIE", 4, 0), (1, "NK_CIE", 5, 0), (1, "NK_CIE", 6, 0)]
    words = {}
    for conn, kind, idx, attempt in nacks:
        tb.push(conn, ptype="PT_NACK", nack_kind=E[kind], itt_idx=idx, rsn=idx, psn=40 + idx,
                attempt=attempt, code=0x21)
        words[tb.beats[-1][0]] = (conn, idx, kind == "NK_CIE" or attempt == 7)
    await tb.settle(400)

    taken = {words[word][:2]: cycle for cycle, word in tb.taken if word in words}
    shown = {}
    for cycle, entries in tb.ends:
        for entry in entries:
            shown.setdefault(entry, []).append(cycle)
    cocotb.log.info("NACKs taken at %s, shown in the table at %s", taken,
                    {entry: (cycles[0], cycles[-1]) for entry, cycles in shown.items()})
    full = [cycle for cycle, entries in tb.ends if len(entries) == P.params["NACK_ENDS"]]
    for conn, idx, ending in words.values():
        if ending:
            assert shown[(conn, idx)][0] == taken[(conn, idx)] + 1
        else:
            assert (conn, idx) not in shown
    assert full and taken[(1, 5)] > full[0] and taken[(1, 5)] >= 200
    assert tb.ends[-1][1] == []

    # Six receipts on conn 1, five of them ending. The CIE NACK of conn 2 names no entry.
    snd = tb.get_ctx(1)["snd"]
    cocotb.log.info("conn 1: receipt_walks %d, ended_hold %d, follow-ups %d", snd["receipt_walks"],
                    snd["ended_hold"], len(tb.out["fu"]))
    assert (snd["receipt_walks"], snd["ended_hold"]) == (6, 1)
    assert tb.get_ctx(2)["snd"]["ended_hold"] == 0
    assert len([n for c, n in tb.out["fu"] if c == 1 and n["receipt"]["valid"]]) == 6


@cocotb.test()
async def rx_rnr_nack_burst(dut):
    """RNR NACKs of first copies are taken one every 4 cycles while loss recovery takes no
    follow-up. Each takes a free follow-up place or none, and receipt_walks counts only the
    receipts that got a place. An ending NACK behind them still gets its place and its count."""
    tb = Harness(dut, seed=21)
    for conn in range(4):
        tb.activate(conn)
    await tb.start()
    for idx in range(16):
        tb.itt.put(idx, st=dict(conn=idx % 4, rsn=idx, op=0, tag=idx),
                   dyn=dict(state=E["ITT_SENT"], psn=40 + idx, attempt=0))
    tb.stopped.add("fu")

    # Twelve RNR NACKs back to back, the connections taking turns
    words = {}
    for idx in range(12):
        tb.push(idx % 4, ptype="PT_NACK", nack_kind=E["NK_RNR"], itt_idx=idx, rsn=idx,
                psn=40 + idx, attempt=0, delay=1000)
        words[tb.beats[-1][0]] = idx
    for _ in range(200):
        await RisingEdge(dut.clk)
    cycles = [cycle for cycle, word in tb.taken if word in words]
    queued = int(dut.u_dut.fu_level.value)
    cocotb.log.info("12 RNR NACKs taken at cycles %s, %d follow-ups waiting", cycles, queued)
    assert len(cycles) == 12 and cycles[-1] - cycles[0] <= 4 * 11
    assert tb.count("CNT_NACK_RECEIVED") == 12

    # A CIE NACK still finds its place
    tb.push(3, ptype="PT_NACK", nack_kind=E["NK_CIE"], itt_idx=15, rsn=15, psn=55, attempt=0,
            code=0x31)
    for _ in range(100):
        await RisingEdge(dut.clk)
    snd = tb.get_ctx(3)["snd"]
    cocotb.log.info("conn 3: receipt_walks %d, ended_hold %d", snd["receipt_walks"],
                    snd["ended_hold"])
    assert snd["ended_hold"] == 1

    # Every counted receipt comes out of the queue, and no other
    tb.stopped.clear()
    await tb.settle()
    for conn in range(4):
        followed = len([n for c, n in tb.out["fu"] if c == conn and n["receipt"]["valid"]])
        snd = tb.get_ctx(conn)["snd"]
        cocotb.log.info("conn %d: %d receipt follow-ups, receipt_walks %d", conn, followed,
                        snd["receipt_walks"])
        assert snd["receipt_walks"] == followed
    assert 0 < len(tb.out["fu"]) < 13
    assert tb.get_ctx(3)["snd"]["ended_hold"] == 1


@cocotb.test()
async def rx_pull_data(dut):
    """Pull data completes an unordered pull at once and a pull-data resync ends a pull."""
    tb = Harness(dut, seed=7)
    tb.activate(1)
    await tb.start()
    for idx, rsn in ((5, 9), (6, 10)):
        tb.itt.put(idx, st=dict(conn=1, rsn=rsn, op=1, tag=0x55 + idx, length=300),
                   dyn=dict(state=E["ITT_SENT"]))

    tb.push(1, ptype="PT_PULL_DATA", psn=0, rsn=9, itt_idx=5, length=100)
    tb.push(1, ptype="PT_PULL_DATA", psn=0, rsn=9, itt_idx=5, length=100)
    tb.push(1, ptype="PT_RESYNC", psn=1, rsn=10, itt_idx=6, code=E["PT_PULL_DATA"])
    await tb.settle()
    assert len(tb.cpl) == 1
    assert tb.cpl[0]["tag"] == 0x5A and tb.cpl[0]["length"] == 100
    assert tb.cpl[0]["status"] == E["ST_SUCCESS"]
    entry = tb.itt.get(5)
    assert entry["dyn"]["state"] == E["ITT_REPORTED"] and entry["dyn"]["data_received"] == 1
    # The entry keeps its request length for a walk that ends the pull in another way
    assert entry["st"]["length"] == 300 and entry["dyn"]["received_length"] == 100
    entry = tb.itt.get(6)
    assert entry["dyn"]["state"] == E["ITT_COMPLETE"]
    assert entry["dyn"]["status"] == E["ST_RETRY_EXHAUSTED"]
    ctx = tb.get_ctx(1)
    assert ctx["rwin"]["rcv_base"] == 2 and ctx["rwin"]["ack_base"] == 2
    assert tb.count("CNT_RX_DUPLICATE") == 1
    assert [e["code"] for e in tb.errq] == [E["EQ_RESYNC_RECEIVED"]]


@cocotb.test()
async def rx_resync_and_retry(dut):
    """Resync closes or frees the target entry, and an RNR retry is delivered again."""
    tb = Harness(dut, seed=8)
    tb.activate(1)
    await tb.start()
    for psn in range(4):
        tb.push(1, psn=psn, rsn=psn)
    await tb.settle()
    idx = {d["psn"]: d["ttt_idx"] for d in tb.dlv}

    # Answer PSNs 1 and 2 with RNR, as the transaction sublayer would
    for psn, prev, nxt in ((1, 0, idx[2]), (2, idx[1], 0)):
        entry = tb.ttt.get(idx[psn])
        entry["dyn"]["state"] = E["TTT_NACKED"]
        entry["dyn"]["nack_kind"] = E["NK_RNR"]
        entry["nack_prev"], entry["nack_next"] = prev, nxt
        tb.ttt.put(idx[psn], **entry)
    tb.set_ctx(1, rcv=dict(nack=dict(head=idx[1], tail=idx[2], valid=1)))

    cocotb.log.info("resync of a delivered PSN and of a NACKED PSN")
    tb.push(1, ptype="PT_RESYNC", psn=0, rsn=0)
    tb.push(1, ptype="PT_RESYNC", psn=1, rsn=1)
    await tb.settle()
    assert tb.ttt.get(idx[0])["dyn"]["state"] == E["TTT_CLOSED"]
    assert tb.ttt.get(idx[1])["dyn"]["state"] == E["TTT_FREE"]
    assert idx[1] in tb.ttt.free
    ctx = tb.get_ctx(1)
    assert ctx["rcv"]["nack"] == dict(head=idx[2], tail=idx[2], valid=1)
    assert ctx["txn"]["ttt_list"]["head"] == idx[0]
    assert tb.ttt.get(idx[0])["list_next"] == idx[2]
    assert tb.ttt.get(idx[2])["list_prev"] == idx[0]
    assert ctx["txn"]["ttt_count"] == 3
    assert ctx["rwin"]["ack_base"] == 2 and ctx["rwin"]["ack_bitmap"] == 0
    assert len(tb.errq) == 2

    cocotb.log.info("retry with the wrong attempt, then the right one")
    tb.push(1, psn=2, rsn=2, retry=1, attempt=2, handle=0xBEEF)
    tb.push(1, psn=2, rsn=2, retry=1, attempt=1, handle=0xBEEF)
    await tb.settle()
    assert len(tb.dlv) == 5
    retry = tb.dlv[-1]
    assert retry["retry"] == 1 and retry["ttt_idx"] == idx[2] and retry["handle"] == 0xBEEF
    entry = tb.ttt.get(idx[2])
    assert entry["dyn"]["state"] == WITH_ULP and entry["st"]["attempt"] == 1
    ctx = tb.get_ctx(1)
    assert ctx["rcv"]["nack"]["valid"] == 0
    assert (ctx["rcv"]["retry_valid"], ctx["rcv"]["retry_psn"], ctx["rcv"]["retry_attempt"]) == \
        (1, 2, 1)

    cocotb.log.info("NACK query answered from the list head or with none pending")
    tb.push(1, ptype="PT_NACK_QUERY", psn=0)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert ctx["rcv"]["none_pending_owed"] == 1 and ctx["rcv"]["nack_cursor_valid"] == 0


@cocotb.test()
async def rx_nack_query(dut):
    """A NACK query owes the NACK of the list head and leaves the cursor alone, or with an empty
    list owes NONE_PENDING and an ACK."""
    tb = Harness(dut, seed=12)
    tb.activate(1)
    tb.activate(2)
    await tb.start()
    tb.set_ctx(1, rcv=dict(nack=dict(head=5, tail=6, valid=1)))
    tb.push(1, ptype="PT_NACK_QUERY", psn=0)
    tb.push(2, ptype="PT_NACK_QUERY", psn=0)
    await tb.settle()
    listed = tb.get_ctx(1)["rcv"]
    assert listed["head_nack_owed"] == 1 and listed["nack_cursor_valid"] == 0
    assert listed["none_pending_owed"] == 0 and listed["ack_owed"] == 0
    empty = tb.get_ctx(2)["rcv"]
    cocotb.log.info("empty list: none pending %d, ACK owed %d", empty["none_pending_owed"],
                    empty["ack_owed"])
    assert empty["nack_cursor_valid"] == 0 and empty["head_nack_owed"] == 0
    assert empty["none_pending_owed"] == 1 and empty["ack_owed"] == 1


@cocotb.test()
async def rx_random_windows(dut):
    """Random pushes on three connections under backpressure, checked against a window model."""
    tb = Harness(dut, seed=9, backpressure=0.3)
    for conn in range(3):
        tb.activate(conn)
    await tb.start()
    models = {conn: WindowModel() for conn in range(3)}
    cursor = {conn: 0 for conn in range(3)}
    sent = []
    seen = []
    for step in range(600):
        conn = tb.rng.randrange(3)
        psn = min(127, max(0, cursor[conn] + tb.rng.randint(-4, 12)))
        cursor[conn] += tb.rng.random() < 0.6
        if tb.rng.random() < 0.02:
            psn = 300
        sent.append((conn, psn))
        tb.push(conn, psn=psn, rsn=psn, handle=psn)
        if step % 100 == 99:
            cocotb.log.info("sent %d packets", step + 1)
            tb.hold_credits = step % 200 == 99
        if step % 8 == 7:
            # Return delivered entries to the pool, as the ULP answers would
            await tb.settle(2)
            for d in tb.dlv:
                tb.ttt.free.append(d["ttt_idx"])
            seen += tb.dlv
            tb.dlv = []
    tb.hold_credits = False
    await tb.settle()
    seen += tb.dlv

    # Every delivery must be a new PSN inside the window at that moment
    assert tb.count("CNT_RX_DROP_NO_TTT") == 0
    delivered = 0
    for conn in range(3):
        got = [d["psn"] for d in seen if d["conn"] == conn]
        sent_here = {psn for c, psn in sent if c == conn}
        for psn in got:
            assert psn in sent_here
            assert models[conn].push(psn) == "deliver", f"conn {conn} PSN {psn} delivered twice"
        ctx = tb.get_ctx(conn)
        assert ctx["rwin"]["rcv_base"] == models[conn].rcv_base
        assert ctx["rwin"]["rcv_bitmap"] == models[conn].rcv_bitmap()
        delivered += len(got)
    dropped = tb.count("CNT_RX_DROP_NO_SLOT")
    cocotb.log.info("%d packets, %d dropped for lack of a slot, %d delivered", len(sent), dropped,
                    delivered)
    assert tb.count("CNT_RX_PACKETS") == len(sent)
    assert delivered + dropped + tb.count("CNT_RX_DUPLICATE") + \
        tb.count("CNT_RX_OUT_OF_WINDOW") == len(sent)
    assert dropped > 0


@cocotb.test()
async def rx_throughput(dut):
    """One push every four cycles over four connections, with bursts of eight, loses nothing."""
    tb = Harness(dut, seed=10)
    tb.recycle = True
    for conn in range(4):
        tb.activate(conn)
    await tb.start()
    psn = [0] * 4
    total = 0
    for burst in range(25):
        for _ in range(8):
            conn = tb.rng.randrange(4)
            tb.push(conn, psn=psn[conn], rsn=psn[conn])
            psn[conn] += 1
            total += 1
        tb.idle(24)
    start = tb.cycle
    await tb.settle()
    cycles = tb.cycle - start
    cocotb.log.info("%d pushes delivered, %d dropped", len(tb.dlv), tb.count("CNT_RX_DROP_NO_SLOT"))
    assert tb.count("CNT_RX_DROP_NO_SLOT") == 0 and len(tb.dlv) == total
    for conn in range(4):
        assert tb.get_ctx(conn)["rwin"]["rcv_base"] == psn[conn]
    assert cycles > 0


@cocotb.test()
async def rx_resync_follow_ups(dut):
    """A resync that ends a pull queues a follow-up, and one that skips the next RSN asks for a
    held walk."""
    tb = Harness(dut, seed=11)
    tb.activate(1)
    tb.activate(2, ordered=1)
    await tb.start()

    cocotb.log.info("resync of a pull, so the completion walk reports it")
    tb.itt.put(6, st=dict(conn=1, rsn=10, op=1, tag=0x5B), dyn=dict(state=E["ITT_SENT"]))
    tb.push(1, ptype="PT_RESYNC", psn=0, rsn=10, itt_idx=6, code=E["PT_PULL_DATA"])
    await tb.settle()
    assert tb.itt.get(6)["dyn"]["status"] == E["ST_RETRY_EXHAUSTED"]
    assert [conn for conn, _ in tb.out["fu"]] == [1], f"follow-ups {tb.out['fu']}"

    cocotb.log.info("resync of the next RSN on an ordered connection with held arrivals")
    for psn in (0, 2, 3):
        tb.push(2, psn=psn, rsn=psn)
    await tb.settle()
    assert tb.get_ctx(2)["rcv"]["held"]["valid"] == 1 and tb.out["held"] == []
    tb.push(2, ptype="PT_RESYNC", psn=1, rsn=1)
    await tb.settle()
    assert tb.get_ctx(2)["rcv"]["next_dlv_rsn"] == 2
    assert tb.out["held"] == [2], f"held walks {tb.out['held']}"


@cocotb.test()
async def rx_resync_rnr_wait(dut):
    """A resync of a pull that waits for RNR redelivery closes it on its queue and delivers
    nothing."""
    tb = Harness(dut, seed=12)
    tb.activate(1)
    await tb.start()
    # Leave PSN 0 missing, so the request window base stays below the pull
    tb.push(1, ptype="PT_PULL_REQ", psn=1, rsn=1, req_window=1, length=100)
    await tb.settle()
    assert len(tb.dlv) == 1
    idx = tb.dlv[0]["ttt_idx"]

    # Answer the pull with RNR, as the transaction sublayer would
    entry = tb.ttt.get(idx)
    entry["dyn"]["state"] = E["TTT_RNR_WAIT"]
    tb.ttt.put(idx, **entry)
    queue = dict(head=idx, tail=idx, valid=1)
    tb.set_ctx(1, txn=dict(target_rnr_q=queue))

    cocotb.log.info("resync of the pull waiting for redelivery")
    tb.push(1, ptype="PT_RESYNC", psn=1, rsn=1, req_window=1, code=E["PT_PULL_REQ"])
    await tb.settle()
    assert len(tb.dlv) == 1, "resync delivered the pull"
    assert tb.ttt.get(idx)["dyn"]["state"] == E["TTT_CLOSED"]
    ctx = tb.get_ctx(1)
    assert ctx["txn"]["target_rnr_q"] == queue
    assert ctx["txn"]["ttt_count"] == 1
    assert [e["code"] for e in tb.errq] == [E["EQ_RESYNC_RECEIVED"]]


@cocotb.test()
async def rx_resync_below_request_base(dut):
    """A resync below the request window base closes a pull still with the ULP or waiting for
    redelivery, and is a duplicate otherwise."""
    tb = Harness(dut, seed=13)
    tb.activate(1)
    await tb.start()
    # Receive PSNs 0 and 1, so the request window base moves past both pulls
    for psn in range(2):
        tb.push(1, ptype="PT_PULL_REQ", psn=psn, rsn=psn, req_window=1, length=100)
    await tb.settle()
    assert len(tb.dlv) == 2
    idx = {d["psn"]: d["ttt_idx"] for d in tb.dlv}
    assert tb.get_ctx(1)["rwin"]["req_base"] == 2

    # Answer PSN 0 with RNR, as the transaction sublayer would
    entry = tb.ttt.get(idx[0])
    entry["dyn"]["state"] = E["TTT_RNR_WAIT"]
    tb.ttt.put(idx[0], **entry)
    queue = dict(head=idx[0], tail=idx[0], valid=1)
    tb.set_ctx(1, txn=dict(target_rnr_q=queue))

    cocotb.log.info("resyncs of the pull waiting for redelivery and of the pull with the ULP")
    tb.push(1, ptype="PT_RESYNC", psn=0, rsn=0, req_window=1, code=E["PT_PULL_REQ"])
    tb.push(1, ptype="PT_RESYNC", psn=1, rsn=1, req_window=1, code=E["PT_PULL_REQ"])
    await tb.settle()
    assert len(tb.dlv) == 2, "a resync delivered a pull"
    assert tb.ttt.get(idx[0])["dyn"]["state"] == E["TTT_CLOSED"]
    assert tb.ttt.get(idx[1])["dyn"]["state"] == E["TTT_CLOSED"]
    ctx = tb.get_ctx(1)
    assert ctx["txn"]["target_rnr_q"] == queue
    assert ctx["txn"]["ttt_count"] == 2
    assert ctx["rwin"]["req_base"] == 2 and ctx["rwin"]["req_bitmap"] == 0
    assert ctx["rcv"]["ack_owed"] == 1
    assert [e["code"] for e in tb.errq] == [E["EQ_RESYNC_RECEIVED"]] * 2
    assert tb.count("CNT_RX_DUPLICATE") == 0

    cocotb.log.info("a repeated resync and one far below the base are duplicates")
    tb.push(1, ptype="PT_RESYNC", psn=0, rsn=0, req_window=1, code=E["PT_PULL_REQ"])
    tb.push(1, ptype="PT_RESYNC", psn=(1 << 24) - 40, rsn=(1 << 24) - 40, req_window=1,
            code=E["PT_PULL_REQ"])
    await tb.settle()
    assert tb.count("CNT_RX_DUPLICATE") == 2
    assert len(tb.errq) == 2
    assert tb.ttt.get(idx[0])["dyn"]["state"] == E["TTT_CLOSED"]
    assert tb.get_ctx(1)["txn"]["ttt_count"] == 2


@cocotb.test()
async def rx_back_to_back(dut):
    """Back-to-back headers of every type to one connection are all taken, in order."""
    tb = Harness(dut, seed=12)
    tb.recycle = True
    tb.activate(1)
    tb.activate(2, ordered=1)
    await tb.start()
    count = 65

    cocotb.log.info("%d resyncs closing fresh PSNs on each connection", count)
    for conn in (1, 2):
        for psn in range(count):
            tb.push(conn, ptype="PT_RESYNC", psn=psn, rsn=psn, itt_idx=psn % 8,
                    code=E["PT_PUSH"])
    await tb.settle()
    assert tb.count("CNT_RX_DROP_NO_SLOT") == 0, f"{tb.count('CNT_RX_DROP_NO_SLOT')} dropped"
    assert tb.count("CNT_RESYNC_RECEIVED") == 2 * count
    for conn in (1, 2):
        closed = [e["psn"] for e in tb.errq if e["conn"] == conn]
        assert closed == list(range(count)), f"conn {conn} closed {closed}"
        rwin = tb.get_ctx(conn)["rwin"]
        assert rwin["rcv_base"] == count and rwin["ack_base"] == count
    assert tb.get_ctx(2)["rcv"]["next_dlv_rsn"] == count

    cocotb.log.info("%d pushes and %d pull requests on each connection", count, 30)
    for conn in (1, 2):
        for index in range(count):
            psn = count + index
            tb.push(conn, psn=psn, rsn=psn, itt_idx=index % 8, length=64, handle=psn)
        for psn in range(30):
            tb.push(conn, ptype="PT_PULL_REQ", psn=psn, rsn=2 * count + psn, req_window=1,
                    length=100)
    await tb.settle()
    assert tb.count("CNT_RX_DROP_NO_SLOT") == 0, f"{tb.count('CNT_RX_DROP_NO_SLOT')} dropped"
    for conn in (1, 2):
        got = [(d["op"], d["rsn"]) for d in tb.dlv if d["conn"] == conn]
        want = [(0, count + i) for i in range(count)] + [(1, 2 * count + i) for i in range(30)]
        assert got == want, f"conn {conn} delivered {got}"
        ctx = tb.get_ctx(conn)
        assert ctx["rwin"]["rcv_base"] == 2 * count and ctx["rwin"]["req_base"] == 30

    cocotb.log.info("%d ACKs, NACK queries and order-wait NACKs on one connection", count)
    fu_before = len(tb.out["fu"])
    for index in range(count):
        tb.ack(1, rcv_base=index, ack_base=index, req_base=0, echo_t1=index)
        tb.push(1, ptype="PT_NACK_QUERY", psn=0)
        tb.push(1, ptype="PT_NACK", nack_kind=E["NK_ORDER_WAIT"], psn=index, rsn=index,
                itt_idx=index % 8, code=E["PT_PUSH"])
    await tb.settle()
    assert tb.count("CNT_RX_DROP_NO_SLOT") == 0, f"{tb.count('CNT_RX_DROP_NO_SLOT')} dropped"
    assert tb.count("CNT_NACK_RECEIVED") == count
    notes = [note["psn"] for _, note in tb.out["fu"][fu_before:] if note["valid"]]
    assert notes == list(range(count)), f"order-wait notes {notes}"
    assert tb.get_ctx(1)["peer"]["ack_base"] == count - 1


@cocotb.test()
async def rx_acquire_held(dut):
    """An acquire held waiting by the store stays up with the same connection."""
    tb = Harness(dut, seed=14)
    tb.recycle = True
    rounds = [
        ("four held by the store", 4, None, 0.0),
        ("two held by the store, pool stalls", 2, None, 0.3),
        ("four held by the store, pool stalls", 4, None, 0.3),
        ("ready low in long spells, pool stalls", None, lambda cycle: cycle % 24 < 18, 0.3),
    ]
    for conn in range(len(rounds)):
        tb.activate(conn)
    await tb.start()

    for conn, (name, limit, block, backpressure) in enumerate(rounds):
        cocotb.log.info("conn %d: twenty pushes with deliveries held, %s", conn, name)
        tb.acq_limit = limit
        tb.acq_block = block
        tb.backpressure = backpressure
        tb.hold_credits = True
        stalls = tb.acq_stalls
        drops = tb.count("CNT_RX_DROP_NO_SLOT")
        first = len(tb.dlv)
        for psn in range(20):
            tb.push(conn, psn=psn, rsn=psn, length=64, handle=0x2000 + psn)
        await tb.settle()
        delivered = [d["psn"] for d in tb.dlv[first:]]
        stalls = tb.acq_stalls - stalls
        drops = tb.count("CNT_RX_DROP_NO_SLOT") - drops
        cocotb.log.info("conn %d: %d cycles with the acquire waiting, %d delivered, %d dropped",
                        conn, stalls, len(delivered), drops)
        assert stalls >= 20, f"only {stalls} cycles with the acquire waiting"
        assert delivered == list(range(16)), f"conn {conn} delivered {delivered}"
        assert drops == 4, f"conn {conn}: {drops} dropped"

        cocotb.log.info("conn %d: the dropped four again once the delivery slots come back", conn)
        tb.hold_credits = False
        await tb.settle()
        for psn in range(16, 20):
            tb.push(conn, psn=psn, rsn=psn, length=64, handle=0x2000 + psn)
        await tb.settle()
        delivered = [d["psn"] for d in tb.dlv[first:]]
        assert delivered == list(range(20)), f"conn {conn} delivered {delivered}"
        assert tb.get_ctx(conn)["rwin"]["rcv_base"] == 20


@cocotb.test(skip=RATE_CONNS == 0)
async def rx_pull_data_rate(dut):
    """Pull data for sixteen connections back to back is taken at one packet per cycle."""
    conns = RATE_CONNS
    tb = Harness(dut, seed=13, conns=conns)
    for conn in range(conns):
        tb.activate(conn)
    await tb.start()
    count = 4 * conns
    for index in range(count):
        conn = index % conns
        idx = index
        tb.itt.put(idx, st=dict(conn=conn, rsn=index, op=1, tag=index), dyn=dict(state=E["ITT_SENT"]))
    for index in range(count):
        conn = index % conns
        tb.push(conn, ptype="PT_PULL_DATA", psn=index // conns, rsn=index, itt_idx=index, length=8)
    await tb.settle()
    assert len(tb.cpl) == count, f"{len(tb.cpl)} completions for {count} pull data"
    assert [c["tag"] for c in sorted(tb.cpl, key=lambda c: c["tag"])] == list(range(count))
    cycles = tb.release_cycles[-count:]
    window = 16
    best = min(cycles[i + window - 1] - cycles[i] + 1 for i in range(count - window + 1))
    total = cycles[-1] - cycles[0] + 1
    cocotb.log.info("%d pull data released in %d cycles, best %d in %d cycles", count, total,
                    window, best)
    assert best <= window + 1, f"peak rate {window} packets in {best} cycles"


@cocotb.test(skip=RATE_CONNS == 0)
async def rx_ack_follow_ups(dut):
    """ACKs to more connections than the follow-up queue holds, while loss recovery takes
    none, each get a follow-up or arm the retransmit timer for now."""
    conns = RATE_CONNS
    tb = Harness(dut, seed=14, conns=conns)
    for conn in range(conns):
        tb.activate(conn)
    await tb.start()
    tb.stopped.add("fu")
    for rounds in range(2):
        for conn in range(conns):
            tb.ack(conn, rcv_base=rounds + 1, ack_base=rounds + 1, req_base=0, echo_t1=conn)
    for _ in range(400):
        await RisingEdge(dut.clk)
    cocotb.log.info("%d ACKs offered, %d follow-ups waiting", 2 * conns, int(dut.fu_valid.value))
    tb.stopped.clear()
    await tb.settle()
    followed = {conn for conn, _ in tb.out["fu"]}
    armed = {arm["id"] >> 2 for arm in tb.out["arm"]
             if arm["id"] & 3 == E["TK_RETX"] and arm["deadline"] <= tb.now()}
    cocotb.log.info("%d follow-ups for %d connections, %d retransmit timers armed for now",
                    len(tb.out["fu"]), len(followed), len(armed))
    assert tb.count("CNT_RX_PACKETS") == 2 * conns
    covered = sorted(followed | armed)
    assert covered == list(range(conns)), f"follow-ups or arms only for {covered}"
    for conn in range(conns):
        assert tb.get_ctx(conn)["peer"]["ack_base"] == 2


@cocotb.test()
async def rx_ack_receipts(dut):
    """Each ACK with a retry receipt hands the receipt to a follow-up of its own while loss
    recovery takes none, and an ACK without one merges into a waiting follow-up."""
    tb = Harness(dut, seed=15)
    tb.activate(1)
    await tb.start()
    tb.stopped.add("fu")
    for psn in (7, 8):
        tb.ack(1, rcv_base=9, ack_base=3, req_base=0, echo_t1=psn, retry_valid=1, retry_psn=psn,
               retry_attempt=1)
    tb.ack(1, rcv_base=9, ack_base=3, req_base=0, echo_t1=9)
    for _ in range(200):
        await RisingEdge(dut.clk)
    tb.stopped.clear()
    await tb.settle()
    receipts = [(note["receipt"]["psn"], note["receipt"]["attempt"])
                for _, note in tb.out["fu"] if note["receipt"]["valid"]]
    cocotb.log.info("%d follow-ups, receipts %s", len(tb.out["fu"]), receipts)
    assert receipts == [(7, 1), (8, 1)]
    assert len(tb.out["fu"]) == 2
    assert tb.get_ctx(1)["peer"]["retry_psn"] == 8


def test_rx_proc():
    sources = runner.read_filelist("isz_rx_proc.f") + [str(HERE / "tb_rx_proc.sv")]
    runner.run("tb_rx_proc", "test_rx_proc", sources, "rx_loss/rx_proc", test_dir=HERE)


def test_rx_proc_rate():
    sources = runner.read_filelist("isz_rx_proc.f") + [str(HERE / "tb_rx_proc.sv")]
    runner.run("tb_rx_proc", "test_rx_proc", sources, "rx_loss/rx_proc_rate", test_dir=HERE,
               parameters={"CONNS": 16}, testcase="rx_pull_data_rate",
               extra_env={"RX_RATE_CONNS": "16"})


def test_rx_proc_ack_follow_ups():
    sources = runner.read_filelist("isz_rx_proc.f") + [str(HERE / "tb_rx_proc.sv")]
    runner.run("tb_rx_proc", "test_rx_proc", sources, "rx_loss/rx_proc_ack_follow_ups",
               test_dir=HERE, parameters={"CONNS": 16}, testcase="rx_ack_follow_ups",
               extra_env={"RX_RATE_CONNS": "16"})
