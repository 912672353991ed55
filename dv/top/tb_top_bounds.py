"""Top-level tests of the instrument field of rejects and of the cycle bounds of bulk cancels, sweep ends and uncross
fills."""

import pyuvm

from model.codes import WIRE_NO_HANDLE, Ev, Msg, Oc, OrdType, Rsn, Rtype, Side, StateCmd, Stp, Tif
from model.layouts import JournalRecord, OrderMsg, SessionCfg
from tb_book import BookTest, arg_limits, port_reports
from tb_top import BUILD, over_target, wait_sent, watch_outcomes, write_perf
from tb_top_auction import CallTest
from tb_top_rates import uncross_fills

BUY, SELL = Side.BUY, Side.SELL
FILL_BUDGET = 4
CANCEL_PACE = 4
BOUNDS_FILE = BUILD / "PerfTest" / "bounds.txt"


def gaps(edges):
    return [after - before for before, after in zip(edges, edges[1:])]


def journal_from(env, start):
    """(record, frame) of every journal record from frame start on."""
    return [(JournalRecord.from_beats(frame.beats), frame) for frame in env.jnl.frames[start:]]


def item_records(env, start, matches):
    """Input frame of the first item from journal frame start on that matches, and (report, frame) of the records
    that follow it up to the next input record."""
    records = journal_from(env, start)
    index = next((i for i, (record, _) in enumerate(records) if record.is_input and matches(record.item)), None)
    assert index is not None, "the item was not journaled"
    found = []
    for record, frame in records[index + 1:]:
        if record.is_input:
            break
        found.append((record.report, frame))
    return records[index][1], found


def item_outcomes(outcomes, start):
    """(kind, edge) of the first item's outcomes at the book output from index start on, its input outcome first."""
    found = []
    for kind, edge in outcomes[start:]:
        if kind == Oc.INPUT and found:
            break
        if kind == Oc.INPUT or found:
            found.append((kind, edge))
    return found


