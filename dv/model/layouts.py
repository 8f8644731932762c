"""Bit layouts of the ULP structs and wire headers"""

from types import SimpleNamespace

# Operations, statuses and answer kinds
OP_PUSH = 0
OP_PULL = 1

ST_SUCCESS = 0
ST_CIE = 1
ST_RETRY_EXHAUSTED = 2
ST_RECLAIMED = 3
ST_TORN_DOWN = 4
ST_NOT_ACTIVE = 5
STATUS_NAMES = {
    ST_SUCCESS: "SUCCESS",
    ST_CIE: "CIE",
    ST_RETRY_EXHAUSTED: "RETRY_EXHAUSTED",
    ST_RECLAIMED: "RECLAIMED",
    ST_TORN_DOWN: "TORN_DOWN",
    ST_NOT_ACTIVE: "NOT_ACTIVE",
}

RSP_SUCCESS = 0
RSP_RNR = 1
# RNR retries of one push; the NACK of the last attempt ends the push
RNR_RETRY_LIMIT = 7
RSP_CIE = 2

# Packet types and NACK kinds
PT_PUSH = 1
PT_PULL_REQ = 2
PT_PULL_DATA = 3
PT_RESYNC = 4
PT_NACK = 5
PT_NACK_QUERY = 6
PT_BACK = 7
PT_EACK = 8
PACKET_NAMES = {
    PT_PUSH: "PUSH",
    PT_PULL_REQ: "PULL_REQ",
    PT_PULL_DATA: "PULL_DATA",
    PT_RESYNC: "RESYNC",
    PT_NACK: "NACK",
    PT_NACK_QUERY: "NACK_QUERY",
    PT_BACK: "BACK",
    PT_EACK: "EACK",
}

NK_OUT_OF_WINDOW = 0
NK_RNR = 1
NK_CIE = 2
NK_ORDER_WAIT = 3
NK_NONE_PENDING = 4

# Connection states
CONN_IDLE = 0
CONN_ACTIVE = 1
CONN_RECLAIMING = 2
CONN_ERROR = 3

# Sequence numbers
SEQ_BITS = 24
SEQ_MOD = 1 << SEQ_BITS
SEQ_HALF = 1 << (SEQ_BITS - 1)
TIME_MOD = 1 << 32
TIME_HALF = 1 << 31
DATA_WINDOW = 128
REQ_WINDOW = 32
MAX_LENGTH = 4096


def seq_distance(later, earlier):
    """Return (later - earlier) mod 2^24."""
    return (later - earlier) % SEQ_MOD


def seq_before(a, b):
    """True when a is before b in serial order."""
    return 0 < (b - a) % SEQ_MOD < SEQ_HALF


def seq_before_eq(a, b):
    return a == b or seq_before(a, b)


def time_before_eq(a, b):
    """True when 32-bit time a is at or before b in serial order."""
    return (b - a) % TIME_MOD < TIME_HALF


class Layout:
    """Packed struct with the first field at the most significant end."""

    def __init__(self, name, width, fields):
        self.name = name
        self.width = width
        self.fields = []
        covered = 0
        for field, msb, lsb in fields:
            size = msb - lsb + 1
            self.fields.append((field, lsb, (1 << size) - 1))
            covered += size
        assert covered == width, f"{name}: fields cover {covered} of {width} bits"

    def pack(self, **values):
        word = 0
        for field, lsb, mask in self.fields:
            value = values.pop(field, 0)
            assert 0 <= value <= mask, f"{self.name}.{field} = {value:#x} does not fit"
            word |= value << lsb
        assert not values, f"{self.name}: unknown fields {sorted(values)}"
        return word

    def unpack(self, word):
        return SimpleNamespace(**{field: (word >> lsb) & mask for field, lsb, mask in self.fields})


REQ = Layout("ulp_req_t", 89, [
    ("conn", 88, 78),
    ("op", 77, 77),
    ("length", 76, 64),
    ("handle", 63, 16),
    ("tag", 15, 0),
])

