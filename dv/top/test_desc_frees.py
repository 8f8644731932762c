"""Descriptor frees behind an unreported packet"""

import random
import sys
import warnings
from pathlib import Path
from types import SimpleNamespace

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402
from model.transport import Delivery  # noqa: E402

from env.agents import make_packet  # noqa: E402
from env.harness import known_issue, run_harness  # noqa: E402
from test_findings import set_params  # noqa: E402
from test_lossy import Peer  # noqa: E402
from test_review import wait_state, wait_until  # noqa: E402
from test_sender_recovery import (CYCLE_NS, PARAM_MAX, TIMER_SLACK_NS, ack, connect,  # noqa: E402
                                  deliver, delivered, end_checks, nack, push, sent, since, start,
                                  succeeds, txn_of, wait_completed, wait_cycles)
from test_top import CFG  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

# Cycles the block may take to free what an ACK reports
FREE_CYCLES = 2000

# Order-wait hold of the ordered case, the RTO_MIN it runs with
HOLD_NS = 10_000


# Shared steps


async def quiet_start(dut, seed, **params):
    """Start with every loss timer at its maximum, so nothing is found lost."""
    env, rx = await start(dut, seed)
    timers = dict(rto_min=PARAM_MAX, probe_min=PARAM_MAX, lost_nack_timeout=PARAM_MAX,
                  reorder_window=PARAM_MAX)
    timers.update(params)
    await set_params(env, **timers)
    return env, rx


def bits(offsets):
    return sum(1 << offset for offset in offsets)


def peer_ack(peer, rcv_base, ack_base, echo_t1, rcv_bitmap=0, ack_bitmap=0, req_base=0,
           req_bitmap=0):
    """An ACK from the peer that also carries a request-window bitmap."""
    packet = ack(peer, rcv_base, ack_base, echo_t1, rcv_bitmap=rcv_bitmap, ack_bitmap=ack_bitmap,
                 req_base=req_base % lay.SEQ_MOD)
    if not req_bitmap:
        return packet
    fields = vars(lay.HDR_ACK.unpack(packet.beats[0]))
    fields["req_bitmap"] = req_bitmap
    return make_packet([lay.HDR_ACK.pack(**fields)] + packet.beats[1:])


async def check_free(env, expected, text, register=reg.DESC_LEVEL, name="DESC_LEVEL"):
    """Wait for the block to act on what it was told, then read a pool level."""
    await wait_cycles(env, FREE_CYCLES)
    level = await env.regs["u"].read_ok(register)
    cocotb.log.info("%s: %s %d, expected %d of %d", text, name, level, expected, CFG.pool)
    env.model.check(level == expected, f"{text}: {name} {level} {FREE_CYCLES} cycles after the "
                    f"report, expected {expected} ({CFG.pool - expected} in use)")
    return level


def copies(env, conn, ptype, psn):
    return [cycle for packet, cycle in sent(env, conn, ptype, psn)]


def check_sent_once(env, conn, ptype, psns, text):
    again = {psn: cycles for psn in psns if len(cycles := copies(env, conn, ptype, psn)) != 1}
    env.model.check(not again, f"{text}: {lay.PACKET_NAMES[ptype]} copies (PSN: cycles) {again}, "
                    "expected one each")


async def acknowledge_pushes(env, rx, peer, pushes, text, left=0):
    """Acknowledge every push and wait for the completions, then for only the descriptors of
    other connections (left) in use."""
    for packet, _ in pushes:
        if not txn_of(env, peer, packet).deliveries:
            delivered(env, peer, packet)
    txns = [succeeds(env, peer, packet) for packet, _ in pushes]
    end = pushes[-1][0].header.psn + 1
    await deliver(env, rx, [ack(peer, end, end, pushes[-1][0].header.t1)],
                  f"ACK of all {len(pushes)} pushes")
    await wait_completed(env, txns, text)
    await check_free(env, CFG.pool - left, f"{text}, all acknowledged")


def answer_pull(env, peer, request, length, data_psn):
    """Pull data for a pull of the block, the test being the peer's target ULP."""
    pull = txn_of(env, peer, request)
    pull.deliveries.append(Delivery(env.loop.cycle, env.loop.now_ns(), 0, 0, 0, request.header.psn))
    pull.expected = (lay.ST_SUCCESS, 0, length)
    packet = peer.header(lay.PT_PULL_DATA, psn=data_psn, rsn=pull.rsn,
                         itt_idx=request.header.itt_idx, length=length,
                         handle=env.rng.getrandbits(48))
    return pull, packet


