"""Transmit scheduler unit tests."""

import copy
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from common import runner  # noqa: E402
from tx_layout import *  # noqa: E402,F401,F403
import tx_layout as L  # noqa: E402

HERE = Path(__file__).resolve().parent
CONNS = 64
CYCLE_NS = 2.5
DESC_ENTRIES = 8192
ITT_ENTRIES = 8192
# Entries the scheduler reads for a resent copy; an index beyond them reads entry zero
ITT_READ_LIMIT = CONNS * 4
TTT_ENTRIES = 8192
RTO_MIN_NS = 5000
PSN_MOD = 1 << 24
T1_MOD = 1 << 32
MAX_HELD = 4
PACE_W = 24

# Offer times are taken once a cycle, and NIC time steps by 2 or 3 ns
OFFER_SLACK_NS = 3


def t1_before_eq(a, b):
    return ((b - a) % T1_MOD) < (1 << 31)


def cc_state(cwnd, fabric_cwnd=None):
    """Congestion state as a set-up command writes it."""
    fabric = cwnd if fabric_cwnd is None else fabric_cwnd
    return fabric << 104 | cwnd << 80


def setup_cwnd(ctx):
    state = ctx["cc"]["state"]
    return min(state >> 104 & 0xFFFFFF, state >> 80 & 0xFFFFFF)


def log(message):
    cocotb.log.info(message)


class Pool:
    """Entry RAMs with a two-cycle read and group-masked writes."""

    def __init__(self, name, layout, entries, ready_rate):
        self.name = name
        self.layout = layout
        self.entries = {}
        self.size = entries
        self.groups = layout.group_ranges()
        self.ready_rate = ready_rate
        self.responses = deque()

    def read(self, idx):
        return self.entries.get(idx, 0)

    def get(self, idx):
        return self.layout.unpack(self.read(idx))

    def put(self, idx, record):
        self.entries[idx] = self.layout.pack(record)

    def write(self, idx, mask, data):
        value = self.read(idx)
        for group, (lsb, width) in enumerate(self.groups):
            if mask >> group & 1:
                field = ((1 << width) - 1) << lsb
                value = (value & ~field) | (data & field)
        self.entries[idx] = value