class BoundTest(BookTest):
    """BookTest that also measures cycle figures. The scenario records them, and a figure over its target is
    raised as a FigureMiss only after the model comparison and the directed checks have passed."""

    FIGURE_FILE = BOUNDS_FILE

    async def body(self, env):
        self.measured = []
        self.outcomes = watch_outcomes(env)
        await super().body(env)

    def figure(self, name, measured, target=None):
        value = str(measured) if target is None else f"{measured} target<={target}"
        self.measured.append((name, value))
        self.figures.expect(not over_target(value), f"{name} {value}")

    def fill_figures(self, env, name, journal_edges, book_fills, last=True):
        """The fill gaps of one message on the journal port and at the book output, against the budget."""
        journal_gaps = gaps(journal_edges)
        book_gaps = gaps(book_fills)
        env.log.info("%s: fill gaps on the journal %s, at the book output %s", name, journal_gaps, book_gaps)
        self.figure(f"{name}_fills", len(journal_edges))
        self.figure(f"{name}_journal_cycles_per_fill_worst", max(journal_gaps), FILL_BUDGET)
        if last:
            self.figure(f"{name}_journal_last_fill_gap", journal_gaps[-1], FILL_BUDGET)
        self.figure(f"{name}_book_cycles_per_fill_worst", max(book_gaps), FILL_BUDGET)

    def check(self, env):
        super().check(env)
        path = write_perf(self.measured, self.FIGURE_FILE)
        for key, value in self.measured:
            env.log.info("figure %s %s", key, value)
        env.log.info("figures written to %s", path)

    async def wait_records(self, env, start, done, limit=40000):
        """Wait until a journal record from frame start on satisfies done."""
        for _ in range(limit // 16):
            if any(done(record.report) for record, _ in journal_from(env, start) if not record.is_input):
                return
            await env.cycles(16)
        raise AssertionError("the awaited journal record never came")


# Reject fields


@pyuvm.test()
class RejectInstrumentTest(BookTest):
    """Rejects of a new order, a cancel and a filtered mass cancel naming instruments 64 and 200, an unfiltered mass
    cancel naming 200 and an instrument command naming 255. Every reject, in the journal and in the session's
    reports, and the mass-cancel-done repeat the message's 8-bit instrument field."""

    PORTS = tuple(range(8))
    INSTRUMENTS = (0,)
    REFERENCE = 100

    MESSAGES = {
        1: [OrderMsg(msg_type=Msg.NEW_ORDER, instrument=64, side=BUY, price=100, quantity=1, clordid=1),
            OrderMsg(msg_type=Msg.CANCEL, instrument=64, orig_or_display=1, clordid=2),
            OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=200, mc_instr_filter=1, clordid=3)],
        2: [OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=200, side=SELL, clordid=4)],
    }

    async def scenario(self, env):
        await env.cycles(100)
        for port, messages in self.MESSAGES.items():
            for msg in messages:
                self.post(env, port, msg)
            await self.settle(env, (port,))
        await self.command(env, Ev.CMD_INSTR_STATE, instrument=255, arg=StateCmd.OPEN)
        await env.cycles(200)

    def check_record(self, where, record, rtype, msg):
        """A reject repeats the message's fields, and the mass-cancel-done its instrument, side and client order
        ID, with the reason of its cancels and no handle."""
        want = dict(rtype=int(rtype), instrument=msg.instrument, side=int(msg.side), clordid=msg.clordid)
        if rtype == Rtype.REJECTED:
            want.update(reason=int(Rsn.BAD_FIELD), price=msg.price, quantity=msg.quantity)
        else:
            want.update(reason=int(Rsn.MASS_CANCEL), handle=WIRE_NO_HANDLE)
        if record is None:
            self.errors.append(f"{where}: no {Rtype(rtype).name} record")
            return
        seen = {name: getattr(record, name) for name in want}
        self.errors.expect(seen == want, f"{where}: {seen}, expected {want}")

    def check(self, env):
        for port, messages in self.MESSAGES.items():
            reports = port_reports(env, port)
            for msg in messages:
                done = msg.msg_type == Msg.MASS_CANCEL and not msg.mc_instr_filter
                rtype = Rtype.MASS_DONE if done else Rtype.REJECTED
                where = f"port {port} {Msg(msg.msg_type).name} instrument {msg.instrument}"
                group = self.group(port, msg.clordid, msg.msg_type)
                if group is None:
                    self.errors.append(f"{where}: never sequenced")
                    continue
                self.check_record(f"{where}, journal", next(iter(group.of(rtype)), None), rtype, msg)
                report = next((r for r in reports if r.rtype == rtype and r.clordid == msg.clordid), None)
                self.check_record(f"{where}, report", report, rtype, msg)

        commands = [g for g in self.groups if g.item.is_event and g.msg.code == Ev.CMD_INSTR_STATE
                    and g.msg.instrument == 255]
        self.errors.expect(len(commands) == 1, f"{len(commands)} commands on instrument 255 sequenced")
        for group in commands:
            seen = [(r.rtype, r.reason, r.instrument) for r in group.records]
            want = [(int(Rtype.REJECTED), int(Rsn.BAD_COMMAND), 255)]
            self.errors.expect(seen == want, f"command on instrument 255: (type, reason, instrument) {seen}, "
                                             f"expected {want}")


# Bulk cancels