# Initiator side


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_many_unreported_ahead(dut):
    """Ten pushes reported received behind ten unreported ones give their descriptors back."""
    env, rx = await quiet_start(dut, 7101)
    text = "pushes 10 to 19 reported behind 10 unreported"
    peer = await connect(env, 60)
    pushes = await push(env, peer, 20)
    base = pushes[0][0].header.psn
    for packet, _ in pushes[10:]:
        delivered(env, peer, packet)
    await deliver(env, rx, [ack(peer, base, base, pushes[-1][0].header.t1,
                                rcv_bitmap=bits(range(10, 20)))],
                  f"EACK with rcv_base {base} and bits 10 to 19")
    await check_free(env, CFG.pool - 10, text)

    # Acknowledge every push
    await acknowledge_pushes(env, rx, peer, pushes, text)
    check_sent_once(env, peer.conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], text)
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reported_between_holes(dut):
    """Every other push of 16 reported received gives exactly those eight back."""
    env, rx = await quiet_start(dut, 7102)
    text = "odd pushes of 16 reported"
    peer = await connect(env, 61)
    pushes = await push(env, peer, 16)
    base = pushes[0][0].header.psn
    odd = range(1, 16, 2)
    for index in odd:
        delivered(env, peer, pushes[index][0])
    await deliver(env, rx, [ack(peer, base, base, pushes[-1][0].header.t1, rcv_bitmap=bits(odd))],
                  f"EACK with rcv_base {base} and the odd bits 1 to 15")
    await check_free(env, CFG.pool - 8, text)

    # Acknowledge every push
    await acknowledge_pushes(env, rx, peer, pushes, text)
    check_sent_once(env, peer.conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], text)
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_both_windows_behind_pull_request(dut):
    """Behind an unreported pull request, pushes reported on the data window and later pull
    requests reported on the request window each give their descriptors back."""
    env, rx = await quiet_start(dut, 7103)
    conn = 62
    peer = await connect(env, conn)

    # Send the head pull request first, then pushes and two more pull requests
    initiator = env.initiator("u")
    initiator.add(conn, lay.OP_PULL, 512, env.rng.getrandbits(48))
    await wait_until(env, lambda: sent(env, conn, lay.PT_PULL_REQ), 4000, "the head pull request",
                     step=5)
    for op in (lay.OP_PUSH, lay.OP_PUSH, lay.OP_PULL, lay.OP_PUSH, lay.OP_PULL, lay.OP_PUSH,
               lay.OP_PUSH):
        initiator.add(conn, op, 256, env.rng.getrandbits(48))
    await wait_until(env, lambda: len(sent(env, conn, lay.PT_PUSH)) == 5
                     and len(sent(env, conn, lay.PT_PULL_REQ)) == 3, 20_000,
                     "five pushes and three pull requests", step=5)
    pushes = sent(env, conn, lay.PT_PUSH)
    requests = sent(env, conn, lay.PT_PULL_REQ)
    order = sorted([(cycle, lay.PACKET_NAMES[p.ptype], p.header.psn) for p, cycle in
                    pushes + requests])
    cocotb.log.info("send order (cycle, type, PSN): %s", order)
    env.model.require(order[0][1] == "PULL_REQ", f"the first packet sent is {order[0]}, expected "
                      "the head pull request")
    await check_free(env, CFG.pool - 8, "eight packets unreported")

    # Report the pushes received, not acknowledged
    base = pushes[0][0].header.psn
    end = base + len(pushes)
    last_t1 = pushes[-1][0].header.t1
    for packet, _ in pushes:
        delivered(env, peer, packet)
    await deliver(env, rx, [peer_ack(peer, end, base, last_t1)],
                  f"BACK with rcv_base {end}, ack_base {base}, req_base 0")
    await check_free(env, CFG.pool - 3, "pushes reported, three pull requests unreported")

    # Report the two later pull requests received behind the head
    await deliver(env, rx, [peer_ack(peer, end, base, last_t1, req_bitmap=bits((1, 2)))],
                  "BACK with req_base 0 and request bits 1 and 2")
    await check_free(env, CFG.pool - 1, "only the head pull request unreported")

    # Acknowledge everything, then answer the pulls
    txns = [succeeds(env, peer, packet) for packet, _ in pushes]
    await deliver(env, rx, [peer_ack(peer, end, end, last_t1, req_base=3)],
                  "ACK of the pushes and the pull requests")
    await check_free(env, CFG.pool, "everything reported")
    answers = [answer_pull(env, peer, request, 100 + 50 * index, index)
               for index, (request, _) in enumerate(requests)]
    await deliver(env, rx, [packet for _, packet in answers], "pull data of the three pulls")
    await wait_completed(env, [pull for pull, _ in answers] + txns, "the pulls and the pushes")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], "pushes")
    check_sent_once(env, conn, lay.PT_PULL_REQ, [p.header.psn for p, _ in requests],
                    "pull requests")
    env.model.assert_clean()
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reported_behind_order_wait(dut):
    """Pushes reported received behind a push held by an order-wait NACK give their descriptors
    back while it is held, and the held push is resent when its hold ends."""
    env, rx = await quiet_start(dut, 7104, rto_min=HOLD_NS)
    conn, peer_id = 63, 0x100 + 63
    await env.connect_peer(conn, peer_id, True)
    env.model.set_up("peer", peer_id, conn, True, "u")
    peer = Peer(env, conn, peer_id)
    cocotb.log.info("ordered connection %d set up with peer %#x", conn, peer_id)
    pushes = await push(env, peer, 6)
    head = pushes[0][0]
    base = head.header.psn
    for packet, _ in pushes[1:]:
        delivered(env, peer, packet)

    # Refuse the first push and report the other five held
    nack_ns, _ = await deliver(env, rx, [
        nack(peer, lay.NK_ORDER_WAIT, head, 0, code=lay.PT_PUSH),
        ack(peer, base, base, pushes[-1][0].header.t1, rcv_bitmap=bits(range(1, 6)))],
        f"NK_ORDER_WAIT NACK for PSN {base}, then EACK with bits 1 to 5")
    await check_free(env, CFG.pool - 1, "pushes 1 to 5 reported behind a held push")
    early = copies(env, conn, lay.PT_PUSH, base)[1:]
    env.model.check(not early, f"held push resent at cycles {early} during its hold")

    # Wait for the end of the hold
    await wait_until(env, lambda: len(copies(env, conn, lay.PT_PUSH, base)) >= 2,
                     int((HOLD_NS + 4 * TIMER_SLACK_NS) / 2.5), "the resend of the held push",
                     step=5)
    resend = sent(env, conn, lay.PT_PUSH, base)[1][0]
    gap = since(resend.header.t1, nack_ns % lay.TIME_MOD)
    cocotb.log.info("held push resent %d ns after the NACK arrived", gap)
    env.model.check(HOLD_NS <= gap <= HOLD_NS + TIMER_SLACK_NS, f"held push resent {gap} ns "
                    f"after the NACK, expected {HOLD_NS} to {HOLD_NS + TIMER_SLACK_NS}")

    # Take the resend and acknowledge all six
    delivered(env, peer, head)
    txns = [succeeds(env, peer, packet) for packet, _ in pushes]
    end = base + len(pushes)
    await deliver(env, rx, [ack(peer, end, end, resend.header.t1)], "ACK of all six pushes")
    await wait_completed(env, txns, "the six pushes")
    await check_free(env, CFG.pool, "all six acknowledged")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes[1:]],
                    "pushes behind the held one")
    count = len(copies(env, conn, lay.PT_PUSH, base))
    env.model.check(count == 2, f"held push sent {count} times, expected twice")
    await end_checks(env)


# Target side


async def pull_data_out(env, rx, peer, conn, count, tag_base):
    """Deliver count pull requests of 512 bytes from the peer and wait for their pull data,
    returning the pulls and the pull data sent."""
    pulls = [peer.request(lay.OP_PULL, 512, env.rng.getrandbits(48), psn, tag_base + psn)
             for psn in range(count)]
    await deliver(env, rx, [peer.header(lay.PT_PULL_REQ, psn=t.psn, rsn=t.rsn, itt_idx=t.itt_idx,
                                        length=t.length, handle=t.handle, req_window=1)
                            for t in pulls], f"{count} pull requests")
    await wait_until(env, lambda: len(sent(env, conn, lay.PT_PULL_DATA)) == count, 20_000,
                     f"{count} pull data", step=5)
    return pulls, sent(env, conn, lay.PT_PULL_DATA)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_pull_data_reported_behind_head(dut):
    """Pull data reported received behind unreported pull data gives back its descriptor and
    its TTT entry."""
    env, rx = await quiet_start(dut, 7105)
    conn = 64
    peer = await connect(env, conn)
    count = 6
    pulls, data = await pull_data_out(env, rx, peer, conn, count, 40)
    cocotb.log.info("pull data PSNs %s left at cycles %s", [p.header.psn for p, _ in data],
                    [cycle for _, cycle in data])
    await check_free(env, CFG.pool - count, "pull data unreported")
    await check_free(env, CFG.pool - count, "pull data unreported", reg.TTT_LEVEL, "TTT_LEVEL")

    # Report pull data 1 to 5 received, which also acknowledges them
    base = data[0][0].header.psn
    reported = bits(range(1, count))
    await deliver(env, rx, [ack(peer, base, base, data[-1][0].header.t1, rcv_bitmap=reported,
                                ack_bitmap=reported)],
                  f"EACK with bases {base} and bits 1 to {count - 1}")
    await check_free(env, CFG.pool - 1, "pull data 1 to 5 reported")
    await check_free(env, CFG.pool - 1, "pull data 1 to 5 reported", reg.TTT_LEVEL, "TTT_LEVEL")

    # Report the first
    end = base + count
    await deliver(env, rx, [ack(peer, end, end, data[-1][0].header.t1)], "ACK of all pull data")
    await check_free(env, CFG.pool, "all pull data reported")
    await check_free(env, CFG.pool, "all pull data reported", reg.TTT_LEVEL, "TTT_LEVEL")
    check_sent_once(env, conn, lay.PT_PULL_DATA, [p.header.psn for p, _ in data], "pull data")

    # Close the peer's pulls in the model, whose completions the test does not see
    for txn in pulls:
        txn.completion = SimpleNamespace(status=lay.ST_SUCCESS)
    await end_checks(env)


# Mixed reports on several connections

DATA = (lay.PT_PUSH, lay.PT_PULL_DATA)
REQUEST = (lay.PT_PULL_REQ,)


def base_and_bitmap(psns):
    base = 0
    while base in psns:
        base += 1
    return base, bits(psn - base for psn in psns if psn > base)


