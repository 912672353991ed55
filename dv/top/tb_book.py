"""Shared pieces of the book-level top tests."""

import os

from common.ame_tb import Figures
from model.checks import expand_compacted
from model.codes import Ev, Msg, OrdType, Rsn, Rtype, Side, StateCmd, Tif
from model.layouts import JournalRecord, MdMsg, OrderMsg, Report
from tb_env import Received
from tb_invariants import Invariants, SnapshotBook, check_trades
from tb_top_errors import CheckTest, Errors

NO_HANDLE = 0xFFFF
REG_SNAPSHOT_DEPTH = 0x034
REG_CMD_LEVEL = 0x06C
MASK32 = 0xFFFFFFFF
CYCLE_NS = 2.5


def arg_limits(max_qty=0, iceberg_shift=0, vi_ticks=0):
    return (max_qty & MASK32) | (iceberg_shift << 32) | (vi_ticks << 40)


def arg_bands(static=0, dynamic=0):
    return (static & MASK32) | (dynamic << 32)


class Group:
    """One sequenced item as seen on the journal, with the records that followed it."""

    def __init__(self, record):
        self.item = record.item
        self.msg = record.item.message()
        self.records = []

    @property
    def port(self):
        return self.item.port

    def kinds(self):
        return [(Rtype(r.rtype).name, r.reason, r.quantity) for r in self.records]

    def of(self, rtype, reason=None):
        return [r for r in self.records if r.rtype == rtype and (reason is None or r.reason == reason)]

    def fills(self):
        return [(r.price, r.quantity) for r in self.records if r.rtype == Rtype.JNL_TRADE]


def journal_groups(env):
    groups = []
    for frame in env.jnl.frames:
        record = JournalRecord.from_beats(frame.beats)
        if record.is_input:
            groups.append(Group(record))
        elif groups:
            groups[-1].records.append(record.report)
    for group in groups:
        group.records = expand_compacted(group.records)
    return groups


def md_messages(env):
    return [MdMsg.from_beats(f.beats) for f in env.md.frames]


def port_reports(env, port):
    return [Report.from_beats(f.beats) for f in env.rpt[port].frames]


