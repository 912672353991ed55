"""ame_report against the outcome model under random outcome streams and backpressure."""

import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import ame_tb
from model.codes import Ev, InstrState, Md, Oc, Rsn, Rtype, StateCmd
from model.layouts import EventMsg, MdMsg, Report
from model.codes import MASK32
from report_model import (FILL_END_FOLD, FILL_END_OPEN, FILL_END_SEND, REST_REFUSALS, SNAP_BEGIN, SNAP_END,
                          SNAP_LEVEL, Outcome, expected_streams, md_entry)

NUM_PORTS = 8
SESSION_CODES = (Ev.PORT_UP, Ev.PORT_DOWN, Ev.PORT_DEAD, Ev.SLOW_CONSUMER, Ev.CMD_KILL_SESSION,
                 Ev.CMD_UNKILL_SESSION)
COMMAND_CODES = (Ev.CMD_INSTR_STATE, Ev.CMD_SET_TICK, Ev.CMD_SET_BANDS, Ev.CMD_SET_LIMITS,
                 Ev.CMD_SET_REF_PRICE, Ev.CMD_RECENTER)
REPORT_KINDS = (Oc.ACCEPTED, Oc.REJECTED, Oc.CANCELLED, Oc.REPLACED, Oc.MASS_DONE, Oc.SESSION,
                Oc.FILL)
AUCTION = os.environ.get("AME_FEAT_AUCTION", "1") == "1"
SNAPSHOT = os.environ.get("AME_FEAT_SNAPSHOT", "1") == "1"
ALL_KINDS = (REPORT_KINDS + (Oc.INPUT, Oc.STATE, Oc.LEVEL) + ((Oc.AUCTION,) if AUCTION else ()) +
             ((Oc.SNAPSHOT,) if SNAPSHOT else ()))
REMAINDER_REASONS = (Rsn.IOC_REMAINDER, Rsn.MARKET_REMAINDER, Rsn.BAND_BREACH, Rsn.STP,
                     Rsn.MAP_FULL, Rsn.LEVEL_FULL, Rsn.LEVEL_TOTAL, Rsn.STORE_FULL)