class Flow:
    """What the block sent on one connection and what its peer has reported received."""

    def __init__(self, env, peer):
        self.env = env
        self.peer = peer
        self.received = {DATA: set(), REQUEST: set()}
        self.acknowledged = set()
        self.last = None

    def packets(self, window):
        found = [item for ptype in window for item in sent(self.env, self.peer.conn, ptype)]
        return sorted(found, key=lambda item: item[1])

    def unreported(self, window):
        return [p.header.psn for p, _ in self.packets(window)
                if p.header.psn not in self.received[window]]

    def in_use(self):
        return len(self.unreported(DATA)) + len(self.unreported(REQUEST))

    def pull_data_in_use(self):
        return sum(1 for p, _ in self.packets(DATA)
                   if p.ptype == lay.PT_PULL_DATA and p.header.psn not in self.received[DATA])

    def receive(self, window, psns):
        """Mark PSNs received, and pull data also acknowledged, as its initiator does."""
        self.received[window].update(psns)
        if window is DATA:
            self.acknowledged.update(p.header.psn for p, _ in self.packets(DATA)
                                     if p.ptype == lay.PT_PULL_DATA and p.header.psn in psns)

    def report(self):
        rcv_base, rcv_bitmap = base_and_bitmap(self.received[DATA])
        ack_base, ack_bitmap = base_and_bitmap(self.acknowledged)
        req_base, req_bitmap = base_and_bitmap(self.received[REQUEST])
        echo = self.packets(DATA + REQUEST)[-1][0].header.t1
        return peer_ack(self.peer, rcv_base, ack_base, echo, rcv_bitmap=rcv_bitmap,
                        ack_bitmap=ack_bitmap, req_base=req_base, req_bitmap=req_bitmap)


