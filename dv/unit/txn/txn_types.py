"""Packed types of the transaction sublayer ports, first field at the most significant end."""


class Struct:
    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width_of(kind) for _, kind in fields)
        self.layout = {}
        lsb = self.width
        for name, kind in fields:
            lsb -= width_of(kind)
            self.layout[name] = (lsb, kind)

    def pack(self, values):
        word = 0
        for name, value in values.items():
            lsb, kind = self.layout[name]
            if isinstance(kind, Struct):
                value = kind.pack(value)
            word |= (int(value) & ((1 << width_of(kind)) - 1)) << lsb
        return word

    def unpack(self, word):
        word = int(word)
        result = {}
        for name, (lsb, kind) in self.layout.items():
            value = (word >> lsb) & ((1 << width_of(kind)) - 1)
            result[name] = kind.unpack(value) if isinstance(kind, Struct) else value
        return result

    def zero(self):
        return self.unpack(0)


def width_of(kind):
    return kind.width if isinstance(kind, Struct) else kind


CONN_W = 11
POOL_W = 13
PSN_W = 24
T1_W = 32
TIME_W = 64
DATA_WIN = 128

# Encodings
CONN_IDLE, CONN_ACTIVE, CONN_RECLAIMING, CONN_ERROR = 0, 1, 2, 3
OP_PUSH, OP_PULL = 0, 1
ST_SUCCESS, ST_CIE, ST_RETRY_EXHAUSTED, ST_RECLAIMED, ST_TORN_DOWN, ST_NOT_ACTIVE = 0, 1, 2, 3, 4, 5
RSP_SUCCESS, RSP_RNR, RSP_CIE = 0, 1, 2
NK_RNR, NK_CIE = 1, 2
TK_RETX, TK_RNR, TK_ACK, TK_RECLAIM = 0, 1, 2, 3
(ITT_QUEUED, ITT_SENT, ITT_RNR_WAIT, ITT_RESYNC_WAIT, ITT_COMPLETE, ITT_REPORTED,
 ITT_RESYNC_REPORTED) = range(7)
(TTT_FREE, TTT_HELD, TTT_WITH_ULP, TTT_NACKED, TTT_CLOSED, TTT_PULL_QUEUED, TTT_PULL_SENT,
 TTT_RNR_WAIT) = range(8)
SEG_CTL, SEG_SND, SEG_PEER, SEG_RWIN, SEG_RCV, SEG_TXN, SEG_CC = range(7)
SEG_NAMES = {SEG_CTL: "ctl", SEG_SND: "snd", SEG_PEER: "peer", SEG_RWIN: "rwin", SEG_RCV: "rcv",
             SEG_TXN: "txn", SEG_CC: "cc"}
CNT_STALE_ANSWER = 6
CNT_STALE_TIMER = 15
EQ_RECLAIMED = 2
PT_PUSH, PT_PULL_REQ, PT_PULL_DATA = 1, 2, 3

LIST = Struct([("head", POOL_W), ("tail", POOL_W), ("valid", 1)])

CTL = Struct([("state", 2), ("ordered", 1), ("peer_conn", 16), ("gen", 8), ("reserved", 4)])

SND = Struct([
    ("next_psn", 24), ("next_req_psn", 24), ("send_order", LIST), ("retx", LIST),
    ("tx_blocked", 1), ("retx_timer_armed", 1), ("rack_t1", 32), ("rack_rtt", 24), ("srtt", 24),
    ("rto_backoff", 4), ("last_ack_time", 32), ("query_pending", 1), ("probe_pending", 1),
    ("scan_valid", 1), ("scan_from", POOL_W), ("receipt_walks", 4), ("ended_hold", 1)])

PEER = Struct([
    ("rcv_base", 24), ("ack_base", 24), ("rcv_bitmap", 128), ("ack_bitmap", 128),
    ("req_base", 24), ("req_bitmap", 32), ("retry_valid", 1), ("retry_psn", 24),
    ("retry_attempt", 3)])

RWIN = Struct([
    ("rcv_base", 24), ("ack_base", 24), ("rcv_bitmap", 128), ("ack_bitmap", 128),
    ("req_base", 24), ("req_bitmap", 32)])

RCV = Struct([
    ("unacked", 8), ("ack_owed", 1), ("ack_timer_armed", 1), ("echo_t1", 32),
    ("echo_rx_time", 32), ("next_dlv_rsn", 24), ("held", LIST), ("held_tail_rsn", 24),
    ("nack", LIST), ("nack_cursor", POOL_W), ("nack_cursor_valid", 1),
    ("none_pending_owed", 1), ("oow_owed", 1), ("oow_psn", 24), ("oow_req", 1),
    ("order_wait_owed", 1), ("order_wait_psn", 24), ("order_wait_req", 1),
    ("order_wait_rsn", 24), ("order_wait_itt", POOL_W), ("order_wait_attempt", 3),
    ("order_wait_code", 8), ("rnr_blocked", 1), ("rnr_blocked_rsn", 24),
    ("retry_valid", 1), ("retry_psn", 24), ("retry_attempt", 3), ("head_nack_owed", 1),
    ("reserved", 3)])

TXN = Struct([
    ("next_rsn", 24), ("itt_list", LIST), ("push_q", LIST), ("pull_q", LIST), ("rnr_q", LIST),
    ("ttt_list", LIST), ("pull_data_q", LIST), ("target_rnr_q", LIST),
    ("itt_count", POOL_W + 1), ("ttt_count", POOL_W + 1), ("rnr_tail_resync", 1),
    ("reserved", 3)])

