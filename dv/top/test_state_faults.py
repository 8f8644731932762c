"""State faults at the top level"""

import sys
import warnings
from collections import deque
from pathlib import Path
from types import SimpleNamespace

import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

from model import layouts as lay  # noqa: E402
from model import registers as reg  # noqa: E402
from model import rue_ref  # noqa: E402
from model.wire import parse  # noqa: E402

from env.bench import FLAG_DLV_VALID, FLAG_RSP_READY  # noqa: E402
from env.harness import known_issue, run_harness  # noqa: E402
from env.regbus import OKAY  # noqa: E402
from test_acks_pacing import (ONE_PACKET, acks_of, connect, finish, sent_of, start,  # noqa: E402
                              tear_down_to_idle, wait_until)
from test_hazard import Schedule  # noqa: E402
from test_lossy import answer_rnr  # noqa: E402
from test_top import CFG  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

ACK_TIMEOUT_MAX = 0xFFFFFF
TARGET_MAX = 0x3FFF


# Answer held across a reset of the block


class HeldTarget:
    """Target ULP that takes every delivery and answers only when the test says.

    It stands for a ULP that is not reset with the block, so the deliveries it holds
    stay with it across a reset.
    """

    def __init__(self, env, name="u"):
        self.env = env
        self.model = env.model
        self.ports = env.endpoints[name].ports
        self.name = name
        self.held = []
        self.answers = deque()
        self.offered = None
        self.delivered = 0
        self.answered = 0
        self.stale_answered = 0
        env.endpoints[name].target = self

    def idle(self):
        return self.offered is None and not self.answers

    def reset(self):
        self.answers.clear()
        self.offered = None
        self.ports.rsp_valid.set(0)

    def answer(self, item, kind, rnr_delay=0, stale=False):
        fields = dict(ttt_idx=item.dlv.ttt_idx, atag=item.dlv.atag, kind=kind,
                      rnr_delay=rnr_delay, code=0, handle=0, length=0)
        self.answers.append(SimpleNamespace(item=item, fields=fields, stale=stale))

    def drive(self, loop):
        self.ports.dlv_ready.set(1)
        if self.offered is None and self.answers:
            self.offered = self.answers.popleft()
            self.ports.rsp.set(lay.RSP.pack(**self.offered.fields))
        self.ports.rsp_valid.set(1 if self.offered is not None else 0)

    def sample(self, loop, flags):
        if self.offered is not None and flags & FLAG_RSP_READY:
            offered, self.offered = self.offered, None
            self.answered += 1
            if offered.stale:
                self.stale_answered += 1
            else:
                rsp = SimpleNamespace(**offered.fields)
                self.model.answer(self.name, offered.item.dlv.conn, offered.item.txn, rsp,
                                  loop.now_ns())
                if rsp.kind == lay.RSP_SUCCESS:
                    self.env.wire.on_push_success(offered.item.txn)
        if flags & FLAG_DLV_VALID:
            dlv = lay.DLV.unpack(self.ports.dlv.value.to_unsigned())
            txn = self.model.delivery(self.name, dlv, loop.cycle, loop.now_ns())
            self.delivered += 1
            self.held.append(SimpleNamespace(dlv=dlv, txn=txn, cycle=loop.cycle))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_answer_across_reset(dut):
    """An answer the ULP held across a reset of the block is dropped as stale."""
    conn, peer_id = 31, 0x1BB
    params = dict(ack_timeout=ACK_TIMEOUT_MAX)
    env, peer = await start(dut, 4001, conn, peer_id, params=params)
    ulp = HeldTarget(env)
    bus = env.regs["u"]

    # Deliver PSN 0 and keep it at the ULP
    old = peer.request(lay.OP_PUSH, 256, 0x11111, 0, 7)
    peer.push(old)
    await wait_until(env, lambda: ulp.held, 2000, "the first delivery")
    before = ulp.held[0]
    cocotb.log.info("PSN 0 delivered with ttt_idx %d atag %d, held by the ULP", before.dlv.ttt_idx,
                    before.dlv.atag)

    # Reset the block alone and set the connection up in the same way
    await env.reset()
    old.completion = SimpleNamespace(status=lay.ST_RETRY_EXHAUSTED)
    env.model.tear_down("peer", peer_id)
    env.model.set_up("peer", peer_id, conn, False, "u")
    peer.restart()
    for name, value in params.items():
        await bus.write_ok(getattr(reg, name.upper()), value)
    await connect(env, conn, peer_id, False)

    # Deliver PSN 0 again, a new push with another handle
    new = peer.request(lay.OP_PUSH, 256, 0x22222, 0, 8)
    peer.push(new)
    await wait_until(env, lambda: len(ulp.held) == 2, 2000, "the delivery after the reset")
    after = ulp.held[1]
    same = (after.dlv.ttt_idx, after.dlv.atag) == (before.dlv.ttt_idx, before.dlv.atag)
    cocotb.log.info("PSN 0 delivered after the reset with ttt_idx %d atag %d, %s the held one",
                    after.dlv.ttt_idx, after.dlv.atag, "the same pair as" if same else "unlike")

    # Answer the delivery held from before the reset
    ulp.answer(before, lay.RSP_SUCCESS, stale=True)
    await wait_until(env, lambda: ulp.idle(), 400, "the old answer taken")
    await ClockCycles(env.dut.clk, 400)
    stale = (await bus.counters())[reg.CNT_STALE_ANSWER]
    acked = [a.header.ack_base for a in acks_of(env, conn) if a.header.ack_base != 0]
    cocotb.log.info("after the old answer: STALE_ANSWER %d, ACK bases %s", stale, acked)
    env.model.check(stale == 1, f"STALE_ANSWER reads {stale} after the answer held across the "
                    "reset, expected 1")
    env.model.check(not acked, f"PSN 0 acknowledged (ack_base {acked}) though the ULP has not "
                    "answered its delivery after the reset")

    # Answer the new delivery with RNR, which must give an RNR NACK
    ulp.answer(after, lay.RSP_RNR, rnr_delay=1)
    await ClockCycles(env.dut.clk, 800)
    nacks = sent_of(env, lay.PT_NACK, conn)
    rnr = [n for n in nacks if n.header.nack_kind == lay.NK_RNR]
    cocotb.log.info("NACKs after the RNR answer: %s",
                    [(n.header.nack_kind, n.header.psn, n.header.itt_idx) for n in nacks])
    env.model.check(len(rnr) == 1 and rnr[0].header.psn == 0 and rnr[0].header.itt_idx == 8,
                    f"{len(rnr)} RNR NACKs for the new delivery, expected one for PSN 0, itt 8")
    stale = (await bus.counters())[reg.CNT_STALE_ANSWER]
    env.model.check(stale == 1, f"STALE_ANSWER reads {stale} after the RNR answer, expected 1")
    env.model.require(rnr, "no RNR NACK, so the peer has nothing to retry")

    # Retry the push after its delay and answer it with success
    await ClockCycles(env.dut.clk, 440)
    retry = peer.header(lay.PT_PUSH, psn=0, rsn=0, itt_idx=8, length=new.length, handle=new.handle,
                        retry=1, attempt=1)
    env.feed.inject(retry)
    await wait_until(env, lambda: len(ulp.held) == 3, 2000, "the redelivery")
    ulp.answer(ulp.held[2], lay.RSP_SUCCESS)
    await wait_until(env, lambda: any(a.header.ack_base == 1 for a in acks_of(env, conn)), 4000,
                     "the ACK of PSN 0")
    await finish(env, peer)