@pyuvm.test()
class BulkCancelPaceTest(BoundTest):
    """Bulk cancels in which every cancel removes its side's best level: one session's 100 bids rested best first and
    cancelled by a mass cancel, then 150 bids and 150 asks quoted best first, cancelled by a mass cancel and, rested
    again, by a session kill. Each must end within the specification's bound and its cancels must come 4 cycles
    apart, at the book output and on the journal port."""

    PORTS = (2,)
    SESSION = 2
    BASE = 768
    REFERENCE = 1000

    async def scenario(self, env):
        await self.paced_command(env, Ev.CMD_SET_REF_PRICE, 0, arg=self.REFERENCE)
        await self.paced_command(env, Ev.CMD_RECENTER, 0, arg=self.BASE)
        await self.paced_command(env, Ev.CMD_SET_LIMITS, 0, arg=arg_limits(iceberg_shift=8))
        await self.paced_command(env, Ev.CMD_INSTR_STATE, 0, arg=StateCmd.OPEN)
        await env.cycles(100)
        env.gateways[self.SESSION].gap = (0, 0)

        def is_mass(item):
            return not item.is_event and item.port == self.SESSION and item.message().msg_type == Msg.MASS_CANCEL

        def is_kill(item):
            return item.is_event and item.message().code == Ev.CMD_KILL_SESSION

        async def mass_cancel():
            self.post(env, self.SESSION, OrderMsg(msg_type=Msg.MASS_CANCEL, clordid=self.clordid(self.SESSION)))
            await wait_sent(env, (self.SESSION,))

        async def kill():
            await self.command(env, Ev.CMD_KILL_SESSION, session=self.SESSION)

        bids = [(BUY, 999 - index) for index in range(100)]
        quotes = [order for index in range(150) for order in ((BUY, 999 - index), (SELL, 1001 + index))]
        for name, book, action, matches, last, reason in (
                ("mass_cancel_100_bids", bids, mass_cancel, is_mass, Rtype.MASS_DONE, Rsn.MASS_CANCEL),
                ("mass_cancel_300_quotes", quotes, mass_cancel, is_mass, Rtype.MASS_DONE, Rsn.MASS_CANCEL),
                ("session_kill_300_quotes", quotes, kill, is_kill, Rtype.SESSION, Rsn.SESSION_KILL)):
            await self.rest_book(env, book)
            await self.bulk(env, name, book, action, matches, last, reason)
        await self.command(env, Ev.CMD_UNKILL_SESSION, session=self.SESSION)
        await env.cycles(100)

    async def rest_book(self, env, book):
        for side, price in book:
            self.order(env, self.SESSION, side, price, 3, 0)
        await wait_sent(env, (self.SESSION,))
        await env.quiesce()

    async def bulk(self, env, name, book, action, matches, last, reason):
        journal_start = len(env.jnl.frames)
        book_start = len(self.outcomes)
        await action()
        await self.wait_records(env, journal_start, lambda report: report.rtype == last)
        await env.quiesce()

        input_frame, records = item_records(env, journal_start, matches)
        cancels = [(report, frame.first) for report, frame in records if report.rtype == Rtype.CANCELLED]
        ends = [frame.first for report, frame in records if report.rtype == last]
        outcomes = item_outcomes(self.outcomes, book_start)
        book_cancels = [edge for kind, edge in outcomes if kind == Oc.CANCELLED]

        # Functional checks
        seen = [(report.side, report.price) for report, _ in cancels]
        self.errors.expect(seen == book, f"{name}: cancels of {seen[:4]}... ({len(seen)}), expected "
                                         f"{book[:4]}... ({len(book)}) in handle order")
        self.errors.expect(all(report.reason == reason for report, _ in cancels),
                           f"{name}: cancel reasons {sorted({report.reason for report, _ in cancels})}")
        self.errors.expect(len(ends) == 1, f"{name}: {len(ends)} {Rtype(last).name} records")
        self.errors.expect(len(book_cancels) == len(book) and outcomes[-1][0] != Oc.CANCELLED,
                           f"{name}: {len(book_cancels)} cancels at the book output, ending with "
                           f"{Oc(outcomes[-1][0]).name if outcomes else None}")
        handles = [report.handle for report, _ in cancels]
        self.errors.expect(handles == sorted(handles), f"{name}: cancels not in handle order")
        if not cancels or len(ends) != 1 or len(outcomes) < 2:
            return

        words = len({handle // 64 for handle in handles})
        bound = 24 + 4 * len(cancels) + 2 * words
        journal_total = ends[0] - input_frame.last
        book_total = outcomes[-1][1] - outcomes[0][1]
        journal_gaps = gaps([edge for _, edge in cancels])
        book_gaps = gaps(book_cancels)
        env.log.info("%s: %d cancels in %d words, bound %d, journal %d and book output %d cycles, cancel gaps on the "
                     "journal %s", name, len(cancels), words, bound, journal_total, book_total, journal_gaps)
        self.figure(f"{name}_cancelled", len(cancels))
        self.figure(f"{name}_bound", f"{bound} (cancelled {len(cancels)}, words {words})")
        self.figure(f"{name}_journal_cycles", journal_total, bound)
        self.figure(f"{name}_book_cycles", book_total, bound)
        self.figure(f"{name}_journal_cycles_per_cancelled_worst", max(journal_gaps), CANCEL_PACE)
        self.figure(f"{name}_book_cycles_per_cancelled_worst", max(book_gaps), CANCEL_PACE)
        self.figure(f"{name}_journal_cancels_late", sum(gap > CANCEL_PACE for gap in journal_gaps))


# Sweep ends


@pyuvm.test()
class SweepLastFillTest(BoundTest):
    """Sweeps of 32 bids of 2 lots, one a level, that end with a remainder: a market IOC sell of 74 cancels 10, a
    limit day sell of 74 at 0 rests 10, and a limit IOC sell of 74 at 8 stops at its limit with the level at 7
    beyond it. Every further fill, the last one included, must come at most 4 cycles after the one before, at the
    book output and on the journal port."""

    PORTS = tuple(range(8))
    INSTRUMENTS = (0,)
    AGGRESSOR = 7
    RESTING = tuple(range(7))

    async def scenario(self, env):
        shapes = (("market_ioc", dict(ord_type=OrdType.MARKET, tif=Tif.IOC), 0, 32, Rsn.MARKET_REMAINDER),
                  ("limit_day_rests", dict(), 0, 32, Rsn.NONE),
                  ("limit_ioc_at_limit", dict(tif=Tif.IOC), 8, 24, Rsn.IOC_REMAINDER))
        for name, fields, price, fills, reason in shapes:
            await self.rest_bids(env)
            await self.sweep(env, name, fields, price, fills, reason)

    async def rest_bids(self, env):
        for index, price in enumerate(range(31, -1, -1)):
            self.order(env, self.RESTING[index % len(self.RESTING)], BUY, price, 2, 0)
        await wait_sent(env, self.RESTING)
        await env.quiesce()

    async def sweep(self, env, name, fields, price, fills, reason):
        journal_start = len(env.jnl.frames)
        book_start = len(self.outcomes)
        clordid = self.order(env, self.AGGRESSOR, SELL, price, 74, 0, **fields)
        await wait_sent(env, (self.AGGRESSOR,))
        await env.cycles(400)
        await env.quiesce()

        _, records = item_records(env, journal_start, lambda item: not item.is_event and item.port == self.AGGRESSOR
                                  and item.message().clordid == clordid)
        trades = [(report, frame.first) for report, frame in records if report.rtype == Rtype.JNL_TRADE]
        outcomes = item_outcomes(self.outcomes, book_start)
        book_fills = [edge for kind, edge in outcomes if kind == Oc.FILL]

        # Functional checks
        self.errors.expect(len(trades) == fills and len(book_fills) == fills,
                           f"{name}: {len(trades)} trade records and {len(book_fills)} fills at the book output, "
                           f"expected {fills}")
        self.errors.expect(bool(trades) and trades[-1][0].reason == reason,
                           f"{name}: last trade record carries reason {trades[-1][0].reason if trades else None}, "
                           f"expected {int(reason)}")
        if reason == Rsn.NONE:
            self.errors.expect(not [r for r, _ in records if r.rtype == Rtype.CANCELLED],
                               f"{name}: the remainder was cancelled")
            self.cancel(env, self.AGGRESSOR, clordid, 0)
            await self.settle(env, (self.AGGRESSOR,))
        if len(trades) < 2 or len(book_fills) < 2:
            return

        self.fill_figures(env, f"sweep_end_{name}", [edge for _, edge in trades], book_fills)


@pyuvm.test()
class SweepStpStopTest(BoundTest):
    """Market IOC sells of 74 over 12 bids of 2 lots at 31 down to 20, one a level, stopped by self-trade
    prevention at a bid of the aggressor's group: behind the last bid filled in its level (at 20), and at the head
    of the next level (at 19), for an aggressor that cancels itself and one that cancels both. The last trade
    record carries the STP cancel when the aggressor cancels itself, and both cancels keep their own records when
    it cancels both. Every further fill, the last one included, must come at most 4 cycles after the one before,
    at the book output and on the journal port."""

    PORTS = tuple(range(8))
    RESTING = (0, 1, 2, 3, 4)
    GROUP_PORT = 5
    STP_GROUP = 5
    CONFIGS = {5: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_RESTING),
               6: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_AGGRESSOR),
               7: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_BOTH)}
    INSTRUMENTS = (0, 1, 2, 3)
    BIDS = tuple(range(31, 19, -1))

    # (name, instrument, aggressor port, price of the group's bid)
    SHAPES = (("cancel_aggressor_in_level", 0, 6, 20),
              ("cancel_aggressor_next_level", 1, 6, 19),
              ("cancel_both_in_level", 2, 7, 20),
              ("cancel_both_next_level", 3, 7, 19))

    async def scenario(self, env):
        for shape in self.SHAPES:
            await self.stopped_sweep(env, *shape)

    async def stopped_sweep(self, env, name, instrument, aggressor, group_price):
        for index, price in enumerate(self.BIDS):
            self.order(env, self.RESTING[index % len(self.RESTING)], BUY, price, 2, instrument)
        await wait_sent(env, self.RESTING)
        await env.quiesce()
        group_bid = await self.rest(env, self.GROUP_PORT, BUY, group_price, 2, instrument)
        await env.quiesce()

        journal_start = len(env.jnl.frames)
        book_start = len(self.outcomes)
        clordid = self.market(env, aggressor, SELL, 74, instrument, tif=Tif.IOC)
        await wait_sent(env, (aggressor,))
        await env.cycles(400)
        await env.quiesce()

        _, records = item_records(env, journal_start, lambda item: not item.is_event and item.port == aggressor
                                  and item.message().clordid == clordid)
        trades = [(report, frame.first) for report, frame in records if report.rtype == Rtype.JNL_TRADE]
        cancels = [(report.session, report.reason) for report, _ in records if report.rtype == Rtype.CANCELLED]
        book_fills = [edge for kind, edge in item_outcomes(self.outcomes, book_start) if kind == Oc.FILL]

        # Functional checks
        fills = len(self.BIDS)
        both = self.CONFIGS[aggressor].stp_action == Stp.CANCEL_BOTH
        want_cancels = [(self.GROUP_PORT, Rsn.STP), (aggressor, Rsn.STP)] if both else []
        self.errors.expect(len(trades) == fills and len(book_fills) == fills,
                           f"{name}: {len(trades)} trade records and {len(book_fills)} fills at the book output, "
                           f"expected {fills}")
        last = trades[-1][0] if trades else None
        want_last = (Rsn.NONE if both else Rsn.STP, 74 - 2 * fills)
        self.errors.expect(last is not None and (last.reason, last.leaves) == want_last,
                           f"{name}: last trade record has reason and leaves "
                           f"{(last.reason, last.leaves) if last else None}, expected {want_last}")
        self.errors.expect(cancels == want_cancels, f"{name}: cancel records {cancels}, expected {want_cancels}")
        if not both:
            self.cancel(env, self.GROUP_PORT, group_bid, instrument)
            await self.settle(env, (self.GROUP_PORT,))
        if len(trades) < 2 or len(book_fills) < 2:
            return

        self.fill_figures(env, f"stp_stop_{name}", [edge for _, edge in trades], book_fills)