class Stream:
    """Random outcome stream shaped like the book engine's: items of one OC_INPUT and more."""

    def __init__(self, rng):
        self.rng = rng
        self.gseq = 0
        self.outcomes = []

    def field(self, bits):
        return self.rng.getrandbits(bits)

    def outcome(self, kind, **fields):
        r = self.rng
        base = dict(
            reason=r.choice([0, 6, 17, 21, 32, 41, 42]), session=r.randrange(NUM_PORTS),
            instrument=self.field(6), side=self.field(1), clordid=self.field(32),
            handle_valid=self.field(1), handle=self.field(14), price=self.field(32),
            quantity=self.field(32), leaves=self.field(32), passive_session=r.randrange(NUM_PORTS),
            passive_handle=self.field(14), passive_leaves=self.field(32),
            md_valid=int(r.random() < 0.5), md_side=self.field(1), md_price=self.field(32),
            md_qty=self.field(32), gseq=self.field(64), is_event=self.field(1),
            port=r.randrange(NUM_PORTS), payload=self.field(256))
        base.update(fields)
        return Outcome(kind=kind, **base)

    def fill(self, session, passive, **fields):
        return self.outcome(Oc.FILL, session=session, passive_session=passive, **fields)

    def matching(self, port, clordid):
        """Fills and self-trade cancels of one aggressor, then its remainder. A remainder cancel
        right after a fill is folded into that fill's trade record, unless it is a rest refusal. Each
        fill is marked as the book engine may mark it: open, to send when nothing folds into it, or to
        fold with the reason of the cancel that comes next."""
        r = self.rng
        body = []
        aggressor = dict(session=port, clordid=clordid, handle_valid=self.field(1), handle=self.field(14))
        left = self.field(32)
        for _ in range(r.randrange(5)):
            if r.random() < 0.25:
                body.append(self.outcome(Oc.CANCELLED, session=r.randrange(NUM_PORTS), clordid=0,
                                         handle_valid=1, handle=aggressor["handle"] ^ (1 + self.field(13)),
                                         reason=Rsn.STP, leaves=0, md_valid=1))
            else:
                left = self.field(31) + 1
                body.append(self.outcome(Oc.FILL, passive_session=r.choice([port, r.randrange(NUM_PORTS)]),
                                         leaves=left, fill_end=r.choice((FILL_END_OPEN, FILL_END_SEND)),
                                         **aggressor))
        if r.random() < 0.4:
            end = self.outcome(Oc.LEVEL, session=port, md_valid=1)
        else:
            end = self.outcome(Oc.CANCELLED, leaves=0, quantity=left, reason=r.choice(REMAINDER_REASONS),
                               **aggressor)
        if body and body[-1].kind == Oc.FILL:
            last = body[-1]
            if end.kind == Oc.CANCELLED and end.reason not in REST_REFUSALS:
                last.fill_end = r.choice((FILL_END_OPEN, FILL_END_FOLD))
                last.reason = end.reason if last.fill_end == FILL_END_FOLD else last.reason
            else:
                last.fill_end = r.choice((FILL_END_OPEN, FILL_END_SEND))
        body.append(end)
        if r.random() < 0.2:
            body.append(self.outcome(Oc.STATE, session=0, md_valid=0,
                                     quantity=InstrState.VOLATILITY))
        return body

    def uncross(self):
        """Uncross fills with their level messages, the auction message and the move."""
        r = self.rng
        body = []
        for _ in range(r.randrange(1, 5)):
            buyer = r.randrange(NUM_PORTS)
            seller = r.choice([buyer, r.randrange(NUM_PORTS)])
            body.append(self.fill(buyer, seller, side=0, uncross=1))
            if r.random() < 0.3:
                body.append(self.outcome(Oc.LEVEL, md_valid=1, md_side=1))
        body.append(self.outcome(Oc.AUCTION, session=0, side=0, md_valid=0))
        body.append(self.outcome(Oc.STATE, session=0, md_valid=0,
                                 quantity=InstrState.CONTINUOUS))
        return body

    def snapshot(self):
        r = self.rng
        instrument = self.field(6)
        levels = [self.outcome(Oc.SNAPSHOT, snap_part=SNAP_LEVEL, session=0,
                               instrument=instrument, md_valid=0, side=side)
                  for side in (0, 1) for _ in range(r.randrange(4))]
        # Begin and end carry stray side and price bits, which must not reach the messages
        begin = self.outcome(Oc.SNAPSHOT, snap_part=SNAP_BEGIN, session=0,
                             instrument=instrument, quantity=r.randrange(5), md_valid=0)
        end = self.outcome(Oc.SNAPSHOT, snap_part=SNAP_END, session=0,
                           instrument=instrument, quantity=len(levels), md_valid=0)
        return [begin] + levels + [end]

    def item(self):
        r = self.rng
        self.gseq += 1
        body = []
        if r.random() < 0.6:
            port = r.randrange(NUM_PORTS)
            head = self.outcome(Oc.INPUT, is_event=0, port=port, gseq=self.gseq)
            shape = r.randrange(8)
            if shape == 0:
                # The session stage repeats any instrument field
                body.append(self.outcome(Oc.REJECTED, session=port, md_valid=0, instrument=self.field(8)))
            elif shape == 1:
                clordid = self.field(32)
                body.append(self.outcome(Oc.ACCEPTED, session=port, clordid=clordid, md_valid=0))
                body += self.matching(port, clordid)
            elif shape == 5:
                clordid = self.field(32)
                body.append(self.outcome(Oc.ACCEPTED, session=port, clordid=clordid, md_valid=0))
                body.append(self.outcome(Oc.CANCELLED, session=port, clordid=clordid, leaves=0,
                                         reason=Rsn.FOK_KILL, md_valid=0))
            elif shape == 6:
                clordid = self.field(32)
                body.append(self.outcome(Oc.REPLACED, session=port, clordid=clordid, md_valid=0))
                body.append(self.outcome(Oc.LEVEL, session=port, md_valid=1))
                if r.random() < 0.5:
                    body += self.matching(port, clordid)
            elif shape == 7:
                body.append(self.outcome(Oc.REJECTED, session=port, md_valid=0,
                                         reason=r.choice([Rsn.CALL_PHASE, Rsn.ICEBERG_PEAK])))
            elif shape == 2:
                body.append(self.outcome(Oc.CANCELLED, session=port, reason=Rsn.USER_CANCEL))
            elif shape == 3:
                for _ in range(r.randrange(4)):
                    body.append(self.outcome(Oc.CANCELLED, session=port, clordid=0,
                                             reason=Rsn.MASS_CANCEL))
                body.append(self.outcome(Oc.MASS_DONE, session=port, md_valid=0, instrument=self.field(8)))
            else:
                body.append(self.outcome(Oc.REJECTED, session=port, md_valid=0,
                                         reason=Rsn.UNKNOWN_ORDER))
        else:
            code = r.choice(SESSION_CODES + COMMAND_CODES +
                            (Ev.TICK, Ev.TICK, Ev.JOURNAL_STALL, Ev.CMD_KILL_INSTR))
            session = r.randrange(NUM_PORTS)
            event = EventMsg(timestamp=self.field(64), code=code, session=session,
                             instrument=self.field(6), arg=self.field(64))
            payload = event.pack()
            head = self.outcome(Oc.INPUT, is_event=1, port=session, gseq=self.gseq,
                                payload=payload)
            if code in SESSION_CODES:
                for _ in range(r.randrange(3)):
                    body.append(self.outcome(Oc.CANCELLED, session=session, clordid=0,
                                             reason=Rsn.DISCONNECT))
                body.append(self.outcome(Oc.SESSION, session=session, reason=Rsn.NONE,
                                         md_valid=0, is_event=1, port=session,
                                         gseq=self.gseq, payload=payload))
            elif code == Ev.CMD_INSTR_STATE and AUCTION and r.random() < 0.3:
                body += self.uncross()
            elif code in COMMAND_CODES:
                if r.random() < 0.5:
                    body.append(self.outcome(Oc.STATE, session=0, md_valid=0))
                else:
                    body.append(self.outcome(Oc.REJECTED, session=0, md_valid=0,
                                             reason=Rsn.BAD_COMMAND, instrument=self.field(8)))
            elif code == Ev.CMD_KILL_INSTR:
                for _ in range(r.randrange(4)):
                    body.append(self.outcome(Oc.CANCELLED, session=r.randrange(NUM_PORTS),
                                             clordid=0, leaves=0, reason=Rsn.INSTR_KILL,
                                             md_valid=1))
                body.append(self.outcome(Oc.STATE, session=0, md_valid=0,
                                         quantity=InstrState.HALTED))
            elif code == Ev.TICK:
                if AUCTION and r.random() < 0.3:
                    body += self.uncross()
                if SNAPSHOT:
                    body += self.snapshot()
        head.md_valid = 0
        item = [head] + body
        item[-1].last = 1
        self.outcomes.extend(item)

    def extend(self, items):
        for _ in range(items):
            self.item()
        return self.outcomes


class Harness:
    """Drives outcomes and plays the journal port: beats are collected into records, and the count of
    records taken reaches jnl_taken_i one cycle after each last beat, as from ame_journal."""

    def __init__(self, dut):
        self.dut = dut
        self.taken = 0
        self.beats = []
        self.md_seq = 1

    async def reset(self):
        dut = self.dut
        dut.in_valid_i.value = 0
        dut.in_i.value = 0
        dut.jnl_ready_i.value = 0
        dut.md_ready_i.value = 0
        dut.jnl_taken_i.value = 0
        self.taken = 0
        self.beats = []
        self.md_seq = 1
        await ame_tb.start(dut)

    async def run(self, outcomes, rng, in_rate, jnl_rate, md_rate, idle_after=40, jnl_pattern=None, gaps=None):
        """Drive outcomes, collect every output, and return what was seen. jnl_pattern, when given, is
        called with the cycle number and returns whether the journal port is ready. gaps, when given, holds
        for each outcome the idle cycles between the one before it being taken and its offer."""
        dut = self.dut
        index = 0
        cycle = 0
        idle = 0
        wait = 0
        seen = new_seen()
        valid = False
        while idle < idle_after:
            await FallingEdge(dut.clk_i)
            if wait:
                wait -= 1
            elif not valid and index < len(outcomes) and rng.random() < in_rate:
                valid = True
                dut.in_i.value = outcomes[index].pack()
            dut.in_valid_i.value = int(valid)
            ready = jnl_pattern(cycle) if jnl_pattern else rng.random() < jnl_rate
            dut.jnl_ready_i.value = int(ready)
            dut.md_ready_i.value = int(rng.random() < md_rate)
            dut.jnl_taken_i.value = self.taken & 0xFF
            await ReadOnly()
            cycle += 1
            busy = False

            if valid and int(dut.in_ready_o.value):
                seen["accept_cycles"].append(cycle)
                index += 1
                valid = False
                busy = True
                if gaps and index < len(outcomes):
                    wait = gaps[index]

            reports = {}
            for port in range(NUM_PORTS):
                if int(dut.rpt_valid_o[port].value):
                    rpt = int(dut.rpt_o[port].value)
                    reports[port] = (rpt, bool(int(dut.rpt_reopen_o[port].value)))
                else:
                    assert not int(dut.rpt_reopen_o[port].value), f"reopen without report on {port}"
            if reports:
                seen["reports"].append(reports)
                seen["report_cycles"].append(cycle)
                seen["report_taken"].append(self.taken)
                busy = True

            if int(dut.jnl_valid_o.value) and int(dut.jnl_ready_i.value):
                self.beats.append(int(dut.jnl_beat_o.value))
                if int(dut.jnl_last_o.value):
                    record = self.beats
                    self.beats = []
                    self.taken += 1
                    assert record[0] & MASK32 == 0, "beat 0 carries bits in the sequence number half"
                    record[0] |= self.taken & MASK32
                    seen["journal"].append(record)
                    seen["journal_cycles"].append(cycle)
                busy = True
            if int(dut.md_valid_o.value) and int(dut.md_ready_i.value):
                seen["md"].append(md_entry(int(dut.md_o.value), self.md_seq))
                seen["md_taken"].append(self.taken)
                seen["md_cycles"].append(cycle)
                self.md_seq = (self.md_seq + 1) & MASK32
                busy = True

            pending = (index < len(outcomes) or int(dut.jnl_valid_o.value) or int(dut.md_valid_o.value)
                       or self.beats)
            idle = 0 if (busy or pending) else idle + 1
        return seen


