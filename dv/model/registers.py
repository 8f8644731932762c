"""Register map"""

from dataclasses import dataclass

ID = 0x0000
VERSION = 0x0004
CONFIG = 0x0008
STATUS = 0x000C
CONTROL = 0x0010
CMD_PEER = 0x0100
CMD_FLAGS = 0x0104
CMD_CWND = 0x0108
CMD_FABRIC_TARGET = 0x010C
CMD_ENDPOINT_TARGET = 0x0110
COMMAND = 0x0114
RES_CTL = 0x0120
RES_NEXT_PSN = 0x0124
RES_NEXT_REQ_PSN = 0x0128
RES_PEER_RCV_BASE = 0x012C
RES_PEER_ACK_BASE = 0x0130
RES_PEER_REQ_BASE = 0x0134
RES_RCV_BASE = 0x0138
RES_ACK_BASE = 0x013C
RES_REQ_BASE = 0x0140
CMD_SEND_PSN = 0x0150
CMD_SEND_REQ_PSN = 0x0154
CMD_RECV_PSN = 0x0158
CMD_RECV_REQ_PSN = 0x015C
ACK_COUNT = 0x0200
ACK_TIMEOUT = 0x0204
REORDER_WINDOW = 0x0208
RTO_MIN = 0x020C
PROBE_MIN = 0x0210
RETX_LIMIT = 0x0214
LOST_NACK_TIMEOUT = 0x0218
RECLAIM_TIMEOUT = 0x021C
DESC_REQ_RESERVE = 0x0220
ITT_PUSH_RESERVE = 0x0224
TTT_ORDER_RESERVE = 0x0228
RUE_CWND_MIN = 0x0300
RUE_CWND_MAX = 0x0304
RUE_INCREASE = 0x0308
RUE_GAIN = 0x030C
RUE_FLAGS = 0x0310
DESC_LEVEL = 0x0400
ITT_LEVEL = 0x0404
TTT_LEVEL = 0x0408
ERRQ_COUNT = 0x0500
ERRQ_CTRL = 0x0504
ERRQ_POP = 0x0508
ERRQ_DATA0 = 0x0510
ERRQ_DATA1 = 0x0514
ERRQ_DATA2 = 0x0518
ERRQ_DATA3 = 0x051C
CNT_BASE = 0x0600

ID_VALUE = 0x49535A00
VERSION_VALUE = 0x00010000

OPCODE_SETUP = 1
OPCODE_MODIFY = 2
OPCODE_TEARDOWN = 3
OPCODE_READ = 4
COMMAND_ERROR = 1 << 30
COMMAND_BUSY = 1 << 31

ERRQ_DEPTH = 64
ERRQ_IRQ_ENABLE = 1
ERRQ_OVERFLOW = 2

EQ_RETRY_LIMIT = 1
EQ_RECLAIMED = 2
EQ_RESYNC_SENT = 3
EQ_RESYNC_RECEIVED = 4
EQ_RESYNC_FAILED = 5

CNT_RX_DROP_NO_SLOT = 0
CNT_RX_DROP_NO_TTT = 1
CNT_RX_DROP_BAD_CONN = 2
CNT_RX_DROP_ORDER = 3
CNT_RX_DUPLICATE = 4
CNT_RX_OUT_OF_WINDOW = 5
CNT_STALE_ANSWER = 6
CNT_RETRANSMIT = 7
CNT_NACK_SENT = 8
CNT_NACK_RECEIVED = 9
CNT_RESYNC_SENT = 10
CNT_RESYNC_RECEIVED = 11
CNT_TX_PACKETS = 12
CNT_RX_PACKETS = 13
CNT_STALE_RATE = 14
CNT_STALE_TIMER = 15
NUM_COUNTERS = 16
COUNTER_NAMES = [
    "RX_DROP_NO_SLOT", "RX_DROP_NO_TTT", "RX_DROP_BAD_CONN", "RX_DROP_ORDER",
    "RX_DUPLICATE", "RX_OUT_OF_WINDOW", "STALE_ANSWER", "RETRANSMIT",
    "NACK_SENT", "NACK_RECEIVED", "RESYNC_SENT", "RESYNC_RECEIVED",
    "TX_PACKETS", "RX_PACKETS", "STALE_RATE", "STALE_TIMER",
]