class LevelMoveTest(BoundTest):
    """Sweeps that move between short levels, each book on an instrument of its own with every output ready. Every
    further fill must come at most 4 cycles after the one before, at the book output and on the journal port."""

    PORTS = tuple(range(8))
    AGGRESSOR = 7

    # (name, instrument, resting side, [(price, quantity, display)] in time order, aggressor fields, fills)
    SHAPES = ()

    async def scenario(self, env):
        for name, instrument, side, resting, fields, fills in self.SHAPES:
            for port, (price, quantity, display) in enumerate(resting):
                await self.rest(env, port, side, price, quantity, instrument, display=display)
            await env.quiesce()
            await self.sweep(env, name, instrument, BUY if side == SELL else SELL, fields, fills)

    async def sweep(self, env, name, instrument, side, fields, fills):
        journal_start = len(env.jnl.frames)
        book_start = len(self.outcomes)
        fields = dict(fields)
        price, quantity = fields.pop("price"), fields.pop("quantity")
        clordid = self.order(env, self.AGGRESSOR, side, price, quantity, instrument, **fields)
        await wait_sent(env, (self.AGGRESSOR,))
        await env.cycles(200)
        await env.quiesce()

        _, records = item_records(env, journal_start, lambda item: not item.is_event and item.port == self.AGGRESSOR
                                  and item.message().clordid == clordid)
        trades = [frame.first for report, frame in records if report.rtype == Rtype.JNL_TRADE]
        book_fills = [edge for kind, edge in item_outcomes(self.outcomes, book_start) if kind == Oc.FILL]

        # Functional checks
        self.errors.expect(len(trades) == fills and len(book_fills) == fills,
                           f"{name}: {len(trades)} trade records and {len(book_fills)} fills at the book output, "
                           f"expected {fills}")
        if len(trades) < 2 or len(book_fills) < 2:
            return

        self.fill_figures(env, f"sweep_move_{name}", trades, book_fills, last=False)