async def report_round(env, rx, rng, flows, text):
    """Report a random part of what is unreported on every connection, in one burst of ACKs."""
    packets = []
    for flow in flows:
        for window in (DATA, REQUEST):
            waiting = flow.unreported(window)
            flow.receive(window, set(rng.sample(waiting, rng.randint(0, (len(waiting) + 1) // 2))))
        fresh = flow.report()
        packets.append(fresh)

        # Repeat the previous report now and then, as a reordering network would
        if flow.last is not None and rng.random() < 0.5:
            packets.append(flow.last)
        flow.last = fresh
        cocotb.log.info("%s: connection %d reported data PSNs %s, request PSNs %s", text,
                        flow.peer.conn, sorted(flow.received[DATA]),
                        sorted(flow.received[REQUEST]))
    rng.shuffle(packets)
    await deliver(env, rx, packets, f"{text}: {len(packets)} ACKs")
    await check_free(env, CFG.pool - sum(flow.in_use() for flow in flows), text)


async def send_wave(env, rng, flows, size, expected):
    """Request pushes and pulls in random order and wait until each has left."""
    order = [(flow, rng.choice((lay.OP_PUSH, lay.OP_PULL))) for flow in flows for _ in range(size)]
    rng.shuffle(order)
    for flow, op in order:
        env.initiator("u").add(flow.peer.conn, op, rng.randint(1, 1024), rng.getrandbits(48))
        expected[flow.peer.conn][op] += 1

    def all_sent():
        return all([len(sent(env, f.peer.conn, lay.PT_PUSH)),
                    len(sent(env, f.peer.conn, lay.PT_PULL_REQ))] == expected[f.peer.conn]
                   for f in flows)

    await wait_until(env, all_sent, 20_000, f"a wave of {len(order)} requests", step=5)
    cocotb.log.info("wave of %d sent, pushes and pulls per connection %s", len(order), expected)


async def report_all(env, rx, rng, flows):
    """Report and acknowledge everything, answer the block's pulls and wait for completions."""
    packets, txns = [], []
    for flow in flows:
        peer = flow.peer
        pushes = sent(env, peer.conn, lay.PT_PUSH)
        for packet, _ in pushes:
            delivered(env, peer, packet)
            txns.append(succeeds(env, peer, packet))
        for window in (DATA, REQUEST):
            flow.receive(window, {p.header.psn for p, _ in flow.packets(window)})
        flow.acknowledged = set(flow.received[DATA])
        packets.append(flow.report())
        for index, (request, _) in enumerate(sent(env, peer.conn, lay.PT_PULL_REQ)):
            pull, data = answer_pull(env, peer, request, rng.randint(0, request.header.length),
                                     peer.tx_data_psn + index)
            packets.append(data)
            txns.append(pull)
    await deliver(env, rx, packets, "ACKs of everything and the pull data")
    await wait_completed(env, txns, "every push and pull", limit_cycles=20_000)
    await check_free(env, CFG.pool, "everything reported")
    for flow in flows:
        for ptype in DATA + REQUEST:
            check_sent_once(env, flow.peer.conn, ptype,
                            [p.header.psn for p, _ in sent(env, flow.peer.conn, ptype)],
                            f"connection {flow.peer.conn}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_mixed_reports(dut):
    """Pushes and pulls on four connections, reported in random order with holes over several
    EACKs: DESC_LEVEL follows the packets in use after every step, and nothing is resent."""
    seed = 7106
    env, rx = await quiet_start(dut, seed)
    rng = random.Random(seed)
    flows = [Flow(env, await connect(env, conn)) for conn in (65, 66, 67, 68)]
    expected = {flow.peer.conn: [0, 0] for flow in flows}
    await send_wave(env, rng, flows, 8, expected)
    await check_free(env, CFG.pool - 32, "first wave unreported")
    for index in range(3):
        await report_round(env, rx, rng, flows, f"round {index + 1}")
    await send_wave(env, rng, flows, 8, expected)
    await check_free(env, CFG.pool - sum(flow.in_use() for flow in flows), "second wave sent")
    for index in range(3, 6):
        await report_round(env, rx, rng, flows, f"round {index + 1}")
    await report_all(env, rx, rng, flows)
    env.model.assert_clean()
    await end_checks(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_mixed_both_roles(dut):
    """Pull data of the block shares the data window with its pushes on two connections, and
    random reports free descriptors and TTT entries by the same count."""
    seed = 7112
    env, rx = await quiet_start(dut, seed)
    rng = random.Random(seed)
    flows = [Flow(env, await connect(env, conn)) for conn in (85, 86)]
    expected = {flow.peer.conn: [0, 0] for flow in flows}

    # Pull requests of the peer arrive 50 cycles apart while the block sends its own requests
    count = 6
    pulls = []
    for psn in range(count):
        for flow in flows:
            peer = flow.peer
            pulls.append((peer, peer.request(lay.OP_PULL, 1024, rng.getrandbits(48), psn,
                                             60 + psn)))
    for index, (peer, txn) in enumerate(pulls):
        env.feed.inject(peer.header(lay.PT_PULL_REQ, psn=txn.psn, rsn=txn.rsn,
                                    itt_idx=txn.itt_idx, length=txn.length, handle=txn.handle,
                                    req_window=1), cycle=env.loop.cycle + 100 + 50 * index)
    await send_wave(env, rng, flows, 12, expected)
    await wait_until(env, lambda: all(len(sent(env, f.peer.conn, lay.PT_PULL_DATA)) == count
                                      for f in flows), 20_000, "the pull data", step=5)
    for flow in flows:
        cocotb.log.info("connection %d data window (PSN, type): %s", flow.peer.conn,
                        [(p.header.psn, lay.PACKET_NAMES[p.ptype]) for p, _ in
                         flow.packets(DATA)])

    async def check_pull_data():
        await check_free(env, CFG.pool - sum(flow.pull_data_in_use() for flow in flows),
                         "pull data unreported", reg.TTT_LEVEL, "TTT_LEVEL")

    await check_free(env, CFG.pool - sum(flow.in_use() for flow in flows), "all sent")
    await check_pull_data()
    for index in range(4):
        await report_round(env, rx, rng, flows, f"round {index + 1}")
        await check_pull_data()
    await report_all(env, rx, rng, flows)
    await check_free(env, CFG.pool, "everything reported", reg.TTT_LEVEL, "TTT_LEVEL")

    # Close the peer's pulls in the model, whose completions the test does not see
    for _, txn in pulls:
        txn.completion = SimpleNamespace(status=lay.ST_SUCCESS)
    env.model.assert_clean()
    await end_checks(env)


# Reports that meet sends, other reports and a teardown


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_report_while_sending(dut):
    """EACKs that report the newest pushes while later pushes still leave free exactly the
    reported ones."""
    env, rx = await quiet_start(dut, 7107)
    conn, count, kept = 80, 40, 4
    peer = await connect(env, conn)
    for _ in range(count):
        env.initiator("u").add(conn, lay.OP_PUSH, 256, env.rng.getrandbits(48))

    # Report what has left so far, twice, while the rest is sent
    reported = 0
    for least in (12, 26):
        await wait_until(env, lambda: len(sent(env, conn, lay.PT_PUSH)) >= least, 20_000,
                         f"{least} pushes", step=1)
        pushes = sent(env, conn, lay.PT_PUSH)
        base = pushes[0][0].header.psn
        reported = len(pushes) - kept
        env.feed.inject(ack(peer, base, base, pushes[-1][0].header.t1,
                            rcv_bitmap=bits(range(kept, len(pushes)))))
        cocotb.log.info("EACK with bits %d to %d offered while %d of %d pushes have left", kept,
                        len(pushes) - 1, len(pushes), count)
    await wait_until(env, lambda: len(sent(env, conn, lay.PT_PUSH)) == count, 20_000,
                     f"all {count} pushes", step=5)
    pushes = sent(env, conn, lay.PT_PUSH)
    for packet, _ in pushes[kept:kept + reported]:
        delivered(env, peer, packet)
    await check_free(env, CFG.pool - count + reported, f"{reported} of {count} reported")

    # Acknowledge every push
    await acknowledge_pushes(env, rx, peer, pushes, "pushes reported while sending")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], "pushes")
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_back_to_back_reports(dut):
    """A second EACK right behind one that reports 30 pushes behind 10 unreported ones moves
    the received base, and a third fills one hole."""
    env, rx = await quiet_start(dut, 7108)
    conn, count = 81, 40
    peer = await connect(env, conn)
    pushes = await push(env, peer, count)
    base = pushes[0][0].header.psn
    t1 = pushes[-1][0].header.t1
    for packet, _ in pushes[:5] + pushes[10:]:
        delivered(env, peer, packet)
    await deliver(env, rx, [
        ack(peer, base, base, t1, rcv_bitmap=bits(range(10, count))),
        ack(peer, base + 5, base, t1, rcv_bitmap=bits(range(5, count - 5)))],
        "EACK with bits 10 to 39, then EACK with rcv_base 5")
    await check_free(env, CFG.pool - 5, "pushes 5 to 9 unreported")

    # Fill the hole at push 7
    delivered(env, peer, pushes[7][0])
    await deliver(env, rx, [ack(peer, base + 5, base, t1, rcv_bitmap=bits([2] + list(
        range(5, count - 5))))], "EACK with rcv_base 5 and push 7 received")
    await check_free(env, CFG.pool - 4, "pushes 5, 6, 8 and 9 unreported")

    # Acknowledge every push
    await acknowledge_pushes(env, rx, peer, pushes, "back-to-back reports")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], "pushes")
    await end_checks(env)


async def report_after_new_setup(env, rx, conn):
    """Set the connection up again, report 8 of 12 pushes behind four unreported ones, then
    acknowledge every push and run the end checks."""
    peer = await connect(env, conn)
    pushes = await push(env, peer, 12)
    base = pushes[0][0].header.psn
    for packet, _ in pushes[4:]:
        delivered(env, peer, packet)
    await deliver(env, rx, [ack(peer, base, base, pushes[-1][0].header.t1,
                                rcv_bitmap=bits(range(4, 12)))],
                  "EACK with bits 4 to 11 after the new set-up")
    await check_free(env, CFG.pool - 4, "four unreported after the new set-up")
    await acknowledge_pushes(env, rx, peer, pushes, "after the new set-up")
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_teardown_behind_head(dut):
    """A teardown right after an EACK that reports pushes behind unreported ones frees every
    descriptor, and the next set-up of the connection frees by the same rule."""
    env, rx = await quiet_start(dut, 7109)
    conn = 82
    peer = await connect(env, conn)
    pushes = await push(env, peer, 30)
    base = pushes[0][0].header.psn
    await deliver(env, rx, [ack(peer, base, base, pushes[-1][0].header.t1,
                                rcv_bitmap=bits(range(10, 30)))],
                  "EACK with bits 10 to 29")

    # Tear down at once
    txns = [txn_of(env, peer, packet) for packet, _ in pushes]
    env.model.tearing_down("u", conn)
    await env.regs["u"].tear_down(conn)
    await wait_state(env, "u", conn, lay.CONN_IDLE)
    env.model.tear_down("u", conn)
    env.model.tear_down("peer", peer.peer_id)
    await wait_completed(env, txns, "the torn-down pushes")
    statuses = {lay.STATUS_NAMES[t.completion.status] for t in txns}
    cocotb.log.info("torn-down pushes completed %s", statuses)
    env.model.check(statuses == {"TORN_DOWN"}, f"torn-down pushes completed {statuses}")
    await check_free(env, CFG.pool, "after the teardown")

    # Set the connection up again and report behind four unreported pushes
    await report_after_new_setup(env, rx, conn)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_second_report_passes_scan(dut):
    """An ACK that moves the received base past the pushes reported behind 20 unreported ones,
    right behind the EACK, and pushes of another connection that take the freed descriptors,
    leave exactly the unreported ones in use."""
    env, rx = await quiet_start(dut, 7113)
    first = await connect(env, 87)
    second = await connect(env, 88)
    pushes = await push(env, first, 30)
    base = pushes[0][0].header.psn
    t1 = pushes[-1][0].header.t1
    for packet, _ in pushes[:15] + pushes[20:]:
        delivered(env, first, packet)
    for _ in range(10):
        env.initiator("u").add(second.conn, lay.OP_PUSH, 256, env.rng.getrandbits(48))
    await deliver(env, rx, [
        ack(first, base, base, t1, rcv_bitmap=bits(range(20, 30))),
        ack(first, base + 15, base, t1, rcv_bitmap=bits(range(5, 15)))],
        "EACK with bits 20 to 29, then EACK with rcv_base 15")
    await wait_until(env, lambda: len(sent(env, second.conn, lay.PT_PUSH)) == 10, 20_000,
                     f"10 pushes on connection {second.conn}", step=5)
    others = sent(env, second.conn, lay.PT_PUSH)
    await check_free(env, CFG.pool - 15, "5 unreported on the first connection, 10 on the second")

    # Report the second connection's pushes behind five unreported ones
    other_base = others[0][0].header.psn
    for packet, _ in others[5:]:
        delivered(env, second, packet)
    await deliver(env, rx, [ack(second, other_base, other_base, others[-1][0].header.t1,
                                rcv_bitmap=bits(range(5, 10)))],
                  "EACK with bits 5 to 9 on the second connection")
    await check_free(env, CFG.pool - 10, "5 unreported on each connection")
    await acknowledge_pushes(env, rx, first, pushes, "first connection", left=5)
    await acknowledge_pushes(env, rx, second, others, "second connection")
    for peer, packets in ((first, pushes), (second, others)):
        check_sent_once(env, peer.conn, lay.PT_PUSH, [p.header.psn for p, _ in packets],
                        f"connection {peer.conn}")
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reclaim_behind_head(dut):
    """A reclaim while pushes are reported behind unreported ones frees every descriptor, and
    after a teardown and a new set-up the connection frees by the same rule."""
    reclaim_ns = 12_000
    env, rx = await quiet_start(dut, 7114, reclaim_timeout=reclaim_ns)
    conn = 89
    peer = await connect(env, conn)
    pushes = await push(env, peer, 30)
    base = pushes[0][0].header.psn
    for packet, _ in pushes[10:]:
        delivered(env, peer, packet)
    await deliver(env, rx, [ack(peer, base, base, pushes[-1][0].header.t1,
                                rcv_bitmap=bits(range(10, 30)))],
                  "EACK with bits 10 to 29")
    await check_free(env, CFG.pool - 10, "10 unreported before the reclaim")

    # Let the reclaim timeout pass
    env.model.may_give_up("u", conn)
    await wait_state(env, "u", conn, lay.CONN_ERROR, limit_cycles=int(4 * reclaim_ns / 2.5))
    env.model.reclaimed("u", conn)
    txns = [txn_of(env, peer, packet) for packet, _ in pushes]
    await wait_completed(env, txns, "the reclaimed pushes")
    statuses = {lay.STATUS_NAMES[t.completion.status] for t in txns}
    cocotb.log.info("reclaimed pushes completed %s", statuses)
    env.model.check(statuses == {"RECLAIMED"}, f"reclaimed pushes completed {statuses}")
    await check_free(env, CFG.pool, "after the reclaim")
    entries = [entry[:2] for entry in await env.regs["u"].error_queue()]
    env.model.check(entries == [(reg.EQ_RECLAIMED, conn)], f"error queue (code, conn) {entries}, "
                    f"expected one RECLAIMED entry for {conn}")

    # Tear down, set up again and report behind four unreported pushes
    env.model.tearing_down("u", conn)
    await env.regs["u"].tear_down(conn)
    await wait_state(env, "u", conn, lay.CONN_IDLE)
    env.model.tear_down("u", conn)
    env.model.tear_down("peer", peer.peer_id)
    await set_params(env, reclaim_timeout=10_000_000)
    await report_after_new_setup(env, rx, conn)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_report_echoing_older_push(dut):
    """An EACK that echoes the T1 of an early push, as after a lost ACK for later ones, frees
    every push it reports received, also behind unreported pushes sent after the echoed one."""
    env, rx = await quiet_start(dut, 7115)
    conn = 90
    peer = await connect(env, conn)
    pushes = await push(env, peer, 20)
    base = pushes[0][0].header.psn
    reported = [10, 12] + list(range(14, 20))
    for index in reported:
        delivered(env, peer, pushes[index][0])
    await deliver(env, rx, [ack(peer, base, base, pushes[10][0].header.t1,
                                rcv_bitmap=bits(reported))],
                  "EACK with bits 10, 12 and 14 to 19, echoing the T1 of push 10")
    await check_free(env, CFG.pool - 12, "pushes 0 to 9, 11 and 13 unreported")
    await acknowledge_pushes(env, rx, peer, pushes, "EACK echoing push 10")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], "pushes")
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_pull_data_report_echoing_older(dut):
    """The same for pull data of the block: an EACK that echoes the T1 of early pull data frees
    every pull data it reports received, with its TTT entry."""
    env, rx = await quiet_start(dut, 7116)
    conn = 91
    peer = await connect(env, conn)
    count = 8
    pulls, data = await pull_data_out(env, rx, peer, conn, count, 80)
    base = data[0][0].header.psn
    reported = bits([2, 4, 6, 7])
    await deliver(env, rx, [ack(peer, base, base, data[2][0].header.t1, rcv_bitmap=reported,
                                ack_bitmap=reported)],
                  "EACK with bits 2, 4, 6 and 7 in both bitmaps, echoing the T1 of pull data 2")
    await check_free(env, CFG.pool - 4, "pull data 0, 1, 3 and 5 unreported")
    await check_free(env, CFG.pool - 4, "pull data 0, 1, 3 and 5 unreported", reg.TTT_LEVEL,
                     "TTT_LEVEL")

    # Report all
    end = base + count
    await deliver(env, rx, [ack(peer, end, end, data[-1][0].header.t1)], "ACK of all pull data")
    await check_free(env, CFG.pool, "all pull data reported")
    check_sent_once(env, conn, lay.PT_PULL_DATA, [p.header.psn for p, _ in data], "pull data")
    for txn in pulls:
        txn.completion = SimpleNamespace(status=lay.ST_SUCCESS)
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_equal_base_reports_add_up(dut):
    """Back-to-back EACKs with one received base and disjoint bitmaps add up, so every push
    any of them reports behind 20 unreported ones gives its descriptor back."""
    env, rx = await quiet_start(dut, 7118)
    conn = 93
    peer = await connect(env, conn)
    pushes = await push(env, peer, 40)
    base = pushes[0][0].header.psn
    for packet, _ in pushes[20:]:
        delivered(env, peer, packet)
    reports = [ack(peer, base, base, pushes[20 + 5 * part + 4][0].header.t1,
                   rcv_bitmap=bits(range(20 + 5 * part, 25 + 5 * part))) for part in range(4)]
    await deliver(env, rx, reports + reports[:2],
                  "four EACKs with rcv_base 0 and bits 20 to 24, 25 to 29, 30 to 34 and 35 to 39, "
                  "then the first two again")
    await check_free(env, CFG.pool - 20, "pushes 20 to 39 reported in parts")
    await acknowledge_pushes(env, rx, peer, pushes, "reports in parts")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], "pushes")
    await end_checks(env)


