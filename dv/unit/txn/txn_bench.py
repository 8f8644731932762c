"""Models of the context store, pools, timers and neighbour units around isz_txn."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from txn_types import (ARM, CPL, CTX, DESC, DESC_GROUPS, DLV, ERRQ, ITT, ITT_GROUPS, PARAMS, REQ,
                       RSP, SEG_NAMES, TTT, TTT_GROUPS, ULP_VIEW, WAKE, WALK_VIEW, group_masks,
                       view_of)

CREDITS = 16
MAX_HELD = 4
BASE_TIME = 5_000_000_000
NS_PER_CYCLE = 4


class Pool:
    """Entry RAMs written by group mask, read two cycles after the request."""

    def __init__(self, kind, groups, free):
        self.kind = kind
        self.masks = group_masks(groups)
        self.mem = {}
        self.free = deque(free)
        self.out = set()

    def read(self, idx):
        return self.mem.get(idx, 0)

    def write(self, idx, mask, data):
        word = self.read(idx)
        for g, bits in enumerate(self.masks):
            if (mask >> g) & 1:
                word = (word & ~bits) | (data & bits)
        self.mem[idx] = word

    def get(self, idx):
        return self.kind.unpack(self.read(idx))

    def put(self, idx, entry):
        self.mem[idx] = self.kind.pack(entry)

    def take(self, idx=None):
        if idx is None:
            idx = self.free.popleft()
        else:
            self.free.remove(idx)
        self.out.add(idx)
        return idx

    def give_back(self, idx):
        assert idx in self.out, f"free of index {idx} that is not allocated"
        self.out.remove(idx)
        self.free.append(idx)


class Bench:
    """Drives every input of isz_txn once per cycle and records every transfer."""

    def __init__(self, dut, seed, ready=0.8):
        self.dut = dut
        self.rng = random.Random(seed)
        self.desc_rng = random.Random(seed + 1)
        self.ready = ready
        self.cycle = 0
        self.params = PARAMS.zero()
        self.ctx = {}
        self.locks = {}
        self.acquires = deque()
        self.outstanding = 0
        self.itt = Pool(ITT, ITT_GROUPS, self.rng.sample(range(64, 320), 256))
        self.ttt = Pool(TTT, TTT_GROUPS, [])
        self.desc = Pool(DESC, DESC_GROUPS, [])
        self.reads = {}
        self.req_q = deque()
        self.rsp_q = deque()
        self.held_q = deque()
        self.fire_q = deque()
        self.cw_q = deque()
        self.teardown_q = deque()
        self.reclaim_q = deque()
        self.rxd_q = deque()
        self.rxc_q = deque()
        self.rxd_credits = CREDITS
        self.rxc_credits = CREDITS
        self.dlv = []
        self.cpl = []
        self.wakes = []
        self.arms = []
        self.itt_frees = []
        self.ttt_frees = []
        self.desc_frees = []
        self.errq = []
        self.errq_expected = False
        self.grants = {}
        self.read_log = []
        self.lock_log = []
        self.cw_rsp = []
        self.pull_credits = 0
        self.counts = {}
        self.last_activity = 0
        self.grant = None
        self.errors = []
        self.stall = set()

    # Context store

    def context(self, conn):
        if conn not in self.ctx:
            self.ctx[conn] = CTX.zero()
        return self.ctx[conn]

    def lock(self, conn, owner):
        assert conn not in self.locks, f"connection {conn} locked twice"
        self.locks[conn] = owner

    def unlock(self, conn, owner):
        assert self.locks.get(conn) == owner, f"release of connection {conn} not held by {owner}"
        del self.locks[conn]

    def now(self):
        return BASE_TIME + self.cycle * NS_PER_CYCLE

    # Cycle loop

    async def start(self, clock=True):
        dut = self.dut
        for name, kind in [("gnt_ctx", ULP_VIEW), ("rel_ctx", ULP_VIEW), ("cw_req_ctx", WALK_VIEW),
                           ("itt_rsp_rdata", ITT), ("ttt_rsp_rdata", TTT), ("req", REQ), ("rsp", RSP), ("dlv", DLV), ("cpl", CPL),
                           ("wake", WAKE), ("arm", ARM), ("params", PARAMS),
                           ("desc_rsp_rdata", DESC), ("errq", ERRQ)]:
            assert len(getattr(dut, name)) == kind.width, f"{name}: width {kind.width}"
        dut.rst_n.value = 0
        dut.init_done.value = 0
        self.drive_idle()
        if clock:
            Clock(dut.clk, 10, unit="ns").start(start_high=False)
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.init_done.value = 1
        self.task = cocotb.start_soon(self.loop())

    def stop(self):
        self.task.cancel()

    def drive_idle(self):
        dut = self.dut
        for name in ["req_valid", "rsp_valid", "rxd_valid", "rxc_valid", "held_valid",
                     "cw_req_valid", "gnt_valid", "itt_alloc_valid", "itt_req_ready",
                     "itt_rsp_valid", "itw_req_ready", "itw_rsp_valid", "itt_free_ready",
                     "ttt_req_ready", "ttt_rsp_valid", "ttt_free_ready", "arm_ready",
                     "fire_valid", "wake_ready", "dlv_ready", "cpl_ready", "acq_ready",
                     "teardown_valid", "reclaim_valid", "desc_req_ready", "desc_rsp_valid",
                     "desc_free_ready"]:
            getattr(dut, name).value = 0
        for name in ["req", "rsp", "rxd", "rxc", "held_conn", "cw_req_conn", "cw_req_ctx",
                     "gnt_conn", "gnt_ctx", "itt_alloc_idx", "itt_level", "itt_rsp_rdata",
                     "itw_rsp_rdata", "ttt_rsp_rdata", "fire_conn", "fire_kind", "params", "now",
                     "teardown_conn", "reclaim_conn", "desc_rsp_rdata"]:
            getattr(dut, name).value = 0

    def coin(self):
        return self.rng.random() < self.ready

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(dut.clk)

    def drive(self):
        dut = self.dut
        dut.now.value = self.now()
        dut.params.value = PARAMS.pack(self.params)

        # Sources, held until taken
        dut.req_valid.value = int(bool(self.req_q))
        dut.req.value = REQ.pack(self.req_q[0]) if self.req_q else 0
        dut.rsp_valid.value = int(bool(self.rsp_q))
        dut.rsp.value = RSP.pack(self.rsp_q[0]) if self.rsp_q else 0
        dut.held_valid.value = int(bool(self.held_q))
        dut.held_conn.value = self.held_q[0] if self.held_q else 0
        dut.fire_valid.value = int(bool(self.fire_q))
        dut.fire_conn.value = self.fire_q[0][0] if self.fire_q else 0
        dut.fire_kind.value = self.fire_q[0][1] if self.fire_q else 0
        dut.teardown_valid.value = int(bool(self.teardown_q))
        dut.teardown_conn.value = self.teardown_q[0] if self.teardown_q else 0
        dut.reclaim_valid.value = int(bool(self.reclaim_q))
        dut.reclaim_conn.value = self.reclaim_q[0] if self.reclaim_q else 0
        if self.cw_q:
            conn = self.cw_q[0]
            dut.cw_req_valid.value = 1
            dut.cw_req_conn.value = conn
            dut.cw_req_ctx.value = WALK_VIEW.pack(view_of(WALK_VIEW, self.context(conn)))
        else:
            dut.cw_req_valid.value = 0

        # Credit streams from the receive side
        send = bool(self.rxd_q) and self.rxd_credits > 0
        dut.rxd_valid.value = int(send)
        dut.rxd.value = DLV.pack(self.rxd_q.popleft()) if send else 0
        self.rxd_credits -= int(send)
        send = bool(self.rxc_q) and self.rxc_credits > 0
        dut.rxc_valid.value = int(send)
        dut.rxc.value = CPL.pack(self.rxc_q.popleft()) if send else 0
        self.rxc_credits -= int(send)

        # Sinks
        dut.dlv_ready.value = int(self.coin() and "dlv" not in self.stall)
        dut.cpl_ready.value = int(self.coin() and "cpl" not in self.stall)
        dut.wake_ready.value = int(self.coin())
        dut.arm_ready.value = int(self.coin())
        dut.itt_free_ready.value = int(self.coin())
        dut.ttt_free_ready.value = int(self.coin())
        dut.itt_req_ready.value = int(self.coin())
        dut.itw_req_ready.value = int(self.coin())
        dut.ttt_req_ready.value = int(self.coin())
        # Draw the descriptor port coins apart, so the other ports see the same sequence
        dut.desc_req_ready.value = int(self.desc_rng.random() < self.ready)
        dut.desc_free_ready.value = int(self.desc_rng.random() < self.ready)

        # ITT allocation
        dut.itt_alloc_valid.value = int(bool(self.itt.free))
        dut.itt_alloc_idx.value = self.itt.free[0] if self.itt.free else 0
        dut.itt_level.value = len(self.itt.free)

        # Read data due this cycle
        due = self.reads.pop(self.cycle, {})
        for port in ["itt", "itw", "ttt", "desc"]:
            getattr(dut, f"{port}_rsp_valid").value = int(port in due)
            getattr(dut, f"{port}_rsp_rdata").value = due.get(port, 0)

        # Context grants in acquire order
        dut.acq_ready.value = int(self.outstanding < MAX_HELD)
        self.grant = None
        if self.acquires:
            conn, when = self.acquires[0]
            if self.cycle >= when + 2 and conn not in self.locks:
                self.acquires.popleft()
                self.lock(conn, "dut")
                self.grant = conn
                self.grants[conn] = self.grants.get(conn, 0) + 1
                self.lock_log.append((self.cycle, conn, "grant"))
        dut.gnt_valid.value = int(self.grant is not None)
        dut.gnt_conn.value = self.grant or 0
        dut.gnt_ctx.value = (ULP_VIEW.pack(view_of(ULP_VIEW, self.context(self.grant)))
                             if self.grant is not None else 0)

    def fired(self, valid, ready):
        return int(getattr(self.dut, valid).value) and int(getattr(self.dut, ready).value)

    def value(self, name):
        return int(getattr(self.dut, name).value)

    def sample(self):
        dut = self.dut
        active = False
        if self.fired("req_valid", "req_ready"):
            self.req_q.popleft()
            active = True
        if self.fired("rsp_valid", "rsp_ready"):
            self.rsp_q.popleft()
            active = True
        if self.fired("held_valid", "held_ready"):
            self.held_q.popleft()
            active = True
        if self.fired("fire_valid", "fire_ready"):
            self.fire_q.popleft()
            active = True
        if self.fired("cw_req_valid", "cw_req_ready"):
            self.cw_q.popleft()
            active = True
        if self.fired("teardown_valid", "teardown_ready"):
            self.teardown_q.popleft()
            active = True
        if self.fired("reclaim_valid", "reclaim_ready"):
            self.reclaim_q.popleft()
            active = True

        # Context port
        if self.fired("acq_valid", "acq_ready"):
            self.acquires.append((self.value("acq_conn"), self.cycle))
            self.outstanding += 1
            active = True
        if self.value("rel_valid"):
            conn = self.value("rel_conn")
            mask = self.value("rel_mask")
            released = ULP_VIEW.unpack(self.value("rel_ctx"))
            self.unlock(conn, "dut")
            self.lock_log.append((self.cycle, conn, "release"))
            self.outstanding -= 1
            for seg, name in SEG_NAMES.items():
                if (mask >> seg) & 1:
                    self.context(conn)[name] = released[name]
            active = True

        # Pools: writes first, so a read in the same cycle sees them
        ports = [("itt", self.itt), ("itw", self.itt), ("ttt", self.ttt), ("desc", self.desc)]
        for port, pool in ports:
            if self.fired(f"{port}_req_valid", f"{port}_req_ready") and \
                    self.value(f"{port}_req_write"):
                pool.write(self.value(f"{port}_req_idx"), self.value(f"{port}_req_mask"),
                           self.value(f"{port}_req_wdata"))
                active = True
        for port, pool in ports:
            if self.fired(f"{port}_req_valid", f"{port}_req_ready") and \
                    not self.value(f"{port}_req_write"):
                idx = self.value(f"{port}_req_idx")
                self.reads.setdefault(self.cycle + 2, {})[port] = pool.read(idx)
                self.read_log.append((self.cycle, port, idx))
                active = True
        if self.fired("itt_alloc_valid", "itt_alloc_ready"):
            self.itt.take()
            active = True
        if self.fired("itt_free_valid", "itt_free_ready"):
            idx = self.value("itt_free_idx")
            self.itt.give_back(idx)
            self.itt_frees.append(idx)
            active = True
        if self.fired("ttt_free_valid", "ttt_free_ready"):
            idx = self.value("ttt_free_idx")
            self.ttt.give_back(idx)
            self.ttt_frees.append(idx)
            active = True
        if self.fired("desc_free_valid", "desc_free_ready"):
            idx = self.value("desc_free_idx")
            self.desc.give_back(idx)
            self.desc_frees.append(idx)
            active = True

        # Output streams
        if self.fired("dlv_valid", "dlv_ready"):
            self.dlv.append(DLV.unpack(self.value("dlv")))
            active = True
        if self.fired("cpl_valid", "cpl_ready"):
            self.cpl.append(CPL.unpack(self.value("cpl")))
            active = True
        if self.fired("wake_valid", "wake_ready"):
            self.wakes.append(WAKE.unpack(self.value("wake")))
            active = True
        if self.fired("arm_valid", "arm_ready"):
            self.arms.append(ARM.unpack(self.value("arm")))
            active = True
        if self.value("cw_rsp_valid"):
            self.cw_rsp.append((unpack_txn(self.value("cw_rsp_txn")), self.value("cw_rsp_more")))
            active = True
        self.pull_credits += self.value("pull_credit")
        self.rxd_credits += self.value("rxd_credit")
        self.rxc_credits += self.value("rxc_credit")
        counts = self.value("cnt")
        for bit in range(16):
            if (counts >> bit) & 1:
                self.counts[bit] = self.counts.get(bit, 0) + 1
                active = True
        if self.value("errq_valid"):
            self.errq.append(ERRQ.unpack(self.value("errq")))
            if not self.errq_expected:
                self.errors.append("error queue entry")
            active = True
        if active:
            self.last_activity = self.cycle

    async def settle(self, quiet=30, limit=20000):
        """Wait until every source is drained and nothing has moved for `quiet` cycles."""
        start = self.cycle
        while True:
            await FallingEdge(self.dut.clk)
            busy = (self.req_q or self.rsp_q or self.held_q or self.fire_q or self.cw_q or
                    self.teardown_q or self.reclaim_q or self.rxd_q or self.rxc_q or
                    self.acquires or self.outstanding)
            if not busy and self.cycle - max(self.last_activity, start) >= quiet:
                return
            assert self.cycle - start < limit, "bench did not settle"

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # Test-side locking, as the other units would hold a connection

    async def hold(self, conn):
        while conn in self.locks:
            await FallingEdge(self.dut.clk)
        self.lock(conn, "test")

    def drop(self, conn):
        self.unlock(conn, "test")

    async def walk(self, conn):
        """Run one completion walk under a test-held lock and apply its result."""
        await self.hold(conn)
        count = len(self.cw_rsp)
        self.cw_q.append(conn)
        while len(self.cw_rsp) == count:
            await FallingEdge(self.dut.clk)
        txn, more = self.cw_rsp[-1]
        self.context(conn)["txn"] = txn
        self.drop(conn)
        return txn, more


def unpack_txn(word):
    """The TXN segment of a completion walk answer."""
    return CTX.layout["txn"][1].unpack(word)