def counter_address(index):
    return CNT_BASE + 4 * index


@dataclass(frozen=True)
class Register:
    offset: int
    name: str
    access: str
    reset: int
    mask: int


@dataclass(frozen=True)
class Field:
    """A field as the C header names it: ISZ_<register>_<name>_SHIFT and _MASK."""
    register: str
    name: str
    shift: int
    width: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.shift

    @property
    def prefix(self):
        return f"ISZ_{self.register}_{self.name}" if self.name else f"ISZ_{self.register}"


# A whole-word value has an empty field name
FIELDS = [
    Field("VERSION", "MINOR", 0, 16),
    Field("VERSION", "MAJOR", 16, 16),
    Field("CONFIG", "CONNS", 0, 16),
    Field("CONFIG", "POOL", 16, 16),
    Field("STATUS", "INIT_DONE", 0, 1),
    Field("CONTROL", "CNT_CLEAR", 0, 1),
    Field("CMD_PEER", "CONN", 0, 16),
    Field("CMD_FLAGS", "ORDERED", 0, 1),
    Field("CMD_CWND", "", 0, 24),
    Field("CMD_FABRIC_TARGET", "", 0, 14),
    Field("CMD_ENDPOINT_TARGET", "", 0, 14),
    Field("COMMAND", "OPCODE", 0, 3),
    Field("COMMAND", "CONN", 16, 11),
    Field("COMMAND", "ERROR", 30, 1),
    Field("COMMAND", "BUSY", 31, 1),
    Field("RES_CTL", "STATE", 0, 2),
    Field("RES_CTL", "ORDERED", 4, 1),
    Field("RES_CTL", "GEN", 8, 8),
    Field("RES_CTL", "PEER", 16, 16),
    Field("PSN", "", 0, 24),
    Field("CMD_SEND_PSN", "", 0, 24),
    Field("CMD_SEND_REQ_PSN", "", 0, 24),
    Field("CMD_RECV_PSN", "", 0, 24),
    Field("CMD_RECV_REQ_PSN", "", 0, 24),
    Field("ACK_COUNT", "", 0, 8),
    Field("ACK_TIMEOUT", "", 0, 24),
    Field("REORDER_WINDOW", "", 0, 24),
    Field("RTO_MIN", "", 0, 24),
    Field("PROBE_MIN", "", 0, 24),
    Field("RETX_LIMIT", "", 0, 4),
    Field("LOST_NACK_TIMEOUT", "", 0, 24),
    Field("RECLAIM_TIMEOUT", "", 0, 32),
    Field("RESERVE", "", 0, 14),
    Field("RUE_CWND_MIN", "", 0, 24),
    Field("RUE_CWND_MAX", "", 0, 24),
    Field("RUE_INCREASE", "ADDITIVE", 0, 16),
    Field("RUE_INCREASE", "MAX_DECREASE", 16, 16),
    Field("RUE_GAIN", "FABRIC", 0, 16),
    Field("RUE_GAIN", "ENDPOINT", 16, 16),
    Field("RUE_FLAGS", "ONCE_PER_RTT", 0, 1),
    Field("LEVEL", "", 0, 14),
    Field("ERRQ_COUNT", "", 0, 7),
    Field("ERRQ_CTRL", "IRQ_ENABLE", 0, 1),
    Field("ERRQ_CTRL", "OVERFLOW", 1, 1),
    Field("ERRQ_DATA0", "CODE", 0, 4),
    Field("ERRQ_DATA0", "CONN", 16, 11),
    Field("ERRQ_DATA1", "PSN", 0, 24),
    Field("ERRQ_DATA2", "RSN", 0, 24),
    Field("ERRQ_DATA3", "STAMP", 0, 32),
]