# Retries and resyncs behind an unreported head


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_retry_behind_head(dut):
    """An RNR retry behind an unreported push keeps its descriptor while its PSN is only
    reported received, and gives it back on the retry receipt."""
    env, rx = await quiet_start(dut, 7110)
    conn = 83
    peer = await connect(env, conn)
    pushes = await push(env, peer, 6)
    base = pushes[0][0].header.psn
    t1 = pushes[-1][0].header.t1
    answered = pushes[3][0]
    for packet, _ in pushes[1:]:
        delivered(env, peer, packet)
    received = bits(range(1, 6))
    await deliver(env, rx, [ack(peer, base, base, t1, rcv_bitmap=received),
                            nack(peer, lay.NK_RNR, answered, 0, delay=1)],
                  f"EACK with bits 1 to 5, then an RNR NACK of attempt 0 for PSN {base + 3}")

    def retries():
        return [p for p, _ in sent(env, conn, lay.PT_PUSH, base + 3) if p.header.attempt == 1]

    await wait_until(env, retries, 4000, "the retry of attempt 1", step=5)
    retry = retries()[0]
    delivered(env, peer, retry, retry=1)

    # Received alone does not free the retry
    await deliver(env, rx, [ack(peer, base, base, retry.header.t1, rcv_bitmap=received)],
                  "EACK with bits 1 to 5 again")
    await check_free(env, CFG.pool - 2, "retry reported received only")

    # The receipt does
    await deliver(env, rx, [ack(peer, base, base, retry.header.t1, rcv_bitmap=received,
                                receipt=(base + 3, 1))],
                  f"EACK with the retry receipt of PSN {base + 3} attempt 1")
    await check_free(env, CFG.pool - 1, "retry receipt taken")
    await acknowledge_pushes(env, rx, peer, pushes, "retry behind an unreported push")
    count = len(sent(env, conn, lay.PT_PUSH, base + 3))
    env.model.check(count == 2, f"PSN {base + 3} sent {count} times, expected the first copy "
                    "and one retry")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for i, (p, _) in enumerate(pushes)
                                             if i != 3], "other pushes")
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_renacked_retry_behind_head(dut):
    """An RNR NACK of a retry behind an unreported push frees that retry, and the receipt of
    the next attempt frees the one after it."""
    env, rx = await quiet_start(dut, 7117)
    conn = 92
    peer = await connect(env, conn)
    pushes = await push(env, peer, 4)
    base = pushes[0][0].header.psn
    psn = base + 2
    answered = pushes[2][0]
    for packet, _ in pushes[1:]:
        delivered(env, peer, packet)
    received = bits(range(1, 4))

    def retry_of(attempt):
        found = [p for p, _ in sent(env, conn, lay.PT_PUSH, psn) if p.header.attempt == attempt]
        return found[0] if found else None

    await deliver(env, rx, [ack(peer, base, base, pushes[-1][0].header.t1, rcv_bitmap=received),
                            nack(peer, lay.NK_RNR, answered, 0, delay=1)],
                  f"EACK with bits 1 to 3, then an RNR NACK of attempt 0 for PSN {psn}")
    await wait_until(env, lambda: retry_of(1), 4000, "the retry of attempt 1", step=5)
    first_retry = retry_of(1)
    delivered(env, peer, first_retry, retry=1)
    await deliver(env, rx, [nack(peer, lay.NK_RNR, first_retry, 1, delay=1)],
                  f"RNR NACK of attempt 1 for PSN {psn}")
    await wait_until(env, lambda: retry_of(2), 4000, "the retry of attempt 2", step=5)
    second_retry = retry_of(2)
    delivered(env, peer, second_retry, retry=1)
    await check_free(env, CFG.pool - 2, "first push and the retry of attempt 2 in use")

    # The receipt of attempt 2 frees the second retry
    await deliver(env, rx, [ack(peer, base, base, second_retry.header.t1, rcv_bitmap=received,
                                receipt=(psn, 2))],
                  f"EACK with the retry receipt of PSN {psn} attempt 2")
    await check_free(env, CFG.pool - 1, "retry receipt of attempt 2 taken")
    await acknowledge_pushes(env, rx, peer, pushes, "retry NACKed again behind an unreported push")
    attempts = [p.header.attempt for p, _ in sent(env, conn, lay.PT_PUSH, psn)]
    env.model.check(attempts == [0, 1, 2], f"PSN {psn} sent with attempts {attempts}, expected "
                    "0, 1 and 2 once each")
    await end_checks(env)