# Modify command against a rate result

SWEEP = range(0, 29)
MODIFY_PARAMS = rue_ref.Params(additive_increase=0, max_decrease=16_384, fabric_gain=60_000,
                               once_per_rtt=0)


class RegisterWatch:
    """Notes the first cycle of each write offered on the register port and each ACK received."""

    def __init__(self, env, name="u"):
        self.dut = env.dut
        self.prefix = f"{name}_s_axil_"
        self.source = env.endpoints[name].packet_source
        self.command_cycles = []
        self.ack_cycles = {}
        self.offering = False
        env.loop.agents.append(self)

    def drive(self, loop):
        pass

    def sample(self, loop):
        aw = int(getattr(self.dut, self.prefix + "awvalid").value)
        address = getattr(self.dut, self.prefix + "awaddr").value.to_unsigned() if aw else None
        if aw and not self.offering and address == reg.COMMAND:
            self.command_cycles.append(loop.cycle)
        self.offering = bool(aw)
        current = self.source.current
        if current is not None and id(current[1]) not in self.ack_cycles:
            self.ack_cycles[id(current[1])] = loop.cycle


def ack_with_delay(peer, upto, delay_ns, due):
    """An ACK of the block's pushes below upto, with delay_ns of fabric delay if taken at due."""
    env = peer.env
    rx_ns = env.loop.now_ns() + round((due - env.loop.cycle) * 2.5)
    return peer.acknowledge(upto, (rx_ns - delay_ns) % lay.TIME_MOD, due)


def received_at(peer, packet):
    return next(rx_ns for ack, rx_ns, _ in peer.acks if ack is packet)