# Registers whose field the header gives once for the group
SHARED_FIELD = {
    "RES_NEXT_PSN": "PSN", "RES_NEXT_REQ_PSN": "PSN", "RES_PEER_RCV_BASE": "PSN",
    "RES_PEER_ACK_BASE": "PSN", "RES_PEER_REQ_BASE": "PSN", "RES_RCV_BASE": "PSN",
    "RES_ACK_BASE": "PSN", "RES_REQ_BASE": "PSN",
    "DESC_REQ_RESERVE": "RESERVE", "ITT_PUSH_RESERVE": "RESERVE", "TTT_ORDER_RESERVE": "RESERVE",
    "DESC_LEVEL": "LEVEL", "ITT_LEVEL": "LEVEL", "TTT_LEVEL": "LEVEL",
}


def fields_of(name):
    """The fields of one register, by its name in the register map."""
    group = SHARED_FIELD.get(name, name)
    return [f for f in FIELDS if f.register == group]


@dataclass(frozen=True)
class Config:
    conns: int

    @property
    def pool(self):
        return self.conns * 4

    @property
    def push_reserve(self):
        return self.pool // 8

    @property
    def pull_credits(self):
        return self.pool - self.push_reserve

    @property
    def init_bound(self):
        return 9000 if self.conns == 2048 else 1200


CFG_C256 = Config(256)
CFG_DEFAULT = Config(2048)