# RNR NACKs of 32 connections with every ACK lost

NACKED_CONNS = range(160, 192)
NACKED_PUSHES = 8
NACK_DELAY_US = 1000

# Time within which the block frees the copies that the NACKs name, well short of the retry delay
NACK_FREE_NS = 100_000


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rnr_nacks_of_many_first_copies(dut):
    """RNR NACKs of the 256 first copies of 32 connections, back to back and with no ACK, free
    every copy long before the retries leave."""
    env, rx = await quiet_start(dut, 7131)
    text = "RNR NACKs of 256 first copies"
    groups = []
    for conn in NACKED_CONNS:
        peer = await connect(env, conn)
        firsts = [p for p, _ in await push(env, peer, NACKED_PUSHES)]
        for packet in firsts:
            delivered(env, peer, packet)
        groups.append((peer, firsts))
    count = len(groups) * NACKED_PUSHES
    await check_free(env, CFG.pool - count, f"{text}: {count} first copies out")

    # Send one NACK per connection in turn, a PSN at a time
    nacks = [nack(peer, lay.NK_RNR, firsts[index], 0, delay=NACK_DELAY_US)
             for index in range(NACKED_PUSHES) for peer, firsts in groups]
    _, taken = await deliver(env, rx, nacks, f"{text}: {count} RNR NACKs, no ACK")
    taken_ns = env.loop.now_ns()

    # Wait for every first copy to be freed
    level = await env.regs["u"].read_ok(reg.DESC_LEVEL)
    while level != CFG.pool and env.loop.now_ns() - taken_ns < NACK_FREE_NS:
        await wait_cycles(env, 200)
        level = await env.regs["u"].read_ok(reg.DESC_LEVEL)
    early = [(peer.conn, p.header.psn) for peer, firsts in groups for p in firsts
             if len(sent(env, peer.conn, lay.PT_PUSH, p.header.psn)) > 1]
    cocotb.log.info("%s: DESC_LEVEL %d of %d, %d ns after the last NACK was taken", text, level,
                    CFG.pool, env.loop.now_ns() - taken_ns)
    env.model.check(level == CFG.pool, f"{text}: DESC_LEVEL {level} {NACK_FREE_NS} ns after the "
                    f"last NACK was taken, expected {CFG.pool} ({CFG.pool - level} first copies "
                    "still held)")
    env.model.check(not early, f"{text}: copies sent again before the retry delay "
                    f"(connection, PSN) {early}")

    # Take the retries after the delay
    def retries():
        return [[p for p, _ in sent(env, peer.conn, lay.PT_PUSH, first.header.psn)
                 if p.header.attempt == 1] for peer, firsts in groups for first in firsts]

    limit = int((NACK_DELAY_US * 1000 + NACK_FREE_NS) / CYCLE_NS)
    await wait_until(env, lambda: all(retries()), limit, f"{text}: retries of attempt 1", step=200)
    copies = [found[0] for found in retries()]
    cocotb.log.info("%s: first retry %d cycles after the last NACK was taken", text,
                    min(c for p, c in sent(env, groups[0][0].conn, lay.PT_PUSH)
                        if p.header.attempt == 1) - taken)

    # Acknowledge every push
    txns = []
    for (peer, firsts), index in zip(groups, range(0, count, NACKED_PUSHES)):
        for retry in copies[index:index + NACKED_PUSHES]:
            delivered(env, peer, retry, retry=1)
        txns += [succeeds(env, peer, packet) for packet in firsts]
        end = firsts[-1].header.psn + 1
        env.feed.inject(ack(peer, end, end, copies[index + NACKED_PUSHES - 1].header.t1))
    await wait_completed(env, txns, f"{text}: every push", limit_cycles=20_000)
    await check_free(env, CFG.pool, f"{text}, all acknowledged")
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_resync_behind_head(dut):
    """A resync after a CIE NACK behind an unreported push keeps its descriptor while its PSN
    is only reported received, and gives it back when the PSN is acknowledged."""
    env, rx = await quiet_start(dut, 7111)
    conn = 84
    peer = await connect(env, conn)
    pushes = await push(env, peer, 4)
    base = pushes[0][0].header.psn
    t1 = pushes[-1][0].header.t1
    failed = pushes[2][0]
    for packet, _ in pushes[1:]:
        delivered(env, peer, packet)
    received = bits(range(1, 4))
    txn_of(env, peer, failed).expected = (lay.ST_CIE, 21, failed.header.length)
    await deliver(env, rx, [ack(peer, base, base, t1, rcv_bitmap=received),
                            nack(peer, lay.NK_CIE, failed, 0, code=21)],
                  f"EACK with bits 1 to 3, then a CIE NACK for PSN {base + 2}")
    await wait_until(env, lambda: sent(env, conn, lay.PT_RESYNC, base + 2), 4000,
                     "the resync", step=5)
    resync = sent(env, conn, lay.PT_RESYNC, base + 2)[0][0]

    # Received alone does not free the resync
    await deliver(env, rx, [ack(peer, base, base, resync.header.t1, rcv_bitmap=received)],
                  "EACK with bits 1 to 3 again")
    await check_free(env, CFG.pool - 2, "resync reported received only")

    # Acknowledging the PSN does
    env.wire.flow("peer", peer.peer_id).ackable.add(base + 2)
    await deliver(env, rx, [ack(peer, base, base, resync.header.t1, rcv_bitmap=received,
                                ack_bitmap=bits([2]))],
                  f"EACK acknowledging PSN {base + 2}")
    await check_free(env, CFG.pool - 1, "resync acknowledged")

    # Acknowledge the rest
    txns = [succeeds(env, peer, packet) for i, (packet, _) in enumerate(pushes) if i != 2]
    delivered(env, peer, pushes[0][0])
    end = base + len(pushes)
    await deliver(env, rx, [ack(peer, end, end, resync.header.t1)], "ACK of all four PSNs")
    await wait_completed(env, txns + [txn_of(env, peer, failed)], "the four pushes")
    await check_free(env, CFG.pool, "all acknowledged")
    again = sent(env, conn, lay.PT_PUSH, base + 2)[1:] + sent(env, conn, lay.PT_RESYNC)[1:]
    env.model.check(not again, f"copies after the CIE NACK: {[(p.ptype, c) for p, c in again]}")
    await end_checks(env)


# Long runs ahead of a report, and reports after a lost ACK

