"""Transaction-level model of the transport"""

import re
from dataclasses import dataclass, field

from model import layouts as lay


class ModelError(AssertionError):
    pass


@dataclass
class Delivery:
    cycle: int
    now_ns: int
    retry: int
    ttt_idx: int
    atag: int
    psn: int


@dataclass
class Answer:
    kind: int
    now_ns: int
    rnr_delay: int = 0
    code: int = 0
    handle: int = 0
    length: int = 0


@dataclass
class Transaction:
    inst: str
    conn: int
    op: int
    length: int
    handle: int
    tag: int
    accept_cycle: int
    accept_ns: int
    rsn: int = None
    not_active: bool = False
    target: tuple = None
    psn: int = None
    itt_idx: int = None
    deliveries: list = field(default_factory=list)
    answers: list = field(default_factory=list)
    waiting_redelivery: bool = False
    expected: tuple = None
    completion: object = None
    completion_cycle: int = None
    skipped: bool = False

    def name(self):
        kind = "push" if self.op == lay.OP_PUSH else "pull"
        rsn = "-" if self.rsn is None else self.rsn
        return f"{self.inst}:{self.conn} {kind} rsn {rsn} tag {self.tag:#06x}"

    def final_answer(self):
        for answer in self.answers:
            if answer.kind != lay.RSP_RNR:
                return answer
        return None


@dataclass
class Connection:
    inst: str
    conn: int
    state: int = lay.CONN_IDLE
    ordered: bool = False
    peer_id: int = 0
    peer_inst: str = None
    next_rsn: int = 0
    initiated: dict = field(default_factory=dict)
    completed_rsns: set = field(default_factory=set)
    lowest_open_rsn: int = 0
    last_first_rsn: int = None
    redelivery_order: list = field(default_factory=list)
    may_give_up: bool = False
    tearing_down: bool = False
    reclaimed_from: int = None