class Model:
    """Expected behaviour of every connection, kept apart from the design."""

    def __init__(self, bench):
        self.bench = bench
        self.ctx = {}
        self.itt = {}
        self.ttt = {}
        self.desc = {}
        self.send_order = {}
        self.retx = {}
        self.push_q = {}
        self.pull_q = {}
        self.rnr_q = {}
        self.rnr_dues = {}
        self.pull_data_q = {}
        self.rate = {}
        self.arms = {}
        self.data_packets = {}
        self.ack_packets = {}
        self.counts = {CNT_TX_PACKETS: 0, CNT_RETRANSMIT: 0, CNT_NACK_SENT: 0, CNT_RESYNC_SENT: 0}
        self.resyncs_first = []
        self.ending = set()
        self.sent_times = {}
        self.offer_times = {}
        self.t1_times = {}

    def add_conn(self, conn, ctx):
        self.ctx[conn] = copy.deepcopy(ctx)
        for table in (self.send_order, self.retx, self.push_q, self.pull_q, self.rnr_q,
                      self.pull_data_q):
            table.setdefault(conn, [])
        self.rate.setdefault(conn, None)
        self.arms.setdefault(conn, 0)
        self.data_packets.setdefault(conn, 0)
        self.ack_packets.setdefault(conn, 0)
        self.sent_times.setdefault(conn, [])
        self.offer_times.setdefault(conn, [])

    # Window and rate state
    def data_open(self, conn):
        ctx = self.ctx[conn]
        return (ctx["snd"]["next_psn"] - ctx["peer"]["ack_base"]) % PSN_MOD < 128

    def request_open(self, conn):
        ctx = self.ctx[conn]
        return (ctx["snd"]["next_req_psn"] - ctx["peer"]["req_base"]) % PSN_MOD < 32

    def cwnd_open(self, conn):
        ctx = self.ctx[conn]
        rate = self.rate[conn]
        if rate is not None and rate["gen"] == ctx["ctl"]["gen"]:
            if rate["paced"]:
                return True
            cwnd = rate["cwnd"]
        else:
            # Until the first result, the window written at set-up
            cwnd = setup_cwnd(ctx)
        in_flight = ((ctx["snd"]["next_psn"] - ctx["peer"]["rcv_base"]) % PSN_MOD
                     - bin(ctx["peer"]["rcv_bitmap"]).count("1"))
        return in_flight < max(1, -(-cwnd // CWND_ONE))

    def candidate(self, conn):
        if self.pull_q[conn] and self.request_open(conn):
            return ("pull_req", self.pull_q[conn][0])
        if self.push_q[conn] and self.data_open(conn) and self.cwnd_open(conn):
            return ("push", self.push_q[conn][0])
        return None

    def waiting(self, conn, idx):
        """The ITT entry of a push copy waits for the acknowledgement of the copy's attempt."""
        st, dyn = self.desc[idx]["st"], self.desc[idx]["dyn"]
        entry = self.itt.get(st["itt_idx"] if st["itt_idx"] < ITT_READ_LIMIT else 0)
        return (entry is not None and entry["st"]["conn"] == conn and
                entry["st"]["rsn"] == st["rsn"] and entry["dyn"]["state"] == ITT_SENT and
                entry["dyn"]["psn"] == st["psn"] and entry["dyn"]["attempt"] == dyn["attempt"])

    def answered(self, conn, idx):
        """A push copy whose ITT entry no longer waits for it, or that is named by an ending
        NACK not yet decided (by ITT index and RSN), or answered by the latest retry receipt,
        is kept back."""
        st, dyn = self.desc[idx]["st"], self.desc[idx]["dyn"]
        peer = self.ctx[conn]["peer"]
        receipted = (peer["retry_valid"] and peer["retry_psn"] == st["psn"] and
                     peer["retry_attempt"] >= dyn["attempt"])
        return (st["ptype"] == PT_PUSH and not dyn["resync"] and
                (not self.waiting(conn, idx) or receipted or
                 (conn, st["itt_idx"], st["rsn"]) in self.ending))

    def held(self, conn):
        """After an ending NACK nothing is resent until its receipt walks have run."""
        return bool(self.ctx[conn]["snd"]["ended_hold"])

    def keep_back(self, conn):
        """Move the answered copies at the head of the retransmit list to the send order."""
        while (self.retx[conn] and not self.held(conn) and
               self.answered(conn, self.retx[conn][0])):
            idx = self.retx[conn].pop(0)
            dyn = self.desc[idx]["dyn"]
            dyn["on_retx"] = 0
            dyn["retx_count"] = max(dyn["retx_count"] - 1, 0)
            self.place(conn, {"st": self.desc[idx]["st"], "resync": dyn["resync"],
                              "retry": dyn["retry"], "attempt": dyn["attempt"], "idx": idx,
                              "retx_count": dyn["retx_count"]})

    def next_data(self, conn, now_low):
        while True:
            self.keep_back(conn)
            if self.retx[conn] and not self.held(conn):
                return ("retx", self.retx[conn][0])
            if self.pull_data_q[conn] and self.data_open(conn) and self.cwnd_open(conn):
                return ("pull_data", self.pull_data_q[conn][0])
            if self.rnr_q[conn]:
                head = self.rnr_q[conn][0]
                entry = self.itt[head]
                if entry["dyn"]["state"] not in (ITT_RNR_WAIT, ITT_RESYNC_WAIT):
                    self.rnr_q[conn].pop(0)
                    choice = self.candidate(conn)
                    if choice:
                        return choice
                    continue
                if entry["dyn"]["state"] == ITT_RESYNC_WAIT or \
                        t1_before_eq(entry["dyn"]["due"], now_low):
                    return ("rnr", head)
            return self.candidate(conn)

    def next_ack(self, conn):
        rcv = self.ctx[conn]["rcv"]
        if rcv["oow_owed"]:
            return "oow"
        if rcv["order_wait_owed"]:
            return "order"
        if rcv["none_pending_owed"]:
            return "none"
        if rcv["nack_cursor_valid"]:
            return "cursor"
        if rcv["head_nack_owed"]:
            return "head" if rcv["nack"]["valid"] else "none"
        if rcv["ack_owed"] or rcv["unacked"]:
            return "bitmap"
        if self.ctx[conn]["snd"]["query_pending"]:
            return "query"
        return None

    # Packet checks
    def check(self, what, got, want):
        if got != want:
            self.bench.fail(f"{what}: got {got:#x} expected {want:#x}")

    def on_packet(self, packet):
        header = HDR_DATA.unpack(packet["beats"][0])
        ptype = header["ptype"]
        conn = header["src_conn"]
        if conn not in self.ctx:
            self.bench.fail(f"packet from unknown connection {conn}")
            return
        self.counts[CNT_TX_PACKETS] += 1
        if header["dst_conn"] != self.ctx[conn]["ctl"]["peer_conn"]:
            self.bench.fail(f"conn {conn}: dst_conn {header['dst_conn']:#x}")
        if ptype in ACK_CLASS:
            self.ack_packets[conn] += 1
            self.on_ack_packet(conn, packet)
        else:
            self.data_packets[conn] += 1
            self.on_data_packet(conn, packet, header)

    def expect_header(self, conn, header, packet, fields, payload):
        for name, want in fields.items():
            self.check(f"conn {conn} {name}", header[name], want)
        for name in ("nack_kind", "delay", "reserved"):
            self.check(f"conn {conn} {name}", header[name], 0)
        now_low = packet["time"] % T1_MOD
        if not t1_before_eq(header["t1"], now_low) or (now_low - header["t1"]) % T1_MOD > 20000:
            self.bench.fail(f"conn {conn}: t1 {header['t1']:#x} at {now_low:#x}")
        user = packet["user"]
        self.check(f"conn {conn} tuser handle", user & ((1 << 48) - 1), fields.get("handle", 0))
        self.check(f"conn {conn} tuser length", user >> 48, payload)
        if len(packet["beats"]) != 1:
            self.bench.fail(f"conn {conn}: data packet of {len(packet['beats'])} beats")

    def place(self, conn, record):
        snd = self.ctx[conn]["snd"]
        # A send to an empty list always arms, because these tests keep the peer's bases level
        empty = not self.send_order[conn]
        self.send_order[conn].append(dict(record))
        if empty or not snd["retx_timer_armed"]:
            self.arms[conn] += 1
            snd["retx_timer_armed"] = 1

    def record_send(self, conn, record, t1):
        self.place(conn, record)
        self.sent_times[conn].append(self.bench.now)
        self.offer_times[conn].append(self.bench.header_offered)
        self.t1_times.setdefault(conn, []).append(t1)

    def on_data_packet(self, conn, packet, header):
        now_low = packet["time"] % T1_MOD
        choice = self.next_data(conn, now_low)
        if choice is None:
            self.bench.fail(f"conn {conn}: unexpected data packet ptype {header['ptype']} "
                            f"psn {header['psn']:#x}")
            return
        kind, idx = choice
        ctx = self.ctx[conn]
        snd = ctx["snd"]
        peer = ctx["ctl"]["peer_conn"]
        if kind == "retx":
            desc = self.desc[idx]
            st, dyn = desc["st"], desc["dyn"]
            carries = not dyn["resync"] and st["ptype"] in (PT_PUSH, PT_PULL_DATA)
            fields = {"psn": st["psn"], "rsn": st["rsn"], "itt_idx": st["itt_idx"],
                      "req_window": st["req_window"], "nack_kind": 0, "delay": 0}
            if dyn["resync"]:
                fields.update(ptype=PT_RESYNC, retry=0, attempt=0, length=0, handle=0,
                              code=desc["closed"])
            else:
                fields.update(ptype=st["ptype"], retry=dyn["retry"], attempt=dyn["attempt"],
                              length=st["length"], handle=st["handle"],
                              code=st["code"] if st["ptype"] == PT_PULL_DATA else 0)
            self.expect_header(conn, header, packet, fields, st["length"] if carries else 0)
            self.retx[conn].pop(0)
            dyn["on_retx"] = 0
            self.counts[CNT_RETRANSMIT] += 1
            if dyn["resync"]:
                self.counts[CNT_RESYNC_SENT] += 1
                if not dyn["resync_sent"]:
                    self.resyncs_first.append((conn, st["psn"], st["rsn"]))
                dyn["resync_sent"] = 1
            self.record_send(conn, {"st": st, "resync": dyn["resync"], "retry": dyn["retry"],
                                    "attempt": dyn["attempt"], "idx": idx}, header["t1"])
            return
        if kind == "pull_data":
            entry = self.ttt[idx]
            length = 0 if entry["dyn"]["code"] else entry["dyn"]["reply_length"]
            st = {"conn": conn, "ptype": PT_PULL_DATA, "psn": snd["next_psn"],
                  "rsn": entry["st"]["rsn"], "req_window": 0,
                  "handle": 0 if entry["dyn"]["code"] else entry["dyn"]["reply_handle"],
                  "length": length,
                  "itt_idx": entry["st"]["itt_idx"], "ttt_idx": idx, "code": entry["dyn"]["code"]}
            fields = {"ptype": PT_PULL_DATA, "retry": 0, "attempt": 0, "psn": st["psn"],
                      "rsn": st["rsn"], "itt_idx": st["itt_idx"], "length": length,
                      "handle": st["handle"], "req_window": 0, "code": st["code"]}
            self.expect_header(conn, header, packet, fields, length)
            snd["next_psn"] = (snd["next_psn"] + 1) % PSN_MOD
            self.pull_data_q[conn].pop(0)
            entry["dyn"]["state"] = TTT_PULL_SENT
            entry["sent_psn"] = st["psn"]
            self.record_send(conn, {"st": st, "resync": 0, "retry": 0, "attempt": 0},
                             header["t1"])
            return
        entry = self.itt[idx]
        est, edyn = entry["st"], entry["dyn"]
        if kind == "rnr":
            self.rnr_q[conn].pop(0)
            resync = edyn["state"] == ITT_RESYNC_WAIT
            attempt = edyn["attempt"] if resync else (edyn["attempt"] + 1) % 8
            st = {"conn": conn, "ptype": PT_PUSH, "psn": edyn["psn"], "rsn": est["rsn"],
                  "req_window": 0, "handle": est["handle"], "length": est["length"],
                  "itt_idx": idx, "ttt_idx": 0, "code": 0}
            fields = {"ptype": PT_RESYNC if resync else PT_PUSH, "retry": 0 if resync else 1,
                      "attempt": 0 if resync else attempt, "psn": st["psn"], "rsn": st["rsn"],
                      "itt_idx": idx, "length": 0 if resync else st["length"],
                      "handle": 0 if resync else st["handle"], "req_window": 0,
                      "code": PT_PUSH if resync else 0}
            self.expect_header(conn, header, packet, fields, 0 if resync else st["length"])
            edyn["state"] = ITT_COMPLETE if resync else ITT_SENT
            edyn["attempt"] = attempt
            entry["sent"] = True
            if resync:
                self.counts[CNT_RESYNC_SENT] += 1
                self.resyncs_first.append((conn, st["psn"], st["rsn"]))
            self.record_send(conn, {"st": st, "resync": int(resync), "retry": int(not resync),
                                    "attempt": attempt}, header["t1"])
            return
        pull = kind == "pull_req"
        psn = snd["next_req_psn"] if pull else snd["next_psn"]
        st = {"conn": conn, "ptype": PT_PULL_REQ if pull else PT_PUSH, "psn": psn,
              "rsn": est["rsn"], "req_window": int(pull), "handle": est["handle"],
              "length": est["length"], "itt_idx": idx, "ttt_idx": 0, "code": 0}
        fields = {"ptype": st["ptype"], "retry": 0, "attempt": 0, "psn": psn, "rsn": est["rsn"],
                  "itt_idx": idx, "length": est["length"], "handle": est["handle"],
                  "req_window": int(pull), "code": 0}
        self.expect_header(conn, header, packet, fields, 0 if pull else est["length"])
        if pull:
            snd["next_req_psn"] = (psn + 1) % PSN_MOD
            self.pull_q[conn].pop(0)
        else:
            snd["next_psn"] = (psn + 1) % PSN_MOD
            self.push_q[conn].pop(0)
        edyn["state"] = ITT_SENT
        edyn["psn"] = psn
        edyn["attempt"] = 0
        entry["sent"] = True
        self.record_send(conn, {"st": st, "resync": 0, "retry": 0, "attempt": 0}, header["t1"])

    def on_ack_packet(self, conn, packet):
        ctx = self.ctx[conn]
        rcv, rwin = ctx["rcv"], ctx["rwin"]
        kind = self.next_ack(conn)
        beats = packet["beats"]
        if kind is None:
            self.bench.fail(f"conn {conn}: unexpected ACK-class packet")
            return
        if packet["user"] != 0:
            self.bench.fail(f"conn {conn}: ACK-class tuser {packet['user']:#x}")
        if kind == "bitmap":
            header = HDR_ACK.unpack(beats[0])
            two = (rwin["rcv_bitmap"] | rwin["ack_bitmap"]) != 0
            fields = {"ptype": PT_EACK if two else PT_BACK, "retry_valid": rcv["retry_valid"],
                      "retry_attempt": rcv["retry_attempt"] if rcv["retry_valid"] else 0,
                      "src_conn": conn,
                      "rcv_base": rwin["rcv_base"], "ack_base": rwin["ack_base"],
                      "req_base": rwin["req_base"], "echo_t1": rcv["echo_t1"],
                      "retry_psn": rcv["retry_psn"] if rcv["retry_valid"] else 0,
                      "req_bitmap": rwin["req_bitmap"],
                      "reserved": 0}
            for name, want in fields.items():
                self.check(f"conn {conn} ACK {name}", header[name], want)
            held = (packet["time"] - rcv["echo_rx_time"] - header["residence"]) % T1_MOD
            if held > 20000:
                self.bench.fail(f"conn {conn}: residence {header['residence']} off by {held}")
            if len(beats) != (2 if two else 1):
                self.bench.fail(f"conn {conn}: ACK of {len(beats)} beats")
            elif two:
                self.check(f"conn {conn} EACK bitmaps", beats[1],
                           (rwin["rcv_bitmap"] << 128) | rwin["ack_bitmap"])
            rcv["ack_owed"] = 0
            rcv["unacked"] = 0
            rcv["ack_timer_armed"] = 0
            rcv["retry_valid"] = 0
            return
        header = HDR_DATA.unpack(beats[0])
        if len(beats) != 1:
            self.bench.fail(f"conn {conn}: NACK of {len(beats)} beats")
        fields = {"ptype": PT_NACK, "retry": 0, "length": 0, "handle": 0, "reserved": 0, "t1": 0,
                  "rsn": 0, "itt_idx": 0, "attempt": 0, "code": 0, "delay": 0}
        if kind == "oow":
            fields.update(nack_kind=NK_OUT_OF_WINDOW, psn=rcv["oow_psn"], req_window=rcv["oow_req"])
            rcv["oow_owed"] = 0
        elif kind == "order":
            fields.update(nack_kind=NK_ORDER_WAIT, psn=rcv["order_wait_psn"],
                          req_window=rcv["order_wait_req"], rsn=rcv["order_wait_rsn"],
                          itt_idx=rcv["order_wait_itt"], attempt=rcv["order_wait_attempt"],
                          code=rcv["order_wait_code"])
            rcv["order_wait_owed"] = 0
        elif kind == "none":
            fields.update(nack_kind=NK_NONE_PENDING, psn=rwin["ack_base"], req_window=0)
            rcv["none_pending_owed"] = 0
            rcv["head_nack_owed"] &= rcv["nack"]["valid"]
        elif kind == "head":
            entry = self.ttt[rcv["nack"]["head"]]
            kind_of = entry["dyn"]["nack_kind"]
            fields.update(nack_kind=kind_of, psn=entry["st"]["psn"], rsn=entry["st"]["rsn"],
                          itt_idx=entry["st"]["itt_idx"], attempt=entry["st"]["attempt"],
                          code=entry["dyn"]["code"] if kind_of == NK_CIE else 0,
                          delay=entry["dyn"]["delay"] if kind_of == NK_RNR else 0, req_window=0)
            rcv["head_nack_owed"] = 0
        elif kind == "cursor":
            cursor = rcv["nack_cursor"]
            entry = self.ttt[cursor]
            kind_of = entry["dyn"]["nack_kind"]
            fields.update(nack_kind=kind_of, psn=entry["st"]["psn"], rsn=entry["st"]["rsn"],
                          itt_idx=entry["st"]["itt_idx"], attempt=entry["st"]["attempt"],
                          code=entry["dyn"]["code"] if kind_of == NK_CIE else 0,
                          delay=entry["dyn"]["delay"] if kind_of == NK_RNR else 0, req_window=0)
            entry["dyn"]["nack_sent"] = 1
            if cursor == rcv["nack"]["tail"]:
                rcv["nack_cursor_valid"] = 0
            rcv["nack_cursor"] = entry["nack_next"]
        else:
            fields = {"ptype": PT_NACK_QUERY, "psn": ctx["peer"]["ack_base"], "nack_kind": 0,
                      "length": 0, "handle": 0, "t1": 0, "rsn": 0, "itt_idx": 0, "code": 0,
                      "req_window": 0}
            ctx["snd"]["query_pending"] = 0
        if kind != "query":
            self.counts[CNT_NACK_SENT] += 1
        for name, want in fields.items():
            self.check(f"conn {conn} {kind} NACK {name}", header[name], want)


class Bench:
    """Drives the scheduler against models of the context store, pools and sinks."""

    def __init__(self, dut, seed, desc_free=DESC_ENTRIES, reserve=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.time_base = (5 << 32) - 40_000
        self.now = self.time_base
        self.errors = []
        self.reserve = reserve
        self.tx_ready_rate = 0.7
        self.acq_ready_rate = 0.8
        self.arm_ready_rate = 0.7
        self.reset_state(desc_free)

    def reset_state(self, desc_free):
        self.ctx = {conn: CTX.blank() for conn in range(CONNS)}
        self.nack_ends = 0
        self.locked = set()
        self.acquires = deque()
        self.held = 0
        self.lock_slots = {}
        self.granted_slots = {}
        self.granting_slot = None
        self.modifications = deque()
        self.setups = deque()
        self.desc = Pool("desc", DESC, DESC_ENTRIES, 0.7)
        self.itt = Pool("itt", ITT, ITT_ENTRIES, 0.7)
        self.ttt = Pool("ttt", TTT, TTT_ENTRIES, 0.7)
        self.desc_free = deque(range(DESC_ENTRIES - desc_free, DESC_ENTRIES))
        self.desc_held = deque(range(DESC_ENTRIES - desc_free))
        self.next_itt = 1
        self.next_ttt = 1
        self.wakes = [deque() for _ in range(4)]
        self.results = deque()
        self.beats = []
        self.packets = []
        self.arms = []
        self.releases = 0
        self.cnt_totals = {}
        self.errq_entries = []
        self.model = Model(self)
        self.tx_init = False
        self.last_activity = 0
        self.acquire_cycles = []
        self.alloc_level = {}
        self.grant_cycle = {}
        self.on_grant = {}
        self.paced_late = []
        self.offered_at = None
        self.header_offered = None
        self.hold_cycles = []

    def fail(self, message):
        if len(self.errors) < 40:
            log(f"ERROR at cycle {self.cycle}: {message}")
        self.errors.append(message)

    # Setup helpers
    def new_itt(self, record):
        idx = self.next_itt
        self.next_itt += 1
        self.model.itt[idx] = copy.deepcopy(record)
        self.itt.put(idx, record)
        return idx

    def sent_push(self, conn, copy_record):
        """An ITT entry that waits for the acknowledgement of the given push copy."""
        record = ITT.blank()
        record["st"].update(conn=conn, rsn=copy_record["st"]["rsn"], op=OP_PUSH,
                            length=copy_record["st"]["length"],
                            handle=copy_record["st"]["handle"])
        record["dyn"].update(state=ITT_SENT, psn=copy_record["st"]["psn"],
                             attempt=copy_record["dyn"]["attempt"])
        return self.new_itt(record)

    def new_ttt(self, record):
        idx = self.next_ttt
        self.next_ttt += 1
        self.model.ttt[idx] = copy.deepcopy(record)
        self.ttt.put(idx, record)
        return idx

    def new_desc(self, record):
        idx = self.desc_held.popleft() if self.desc_held else self.desc_free.popleft()
        self.model.desc[idx] = copy.deepcopy(record)
        self.desc.put(idx, record)
        return idx

    def link(self, pool, model_table, indices, field):
        for here, after in zip(indices, indices[1:]):
            model_table[here][field] = after
            record = pool.get(here)
            record[field] = after
            pool.put(here, record)

    @staticmethod
    def as_list(indices):
        if not indices:
            return {"head": 0, "tail": 0, "valid": 0}
        return {"head": indices[0], "tail": indices[-1], "valid": 1}

    def add_conn(self, conn, ctx):
        self.ctx[conn] = copy.deepcopy(ctx)
        self.model.add_conn(conn, ctx)
        self.setups.append((conn, lambda target: None, ctx["ctl"]["gen"]))

    def active_ctx(self, conn, next_psn=None, next_req_psn=None):
        ctx = CTX.blank()
        ctx["ctl"].update(state=CONN_ACTIVE, peer_conn=0x4000 + conn, gen=1)
        ctx["cc"]["state"] = cc_state(128 * CWND_ONE)
        psn = self.rng.randrange(PSN_MOD) if next_psn is None else next_psn
        req = self.rng.randrange(PSN_MOD) if next_req_psn is None else next_req_psn
        ctx["snd"].update(next_psn=psn, next_req_psn=req)
        ctx["peer"].update(ack_base=psn, rcv_base=psn, req_base=req)
        return ctx

    def queue_itt(self, conn, ctx, op, count, rsn_start):
        indices = []
        for i in range(count):
            record = ITT.blank()
            record["st"].update(conn=conn, rsn=(rsn_start + i) % PSN_MOD, tag=i, op=op,
                                length=self.rng.randrange(1, 4096),
                                handle=self.rng.randrange(1 << 48))
            indices.append(self.new_itt(record))
        self.link(self.itt, self.model.itt, indices, "q_next")
        return indices

    def wake(self, conn, ack, source=None):
        if source is None:
            source = 3 if ack and self.rng.random() < 0.3 else self.rng.randrange(3)
        self.wakes[source].append((conn, ack))

    def modify(self, conn, change, wake_data=False, wake_ack=False):
        self.modifications.append((conn, change, wake_data, wake_ack))

    def set_up(self, conn, gen, count):
        """Set the connection up again with a new generation and count pushes, as the
        register unit does, and name it on the set-up port in the cycle of the change."""
        ctx = self.active_ctx(conn)
        ctx["ctl"]["gen"] = gen
        pushes = self.queue_itt(conn, ctx, OP_PUSH, count, self.rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = self.as_list(pushes)
        model = self.model

        def change(target):
            for name, segment in ctx.items():
                target[name] = copy.deepcopy(segment)
            for table in (model.send_order, model.retx, model.pull_q, model.rnr_q,
                          model.pull_data_q):
                table[conn] = []
            model.push_q[conn] = list(pushes)
        self.setups.append((conn, change, gen))

    def result(self, conn, gen, cwnd, pace, paced):
        self.results.append({"conn": conn, "gen": gen, "cwnd": cwnd, "pace": pace,
                             "paced": paced})

    # Clocking
    async def start(self, params=None):
        dut = self.dut
        Clock(dut.clk, CYCLE_NS, unit="ns").start()
        await self.apply_reset(params)

    async def apply_reset(self, params=None):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        record = PARAMS.blank()
        record.update(rto_min_ns=RTO_MIN_NS, desc_req_reserve=self.reserve)
        if params:
            record.update(params)
        dut.params.value = PARAMS.pack(record)
        for _ in range(3):
            await FallingEdge(dut.clk)
        widths = {"ctx": CTX, "desc": DESC, "itt": ITT, "ttt": TTT, "params": PARAMS,
                  "res": RUE_RES}
        for name, layout in widths.items():
            got = int(getattr(dut, f"width_{name}").value)
            assert got == layout.width, f"{name} layout is {layout.width} bits, design has {got}"
        dut.rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.init_done.value = 0
        dut.now.value = self.now
        dut.setup_valid.value = 0
        dut.setup_conn.value = 0
        dut.setup_gen.value = 0
        dut.wake_valid.value = 0
        dut.wake.value = 0
        dut.res_valid.value = 0
        dut.res.value = 0
        dut.acq_ready.value = 0
        dut.gnt_valid.value = 0
        dut.gnt_conn.value = 0
        dut.gnt_slot.value = 0
        dut.acq_slot.value = 0
        dut.gnt_ctx.value = 0
        dut.desc_alloc_valid.value = 0
        dut.desc_alloc_idx.value = 0
        dut.desc_level.value = 0
        dut.desc_req_ready.value = 0
        dut.desc_rsp_valid.value = 0
        dut.desc_rsp_rdata.value = 0
        dut.itt_req_ready.value = 0
        dut.itt_rsp_valid.value = 0
        dut.itt_rsp_rdata.value = 0
        dut.ttt_req_ready.value = 0
        dut.ttt_rsp_valid.value = 0
        dut.ttt_rsp_rdata.value = 0
        dut.arm_ready.value = 0
        dut.tx_tready.value = 0
        dut.nack_ends.value = 0

    async def wait_init(self):
        waited = 0
        while not self.tx_init:
            await self.step()
            waited += 1
            if waited > 5000:
                raise AssertionError("tx_init_done never rose")
        for _ in range(4):
            await self.step()
        log(f"init sweep done after {waited} cycles")

    def free_slot(self):
        """Lock slot that the next acquire takes: the lowest one without a lock or acquire."""
        return next((k for k in range(MAX_HELD) if k not in self.lock_slots), 0)

    def apply_modifications(self, granting):
        waiting = deque()
        while self.modifications:
            conn, change, wake_data, wake_ack = self.modifications.popleft()
            if conn in self.locked or conn == granting:
                waiting.append((conn, change, wake_data, wake_ack))
                continue
            change(self.ctx[conn])
            change(self.model.ctx[conn])
            if wake_data:
                self.wake(conn, 0, source=0)
            if wake_ack:
                self.wake(conn, 1, source=0)
        self.modifications = waiting

    def pool_inputs(self, pool, prefix):
        dut = self.dut
        valid = bool(pool.responses) and pool.responses[0][0] == self.cycle
        getattr(dut, f"{prefix}_rsp_valid").value = int(valid)
        if valid:
            getattr(dut, f"{prefix}_rsp_rdata").value = pool.responses.popleft()[1]
        getattr(dut, f"{prefix}_req_ready").value = int(self.rng.random() < pool.ready_rate)

    def pool_outputs(self, pool, prefix):
        dut = self.dut
        if not (int(getattr(dut, f"{prefix}_req_valid").value) and
                int(getattr(dut, f"{prefix}_req_ready").value)):
            return
        idx = int(getattr(dut, f"{prefix}_req_idx").value)
        if int(getattr(dut, f"{prefix}_req_write").value):
            pool.write(idx, int(getattr(dut, f"{prefix}_req_mask").value),
                       int(getattr(dut, f"{prefix}_req_wdata").value))
        else:
            pool.responses.append((self.cycle + 2, pool.read(idx)))
        self.last_activity = self.cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.now = self.time_base + (5 * self.cycle) // 2
        dut.now.value = self.now
        dut.init_done.value = int(self.tx_init)

        # Context store: grant the oldest acquire whose lock is free, passing older acquires
        # of other connections, in request order per connection
        granting = None
        self.granting_slot = None
        seen = set()
        for conn, ready_at, slot in self.acquires:
            if conn not in seen and self.cycle >= ready_at and conn not in self.locked:
                granting, self.granting_slot = conn, slot
                break
            seen.add(conn)
        self.apply_modifications(granting)
        setup = None
        if (self.tx_init and self.setups and self.setups[0][0] not in self.locked and
                self.setups[0][0] != granting):
            setup = self.setups.popleft()
            setup[1](self.ctx[setup[0]])
            setup[1](self.model.ctx[setup[0]])
            self.last_activity = self.cycle
        dut.setup_valid.value = int(setup is not None)
        dut.setup_conn.value = setup[0] if setup else 0
        dut.setup_gen.value = setup[2] if setup else 0
        dut.acq_ready.value = int(self.tx_init and self.held < MAX_HELD and
                                  self.rng.random() < self.acq_ready_rate)
        dut.acq_slot.value = self.free_slot()
        dut.gnt_valid.value = int(granting is not None)
        if granting is not None:
            dut.gnt_conn.value = granting
            dut.gnt_slot.value = self.granting_slot
            dut.gnt_ctx.value = CTX.pack(self.ctx[granting])

        # Pools
        self.pool_inputs(self.desc, "desc")
        self.pool_inputs(self.itt, "itt")
        self.pool_inputs(self.ttt, "ttt")
        dut.desc_alloc_valid.value = int(bool(self.desc_free))
        dut.desc_alloc_idx.value = self.desc_free[0] if self.desc_free else 0
        dut.desc_level.value = len(self.desc_free)

        # Wakes and rate results
        valid = 0
        packed = 0
        for source in range(4):
            if self.wakes[source]:
                conn, ack = self.wakes[source][0]
                valid |= 1 << source
                packed |= ((conn << 1) | ack) << (12 * source)
        dut.wake_valid.value = valid
        dut.wake.value = packed
        due = [r for r in self.results if r.get("at", 0) <= self.cycle] if self.tx_init else []
        if due:
            self.results.remove(due[0])
            record = RUE_RES.blank()
            record.update(due[0])
            dut.res_valid.value = 1
            dut.res.value = RUE_RES.pack(record)
        else:
            dut.res_valid.value = 0

        dut.tx_tready.value = int(self.rng.random() < self.tx_ready_rate)
        dut.arm_ready.value = int(self.rng.random() < self.arm_ready_rate)
        dut.nack_ends.value = self.nack_ends

        await ReadOnly()
        self.observe()

    def observe(self):
        dut = self.dut
        if int(dut.tx_init_done.value):
            self.tx_init = True
        if not int(dut.rst_n.value):
            return

        if int(dut.acq_valid.value) and int(dut.acq_ready.value):
            conn = int(dut.acq_conn.value)
            slot = self.free_slot()
            self.acquires.append((conn, self.cycle + self.rng.randint(2, 5), slot))
            self.lock_slots[slot] = conn
            self.held += 1
            self.acquire_cycles.append(self.cycle)
            self.last_activity = self.cycle
        if int(dut.gnt_valid.value):
            entry = next(a for a in self.acquires if a[2] == self.granting_slot)
            self.acquires.remove(entry)
            conn = entry[0]
            self.locked.add(conn)
            self.granted_slots[conn] = entry[2]
            self.grant_cycle[conn] = self.cycle
            hook = self.on_grant.pop(conn, None)
            if hook:
                hook()
        if int(dut.rel_valid.value):
            conn = int(dut.rel_conn.value)
            if conn not in self.locked:
                self.fail(f"release of unlocked connection {conn}")
            self.locked.discard(conn)
            self.lock_slots.pop(self.granted_slots.pop(conn, None), None)
            self.hold_cycles.append(self.cycle - self.grant_cycle.get(conn, self.cycle))
            self.held -= 1
            self.releases += 1
            mask = int(dut.rel_mask.value)
            released = CTX.unpack(int(dut.rel_ctx.value))
            for bit, name in enumerate(L.SEGMENTS):
                if mask >> bit & 1:
                    self.ctx[conn][name] = released[name]
            self.last_activity = self.cycle

        self.pool_outputs(self.desc, "desc")
        self.pool_outputs(self.itt, "itt")
        self.pool_outputs(self.ttt, "ttt")
        if int(dut.desc_alloc_ready.value):
            if not self.desc_free:
                self.fail("descriptor allocated from an empty pool")
            else:
                self.alloc_level[self.desc_free[0]] = len(self.desc_free)
                self.desc_free.popleft()

        ready = int(dut.wake_ready.value)
        for source in range(4):
            if self.wakes[source] and ready >> source & 1:
                self.wakes[source].popleft()

        if int(dut.arm_valid.value) and int(dut.arm_ready.value):
            self.arms.append((self.cycle, ARM.unpack(int(dut.arm.value))))

        cnt = int(dut.cnt.value)
        for bit in range(16):
            if cnt >> bit & 1:
                self.cnt_totals[bit] = self.cnt_totals.get(bit, 0) + 1
        if int(dut.errq_valid.value):
            self.errq_entries.append(ERRQ.unpack(int(dut.errq.value)))

        # Pacing times of headers leaving the release buffer, for the lateness figure
        out = dut.u_dut.u_out
        if int(out.release_pop.value) and int(out.out_ready.value):
            due = int(out.release_head.value) >> (PACE_W + CONN_W) & (T1_MOD - 1)
            self.paced_late.append((due, self.now))

        # Time each beat was first offered, the reference of the pacing gaps
        if int(dut.tx_tvalid.value) and self.offered_at is None:
            self.offered_at = self.now
        if int(dut.tx_tvalid.value) and int(dut.tx_tready.value):
            if not self.beats:
                self.header_offered = self.offered_at
            self.offered_at = None
            self.beats.append(int(dut.tx_tdata.value))
            self.last_activity = self.cycle
            if int(dut.tx_tlast.value):
                packet = {"beats": self.beats, "user": int(dut.tx_tuser.value),
                          "time": self.now, "cycle": self.cycle,
                          "offered": self.header_offered}
                self.beats = []
                self.packets.append(packet)
                self.model.on_packet(packet)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def settle(self, quiet=600, limit=200_000):
        """Run until nothing has moved for `quiet` cycles."""
        start = self.cycle
        self.last_activity = self.cycle
        while True:
            await self.step()
            busy = (self.modifications or self.setups or self.acquires or self.locked or
                    any(self.wakes) or self.results)
            if busy:
                self.last_activity = self.cycle
            if self.cycle - self.last_activity >= quiet:
                return
            if self.cycle - start > limit:
                raise AssertionError("scheduler never went quiet")

    # Final checks
    def walk(self, pool, head, valid, field, limit=5000):
        chain = []
        idx = head
        while valid and len(chain) < limit:
            chain.append(idx)
            record = pool.get(idx)
            if idx == self.walk_tail:
                break
            idx = record[field]
        return chain

    def check_list(self, conn, what, got, want):
        expected = self.as_list(want)
        if got["valid"] != expected["valid"] or (
                expected["valid"] and (got["head"], got["tail"]) != (expected["head"],
                                                                       expected["tail"])):
            self.fail(f"conn {conn} {what}: got {got} expected {expected}")

    def check_final(self, blocked=None):
        model = self.model
        for conn in model.ctx:
            model.keep_back(conn)
            want = model.ctx[conn]
            got = self.ctx[conn]
            snd, want_snd = got["snd"], want["snd"]
            for name in ("next_psn", "next_req_psn", "retx_timer_armed", "query_pending"):
                if snd[name] != want_snd[name]:
                    self.fail(f"conn {conn} snd.{name} {snd[name]:#x} expected {want_snd[name]:#x}")
            if blocked is not None and conn in blocked and snd["tx_blocked"] != blocked[conn]:
                self.fail(f"conn {conn} tx_blocked {snd['tx_blocked']} expected {blocked[conn]}")
            self.check_list(conn, "retx", snd["retx"], model.retx[conn])
            for name, table in (("push_q", model.push_q), ("pull_q", model.pull_q),
                                ("rnr_q", model.rnr_q), ("pull_data_q", model.pull_data_q)):
                self.check_list(conn, name, got["txn"][name], table[conn])
            for name in ("unacked", "ack_owed", "oow_owed", "order_wait_owed",
                         "none_pending_owed", "nack_cursor_valid", "head_nack_owed",
                         "retry_valid"):
                if got["rcv"][name] != want["rcv"][name]:
                    self.fail(f"conn {conn} rcv.{name} {got['rcv'][name]} expected "
                              f"{want['rcv'][name]}")
            if want["rcv"]["nack_cursor_valid"] and \
                    got["rcv"]["nack_cursor"] != want["rcv"]["nack_cursor"]:
                self.fail(f"conn {conn} nack_cursor")

            # Send order through the descriptor links
            order = snd["send_order"]
            self.walk_tail = order["tail"]
            chain = self.walk(self.desc, order["head"], order["valid"], "next")
            expected = model.send_order[conn]
            if len(chain) != len(expected):
                self.fail(f"conn {conn} send order has {len(chain)} descriptors, "
                          f"expected {len(expected)}")
            for position, (idx, record) in enumerate(zip(chain, expected)):
                desc = self.desc.get(idx)
                if "idx" in record and record["idx"] != idx:
                    self.fail(f"conn {conn} send order {position}: moved descriptor {idx}, "
                              f"expected {record['idx']}")
                for name, value in record["st"].items():
                    if desc["st"][name] != value:
                        self.fail(f"conn {conn} send order {position} st.{name} "
                                  f"{desc['st'][name]:#x} expected {value:#x}")
                for name in ("resync", "retry", "attempt", "retx_count"):
                    if name in record and desc["dyn"][name] != record[name]:
                        self.fail(f"conn {conn} send order {position} dyn.{name} "
                                  f"{desc['dyn'][name]} expected {record[name]}")
                if desc["dyn"]["on_retx"]:
                    self.fail(f"conn {conn} send order {position} still on_retx")
                if "idx" not in record and record["st"]["ptype"] == PT_PULL_REQ and \
                        self.alloc_level.get(idx, 0) <= self.reserve:
                    self.fail(f"conn {conn} pull request took descriptor {idx} at level "
                              f"{self.alloc_level.get(idx)}")

            # Arms
            arms = [a for _, a in self.arms if a["id"] >> 2 == conn]
            retx_arms = [a for a in arms if a["id"] & 3 == TK_RETX]
            if len(retx_arms) != model.arms[conn]:
                self.fail(f"conn {conn}: {len(retx_arms)} arms, expected {model.arms[conn]}")
            for arm in arms:
                if arm["id"] & 3 not in (TK_RETX, TK_RNR) or arm["cancel"]:
                    self.fail(f"conn {conn}: arm {arm}")
                elif arm["id"] & 3 == TK_RNR and \
                        arm["deadline"] % T1_MOD not in model.rnr_dues.get(conn, set()):
                    self.fail(f"conn {conn}: RNR arm {arm} for no waiting retry")

        # Transaction entries
        for idx, want in model.itt.items():
            got = self.itt.get(idx)
            for name in ("state", "psn", "attempt"):
                if got["dyn"][name] != want["dyn"][name]:
                    self.fail(f"ITT {idx} dyn.{name} {got['dyn'][name]:#x} expected "
                              f"{want['dyn'][name]:#x}")
            if want.get("sent"):
                desc = self.desc.get(got["dyn"]["desc_idx"])
                if desc["st"]["psn"] != got["dyn"]["psn"] or desc["st"]["itt_idx"] != idx:
                    self.fail(f"ITT {idx} desc_idx {got['dyn']['desc_idx']} names another packet")
        for idx, want in model.ttt.items():
            got = self.ttt.get(idx)
            for name in ("state", "nack_sent"):
                if got["dyn"][name] != want["dyn"][name]:
                    self.fail(f"TTT {idx} dyn.{name} {got['dyn'][name]} expected "
                              f"{want['dyn'][name]}")
            if want["dyn"]["state"] == TTT_PULL_SENT:
                desc = self.desc.get(got["dyn"]["desc_idx"])
                if desc["st"]["ttt_idx"] != idx or desc["st"]["psn"] != want["sent_psn"]:
                    self.fail(f"TTT {idx} desc_idx names another packet")

        # Counters
        for bit, want in model.counts.items():
            if self.cnt_totals.get(bit, 0) != want:
                self.fail(f"counter {bit}: {self.cnt_totals.get(bit, 0)} pulses, expected {want}")
        if self.beats:
            self.fail("packet left open on the stream")

        # One RESYNC_SENT entry for each resync sent for the first time
        got = sorted((e["conn"], e["psn"], e["rsn"]) for e in self.errq_entries
                     if e["code"] == EQ_RESYNC_SENT)
        if len(got) != len(self.errq_entries):
            self.fail(f"error-queue entries of another code: {self.errq_entries}")
        if got != sorted(model.resyncs_first):
            self.fail(f"RESYNC_SENT entries {got}, expected {sorted(model.resyncs_first)}")

    def finish(self, name):
        log(f"{name}: {len(self.packets)} packets, {self.releases} releases, "
            f"{len(self.arms)} arms, {self.cycle} cycles, {len(self.errors)} errors")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


# Scenarios
@cocotb.test()
async def push_window(dut):
    """Pushes fill the data window, stop with tx_blocked and resume after an ACK."""
    bench = Bench(dut, seed=101)
    await bench.start()
    await bench.wait_init()
    conns = list(range(0, CONNS, 2))[:24]
    for n, conn in enumerate(conns):
        psn = (PSN_MOD - 60 + n) % PSN_MOD if n % 3 == 0 else None
        ctx = bench.active_ctx(conn, next_psn=psn)
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 150, bench.rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
    for conn in conns:
        bench.wake(conn, 0)
    for _ in range(40):
        bench.wake(bench.rng.randrange(CONNS), bench.rng.randrange(2))
    log("pushes queued on 24 connections, waiting for the window to fill")
    await bench.settle()
    for conn in conns:
        if bench.model.data_packets[conn] != 128:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} before the window closed")
        if not bench.ctx[conn]["snd"]["tx_blocked"]:
            bench.fail(f"conn {conn} not marked tx_blocked")
    log(f"window full on every connection after {bench.cycle} cycles, acknowledging 64")

    def open_window(ctx):
        ctx["peer"]["ack_base"] = (ctx["peer"]["ack_base"] + 64) % PSN_MOD
        ctx["peer"]["rcv_base"] = (ctx["peer"]["rcv_base"] + 64) % PSN_MOD
        ctx["snd"]["tx_blocked"] = 0

    for conn in conns:
        bench.modify(conn, open_window, wake_data=True)
    await bench.settle()
    for conn in conns:
        if bench.model.data_packets[conn] != 150:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} of 150")
    bench.check_final(blocked={conn: 0 for conn in conns})
    bench.finish("push_window")


@cocotb.test()
async def ack_class(dut):
    """Owed NACKs, the NACK list, ACKs and queries go out in order next to data."""
    bench = Bench(dut, seed=202)
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    conns = list(range(1, CONNS, 3))[:18]
    for conn in conns:
        ctx = bench.active_ctx(conn)
        rcv, rwin = ctx["rcv"], ctx["rwin"]
        rwin.update(rcv_base=rng.randrange(PSN_MOD), ack_base=rng.randrange(PSN_MOD),
                    req_base=rng.randrange(PSN_MOD), req_bitmap=rng.randrange(1 << 32))
        if rng.random() < 0.5:
            rwin["rcv_bitmap"] = rng.randrange(1 << 128) & ~1
            rwin["ack_bitmap"] = rng.randrange(1 << 128) & ~1
        rcv.update(oow_owed=int(rng.random() < 0.5), oow_psn=rng.randrange(PSN_MOD),
                   oow_req=rng.randrange(2), order_wait_owed=int(rng.random() < 0.5),
                   order_wait_psn=rng.randrange(PSN_MOD), order_wait_req=rng.randrange(2),
                   order_wait_rsn=rng.randrange(PSN_MOD), order_wait_itt=rng.randrange(1 << 13),
                   order_wait_attempt=rng.randrange(8), order_wait_code=rng.randrange(256),
                   none_pending_owed=int(rng.random() < 0.4),
                   ack_owed=int(rng.random() < 0.6), unacked=rng.randrange(4),
                   echo_t1=rng.randrange(T1_MOD),
                   echo_rx_time=(bench.now - rng.randrange(1, 5000)) % T1_MOD,
                   retry_valid=rng.randrange(2), retry_psn=rng.randrange(PSN_MOD),
                   retry_attempt=rng.randrange(8))
        nacks = []
        for _ in range(rng.randrange(4)):
            record = TTT.blank()
            record["st"].update(conn=conn, op=rng.randrange(2), rsn=rng.randrange(PSN_MOD),
                                psn=rng.randrange(PSN_MOD), itt_idx=rng.randrange(1 << 13),
                                attempt=rng.randrange(8))
            record["dyn"].update(state=TTT_NACKED, nack_kind=rng.choice([NK_RNR, NK_CIE]),
                                 code=rng.randrange(256), delay=rng.randrange(1 << 16))
            nacks.append(bench.new_ttt(record))
        bench.link(bench.ttt, bench.model.ttt, nacks, "nack_next")
        rcv["nack"] = bench.as_list(nacks)
        if nacks:
            start = rng.randrange(len(nacks))
            rcv.update(nack_cursor=nacks[start], nack_cursor_valid=1)
        rcv["head_nack_owed"] = int(rng.random() < 0.4)
        ctx["snd"]["query_pending"] = int(rng.random() < 0.5)
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 12, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
    for conn in conns:
        bench.wake(conn, 1)
        bench.wake(conn, 0)
        if rng.random() < 0.5:
            bench.wake(conn, 1)
    log("ACK-class work and pushes queued on 18 connections")
    await bench.settle()

    # Owe more after the first round, while pushes may still run
    def owe_again(ctx):
        ctx["rcv"]["ack_owed"] = 1
        ctx["snd"]["query_pending"] = 1

    for conn in conns[::2]:
        bench.modify(conn, owe_again, wake_ack=True)
    await bench.settle()
    for conn in conns:
        if bench.model.next_ack(conn) is not None:
            bench.fail(f"conn {conn} still owes {bench.model.next_ack(conn)}")
        if bench.model.data_packets[conn] != 12:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} of 12 pushes")
    bench.check_final()
    bench.finish("ack_class")


@cocotb.test()
async def mixed_paths(dut):
    """Retransmissions, pull data, RNR retries, resyncs, pull requests and pushes in order."""
    bench = Bench(dut, seed=303)
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    conns = list(range(2, CONNS, 5))[:10]
    late = {}
    for conn in conns:
        ctx = bench.active_ctx(conn)
        snd = ctx["snd"]

        # Sent packets, some of them on the retransmit list
        def descriptor(retx):
            record = DESC.blank()
            record["st"].update(conn=conn, ptype=rng.choice([PT_PUSH, PT_PULL_REQ, PT_PULL_DATA]),
                                psn=rng.randrange(PSN_MOD), rsn=rng.randrange(PSN_MOD),
                                handle=rng.randrange(1 << 48), length=rng.randrange(1, 4096),
                                itt_idx=rng.randrange(1 << 13), code=rng.randrange(2))
            record["st"]["req_window"] = int(record["st"]["ptype"] == PT_PULL_REQ)
            record["dyn"].update(send_t1=rng.randrange(T1_MOD), retx_count=rng.randrange(4),
                                 attempt=rng.randrange(8), retry=rng.randrange(2),
                                 resync=int(rng.random() < 0.3), on_retx=int(retx))
            closed = record["st"]["ptype"]
            if closed == PT_PUSH and rng.random() < 0.75:
                record["st"]["itt_idx"] = bench.sent_push(conn, record)
            if record["dyn"]["resync"] and rng.random() < 0.6:
                # Resync as loss recovery writes it
                record["st"]["ptype"] = PT_RESYNC
                record["dyn"]["retry"] = int(closed == PT_PULL_DATA)
            idx = bench.new_desc(record)
            bench.model.desc[idx]["closed"] = closed
            return idx

        order = [descriptor(False) for _ in range(rng.randrange(3))]
        retx = [descriptor(True) for _ in range(rng.randrange(1, 4))]
        bench.link(bench.desc, bench.model.desc, order, "next")
        bench.link(bench.desc, bench.model.desc, retx, "next")
        snd["send_order"] = bench.as_list(order)
        snd["retx"] = bench.as_list(retx)
        snd["retx_timer_armed"] = int(bool(order))
        bench.model.send_order[conn] = []
        for idx in order:
            record = bench.model.desc[idx]
            bench.model.send_order.setdefault(conn, []).append(
                {"st": record["st"], "resync": record["dyn"]["resync"],
                 "retry": record["dyn"]["retry"], "attempt": record["dyn"]["attempt"], "idx": idx})

        # Pull data waiting at the target, one of them a CIE
        pulls_in = []
        for i in range(2):
            record = TTT.blank()
            record["st"].update(conn=conn, op=OP_PULL, rsn=rng.randrange(PSN_MOD),
                                psn=rng.randrange(PSN_MOD), itt_idx=rng.randrange(1 << 13))
            record["dyn"].update(state=TTT_PULL_QUEUED, reply_handle=rng.randrange(1 << 48),
                                 reply_length=rng.randrange(1, 4096), code=7 if i else 0)
            pulls_in.append(bench.new_ttt(record))
        bench.link(bench.ttt, bench.model.ttt, pulls_in, "work_next")
        ctx["txn"]["pull_data_q"] = bench.as_list(pulls_in)

        # RNR queue: due retry, finished entry, due resync, and one due later
        rnr = []
        for state, due_ns in ((ITT_RNR_WAIT, -1000), (ITT_COMPLETE, -1000),
                              (ITT_RESYNC_WAIT, 50_000), (ITT_RNR_WAIT, 12_000)):
            record = ITT.blank()
            record["st"].update(conn=conn, rsn=rng.randrange(PSN_MOD), op=OP_PUSH,
                                length=rng.randrange(1, 4096), handle=rng.randrange(1 << 48))
            record["dyn"].update(state=state, psn=rng.randrange(PSN_MOD),
                                 attempt=rng.randrange(7), due=(bench.now + due_ns) % T1_MOD)
            rnr.append(bench.new_itt(record))
        bench.link(bench.itt, bench.model.itt, rnr, "q_next")
        ctx["txn"]["rnr_q"] = bench.as_list(rnr)
        late[conn] = bench.now + 12_000

        pulls = bench.queue_itt(conn, ctx, OP_PULL, 3, rng.randrange(PSN_MOD))
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 3, rng.randrange(PSN_MOD))
        ctx["txn"]["pull_q"] = bench.as_list(pulls)
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        model = bench.model
        model.retx[conn] = list(retx)
        model.pull_data_q[conn] = list(pulls_in)
        model.rnr_q[conn] = list(rnr)
        model.rnr_dues[conn] = {model.itt[i]["dyn"]["due"] for i in rnr
                                if model.itt[i]["dyn"]["state"] == ITT_RNR_WAIT}
        model.pull_q[conn] = list(pulls)
        model.push_q[conn] = list(pushes)
    for conn in conns:
        bench.wake(conn, 0)
    log("mixed work queued on 10 connections")
    await bench.settle()
    for conn in conns:
        if bench.model.rnr_q[conn] != bench.model.rnr_q[conn][:1] or not bench.model.rnr_q[conn]:
            bench.fail(f"conn {conn}: RNR queue {bench.model.rnr_q[conn]} before the late entry")
    while bench.now < max(late.values()) + 200:
        await bench.step()
    # The scheduler arms the RNR timer for a retry that is not yet due
    for conn in conns:
        rnr_arms = [a for _, a in bench.arms if a["id"] == (conn << 2 | TK_RNR)]
        if not rnr_arms or rnr_arms[-1]["deadline"] % T1_MOD != late[conn] % T1_MOD:
            bench.fail(f"conn {conn}: RNR arms {rnr_arms}, expected one for {late[conn]}")
    log("late RNR entries due, waking as the RNR timer would")
    for conn in conns:
        bench.wake(conn, 0, source=1)
    await bench.settle()
    for conn in conns:
        if bench.model.rnr_q[conn] or bench.model.push_q[conn] or bench.model.pull_q[conn]:
            bench.fail(f"conn {conn}: work left")
    bench.check_final()
    bench.finish("mixed_paths")