# Unreported and reported push counts of the run case, 8 to 24 and 1 to 8
RUNS = ((8, 1), (13, 3), (8, 8), (18, 6), (24, 1), (24, 8))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_run_ahead_of_report(dut):
    """Behind a run of 8 to 24 unreported pushes, the 1 to 8 pushes an EACK reports received
    give their descriptors back, the EACK echoing the newest of them."""
    env, rx = await quiet_start(dut, 7119)
    for index, (kept, reported) in enumerate(RUNS):
        text = f"{reported} pushes reported behind {kept} unreported"
        peer = await connect(env, 94 + index)
        pushes = await push(env, peer, kept + reported)
        base = pushes[0][0].header.psn
        for packet, _ in pushes[kept:]:
            delivered(env, peer, packet)
        await deliver(env, rx, [ack(peer, base, base, pushes[-1][0].header.t1,
                                    rcv_bitmap=bits(range(kept, kept + reported)))],
                      f"EACK with rcv_base {base} and bits {kept} to {kept + reported - 1}")
        await check_free(env, CFG.pool - kept, text)

        # Acknowledge every push
        await acknowledge_pushes(env, rx, peer, pushes, text)
        check_sent_once(env, peer.conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], text)
    await end_checks(env)


async def acknowledge_all(env, rx, peer, pushes, requests, text):
    """Report every push and pull request so far received and the pushes acknowledged."""
    for packet, _ in pushes:
        if not txn_of(env, peer, packet).deliveries:
            delivered(env, peer, packet)
        succeeds(env, peer, packet)
    end = pushes[-1][0].header.psn + 1
    req_end = requests[-1][0].header.psn + 1
    await deliver(env, rx, [peer_ack(peer, end, end, pushes[-1][0].header.t1, req_base=req_end)],
                  f"{text}: BACK with rcv_base and ack_base {end}, req_base {req_end}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_pull_requests_ahead(dut):
    """With a full request window of pull requests sent ahead of a full data window of pushes,
    a BACK that moves the received base by ten frees those ten pushes."""
    env, rx = await quiet_start(dut, 7120)
    conn = 100
    peer = await connect(env, conn)
    initiator = env.initiator("u")
    pull_count, push_count = 40, 140
    request_window, data_window = 32, 128

    # Fill the request window, then the data window
    for _ in range(pull_count):
        initiator.add(conn, lay.OP_PULL, 512, env.rng.getrandbits(48))
    await wait_until(env, lambda: len(sent(env, conn, lay.PT_PULL_REQ)) == request_window, 20_000,
                     f"{request_window} pull requests", step=5)
    for _ in range(push_count):
        initiator.add(conn, lay.OP_PUSH, 256, env.rng.getrandbits(48))
    await wait_until(env, lambda: len(sent(env, conn, lay.PT_PUSH)) == data_window, 40_000,
                     f"{data_window} pushes", step=5)
    await check_free(env, CFG.pool - request_window - data_window, "both windows full")
    pushes = sent(env, conn, lay.PT_PUSH)
    requests = sent(env, conn, lay.PT_PULL_REQ)
    env.model.require(len(pushes) == data_window and len(requests) == request_window,
                      f"{len(pushes)} pushes and {len(requests)} pull requests sent with both "
                      f"windows full, expected {data_window} and {request_window}")
    env.model.require(requests[-1][1] < pushes[0][1], f"the last pull request left at cycle "
                      f"{requests[-1][1]}, after the first push at cycle {pushes[0][1]}")

    # Report the first ten pushes received
    base = pushes[0][0].header.psn
    req_base = requests[0][0].header.psn
    for packet, _ in pushes[:10]:
        delivered(env, peer, packet)
    await deliver(env, rx, [peer_ack(peer, base + 10, base, pushes[9][0].header.t1,
                                     req_base=req_base)],
                  f"BACK with rcv_base {base + 10}, ack_base {base}, req_base {req_base}, "
                  "echoing push 9")
    await check_free(env, CFG.pool - request_window - data_window + 10,
                     "ten pushes reported behind a full request window")

    # Acknowledge what has left, then the rest once it has left
    await acknowledge_all(env, rx, peer, pushes, requests, "both windows")
    await wait_until(env, lambda: len(sent(env, conn, lay.PT_PUSH)) == push_count
                     and len(sent(env, conn, lay.PT_PULL_REQ)) == pull_count, 20_000,
                     "the remaining pushes and pull requests", step=5)
    pushes = sent(env, conn, lay.PT_PUSH)
    requests = sent(env, conn, lay.PT_PULL_REQ)
    await acknowledge_all(env, rx, peer, pushes, requests, "the remaining requests")
    await check_free(env, CFG.pool, "every push and pull request reported")

    # Answer the pulls in groups, then wait for the pushes behind them
    txns = [txn_of(env, peer, packet) for packet, _ in pushes]
    answers = [answer_pull(env, peer, request, 100 + index, peer.tx_data_psn + index)
               for index, (request, _) in enumerate(requests)]
    for first in range(0, pull_count, 8):
        group = answers[first:first + 8]
        await deliver(env, rx, [packet for _, packet in group],
                      f"pull data of pulls {first} to {first + len(group) - 1}")
        await wait_completed(env, [pull for pull, _ in group], f"pulls {first} and on")
    await wait_completed(env, txns, "the pushes", limit_cycles=20_000)
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], "pushes")
    check_sent_once(env, conn, lay.PT_PULL_REQ, [p.header.psn for p, _ in requests],
                    "pull requests")
    env.model.assert_clean()
    await end_checks(env)


async def report_after_lost_ack(env, rx, conn, count, received, echoed, text):
    """Send count pushes and report those at the indices received in one EACK, whose rcv_base
    follows from them and which echoes the T1 of the push at index echoed."""
    peer = await connect(env, conn)
    pushes = await push(env, peer, count)
    base = pushes[0][0].header.psn
    for index in received:
        delivered(env, peer, pushes[index][0])
    rcv_base, rcv_bitmap = base_and_bitmap(set(received))
    await deliver(env, rx, [ack(peer, base + rcv_base, base, pushes[echoed][0].header.t1,
                                rcv_bitmap=rcv_bitmap)],
                  f"{text}: EACK with rcv_base {base + rcv_base}, bitmap {rcv_bitmap:#x}, "
                  f"echoing push {echoed}")
    await check_free(env, CFG.pool - count + len(received), text)
    await acknowledge_pushes(env, rx, peer, pushes, text)
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in pushes], text)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_report_after_lost_ack(dut):
    """After the ACK of a later push is lost, an EACK that echoes an earlier push frees every
    push it reports received, also one sent after the echoed push."""
    env, rx = await quiet_start(dut, 7121)

    # Report B and D of pushes A to D, the ACK that echoed D lost
    await report_after_lost_ack(env, rx, 101, 4, [1, 3], 1, "B and D of four reported")

    # Report the first and fourth of six, the ACK that echoed the fourth lost
    await report_after_lost_ack(env, rx, 102, 6, [0, 3], 0, "first and fourth of six reported")
    await end_checks(env)