def new_seen():
    return {"reports": [], "journal": [], "md": [], "accept_cycles": [], "report_cycles": [],
            "report_taken": [], "journal_cycles": [], "md_taken": [], "md_cycles": []}


def merge_seen(total, part):
    for key in total:
        total[key].extend(part[key])


def compare(outcomes, seen):
    exp = expected_streams(outcomes)
    assert len(seen["accept_cycles"]) == len(outcomes), "not every outcome was taken"

    # Reports, grouped by the cycle they leave in, each after the record at its position
    assert len(seen["reports"]) == len(exp.reports), (
        f"{len(seen['reports'])} report cycles, expected {len(exp.reports)}")
    for n, (got, want) in enumerate(zip(seen["reports"], exp.reports)):
        assert sorted(got) == sorted(want), f"report group {n}: ports {sorted(got)} expected {sorted(want)}"
        for port, (rpt, reopen) in want.items():
            got_rpt, got_reopen = got[port]
            diff = Report.unpack(got_rpt).diff(Report.unpack(rpt.pack()))
            assert not diff, f"report group {n} port {port}: {diff}"
            assert got_reopen == reopen, f"report group {n} port {port}: reopen {got_reopen}"
        assert seen["report_taken"][n] >= exp.report_positions[n], (
            f"report group {n} left with {seen['report_taken'][n]} records taken, "
            f"its journal position is {exp.report_positions[n]}")

    # Journal
    assert len(seen["journal"]) == len(exp.journal), (
        f"{len(seen['journal'])} journal records, expected {len(exp.journal)}")
    for n, (got, want) in enumerate(zip(seen["journal"], exp.journal)):
        assert len(got) == len(want), f"journal record {n}: {len(got)} beats, expected {len(want)}"
        if got != want:
            lines = [f"beat {i}: {g:#018x} expected {w:#018x}"
                     for i, (g, w) in enumerate(zip(got, want)) if g != w]
            raise AssertionError(f"journal record {n} ({Report.unpack(want[0])}): " + "; ".join(lines))

    # Market data, each after the record at its position
    assert len(seen["md"]) == len(exp.md), f"{len(seen['md'])} md messages, expected {len(exp.md)}"
    for n, (got, want) in enumerate(zip(seen["md"], exp.md)):
        diff = got.diff(MdMsg.unpack(want.pack()))
        assert not diff, f"md message {n}: {diff}"
        assert seen["md_taken"][n] >= exp.md_positions[n], (
            f"md message {n} left with {seen['md_taken'][n]} records taken, "
            f"its journal position is {exp.md_positions[n]}")
    return exp