def expected_window(samples, fabric_before, fabric_after):
    """Window after the three ACKs of a trial, from the rate-update rules.

    The modify command lands between the first two, though either side of the first
    gives the same window.
    """
    state = rue_ref.State(8 * ONE_PACKET, 8 * ONE_PACKET, 0, 0, fabric_before, TARGET_MAX)
    for index, (t1, rx_ns) in enumerate(samples):
        if index == 1:
            state.fabric_target = fabric_after
        event = rue_ref.Event(rue_ref.ACK, 1, t1, rx_ns % lay.TIME_MOD, 0, state)
        result = rue_ref.update(MODIFY_PARAMS, event)
        state = result.state
    return result.cwnd


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_modify_against_rate_result(dut):
    """A modify command issued 0 to 28 cycles after an ACK of its connection keeps its targets."""
    rue = {"rue_increase": MODIFY_PARAMS.max_decrease << 16, "rue_gain":
           MODIFY_PARAMS.endpoint_gain << 16 | MODIFY_PARAMS.fabric_gain, "rue_flags": 0}
    first_conn, peer_base = 40, 0x200
    env, peer = await start(dut, 4101, first_conn, peer_base, cwnd=8 * ONE_PACKET, fabric=2000,
                            endpoint=TARGET_MAX, params=rue)
    bus = env.regs["u"]
    schedule = Schedule(env.loop)
    watch = RegisterWatch(env)

    # Measure how long the bus master takes to offer a write
    start_cycle = env.loop.cycle + 20
    schedule.at(start_cycle, lambda: cocotb.start_soon(bus.write(reg.COMMAND, reg.OPCODE_READ |
                                                                 first_conn << 16)))
    await wait_until(env, lambda: watch.command_cycles, 400, "the calibration write")
    lead = watch.command_cycles[-1] - start_cycle
    await ClockCycles(env.dut.clk, 200)
    cocotb.log.info("a write is offered %d cycles after it is started", lead)

    seen = {}
    for trial, offset in enumerate(SWEEP):
        conn, peer_id = first_conn + trial, peer_base + trial
        if trial:
            env.model.set_up("peer", peer_id, conn, False, "u")
            await connect(env, conn, peer_id, False, cwnd=8 * ONE_PACKET, fabric=2000,
                          endpoint=TARGET_MAX)
        peer.conn, peer.peer_id = conn, peer_id
        peer.restart()
        for index in range(3):
            env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xE000 + index)
        await wait_until(env, lambda: len(peer.pushes) == 3, 2000, "three pushes")
        await bus.stage(reg.CMD_FABRIC_TARGET, 100)

        # Send a 40 us ACK and the modify command offset cycles after it
        due = env.loop.cycle + 40
        acks = [ack_with_delay(peer, 1, 40_000, due)]
        responses = []

        def issue(conn=conn, responses=responses):
            async def run():
                responses.append(await bus.write(reg.COMMAND, reg.OPCODE_MODIFY | conn << 16))
            cocotb.start_soon(run())

        schedule.at(due + offset - lead, issue)
        await wait_until(env, lambda: responses, 400, "the modify command's response")
        ack_cycle = watch.ack_cycles.get(id(acks[0]), due)
        answered = env.loop.cycle - ack_cycle
        issued = watch.command_cycles[-1] - ack_cycle
        seen[offset] = issued
        await ClockCycles(env.dut.clk, 100)

        # Send a holding ACK and a 5 us ACK
        for upto, delay_ns in ((2, 400), (3, 5000)):
            acks.append(ack_with_delay(peer, upto, delay_ns, env.loop.cycle + 20))
            await ClockCycles(env.dut.clk, 200)
        window = expected_window([(ack.header.echo_t1, received_at(peer, ack)) for ack in acks],
                                 2000, 100)

        # Read the window from the pushes it lets out
        expected = -(-window // ONE_PACKET)
        for index in range(8):
            env.initiator("u").add(conn, lay.OP_PUSH, 64, 0xF000 + index)
        await wait_until(env, lambda: env.initiator("u").idle(), 2000, "the probing pushes taken")
        await ClockCycles(env.dut.clk, 600)
        out = len(peer.pushes) - 3
        cocotb.log.info("modify %d cycles after the ACK, answered %s %d cycles after it: %d "
                        "pushes out, window %.3f packets expected, so %d", issued, responses[0],
                        answered, out, window / ONE_PACKET, expected)
        env.model.check(responses[0] == OKAY, f"modify {issued} cycles after the ACK answered "
                        f"{responses[0]}")
        env.model.check(out == expected, f"modify {issued} cycles after the ACK: {out} pushes let "
                        f"out, expected {expected} for a window of {window / ONE_PACKET:.3f} "
                        "packets after the 5 us ACK")

        # Acknowledge every push of the trial
        peer.on_push = lambda packet: peer.acknowledge(packet.header.psn + 1, packet.header.t1)
        last = max(peer.pushes)
        peer.acknowledge(last + 1, peer.pushes[last].header.t1)
        await wait_until(env, lambda: peer.acked == 11, 4000, "the trial's pushes acknowledged")
        peer.on_push = None
        await ClockCycles(env.dut.clk, 200)
    missing = sorted(set(SWEEP) - set(seen.values()))
    cocotb.log.info("modify offsets issued: %s", sorted(seen.values()))
    env.model.check(not missing, f"no modify issued at offsets {missing} of the sweep")
    await finish(env, peer)


# Counters, NACK queries and walk lengths


def bad_packets(conn, peer_id, now_ns):
    """The drops the receive path counts in RX_DROP_BAD_CONN, by kind."""
    t1 = now_ns % lay.TIME_MOD
    push = dict(ptype=lay.PT_PUSH, dst_conn=conn, psn=5, rsn=5, itt_idx=5, t1=t1, length=64)
    beat = lay.HDR_DATA.pack(**push, src_conn=peer_id)
    return {
        "wrong source": [lay.HDR_DATA.pack(**push, src_conn=peer_id ^ 0x1)],
        "unknown type": [(beat & ~(0xF << 252)) | (0xC << 252)],
        "wrong beat count": [beat, 0],
        "connection past the count": [lay.HDR_DATA.pack(**dict(push, dst_conn=CFG.conns + 44),
                                                        src_conn=peer_id)],
    }


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_bad_conn_drops_close(dut):
    """A connection-check drop and a format drop a few cycles apart count twice."""
    conn, peer_id = 33, 0x1CC
    env, peer = await start(dut, 4201, conn, peer_id)
    bus = env.regs["u"]
    taken = []
    on_rx = env.wire.on_rx

    def record(inst, sender, packet, rx_ns):
        taken.append(env.loop.cycle)
        return on_rx(inst, sender, packet, rx_ns)

    env.wire.on_rx = record
    kinds = ("unknown type", "wrong beat count", "connection past the count")
    trials = [(kind, gap) for kind in kinds for gap in range(1, 12)]
    for kind, gap in trials:
        before = await bus.counters()
        packets = bad_packets(conn, peer_id, env.loop.now_ns())
        first = parse(packets["wrong source"], [0])
        second = parse(packets[kind], [0] * len(packets[kind]))
        start_cycle = env.loop.cycle + 10
        count = len(taken)
        env.feed.inject(first, start_cycle)
        env.feed.inject(second, start_cycle + gap)
        await ClockCycles(env.dut.clk, 200)
        after = await bus.counters()
        moved = after[reg.CNT_RX_DROP_BAD_CONN] - before[reg.CNT_RX_DROP_BAD_CONN]
        received = after[reg.CNT_RX_PACKETS] - before[reg.CNT_RX_PACKETS]
        cycles = taken[count:]
        spacing = cycles[1] - cycles[0] - (len(second.beats) - 1) if len(cycles) == 2 else None
        cocotb.log.info("wrong source, then %s offered %s cycles after it was taken: "
                        "RX_DROP_BAD_CONN moved by %d, RX_PACKETS by %d", kind, spacing, moved,
                        received)
        env.model.check(spacing == gap, f"{kind}: offered {spacing} cycles after the first drop, "
                        f"expected {gap}")
        env.model.check(moved == 2, f"wrong source then {kind} {gap} cycles later: "
                        f"RX_DROP_BAD_CONN moved by {moved}, expected 2")
    await finish(env, peer)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_nack_query_head(dut):
    """A NACK query is answered with the NACK of the head of the NACK list alone."""
    first_conn, peer_base = 34, 0x1D0
    env, peer = await start(dut, 4301, first_conn, peer_base)
    env.target("u").policy = answer_rnr(1)
    for trial, count in enumerate(range(2, 6)):
        conn, peer_id = first_conn + trial, peer_base + trial
        if trial:
            env.model.set_up("peer", peer_id, conn, False, "u")
            await connect(env, conn, peer_id, False)
        peer.conn, peer.peer_id = conn, peer_id
        peer.restart()

        # Push count times, each answered RNR once
        txns = [peer.request(lay.OP_PUSH, 100 + psn, 0x3000 + psn, psn, 20 + psn)
                for psn in range(count)]
        for txn in txns:
            peer.push(txn)
            await ClockCycles(env.dut.clk, 20)
        await wait_until(env, lambda: len(sent_of(env, lay.PT_NACK, conn)) >= count, 4000,
                         f"{count} RNR NACKs")
        await ClockCycles(env.dut.clk, 400)
        order = [n.header.psn for n in sent_of(env, lay.PT_NACK, conn)]
        cocotb.log.info("%d pushes, RNR NACKs sent for PSNs %s", count, order)
        env.model.check(sorted(order) == list(range(count)), f"NACKs for PSNs {order}, expected "
                        f"one for each of PSNs 0 to {count - 1}")
        head = min(txns, key=lambda t: t.answers[0].now_ns if t.answers else 0).psn

        # Send one NACK query
        since = len(env.transmitted["u"])
        env.feed.inject(peer.header(lay.PT_NACK_QUERY, psn=0))
        await ClockCycles(env.dut.clk, 800)
        answers = [(n.header.nack_kind, n.header.psn)
                   for n in sent_of(env, lay.PT_NACK, conn, since)]
        cocotb.log.info("%d entries on the NACK list, NACKs after the query: %s", count, answers)
        env.model.check(answers == [(lay.NK_RNR, head)], f"query with {count} entries on the NACK "
                        f"list answered with {answers}, expected the RNR NACK of the head, PSN "
                        f"{head}, alone")

        # Retry every push
        for txn in txns:
            env.feed.inject(peer.header(lay.PT_PUSH, psn=txn.psn, rsn=txn.rsn,
                                        itt_idx=txn.itt_idx, length=txn.length,
                                        handle=txn.handle, retry=1, attempt=1))
            await ClockCycles(env.dut.clk, 20)
        await wait_until(env, lambda: all(len(t.answers) == 2 for t in txns), 4000,
                         "the answers to the retries")
        await wait_until(env, lambda: any(a.header.ack_base == count
                                          for a in acks_of(env, conn)), 4000,
                         "the ACK of every push")
    await finish(env, peer)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_walk_pull_length(dut):
    """A pull whose data arrived but whose completion waits is torn down with its request length."""
    conn, peer_id = 35, 0x1EE
    env, peer = await start(dut, 4401, conn, peer_id, ordered=True)
    requests = [(lay.OP_PUSH, 64), (lay.OP_PULL, 200), (lay.OP_PULL, 300)]
    for index, (op, length) in enumerate(requests):
        env.initiator("u").add(conn, op, length, 0x4000 + index)
    await wait_until(env, lambda: len(sent_of(env, lay.PT_PULL_REQ, conn)) == 2, 2000,
                     "both pull requests")
    pull = sent_of(env, lay.PT_PULL_REQ, conn)[0]
    env.model.check(pull.header.rsn == 1, f"first pull request has RSN {pull.header.rsn}")

    # Send pull data for RSN 1
    data = peer.header(lay.PT_PULL_DATA, psn=0, rsn=1, itt_idx=pull.header.itt_idx, length=3313,
                       handle=0x5151)
    env.feed.inject(data)
    await ClockCycles(env.dut.clk, 400)
    txns = [env.model.initiator_txn("u", conn, rsn) for rsn in range(3)]
    env.model.check(all(t.completion is None for t in txns), "a completion came before the push "
                    "was acknowledged")

    # Tear the connection down
    await tear_down_to_idle(env, conn)
    await wait_until(env, lambda: all(t.completion is not None for t in txns), 2000,
                     "the walk's completions")
    for txn in txns:
        cpl = txn.completion
        cocotb.log.info("%s: %s, length %d", txn.name(), lay.STATUS_NAMES[cpl.status], cpl.length)
        env.model.check(cpl.status == lay.ST_TORN_DOWN and cpl.length == txn.length,
                        f"{txn.name()}: {lay.STATUS_NAMES[cpl.status]} with length {cpl.length}, "
                        f"expected TORN_DOWN with the request length {txn.length}")
    await finish(env, peer)


# Pytest entries, one build of the single instance for this module

# Known issues: these fail on the design as it stands
KNOWN_ISSUES = {}


def known(name):
    return known_issue(KNOWN_ISSUES, name)


TESTS = [known(name) for name in [
    "test_answer_across_reset",
    "test_modify_against_rate_result",
    "test_bad_conn_drops_close",
    "test_nack_query_head",
    "test_walk_pull_length",
]]


@pytest.mark.parametrize("testcase", TESTS)
def test_state_faults(testcase):
    run_harness("test_state_faults", "tb_single", "top_state_faults", testcase, 256)