@pyuvm.test()
class SweepLevelMoveTest(LevelMoveTest):
    """Plain one-lot bids of two at 200 and three at 199 swept by a limit sell of 5 at 199, and the mirror on the ask
    side."""

    INSTRUMENTS = (0, 1)
    SHAPES = (("plain_bids", 0, BUY, [(200, 1, 0), (200, 1, 0), (199, 1, 0), (199, 1, 0), (199, 1, 0)],
               dict(price=199, quantity=5), 5),
              ("plain_asks", 1, SELL, [(200, 1, 0), (200, 1, 0), (201, 1, 0), (201, 1, 0), (201, 1, 0)],
               dict(price=201, quantity=5), 5))


@pyuvm.test()
class SweepIcebergMoveTest(LevelMoveTest):
    """Asks of 2 at 200, 5 at 201 and an iceberg of 6 showing 2 at 202 swept by a market buy of 12 and by a limit buy
    of 9 at 202, and once more with two plain orders at 201."""

    INSTRUMENTS = (2, 3, 4)
    SHAPES = (("iceberg_market", 2, SELL, [(200, 2, 0), (201, 5, 0), (202, 6, 2)],
               dict(price=0, quantity=12, ord_type=OrdType.MARKET), 5),
              ("iceberg_limit", 3, SELL, [(200, 2, 0), (201, 5, 0), (202, 6, 2)],
               dict(price=202, quantity=9), 3),
              ("iceberg_two_plain", 4, SELL, [(200, 2, 0), (201, 3, 0), (201, 2, 0), (202, 6, 2)],
               dict(price=0, quantity=12, ord_type=OrdType.MARKET), 6))