@cocotb.test()
async def random_streams(dut):
    """Every outcome kind, fills between two sessions and self-fills, under random backpressure."""
    harness = Harness(dut)
    rng = ame_tb.rng("report-random")
    await harness.reset()
    stream = Stream(rng)
    for phase in range(12):
        stream.extend(40)
    outcomes = stream.outcomes
    rates = [(1.0, 1.0, 1.0), (0.7, 0.5, 0.5), (1.0, 0.2, 1.0), (1.0, 1.0, 0.2), (0.3, 0.9, 0.9)]
    # Rates are changed per run by splitting the stream at item boundaries
    seen_all = new_seen()
    ends = [n + 1 for n, o in enumerate(outcomes) if o.last]
    cuts = [0] + [ends[len(ends) * (n + 1) // len(rates) - 1] for n in range(len(rates))]
    for n, (in_rate, jnl_rate, md_rate) in enumerate(rates):
        part = outcomes[cuts[n]:cuts[n + 1]]
        seen = await harness.run(part, rng, in_rate, jnl_rate, md_rate)
        merge_seen(seen_all, seen)
    exp = compare(outcomes, seen_all)
    assert exp.folds > 8, f"only {exp.folds} remainder cancels folded into trade records"
    marked = sum(o.kind == Oc.FILL and o.fill_end == FILL_END_FOLD for o in outcomes)
    assert 3 <= marked < exp.folds, f"{marked} of {exp.folds} folds marked on their fill"
    kinds = {o.kind for o in outcomes}
    assert set(ALL_KINDS) <= kinds
    self_fills = sum(1 for o in outcomes if o.kind == Oc.FILL and o.session == o.passive_session)
    assert self_fills > 10 and exp.fills - self_fills > 10
    uncross = [o for o in outcomes if o.kind == Oc.FILL and o.uncross]
    if AUCTION:
        assert sum(o.session == o.passive_session for o in uncross) > 3
        assert sum(o.session != o.passive_session for o in uncross) > 3
    else:
        assert not uncross
    parts = {o.snap_part for o in outcomes if o.kind == Oc.SNAPSHOT}
    assert parts == ({SNAP_BEGIN, SNAP_LEVEL, SNAP_END} if SNAPSHOT else set())
    dut._log.info("%d outcomes, %d report groups, %d journal records, %d md messages, %d fills, %d folds",
                  len(outcomes), len(exp.reports), len(exp.journal), len(exp.md), exp.fills, exp.folds)


@cocotb.test()
async def directed_kinds(dut):
    """One outcome of each kind with fixed fields, including the port-up reopen."""
    harness = Harness(dut)
    rng = ame_tb.rng("report-directed")
    await harness.reset()
    up = EventMsg(timestamp=77, code=Ev.PORT_UP, session=5, arg=0x1234).pack()
    cmd = EventMsg(timestamp=78, code=Ev.CMD_RECENTER, session=0, instrument=3, arg=65).pack()
    outcomes = [
        Outcome(kind=Oc.INPUT, is_event=1, port=5, gseq=1, payload=up),
        Outcome(kind=Oc.SESSION, session=5, is_event=1, port=5, gseq=1, payload=up, last=1),
        Outcome(kind=Oc.INPUT, is_event=0, port=5, gseq=2, payload=(1 << 255) | 0xABCDEF),
        Outcome(kind=Oc.ACCEPTED, session=5, instrument=9, side=1, clordid=0xC0FFEE, handle_valid=1,
                handle=0x3FFF, price=0xFFFFFFF6, quantity=100),
        Outcome(kind=Oc.FILL, session=5, instrument=9, side=1, clordid=0xC0FFEE, handle_valid=0,
                handle=12, price=0xFFFFFFF6, quantity=40, leaves=60, passive_session=2,
                passive_handle=7, passive_leaves=0, md_valid=1, md_side=0, md_price=0xFFFFFFF6,
                md_qty=0),
        Outcome(kind=Oc.FILL, session=5, instrument=9, side=1, clordid=0xC0FFEE, handle_valid=1,
                handle=12, price=0xFFFFFFF5, quantity=60, leaves=0, passive_session=5,
                passive_handle=8, passive_leaves=5, md_valid=1, md_side=0, md_price=0xFFFFFFF5,
                md_qty=5, last=1),
        Outcome(kind=Oc.INPUT, is_event=1, port=0, gseq=3, payload=cmd),
        Outcome(kind=Oc.REJECTED, session=0, instrument=3, reason=Rsn.RECENTER_REFUSED, last=1),
        Outcome(kind=Oc.INPUT, is_event=1, port=0, gseq=4, payload=cmd),
        Outcome(kind=Oc.STATE, session=0, instrument=3, quantity=2, price=500, last=1),
        Outcome(kind=Oc.INPUT, is_event=0, port=5, gseq=5, payload=3),
        Outcome(kind=Oc.ACCEPTED, session=5, instrument=1, handle_valid=1, handle=20, price=10,
                quantity=3, leaves=3),
        Outcome(kind=Oc.LEVEL, session=5, instrument=1, handle_valid=1, handle=20, price=10,
                quantity=3, md_valid=1, md_side=0, md_price=10, md_qty=3, last=1),
        # Instrument fields above 63: a reject and a mass-cancel-done repeat the message's, and a refused
        # command its own
        Outcome(kind=Oc.INPUT, is_event=0, port=2, gseq=6, payload=6),
        Outcome(kind=Oc.REJECTED, session=2, instrument=64, side=0, clordid=1, reason=Rsn.BAD_FIELD, price=100,
                quantity=1, last=1),
        Outcome(kind=Oc.INPUT, is_event=0, port=2, gseq=7, payload=7),
        Outcome(kind=Oc.MASS_DONE, session=2, instrument=200, side=1, clordid=0x77, quantity=0, last=1),
        Outcome(kind=Oc.INPUT, is_event=1, port=0, gseq=8, payload=cmd),
        Outcome(kind=Oc.REJECTED, session=0, instrument=255, reason=Rsn.BAD_COMMAND, last=1),
    ]
    seen = await harness.run(outcomes, rng, 1.0, 1.0, 1.0)
    exp = compare(outcomes, seen)
    assert [sorted(g) for g in exp.reports] == [[5], [5], [2, 5], [5], [5], [2], [2]]
    assert [exp.reports[n][2][0].instrument for n in (5, 6)] == [64, 200]
    instruments = [Report.unpack(rec[0]).instrument for rec in seen["journal"][-6:]]
    assert instruments == [0, 64, 0, 200, 0, 255], instruments
    assert exp.reports[0][5][1], "port-up report must carry reopen"
    assert exp.reports[2][5][0].match_or_leaves2 == 1 and exp.reports[2][2][0].match_or_leaves2 == 1
    assert [m.mtype for m in exp.md] == [2, 1, 2, 1, 3, 1]


@cocotb.test()
async def throughput_and_latency(dut):
    """With the outputs always ready the journal sets the pace, a 4-beat record every 4 cycles, and each
    report leaves at most 6 cycles after the journal port has taken its record."""
    harness = Harness(dut)
    rng = ame_tb.rng("report-rate")
    await harness.reset()
    stream = Stream(rng)
    singles = [stream.outcome(Oc.ACCEPTED if n % 2 else Oc.CANCELLED, md_valid=int(n % 3 == 0))
               for n in range(200)]
    seen = await harness.run(singles, rng, 1.0, 1.0, 1.0)
    accepts = seen["accept_cycles"]
    assert accepts[-1] - accepts[0] <= 4 * (len(accepts) - 1), "records slower than one per 4 cycles"
    exp = expected_streams(singles)
    lags = [cycle - seen["journal_cycles"][position - 1]
            for cycle, position in zip(seen["report_cycles"], exp.report_positions)]
    assert max(lags) <= 6, f"reports left up to {max(lags)} cycles after their record"
    dut._log.info("report after its record's last beat: %d to %d cycles", min(lags), max(lags))

    # Fills go at one every 4 cycles, each trade record held until the next fill shows up
    fills = [stream.fill(1, 2, md_valid=1) for _ in range(100)]
    fills[-1].last = 1
    seen_fills = await harness.run(fills, rng, 1.0, 1.0, 1.0)
    accepts = seen_fills["accept_cycles"]
    assert accepts[-1] - accepts[0] <= 4 * len(accepts), "fills slower than one per 4 cycles"
    records = seen_fills["journal_cycles"]
    assert max(b - a for a, b in zip(records, records[1:])) == 4, "trade records not back to back"

    merge_seen(seen, seen_fills)
    compare(singles + fills, seen)


async def offer_one(dut, outcome):
    await FallingEdge(dut.clk_i)
    dut.in_i.value = outcome.pack()
    dut.in_valid_i.value = 1
    await ReadOnly()
    assert int(dut.in_ready_o.value), "input not ready"
    await FallingEdge(dut.clk_i)
    dut.in_valid_i.value = 0


@cocotb.test()
async def journal_offered_before_ready(dut):
    """A journal record is offered while the journal output is not ready, and leaves once it is."""
    harness = Harness(dut)
    await harness.reset()
    outcome = Outcome(kind=Oc.INPUT, is_event=0, port=3, gseq=9, payload=0x5EED_0042, last=1)
    want = expected_streams([outcome]).journal
    assert len(want) == 1
    await offer_one(dut, outcome)

    # Valid must never wait for ready, so beat 0 shows up within the report latency
    for _ in range(4):
        await ReadOnly()
        if int(dut.jnl_valid_o.value):
            break
        await FallingEdge(dut.clk_i)
    else:
        raise AssertionError("journal record held back while jnl_ready_i was low")

    for _ in range(10):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.jnl_valid_o.value), "journal record withdrawn before it was taken"
        assert not int(dut.jnl_last_o.value), "beat 0 marked last"

    got = []
    while True:
        await FallingEdge(dut.clk_i)
        dut.jnl_ready_i.value = 1
        await ReadOnly()
        assert int(dut.jnl_valid_o.value), "journal record cut short"
        got.append(int(dut.jnl_beat_o.value))
        if int(dut.jnl_last_o.value):
            break
    got[0] |= 1
    assert got == want[0], f"journal record {[hex(b) for b in got]} expected {[hex(b) for b in want[0]]}"
    await FallingEdge(dut.clk_i)
    dut.jnl_ready_i.value = 0
    await ReadOnly()
    assert not int(dut.jnl_valid_o.value), "journal record offered twice"


@cocotb.test()
async def journal_held(dut):
    """A journal port held not ready holds every report and market data message behind it, for longer than
    any stall bound, and the report stage then holds its input. Once the port is ready everything leaves in
    order, each report and message after its record. The same run serves as the high-water case: while the
    journal is held no report reaches any egress queue, so no queue can reach its mark."""
    harness = Harness(dut)
    rng = ame_tb.rng("report-journal-held")
    await harness.reset()
    stream = Stream(rng)
    outcomes = stream.extend(80)
    hold = 3000
    seen = await harness.run(outcomes, rng, 1.0, 1.0, 1.0, jnl_pattern=lambda cycle: cycle > hold)
    assert not [c for c in seen["report_cycles"] if c <= hold + 1], "a report left while the journal was held"
    assert not [c for c in seen["md_cycles"] if c <= hold + 1], "a md message left while the journal was held"
    taken_while_held = sum(1 for c in seen["accept_cycles"] if c <= hold)
    assert taken_while_held < len(outcomes), "the report stage never held its input"
    exp = compare(outcomes, seen)
    dut._log.info("%d of %d outcomes taken while the journal was held, %d report groups, %d md messages",
                  taken_while_held, len(outcomes), len(exp.reports), len(exp.md))


FOLD_REASONS = (Rsn.IOC_REMAINDER, Rsn.MARKET_REMAINDER, Rsn.MAP_FULL, Rsn.LEVEL_FULL, Rsn.LEVEL_TOTAL,
                Rsn.STORE_FULL, Rsn.STP, Rsn.BAND_BREACH)


def fold_outcomes(marked=False):
    """Limit IOCs with one fill and a remainder cancel for each remainder reason, and the cases that
    keep a cancel's own record. Marked, each fill says what the book engine knows of its end: a fill
    before a cancel that folds carries the cancel's reason, and one before a rest refusal is sent as it
    is."""
    outcomes = []
    gseq = 0
    for reason in FOLD_REASONS:
        gseq += 1
        order = dict(session=4, instrument=2, side=0, clordid=0x900 + gseq, handle_valid=1, handle=40 + gseq)
        mark = {}
        if marked:
            mark = dict(fill_end=FILL_END_SEND) if reason in REST_REFUSALS else dict(fill_end=FILL_END_FOLD,
                                                                                       reason=reason)
        outcomes += [
            Outcome(kind=Oc.INPUT, is_event=0, port=4, gseq=gseq, payload=gseq),
            Outcome(kind=Oc.ACCEPTED, price=100, quantity=10, leaves=10, **order),
            Outcome(kind=Oc.FILL, price=100, quantity=3, leaves=7, passive_session=1, passive_handle=9,
                    passive_leaves=0, md_valid=1, md_side=1, md_price=100, md_qty=0, **mark, **order),
            Outcome(kind=Oc.CANCELLED, reason=reason, price=100, quantity=7, leaves=0, last=1, **order),
        ]
    order = dict(session=4, instrument=2, side=0, clordid=0x990, handle_valid=1, handle=90)
    outcomes += [
        # A resting order's STP cancel between the fill and the remainder: both cancels keep their records
        Outcome(kind=Oc.INPUT, is_event=0, port=4, gseq=20, payload=20),
        Outcome(kind=Oc.ACCEPTED, price=100, quantity=10, leaves=10, **order),
        Outcome(kind=Oc.FILL, price=100, quantity=3, leaves=7, passive_session=1, passive_handle=9,
                passive_leaves=0, **order),
        Outcome(kind=Oc.CANCELLED, session=4, instrument=2, side=1, reason=Rsn.STP, handle_valid=1,
                handle=91, price=100, quantity=5, md_valid=1, md_side=1, md_price=100, md_qty=0),
        Outcome(kind=Oc.CANCELLED, reason=Rsn.STP, price=100, quantity=7, leaves=0, last=1, **order),
        # A fill that ends its item, then a user cancel of the same order ID in the next item
        Outcome(kind=Oc.INPUT, is_event=0, port=4, gseq=21, payload=21),
        Outcome(kind=Oc.ACCEPTED, price=100, quantity=3, leaves=3, **order),
        Outcome(kind=Oc.FILL, price=100, quantity=3, leaves=0, passive_session=4, passive_handle=9,
                passive_leaves=2, last=1, **order),
        Outcome(kind=Oc.INPUT, is_event=0, port=4, gseq=22, payload=22),
        Outcome(kind=Oc.CANCELLED, reason=Rsn.USER_CANCEL, price=100, quantity=2, leaves=0, last=1,
                **dict(order, handle=91)),
        # A fill that rests its remainder
        Outcome(kind=Oc.INPUT, is_event=0, port=4, gseq=23, payload=23),
        Outcome(kind=Oc.ACCEPTED, price=100, quantity=10, leaves=10, **order),
        Outcome(kind=Oc.FILL, price=100, quantity=3, leaves=7, passive_session=1, passive_handle=9,
                passive_leaves=0, **(dict(fill_end=FILL_END_SEND) if marked else {}), **order),
        Outcome(kind=Oc.LEVEL, session=4, instrument=2, md_valid=1, md_side=0, md_price=100, md_qty=7,
                last=1),
    ]
    return outcomes


@cocotb.test()
async def remainder_fold(dut):
    """The cancel of an aggressor's remainder right after its trade writes no record: the trade record
    carries its reason, and its report waits for the trade record. A rest refusal keeps its own record.
    The same holds whether the fills are marked by what the engine knows or left open."""
    harness = Harness(dut)
    rng = ame_tb.rng("report-fold")
    await harness.reset()
    seen_all = new_seen()
    driven = []
    folding = [reason for reason in FOLD_REASONS if reason not in REST_REFUSALS]
    for marked in (False, True):
        outcomes = fold_outcomes(marked)
        for in_rate, jnl_rate, md_rate in ((1.0, 1.0, 1.0), (0.5, 0.3, 0.6)):
            seen = await harness.run(outcomes, rng, in_rate, jnl_rate, md_rate)
            records = [Report.unpack(rec[0]) for rec in seen["journal"]]
            ioc = []
            for reason in FOLD_REASONS:
                ioc += [Rtype.JNL_INPUT_MSG, Rtype.ACCEPTED, Rtype.JNL_TRADE]
                if reason in REST_REFUSALS:
                    ioc.append(Rtype.CANCELLED)
            count = len(ioc)
            assert [r.rtype for r in records[:count]] == ioc, [r.rtype for r in records[:count]]
            assert sum(len(rec) for rec in seen["journal"][:3]) == 14, "an IOC with one fill is not 14 beats"
            reasons = [r.reason for r in records[:count] if r.rtype == Rtype.JNL_TRADE]
            assert reasons == [reason if reason not in REST_REFUSALS else 0 for reason in FOLD_REASONS], reasons
            refusals = [r.reason for r in records[:count] if r.rtype == Rtype.CANCELLED]
            assert refusals == list(REST_REFUSALS), refusals
            assert [r.rtype for r in records[count:]] == [
                Rtype.JNL_INPUT_MSG, Rtype.ACCEPTED, Rtype.JNL_TRADE, Rtype.CANCELLED, Rtype.CANCELLED,
                Rtype.JNL_INPUT_MSG, Rtype.ACCEPTED, Rtype.JNL_TRADE, Rtype.JNL_INPUT_MSG, Rtype.CANCELLED,
                Rtype.JNL_INPUT_MSG, Rtype.ACCEPTED, Rtype.JNL_TRADE], [r.rtype for r in records[count:]]
            assert all(r.reason == 0 for r in records[count:] if r.rtype == Rtype.JNL_TRADE)
            cancels = [Report.unpack(g[4][0]) for g in seen["reports"] if 4 in g
                       and Report.unpack(g[4][0]).rtype == Rtype.CANCELLED]
            assert len(cancels) == 8 + 3, f"{len(cancels)} cancel reports"
            merge_seen(seen_all, seen)
            driven += outcomes
    exp = compare(driven, seen_all)
    assert exp.folds == 4 * len(folding)


def sweep_end_outcomes(end, gseq):
    """A new order's accept and eight fills, one every 4 cycles as the sweep sends them, then its end: a
    remainder cancel that folds into the last fill (fold), a level update of a remainder that rests,
    which the rest engine sends 9 cycles after the last fill (rest), or a rest refusal that comes as late
    (refusal). The last fill is marked as the sweep marks it, or left open (open_fold, open_rest)."""
    order = dict(session=3, instrument=5, side=1, clordid=0x700 + gseq, handle_valid=1, handle=60 + gseq)
    outcomes = [Outcome(kind=Oc.INPUT, is_event=0, port=3, gseq=gseq, payload=gseq),
                Outcome(kind=Oc.ACCEPTED, price=30, quantity=20, leaves=20, **order)]
    gaps = [0, 0]
    for fill in range(8):
        outcomes.append(Outcome(kind=Oc.FILL, price=30 - fill, quantity=2, leaves=20 - 2 * (fill + 1),
                                passive_session=fill % 3, passive_handle=fill, passive_leaves=0, md_valid=1,
                                md_side=0, md_price=30 - fill, md_qty=0, **order))
        gaps.append(0 if fill == 0 else 3)
    last = outcomes[-1]
    if end in ("fold", "open_fold"):
        if end == "fold":
            last.fill_end, last.reason = FILL_END_FOLD, Rsn.MARKET_REMAINDER
        outcomes.append(Outcome(kind=Oc.CANCELLED, reason=Rsn.MARKET_REMAINDER, price=0, quantity=4, leaves=0,
                                last=1, **order))
        gaps.append(0)
    elif end == "refusal":
        last.fill_end = FILL_END_SEND
        outcomes.append(Outcome(kind=Oc.CANCELLED, reason=Rsn.MAP_FULL, price=30, quantity=4, leaves=0, last=1,
                                **order))
        gaps.append(8)
    else:
        if end == "rest":
            last.fill_end = FILL_END_SEND
        outcomes.append(Outcome(kind=Oc.LEVEL, price=30, quantity=4, leaves=4, md_valid=1, md_side=1,
                                md_price=30, md_qty=4, last=1, **order))
        gaps.append(8)
    return outcomes, gaps


@cocotb.test()
async def last_fill_pace(dut):
    """With every output ready, the trade records of a sweep leave 4 cycles apart on the journal port, the
    last one included, when the sweep marks its last fill: folded into by the remainder cancel that
    follows at once, or sent at once before a rest or a rest refusal that comes later. Left open, the last
    record waits for the next outcome, 5 cycles after the one before it for a cancel and 9 for a rest."""
    harness = Harness(dut)
    rng = ame_tb.rng("report-last-fill")
    await harness.reset()
    seen_all = new_seen()
    driven = []
    worst = {}
    for gseq, end in enumerate(("fold", "rest", "refusal", "open_fold", "open_rest"), 1):
        outcomes, gaps = sweep_end_outcomes(end, gseq)
        seen = await harness.run(outcomes, rng, 1.0, 1.0, 1.0, gaps=gaps)
        trades = [cycle for rec, cycle in zip(seen["journal"], seen["journal_cycles"])
                  if Report.unpack(rec[0]).rtype == Rtype.JNL_TRADE]
        assert len(trades) == 8, f"{end}: {len(trades)} trade records"
        spacing = [b - a for a, b in zip(trades, trades[1:])]
        worst[end] = spacing[-1]
        dut._log.info("%s: trade records %s cycles apart", end, spacing)
        assert max(spacing[:-1]) == 4, f"{end}: further fills {spacing[:-1]} cycles apart"
        merge_seen(seen_all, seen)
        driven += outcomes
    assert (worst["fold"], worst["rest"], worst["refusal"]) == (4, 4, 4), worst
    assert worst["open_fold"] > 4 and worst["open_rest"] > 4, worst
    exp = compare(driven, seen_all)
    assert exp.folds == 2


@cocotb.test()
async def reset_with_journal_held(dut):
    """A reset in mid-traffic with the journal held: nothing is offered in reset or in the first cycle after
    it, and a fresh stream afterwards starts every number at 1."""
    harness = Harness(dut)
    rng = ame_tb.rng("report-reset")
    await harness.reset()
    stream = Stream(rng)
    outcomes = stream.extend(30)
    index = 0
    dut.jnl_ready_i.value = 0
    dut.md_ready_i.value = 1
    for cycle in range(400):
        await FallingEdge(dut.clk_i)
        dut.in_valid_i.value = int(index < len(outcomes))
        if index < len(outcomes):
            dut.in_i.value = outcomes[index].pack()
        await ReadOnly()
        if index < len(outcomes) and int(dut.in_ready_o.value):
            index += 1
    assert 0 < index < len(outcomes), f"{index} outcomes taken with the journal held"
    assert int(dut.jnl_valid_o.value), "no journal record offered before the reset"
    await FallingEdge(dut.clk_i)
    dut.in_valid_i.value = 0
    dut.rst_ni.value = 0
    for cycle in range(4):
        await ReadOnly()
        outputs = [int(dut.jnl_valid_o.value), int(dut.md_valid_o.value)] + [
            int(dut.rpt_valid_o[p].value) for p in range(NUM_PORTS)]
        assert not any(outputs), f"outputs {outputs} offered in reset"
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.jnl_ready_i.value = 1
    await ReadOnly()
    outputs = [int(dut.jnl_valid_o.value), int(dut.md_valid_o.value)] + [
        int(dut.rpt_valid_o[p].value) for p in range(NUM_PORTS)]
    assert not any(outputs), f"outputs {outputs} offered in the first cycle after reset"

    harness.taken = 0
    harness.beats = []
    harness.md_seq = 1
    after = Stream(rng).extend(40)
    seen = await harness.run(after, rng, 0.8, 0.6, 0.8)
    compare(after, seen)


def new_kind_outcomes():
    """A replace, an STP cancel, a kill, an uncross, a snapshot and the remainder cancels."""
    kill = EventMsg(timestamp=90, code=Ev.CMD_KILL_INSTR, session=0, instrument=4).pack()
    opening = EventMsg(timestamp=91, code=Ev.CMD_INSTR_STATE, session=0, instrument=4,
                       arg=StateCmd.OPEN).pack()
    tick = EventMsg(timestamp=92, code=Ev.TICK, session=0).pack()
    remainders = []
    for gseq, reason in ((7, Rsn.IOC_REMAINDER), (8, Rsn.MARKET_REMAINDER), (9, Rsn.FOK_KILL),
                         (10, Rsn.BAND_BREACH)):
        price = 0 if reason == Rsn.MARKET_REMAINDER else 1020
        remainders += [
            Outcome(kind=Oc.INPUT, is_event=0, port=5, gseq=gseq, payload=gseq),
            Outcome(kind=Oc.ACCEPTED, session=5, instrument=4, side=1, clordid=0x500 + gseq,
                    price=price, quantity=8, leaves=8),
            Outcome(kind=Oc.CANCELLED, session=5, instrument=4, side=1, clordid=0x500 + gseq,
                    reason=reason, price=price, quantity=8, leaves=0,
                    last=int(reason != Rsn.BAND_BREACH)),
        ]
    remainders.append(Outcome(kind=Oc.STATE, session=0, instrument=4, price=1000,
                              quantity=InstrState.VOLATILITY, last=1))
    return [
        Outcome(kind=Oc.INPUT, is_event=0, port=2, gseq=1, payload=0x33),
        Outcome(kind=Oc.REPLACED, session=2, instrument=4, side=0, clordid=0x77, handle_valid=1,
                handle=300, price=1000, quantity=50, leaves=50),
        Outcome(kind=Oc.LEVEL, session=2, instrument=4, md_valid=1, md_side=0, md_price=990,
                md_qty=0),
        # against an iceberg, whose leaves count its hidden quantity
        Outcome(kind=Oc.FILL, session=2, instrument=4, side=0, clordid=0x77, handle_valid=1,
                handle=300, price=1000, quantity=10, leaves=40, passive_session=6,
                passive_handle=55, passive_leaves=120, md_valid=1, md_side=1, md_price=1000,
                md_qty=20),
        Outcome(kind=Oc.CANCELLED, session=3, instrument=4, side=1, reason=Rsn.STP,
                handle_valid=1, handle=56, price=1000, quantity=30, md_valid=1, md_side=1,
                md_price=1000, md_qty=20),
        Outcome(kind=Oc.LEVEL, session=2, instrument=4, md_valid=1, md_side=0, md_price=1000,
                md_qty=40, last=1),
        Outcome(kind=Oc.INPUT, is_event=1, port=0, gseq=2, payload=kill),
        Outcome(kind=Oc.CANCELLED, session=6, instrument=4, side=1, reason=Rsn.INSTR_KILL,
                handle_valid=1, handle=55, price=1000, quantity=120, md_valid=1, md_side=1,
                md_price=1000, md_qty=0),
        Outcome(kind=Oc.STATE, session=0, instrument=4, price=1000, quantity=InstrState.HALTED,
                last=1),
        Outcome(kind=Oc.INPUT, is_event=1, port=0, gseq=3, payload=opening),
        Outcome(kind=Oc.FILL, uncross=1, session=1, instrument=4, side=0, clordid=0xDEAD,
                handle_valid=1, handle=9, price=1005, quantity=7, leaves=3, passive_session=4,
                passive_handle=12, passive_leaves=0, md_valid=1, md_side=1, md_price=1005,
                md_qty=0),
        Outcome(kind=Oc.FILL, uncross=1, session=1, instrument=4, side=0, handle_valid=1,
                handle=9, price=1005, quantity=3, leaves=0, passive_session=1, passive_handle=13,
                passive_leaves=2, md_valid=1, md_side=0, md_price=1005, md_qty=0),
        Outcome(kind=Oc.LEVEL, instrument=4, md_valid=1, md_side=1, md_price=1005, md_qty=2),
        Outcome(kind=Oc.AUCTION, instrument=4, price=1005, quantity=10),
        Outcome(kind=Oc.STATE, session=0, instrument=4, price=1000,
                quantity=InstrState.CONTINUOUS, last=1),
        Outcome(kind=Oc.INPUT, is_event=1, port=0, gseq=4, payload=tick),
        Outcome(kind=Oc.SNAPSHOT, snap_part=SNAP_BEGIN, instrument=4, price=1005,
                quantity=InstrState.CONTINUOUS),
        Outcome(kind=Oc.SNAPSHOT, snap_part=SNAP_LEVEL, instrument=4, side=0, price=1000,
                quantity=40),
        Outcome(kind=Oc.SNAPSHOT, snap_part=SNAP_LEVEL, instrument=4, side=1, price=1005,
                quantity=2),
        Outcome(kind=Oc.SNAPSHOT, snap_part=SNAP_END, instrument=4, quantity=2, last=1),
    ] + remainders


def check_new_kinds(seen):
    """Spot checks of the new kinds against the specification, apart from the model."""
    groups = [{port: Report.unpack(rpt) for port, (rpt, _) in group.items()}
              for group in seen["reports"]]
    replaced = groups[0][2]
    assert (replaced.rtype, replaced.clordid, replaced.handle, replaced.leaves) == (
        Rtype.REPLACED, 0x77, 300, 50)
    iceberg = groups[1]
    assert iceberg[2].aggressor == 1 and iceberg[6].aggressor == 0
    assert iceberg[6].leaves == 120 and iceberg[6].clordid == 0
    assert groups[2][3].reason == Rsn.STP and groups[2][3].clordid == 0
    assert groups[3][6].reason == Rsn.INSTR_KILL and groups[3][6].clordid == 0

    fill, self_fill = groups[4], groups[5]
    assert sorted(fill) == [1, 4] and sorted(self_fill) == [1]
    for rpt in list(fill.values()) + list(self_fill.values()):
        assert rpt.aggressor == 0 and rpt.clordid == 9, f"uncross report {rpt}"
    assert fill[1].side == 0 and fill[4].side == 1 and fill[1].handle == 9
    assert self_fill[1].rtype == Rtype.FILL_SELF and self_fill[1].handle == 13
    assert (self_fill[1].leaves, self_fill[1].match_or_leaves2) == (0, 2)
    assert fill[1].match_or_leaves2 == iceberg[2].match_or_leaves2 + 1

    cancels = [(g[5].reason, g[5].clordid) for g in groups[6:] if g[5].rtype == Rtype.CANCELLED]
    assert cancels == [(Rsn.IOC_REMAINDER, 0x507), (Rsn.MARKET_REMAINDER, 0x508),
                       (Rsn.FOK_KILL, 0x509), (Rsn.BAND_BREACH, 0x50A)]

    types = [m.mtype for m in seen["md"]]
    # The uncross fills give their level messages and no trade message
    assert types == [Md.LEVEL, Md.TRADE, Md.LEVEL, Md.LEVEL, Md.LEVEL, Md.LEVEL, Md.STATE,
                     Md.LEVEL, Md.LEVEL, Md.LEVEL, Md.AUCTION, Md.STATE,
                     Md.SNAP_BEGIN, Md.SNAP_LEVEL, Md.SNAP_LEVEL, Md.SNAP_END, Md.STATE], types
    trades = [m for m in seen["md"] if m.mtype == Md.TRADE]
    assert [m.side for m in trades] == [0]
    auction = seen["md"][10]
    assert (auction.instrument, auction.price, auction.quantity) == (4, 1005, 10)
    begin, bid, ask, end = seen["md"][12:16]
    assert (begin.instrument, begin.price, begin.quantity) == (4, 1005, InstrState.CONTINUOUS)
    assert (bid.side, bid.price, bid.quantity, ask.side, ask.price, ask.quantity) == (
        0, 1000, 40, 1, 1005, 2)
    assert (end.instrument, end.price, end.quantity) == (4, 0, 2)
    assert [m.quantity for m in seen["md"] if m.mtype == Md.STATE] == [
        InstrState.HALTED, InstrState.CONTINUOUS, InstrState.VOLATILITY]

    # Inputs and reports are journaled, auction and snapshot messages are not
    journal_types = [Report.unpack(rec[0]).rtype for rec in seen["journal"]]
    assert journal_types[:12] == [
        Rtype.JNL_INPUT_MSG, Rtype.REPLACED, Rtype.JNL_TRADE, Rtype.CANCELLED,
        Rtype.JNL_INPUT_EVENT, Rtype.CANCELLED, Rtype.JNL_STATE, Rtype.JNL_INPUT_EVENT,
        Rtype.JNL_TRADE, Rtype.JNL_TRADE, Rtype.JNL_STATE, Rtype.JNL_INPUT_EVENT], journal_types
    assert len(journal_types) == 12 + 4 * 3 + 1
    for rec in seen["journal"][8:10]:
        trade = Report.unpack(rec[0] | rec[1] << 64)
        assert trade.aggressor == 0 and trade.clordid == 9, f"uncross trade record {trade}"
    assert all(len(rec) == 4 for rec in seen["journal"]
               if Report.unpack(rec[0]).rtype == Rtype.JNL_TRADE)


@cocotb.test()
async def directed_new_kinds(dut):
    """Replace, iceberg and STP fills, kill, uncross, auction, snapshot and remainder cancels."""
    harness = Harness(dut)
    rng = ame_tb.rng("report-new-kinds")
    await harness.reset()
    outcomes = new_kind_outcomes()
    seen_all = new_seen()
    rates = ((1.0, 1.0, 1.0), (0.6, 0.3, 0.3), (1.0, 0.1, 0.5))
    for in_rate, jnl_rate, md_rate in rates:
        seen = await harness.run(outcomes, rng, in_rate, jnl_rate, md_rate)
        check_new_kinds(seen)
        merge_seen(seen_all, seen)

    # Sequence and match numbers carry on from one run to the next
    compare(outcomes * len(rates), seen_all)