DLV = Layout("ulp_dlv_t", 143, [
    ("conn", 142, 132),
    ("op", 131, 131),
    ("rsn", 130, 107),
    ("psn", 106, 83),
    ("length", 82, 70),
    ("handle", 69, 22),
    ("ttt_idx", 21, 9),
    ("atag", 8, 1),
    ("retry", 0, 0),
])

RSP = Layout("ulp_rsp_t", 108, [
    ("ttt_idx", 107, 95),
    ("atag", 94, 87),
    ("kind", 86, 85),
    ("rnr_delay", 84, 69),
    ("code", 68, 61),
    ("handle", 60, 13),
    ("length", 12, 0),
])

CPL = Layout("ulp_cpl_t", 76, [
    ("conn", 75, 65),
    ("op", 64, 64),
    ("tag", 63, 48),
    ("rsn", 47, 24),
    ("status", 23, 21),
    ("code", 20, 13),
    ("length", 12, 0),
])

HDR_DATA = Layout("hdr_data_t", 256, [
    ("ptype", 255, 252),
    ("retry", 251, 251),
    ("attempt", 250, 248),
    ("dst_conn", 247, 232),
    ("src_conn", 231, 216),
    ("psn", 215, 192),
    ("rsn", 191, 168),
    ("itt_idx", 167, 152),
    ("t1", 151, 120),
    ("length", 119, 104),
    ("handle", 103, 56),
    ("req_window", 55, 55),
    ("nack_kind", 54, 52),
    ("code", 51, 44),
    ("delay", 43, 28),
    ("reserved", 27, 0),
])

HDR_ACK = Layout("hdr_ack_t", 256, [
    ("ptype", 255, 252),
    ("retry_valid", 251, 251),
    ("retry_attempt", 250, 248),
    ("dst_conn", 247, 232),
    ("src_conn", 231, 216),
    ("rcv_base", 215, 192),
    ("ack_base", 191, 168),
    ("req_base", 167, 144),
    ("echo_t1", 143, 112),
    ("residence", 111, 80),
    ("retry_psn", 79, 56),
    ("req_bitmap", 55, 24),
    ("reserved", 23, 0),
])

HDR_EACK_EXT = Layout("hdr_eack_ext_t", 256, [
    ("rcv_bitmap", 255, 128),
    ("ack_bitmap", 127, 0),
])

TX_USER = Layout("tx_tuser", 64, [
    ("zero", 63, 61),
    ("length", 60, 48),
    ("handle", 47, 0),
])

# Fields each data-layout type may carry; all others must be zero
DATA_FIELDS = {
    PT_PUSH: {"retry", "attempt", "psn", "rsn", "itt_idx", "t1", "length", "handle"},
    PT_PULL_REQ: {"psn", "rsn", "itt_idx", "t1", "length", "handle", "req_window"},
    PT_PULL_DATA: {"psn", "rsn", "itt_idx", "t1", "length", "handle", "code"},
    PT_RESYNC: {"psn", "rsn", "itt_idx", "req_window", "t1", "code"},
    PT_NACK_QUERY: {"psn"},
}

NACK_FIELDS = {
    NK_OUT_OF_WINDOW: {"nack_kind", "psn", "req_window"},
    NK_RNR: {"nack_kind", "psn", "rsn", "itt_idx", "attempt", "delay"},
    NK_CIE: {"nack_kind", "psn", "rsn", "itt_idx", "attempt", "code"},
    NK_ORDER_WAIT: {"nack_kind", "psn", "rsn", "itt_idx", "attempt", "req_window", "code"},
    NK_NONE_PENDING: {"nack_kind", "psn"},
}

ALWAYS_FIELDS = {"ptype", "dst_conn", "src_conn"}


def beats_of(ptype):
    """Beats a packet of this type has, or None for an unknown type."""
    if ptype == PT_EACK:
        return 2
    if PT_PUSH <= ptype <= PT_BACK:
        return 1
    return None