# Uncross fills


class UncrossGapTest(BoundTest, CallTest):
    """An uncross of a pre-open book whose best bid is one lot and whose next bid level is headed by an iceberg,
    timed over every fill at the book output and on the journal port."""

    PORTS = tuple(range(8))
    INSTRUMENT = 0
    REFERENCE = 256

    # (price, quantity, display) best first
    BIDS = ((309, 1, 0), (307, 16, 4), (306, 4, 0), (304, 16, 4), (299, 1, 0), (296, 6, 0))
    ASKS = ((200, 4, 0), (202, 3, 0), (203, 1, 0), (207, 6, 0), (210, 2, 0), (217, 4, 0))

    async def call_book(self, env, back_to_back=True):
        """Bids and then asks, best first, each order from the port after the one before. Back to back, every port
        sends at once with no gap, so the order of entry is that of the ranks. Otherwise each order is sequenced
        before the next is sent."""
        orders = [(BUY, *order) for order in self.BIDS] + [(SELL, *order) for order in self.ASKS]
        for index, (side, price, quantity, display) in enumerate(orders):
            port = self.PORTS[index % len(self.PORTS)]
            env.gateways[port].gap = (0, 0)
            self.call_order(env, port, side, price, quantity, self.INSTRUMENT, display=display)
            if not back_to_back:
                await self.settle(env, (port,), cycles=40)
        await self.settle(env, cycles=400)

    async def uncross(self, env, name):
        self.expect_auction(self.INSTRUMENT, self.REFERENCE)
        price, volume, _ = self.auctions[self.INSTRUMENT][-1]
        journal_start = len(env.jnl.frames)
        book_start = len(self.outcomes)
        await self.command(env, Ev.CMD_INSTR_STATE, self.INSTRUMENT, StateCmd.OPEN)
        await env.cycles(600)
        await self.settle(env)

        _, records = item_records(env, journal_start, lambda item: item.is_event
                                  and item.message().code == Ev.CMD_INSTR_STATE
                                  and item.message().instrument == self.INSTRUMENT)
        trades = [(report, frame.first) for report, frame in records if report.rtype == Rtype.JNL_TRADE]
        book_fills = [edge for kind, edge in item_outcomes(self.outcomes, book_start) if kind == Oc.FILL]

        # Functional checks
        want, _ = uncross_fills([[(quantity, display)] for _, quantity, display in self.BIDS],
                                [[(quantity, display)] for _, quantity, display in self.ASKS], volume)
        seen = [(report.price, report.quantity) for report, _ in trades]
        self.errors.expect(seen == [(price, quantity) for quantity in want],
                           f"{name}: uncross fills {seen}, expected {[(price, quantity) for quantity in want]}")
        self.errors.expect(len(book_fills) == len(trades), f"{name}: {len(book_fills)} fills at the book output, "
                                                           f"{len(trades)} trade records")
        if len(trades) < 2 or len(book_fills) < 2:
            return

        journal_gaps = gaps([edge for _, edge in trades])
        book_gaps = gaps(book_fills)
        env.log.info("%s: uncross at %d for %d in %d fills, gaps on the journal %s, at the book output %s", name,
                     price, volume, len(trades), journal_gaps, book_gaps)
        self.figure(f"{name}_fills", len(trades))
        self.figure(f"{name}_journal_second_fill_gap", journal_gaps[0], FILL_BUDGET)
        self.figure(f"{name}_journal_cycles_per_fill_worst", max(journal_gaps), FILL_BUDGET)
        self.figure(f"{name}_book_cycles_per_fill_worst", max(book_gaps), FILL_BUDGET)


@pyuvm.test()
class UncrossSecondFillTest(UncrossGapTest):
    """The uncross on a fresh instrument. Its first fill empties the best bid level, and the iceberg heading the next
    level must give the second fill at most 4 cycles later."""

    async def scenario(self, env):
        await self.preopen(env, (self.INSTRUMENT,), reference=self.REFERENCE)
        await self.call_book(env)
        await self.uncross(env, "uncross_second_fill")


@pyuvm.test()
class UncrossKilledBookTest(UncrossGapTest):
    """The same uncross after an earlier call book on the instrument was built and killed, and the instrument
    resumed into pre-open."""

    async def scenario(self, env):
        await self.preopen(env, (self.INSTRUMENT,), reference=self.REFERENCE)
        await self.call_book(env)
        self.call_books.pop(self.INSTRUMENT)
        await self.command(env, Ev.CMD_KILL_INSTR, self.INSTRUMENT)
        await env.cycles(300)
        await self.command(env, Ev.CMD_INSTR_STATE, self.INSTRUMENT, StateCmd.RESUME)
        await env.cycles(100)
        await self.call_book(env)
        await self.uncross(env, "uncross_after_kill")