@cocotb.test()
async def answered_copies(dut):
    """Push copies whose push waits anywhere on the RNR queue, or whose ITT entry has been
    freed, go back to the send order unsent, and a probe of such a copy sends nothing. Every
    other copy is resent."""
    bench = Bench(dut, seed=313)
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    model = bench.model
    retx_conns = list(range(3, CONNS, 7))[:6]
    probe_conns = list(range(5, CONNS, 9))[:4]

    def entry(conn, state, due_ns):
        record = ITT.blank()
        record["st"].update(conn=conn, rsn=rng.randrange(PSN_MOD), op=OP_PUSH,
                            length=rng.randrange(1, 4096), handle=rng.randrange(1 << 48))
        record["dyn"].update(state=state, psn=rng.randrange(PSN_MOD),
                             attempt=rng.randrange(7), due=(bench.now + due_ns) % T1_MOD)
        return bench.new_itt(record)

    def copy_of(conn, ptype, itt_idx, retx, resync=0):
        """A copy of the push or pull of an ITT entry, or with None, of a push whose entry
        waits for this copy."""
        record = DESC.blank()
        record["st"].update(conn=conn, ptype=ptype, psn=rng.randrange(PSN_MOD),
                            rsn=rng.randrange(PSN_MOD), handle=rng.randrange(1 << 48),
                            length=rng.randrange(1, 4096), req_window=int(ptype == PT_PULL_REQ))
        record["dyn"].update(send_t1=(bench.now - 4000) % T1_MOD, retx_count=1,
                             attempt=rng.randrange(8), retry=rng.randrange(2), resync=resync,
                             on_retx=int(retx))
        if itt_idx is None:
            itt_idx = bench.sent_push(conn, record)
        else:
            entry = model.itt[itt_idx]
            record["st"].update(rsn=entry["st"]["rsn"], psn=entry["dyn"]["psn"])
            record["dyn"]["attempt"] = entry["dyn"]["attempt"]
        record["st"]["itt_idx"] = itt_idx
        idx = bench.new_desc(record)
        model.desc[idx]["closed"] = ptype
        return idx

    def queue(conn, ctx, order, retx, rnr):
        bench.link(bench.desc, model.desc, order, "next")
        bench.link(bench.desc, model.desc, retx, "next")
        bench.link(bench.itt, model.itt, rnr, "q_next")
        ctx["snd"]["send_order"] = bench.as_list(order)
        ctx["snd"]["retx"] = bench.as_list(retx)
        ctx["snd"]["retx_timer_armed"] = int(bool(order))
        ctx["txn"]["rnr_q"] = bench.as_list(rnr)
        bench.add_conn(conn, ctx)
        model.retx[conn] = list(retx)
        model.rnr_q[conn] = list(rnr)
        model.rnr_dues[conn] = {model.itt[i]["dyn"]["due"] for i in rnr
                                if model.itt[i]["dyn"]["state"] == ITT_RNR_WAIT}
        model.send_order[conn] = [
            {"st": model.desc[i]["st"], "resync": model.desc[i]["dyn"]["resync"],
             "retry": model.desc[i]["dyn"]["retry"], "attempt": model.desc[i]["dyn"]["attempt"],
             "idx": i} for i in order]

    # Retransmit lists with copies of ended, RNR-waiting and other pushes
    kept = {}
    resent = {}
    waiting = {}
    for n, conn in enumerate(retx_conns):
        ctx = bench.active_ctx(conn)
        rnr = [entry(conn, ITT_RESYNC_WAIT, -1000)]
        if n % 2:
            rnr.append(entry(conn, ITT_RNR_WAIT, 3000))
        rnr.append(entry(conn, ITT_RNR_WAIT, 60_000))
        head, middle, tail = rnr[0], rnr[len(rnr) // 2], rnr[-1]
        freed = bench.new_itt(ITT.blank())
        order = [copy_of(conn, PT_PUSH, None, False) for _ in range(n % 3)]
        retx = [copy_of(conn, PT_PUSH, head, True), copy_of(conn, PT_PUSH, None, True),
                copy_of(conn, PT_PUSH, tail, True), copy_of(conn, PT_PUSH, head, True, resync=1),
                copy_of(conn, PT_PULL_REQ, tail, True), copy_of(conn, PT_PULL_DATA, head, True),
                copy_of(conn, PT_PUSH, middle, True), copy_of(conn, PT_PUSH, freed, True),
                copy_of(conn, PT_PUSH, None, True)]
        rng.shuffle(retx)
        queue(conn, ctx, order, retx, rnr)
        kept[conn] = sum(model.answered(conn, idx) for idx in retx)
        resent[conn] = len(retx) - kept[conn]
        waiting[conn] = rnr[1:]

    # Probes of a send-order tail whose push waits for its resync
    for conn in probe_conns:
        ctx = bench.active_ctx(conn)
        rnr = [entry(conn, ITT_RESYNC_WAIT, -1000)]
        order = [copy_of(conn, PT_PUSH, None, False) for _ in range(rng.randrange(3))]
        order.append(copy_of(conn, PT_PUSH, rnr[0], False))
        ctx["snd"]["probe_pending"] = 1
        queue(conn, ctx, order, [], rnr)

    for conn in retx_conns + probe_conns:
        bench.wake(conn, 0)
    log(f"answered copies queued on {len(retx_conns)} connections, probes on "
        f"{len(probe_conns)}")
    await bench.settle()
    for conn in retx_conns:
        sent = model.data_packets[conn]
        log(f"conn {conn}: {sent} packets, {kept[conn]} copies kept back")
        if sent != resent[conn] + 1 or model.rnr_q[conn] != waiting[conn]:
            bench.fail(f"conn {conn}: {sent} packets and RNR queue {model.rnr_q[conn]}, expected "
                       f"{resent[conn]} resends and the resync of the queue head")
    for conn in probe_conns:
        if model.data_packets[conn] != 1 or bench.ctx[conn]["snd"]["probe_pending"]:
            bench.fail(f"conn {conn}: {model.data_packets[conn]} packets, probe_pending "
                       f"{bench.ctx[conn]['snd']['probe_pending']}, expected the resync alone")
    bench.check_final()
    bench.finish("answered_copies")


@cocotb.test()
async def ending_nacks(dut):
    """A copy named by an ending NACK in the receive table goes back to the send order unsent,
    with the resend that found it lost taken off its count, and a probe of one sends nothing. A
    copy of an earlier push of the named ITT entry (another RSN) is kept back too, because the
    entry no longer waits for it, while a copy of the push that reused an entry the table names
    with an earlier RSN is resent. A copy that the retry receipt in the context answers is kept
    back the same way. While ended_hold is set, no copy is resent or probed, but the resync and
    new pushes still leave."""
    bench = Bench(dut, seed=317)
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    model = bench.model
    table_conns = [4, 15]
    reused_conns = [11]
    receipt_conns = [9, 27]
    probe_conns = [6]
    hold_conns = [2, 33, 50]

    def entry(conn, state, psn=None, attempt=0):
        record = ITT.blank()
        record["st"].update(conn=conn, rsn=rng.randrange(PSN_MOD), op=OP_PUSH,
                            length=rng.randrange(1, 4096), handle=rng.randrange(1 << 48))
        record["dyn"].update(state=state, psn=rng.randrange(PSN_MOD) if psn is None else psn,
                             attempt=attempt, due=(bench.now - 1000) % T1_MOD)
        return bench.new_itt(record)

    def copy_of(conn, itt_idx, retx, rsn=None, psn=None, attempt=0):
        record = DESC.blank()
        if rsn is None:
            rsn = model.itt[itt_idx]["st"]["rsn"]
        if psn is None:
            psn = model.itt[itt_idx]["dyn"]["psn"]
        record["st"].update(conn=conn, ptype=PT_PUSH, psn=psn, rsn=rsn,
                            handle=rng.randrange(1 << 48), length=rng.randrange(1, 4096),
                            itt_idx=itt_idx)
        record["dyn"].update(send_t1=(bench.now - 4000) % T1_MOD, retx_count=1 + int(retx),
                             on_retx=int(retx), attempt=attempt, retry=int(attempt > 0))
        idx = bench.new_desc(record)
        model.desc[idx]["closed"] = PT_PUSH
        return idx

    def queue(conn, ctx, order, retx, rnr, pushes=()):
        bench.link(bench.desc, model.desc, order, "next")
        bench.link(bench.desc, model.desc, retx, "next")
        bench.link(bench.itt, model.itt, rnr, "q_next")
        ctx["snd"]["send_order"] = bench.as_list(order)
        ctx["snd"]["retx"] = bench.as_list(retx)
        ctx["snd"]["retx_timer_armed"] = int(bool(order))
        ctx["txn"]["rnr_q"] = bench.as_list(rnr)
        ctx["txn"]["push_q"] = bench.as_list(list(pushes))
        bench.add_conn(conn, ctx)
        model.retx[conn] = list(retx)
        model.rnr_q[conn] = list(rnr)
        model.rnr_dues[conn] = set()
        model.push_q[conn] = list(pushes)
        model.send_order[conn] = [
            {"st": model.desc[i]["st"], "resync": 0, "retry": 0, "attempt": 0, "idx": i}
            for i in order]

    # Retransmit lists with two copies of a push named in the table, one of another push and
    # one of an earlier push of the named entry
    ending = []
    for conn in table_conns:
        ctx = bench.active_ctx(conn)
        named = entry(conn, ITT_SENT)
        other = entry(conn, ITT_SENT)
        earlier = (model.itt[named]["st"]["rsn"] - 1) % PSN_MOD
        retx = [copy_of(conn, named, True), copy_of(conn, other, True),
                copy_of(conn, named, True), copy_of(conn, named, True, rsn=earlier)]
        rng.shuffle(retx)
        queue(conn, ctx, [], retx, [])
        ending.append((conn, named, model.itt[named]["st"]["rsn"]))

    # Retransmit lists with a copy of a push whose entry the table names with an earlier RSN
    for conn in reused_conns:
        ctx = bench.active_ctx(conn)
        named = entry(conn, ITT_SENT)
        queue(conn, ctx, [], [copy_of(conn, named, True)], [])
        ending.append((conn, named, (model.itt[named]["st"]["rsn"] - 1) % PSN_MOD))

    # Retransmit lists with a copy that the retry receipt answers, a later attempt of its PSN
    # and a copy of another push
    for conn in receipt_conns:
        ctx = bench.active_ctx(conn)
        psn = rng.randrange(PSN_MOD)
        named = entry(conn, ITT_SENT, psn=psn, attempt=2)
        other = entry(conn, ITT_SENT)
        ctx["peer"].update(retry_valid=1, retry_psn=psn, retry_attempt=1)
        retx = [copy_of(conn, named, True, psn=psn, attempt=1),
                copy_of(conn, named, True, psn=psn, attempt=2), copy_of(conn, other, True)]
        rng.shuffle(retx)
        queue(conn, ctx, [], retx, [])

    # Probes of a send-order tail named in the table
    for conn in probe_conns:
        ctx = bench.active_ctx(conn)
        named = entry(conn, ITT_SENT)
        ctx["snd"]["probe_pending"] = 1
        queue(conn, ctx, [copy_of(conn, named, False)], [], [])
        ending.append((conn, named, model.itt[named]["st"]["rsn"]))

    # Held connections with copies to resend, a probe owed, a resync and new pushes
    pushes = {}
    for conn in hold_conns:
        ctx = bench.active_ctx(conn)
        ctx["snd"].update(ended_hold=1, receipt_walks=1, probe_pending=1)
        other = entry(conn, ITT_SENT)
        queued = bench.queue_itt(conn, ctx, OP_PUSH, rng.randrange(1, 4), rng.randrange(PSN_MOD))
        queue(conn, ctx, [copy_of(conn, other, False)], [copy_of(conn, other, True)
                                                          for _ in range(2)],
              [entry(conn, ITT_RESYNC_WAIT)], queued)
        pushes[conn] = len(queued)

    # Name the copies as the receive intake would, oldest first
    word = 0
    named = set()
    for slot, (conn, idx, rsn) in enumerate(ending):
        word |= NACK_END.pack({"valid": 1, "conn": conn, "itt_idx": idx, "rsn": rsn}) << (
            slot * NACK_END.width)
        named.add((conn, idx, rsn))
    bench.nack_ends = word
    model.ending = named
    log(f"ending NACKs named on connections {table_conns + reused_conns + probe_conns}, held "
        f"connections {hold_conns}")

    for conn in table_conns + reused_conns + receipt_conns + probe_conns + hold_conns:
        bench.wake(conn, 0)
    await bench.settle()
    for conn in table_conns:
        sent = model.data_packets[conn]
        log(f"conn {conn}: {sent} packets, three copies kept back")
        if sent != 1:
            bench.fail(f"conn {conn}: {sent} packets, expected the resend of the other push")
    for conn in reused_conns:
        sent = model.data_packets[conn]
        log(f"conn {conn}: {sent} packets, the copy of the reused entry resent")
        if sent != 1:
            bench.fail(f"conn {conn}: {sent} packets, expected the resend of the push that "
                       "reused the named entry")
    for conn in receipt_conns:
        sent = model.data_packets[conn]
        log(f"conn {conn}: {sent} packets, the answered copy kept back")
        if sent != 2:
            bench.fail(f"conn {conn}: {sent} packets, expected the resends of the later attempt "
                       "and of the other push")
    for conn in probe_conns:
        if model.data_packets[conn] != 0 or bench.ctx[conn]["snd"]["probe_pending"]:
            bench.fail(f"conn {conn}: {model.data_packets[conn]} packets, probe_pending "
                       f"{bench.ctx[conn]['snd']['probe_pending']}, expected no probe")
    for conn in hold_conns:
        snd = bench.ctx[conn]["snd"]
        log(f"held conn {conn}: {model.data_packets[conn]} packets")
        if model.data_packets[conn] != 1 + pushes[conn] or not snd["probe_pending"]:
            bench.fail(f"conn {conn}: {model.data_packets[conn]} packets, probe_pending "
                       f"{snd['probe_pending']}, expected the resync and {pushes[conn]} pushes "
                       "with the probe still owed")
    bench.check_final()
    bench.nack_ends = 0
    model.ending = set()
    bench.finish("ending_nacks")


@cocotb.test()
async def rate_and_pacing(dut):
    """cwnd limits, a result after the cwnd mark wakes the connection, paced sends keep time."""
    bench = Bench(dut, seed=404)
    bench.tx_ready_rate = 0.95
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    paced, limited, free, tiny, stale = 3, 10, 17, 24, 31
    counts = {paced: 24, limited: 10, free: 10, tiny: 5, stale: 6}
    for conn, count in counts.items():
        ctx = bench.active_ctx(conn)
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, count, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
    interval = 300
    settings = {paced: (1, CWND_ONE, interval, 1), limited: (1, 3 * CWND_ONE, 0, 0),
                tiny: (1, CWND_ONE // 2, 0, 0), stale: (2, CWND_ONE // 16, 0, 0)}
    for conn, (gen, cwnd, pace, is_paced) in settings.items():
        bench.result(conn, gen, cwnd, pace, is_paced)
        bench.model.rate[conn] = {"gen": gen, "cwnd": cwnd, "paced": is_paced}
    await bench.run(20)
    for conn in counts:
        bench.wake(conn, 0)
    log("rate results applied, pushes queued")
    await bench.settle(quiet=2000)
    checks = {limited: 3, tiny: 1, free: 10, stale: 6, paced: 24}
    for conn, want in checks.items():
        if bench.model.data_packets[conn] != want:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]}, expected {want}")

    # Paced packets leave no earlier than their slot and not much later
    times = bench.model.sent_times[paced]
    worst = 0
    for k, at in enumerate(times):
        due = times[0] + k * interval
        if at < due - 70:
            bench.fail(f"paced packet {k} left {due - at} ns early")
        worst = max(worst, at - due)
    # Each packet is due one interval after the time the previous one was given
    late = sorted((left - (due + interval)) % T1_MOD
                  for (due, _), (_, left) in zip(bench.paced_late, bench.paced_late[1:]))
    p99 = late[min(len(late) - 1, (99 * len(late)) // 100)]
    log(f"paced connection: {len(times)} packets, {worst} ns behind the first packet's schedule "
        f"at worst, left {late[len(late) // 2]} ns after the pacing time typically, "
        f"{p99} ns at the 99th percentile and {late[-1]} ns at most")
    if p99 > 64:
        bench.fail(f"paced packets {p99} ns late at the 99th percentile")

    # Results after the cwnd mark wake the connections without any other wake
    for conn, cwnd in ((limited, 6 * CWND_ONE), (tiny, 5 * CWND_ONE)):
        bench.result(conn, 1, cwnd, 0, 0)
        bench.model.rate[conn] = {"gen": 1, "cwnd": cwnd, "paced": 0}
    log("raising cwnd of the blocked connections")
    await bench.settle(quiet=2000)
    for conn, want in ((limited, 6), (tiny, 5)):
        if bench.model.data_packets[conn] != want:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} after the result, "
                       f"expected {want}")

    # A result that lands while the blocked event is still in service wakes it again
    churn = {40 + offset: offset for offset in range(1, 7)}
    for conn in churn:
        ctx = bench.active_ctx(conn)
        ctx["snd"]["next_psn"] = (ctx["peer"]["rcv_base"] + 1) % PSN_MOD
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 3, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
        bench.result(conn, 1, CWND_ONE, 0, 0)
        bench.model.rate[conn] = {"gen": 1, "cwnd": CWND_ONE, "paced": 0}
    await bench.run(20)

    def late_result(conn, offset):
        def hook():
            bench.results.append({"conn": conn, "gen": 1, "cwnd": 4 * CWND_ONE, "pace": 0,
                                  "paced": 0, "at": bench.cycle + offset})
            bench.model.rate[conn] = {"gen": 1, "cwnd": 4 * CWND_ONE, "paced": 0}
        return hook

    log("results timed to land during blocked events, one connection at a time")
    for conn, offset in churn.items():
        bench.on_grant[conn] = late_result(conn, offset)
        bench.wake(conn, 0)
        await bench.settle(quiet=400)
    for conn in churn:
        if bench.model.data_packets[conn] != 3:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} of 3 after a result "
                       f"{churn[conn]} cycles into its event")
    bench.check_final(blocked={limited: 1, free: 0, paced: 0, stale: 0})
    bench.finish("rate_and_pacing")