class Model:
    """Predicts the outcome of every transaction and checks the ULP streams."""

    def __init__(self, cfg, log):
        self.cfg = cfg
        self.log = log
        self.conns = {}
        self.transactions = []
        self.not_active_open = {}
        self.pulls_accepted = {}
        self.pull_credits_returned = {}
        self.pull_completions = {}
        self.not_active_pulls = {}
        self.open_ttt = {}
        self.progress = 0
        self.allow_give_up = False
        self.stale_answers = {}
        self.errors = []
        self.error_kinds = {}

    # Failures

    def fail(self, message):
        """Stop the test at once, for an error the model cannot continue after."""
        self.errors.append(message)
        self.log.error(message)
        raise ModelError(message)

    def check(self, condition, message):
        """Record a failed check and go on, so one test shows every kind of error."""
        if condition:
            return
        self.errors.append(message)
        kind = re.sub(r"0x[0-9a-f]+|\d+", "N", message)
        seen = self.error_kinds.get(kind, 0)
        self.error_kinds[kind] = seen + 1
        if seen < 3:
            self.log.error(message)
        if len(self.errors) >= 20_000:
            raise ModelError(f"{len(self.errors)} checks failed, the first: {self.errors[0]}")

    def require(self, condition, message):
        if not condition:
            self.fail(message)

    def assert_clean(self):
        if not self.errors:
            return
        for kind, count in sorted(self.error_kinds.items(), key=lambda item: -item[1]):
            self.log.error("%6d x %s", count, kind)
        raise ModelError(f"{len(self.errors)} checks failed, the first: {self.errors[0]}")

    # Connections

    def connection(self, inst, conn):
        key = (inst, conn)
        if key not in self.conns:
            self.conns[key] = Connection(inst, conn)
        return self.conns[key]

    def set_up(self, inst, conn, peer_id, ordered, peer_inst=None):
        c = self.connection(inst, conn)
        self.check(c.state == lay.CONN_IDLE, f"{inst}:{conn} set up while not IDLE")
        open_txns = [t for t in c.initiated.values() if t.completion is None]
        self.check(not open_txns, f"{inst}:{conn} set up with transactions open")
        self.conns[(inst, conn)] = Connection(inst, conn, lay.CONN_ACTIVE, bool(ordered), peer_id, peer_inst)

    def tearing_down(self, inst, conn):
        """A teardown command is on its way: open transactions may complete TORN_DOWN."""
        self.connection(inst, conn).tearing_down = True

    def tear_down(self, inst, conn):
        c = self.connection(inst, conn)
        c.state = lay.CONN_IDLE
        c.tearing_down = True
        self.close_deliveries(inst, conn)

    def reclaimed(self, inst, conn):
        """The connection's reclaim walk has ended and left it in ERROR."""
        self.connection(inst, conn).state = lay.CONN_ERROR
        self.close_deliveries(inst, conn)

    def may_give_up(self, inst, conn):
        """Let the connection's transactions end in RETRY_EXHAUSTED or RECLAIMED, as on a
        connection whose packets the network drops."""
        self.connection(inst, conn).may_give_up = True

    def close_deliveries(self, inst, conn):
        """Deliveries of a torn-down or reclaimed connection still with the ULP turn stale."""
        for key in [k for k, t in self.open_ttt.items() if k[0] == inst and t.target == (inst, conn)]:
            del self.open_ttt[key]

    def reset(self, inst):
        """Forget every connection and transaction of an instance after a block reset."""
        for key in [k for k in self.conns if k[0] == inst]:
            del self.conns[key]
        self.transactions = [t for t in self.transactions if t.inst != inst]
        self.not_active_open = {k: v for k, v in self.not_active_open.items() if k[0] != inst}
        self.pulls_accepted[inst] = 0
        self.pull_credits_returned[inst] = 0
        self.pull_completions[inst] = 0
        self.not_active_pulls[inst] = 0
        self.open_ttt = {k: v for k, v in self.open_ttt.items() if k[0] != inst}

    def peer_of(self, inst, conn):
        c = self.connection(inst, conn)
        return c.peer_inst, c.peer_id

    # Requests

    def request_accepted(self, inst, req, cycle, now_ns):
        c = self.connection(inst, req.conn)
        txn = Transaction(inst, req.conn, req.op, req.length, req.handle, req.tag, cycle, now_ns)
        self.progress += 1
        if req.op == lay.OP_PULL:
            self.pulls_accepted[inst] = self.pulls_accepted.get(inst, 0) + 1
        if c.state != lay.CONN_ACTIVE:
            if req.op == lay.OP_PULL:
                self.not_active_pulls[inst] = self.not_active_pulls.get(inst, 0) + 1
            txn.not_active = True
            txn.expected = (lay.ST_NOT_ACTIVE, 0, req.length)
            key = (inst, req.conn, req.tag)
            self.check(key not in self.not_active_open, f"{txn.name()}: tag reused while open")
            self.not_active_open[key] = txn
        else:
            txn.rsn = c.next_rsn
            c.next_rsn = (c.next_rsn + 1) % lay.SEQ_MOD
            c.initiated[txn.rsn] = txn
            txn.target = (c.peer_inst, c.peer_id)
        self.transactions.append(txn)
        return txn

    def initiator_txn(self, inst, conn, rsn):
        return self.connection(inst, conn).initiated.get(rsn)

    # Deliveries

    def delivery(self, inst, dlv, cycle, now_ns):
        where = f"delivery at {inst}:{dlv.conn} rsn {dlv.rsn}"
        c = self.connection(inst, dlv.conn)
        self.check(c.state == lay.CONN_ACTIVE, f"{where}: connection is not ACTIVE")
        self.require(c.peer_inst is not None, f"{where}: connection has no modelled peer")
        txn = self.initiator_txn(c.peer_inst, c.peer_id, dlv.rsn)
        self.require(txn is not None, f"{where}: no such transaction at {c.peer_inst}:{c.peer_id}")
        self.check(txn.target == (inst, dlv.conn), f"{where}: transaction targets {txn.target}")
        where = f"delivery of {txn.name()} at {inst}:{dlv.conn}"

        # Fields
        self.check(dlv.op == txn.op, f"{where}: op {dlv.op}")
        self.check(dlv.length == txn.length, f"{where}: length {dlv.length}, request {txn.length}")
        self.check(dlv.handle == txn.handle, f"{where}: handle {dlv.handle:#x}, request {txn.handle:#x}")
        self.check(txn.psn is not None, f"{where}: delivered before its request packet was sent")
        self.check(dlv.psn == txn.psn, f"{where}: psn {dlv.psn}, request packet psn {txn.psn}")
        self.check(dlv.ttt_idx < self.cfg.pool, f"{where}: ttt_idx {dlv.ttt_idx} past the pool")
        holder = self.open_ttt.get((inst, dlv.ttt_idx))
        self.check(holder is None, f"{where}: ttt_idx {dlv.ttt_idx} still held by "
                   f"{holder.name() if holder else ''}")
        self.check(not txn.skipped, f"{where}: delivered after a later RSN went past it")

        # Exactly once, except after RNR
        if not txn.deliveries:
            self.check(dlv.retry == 0, f"{where}: first delivery has retry set")
            if c.ordered:
                self.check_first_order(c, txn, where)
        else:
            self.check(txn.waiting_redelivery, f"{where}: delivered again without an RNR answer")
            self.check(dlv.retry == 1, f"{where}: redelivery without retry set")
            rnr = txn.answers[-1]
            earliest = rnr.now_ns + rnr.rnr_delay * 1000
            history = ", ".join(
                [f"delivered at {d.now_ns}" for d in txn.deliveries]
                + [f"answered {a.kind} delay {a.rnr_delay} us at {a.now_ns}" for a in txn.answers])
            self.check(now_ns >= earliest, f"{where}: redelivered at {now_ns} ns, "
                       f"before the RNR delay ended at {earliest} ns ({history})")
            self.check_redelivery_order(c, txn, where)
            txn.waiting_redelivery = False

        if not txn.deliveries:
            self.progress += 1
        txn.deliveries.append(Delivery(cycle, now_ns, dlv.retry, dlv.ttt_idx, dlv.atag, dlv.psn))
        self.open_ttt[(inst, dlv.ttt_idx)] = txn
        return txn

    def check_first_order(self, c, txn, where):
        if c.last_first_rsn is not None:
            gap = lay.seq_distance(txn.rsn, c.last_first_rsn)
            self.check(0 < gap < lay.SEQ_HALF, f"{where}: ordered connection delivered rsn "
                       f"{txn.rsn} after {c.last_first_rsn}")
            start = c.last_first_rsn + 1
        else:
            gap = txn.rsn + 1
            start = 0
        for step in range(gap - 1):
            skipped = self.initiator_txn(c.peer_inst, c.peer_id, (start + step) % lay.SEQ_MOD)
            if skipped is not None:
                # A resync skips the RSN of a transaction its initiator gave up on
                initiator = self.connection(c.peer_inst, c.peer_id)
                self.check(self.allow_give_up or initiator.may_give_up, f"{where}: ordered "
                           f"connection skipped {skipped.name()}")
                skipped.skipped = True
        c.last_first_rsn = txn.rsn

    def check_redelivery_order(self, c, txn, where):
        waiting = [t for t in c.redelivery_order if t.waiting_redelivery]
        if c.ordered:
            lowest = min(waiting, key=lambda t: (t.rsn - txn.rsn + lay.SEQ_HALF) % lay.SEQ_MOD)
            self.check(lowest is txn, f"{where}: ordered connection redelivered it while "
                       f"{lowest.name()} waits")
        elif txn.op == lay.OP_PULL:
            pulls = [t for t in waiting if t.op == lay.OP_PULL]
            self.check(pulls[0] is txn, f"{where}: pull redelivered ahead of {pulls[0].name()}, "
                       "answered RNR earlier")
        c.redelivery_order.remove(txn)

    # Answers

    def answer(self, inst, conn, txn, rsp, now_ns):
        """Record an answer; False for a stale one, which the block drops."""
        c = self.connection(inst, conn)
        last = txn.deliveries[-1]
        if self.open_ttt.get((inst, last.ttt_idx)) is not txn and c.state != lay.CONN_ACTIVE:
            self.stale_answers[inst] = self.stale_answers.get(inst, 0) + 1
            return False
        self.check(self.open_ttt.get((inst, last.ttt_idx)) is txn,
                   f"answer for {txn.name()}: delivery not open")
        del self.open_ttt[(inst, last.ttt_idx)]
        answer = Answer(rsp.kind, now_ns, rsp.rnr_delay, rsp.code, rsp.handle, rsp.length)
        txn.answers.append(answer)
        rnr_answers = sum(1 for a in txn.answers if a.kind == lay.RSP_RNR)
        if rsp.kind == lay.RSP_RNR and txn.op == lay.OP_PUSH and rnr_answers > lay.RNR_RETRY_LIMIT:
            # The NACK of the last attempt ends the push with a resync
            txn.expected = (lay.ST_RETRY_EXHAUSTED, 0, txn.length)
        elif rsp.kind == lay.RSP_RNR:
            txn.waiting_redelivery = True
            c.redelivery_order.append(txn)
        elif rsp.kind == lay.RSP_CIE:
            txn.expected = (lay.ST_CIE, rsp.code, txn.length)
        elif txn.op == lay.OP_PUSH:
            txn.expected = (lay.ST_SUCCESS, 0, txn.length)
        else:
            txn.expected = (lay.ST_SUCCESS, 0, rsp.length)
        return True

    # Completions

    def completion(self, inst, cpl, cycle):
        where = f"completion at {inst}:{cpl.conn} rsn {cpl.rsn} tag {cpl.tag:#06x}"
        self.progress += 1
        if cpl.status == lay.ST_NOT_ACTIVE:
            txn = self.not_active_open.pop((inst, cpl.conn, cpl.tag), None)
            self.require(txn is not None, f"{where}: NOT_ACTIVE for no request to an inactive connection")
            self.check(cpl.rsn == 0, f"{where}: NOT_ACTIVE with rsn {cpl.rsn}")
        else:
            txn = self.initiator_txn(inst, cpl.conn, cpl.rsn)
            self.require(txn is not None, f"{where}: no such transaction")
            self.require(txn.completion is None, f"{where}: {txn.name()} completed twice")
            self.check(cpl.tag == txn.tag, f"{where}: tag {cpl.tag:#06x}, request {txn.tag:#06x}")
        self.check(cpl.op == txn.op, f"{where}: op {cpl.op}, request {txn.op}")
        status_name = lay.STATUS_NAMES.get(cpl.status, str(cpl.status))
        c = self.connection(inst, cpl.conn)
        give_up = cpl.status in (lay.ST_RETRY_EXHAUSTED, lay.ST_RECLAIMED)
        if not txn.not_active and c.reclaimed_from is not None:
            self.check(cpl.status == lay.ST_RECLAIMED, f"{where}: {txn.name()} completed with "
                       f"{status_name} after rsn {c.reclaimed_from} completed RECLAIMED")
        if cpl.status == lay.ST_RECLAIMED and c.reclaimed_from is None:
            c.reclaimed_from = cpl.rsn
        torn_down = c.tearing_down and cpl.status == lay.ST_TORN_DOWN
        if (c.may_give_up and give_up or torn_down) and not txn.not_active:
            # A dropped ACK or a teardown can turn any outcome into a give-up
            self.check(cpl.code == 0, f"{where}: code {cpl.code} with {status_name}")
            self.check(cpl.length == txn.length, f"{where}: length {cpl.length}, request {txn.length}")
        elif txn.expected is None:
            give_up = cpl.status in (lay.ST_RETRY_EXHAUSTED, lay.ST_RECLAIMED, lay.ST_TORN_DOWN)
            self.check(give_up and self.allow_give_up, f"{where}: {txn.name()} completed with "
                       f"{status_name} before any final answer")
            self.check(cpl.code == 0, f"{where}: code {cpl.code} with {status_name}")
            self.check(cpl.length == txn.length, f"{where}: length {cpl.length}, request {txn.length}")
        else:
            status, code, length = txn.expected
            self.check(cpl.status == status, f"{where}: {txn.name()} completed with {status_name}, "
                       f"expected {lay.STATUS_NAMES[status]}")
            self.check(cpl.code == code, f"{where}: code {cpl.code}, expected {code}")
            answers = [(a.kind, a.length) for a in txn.answers]
            self.check(cpl.length == length, f"{where}: length {cpl.length}, expected {length} "
                       f"(answers as kind and length: {answers})")
        if not txn.not_active:
            self.check_completion_order(txn, where)
        if txn.op == lay.OP_PULL:
            self.pull_completions[inst] = self.pull_completions.get(inst, 0) + 1
        txn.completion = cpl
        txn.completion_cycle = cycle
        return txn

    def check_completion_order(self, txn, where):
        c = self.connection(txn.inst, txn.conn)
        if txn.op == lay.OP_PUSH or c.ordered:
            rule = "push" if txn.op == lay.OP_PUSH else "ordered connection"
            self.check(c.lowest_open_rsn == txn.rsn, f"{where}: {rule} completed while rsn "
                       f"{c.lowest_open_rsn} is open")
        c.completed_rsns.add(txn.rsn)
        while c.lowest_open_rsn in c.completed_rsns:
            c.completed_rsns.discard(c.lowest_open_rsn)
            c.lowest_open_rsn = (c.lowest_open_rsn + 1) % lay.SEQ_MOD

    # Pull credits

    def pull_credit(self, inst):
        returned = self.pull_credits_returned.get(inst, 0) + 1
        self.pull_credits_returned[inst] = returned
        # A credit is not ordered against the completion stream, so it can come before
        # the pull's completion is taken, but never before the pull was accepted
        accepted = self.pulls_accepted.get(inst, 0)
        self.check(returned <= accepted, f"{inst}: pull credit {returned} returned with only "
                   f"{accepted} pulls accepted")
        self.progress += 1

    # End of test

    def open_transactions(self):
        return [t for t in self.transactions if t.completion is None]

    def open_answers(self):
        return [t for t in self.transactions
                if t.deliveries and not t.waiting_redelivery and len(t.answers) < len(t.deliveries)]

    def final_check(self):
        open_txns = self.open_transactions()
        listing = ", ".join(t.name() for t in open_txns[:8])
        self.check(not open_txns, f"{len(open_txns)} transactions never completed: {listing}")
        for txn in self.transactions:
            if txn.not_active:
                self.check(not txn.deliveries, f"{txn.name()}: NOT_ACTIVE request was delivered")
                continue
            if txn.completion.status in (lay.ST_SUCCESS, lay.ST_CIE):
                self.check(txn.deliveries, f"{txn.name()}: completed without a delivery")
                self.check(not txn.waiting_redelivery, f"{txn.name()}: completed while RNR'd")
        for inst, accepted in self.pulls_accepted.items():
            returned = self.pull_credits_returned.get(inst, 0)
            self.check(returned == accepted, f"{inst}: {returned} pull credits returned for "
                       f"{accepted} pulls")
        left = [t.name() for t in self.open_ttt.values()]
        self.check(not left, f"deliveries left unanswered: {', '.join(left[:8])}")