CC = Struct([
    ("state", 128), ("pending", 1), ("retrigger", 1), ("has_sample", 1), ("sample_kind", 2),
    ("sample_acked", 16),
    ("sample_t1", 32), ("sample_rx_time", 32), ("sample_residence", 32)])

CTX = Struct([("cc", CC), ("txn", TXN), ("rcv", RCV), ("rwin", RWIN), ("peer", PEER),
              ("snd", SND), ("ctl", CTL)])

# Context views of the ULP port and the completion walk
ULP_VIEW = Struct([("txn", TXN), ("rcv", RCV), ("rwin", RWIN), ("snd", SND), ("ctl", CTL)])
WALK_VIEW = Struct([("txn", TXN), ("peer", PEER), ("ctl", CTL)])


def view_of(view, ctx):
    return {name: ctx[name] for name in view.layout}


ITT_STATIC = Struct([("conn", CONN_W), ("rsn", 24), ("tag", 16), ("op", 1), ("length", 13),
                     ("handle", 48), ("start_time", 32)])
ITT_DYN = Struct([("state", 3), ("status", 3), ("code", 8), ("psn", 24), ("attempt", 3),
                  ("desc_idx", POOL_W), ("data_received", 1), ("received_length", 13),
                  ("due", 32)])
ITT = Struct([("st", ITT_STATIC), ("dyn", ITT_DYN), ("q_next", POOL_W), ("rsn_next", POOL_W)])
ITT_GROUPS = [POOL_W, POOL_W, ITT_DYN.width, ITT_STATIC.width]

TTT_STATIC = Struct([("conn", CONN_W), ("op", 1), ("rsn", 24), ("psn", 24), ("itt_idx", POOL_W),
                     ("length", 13), ("handle", 48), ("attempt", 3), ("start_time", 32),
                     ("atag", 8)])
TTT_DYN = Struct([("state", 3), ("nack_kind", 3), ("code", 8), ("delay", 16),
                  ("reply_handle", 48), ("reply_length", 13), ("desc_idx", POOL_W), ("due", 32),
                  ("nack_sent", 1)])
TTT = Struct([("st", TTT_STATIC), ("dyn", TTT_DYN), ("nack_next", POOL_W),
              ("nack_prev", POOL_W), ("work_next", POOL_W), ("list_next", POOL_W),
              ("list_prev", POOL_W)])
TTT_GROUPS = [POOL_W] * 5 + [TTT_DYN.width, TTT_STATIC.width]

DESC_STATIC = Struct([("conn", CONN_W), ("ptype", 4), ("psn", 24), ("rsn", 24),
                      ("req_window", 1), ("handle", 48), ("length", 13), ("itt_idx", POOL_W),
                      ("ttt_idx", POOL_W), ("code", 8)])
DESC_DYN = Struct([("send_t1", 32), ("retx_count", 4), ("attempt", 3), ("retry", 1),
                   ("resync", 1), ("resync_sent", 1), ("on_retx", 1),
                   ("order_hold", 1)])
DESC = Struct([("st", DESC_STATIC), ("dyn", DESC_DYN), ("next", POOL_W)])
DESC_GROUPS = [POOL_W, DESC_DYN.width, DESC_STATIC.width]

ERRQ = Struct([("code", 4), ("conn", CONN_W), ("psn", 24), ("rsn", 24), ("stamp", 32)])

REQ = Struct([("conn", CONN_W), ("op", 1), ("length", 13), ("handle", 48), ("tag", 16)])
RSP = Struct([("ttt_idx", POOL_W), ("atag", 8), ("kind", 2), ("rnr_delay", 16), ("code", 8),
              ("handle", 48), ("length", 13)])
DLV = Struct([("conn", CONN_W), ("op", 1), ("rsn", 24), ("psn", 24), ("length", 13),
              ("handle", 48), ("ttt_idx", POOL_W), ("atag", 8), ("retry", 1)])
CPL = Struct([("conn", CONN_W), ("op", 1), ("tag", 16), ("rsn", 24), ("status", 3),
              ("code", 8), ("length", 13)])
WAKE = Struct([("conn", CONN_W), ("ack", 1)])
ARM = Struct([("order", 16), ("id", CONN_W + 2), ("cancel", 1), ("deadline", TIME_W)])

PARAMS = Struct([
    ("ack_count", 8), ("ack_timeout_ns", 24), ("reorder_window_ns", 24), ("rto_min_ns", 24),
    ("probe_min_ns", 24), ("retx_limit", 4), ("lost_nack_timeout_ns", 24),
    ("reclaim_timeout_ns", 32), ("desc_req_reserve", POOL_W + 1),
    ("itt_push_reserve", POOL_W + 1), ("ttt_order_reserve", POOL_W + 1)])


def group_masks(groups):
    """Bit masks of the field groups, lowest group at the least significant end."""
    masks = []
    lsb = 0
    for width in groups:
        masks.append(((1 << width) - 1) << lsb)
        lsb += width
    return masks


def serial_lt(a, b, width=PSN_W):
    return ((a - b) >> (width - 1)) & 1 == 1


def t1_before_eq(a, b):
    return ((b - a) & 0xFFFFFFFF) >> 31 == 0