class BookTest(CheckTest):
    """Joins the ports, opens the instruments, runs the scenario, then checks the model and the directed rules.
    Cycle figures noted in self.figures are raised as a FigureMiss only when every other check has passed."""

    PORTS = (0, 1, 2, 3)
    CONFIGS = {}
    INSTRUMENTS = ()
    REFERENCE = 200
    TICK_INTERVAL = 0
    STALLS = False
    ICEBERG_SHIFT = 8
    SNAPSHOT_DEPTH = 0

    async def body(self, env):
        self.errors = Errors()
        self.figures = Figures()
        self.next_id = {}
        self.wanted = []
        if self.STALLS:
            env.segment.stall_allowed = True
        for port, cfg in self.CONFIGS.items():
            await env.host.session_cfg(port, cfg)

        # The model takes one snapshot depth for the run, so it is set before the first tick
        if self.SNAPSHOT_DEPTH:
            await env.host.write(REG_SNAPSHOT_DEPTH, self.SNAPSHOT_DEPTH)
            self.depth = await env.host.read(REG_SNAPSHOT_DEPTH)
            env.snapshot_depth = self.depth
        if self.TICK_INTERVAL:
            env.tick_interval = self.TICK_INTERVAL
            await env.host.write64(0x024, self.TICK_INTERVAL)
        await env.join(*self.PORTS)
        await self.open_instruments(env, self.INSTRUMENTS, self.REFERENCE)
        await self.scenario(env)
        if self.TICK_INTERVAL:
            await env.host.write64(0x024, 0)
        if os.environ.get("AME_TEST_AGAINST_MODEL"):
            await env.quiesce()
            self.model = self.take_model_outputs(env)
        else:
            self.model = await self.finish(env)
        self.groups = journal_groups(env)
        self.check_wanted()
        self.check(env)
        self.errors.raise_if_any(type(self).__name__)
        self.figures.check(type(self).__name__)

    async def open_instruments(self, env, instruments, reference=200):
        for instrument in instruments:
            await self.paced_command(env, Ev.CMD_SET_REF_PRICE, instrument=instrument, arg=reference)
            await self.paced_command(env, Ev.CMD_SET_LIMITS, instrument=instrument,
                                     arg=arg_limits(iceberg_shift=self.ICEBERG_SHIFT))
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument=instrument, arg=StateCmd.OPEN)

    async def paced_command(self, env, code, instrument=0, session=0, arg=0):
        """A command written only when the command queue has room, because a write to a full queue is refused."""
        while await env.host.read(REG_CMD_LEVEL) > 4:
            await env.cycles(16)
        await env.host.command(code, instrument=instrument, session=session, arg=arg)

    async def scenario(self, env):
        raise NotImplementedError

    def take_model_outputs(self, env):
        """Check the test's own expectations against the model: the outputs seen are replaced by the model's.

        Only the sequenced stream is taken from the design, so this runs before the design has the features.
        """
        records = [JournalRecord.from_beats(f.beats) for f in env.jnl.frames]
        model = env.scoreboard.make_model(env)
        for record in records:
            if record.is_input:
                model.step(record.item)
        env.jnl.frames = [Received(record.beats(), 0, 0) for record in model.journal]
        env.md.frames = [Received(msg.beats(), 0, 0) for msg in model.md]
        for port in range(len(env.rpt)):
            env.rpt[port].frames = [Received(expected.report.beats(), 0, 0)
                                    for epoch in model.egress.epochs[port] for expected in epoch]
        invariants = Invariants()
        self.errors.extend(invariants.feed(model.journal))
        reports = [[Report.from_beats(f.beats) for f in port.frames] for port in env.rpt]
        self.errors.extend(check_trades(invariants.trades, model.md, reports, False))
        env.scoreboard.snapshots = SnapshotBook(env.snapshot_depth or 256)
        self.errors.extend(env.scoreboard.snapshots.feed(model.md))
        return model

    def check(self, env):
        pass

    # Stimulus

    def clordid(self, port):
        self.next_id[port] = self.next_id.get(port, 0) + 1
        return 1000 * (port + 1) + self.next_id[port]

    def post(self, env, port, msg, timestamp=None):
        env.gateways[port].post(msg, timestamp=timestamp)
        return msg.clordid

    def order(self, env, port, side, price, quantity, instrument, display=0, clordid=None, timestamp=None,
              **fields):
        msg = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=side, price=price, quantity=quantity,
                       orig_or_display=display, clordid=clordid or self.clordid(port), **fields)
        return self.post(env, port, msg, timestamp)

    async def rest(self, env, port, side, price, quantity, instrument, **fields):
        """Post an order and let it be sequenced before the next one."""
        clordid = self.order(env, port, side, price, quantity, instrument, **fields)
        await self.settle(env, (port,), cycles=60)
        return clordid

    def market(self, env, port, side, quantity, instrument, **fields):
        return self.order(env, port, side, 0, quantity, instrument, ord_type=OrdType.MARKET, **fields)

    def ioc(self, env, port, side, price, quantity, instrument, **fields):
        return self.order(env, port, side, price, quantity, instrument, tif=Tif.IOC, **fields)

    def fok(self, env, port, side, price, quantity, instrument, **fields):
        return self.order(env, port, side, price, quantity, instrument, tif=Tif.FOK, **fields)

    def post_only(self, env, port, side, price, quantity, instrument, **fields):
        return self.order(env, port, side, price, quantity, instrument, post_only=1, **fields)

    def replace(self, env, port, orig, side, price, quantity, instrument, clordid=None, timestamp=None, **fields):
        msg = OrderMsg(msg_type=Msg.REPLACE, instrument=instrument, side=side, price=price, quantity=quantity,
                       orig_or_display=orig, clordid=clordid or self.clordid(port), **fields)
        return self.post(env, port, msg, timestamp)

    def cancel(self, env, port, orig, instrument):
        msg = OrderMsg(msg_type=Msg.CANCEL, instrument=instrument, orig_or_display=orig, clordid=self.clordid(port))
        return self.post(env, port, msg)

    async def command(self, env, code, instrument=0, arg=0, session=0):
        await env.host.command(code, instrument=instrument, arg=arg, session=session)

    async def settle(self, env, ports=None, cycles=80):
        await super().settle(env, ports if ports is not None else self.PORTS, cycles)

    async def wait_ticks(self, env, count):
        await env.cycles(int(count * self.TICK_INTERVAL / CYCLE_NS) + 200)

    # Directed expectations, checked after the model comparison

    def expect(self, port, clordid, kinds=None, fills=None, msg_type=None, note=""):
        """Outcome of the last message of port with clordid: its record kinds and trade list."""
        self.wanted.append((port, clordid, kinds, fills, msg_type, note))

    def group(self, port, clordid, msg_type=None):
        found = [g for g in self.groups if not g.item.is_event and g.port == port and g.msg.clordid == clordid
                 and (msg_type is None or g.msg.msg_type == msg_type)]
        return found[-1] if found else None

    def check_wanted(self):
        for port, clordid, kinds, fills, msg_type, note in self.wanted:
            group = self.group(port, clordid, msg_type)
            label = f"port {port} id {clordid}{' (' + note + ')' if note else ''}"
            if group is None:
                self.errors.append(f"{label}: never sequenced")
                continue
            if kinds is not None:
                # The reason of a state record is left open
                seen = [(kind, 0 if kind == "JNL_STATE" else reason) for kind, reason, _ in group.kinds()
                        if kind != "JNL_TRADE"]
                want = [(Rtype(k).name, int(r)) for k, r in kinds]
                self.errors.expect(seen == want, f"{label}: outcomes {seen}, expected {want}")
            if fills is not None:
                self.errors.expect(group.fills() == fills, f"{label}: fills {group.fills()}, expected {fills}")


ACCEPT = (Rtype.ACCEPTED, 0)
REST = ACCEPT


def reject(reason):
    return (Rtype.REJECTED, reason)


def cancelled(reason):
    return (Rtype.CANCELLED, reason)


def replaced():
    return (Rtype.REPLACED, 0)


def scale(name, default):
    return int(os.environ.get(name, default))


__all__ = ["ACCEPT", "BookTest", "Group", "NO_HANDLE", "Rsn", "Rtype", "Side", "arg_bands", "arg_limits",
           "cancelled", "journal_groups", "md_messages", "port_reports", "reject", "replaced", "scale"]
