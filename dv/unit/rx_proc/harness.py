"""Port models around isz_rx_proc: context store, pools, credit and valid/ready sinks."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from svtypes import Package

P = Package("isz_pkg.sv", "isz_loss_pkg.sv", "isz_rx_pkg.sv")
T = P.types
E = P.enums

SEGMENTS = ["ctl", "snd", "peer", "rwin", "rcv", "txn", "cc"]
CYCLE_NS = 2.5


def groups(struct):
    """Field groups of a pool entry, lowest first, as (lsb, width)."""
    return [(lsb, width) for lsb, width in
            sorted((struct.field_range(name) for name, _ in struct.fields))]


def merge(old, new, ranges, mask):
    for bit, (lsb, width) in enumerate(ranges):
        if mask >> bit & 1:
            field = ((1 << width) - 1) << lsb
            old = (old & ~field) | (new & field)
    return old


class Pool:
    """One pool: entries, free list and one access port with a two-cycle read."""

    def __init__(self, struct, depth, rng, ready_rate=1.0):
        self.struct = struct
        self.ranges = groups(struct)
        self.depth = depth
        self.entries = {i: 0 for i in range(depth)}
        self.free = deque(range(depth))
        self.tags = [0] * depth
        self.rng = rng
        self.ready_rate = ready_rate
        self.responses = {}
        self.writes = []

    def get(self, idx):
        return self.struct.unpack(self.entries[idx])

    def put(self, idx, **fields):
        self.entries[idx] = self.struct.pack(fields)

    def take(self, idx):
        self.free.remove(idx)


class Harness:
    def __init__(self, dut, seed=1, conns=4, backpressure=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.conns = conns
        self.backpressure = backpressure
        self.cycle = 0
        self.ctx = {c: 0 for c in range(conns)}
        self.locked = set()
        self.acquires = deque()
        self.ttt = Pool(T["ttt_t"], conns * 4, self.rng)
        self.itt = Pool(T["itt_t"], conns * 4, self.rng)
        self.beats = deque()
        self.gnt = None
        self.credits = {"rxd": [], "rxc": []}
        self.hold_credits = False
        self.dlv = []
        self.cpl = []
        self.out = {"held": [], "fu": [], "rue": [], "wake": [], "arm": []}
        self.stopped = set()
        self.errq = []
        self.counts = [0] * 16
        self.parsed = []
        self.releases = 0
        self.release_cycles = []
        self.idle_spent = False
        self.recycle = False
        self.recycled = 0
        self.acq_block = None
        self.acq_limit = None
        self.acq_waiting = None
        self.acq_stalls = 0
        self.taken = []
        self.ends = []
        self.params = dict(
            ack_count=4, ack_timeout_ns=1000, reorder_window_ns=500, rto_min_ns=2000,
            probe_min_ns=1000, retx_limit=3, lost_nack_timeout_ns=10000,
            reclaim_timeout_ns=100000, desc_req_reserve=2, itt_push_reserve=2,
            ttt_order_reserve=2)

    # Set-up
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CYCLE_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.init_done.value = 0
        dut.params.value = T["params_t"].pack(self.params)
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.init_done.value = 1
        cocotb.start_soon(self.loop())

    def drive_idle(self):
        dut = self.dut
        for name in ["rx_tvalid", "rx_tlast", "acq_ready", "gnt_valid", "rxd_credit", "rxc_credit",
                     "held_ready", "fu_ready", "rue_ready", "wake_ready", "arm_ready",
                     "ttt_alloc_valid", "ttt_req_ready", "ttt_rsp_valid", "ttt_free_ready",
                     "itt_req_ready", "itt_rsp_valid", "itw_req_ready"]:
            getattr(dut, name).value = 0
        for name in ["rx_tdata", "rx_tuser", "gnt_conn", "gnt_ctx", "ttt_alloc_idx", "ttt_alloc_tag", "ttt_level",
                     "ttt_rsp_rdata", "itt_rsp_rdata", "now"]:
            getattr(dut, name).value = 0

    def set_ctx(self, conn, **segments):
        ctx = T["ctx_t"].unpack(self.ctx[conn])
        for name, fields in segments.items():
            ctx[name].update(fields)
        self.ctx[conn] = T["ctx_t"].pack(ctx)

    def get_ctx(self, conn):
        return T["ctx_t"].unpack(self.ctx[conn])

    def activate(self, conn, ordered=0, peer=None):
        self.set_ctx(conn, ctl=dict(state=E["CONN_ACTIVE"], ordered=ordered,
                                    peer_conn=conn + 100 if peer is None else peer, gen=1))

    # Stimulus
    def now(self):
        return int(self.cycle * CYCLE_NS) + 1_000_000

    def send(self, beat_words, rx_time=None):
        # The receive time is given on the first beat only, as the MAC does
        for i, word in enumerate(beat_words):
            self.beats.append((word, i == len(beat_words) - 1, rx_time if i == 0 else 0))

    def idle(self, cycles):
        for _ in range(cycles):
            self.beats.append(None)

    def push(self, conn, ptype="PT_PUSH", rx_time=None, **fields):
        fields.setdefault("src_conn", conn + 100)
        hdr = T["hdr_data_t"].pack(dict(fields, ptype=E[ptype], dst_conn=conn))
        self.send([hdr], rx_time)

    def ack(self, conn, ext=None, rx_time=None, **fields):
        fields.setdefault("src_conn", conn + 100)
        ptype = "PT_EACK" if ext else "PT_BACK"
        hdr = T["hdr_ack_t"].pack(dict(fields, ptype=E[ptype], dst_conn=conn))
        words = [hdr] + ([T["hdr_eack_ext_t"].pack(ext)] if ext else [])
        self.send(words, rx_time)

    async def settle(self, cycles=60):
        """Run until the input is drained and the pipeline idle for a while."""
        quiet = 0
        for _ in range(20000):
            if quiet >= cycles:
                return
            await RisingEdge(self.dut.clk)
            busy = self.beats or self.acquires or self.locked
            quiet = 0 if busy else quiet + 1
        raise AssertionError("the design did not go idle")

    # One cycle: drive inputs at the falling edge, then record the handshakes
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

        while self.beats and self.beats[0] is None and self.idle_spent:
            self.beats.popleft()
            self.idle_spent = False
        if self.beats and self.beats[0] is None:
            self.idle_spent = True
            dut.rx_tvalid.value = 0
        elif self.beats:
            word, last, rx_time = self.beats[0]
            dut.rx_tvalid.value = 1
            dut.rx_tdata.value = word
            dut.rx_tlast.value = int(last)
            dut.rx_tuser.value = self.now() if rx_time is None else rx_time
        else:
            dut.rx_tvalid.value = 0

        # Hold the ready low in set spells, or while the store holds acq_limit acquires
        blocked = self.acq_block is not None and self.acq_block(self.cycle)
        if self.acq_limit is not None:
            blocked = blocked or len(self.acquires) + len(self.locked) >= self.acq_limit
        dut.acq_ready.value = int(self.chance() and not blocked)

        # Grant the oldest acquire once its connection is free
        self.gnt = None
        if self.acquires:
            conn, when = self.acquires[0]
            if conn not in self.locked and self.cycle >= when + 2:
                self.acquires.popleft()
                self.locked.add(conn)
                self.gnt = conn
        dut.gnt_valid.value = int(self.gnt is not None)
        dut.gnt_conn.value = self.gnt or 0
        dut.gnt_ctx.value = self.ctx[self.gnt] if self.gnt is not None else 0

        for pool, prefix in ((self.ttt, "ttt"), (self.itt, "itt")):
            getattr(dut, prefix + "_req_ready").value = int(self.chance())
            rsp = pool.responses.pop(self.cycle, None)
            getattr(dut, prefix + "_rsp_valid").value = int(rsp is not None)
            getattr(dut, prefix + "_rsp_rdata").value = rsp or 0
        dut.itw_req_ready.value = int(self.chance())
        dut.ttt_alloc_valid.value = int(bool(self.ttt.free))
        dut.ttt_alloc_idx.value = self.ttt.free[0] if self.ttt.free else 0
        dut.ttt_alloc_tag.value = self.ttt.tags[self.ttt.free[0]] if self.ttt.free else 0
        dut.ttt_level.value = len(self.ttt.free)
        dut.ttt_free_ready.value = int(self.chance())

        for name in ("rxd", "rxc"):
            due = [c for c in self.credits[name] if c <= self.cycle]
            pulse = bool(due) and not self.hold_credits
            if pulse:
                self.credits[name].remove(due[0])
            getattr(dut, name + "_credit").value = int(pulse)
        for name in self.out:
            getattr(dut, name + "_ready").value = int(self.chance() and name not in self.stopped)

    def sample(self):
        dut = self.dut
        if self.beats and self.beats[0] is not None and int(dut.rx_tready.value):
            self.taken.append((self.cycle, self.beats[0][0]))
            self.beats.popleft()

        # Keep the ending NACKs the intake shows in each cycle, as (connection, ITT index)
        word = int(dut.nack_ends.value)
        kind = T["nack_end_t"]
        width = kind.width
        entries = [kind.unpack(word >> (slot * width) & ((1 << width) - 1))
                   for slot in range(P.params["NACK_ENDS"])]
        self.ends.append((self.cycle, [(e["conn"], e["itt_idx"]) for e in entries if e["valid"]]))
        if self.recycle:
            for d in self.dlv[self.recycled:]:
                self.ttt.free.append(d["ttt_idx"])
            self.recycled = len(self.dlv)

        # Check that a waiting acquire stays up with the same connection
        acq_valid = int(dut.acq_valid.value)
        acq_ready = int(dut.acq_ready.value)
        acq_conn = int(dut.acq_conn.value)
        if self.acq_waiting is not None:
            assert acq_valid and acq_conn == self.acq_waiting, \
                f"acquire of conn {self.acq_waiting} withdrawn or changed at cycle {self.cycle}"
        self.acq_waiting = acq_conn if acq_valid and not acq_ready else None
        self.acq_stalls += int(acq_valid and not acq_ready)
        if acq_valid and acq_ready:
            self.acquires.append((acq_conn, self.cycle))

        if int(dut.rel_valid.value):
            conn = int(dut.rel_conn.value)
            assert conn in self.locked, f"release of conn {conn} that is not held"
            mask = int(dut.rel_mask.value)
            new = int(dut.rel_ctx.value)
            ranges = [T["ctx_t"].field_range(name) for name in SEGMENTS]
            self.ctx[conn] = merge(self.ctx[conn], new, ranges, mask)
            self.locked.discard(conn)
            self.releases += 1
            self.release_cycles.append(self.cycle)

        for pool, prefix in ((self.ttt, "ttt"), (self.itt, "itw"), (self.itt, "itt")):
            if int(getattr(dut, prefix + "_req_valid").value) and \
                    int(getattr(dut, prefix + "_req_ready").value):
                idx = int(getattr(dut, prefix + "_req_idx").value)
                assert idx < pool.depth, f"{prefix} index {idx} out of range"
                if int(getattr(dut, prefix + "_req_write").value):
                    mask = int(getattr(dut, prefix + "_req_mask").value)
                    data = int(getattr(dut, prefix + "_req_wdata").value)
                    pool.entries[idx] = merge(pool.entries[idx], data, pool.ranges, mask)
                    pool.writes.append((idx, mask))
                else:
                    pool.responses[self.cycle + 2] = pool.entries[idx]

        if int(dut.ttt_alloc_ready.value):
            assert self.ttt.free, "TTT taken from an empty pool"
            taken = self.ttt.free.popleft()
            self.ttt.tags[taken] = (self.ttt.tags[taken] + 1) & 0xFF
        if int(dut.ttt_free_valid.value) and int(dut.ttt_free_ready.value):
            idx = int(dut.ttt_free_idx.value)
            assert idx not in self.ttt.free, f"TTT {idx} freed twice"
            self.ttt.free.append(idx)

        if int(dut.rxd_valid.value):
            self.dlv.append(T["ulp_dlv_t"].unpack(int(dut.rxd.value)))
            self.credits["rxd"].append(self.cycle + self.rng.randint(1, 8))
        if int(dut.rxc_valid.value):
            self.cpl.append(T["ulp_cpl_t"].unpack(int(dut.rxc.value)))
            self.credits["rxc"].append(self.cycle + self.rng.randint(1, 8))

        kinds = {"held": None, "fu": None, "rue": None, "wake": T["wake_t"], "arm": T["arm_t"]}
        for name, kind in kinds.items():
            if int(getattr(dut, name + "_valid").value) and int(getattr(dut, name + "_ready").value):
                if name == "held":
                    item = int(dut.held_conn.value)
                elif name == "fu":
                    item = (int(dut.fu_conn.value), T["fu_note_t"].unpack(int(dut.fu_note.value)))
                elif name == "rue":
                    item = int(dut.rue_evt.value)
                else:
                    item = kind.unpack(int(getattr(dut, name).value))
                self.out[name].append(item)

        cnt = int(dut.cnt.value)
        for bit in range(16):
            self.counts[bit] += cnt >> bit & 1
        if cnt >> E["CNT_RX_PACKETS"] & 1:
            self.parsed.append(not (cnt >> E["CNT_RX_DROP_NO_SLOT"] & 1))
        if int(dut.errq_valid.value):
            self.errq.append(T["errq_entry_t"].unpack(int(dut.errq.value)))

    def count(self, name):
        return self.counts[E[name]]
