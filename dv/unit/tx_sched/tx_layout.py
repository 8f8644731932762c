"""Bit layouts of the shared package structs used by the scheduler testbench."""


class Struct:
    """A packed struct: the first field is the most significant."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(self._width(kind) for _, kind in fields)
        self.place = {}
        position = self.width
        for name, kind in fields:
            position -= self._width(kind)
            self.place[name] = (position, self._width(kind), kind)

    @staticmethod
    def _width(kind):
        return kind if isinstance(kind, int) else kind.width

    def blank(self):
        return {name: (kind.blank() if isinstance(kind, Struct) else 0) for name, kind in self.fields}

    def pack(self, record):
        value = 0
        for name, (lsb, width, kind) in self.place.items():
            item = record.get(name, 0)
            if isinstance(kind, Struct) and isinstance(item, dict):
                item = kind.pack(item)
            value |= (item & ((1 << width) - 1)) << lsb
        return value

    def unpack(self, value):
        record = {}
        for name, (lsb, width, kind) in self.place.items():
            item = (value >> lsb) & ((1 << width) - 1)
            record[name] = kind.unpack(item) if isinstance(kind, Struct) else item
        return record

    def field_range(self, name):
        lsb, width, _ = self.place[name]
        return lsb, width

    def group_ranges(self):
        """Bit ranges of the fields from the least significant one up, as pool groups."""
        return [self.field_range(name) for name, _ in reversed(self.fields)]


CONN_W = 11
POOL_W = 13
PSN_W = 24
T1_W = 32

LIST = Struct(("head", POOL_W), ("tail", POOL_W), ("valid", 1))

NACK_ENDS = 4
NACK_END = Struct(("valid", 1), ("conn", CONN_W), ("itt_idx", POOL_W), ("rsn", 24))

CTL = Struct(("state", 2), ("ordered", 1), ("peer_conn", 16), ("gen", 8), ("reserved", 4))

SND = Struct(
    ("next_psn", 24), ("next_req_psn", 24), ("send_order", LIST), ("retx", LIST),
    ("tx_blocked", 1), ("retx_timer_armed", 1), ("rack_t1", 32), ("rack_rtt", 24),
    ("srtt", 24), ("rto_backoff", 4), ("last_ack_time", 32), ("query_pending", 1),
    ("probe_pending", 1), ("scan_valid", 1), ("scan_from", POOL_W), ("receipt_walks", 4),
    ("ended_hold", 1))

PEER = Struct(
    ("rcv_base", 24), ("ack_base", 24), ("rcv_bitmap", 128), ("ack_bitmap", 128),
    ("req_base", 24), ("req_bitmap", 32), ("retry_valid", 1), ("retry_psn", 24),
    ("retry_attempt", 3))

RWIN = Struct(
    ("rcv_base", 24), ("ack_base", 24), ("rcv_bitmap", 128), ("ack_bitmap", 128),
    ("req_base", 24), ("req_bitmap", 32))

RCV = Struct(
    ("unacked", 8), ("ack_owed", 1), ("ack_timer_armed", 1), ("echo_t1", 32),
    ("echo_rx_time", 32), ("next_dlv_rsn", 24), ("held", LIST), ("held_tail_rsn", 24),
    ("nack", LIST), ("nack_cursor", POOL_W), ("nack_cursor_valid", 1),
    ("none_pending_owed", 1), ("oow_owed", 1), ("oow_psn", 24), ("oow_req", 1),
    ("order_wait_owed", 1), ("order_wait_psn", 24), ("order_wait_req", 1),
    ("order_wait_rsn", 24), ("order_wait_itt", POOL_W), ("order_wait_attempt", 3),
    ("order_wait_code", 8), ("rnr_blocked", 1),
    ("rnr_blocked_rsn", 24), ("retry_valid", 1), ("retry_psn", 24), ("retry_attempt", 3),
    ("head_nack_owed", 1), ("reserved", 3))

TXN = Struct(
    ("next_rsn", 24), ("itt_list", LIST), ("push_q", LIST), ("pull_q", LIST), ("rnr_q", LIST),
    ("ttt_list", LIST), ("pull_data_q", LIST), ("target_rnr_q", LIST),
    ("itt_count", POOL_W + 1), ("ttt_count", POOL_W + 1), ("rnr_tail_resync", 1), ("reserved", 3))

CC = Struct(
    ("state", 128), ("pending", 1), ("retrigger", 1), ("has_sample", 1), ("sample_kind", 2),
    ("sample_acked", 16), ("sample_t1", 32), ("sample_rx_time", 32), ("sample_residence", 32))

CTX = Struct(("cc", CC), ("txn", TXN), ("rcv", RCV), ("rwin", RWIN), ("peer", PEER),
             ("snd", SND), ("ctl", CTL))

SEGMENTS = ["ctl", "snd", "peer", "rwin", "rcv", "txn", "cc"]

DESC_STATIC = Struct(
    ("conn", CONN_W), ("ptype", 4), ("psn", 24), ("rsn", 24), ("req_window", 1),
    ("handle", 48), ("length", 13), ("itt_idx", POOL_W), ("ttt_idx", POOL_W), ("code", 8))
DESC_DYN = Struct(("send_t1", 32), ("retx_count", 4), ("attempt", 3), ("retry", 1),
                  ("resync", 1), ("resync_sent", 1), ("on_retx", 1),
                  ("order_hold", 1))
DESC = Struct(("st", DESC_STATIC), ("dyn", DESC_DYN), ("next", POOL_W))

ITT_STATIC = Struct(("conn", CONN_W), ("rsn", 24), ("tag", 16), ("op", 1), ("length", 13),
                    ("handle", 48), ("start_time", 32))
ITT_DYN = Struct(("state", 3), ("status", 3), ("code", 8), ("psn", 24), ("attempt", 3),
                 ("desc_idx", POOL_W), ("data_received", 1), ("received_length", 13),
                 ("due", 32))
ITT = Struct(("st", ITT_STATIC), ("dyn", ITT_DYN), ("q_next", POOL_W), ("rsn_next", POOL_W))

TTT_STATIC = Struct(("conn", CONN_W), ("op", 1), ("rsn", 24), ("psn", 24), ("itt_idx", POOL_W),
                    ("length", 13), ("handle", 48), ("attempt", 3), ("start_time", 32),
                    ("atag", 8))
TTT_DYN = Struct(("state", 3), ("nack_kind", 3), ("code", 8), ("delay", 16),
                 ("reply_handle", 48), ("reply_length", 13), ("desc_idx", POOL_W), ("due", 32),
                 ("nack_sent", 1))
TTT = Struct(("st", TTT_STATIC), ("dyn", TTT_DYN), ("nack_next", POOL_W), ("nack_prev", POOL_W),
             ("work_next", POOL_W), ("list_next", POOL_W), ("list_prev", POOL_W))

HDR_DATA = Struct(
    ("ptype", 4), ("retry", 1), ("attempt", 3), ("dst_conn", 16), ("src_conn", 16),
    ("psn", 24), ("rsn", 24), ("itt_idx", 16), ("t1", 32), ("length", 16), ("handle", 48),
    ("req_window", 1), ("nack_kind", 3), ("code", 8), ("delay", 16), ("reserved", 28))
HDR_ACK = Struct(
    ("ptype", 4), ("retry_valid", 1), ("retry_attempt", 3), ("dst_conn", 16), ("src_conn", 16),
    ("rcv_base", 24), ("ack_base", 24), ("req_base", 24), ("echo_t1", 32), ("residence", 32),
    ("retry_psn", 24), ("req_bitmap", 32), ("reserved", 24))

PARAMS = Struct(
    ("ack_count", 8), ("ack_timeout_ns", 24), ("reorder_window_ns", 24), ("rto_min_ns", 24),
    ("probe_min_ns", 24), ("retx_limit", 4), ("lost_nack_timeout_ns", 24),
    ("reclaim_timeout_ns", 32), ("desc_req_reserve", POOL_W + 1),
    ("itt_push_reserve", POOL_W + 1), ("ttt_order_reserve", POOL_W + 1))

RUE_RES = Struct(("conn", CONN_W), ("gen", 8), ("state", 128), ("cwnd", 24), ("pace", 24),
                 ("paced", 1))
CWND_ONE = 1 << 16

ARM = Struct(("order", 16), ("id", CONN_W + 2), ("cancel", 1), ("deadline", 64))
ERRQ = Struct(("code", 4), ("conn", CONN_W), ("psn", 24), ("rsn", 24), ("stamp", 32))

# Enumerations
PT_PUSH, PT_PULL_REQ, PT_PULL_DATA, PT_RESYNC = 1, 2, 3, 4
PT_NACK, PT_NACK_QUERY, PT_BACK, PT_EACK = 5, 6, 7, 8
ACK_CLASS = {PT_NACK, PT_NACK_QUERY, PT_BACK, PT_EACK}

NK_OUT_OF_WINDOW, NK_RNR, NK_CIE, NK_ORDER_WAIT, NK_NONE_PENDING = 0, 1, 2, 3, 4

ITT_QUEUED, ITT_SENT, ITT_RNR_WAIT, ITT_RESYNC_WAIT, ITT_COMPLETE = 0, 1, 2, 3, 4
TTT_NACKED, TTT_PULL_QUEUED, TTT_PULL_SENT = 3, 5, 6

CONN_ACTIVE = 1
OP_PUSH, OP_PULL = 0, 1
TK_RETX = 0
TK_RNR = 1

CNT_RETRANSMIT, CNT_NACK_SENT, CNT_RESYNC_SENT, CNT_TX_PACKETS = 7, 8, 10, 12
EQ_RESYNC_SENT = 3
