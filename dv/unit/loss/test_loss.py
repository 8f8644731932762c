"""Loss recovery unit tests."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "rx_proc"))
sys.path.insert(0, str(HERE.parents[1]))

from common import runner  # noqa: E402
from harness import CYCLE_NS, SEGMENTS, Pool, merge  # noqa: E402
from svtypes import Package  # noqa: E402

P = Package("isz_pkg.sv", "isz_loss_pkg.sv")
T = P.types
E = P.enums
START_NS = 1_000_000


class LossHarness:
    def __init__(self, dut, seed=1, conns=4, backpressure=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.backpressure = backpressure
        self.cycle = 0
        self.start_ns = START_NS
        self.ctx = {c: 0 for c in range(conns)}
        self.locked = set()
        self.acquires = deque()
        self.desc = Pool(T["desc_t"], conns * 4, self.rng)
        self.itt = Pool(T["itt_t"], conns * 4, self.rng)
        self.ttt = Pool(T["ttt_t"], conns * 4, self.rng)
        self.desc_freed = []
        self.ttt_freed = []
        self.inputs = {"fu": deque(), "fire": deque()}
        self.cw_calls = []
        self.cw_pending = None
        self.cw_more = 0
        self.cw_next_rsn = None
        self.out = {"wake": [], "arm": [], "reclaim": []}
        self.errq = []
        self.counts = [0] * 16
        self.fu_cycles = []
        self.rel_cycles = []
        self.params = dict(
            ack_count=4, ack_timeout_ns=1000, reorder_window_ns=500, rto_min_ns=2000,
            probe_min_ns=1000, retx_limit=3, lost_nack_timeout_ns=10000,
            reclaim_timeout_ns=100000, desc_req_reserve=2, itt_push_reserve=2,
            ttt_order_reserve=2)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CYCLE_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.init_done.value = 0
        dut.params.value = T["params_t"].pack(self.params)
        for name in ["fu_valid", "fire_valid", "arm_ready", "acq_ready", "gnt_valid",
                     "desc_req_ready", "desc_rsp_valid", "desc_free_ready", "itt_req_ready",
                     "itt_rsp_valid", "ttt_req_ready", "ttt_rsp_valid", "ttt_free_ready",
                     "cw_req_ready", "cw_rsp_valid", "cw_rsp_more", "wake_ready", "reclaim_ready",
                     "now",
                     "fu_conn", "fu_note", "fire_conn", "gnt_conn", "gnt_ctx", "desc_rsp_rdata",
                     "itt_rsp_rdata", "ttt_rsp_rdata", "cw_rsp_txn"]:
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.init_done.value = 1
        cocotb.start_soon(self.loop())

    def now(self):
        return int(self.cycle * CYCLE_NS) + self.start_ns

    def set_ctx(self, conn, **segments):
        ctx = T["ctx_t"].unpack(self.ctx[conn])
        for name, fields in segments.items():
            ctx[name].update(fields)
        self.ctx[conn] = T["ctx_t"].pack(ctx)

    def get_ctx(self, conn):
        return T["ctx_t"].unpack(self.ctx[conn])

    def send_list(self, conn, descs, first=0):
        """Place descriptors on the send-order list of conn, in order."""
        idxs = list(range(first, first + len(descs)))
        for n, (idx, fields) in enumerate(zip(idxs, descs)):
            fields = dict(fields)
            st = dict(conn=conn, ptype=E["PT_PUSH"])
            st.update(fields.pop("st", {}))
            dyn = fields.pop("dyn", {})
            nxt = idxs[n + 1] if n + 1 < len(idxs) else 0
            self.desc.put(idx, st=st, dyn=dyn, next=nxt)
        self.set_ctx(conn, snd=dict(send_order=dict(head=idxs[0], tail=idxs[-1], valid=1)))
        return idxs

    async def settle(self, cycles=60):
        quiet = 0
        for _ in range(20000):
            if quiet >= cycles:
                return
            await RisingEdge(self.dut.clk)
            busy = self.inputs["fu"] or self.inputs["fire"] or self.acquires or self.locked
            quiet = 0 if busy else quiet + 1
        raise AssertionError("the design did not go idle")

    async def loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await Timer(1, unit="ps")
            self.sample()

    def chance(self):
        return self.rng.random() >= self.backpressure

    def drive(self):
        dut = self.dut
        dut.now.value = self.now()
        fu = self.inputs["fu"]
        dut.fu_valid.value = int(bool(fu))
        dut.fu_conn.value = fu[0][0] if fu else 0
        dut.fu_note.value = T["fu_note_t"].pack(fu[0][1]) if fu else 0
        fire = self.inputs["fire"]
        dut.fire_valid.value = int(bool(fire))
        dut.fire_conn.value = fire[0] if fire else 0
        dut.acq_ready.value = int(self.chance())

        gnt = None
        if self.acquires:
            conn, when = self.acquires[0]
            if conn not in self.locked and self.cycle >= when + 2:
                self.acquires.popleft()
                self.locked.add(conn)
                gnt = conn
        dut.gnt_valid.value = int(gnt is not None)
        dut.gnt_conn.value = gnt or 0
        dut.gnt_ctx.value = self.ctx[gnt] if gnt is not None else 0

        for pool, prefix in ((self.desc, "desc"), (self.itt, "itt"), (self.ttt, "ttt")):
            getattr(dut, prefix + "_req_ready").value = int(self.chance())
            rsp = pool.responses.pop(self.cycle, None)
            getattr(dut, prefix + "_rsp_valid").value = int(rsp is not None)
            getattr(dut, prefix + "_rsp_rdata").value = rsp or 0
        dut.desc_free_ready.value = int(self.chance())
        dut.ttt_free_ready.value = int(self.chance())

        dut.cw_req_ready.value = int(self.cw_pending is None and self.chance())
        rsp = self.cw_pending if self.cw_pending and self.cw_pending[0] <= self.cycle else None
        dut.cw_rsp_valid.value = int(rsp is not None)
        dut.cw_rsp_txn.value = rsp[1] if rsp else 0
        dut.cw_rsp_more.value = rsp[2] if rsp else 0
        if rsp:
            self.cw_pending = None
        dut.wake_ready.value = int(self.chance())
        dut.arm_ready.value = int(self.chance())
        dut.reclaim_ready.value = int(self.chance())

    def sample(self):
        dut = self.dut
        if int(dut.fu_valid.value) and int(dut.fu_ready.value):
            self.inputs["fu"].popleft()
            self.fu_cycles.append(self.cycle)
        if int(dut.fire_valid.value) and int(dut.fire_ready.value):
            self.inputs["fire"].popleft()
        if int(dut.acq_valid.value) and int(dut.acq_ready.value):
            self.acquires.append((int(dut.acq_conn.value), self.cycle))
        if int(dut.rel_valid.value):
            conn = int(dut.rel_conn.value)
            assert conn in self.locked
            ranges = [T["ctx_t"].field_range(name) for name in SEGMENTS]
            self.ctx[conn] = merge(self.ctx[conn], int(dut.rel_ctx.value), ranges,
                                   int(dut.rel_mask.value))
            self.locked.discard(conn)
            self.rel_cycles.append(self.cycle)

        for pool, prefix in ((self.desc, "desc"), (self.itt, "itt"), (self.ttt, "ttt")):
            if int(getattr(dut, prefix + "_req_valid").value) and \
                    int(getattr(dut, prefix + "_req_ready").value):
                idx = int(getattr(dut, prefix + "_req_idx").value)
                assert idx < pool.depth
                if int(getattr(dut, prefix + "_req_write").value):
                    mask = int(getattr(dut, prefix + "_req_mask").value)
                    data = int(getattr(dut, prefix + "_req_wdata").value)
                    pool.entries[idx] = merge(pool.entries[idx], data, pool.ranges, mask)
                    pool.writes.append((idx, mask))
                else:
                    pool.responses[self.cycle + 2] = pool.entries[idx]
        if int(dut.desc_free_valid.value) and int(dut.desc_free_ready.value):
            self.desc_freed.append(int(dut.desc_free_idx.value))
        if int(dut.ttt_free_valid.value) and int(dut.ttt_free_ready.value):
            idx = int(dut.ttt_free_idx.value)
            assert self.ttt.get(idx)["dyn"]["state"] == E["TTT_FREE"], "freed before written FREE"
            self.ttt_freed.append(idx)

        if int(dut.cw_req_valid.value) and int(dut.cw_req_ready.value):
            ctx = T["ctx_t"].unpack(int(dut.cw_req_ctx.value))
            self.cw_calls.append((int(dut.cw_req_conn.value), ctx))
            txn = dict(ctx["txn"])
            if self.cw_next_rsn is not None:
                txn["next_rsn"] = self.cw_next_rsn
            self.cw_pending = (self.cycle + 3, T["ctx_txn_t"].pack(txn), self.cw_more)

        if int(dut.wake_valid.value) and int(dut.wake_ready.value):
            self.out["wake"].append(T["wake_t"].unpack(int(dut.wake.value)))
        if int(dut.reclaim_valid.value) and int(dut.reclaim_ready.value):
            self.out["reclaim"].append(int(dut.reclaim_conn.value))
        if int(dut.arm_valid.value) and int(dut.arm_ready.value):
            arm = T["arm_t"].unpack(int(dut.arm.value))
            arm["conn"], arm["kind"] = arm["id"] >> 2, arm["id"] & 3
            self.out["arm"].append(arm)
        cnt = int(dut.cnt.value)
        for bit in range(16):
            self.counts[bit] += cnt >> bit & 1
        if int(dut.errq_valid.value):
            self.errq.append(T["errq_entry_t"].unpack(int(dut.errq.value)))

    def follow_up(self, conn, **note):
        self.inputs["fu"].append((conn, note))

    def fire(self, conn):
        self.inputs["fire"].append(conn)


def active(tb, conn, **snd):
    tb.set_ctx(conn, ctl=dict(state=E["CONN_ACTIVE"], peer_conn=conn + 100, gen=1))
    if snd:
        tb.set_ctx(conn, snd=snd)


def list_order(tb, lst):
    if not lst["valid"]:
        return []
    idx, order = lst["head"], []
    while True:
        order.append(idx)
        if idx == lst["tail"]:
            return order
        idx = tb.desc.get(idx)["next"]


@cocotb.test()
async def loss_free_and_arm(dut):
    """A follow-up frees the received descriptors and arms the timer for the next one."""
    tb = LossHarness(dut, seed=1)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1500)
    idxs = tb.send_list(1, [dict(st=dict(psn=p), dyn=dict(send_t1=t1 + p)) for p in range(5)])
    tb.set_ctx(1, peer=dict(rcv_base=3, ack_base=3))
    tb.cw_next_rsn = 77
    tb.follow_up(1)
    await tb.settle()
    assert tb.desc_freed == idxs[:3]
    ctx = tb.get_ctx(1)
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[3:]
    assert ctx["snd"]["retx_timer_armed"] == 1
    assert ctx["txn"]["next_rsn"] == 77
    assert len(tb.cw_calls) == 1 and tb.cw_calls[0][1]["snd"]["send_order"]["head"] == idxs[3]
    arm = tb.out["arm"][-1]
    assert arm["conn"] == 1 and arm["kind"] == E["TK_RETX"] and arm["cancel"] == 0
    rto = max(2000, 2 * 1500)
    expected = tb.now() + ((t1 + 3 + rto - tb.now()) & 0xFFFFFFFF)
    assert abs(arm["deadline"] - expected) < 50


@cocotb.test()
async def loss_rack(dut):
    """A descriptor sent before a delivered later one moves to the retransmit list after the
    reorder window, and an empty list with nothing trailing cancels the timer."""
    tb = LossHarness(dut, seed=2)
    await tb.start()
    now = tb.now()
    t1 = (now - 5000) & 0xFFFFFFFF
    active(tb, 1, rack_t1=t1 + 10, rack_rtt=1000, retx_timer_armed=1)
    idxs = tb.send_list(1, [dict(st=dict(psn=3), dyn=dict(send_t1=t1, retx_count=1)),
                            dict(st=dict(psn=4), dyn=dict(send_t1=t1 + 10))])
    tb.set_ctx(1, peer=dict(rcv_base=3, ack_base=3, rcv_bitmap=0b10))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert ctx["snd"]["retx"] == dict(head=idxs[0], tail=idxs[0], valid=1)
    assert ctx["snd"]["send_order"]["valid"] == 0
    assert tb.desc_freed == [idxs[1]]
    desc = tb.desc.get(idxs[0])
    assert desc["dyn"]["retx_count"] == 2 and desc["dyn"]["on_retx"] == 1
    assert tb.out["wake"] == [dict(conn=1, ack=0)]
    assert tb.out["arm"][-1]["cancel"] == 1
    assert ctx["snd"]["retx_timer_armed"] == 0


@cocotb.test()
async def loss_retry_limit(dut):
    """Past the limit a push completes retry-exhausted and becomes a resync, pull data frees its
    TTT entry, and a resync past the limit sets RECLAIMING and asks for a reclaim."""
    tb = LossHarness(dut, seed=3, backpressure=0.3)
    await tb.start()
    now = tb.now()
    t1 = (now - 9000) & 0xFFFFFFFF
    active(tb, 1, rack_t1=t1 + 100, rack_rtt=100)
    tb.itt.put(2, st=dict(conn=1, rsn=12), dyn=dict(state=E["ITT_SENT"]))
    for idx, prev, nxt in ((5, 0, 6), (6, 5, 7), (7, 6, 0)):
        tb.ttt.put(idx, st=dict(conn=1), dyn=dict(state=E["TTT_PULL_SENT"]),
                   list_prev=prev, list_next=nxt)
    tb.set_ctx(1, txn=dict(ttt_list=dict(head=5, tail=7, valid=1), ttt_count=3))
    idxs = tb.send_list(1, [
        dict(st=dict(psn=1, rsn=12, itt_idx=2), dyn=dict(send_t1=t1, retx_count=3)),
        dict(st=dict(psn=2, ptype=E["PT_PULL_DATA"], ttt_idx=6), dyn=dict(send_t1=t1 + 1,
                                                                           retx_count=3)),
        dict(st=dict(psn=3), dyn=dict(send_t1=t1 + 100)),
    ])
    tb.set_ctx(1, peer=dict(rcv_base=1, ack_base=1, rcv_bitmap=0b100))
    tb.follow_up(1)
    await tb.settle()
    itt = tb.itt.get(2)
    assert itt["dyn"]["state"] == E["ITT_COMPLETE"]
    assert itt["dyn"]["status"] == E["ST_RETRY_EXHAUSTED"]
    push = tb.desc.get(idxs[0])
    assert push["st"]["ptype"] == E["PT_RESYNC"] and push["dyn"]["resync"] == 1
    assert push["dyn"]["retx_count"] == 0 and push["dyn"]["retry"] == 0
    pull = tb.desc.get(idxs[1])
    assert pull["dyn"]["resync"] == 1 and pull["dyn"]["retry"] == 1
    assert tb.ttt_freed == [6]
    assert tb.ttt.get(5)["list_next"] == 7 and tb.ttt.get(7)["list_prev"] == 5
    ctx = tb.get_ctx(1)
    assert ctx["txn"]["ttt_count"] == 2
    assert list_order(tb, ctx["snd"]["retx"]) == idxs[:2]
    assert [e["code"] for e in tb.errq] == [E["EQ_RETRY_LIMIT"]] * 2

    cocotb.log.info("a resync past the limit")
    active(tb, 2, rack_t1=t1 + 100, rack_rtt=100)
    tb.send_list(2, [dict(st=dict(conn=2, psn=9), dyn=dict(send_t1=t1, resync=1, retx_count=3)),
                     dict(st=dict(conn=2, psn=10), dyn=dict(send_t1=t1 + 100))], first=8)
    tb.set_ctx(2, peer=dict(rcv_base=9, ack_base=9, rcv_bitmap=0b10))
    tb.follow_up(2)
    await tb.settle()
    assert tb.get_ctx(2)["ctl"]["state"] == E["CONN_RECLAIMING"]
    assert tb.errq[-1]["code"] == E["EQ_RESYNC_FAILED"]
    assert tb.out["reclaim"] == [2]


@cocotb.test()
async def loss_rto_and_probe(dut):
    """A fire with no progress moves the head and backs off, and a trailing acknowledged base
    brings the lost-NACK query."""
    tb = LossHarness(dut, seed=4)
    await tb.start()
    now = tb.now()
    t1 = (now - 4000) & 0xFFFFFFFF
    active(tb, 1, srtt=1000)
    idxs = tb.send_list(1, [dict(st=dict(psn=0), dyn=dict(send_t1=t1)),
                            dict(st=dict(psn=1), dyn=dict(send_t1=t1 + 5))])
    tb.fire(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert ctx["snd"]["retx"]["head"] == idxs[0] and ctx["snd"]["rto_backoff"] == 1
    assert list_order(tb, ctx["snd"]["send_order"]) == [idxs[1]]
    assert tb.out["arm"][-1]["cancel"] == 0

    cocotb.log.info("lost-NACK probe")
    active(tb, 2, last_ack_time=tb.now() & 0xFFFFFFFF)
    tb.set_ctx(2, peer=dict(rcv_base=10, ack_base=8))
    tb.follow_up(2)
    await tb.settle()
    arm = tb.out["arm"][-1]
    assert arm["conn"] == 2 and abs(arm["deadline"] - tb.now() - 10000) < 300
    assert tb.get_ctx(2)["snd"]["query_pending"] == 0
    tb.set_ctx(2, snd=dict(last_ack_time=(tb.now() - 10000) & 0xFFFFFFFF))
    tb.fire(2)
    await tb.settle()
    assert tb.get_ctx(2)["snd"]["query_pending"] == 1
    # The query is sent by the ACK class
    assert tb.out["wake"][-1] == dict(conn=2, ack=1)

    cocotb.log.info("stale fire")
    active(tb, 3)
    tb.fire(3)
    await tb.settle()
    assert tb.counts[E["CNT_STALE_TIMER"]] == 1


@cocotb.test()
async def loss_no_rack_sample(dut):
    """Before the first RTT sample a fire moves only the oldest packet, also when every T1
    lies before zero in serial order."""
    tb = LossHarness(dut, seed=9)
    tb.start_ns = (3 << 32) - 200_000
    await tb.start()
    t1 = (tb.now() - 3000) & 0xFFFFFFFF
    active(tb, 1, retx_timer_armed=1)
    idxs = tb.send_list(1, [dict(st=dict(psn=0), dyn=dict(send_t1=t1)),
                            dict(st=dict(psn=1), dyn=dict(send_t1=t1 + 10))])
    tb.fire(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("retransmit list %s, send order %s", ctx["snd"]["retx"],
                    list_order(tb, ctx["snd"]["send_order"]))
    assert ctx["snd"]["retx"] == dict(head=idxs[0], tail=idxs[0], valid=1)
    assert list_order(tb, ctx["snd"]["send_order"]) == [idxs[1]]


@cocotb.test()
async def loss_tail_probe(dut):
    """With nothing lost, a fire after the probe time asks for the tail probe and wakes the data
    class. The probe wait runs from the last send or the last sample, whichever is later, so the
    probe repeats while nothing answers."""
    tb = LossHarness(dut, seed=11)
    await tb.start()
    rto_min, probe_min = tb.params["rto_min_ns"], tb.params["probe_min_ns"]
    srtt = 400
    backoff = 2
    rto, pto = max(rto_min, 2 * srtt) << backoff, max(probe_min, 2 * srtt)

    def deadline_of(t1):
        return tb.now() + ((t1 - tb.now()) & 0xFFFFFFFF)

    def stamp():
        return tb.now() & 0xFFFFFFFF

    head_t1 = (tb.now() - 100) & 0xFFFFFFFF
    tail_t1 = head_t1 + 20
    active(tb, 1, srtt=srtt, rack_t1=(head_t1 - 500) & 0xFFFFFFFF, rack_rtt=400,
           rto_backoff=backoff, retx_timer_armed=1)
    idxs = tb.send_list(1, [dict(st=dict(psn=p), dyn=dict(send_t1=head_t1 + 10 * (p - 3)))
                            for p in range(3, 6)])
    tb.set_ctx(1, peer=dict(rcv_base=3, ack_base=3))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    arm = tb.out["arm"][-1]
    cocotb.log.info("after the ACK: arm at %d ns, probe due at %d ns", arm["deadline"],
                    deadline_of(tail_t1 + pto))
    assert ctx["snd"]["probe_pending"] == 0
    assert arm["cancel"] == 0 and abs(arm["deadline"] - deadline_of(tail_t1 + pto)) < 50

    for probe in range(2):
        cocotb.log.info("probe %d: fire after the probe time", probe)
        while tb.now() < arm["deadline"]:
            await RisingEdge(dut.clk)
        tb.fire(1)
        await tb.settle()
        fired = tb.now()
        ctx = tb.get_ctx(1)
        assert ctx["snd"]["probe_pending"] == 1
        assert tb.out["wake"] == [dict(conn=1, ack=0)] * (probe + 1)
        assert ctx["snd"]["retx"]["valid"] == 0
        assert list_order(tb, ctx["snd"]["send_order"]) == idxs
        arm = tb.out["arm"][-1]
        assert arm["cancel"] == 0 and 0 <= arm["deadline"] - (fired - 200) <= pto + 200

        cocotb.log.info("probe %d: the scheduler resends the tail, and a fire at once finds no "
                        "probe due", probe)
        tail_t1 = stamp()
        tb.desc.put(idxs[-1], st=dict(conn=1, ptype=E["PT_PUSH"], psn=5),
                    dyn=dict(send_t1=tail_t1, retx_count=probe + 1))
        tb.set_ctx(1, snd=dict(probe_pending=0))
        tb.fire(1)
        await tb.settle()
        ctx = tb.get_ctx(1)
        assert ctx["snd"]["probe_pending"] == 0 and len(tb.out["wake"]) == probe + 1
        arm = tb.out["arm"][-1]
        assert abs(arm["deadline"] - deadline_of(tail_t1 + pto)) < 50
    assert ctx["snd"]["rto_backoff"] == backoff

    cocotb.log.info("an ACK with a later sample restarts the probe wait from that sample")
    sample_end = (tb.now() - 50) & 0xFFFFFFFF
    rack_t1 = (head_t1 - 100) & 0xFFFFFFFF
    tb.set_ctx(1, snd=dict(rack_t1=rack_t1, rack_rtt=(sample_end - rack_t1) & 0xFFFFFFFF))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert ctx["snd"]["retx"]["valid"] == 0
    arm = tb.out["arm"][-1]
    assert arm["cancel"] == 0 and abs(arm["deadline"] - deadline_of(sample_end + pto)) < 50

    cocotb.log.info("a tail the peer reports received is freed and not probed")
    tb.set_ctx(1, peer=dict(rcv_bitmap=0b100))
    tb.follow_up(1)
    await tb.settle()
    arm = tb.out["arm"][-1]
    assert abs(arm["deadline"] - deadline_of(head_t1 + rto)) < 50
    probe_time = deadline_of(sample_end + pto)
    while tb.now() < probe_time + 100:
        await RisingEdge(dut.clk)
    wakes = len(tb.out["wake"])
    tb.fire(1)
    await tb.settle()
    assert tb.get_ctx(1)["snd"]["probe_pending"] == 0 and len(tb.out["wake"]) == wakes
    assert tb.desc_freed == [idxs[2]]
    tb.set_ctx(1, peer=dict(rcv_bitmap=0))

    cocotb.log.info("an ACK that empties the list drops a pending probe")
    tb.set_ctx(1, snd=dict(probe_pending=1), peer=dict(rcv_base=6, ack_base=6))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert ctx["snd"]["send_order"]["valid"] == 0 and ctx["snd"]["probe_pending"] == 0
    assert tb.desc_freed == [idxs[2], idxs[0], idxs[1]]


@cocotb.test()
async def loss_probe_before_sample(dut):
    """Before the first RTT sample the probe wait runs from the last send, and a fire that
    resends by timeout sends no probe."""
    tb = LossHarness(dut, seed=12)
    await tb.start()
    rto_min, probe_min = tb.params["rto_min_ns"], tb.params["probe_min_ns"]
    head_t1 = (tb.now() - (probe_min + rto_min) // 2) & 0xFFFFFFFF
    active(tb, 1, retx_timer_armed=1)
    idxs = tb.send_list(1, [dict(st=dict(psn=0), dyn=dict(send_t1=head_t1)),
                            dict(st=dict(psn=1), dyn=dict(send_t1=head_t1 + 10))])
    tb.fire(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert ctx["snd"]["probe_pending"] == 1 and ctx["snd"]["retx"]["valid"] == 0
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs
    assert tb.out["wake"] == [dict(conn=1, ack=0)]

    cocotb.log.info("a fire past the timeout")
    active(tb, 2, retx_timer_armed=1)
    head_t1 = (tb.now() - rto_min - 100) & 0xFFFFFFFF
    idxs = tb.send_list(2, [dict(st=dict(conn=2, psn=0), dyn=dict(send_t1=head_t1)),
                            dict(st=dict(conn=2, psn=1), dyn=dict(send_t1=head_t1 + 10))], first=4)
    tb.fire(2)
    await tb.settle()
    ctx = tb.get_ctx(2)
    assert ctx["snd"]["retx"] == dict(head=idxs[0], tail=idxs[0], valid=1)
    assert ctx["snd"]["probe_pending"] == 0


@cocotb.test()
async def loss_retx_received_freed(dut):
    """A follow-up frees the descriptors on the retransmit list that the peer reports received
    and links the others past them, except pull data, which waits for its resend."""
    tb = LossHarness(dut, seed=13, backpressure=0.2)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1000)
    idxs = [4, 5, 6, 7, 8]
    received = {4, 6, 8}
    for n, idx in enumerate(idxs):
        tb.desc.put(idx, st=dict(conn=1, ptype=E["PT_PUSH"], psn=10 + n),
                    dyn=dict(send_t1=t1, on_retx=1), next=idxs[n + 1] if n + 1 < len(idxs) else 0)
    bitmap = sum(1 << (idx - 4) for idx in received)
    tb.set_ctx(1, snd=dict(retx=dict(head=idxs[0], tail=idxs[-1], valid=1)),
               peer=dict(rcv_base=10, ack_base=10, rcv_bitmap=bitmap))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("freed %s, retransmit list %s", tb.desc_freed,
                    list_order(tb, ctx["snd"]["retx"]))
    assert sorted(tb.desc_freed) == sorted(received)
    assert list_order(tb, ctx["snd"]["retx"]) == [5, 7]
    assert ctx["snd"]["retx"]["tail"] == 7

    cocotb.log.info("every entry received, pull data kept")
    tb.desc_freed.clear()
    for n, idx in enumerate((9, 10, 11)):
        ptype = E["PT_PULL_DATA"] if idx == 10 else E["PT_PUSH"]
        tb.desc.put(idx, st=dict(conn=2, ptype=ptype, psn=20 + n, ttt_idx=3),
                    dyn=dict(send_t1=t1, on_retx=1), next=idx + 1 if idx < 11 else 0)
    active(tb, 2, srtt=1000)
    tb.set_ctx(2, snd=dict(retx=dict(head=9, tail=11, valid=1)),
               peer=dict(rcv_base=23, ack_base=23))
    tb.follow_up(2)
    await tb.settle()
    ctx = tb.get_ctx(2)
    assert sorted(tb.desc_freed) == [9, 11]
    assert ctx["snd"]["retx"] == dict(head=10, tail=10, valid=1)
    assert tb.ttt_freed == []

    cocotb.log.info("a list with every entry received ends empty")
    tb.desc_freed.clear()
    tb.desc.put(12, st=dict(conn=3, ptype=E["PT_PUSH"], psn=30), dyn=dict(send_t1=t1, on_retx=1))
    active(tb, 3, srtt=1000)
    tb.set_ctx(3, snd=dict(retx=dict(head=12, tail=12, valid=1)),
               peer=dict(rcv_base=31, ack_base=31))
    tb.follow_up(3)
    await tb.settle()
    assert tb.desc_freed == [12] and tb.get_ctx(3)["snd"]["retx"]["valid"] == 0


@cocotb.test()
async def loss_query_after_probe(dut):
    """The lost-NACK timer runs from the last move of the acknowledged base, also with nothing
    in flight. A fire past it wakes the ACK class for the query and restarts the wait, a fire
    before it sends nothing, and a fire that also finds a lost packet wakes both classes."""
    tb = LossHarness(dut, seed=7)
    await tb.start()
    timeout = tb.params["lost_nack_timeout_ns"]

    def stamp(ago):
        return (tb.now() - ago) & 0xFFFFFFFF

    def deadline_in(arm):
        return arm["deadline"] - tb.now()

    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1000, retx_timer_armed=1, last_ack_time=stamp(3000))
    idxs = tb.send_list(1, [dict(st=dict(psn=0), dyn=dict(send_t1=t1))])
    tb.set_ctx(1, peer=dict(rcv_base=1, ack_base=0))
    tb.follow_up(1)
    await tb.settle()
    assert tb.desc_freed == idxs
    assert tb.get_ctx(1)["snd"]["retx_timer_armed"] == 1
    assert tb.out["wake"] == []
    assert abs(deadline_in(tb.out["arm"][-1]) - (timeout - 3000)) < 300

    cocotb.log.info("a fire before the timeout")
    tb.fire(1)
    await tb.settle()
    assert tb.get_ctx(1)["snd"]["query_pending"] == 0 and tb.out["wake"] == []
    assert abs(deadline_in(tb.out["arm"][-1]) - (timeout - 3000)) < 500

    for query in range(2):
        tb.set_ctx(1, snd=dict(last_ack_time=stamp(timeout + 100)))
        arms = len(tb.out["arm"])
        tb.fire(1)
        await tb.settle()
        ctx = tb.get_ctx(1)
        cocotb.log.info("query %d: wakes %s, arms %s", query, tb.out["wake"], tb.out["arm"][arms:])
        assert ctx["snd"]["query_pending"] == 1 and ctx["snd"]["retx_timer_armed"] == 1
        assert (tb.now() - ctx["snd"]["last_ack_time"]) % (1 << 32) < 300
        assert tb.out["wake"] == [dict(conn=1, ack=1)] * (query + 1)
        arm = tb.out["arm"][-1]
        assert len(tb.out["arm"]) == arms + 1 and arm["cancel"] == 0
        assert abs(deadline_in(arm) - timeout) < 300
        tb.set_ctx(1, snd=dict(query_pending=0))

    cocotb.log.info("a packet in flight and a trailing base")
    now = tb.now()
    active(tb, 3, srtt=1000, retx_timer_armed=1, last_ack_time=stamp(timeout - 1000))
    tb.send_list(3, [dict(st=dict(conn=3, psn=5), dyn=dict(send_t1=now & 0xFFFFFFFF))], first=8)
    tb.set_ctx(3, peer=dict(rcv_base=5, ack_base=3))
    tb.follow_up(3)
    await tb.settle()
    assert abs(deadline_in(tb.out["arm"][-1]) - 1000) < 300
    tb.set_ctx(3, snd=dict(last_ack_time=stamp(timeout + 100)))
    tb.fire(3)
    await tb.settle()
    ctx = tb.get_ctx(3)
    assert ctx["snd"]["query_pending"] == 1 and ctx["snd"]["send_order"]["valid"] == 1
    assert tb.out["wake"][-1] == dict(conn=3, ack=1)

    cocotb.log.info("a fire that finds a lost packet and a trailing base")
    now = tb.now()
    active(tb, 2, srtt=1000, retx_timer_armed=1, last_ack_time=stamp(timeout + 100))
    idxs = tb.send_list(2, [dict(st=dict(conn=2, psn=5), dyn=dict(send_t1=(now - 9000) &
                                                                   0xFFFFFFFF))], first=4)
    tb.set_ctx(2, peer=dict(rcv_base=5, ack_base=3))
    tb.fire(2)
    await tb.settle()
    ctx = tb.get_ctx(2)
    assert ctx["snd"]["retx"]["head"] == idxs[0] and ctx["snd"]["query_pending"] == 1
    assert sorted(w["ack"] for w in tb.out["wake"] if w["conn"] == 2) == [0, 1]


@cocotb.test()
async def loss_walk_limit_and_retries(dut):
    """A walk stops after eight steps and re-queues itself, and retries need the acknowledged
    bit or the retry report."""
    tb = LossHarness(dut, seed=5, backpressure=0.2)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1000)
    idxs = tb.send_list(1, [dict(st=dict(psn=p), dyn=dict(send_t1=t1)) for p in range(11)])
    tb.set_ctx(1, peer=dict(rcv_base=10, ack_base=10))
    tb.follow_up(1)
    await tb.settle()
    assert tb.desc_freed == idxs[:10]
    assert len(tb.cw_calls) == 2

    cocotb.log.info("retries")
    active(tb, 2, srtt=1000)
    idxs = tb.send_list(2, [
        dict(st=dict(conn=2, psn=4), dyn=dict(send_t1=t1, retry=1, attempt=1)),
        dict(st=dict(conn=2, psn=5), dyn=dict(send_t1=t1, retry=1, attempt=2)),
    ], first=12)
    tb.set_ctx(2, peer=dict(rcv_base=6, ack_base=4, retry_valid=1, retry_psn=5, retry_attempt=1))
    tb.follow_up(2)
    await tb.settle()
    assert tb.get_ctx(2)["snd"]["send_order"]["head"] == idxs[0]
    assert idxs[0] not in tb.desc_freed
    tb.set_ctx(2, peer=dict(ack_base=5, retry_attempt=2))
    tb.follow_up(2)
    await tb.settle()
    assert tb.desc_freed[-2:] == idxs

    cocotb.log.info("a receipt for a later attempt frees the earlier retry")
    idxs = tb.send_list(2, [
        dict(st=dict(conn=2, psn=6), dyn=dict(send_t1=t1, retry=1, attempt=1)),
        dict(st=dict(conn=2, psn=6), dyn=dict(send_t1=t1 + 1, retry=1, attempt=2)),
    ], first=12)
    tb.set_ctx(2, peer=dict(rcv_base=7, ack_base=6, retry_valid=1, retry_psn=6, retry_attempt=1))
    tb.follow_up(2)
    await tb.settle()
    assert tb.desc_freed[-1] == idxs[0]
    assert tb.get_ctx(2)["snd"]["send_order"]["head"] == idxs[1]
    tb.desc.put(idxs[0], st=dict(conn=2, psn=6), dyn=dict(send_t1=t1, retry=1, attempt=1),
                next=idxs[1])
    tb.set_ctx(2, snd=dict(send_order=dict(head=idxs[0], tail=idxs[1], valid=1)),
               peer=dict(retry_attempt=2))
    freed = len(tb.desc_freed)
    tb.follow_up(2)
    await tb.settle()
    assert tb.desc_freed[freed:] == idxs

    cocotb.log.info("order-wait note resets the count")
    now = tb.now()
    t1 = (now - 5000) & 0xFFFFFFFF
    active(tb, 3, rack_t1=t1 + 10, rack_rtt=100)
    idxs = tb.send_list(3, [dict(st=dict(conn=3, psn=7, rsn=7, itt_idx=9),
                                 dyn=dict(send_t1=t1, retx_count=3)),
                            dict(st=dict(conn=3, psn=8), dyn=dict(send_t1=t1 + 10))], first=14)
    tb.itt.put(9, st=dict(conn=3, rsn=7), dyn=dict(state=E["ITT_SENT"], desc_idx=idxs[0]))
    tb.set_ctx(3, peer=dict(rcv_base=7, ack_base=7, rcv_bitmap=0b10))
    nack_ns = tb.now()
    tb.follow_up(3, valid=1, req_window=0, psn=7, rsn=7, itt_idx=9, attempt=0,
                 code=E["PT_PUSH"])
    await tb.settle()
    desc = tb.desc.get(idxs[0])
    assert desc["dyn"]["retx_count"] == 0 and desc["dyn"]["resync"] == 0
    # The copy is held, and its resend is due rto_min_ns after the NACK
    rto_min = tb.params["rto_min_ns"]
    due = (desc["dyn"]["send_t1"] - nack_ns) % (1 << 32)
    cocotb.log.info("order-wait resend due %d ns after the NACK", due)
    assert desc["dyn"]["order_hold"] == 1
    assert rto_min <= due <= rto_min + 100, due
    arm = tb.out["arm"][-1]
    assert arm["conn"] == 3 and arm["cancel"] == 0
    assert rto_min <= arm["deadline"] - nack_ns <= rto_min + 100, arm["deadline"] - nack_ns
    ctx = tb.get_ctx(3)
    assert ctx["snd"]["retx"]["valid"] == 0 and ctx["snd"]["send_order"]["head"] == idxs[0]

    cocotb.log.info("order-wait copy is not resent before rto_min_ns")
    while tb.now() < nack_ns + rto_min // 2:
        await RisingEdge(dut.clk)
    tb.follow_up(3)
    await tb.settle()
    assert tb.get_ctx(3)["snd"]["retx"]["valid"] == 0
    while tb.now() < nack_ns + rto_min + 100:
        await RisingEdge(dut.clk)
    tb.fire(3)
    await tb.settle()
    ctx = tb.get_ctx(3)
    assert ctx["snd"]["retx"]["valid"] == 1 and ctx["snd"]["retx"]["head"] == idxs[0]
    assert tb.desc.get(idxs[0])["dyn"]["order_hold"] == 0
    assert ctx["snd"]["rto_backoff"] == 0


@cocotb.test()
async def loss_free_behind_kept_head(dut):
    """Descriptors the peer reports received behind a head that is neither received nor lost are
    unlinked and freed, the tail moves back past a freed tail, and the head keeps its timer."""
    tb = LossHarness(dut, seed=14, backpressure=0.2)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1000, rack_t1=t1 + 5, rack_rtt=100)
    idxs = tb.send_list(1, [dict(st=dict(psn=p), dyn=dict(send_t1=t1 + p)) for p in range(6)])
    tb.set_ctx(1, peer=dict(rcv_base=0, ack_base=0, rcv_bitmap=0b111110))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("freed %s, send order %s", tb.desc_freed,
                    list_order(tb, ctx["snd"]["send_order"]))
    assert tb.desc_freed == idxs[1:]
    assert ctx["snd"]["send_order"] == dict(head=idxs[0], tail=idxs[0], valid=1)
    assert ctx["snd"]["retx"]["valid"] == 0
    arm = tb.out["arm"][-1]
    assert arm["conn"] == 1 and arm["cancel"] == 0
    assert abs(arm["deadline"] - (tb.now() + ((t1 + 100 + 500 - tb.now()) & 0xFFFFFFFF))) < 50

    cocotb.log.info("received and unreported descriptors mixed behind the head")
    tb.desc_freed.clear()
    active(tb, 2, srtt=1000, rack_t1=t1 + 3, rack_rtt=100)
    idxs = tb.send_list(2, [dict(st=dict(conn=2, psn=10 + p), dyn=dict(send_t1=t1 + p))
                            for p in range(4)], first=8)
    tb.set_ctx(2, peer=dict(rcv_base=10, ack_base=10, rcv_bitmap=0b1010))
    tb.follow_up(2)
    await tb.settle()
    ctx = tb.get_ctx(2)
    assert tb.desc_freed == [idxs[1], idxs[3]]
    assert list_order(tb, ctx["snd"]["send_order"]) == [idxs[0], idxs[2]]
    assert ctx["snd"]["send_order"]["tail"] == idxs[2]

    cocotb.log.info("nothing behind a head sent after the newest echo is read while no later PSN "
                    "is reported")
    tb.desc_freed.clear()
    writes = len(tb.desc.writes)
    active(tb, 3, srtt=1000, rack_t1=t1 - 10, rack_rtt=100)
    idxs = tb.send_list(3, [dict(st=dict(conn=3, psn=20 + p), dyn=dict(send_t1=t1 + p))
                            for p in range(3)], first=12)
    tb.set_ctx(3, peer=dict(rcv_base=20, ack_base=20, rcv_bitmap=0))
    tb.follow_up(3)
    await tb.settle()
    assert tb.desc_freed == [] and len(tb.desc.writes) == writes
    assert list_order(tb, tb.get_ctx(3)["snd"]["send_order"]) == idxs

    cocotb.log.info("a later PSN reported behind that head is freed, whatever the echo")
    tb.set_ctx(3, peer=dict(rcv_bitmap=0b100))
    tb.follow_up(3)
    await tb.settle()
    ctx = tb.get_ctx(3)
    assert tb.desc_freed == [idxs[2]]
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[:2]
    assert ctx["snd"]["send_order"]["tail"] == idxs[1]


@cocotb.test()
async def loss_free_behind_request(dut):
    """Ten pushes reported received by the base behind an unreported pull request are freed over
    two walks, and the walk ends once nothing more can be freed."""
    tb = LossHarness(dut, seed=15, conns=8, backpressure=0.2)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1000, rack_t1=t1 + 10, rack_rtt=100)
    descs = [dict(st=dict(psn=0, ptype=E["PT_PULL_REQ"], req_window=1), dyn=dict(send_t1=t1))]
    descs += [dict(st=dict(psn=p), dyn=dict(send_t1=t1 + 1 + p)) for p in range(10)]
    idxs = tb.send_list(1, descs)
    tb.set_ctx(1, peer=dict(rcv_base=10, ack_base=10, req_base=0))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("freed %s over %d walks", tb.desc_freed, len(tb.cw_calls))
    assert tb.desc_freed == idxs[1:]
    assert ctx["snd"]["send_order"] == dict(head=idxs[0], tail=idxs[0], valid=1)
    assert len(tb.cw_calls) == 2

    cocotb.log.info("a push reported behind eight held copies is freed by a walk that resumes "
                    "from the cursor")
    tb.desc_freed.clear()
    calls = len(tb.cw_calls)
    active(tb, 2, srtt=1000, rack_t1=t1 + 20, rack_rtt=100)
    hold = (t1 + 100000) & 0xFFFFFFFF
    descs = [dict(st=dict(conn=2, psn=p), dyn=dict(send_t1=hold, order_hold=1)) for p in range(8)]
    descs.append(dict(st=dict(conn=2, psn=8), dyn=dict(send_t1=t1 + 20)))
    idxs = tb.send_list(2, descs, first=11)
    tb.set_ctx(2, peer=dict(rcv_base=0, ack_base=0, rcv_bitmap=1 << 8))
    tb.follow_up(2)
    await tb.settle()
    ctx = tb.get_ctx(2)
    assert tb.desc_freed == [idxs[8]] and len(tb.cw_calls) == calls + 2
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[:8]
    assert ctx["snd"]["scan_valid"] == 0


@cocotb.test()
async def loss_receipts_behind_retry(dut):
    """A retry receipt frees its retry behind an earlier retry that still waits for its answer."""
    tb = LossHarness(dut, seed=16)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1000, rack_t1=t1 + 1, rack_rtt=100)
    idxs = tb.send_list(1, [
        dict(st=dict(psn=4), dyn=dict(send_t1=t1, retry=1, attempt=1)),
        dict(st=dict(psn=5), dyn=dict(send_t1=t1 + 1, retry=1, attempt=1)),
    ])
    tb.set_ctx(1, peer=dict(rcv_base=6, ack_base=4, retry_valid=1, retry_psn=5, retry_attempt=1))
    tb.follow_up(1)
    await tb.settle()
    assert tb.desc_freed == [idxs[1]]
    assert tb.get_ctx(1)["snd"]["send_order"] == dict(head=idxs[0], tail=idxs[0], valid=1)
    tb.set_ctx(1, peer=dict(retry_psn=4))
    tb.follow_up(1)
    await tb.settle()
    assert tb.desc_freed == [idxs[1], idxs[0]]
    assert tb.get_ctx(1)["snd"]["send_order"]["valid"] == 0

    cocotb.log.info("the receipt a follow-up carries frees its retry after the context moved on")
    tb.desc_freed.clear()
    active(tb, 2, srtt=1000, rack_t1=t1 + 2, rack_rtt=100)
    idxs = tb.send_list(2, [
        dict(st=dict(conn=2, psn=7), dyn=dict(send_t1=t1, retry=1, attempt=2)),
        dict(st=dict(conn=2, psn=8), dyn=dict(send_t1=t1 + 1, retry=1, attempt=1)),
        dict(st=dict(conn=2, psn=9), dyn=dict(send_t1=t1 + 2, retry=1, attempt=1)),
    ], first=4)
    tb.set_ctx(2, peer=dict(rcv_base=10, ack_base=7, retry_valid=1, retry_psn=9, retry_attempt=1))
    tb.follow_up(2, receipt=dict(valid=1, psn=7, attempt=2))
    tb.follow_up(2, receipt=dict(valid=1, psn=8, attempt=1))
    await tb.settle()
    cocotb.log.info("freed %s", tb.desc_freed)
    assert sorted(tb.desc_freed) == sorted(idxs)
    assert tb.get_ctx(2)["snd"]["send_order"]["valid"] == 0


@cocotb.test()
async def loss_receipt_count(dut):
    """Each walk that carries a receipt takes one off receipt_walks as it ends, and the walk that
    takes the last one off lifts ended_hold and wakes the data class. A walk without a receipt,
    a receipt walk that finds the count at zero, and one on a connection no longer ACTIVE leave
    it alone."""
    tb = LossHarness(dut, seed=12)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1000, ended_hold=1, receipt_walks=2)
    idxs = tb.send_list(1, [dict(st=dict(conn=1, psn=3), dyn=dict(send_t1=t1, attempt=0)),
                            dict(st=dict(conn=1, psn=4), dyn=dict(send_t1=t1 + 1, attempt=0))])
    tb.set_ctx(1, peer=dict(rcv_base=3, ack_base=3))

    receipt = dict(valid=1, psn=9, attempt=0)
    steps = [({}, 2, 1, [], False),
             (dict(receipt=dict(valid=1, psn=3, attempt=0)), 1, 1, [idxs[0]], False),
             (dict(receipt=receipt), 0, 0, [idxs[0]], True),
             (dict(receipt=receipt), 0, 0, [idxs[0]], False)]
    for note, walks, hold, freed, wake in steps:
        wakes = len(tb.out["wake"])
        tb.follow_up(1, **note)
        await tb.settle()
        snd = tb.get_ctx(1)["snd"]
        woken = dict(conn=1, ack=0) in tb.out["wake"][wakes:]
        cocotb.log.info("follow-up %s: receipt_walks %d, ended_hold %d, freed %s, data wake %s",
                        note, snd["receipt_walks"], snd["ended_hold"], tb.desc_freed, woken)
        assert (snd["receipt_walks"], snd["ended_hold"]) == (walks, hold)
        assert tb.desc_freed == freed
        assert woken == wake

    # A receipt walk on a connection that has left ACTIVE writes nothing, and the teardown or
    # reclaim that is under way clears the count
    tb.set_ctx(1, ctl=dict(state=E["CONN_RECLAIMING"]), snd=dict(receipt_walks=1, ended_hold=1))
    tb.follow_up(1, receipt=dict(valid=1, psn=4, attempt=0))
    await tb.settle()
    snd = tb.get_ctx(1)["snd"]
    cocotb.log.info("receipt walk while RECLAIMING: receipt_walks %d, ended_hold %d, freed %s",
                    snd["receipt_walks"], snd["ended_hold"], tb.desc_freed)
    assert (snd["receipt_walks"], snd["ended_hold"]) == (1, 1)
    assert tb.desc_freed == [idxs[0]]


@cocotb.test()
async def loss_receipt_walk_last_step(dut):
    """A receipt walk that stops at a kept copy on its last step goes on in a re-queued walk, so
    a copy of the ended push behind it is freed before the walks lift ended_hold."""
    tb = LossHarness(dut, seed=21)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 3, srtt=1000, ended_hold=1, receipt_walks=1)
    descs = [dict(st=dict(conn=3, psn=psn), dyn=dict(send_t1=t1 + psn, attempt=0))
             for psn in range(10)]
    idxs = tb.send_list(3, descs, first=2)
    tb.set_ctx(3, peer=dict(rcv_base=7, ack_base=7))
    tb.follow_up(3, receipt=dict(valid=1, psn=9, attempt=0))
    await tb.settle()
    snd = tb.get_ctx(3)["snd"]
    order = list_order(tb, snd["send_order"])
    cocotb.log.info("freed %s, send order %s, receipt_walks %d, ended_hold %d", tb.desc_freed,
                    order, snd["receipt_walks"], snd["ended_hold"])
    assert sorted(tb.desc_freed) == sorted(idxs[:7] + [idxs[9]])
    assert order == idxs[7:9]
    assert (snd["receipt_walks"], snd["ended_hold"]) == (0, 0)


@cocotb.test()
async def loss_resync_needs_ack(dut):
    """A resync of the data window is freed only when the peer reports its PSN acknowledged,
    not by the retry receipt that the NACK before it left behind."""
    tb = LossHarness(dut, seed=8)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1000)
    idxs = tb.send_list(1, [dict(st=dict(psn=3, rsn=3), dyn=dict(send_t1=t1, resync=1, attempt=0)),
                            dict(st=dict(psn=4, rsn=4), dyn=dict(send_t1=t1, resync=1, attempt=2))])
    tb.set_ctx(1, peer=dict(rcv_base=5, ack_base=3, retry_valid=1, retry_psn=3, retry_attempt=0))
    tb.follow_up(1)
    await tb.settle()
    cocotb.log.info("receipt for PSN 3 attempt 0: freed %s", tb.desc_freed)
    assert tb.desc_freed == []
    assert list_order(tb, tb.get_ctx(1)["snd"]["send_order"]) == idxs

    tb.set_ctx(1, peer=dict(retry_psn=4, retry_attempt=2))
    tb.follow_up(1)
    await tb.settle()
    cocotb.log.info("receipt for PSN 4 attempt 2: freed %s", tb.desc_freed)
    assert tb.desc_freed == []

    for base in (4, 5):
        tb.set_ctx(1, peer=dict(ack_base=base))
        tb.follow_up(1)
        await tb.settle()
        cocotb.log.info("acknowledged base %d: freed %s", base, tb.desc_freed)
        assert tb.desc_freed == idxs[:base - 3]


@cocotb.test()
async def loss_backoff_reset_arm(dut):
    """A follow-up that frees a received packet arms the next one with the base timeout."""
    tb = LossHarness(dut, seed=10)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 1, srtt=1500, rto_backoff=3, rack_t1=t1 - 100)
    idxs = tb.send_list(1, [dict(st=dict(psn=p), dyn=dict(send_t1=t1 + p)) for p in range(3)])
    tb.set_ctx(1, peer=dict(rcv_base=1, ack_base=1))
    tb.follow_up(1)
    await tb.settle()
    assert tb.desc_freed == idxs[:1]
    assert tb.get_ctx(1)["snd"]["rto_backoff"] == 0
    arm = tb.out["arm"][-1]
    assert arm["conn"] == 1 and arm["kind"] == E["TK_RETX"] and arm["cancel"] == 0
    rto = max(2000, 2 * 1500)
    expected = tb.now() + ((t1 + 1 + rto - tb.now()) & 0xFFFFFFFF)
    assert abs(arm["deadline"] - expected) < 50, f"deadline {arm['deadline']}, expected {expected}"


@cocotb.test()
async def loss_requeue_full(dut):
    """Walks keep running when both places of the re-queue FIFO are taken."""
    tb = LossHarness(dut, seed=9)
    await tb.start()
    for conn in (2, 3):
        active(tb, conn, srtt=1000)
    tb.cw_more = 1
    tb.follow_up(2)
    tb.follow_up(3)
    for _ in range(300):
        await RisingEdge(dut.clk)
    busy_calls = len(tb.cw_calls)
    cocotb.log.info("%d completion walks with the re-queue FIFO full", busy_calls)
    assert busy_calls > 4, f"walks stopped after {busy_calls} completion walks"
    tb.cw_more = 0
    await tb.settle()
    for _ in range(300):
        await RisingEdge(dut.clk)
    settled = len(tb.cw_calls)
    await tb.settle()
    for _ in range(300):
        await RisingEdge(dut.clk)
    assert len(tb.cw_calls) == settled, "re-queued walks never ended"


@cocotb.test()
async def loss_walk_timing(dut):
    """Measure one follow-up that frees four descriptors and stops at the fifth, a stream of
    follow-ups on four connections, and one follow-up that frees six behind a kept head."""
    tb = LossHarness(dut, seed=6)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF
    for conn in range(4):
        active(tb, conn, srtt=1000)
        tb.send_list(conn, [dict(st=dict(conn=conn, psn=p), dyn=dict(send_t1=t1)) for p in range(4)],
                     first=conn * 4)
        tb.set_ctx(conn, peer=dict(rcv_base=3, ack_base=3))
    tb.follow_up(0)
    await tb.settle()
    latency = tb.rel_cycles[0] - tb.fu_cycles[0]
    cocotb.log.info("follow-up freeing three and stopping at the fourth: %d cycles", latency)
    assert len(tb.desc_freed) == 3
    assert latency <= 30

    for conn in range(1, 4):
        tb.follow_up(conn)
    start = tb.cycle
    await tb.settle(1)
    spent = tb.rel_cycles[-1] - start
    cocotb.log.info("three follow-ups on three connections: %d cycles", spent)
    assert len(tb.desc_freed) == 12
    assert spent <= 3 * 30

    cocotb.log.info("a follow-up freeing six behind a kept head")
    tb.desc_freed.clear()
    conn = 1
    active(tb, conn, srtt=1000, rack_t1=t1 + 6, rack_rtt=100)
    tb.send_list(conn, [dict(st=dict(conn=conn, psn=p), dyn=dict(send_t1=t1 + p))
                        for p in range(7)], first=4)
    tb.set_ctx(conn, peer=dict(rcv_base=0, ack_base=0, rcv_bitmap=0b1111110))
    fu = len(tb.fu_cycles)
    tb.follow_up(conn)
    await tb.settle()
    latency = tb.rel_cycles[-1] - tb.fu_cycles[fu]
    cocotb.log.info("follow-up freeing six behind a kept head: %d cycles", latency)
    assert len(tb.desc_freed) == 6
    assert latency <= 50


@cocotb.test()
async def loss_resend_arms_while_trailing(dut):
    """While the acknowledged base trails, a packet moved to the retransmit list leaves the timer
    to its resend, and an empty retransmit list keeps the lost-NACK wait."""
    tb = LossHarness(dut, seed=11)
    await tb.start()
    timeout = tb.params["lost_nack_timeout_ns"]
    now = tb.now()
    active(tb, 2, srtt=1000, retx_timer_armed=1, last_ack_time=(now - 3000) & 0xFFFFFFFF)
    idxs = tb.send_list(2, [dict(st=dict(conn=2, psn=5), dyn=dict(send_t1=(now - 9000) &
                                                                   0xFFFFFFFF))], first=4)
    tb.set_ctx(2, peer=dict(rcv_base=5, ack_base=3))
    tb.fire(2)
    await tb.settle()
    ctx = tb.get_ctx(2)
    arm = tb.out["arm"][-1]
    cocotb.log.info("lost packet moved: timer armed flag %d, arm %s at now %d",
                    ctx["snd"]["retx_timer_armed"], arm, tb.now())
    assert ctx["snd"]["retx"]["head"] == idxs[0] and ctx["snd"]["send_order"]["valid"] == 0
    assert ctx["snd"]["retx_timer_armed"] == 0, "the resend would not arm its own timeout"
    assert arm["conn"] == 2 and arm["cancel"] == 0
    assert abs(arm["deadline"] - now - (timeout - 3000)) < 300

    cocotb.log.info("nothing in flight and nothing to resend")
    now = tb.now()
    active(tb, 3, srtt=1000, last_ack_time=(now - 3000) & 0xFFFFFFFF)
    tb.set_ctx(3, peer=dict(rcv_base=5, ack_base=3))
    tb.fire(3)
    await tb.settle()
    assert tb.get_ctx(3)["snd"]["retx_timer_armed"] == 1
    assert abs(tb.out["arm"][-1]["deadline"] - now - (timeout - 3000)) < 300


@cocotb.test()
async def loss_scan_resume(dut):
    """Received pull data behind a kept head frees its TTT entry, a walk with a receipt crosses a
    long run of held copies by resuming, and the cursor is dropped when the head walk pops it."""
    tb = LossHarness(dut, seed=17, conns=8, backpressure=0.2)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF

    cocotb.log.info("pull data reported received behind an unreported push")
    active(tb, 1, srtt=1000, rack_t1=t1 + 10, rack_rtt=100)
    for idx, prev, nxt in ((4, 0, 5), (5, 4, 6), (6, 5, 0)):
        tb.ttt.put(idx, st=dict(conn=1), dyn=dict(state=E["TTT_PULL_SENT"]),
                   list_prev=prev, list_next=nxt)
    tb.set_ctx(1, txn=dict(ttt_list=dict(head=4, tail=6, valid=1), ttt_count=3))
    idxs = tb.send_list(1, [
        dict(st=dict(psn=0), dyn=dict(send_t1=t1)),
        dict(st=dict(psn=1, ptype=E["PT_PULL_DATA"], ttt_idx=5), dyn=dict(send_t1=t1 + 1)),
        dict(st=dict(psn=2), dyn=dict(send_t1=t1 + 2)),
        dict(st=dict(psn=3, ptype=E["PT_PULL_DATA"], ttt_idx=6), dyn=dict(send_t1=t1 + 3)),
    ])
    tb.set_ctx(1, peer=dict(rcv_base=0, ack_base=0, rcv_bitmap=0b1110))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("freed %s, TTT freed %s", tb.desc_freed, tb.ttt_freed)
    assert tb.desc_freed == idxs[1:]
    assert tb.ttt_freed == [5, 6]
    assert ctx["txn"]["ttt_list"] == dict(head=4, tail=4, valid=1) and ctx["txn"]["ttt_count"] == 1
    assert tb.ttt.get(4)["list_next"] == 6
    assert ctx["snd"]["send_order"] == dict(head=idxs[0], tail=idxs[0], valid=1)

    cocotb.log.info("a receipt frees its retry behind twenty held copies over resumed walks")
    tb.desc_freed.clear()
    calls = len(tb.cw_calls)
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 2, srtt=1000, rack_t1=t1 + 30, rack_rtt=100)
    descs = [dict(st=dict(conn=2, psn=p), dyn=dict(send_t1=t1 + p)) for p in range(20)]
    descs.append(dict(st=dict(conn=2, psn=30), dyn=dict(send_t1=t1 + 40, retry=1, attempt=1)))
    idxs = tb.send_list(2, descs, first=8)
    tb.set_ctx(2, peer=dict(rcv_base=0, ack_base=0))
    tb.follow_up(2, receipt=dict(valid=1, psn=30, attempt=1))
    await tb.settle()
    ctx = tb.get_ctx(2)
    cocotb.log.info("freed %s over %d walks, send order %s", tb.desc_freed,
                    len(tb.cw_calls) - calls, ctx["snd"]["send_order"])
    assert tb.desc_freed == [idxs[20]]
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[:20]
    assert ctx["snd"]["scan_valid"] == 0

    cocotb.log.info("a popped cursor is dropped, and a new event scans from the head")
    tb.desc_freed.clear()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 3, srtt=1000, rack_t1=t1 + 10, rack_rtt=100)
    idxs = tb.send_list(3, [dict(st=dict(conn=3, psn=40 + p), dyn=dict(send_t1=t1 + p))
                            for p in range(4)], first=1)
    tb.set_ctx(3, snd=dict(scan_valid=1, scan_from=idxs[0]),
               peer=dict(rcv_base=41, ack_base=40, rcv_bitmap=0b100))
    tb.follow_up(3)
    await tb.settle()
    ctx = tb.get_ctx(3)
    assert tb.desc_freed == [idxs[0], idxs[3]]
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[1:3]
    assert ctx["snd"]["scan_valid"] == 0


@cocotb.test()
async def loss_free_far_behind_head(dut):
    """Pushes reported received behind 24 unreported ones are freed by walks that resume from the
    cursor, and a report whose echo is older than a kept push or pull request frees what lies
    behind it."""
    tb = LossHarness(dut, seed=23, conns=10, backpressure=0.2)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF

    cocotb.log.info("eight pushes reported behind 24 unreported ones, echoing the newest")
    calls = len(tb.cw_calls)
    active(tb, 1, srtt=1000, rack_t1=t1 + 31, rack_rtt=100)
    idxs = tb.send_list(1, [dict(st=dict(psn=p), dyn=dict(send_t1=t1 + p)) for p in range(32)])
    tb.set_ctx(1, peer=dict(rcv_base=0, ack_base=0, rcv_bitmap=0xFF << 24))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("freed %s over %d walks", tb.desc_freed, len(tb.cw_calls) - calls)
    assert tb.desc_freed == idxs[24:]
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[:24]
    assert len(tb.cw_calls) == calls + 5
    assert ctx["snd"]["scan_valid"] == 0

    cocotb.log.info("a report of B and D echoing B, after the ACK of D was lost")
    tb.desc_freed.clear()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 2, srtt=1000, rack_t1=t1 + 1, rack_rtt=100)
    idxs = tb.send_list(2, [dict(st=dict(conn=2, psn=40 + p), dyn=dict(send_t1=t1 + p))
                            for p in range(4)], first=32)
    tb.set_ctx(2, peer=dict(rcv_base=40, ack_base=40, rcv_bitmap=0b1010))
    tb.follow_up(2)
    await tb.settle()
    ctx = tb.get_ctx(2)
    assert tb.desc_freed == [idxs[1], idxs[3]]
    assert list_order(tb, ctx["snd"]["send_order"]) == [idxs[0], idxs[2]]
    assert ctx["snd"]["retx"]["valid"] == 0

    cocotb.log.info("a push reported past a hole behind a pull request sent after the echo")
    tb.desc_freed.clear()
    t1 = tb.now() & 0xFFFFFFFF
    active(tb, 3, srtt=1000, rack_t1=(t1 - 10) & 0xFFFFFFFF, rack_rtt=100)
    idxs = tb.send_list(3, [
        dict(st=dict(conn=3, psn=50), dyn=dict(send_t1=t1)),
        dict(st=dict(conn=3, psn=5, ptype=E["PT_PULL_REQ"], req_window=1),
             dyn=dict(send_t1=t1 + 1)),
        dict(st=dict(conn=3, psn=51), dyn=dict(send_t1=t1 + 2)),
    ], first=36)
    tb.set_ctx(3, peer=dict(rcv_base=50, ack_base=50, rcv_bitmap=0b10, req_base=5, req_bitmap=0))
    tb.follow_up(3)
    await tb.settle()
    ctx = tb.get_ctx(3)
    assert tb.desc_freed == [idxs[2]]
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[:2]


@cocotb.test()
async def loss_receipt_behind_later_send(dut):
    """A NACK's receipt frees its retry behind a kept packet sent after the newest echo, and a
    later ACK finds nothing of it to resend."""
    tb = LossHarness(dut, seed=21)
    await tb.start()
    now = tb.now()
    rack = (now - 2500) & 0xFFFFFFFF
    active(tb, 1, srtt=1000, rack_t1=rack, rack_rtt=100, retx_timer_armed=1)
    idxs = tb.send_list(1, [
        dict(st=dict(psn=0), dyn=dict(send_t1=rack)),
        dict(st=dict(psn=1), dyn=dict(send_t1=(now - 2000) & 0xFFFFFFFF)),
        dict(st=dict(psn=2), dyn=dict(send_t1=(now - 1900) & 0xFFFFFFFF, retry=1, attempt=1)),
    ], first=4)
    tb.set_ctx(1, peer=dict(rcv_base=0, ack_base=0, retry_valid=1, retry_psn=7, retry_attempt=1))
    tb.follow_up(1, receipt=dict(valid=1, psn=2, attempt=1))
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("after the NACK's walk: freed %s", tb.desc_freed)
    assert tb.desc_freed == [idxs[2]]
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[:2]

    cocotb.log.info("an ACK reports the two earlier packets")
    tb.set_ctx(1, peer=dict(rcv_bitmap=0b11), snd=dict(rack_t1=(tb.now() - 1000) & 0xFFFFFFFF))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert tb.desc_freed == [idxs[2], idxs[0], idxs[1]]
    assert ctx["snd"]["retx"]["valid"] == 0 and ctx["snd"]["send_order"]["valid"] == 0


@cocotb.test()
async def loss_no_probe_after_tail_freed(dut):
    """Once the scan frees the received tail, the kept packet left as the tail is not probed,
    because it is not the most recently sent packet."""
    tb = LossHarness(dut, seed=22)
    tb.params["reorder_window_ns"] = 100000
    await tb.start()
    now = tb.now()
    active(tb, 1, srtt=300, rack_t1=(now - 200) & 0xFFFFFFFF, rack_rtt=100, retx_timer_armed=1,
           probe_pending=1)
    idxs = tb.send_list(1, [
        dict(st=dict(psn=0), dyn=dict(send_t1=(now - 300) & 0xFFFFFFFF)),
        dict(st=dict(psn=1), dyn=dict(send_t1=(now - 200) & 0xFFFFFFFF)),
    ], first=4)
    tb.set_ctx(1, peer=dict(rcv_base=0, ack_base=0, rcv_bitmap=0b10))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    assert tb.desc_freed == [idxs[1]]
    assert ctx["snd"]["send_order"] == dict(head=idxs[0], tail=idxs[0], valid=1)
    assert ctx["snd"]["probe_pending"] == 0

    cocotb.log.info("a fire after the probe time, before the timeout")
    while tb.now() < now + 1400:
        await RisingEdge(dut.clk)
    wakes = len(tb.out["wake"])
    tb.fire(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("after the fire: probe pending %d, wakes %s", ctx["snd"]["probe_pending"],
                    tb.out["wake"][wakes:])
    assert ctx["snd"]["probe_pending"] == 0 and tb.out["wake"][wakes:] == []
    assert list_order(tb, ctx["snd"]["send_order"]) == [idxs[0]]

@cocotb.test()
async def loss_sweep_to_reported_tail(dut):
    """A tail reported by a base alone, behind a kept push sent after the newest echo, is freed
    by one re-queued sweep walk: a pull request by req_base, and a retry by ack_base. A walk
    whose tail is not reported is not re-queued."""
    tb = LossHarness(dut, seed=24, conns=8, backpressure=0.2)
    await tb.start()
    t1 = tb.now() & 0xFFFFFFFF

    cocotb.log.info("pushes H, J and K then pull request R, J and R reported, echoing J")
    calls = len(tb.cw_calls)
    active(tb, 1, srtt=1000, rack_t1=t1 + 1, rack_rtt=100)
    idxs = tb.send_list(1, [
        dict(st=dict(psn=60), dyn=dict(send_t1=t1)),
        dict(st=dict(psn=61), dyn=dict(send_t1=t1 + 1)),
        dict(st=dict(psn=62), dyn=dict(send_t1=t1 + 2)),
        dict(st=dict(psn=7, ptype=E["PT_PULL_REQ"], req_window=1), dyn=dict(send_t1=t1 + 3)),
    ])
    tb.set_ctx(1, peer=dict(rcv_base=60, ack_base=60, rcv_bitmap=0b10, req_base=8))
    tb.follow_up(1)
    await tb.settle()
    ctx = tb.get_ctx(1)
    cocotb.log.info("freed %s over %d walks", tb.desc_freed, len(tb.cw_calls) - calls)
    assert tb.desc_freed == [idxs[1], idxs[3]]
    assert list_order(tb, ctx["snd"]["send_order"]) == [idxs[0], idxs[2]]
    assert len(tb.cw_calls) == calls + 2

    t1 = tb.now() & 0xFFFFFFFF
    cocotb.log.info("an RNR retry sent last and reported only by ack_base")
    tb.desc_freed.clear()
    calls = len(tb.cw_calls)
    active(tb, 2, srtt=1000, rack_t1=(t1 - 10) & 0xFFFFFFFF, rack_rtt=100)
    idxs = tb.send_list(2, [
        dict(st=dict(conn=2, psn=70), dyn=dict(send_t1=t1)),
        dict(st=dict(conn=2, psn=71), dyn=dict(send_t1=t1 + 1)),
        dict(st=dict(conn=2, psn=69), dyn=dict(send_t1=t1 + 2, retry=1, attempt=1)),
    ], first=8)
    tb.set_ctx(2, peer=dict(rcv_base=70, ack_base=70))
    tb.follow_up(2)
    await tb.settle()
    ctx = tb.get_ctx(2)
    cocotb.log.info("freed %s over %d walks", tb.desc_freed, len(tb.cw_calls) - calls)
    assert tb.desc_freed == [idxs[2]]
    assert list_order(tb, ctx["snd"]["send_order"]) == idxs[:2]
    assert ctx["snd"]["send_order"]["tail"] == idxs[1]

    t1 = tb.now() & 0xFFFFFFFF
    cocotb.log.info("a pull request reported behind twelve kept pushes, the sweep resuming from "
                    "the cursor")
    tb.desc_freed.clear()
    calls = len(tb.cw_calls)
    active(tb, 3, srtt=1000, rack_t1=t1 + 1, rack_rtt=100)
    descs = [dict(st=dict(conn=3, psn=80 + p), dyn=dict(send_t1=t1 + p)) for p in range(14)]
    descs.append(dict(st=dict(conn=3, psn=20, ptype=E["PT_PULL_REQ"], req_window=1),
                      dyn=dict(send_t1=t1 + 14)))
    idxs = tb.send_list(3, descs, first=12)
    tb.set_ctx(3, peer=dict(rcv_base=80, ack_base=80, rcv_bitmap=0b10, req_base=21))
    tb.follow_up(3)
    await tb.settle()
    ctx = tb.get_ctx(3)
    cocotb.log.info("freed %s over %d walks", tb.desc_freed, len(tb.cw_calls) - calls)
    assert tb.desc_freed == [idxs[1], idxs[14]]
    assert list_order(tb, ctx["snd"]["send_order"]) == [idxs[0]] + idxs[2:14]
    assert ctx["snd"]["scan_valid"] == 0

    cocotb.log.info("a kept tail leaves the walk alone")
    tb.desc_freed.clear()
    calls = len(tb.cw_calls)
    tb.follow_up(2)
    await tb.settle()
    assert tb.desc_freed == [] and len(tb.cw_calls) == calls + 1


def test_loss():
    sources = runner.read_filelist("isz_loss.f") + [str(HERE / "tb_loss.sv")]
    runner.run("tb_loss", "test_loss", sources, "rx_loss/loss", test_dir=HERE)