async def request_behind_kept_push(env, rx, conn, later):
    """Send pushes H, J and K, pull request R and then later pushes, lose the ACK that echoes R,
    and report J and R in an EACK that echoes J. Only H, K and the later pushes may stay in use."""
    text = f"connection {conn}, R then {later} more"
    peer = await connect(env, conn, fabric=0x3FFF, endpoint=0x3FFF)

    # Send the three pushes, then the pull request and the later pushes
    pushes = await push(env, peer, 3)
    env.initiator("u").add(conn, lay.OP_PULL, 512, env.rng.getrandbits(48))
    await wait_until(env, lambda: sent(env, conn, lay.PT_PULL_REQ), 4000,
                     f"{text}: the pull request", step=5)
    (request, request_cycle), = sent(env, conn, lay.PT_PULL_REQ)
    after = await push(env, peer, later) if later else []
    (h_push, _), (j_push, _), (k_push, k_cycle) = pushes
    env.model.require(request_cycle > k_cycle, f"{text}: the pull request left at cycle "
                      f"{request_cycle}, before push K at cycle {k_cycle}")
    cocotb.log.info("%s: pushes H, J, K of PSNs %s, pull request R of PSN %d at cycle %d, later "
                    "pushes at cycles %s", text, [p.header.psn for p, _ in pushes],
                    request.header.psn, request_cycle, [c for _, c in after])
    await check_free(env, CFG.pool - 4 - later, f"{text}: H, J, K, R and the later pushes "
                     "unreported")

    # Lose the ACK that echoes R, then report J and R, echoing J
    base = h_push.header.psn
    delivered(env, peer, j_push)
    await deliver(env, rx, [peer_ack(peer, base, base, j_push.header.t1, rcv_bitmap=bits([1]),
                                     req_base=request.header.psn + 1)],
                  f"{text}: EACK with rcv_base and ack_base {base}, the bit of J, req_base "
                  f"{request.header.psn + 1}, echoing J")
    await check_free(env, CFG.pool - 2 - later, f"{text}: J and R reported, H, K and the later "
                     "pushes kept")

    # Acknowledge the pushes, then answer the pull
    every = pushes + after
    for packet, _ in every:
        if packet is not j_push:
            delivered(env, peer, packet)
    txns = [succeeds(env, peer, packet) for packet, _ in every]
    end = base + len(every)
    await deliver(env, rx, [peer_ack(peer, end, end, every[-1][0].header.t1,
                                     req_base=request.header.psn + 1)],
                  f"{text}: ACK of every push and the pull request")
    pull, data = answer_pull(env, peer, request, 200, 0)
    await deliver(env, rx, [data], f"{text}: pull data of R")
    await wait_completed(env, txns + [pull], f"{text}: the pushes and the pull")
    await check_free(env, CFG.pool, f"{text}: everything reported")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p, _ in every], text)
    check_sent_once(env, conn, lay.PT_PULL_REQ, [request.header.psn], text)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_pull_request_freed_behind_kept_push(dut):
    """Pushes H, J and K, then pull request R: after the ACK that echoed R is lost, an EACK
    that reports J received and moves the request base past R, echoing J, frees J and R and
    leaves only H and K in use."""
    env, rx = await quiet_start(dut, 7122)
    await request_behind_kept_push(env, rx, 103, 0)
    env.model.assert_clean()
    await end_checks(env)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_pull_request_freed_behind_kept_push_and_later(dut):
    """The same with one or three more pushes sent after R and left unreported, so R is not the
    newest packet sent: J and R are freed all the same."""
    env, rx = await quiet_start(dut, 7123)
    for index, later in enumerate((1, 3)):
        await request_behind_kept_push(env, rx, 104 + index, later)
    env.model.assert_clean()
    await end_checks(env)

async def retry_behind_kept_push(env, rx, conn, later):
    """Send pushes J and K, answer J RNR and let its retry leave, then send later pushes. A BACK
    that acknowledges J without a receipt, echoing the first copy of J as after a lost ACK and a
    duplicate, frees the retry and leaves only K and the later pushes in use."""
    text = f"connection {conn}, retry then {later} more"
    peer = await connect(env, conn, fabric=0x3FFF, endpoint=0x3FFF)
    (j_push, _), (k_push, k_cycle) = await push(env, peer, 2)
    base = j_push.header.psn

    # Answer J RNR and wait for its retry
    delivered(env, peer, j_push)
    await deliver(env, rx, [nack(peer, lay.NK_RNR, j_push, 0, delay=1)],
                  f"{text}: RNR NACK of attempt 0 for J")

    def retries():
        return [(p, c) for p, c in sent(env, conn, lay.PT_PUSH, base) if p.header.attempt == 1]

    await wait_until(env, retries, 4000, f"{text}: the retry of J", step=5)
    retry, retry_cycle = retries()[0]
    delivered(env, peer, retry, retry=1)
    after = await push(env, peer, later) if later else []
    cocotb.log.info("%s: K at cycle %d, the retry of J at %d, later pushes at %s", text, k_cycle,
                    retry_cycle, [c for _, c in after])
    await check_free(env, CFG.pool - 2 - later, f"{text}: K, the retry and the later pushes "
                     "unreported")

    # Acknowledge J by the bases alone, echoing its first copy
    succeeds(env, peer, j_push)
    await deliver(env, rx, [ack(peer, base + 1, base + 1, j_push.header.t1)],
                  f"{text}: BACK with rcv_base and ack_base {base + 1}, no receipt, echoing the "
                  "first copy of J")
    await check_free(env, CFG.pool - 1 - later, f"{text}: the retry acknowledged, K and the later "
                     "pushes kept")

    # Acknowledge the rest
    every = [k_push] + [p for p, _ in after]
    for packet in every:
        delivered(env, peer, packet)
    txns = [succeeds(env, peer, packet) for packet in every]
    end = every[-1].header.psn + 1
    await deliver(env, rx, [ack(peer, end, end, every[-1].header.t1)],
                  f"{text}: ACK of every push")
    await wait_completed(env, txns + [txn_of(env, peer, j_push)], f"{text}: the pushes")
    await check_free(env, CFG.pool, f"{text}: everything reported")
    check_sent_once(env, conn, lay.PT_PUSH, [p.header.psn for p in every], text)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_retry_freed_by_ack_base_behind_kept_push(dut):
    """An RNR retry sent after a kept push and reported only by the acknowledged base is freed,
    whether it is the newest packet sent or one more push follows it."""
    env, rx = await quiet_start(dut, 7124)
    for index, later in enumerate((0, 1)):
        await retry_behind_kept_push(env, rx, 110 + index, later)
    env.model.assert_clean()
    await end_checks(env)

# Pytest entries, one build of the single-instance harness for this module

# Known issues of the design, each with what it shows
KNOWN_ISSUES = {
    "test_pull_request_freed_behind_kept_push_and_later": "with 1 or 3 pushes sent after pull "
        "request R, R stays allocated behind kept push K: 4 and 6 descriptors in use 2,000 "
        "cycles after the EACK, expected 3 and 5",
    "test_retry_freed_by_ack_base_behind_kept_push": "an RNR retry sent after kept push K and "
        "reported only by the acknowledged base stays allocated: 2 and 3 descriptors in use "
        "2,000 cycles after the BACK, expected 1 and 2",
    "test_rnr_nacks_of_many_first_copies": "100 us after 256 RNR NACKs of first copies on 32 "
        "connections, 200 of the 256 copies are still held (DESC_LEVEL 824 of 1024), and they "
        "are freed only by the ACK of the retries",
}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


TESTS = [
    "test_many_unreported_ahead",
    "test_reported_between_holes",
    "test_both_windows_behind_pull_request",
    "test_reported_behind_order_wait",
    "test_pull_data_reported_behind_head",
    "test_mixed_reports",
    "test_mixed_both_roles",
    "test_report_while_sending",
    "test_back_to_back_reports",
    "test_teardown_behind_head",
    "test_second_report_passes_scan",
    "test_reclaim_behind_head",
    "test_report_echoing_older_push",
    "test_pull_data_report_echoing_older",
    "test_equal_base_reports_add_up",
    "test_retry_behind_head",
    "test_renacked_retry_behind_head",
    "test_rnr_nacks_of_many_first_copies",
    "test_resync_behind_head",
    "test_run_ahead_of_report",
    "test_pull_requests_ahead",
    "test_report_after_lost_ack",
    "test_pull_request_freed_behind_kept_push",
    "test_pull_request_freed_behind_kept_push_and_later",
    "test_retry_freed_by_ack_base_behind_kept_push",
]


@pytest.mark.parametrize("testcase", [known(name) for name in TESTS])
def test_desc_frees(testcase):
    run_harness("test_desc_frees", "tb_single", "top_desc_frees", testcase, 256)