def register_map(cfg):
    """Every mapped register with its access, reset value and writable mask."""
    pool = cfg.pool
    regs = [
        Register(ID, "ID", "RO", ID_VALUE, 0),
        Register(VERSION, "VERSION", "RO", VERSION_VALUE, 0),
        Register(CONFIG, "CONFIG", "RO", (pool << 16) | cfg.conns, 0),
        Register(STATUS, "STATUS", "RO", 1, 0),
        Register(CONTROL, "CONTROL", "WO", 0, 0),
        Register(CMD_PEER, "CMD_PEER", "RW", 0, 0xFFFF),
        Register(CMD_FLAGS, "CMD_FLAGS", "RW", 0, 0x1),
        Register(CMD_CWND, "CMD_CWND", "RW", 0, 0xFFFFFF),
        Register(CMD_FABRIC_TARGET, "CMD_FABRIC_TARGET", "RW", 0, 0x3FFF),
        Register(CMD_ENDPOINT_TARGET, "CMD_ENDPOINT_TARGET", "RW", 0, 0x3FFF),
        Register(COMMAND, "COMMAND", "CMD", 0, 0),
        Register(RES_CTL, "RES_CTL", "RO", 0, 0),
        Register(RES_NEXT_PSN, "RES_NEXT_PSN", "RO", 0, 0),
        Register(RES_NEXT_REQ_PSN, "RES_NEXT_REQ_PSN", "RO", 0, 0),
        Register(RES_PEER_RCV_BASE, "RES_PEER_RCV_BASE", "RO", 0, 0),
        Register(RES_PEER_ACK_BASE, "RES_PEER_ACK_BASE", "RO", 0, 0),
        Register(RES_PEER_REQ_BASE, "RES_PEER_REQ_BASE", "RO", 0, 0),
        Register(RES_RCV_BASE, "RES_RCV_BASE", "RO", 0, 0),
        Register(RES_ACK_BASE, "RES_ACK_BASE", "RO", 0, 0),
        Register(RES_REQ_BASE, "RES_REQ_BASE", "RO", 0, 0),
        Register(CMD_SEND_PSN, "CMD_SEND_PSN", "RW", 0, 0xFFFFFF),
        Register(CMD_SEND_REQ_PSN, "CMD_SEND_REQ_PSN", "RW", 0, 0xFFFFFF),
        Register(CMD_RECV_PSN, "CMD_RECV_PSN", "RW", 0, 0xFFFFFF),
        Register(CMD_RECV_REQ_PSN, "CMD_RECV_REQ_PSN", "RW", 0, 0xFFFFFF),
        Register(ACK_COUNT, "ACK_COUNT", "RW", 8, 0xFF),
        Register(ACK_TIMEOUT, "ACK_TIMEOUT", "RW", 2000, 0xFFFFFF),
        Register(REORDER_WINDOW, "REORDER_WINDOW", "RW", 4000, 0xFFFFFF),
        Register(RTO_MIN, "RTO_MIN", "RW", 20000, 0xFFFFFF),
        Register(PROBE_MIN, "PROBE_MIN", "RW", 10000, 0xFFFFFF),
        Register(RETX_LIMIT, "RETX_LIMIT", "RW", 7, 0xF),
        Register(LOST_NACK_TIMEOUT, "LOST_NACK_TIMEOUT", "RW", 50000, 0xFFFFFF),
        Register(RECLAIM_TIMEOUT, "RECLAIM_TIMEOUT", "RW", 10_000_000, 0xFFFFFFFF),
        Register(DESC_REQ_RESERVE, "DESC_REQ_RESERVE", "RW", pool // 8, 0x3FFF),
        Register(ITT_PUSH_RESERVE, "ITT_PUSH_RESERVE", "RW", pool // 8, 0x3FFF),
        Register(TTT_ORDER_RESERVE, "TTT_ORDER_RESERVE", "RW", pool // 4, 0x3FFF),
        Register(RUE_CWND_MIN, "RUE_CWND_MIN", "RW", 1024, 0xFFFFFF),
        Register(RUE_CWND_MAX, "RUE_CWND_MAX", "RW", 8_388_608, 0xFFFFFF),
        Register(RUE_INCREASE, "RUE_INCREASE", "RW", (32768 << 16) | 4096, 0xFFFFFFFF),
        Register(RUE_GAIN, "RUE_GAIN", "RW", (1342 << 16) | 671, 0xFFFFFFFF),
        Register(RUE_FLAGS, "RUE_FLAGS", "RW", 1, 0x1),
        Register(DESC_LEVEL, "DESC_LEVEL", "RO", pool, 0),
        Register(ITT_LEVEL, "ITT_LEVEL", "RO", pool, 0),
        Register(TTT_LEVEL, "TTT_LEVEL", "RO", pool, 0),
        Register(ERRQ_COUNT, "ERRQ_COUNT", "RO", 0, 0),
        Register(ERRQ_CTRL, "ERRQ_CTRL", "CTRL", 0, 0),
        Register(ERRQ_POP, "ERRQ_POP", "POP", 0, 0),
        Register(ERRQ_DATA0, "ERRQ_DATA0", "RO", 0, 0),
        Register(ERRQ_DATA1, "ERRQ_DATA1", "RO", 0, 0),
        Register(ERRQ_DATA2, "ERRQ_DATA2", "RO", 0, 0),
        Register(ERRQ_DATA3, "ERRQ_DATA3", "RO", 0, 0),
    ]
    regs += [Register(counter_address(i), f"CNT{i}", "RO", 0, 0) for i in range(NUM_COUNTERS)]
    return regs


def rate_update_spare(offset):
    """Words of the rate-update range past the five parameter registers."""
    return 0x0314 <= offset <= 0x03FC


def is_mapped(cfg, offset):
    offset &= 0xFFFC
    if rate_update_spare(offset):
        return True
    return any(reg.offset == offset for reg in register_map(cfg))


def unmapped_samples(cfg):
    """Unmapped word offsets, one from each hole of the map and its edges."""
    samples = [
        0x0014, 0x0080, 0x00FC, 0x0118, 0x011C, 0x0144, 0x014C, 0x0160, 0x01FC, 0x022C, 0x02FC,
        0x040C, 0x04FC, 0x050C, 0x0520, 0x05FC, 0x0640, 0x0700, 0x1000, 0x8000, 0xFFFC,
    ]
    for offset in samples:
        assert not is_mapped(cfg, offset)
    return samples