@cocotb.test()
async def setup_window(dut):
    """Before its first result a connection is held by the window written at set-up."""
    bench = Bench(dut, seed=414)
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    four, part, tiny, mixed, rated = 2, 9, 16, 23, 30
    setups = {four: cc_state(4 * CWND_ONE), part: cc_state(5 * CWND_ONE // 2),
              tiny: cc_state(CWND_ONE // 4), mixed: cc_state(6 * CWND_ONE, 3 * CWND_ONE),
              rated: cc_state(CWND_ONE // 4)}
    for conn, state in setups.items():
        ctx = bench.active_ctx(conn)
        ctx["cc"]["state"] = state
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 10, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)

    # A result of this generation replaces the set-up window
    bench.result(rated, 1, 3 * CWND_ONE // 2, 0, 0)
    bench.model.rate[rated] = {"gen": 1, "cwnd": 3 * CWND_ONE // 2, "paced": 0}
    await bench.run(20)
    for conn in setups:
        bench.wake(conn, 0)
    log("pushes queued under set-up windows of 4, 2.5, 0.25 and 3 packets")
    await bench.settle(quiet=1000)
    checks = {four: 4, part: 3, tiny: 1, mixed: 3, rated: 2}
    for conn, want in checks.items():
        if bench.model.data_packets[conn] != want:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} with nothing "
                       f"acknowledged, expected {want}")

    # The first result opens the window and wakes the connection
    for conn in (four, part, tiny):
        bench.result(conn, 1, 20 * CWND_ONE, 0, 0)
        bench.model.rate[conn] = {"gen": 1, "cwnd": 20 * CWND_ONE, "paced": 0}
    log("first results raise the windows to 20 packets")
    await bench.settle(quiet=1000)
    for conn in (four, part, tiny):
        if bench.model.data_packets[conn] != 10:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} of 10 after its "
                       "first result")
    bench.check_final(blocked={mixed: 1, rated: 1})
    bench.finish("setup_window")


@cocotb.test()
async def paced_gaps(dut):
    """Paced headers leave an interval after the previous one left, whatever held it up."""
    bench = Bench(dut, seed=424)
    bench.tx_ready_rate = 0.6
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    intervals = {3: 90, 12: 150, 21: 333, 38: 64}
    busy = [5, 14, 27, 44, 51, 60]
    for conn in list(intervals) + busy:
        ctx = bench.active_ctx(conn)
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 20, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
    for conn, interval in intervals.items():
        bench.result(conn, 1, CWND_ONE // 2, interval, 1)
        bench.model.rate[conn] = {"gen": 1, "cwnd": CWND_ONE // 2, "paced": 1}
    await bench.run(20)

    # Keep the stream busy with unpaced pushes and two-beat ACKs
    for conn in busy:
        bench.modify(conn, lambda ctx: ctx["rcv"].update(ack_owed=1), wake_ack=True)
    for conn in list(intervals) + busy:
        bench.wake(conn, 0)
    log("paced connections at 64 to 333 ns share a stalling stream with unpaced pushes")
    await bench.settle(quiet=2000)
    worst = {}
    for conn, interval in intervals.items():
        times = bench.model.offer_times[conn]
        if len(times) != 20:
            bench.fail(f"conn {conn} sent {len(times)} of 20")
        gaps = [after - before - interval for before, after in zip(times, times[1:])]
        worst[conn] = (min(gaps), max(gaps)) if gaps else None
        for index, gap in enumerate(gaps):
            if gap < 0:
                bench.fail(f"conn {conn}: packet {index + 1} offered {-gap} ns less than "
                           f"{interval} ns after the previous one")
        stamps = bench.model.t1_times.get(conn, [])
        for index, (before, after) in enumerate(zip(stamps, stamps[1:])):
            if (after - before) % T1_MOD < interval:
                bench.fail(f"conn {conn}: packet {index + 1} has a T1 {(after - before) % T1_MOD} "
                           f"ns after the previous one, below {interval} ns")

        # Each T1 is the pacing time, one interval after the previous offer, also after a stall
        for index, (offered, t1) in enumerate(zip(times, stamps[1:])):
            early = (offered + interval - t1) % T1_MOD
            if early < T1_MOD // 2 and early > OFFER_SLACK_NS:
                bench.fail(f"conn {conn}: packet {index + 1} has a T1 {early} ns before its "
                           "pacing time")
    log(f"gap less interval at the port, ns, min and max per connection: {worst}")
    bench.check_final()
    bench.finish("paced_gaps")


@cocotb.test()
async def cleared_order(dut):
    """Pushes queued behind a paced push leave in order after a result clears paced."""
    bench = Bench(dut, seed=434)
    await bench.start()
    await bench.wait_init()
    interval = 1500
    conn, count = 6, 12
    ctx = bench.active_ctx(conn)
    pushes = bench.queue_itt(conn, ctx, OP_PUSH, count, bench.rng.randrange(PSN_MOD))
    ctx["txn"]["push_q"] = bench.as_list(pushes)
    bench.add_conn(conn, ctx)
    bench.model.push_q[conn] = list(pushes)
    bench.result(conn, 1, CWND_ONE // 8, interval, 1)
    bench.model.rate[conn] = {"gen": 1, "cwnd": CWND_ONE // 8, "paced": 1}
    await bench.run(20)
    bench.wake(conn, 0)

    # Clear paced once two pushes have left
    for _ in range(8000):
        if len(bench.model.offer_times[conn]) >= 2:
            break
        await bench.step()
    old_due = bench.model.offer_times[conn][1] + interval
    bench.result(conn, 1, 40 * CWND_ONE, 0, 0)
    bench.model.rate[conn] = {"gen": 1, "cwnd": 40 * CWND_ONE, "paced": 0}

    # Stall the stream over the old pacing time, so that later pushes wait with the held ones
    while bench.now < old_due - 20:
        await bench.step()
    bench.tx_ready_rate = 0.0
    await bench.run(120)
    bench.tx_ready_rate = 1.0
    log("paced cleared after two pushes, stream stalled 300 ns over the old pacing time")
    await bench.settle(quiet=2000)
    times = bench.model.offer_times[conn]
    if len(times) != count:
        bench.fail(f"conn {conn} sent {len(times)} of {count}")
    early = [old_due - at for at in times[2:] if at < old_due - OFFER_SLACK_NS]
    if early:
        bench.fail(f"conn {conn}: {len(early)} pushes offered before the old pacing time, the "
                   f"first {early[0]} ns early")
    log(f"pushes after the clear offered {[at - old_due for at in times[2:]]} ns from the old "
        "pacing time")
    bench.check_final()
    bench.finish("cleared_order")


@cocotb.test()
async def pool_wait(dut):
    """Connections short of descriptors park and resume as entries return."""
    bench = Bench(dut, seed=505, desc_free=6, reserve=3)
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    pushers = [5, 9, 13, 40]
    puller = 50
    for conn in pushers + [puller]:
        ctx = bench.active_ctx(conn)
        if conn == puller:
            pulls = bench.queue_itt(conn, ctx, OP_PULL, 6, rng.randrange(PSN_MOD))
            ctx["txn"]["pull_q"] = bench.as_list(pulls)
            bench.add_conn(conn, ctx)
            bench.model.pull_q[conn] = list(pulls)
        else:
            pushes = bench.queue_itt(conn, ctx, OP_PUSH, 8, rng.randrange(PSN_MOD))
            ctx["txn"]["push_q"] = bench.as_list(pushes)
            bench.add_conn(conn, ctx)
            bench.model.push_q[conn] = list(pushes)
    for conn in [puller] + pushers:
        bench.wake(conn, 0)
    await bench.settle()
    sent = sum(bench.model.data_packets.values())
    if sent != 6:
        bench.fail(f"{sent} packets sent with 6 descriptors")
    log(f"{sent} packets sent before the pool ran dry, returning entries one at a time")

    # Return entries the way loss recovery frees them
    returned = 0
    while sum(bench.model.data_packets.values()) < 38 and returned < 60:
        bench.desc_free.append(bench.desc_held.popleft())
        returned += 1
        await bench.run(150)
    await bench.settle()
    for conn in pushers:
        if bench.model.data_packets[conn] != 8:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} of 8")
    if bench.model.data_packets[puller] != 6:
        bench.fail(f"puller sent {bench.model.data_packets[puller]} of 6")
    log(f"{returned} entries returned")
    bench.check_final()
    bench.finish("pool_wait")


@cocotb.test()
async def pool_wait_retransmit(dut):
    """A connection parked for descriptors sends the retransmission it is woken for."""
    bench = Bench(dut, seed=606, desc_free=2)
    await bench.start()
    await bench.wait_init()
    conn = 12
    ctx = bench.active_ctx(conn)
    pushes = bench.queue_itt(conn, ctx, OP_PUSH, 6, bench.rng.randrange(PSN_MOD))
    ctx["txn"]["push_q"] = bench.as_list(pushes)
    bench.add_conn(conn, ctx)
    bench.model.push_q[conn] = list(pushes)
    bench.wake(conn, 0)
    await bench.settle()
    if bench.model.data_packets[conn] != 2:
        bench.fail(f"{bench.model.data_packets[conn]} packets sent with 2 descriptors")
    log("2 packets sent, the connection waits for a descriptor")

    # Loss recovery finds the first packet lost and moves it to the retransmit list
    head = bench.ctx[conn]["snd"]["send_order"]["head"]
    record = bench.desc.get(head)
    record["dyn"]["on_retx"] = 1
    bench.desc.put(head, record)
    bench.model.desc[head] = copy.deepcopy(record)
    bench.model.send_order[conn].pop(0)
    bench.model.retx[conn] = [head]

    def lose_head(ctx):
        snd = ctx["snd"]
        snd["send_order"] = {"head": record["next"], "tail": snd["send_order"]["tail"], "valid": 1}
        snd["retx"] = {"head": head, "tail": head, "valid": 1}

    bench.modify(conn, lose_head)
    await bench.run(20)
    bench.wake(conn, 0, source=2)
    log(f"descriptor {head} moved to the retransmit list, waking as loss recovery does")
    await bench.settle()
    if bench.model.retx[conn] or bench.model.data_packets[conn] != 3:
        bench.fail(f"retransmission not sent: retx {bench.model.retx[conn]}, "
                   f"{bench.model.data_packets[conn]} packets")
    else:
        log("retransmission sent while new data still waits for the pool")
    bench.check_final()
    bench.finish("pool_wait_retransmit")


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic clears membership, lists and rate table."""
    bench = Bench(dut, seed=606)
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    for conn in range(0, CONNS, 4):
        ctx = bench.active_ctx(conn)
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 60, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
        bench.result(conn, 1, CWND_ONE, 200, 1)
        bench.model.rate[conn] = {"gen": 1, "cwnd": CWND_ONE, "paced": 1}
        bench.wake(conn, 0)
    await bench.run(1500)
    log(f"reset after {len(bench.packets)} packets")

    # Reset with a wake already waiting in the first cycle after it. The grant, result and pool
    # responses of the cycle before are dropped, because the reset cancels what they answer.
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for name in ("gnt_valid", "res_valid", "desc_rsp_valid", "itt_rsp_valid", "ttt_rsp_valid"):
        getattr(dut, name).value = 0
    bench.reset_state(DESC_ENTRIES)
    for conn in (7, 21, 33):
        ctx = bench.active_ctx(conn)
        ctx["rcv"]["ack_owed"] = 1
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 20, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
    bench.wake(7, 0)
    bench.wake(7, 1)
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(3):
        await bench.step()
        if int(dut.wake_ready.value):
            bench.fail("wake taken before the init sweep ended")
    await bench.wait_init()
    for conn in (21, 33):
        bench.wake(conn, 0)
        bench.wake(conn, 1)
    await bench.settle(quiet=2000)
    for conn in (7, 21, 33):
        if bench.model.data_packets[conn] != 20 or bench.model.ack_packets[conn] != 1:
            bench.fail(f"conn {conn} after reset: {bench.model.data_packets[conn]} pushes, "
                       f"{bench.model.ack_packets[conn]} ACKs")
    bench.check_final()
    bench.finish("reset_in_traffic")


@cocotb.test()
async def throughput(dut):
    """With no backpressure, pushes on many connections go out at the issue rate."""
    bench = Bench(dut, seed=707)
    bench.tx_ready_rate = 1.0
    bench.acq_ready_rate = 1.0
    bench.arm_ready_rate = 1.0
    for pool in (bench.desc, bench.itt, bench.ttt):
        pool.ready_rate = 1.0
    await bench.start()
    await bench.wait_init()
    conns = list(range(0, CONNS, 2))
    for conn in conns:
        ctx = bench.active_ctx(conn)
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 100, bench.rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
    for conn in conns:
        bench.wake(conn, 0)
    await bench.run(200)
    start_cycle, start_packets = bench.cycle, len(bench.packets)
    await bench.run(4000)
    rate = (len(bench.packets) - start_packets) / (bench.cycle - start_cycle)
    holds = sorted(bench.hold_cycles)
    log(f"throughput: {rate:.3f} packets per cycle over 4000 cycles, lock held "
        f"{holds[len(holds) // 2]} cycles typically and {holds[-1]} at most")
    if rate < 0.25:
        bench.fail(f"{rate:.3f} packets per cycle, below one per 4 cycles")
    await bench.settle()
    bench.check_final()
    bench.finish("throughput")


@cocotb.test()
async def paced_crowd(dut):
    """Paced connections with short intervals share calendar slots and send every push."""
    bench = Bench(dut, seed=707)
    bench.tx_ready_rate = 1.0
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    conns = list(range(1, CONNS, 2))[:24]
    for conn in conns:
        ctx = bench.active_ctx(conn)
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 16, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
        bench.result(conn, 1, CWND_ONE, rng.choice((20, 40, 64)), 1)
        bench.model.rate[conn] = {"gen": 1, "cwnd": CWND_ONE, "paced": 1}
    await bench.run(20)
    for conn in conns:
        bench.wake(conn, 0)
    log(f"{len(conns)} paced connections woken")
    await bench.settle(quiet=2000)
    for conn in conns:
        if bench.model.data_packets[conn] != 16:
            bench.fail(f"conn {conn} sent {bench.model.data_packets[conn]} of 16")
    bench.check_final()
    bench.finish("paced_crowd")


@cocotb.test()
async def setup_lift(dut):
    """A set-up takes its connection out of the calendar, and a new pacing time is kept."""
    bench = Bench(dut, seed=717)
    bench.tx_ready_rate = 0.9
    await bench.start()
    await bench.wait_init()
    conn, neighbour = 7, 8
    for each in (conn, neighbour):
        ctx = bench.active_ctx(each)
        pushes = bench.queue_itt(each, ctx, OP_PUSH, 3, bench.rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(each, ctx)
        bench.model.push_q[each] = list(pushes)
        bench.result(each, 1, CWND_ONE, 8000, 1)
        bench.model.rate[each] = {"gen": 1, "cwnd": CWND_ONE, "paced": 1}
    await bench.run(20)
    bench.wake(conn, 0)
    bench.wake(neighbour, 0)

    async def wait_sent(count, cycles, what):
        for _ in range(cycles):
            if bench.model.data_packets[conn] >= count:
                return bench.now
            await bench.step()
        raise AssertionError(f"conn {conn}: {what} not sent within {cycles} cycles, "
                             f"{bench.model.data_packets[conn]} pushes in all, first errors "
                             f"{bench.errors[:3]}")

    await wait_sent(1, 2000, "the first paced push")
    first = bench.model.offer_times[conn][0]
    await bench.run(400)

    # Set up in the wait for the slot 8 us ahead, and push at once
    bench.set_up(conn, 2, 3)
    bench.model.rate[conn] = None
    bench.wake(conn, 0)
    setup_ns = bench.now
    log(f"set up again {setup_ns - first} ns after the first paced push, 8000 ns interval")
    done = await wait_sent(4, 2000, "the pushes of the second set-up")
    log(f"pushes of the second set-up sent {done - setup_ns} ns after it")
    if done - setup_ns > 1000:
        bench.fail(f"pushes of the second set-up took {done - setup_ns} ns")

    # Pace the next set-up at 1200 ns while the stale copy still waits for its slot
    bench.set_up(conn, 3, 4)
    bench.result(conn, 3, CWND_ONE, 1200, 1)
    bench.model.rate[conn] = {"gen": 3, "cwnd": CWND_ONE, "paced": 1}
    bench.wake(conn, 0)
    await wait_sent(6, 2000, "two paced pushes of the third set-up")
    times = bench.model.offer_times[conn][4:6]
    gap = times[1] - times[0]
    log(f"third set-up paced at 1200 ns, second push {gap} ns after the first, "
        f"{times[1] - first} ns after the first push of the first set-up")
    if not 1200 <= gap <= 1400:
        bench.fail(f"paced again within the old wait: gap {gap} ns for an interval of 1200 ns")

    # Set up a fourth time with both copies waiting in their slots
    bench.set_up(conn, 4, 3)
    bench.result(conn, 4, CWND_ONE, 1000, 1)
    bench.model.rate[conn] = {"gen": 4, "cwnd": CWND_ONE, "paced": 1}
    bench.wake(conn, 0)
    done = await wait_sent(9, 8000, "the pushes of the fourth set-up")
    times = bench.model.offer_times[conn][6:9]
    log(f"fourth set-up, gaps {[after - before for before, after in zip(times, times[1:])]} ns, "
        f"last push {done - first} ns after the first push of the first set-up")
    for before, after in zip(times, times[1:]):
        if after - before < 1000:
            bench.fail(f"fourth set-up: gap {after - before} ns below 1000 ns")

    # The neighbour keeps its own pacing throughout
    await bench.settle(quiet=4000, limit=40_000)
    times = bench.model.offer_times[neighbour]
    if len(times) != 3 or any(after - before < 8000 for before, after in zip(times, times[1:])):
        bench.fail(f"neighbour offered at {times}, expected 3 pushes 8000 ns apart")
    bench.check_final()
    bench.finish("setup_lift")


@cocotb.test()
async def stream_stall(dut):
    """A long stall of the transmit stream fills the output queues without losing a beat."""
    bench = Bench(dut, seed=808)
    await bench.start()
    await bench.wait_init()
    rng = bench.rng
    conns = list(range(0, CONNS, 3))[:16]
    for conn in conns:
        ctx = bench.active_ctx(conn)
        ctx["rcv"]["ack_owed"] = 1
        pushes = bench.queue_itt(conn, ctx, OP_PUSH, 12, rng.randrange(PSN_MOD))
        ctx["txn"]["push_q"] = bench.as_list(pushes)
        bench.add_conn(conn, ctx)
        bench.model.push_q[conn] = list(pushes)
    bench.tx_ready_rate = 0.0
    for conn in conns:
        bench.wake(conn, 0)
        bench.wake(conn, 1)
    await bench.run(3000)
    log(f"stream stalled for 3000 cycles, {len(bench.packets)} packets out")
    bench.tx_ready_rate = 0.3
    await bench.settle(quiet=2000)
    for conn in conns:
        if bench.model.data_packets[conn] != 12 or bench.model.ack_packets[conn] != 1:
            bench.fail(f"conn {conn}: {bench.model.data_packets[conn]} of 12 pushes, "
                       f"{bench.model.ack_packets[conn]} ACKs")
    bench.check_final()
    bench.finish("stream_stall")


def test_tx_sched():
    sources = runner.read_filelist("isz_tx_sched.f") + [str(HERE / "tb_tx_sched.sv")]
    runner.run("tb_tx_sched", "test_tx_sched", sources, "tx_sched/unit",
               parameters={"CONNS": CONNS}, test_dir=str(HERE),
               extra_build_args=[str(runner.ROOT / "lint" / "verilator.vlt")])


def test_tx_sched_macros():
    """Run the same cases with the RAMs mapped to the ASAP7 macro models."""
    macros = sorted(str(path) for path in (runner.ROOT / "syn" / "macros").glob("*.sv"))
    sources = runner.read_filelist("isz_tx_sched.f") + macros + [str(HERE / "tb_tx_sched.sv")]
    runner.run("tb_tx_sched", "test_tx_sched", sources, "tx_sched/unit_macros",
               parameters={"CONNS": CONNS}, test_dir=str(HERE), defines={"ISZ_ASAP7_MACROS": 1},
               extra_build_args=[str(runner.ROOT / "lint" / "verilator.vlt")])
