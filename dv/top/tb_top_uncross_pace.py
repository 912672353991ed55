"""Top-level tests of the uncross fill pace where icebergs end, and of the handle order after iceberg frees."""

from collections import deque

import pyuvm

from model.codes import NUM_ORDERS, NUM_PORTS, Ev, Msg, Rsn, Rtype, Side, StateCmd, Tif
from model.layouts import OrderMsg
from tb_book import ACCEPT, NO_HANDLE, cancelled
from tb_top import BUILD, wait_sent
from tb_top_auction import CallTest
from tb_top_bounds import BoundTest, gaps, item_records
from tb_top_rates import uncross_fills

BUY, SELL = Side.BUY, Side.SELL
FILL_BUDGET = 4
PACE_FILE = BUILD / "PerfTest" / "uncross_pace.txt"


def one_lot_icebergs(count):
    return [(1, 1)] * count


def plain(count, quantity=1):
    return [(quantity, 0)] * count


class UncrossPaceTest(BoundTest, CallTest):
    """Builds each call book from one bid port and one ask port, so that time order within a level is the order
    given, uncrosses it and times every further fill on the journal port with every output ready."""

    FIGURE_FILE = PACE_FILE
    PORTS = (0, 1, 2)
    BID_PORT = 1
    ASK_PORT = 2

    # (name, instrument, bids, asks), each side best first as (price, [(quantity, display)] in time order)
    CALLS = ()

    async def scenario(self, env):
        for name, instrument, bids, asks in self.CALLS:
            await self.preopen(env, (instrument,), reference=100)
            for port, side, book in ((self.BID_PORT, BUY, bids), (self.ASK_PORT, SELL, asks)):
                env.gateways[port].gap = (0, 0)
                for price, orders in book:
                    for quantity, display in orders:
                        self.call_order(env, port, side, price, quantity, instrument, display=display)
            await self.settle(env, cycles=400)
            await env.quiesce()
            await self.uncross(env, name, instrument, bids, asks)

    async def uncross(self, env, name, instrument, bids, asks):
        self.expect_auction(instrument, 100)
        price, volume, _ = self.auctions[instrument][-1]
        want, refreshes = uncross_fills([list(orders) for _, orders in bids], [list(orders) for _, orders in asks],
                                        volume)
        journal_start = len(env.jnl.frames)
        await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.OPEN)
        await env.cycles(400 + 12 * len(want))
        await self.settle(env)
        await env.quiesce()

        _, records = item_records(env, journal_start, lambda item: item.is_event
                                  and item.message().code == Ev.CMD_INSTR_STATE
                                  and item.message().instrument == instrument)
        trades = [(report, frame.first) for report, frame in records if report.rtype == Rtype.JNL_TRADE]
        seen = [(report.price, report.quantity) for report, _ in trades]
        self.errors.expect(seen == [(price, quantity) for quantity in want],
                           f"{name}: uncross fills {seen}, expected {[(price, quantity) for quantity in want]}")
        if len(trades) < 2:
            self.errors.append(f"{name}: {len(trades)} uncross fills, too few to time")
            return

        # Orders ended on each side, counted from the leaves of the trade records
        ended = (sum(report.leaves == 0 for report, _ in trades),
                 sum(report.match_or_leaves2 == 0 for report, _ in trades))
        journal_gaps = gaps([edge for _, edge in trades])
        worst = max(journal_gaps)
        env.log.info("%s: uncross at %d for %d in %d fills, ended %s, refreshes %s, gaps on the journal %s", name,
                     price, volume, len(trades), ended, refreshes, journal_gaps)
        self.figure(f"{name}_fills", len(trades))
        self.figure(f"{name}_journal_cycles_per_fill_worst", worst, FILL_BUDGET)
        self.figure(f"{name}_journal_fills_late", sum(gap > FILL_BUDGET for gap in journal_gaps))


@pyuvm.test()
class UncrossOneSideEndsTest(UncrossPaceTest):
    """One-lot icebergs that end on one side only, against one-lot plain orders on the other, over two levels a
    side. The second call swaps the sides."""

    CALLS = (("uncross_bid_icebergs_end", 10,
              [(102, one_lot_icebergs(5)), (101, one_lot_icebergs(5))],
              [(98, plain(5)), (99, plain(5))]),
             ("uncross_ask_icebergs_end", 11,
              [(102, plain(5)), (101, plain(5))],
              [(98, one_lot_icebergs(5)), (99, one_lot_icebergs(5))]))


@pyuvm.test()
class UncrossEndsLevelsTest(UncrossPaceTest):
    """One-lot icebergs ending on both sides at four levels each, three to a level, so that every fill ends an
    iceberg on each side and every third fill also empties a level on each side."""

    CALLS = (("uncross_ends_four_levels", 12,
              [(price, one_lot_icebergs(3)) for price in (103, 102, 101, 100)],
              [(price, one_lot_icebergs(3)) for price in (97, 98, 99, 100)]),)


@pyuvm.test()
class UncrossLastSliceTest(UncrossPaceTest):
    """Icebergs of several lots that refresh during the uncross until their hidden quantity is used up, so that
    each ends on its last slice, on both sides at two levels. In the second call every iceberg has two one-lot
    slices, so the last slices end one after another on both sides and the fill after them moves to a level of
    unread icebergs."""

    CALLS = (("uncross_last_slice", 13,
              [(102, [(4, 2), (4, 2), (3, 1)]), (101, [(6, 3), (2, 1)])],
              [(98, [(5, 2), (3, 3), (4, 1)]), (99, [(7, 2)])]),
             ("uncross_last_slices_in_turn", 17,
              [(102, [(2, 1)] * 4), (101, [(2, 1)] * 4)],
              [(98, [(2, 1)] * 4), (99, [(2, 1)] * 4)]))


@pyuvm.test()
class UncrossMixedEndsTest(UncrossPaceTest):
    """Levels that mix ending icebergs with plain orders on both sides, two levels a side, with some fills ending a
    plain order against an iceberg and some taking part of an order only."""

    CALLS = (("uncross_mixed_ends", 14,
              [(102, [(1, 1), (1, 0), (2, 2), (1, 0), (1, 1)]), (101, [(1, 0), (1, 1), (1, 1), (2, 0)])],
              [(98, [(1, 0), (1, 1), (1, 0), (1, 1), (2, 2)]), (99, [(1, 1), (2, 0), (1, 1), (1, 0)])]),)


@pyuvm.test()
class UncrossPartialEndTest(UncrossPaceTest):
    """Icebergs ending on both sides, with the volume running out inside a plain order of the next level, on the
    bid side and then on the ask side, so that the last fill takes part of that order."""

    CALLS = (("uncross_partial_bid_end", 15,
              [(101, one_lot_icebergs(8)), (100, plain(1, 5))],
              [(99, one_lot_icebergs(10))]),
             ("uncross_partial_ask_end", 16,
              [(101, one_lot_icebergs(10))],
              [(99, one_lot_icebergs(8)), (100, plain(1, 5))]))


# Handle order


class HandleOrderTest(CallTest):
    """Runs the allocator through every handle once, so that new orders take handles from the free list, then
    frees iceberg pairs and checks the handles that new orders get. Each step that frees handles is followed by
    new orders that take exactly the handles it freed, so the handles they get follow from the records of that step
    alone. The scoreboard compares every handle against the model as well."""

    PORTS = tuple(range(NUM_PORTS))
    FILL_PORTS = (0, 1, 2, 3, 4)
    FILL_INSTRUMENTS = tuple(range(1, 9))
    INSTRUMENTS = FILL_INSTRUMENTS + (21, 22)
    NEW_INSTRUMENT = 21

    async def body(self, env):
        self.steps = []
        self.entered = {}
        self.used = 0
        await super().body(env)

    def note_order(self, port, clordid, display):
        self.entered[(port, clordid)] = bool(display)
        self.used += 2 if display else 1

    def rest_order(self, env, port, side, price, quantity, instrument, display=0):
        clordid = self.order(env, port, side, price, quantity, instrument, display=display)
        self.note_order(port, clordid, display)
        return clordid

    async def fill_store(self, env):
        """Rest icebergs, and a plain order when the count is odd, until every handle has been handed out."""
        left = NUM_ORDERS - self.used
        for port in self.FILL_PORTS:
            env.gateways[port].gap = (0, 1)
        for index in range(left // 2):
            port = self.FILL_PORTS[index % len(self.FILL_PORTS)]
            side = BUY if index % 2 else SELL
            level = (index // 16) % 16
            price = 100 + level if side == BUY else 300 + level
            self.rest_order(env, port, side, price, 5, self.FILL_INSTRUMENTS[(index // 2) % 8], display=1)
        if left % 2:
            self.rest_order(env, 0, SELL, 330, 1, self.FILL_INSTRUMENTS[0])
        await self.settle(env, cycles=800)
        await env.quiesce()
        for port in self.FILL_PORTS:
            env.gateways[port].gap = (0, 4)
        assert self.used == NUM_ORDERS

    async def new_orders(self, env, name, handles, port):
        """Rest plain orders and icebergs in turn on their own instrument until they take the given number of
        handles, then one more plain order, which must find the store full."""
        orders = []
        index = 0
        while handles > 0:
            display = 1 if index % 2 and handles >= 2 else 0
            price = 90 - index % 8
            clordid = self.order(env, port, BUY, price, 3, self.NEW_INSTRUMENT, display=display)
            orders.append((clordid, bool(display)))
            handles -= 2 if display else 1
            index += 1
        full = self.order(env, port, BUY, 80, 1, self.NEW_INSTRUMENT)
        self.expect(port, full, [ACCEPT, cancelled(Rsn.STORE_FULL)], [], note=f"{name}: order after the freed "
                                                                              f"handles are taken")
        await self.settle(env, (port,), cycles=200)
        await env.quiesce()
        self.steps.append(("take", name, port, orders))

    def freed_step(self, name, kind, port=None, clordid=None, instrument=None):
        self.steps.append(("free", name, kind, port, clordid, instrument))

    def check(self, env):
        """Replay the free list from the records of each step and compare the handles of the new orders."""
        super().check(env)
        self.by_id = {(g.port, g.msg.clordid): g for g in self.groups
                       if not g.item.is_event and g.msg.msg_type == Msg.NEW_ORDER}
        extension = {}
        iceberg = {}
        for (port, clordid), is_iceberg in self.entered.items():
            group = self.by_id.get((port, clordid))
            accepted = group.of(Rtype.ACCEPTED) if group else []
            if not accepted or accepted[0].handle == NO_HANDLE:
                self.errors.append(f"port {port} id {clordid}: no handle at entry")
                continue
            iceberg[accepted[0].handle] = is_iceberg
            if is_iceberg:
                extension[accepted[0].handle] = accepted[0].handle + 1

        free_list = deque()
        for step in self.steps:
            if step[0] == "free":
                free_list.extend(self.freed_handles(step, iceberg, extension))
                continue
            _, name, port, orders = step
            want, seen = [], []
            for clordid, is_iceberg in orders:
                group = self.by_id.get((port, clordid))
                accepted = group.of(Rtype.ACCEPTED) if group else []
                seen.append(accepted[0].handle if accepted else None)
                main = free_list.popleft() if free_list else None
                want.append(main)
                iceberg[main] = is_iceberg
                if is_iceberg:
                    extension[main] = free_list.popleft() if free_list else None
            self.errors.expect(seen == want, f"{name}: new orders got handles {seen}, expected {want}")
            self.errors.expect(not free_list, f"{name}: handles {list(free_list)} freed but not taken")
            env.log.info("%s: %d new orders took handles %s", name, len(orders), seen)
            free_list.clear()

    def freed_handles(self, step, iceberg, extension):
        """Handles freed by one step, in the order of its records: a main record, then its extension."""
        _, name, kind, port, clordid, instrument = step
        if kind == "uncross":
            group = next(g for g in self.groups if g.item.is_event and g.msg.code == Ev.CMD_INSTR_STATE
                         and g.msg.instrument == instrument and g.msg.arg == StateCmd.OPEN)
        else:
            group = self.group(port, clordid)
        freed = []
        ends = []
        for report in group.records:
            if report.rtype == Rtype.JNL_TRADE and kind == "uncross":
                if report.leaves == 0:
                    ends.append(report.clordid)
                if report.match_or_leaves2 == 0:
                    ends.append(report.handle)
            elif report.rtype == Rtype.JNL_TRADE and report.match_or_leaves2 == 0:
                ends.append(report.handle)
            elif report.rtype == Rtype.CANCELLED and kind == "mass":
                ends.append(report.handle)
        for handle in ends:
            freed.append(handle)
            if iceberg.get(handle):
                freed.append(extension[handle])
        self.errors.expect(bool(ends), f"{name}: freed no handle")
        return freed


@pyuvm.test()
class UncrossHandleOrderTest(HandleOrderTest):
    """An uncross that ends 48 icebergs of one and three lots on each side of a full store, then plain orders and
    icebergs in turn that must take the 192 freed handles in the order the fills freed them, bid before ask in
    each fill and each main record before its extension."""

    CALL_INSTRUMENT = 20

    async def scenario(self, env):
        await self.preopen(env, (self.CALL_INSTRUMENT,), reference=100)
        bids = [(102, one_lot_icebergs(24)), (101, [(3, 1)] * 24)]
        asks = [(98, one_lot_icebergs(24)), (99, [(3, 1)] * 24)]
        for port, side, book in ((1, BUY, bids), (2, SELL, asks)):
            for price, orders in book:
                for quantity, display in orders:
                    clordid = self.call_order(env, port, side, price, quantity, self.CALL_INSTRUMENT,
                                              display=display)
                    self.note_order(port, clordid, display)
        await self.settle(env, cycles=400)
        await self.fill_store(env)

        self.expect_auction(self.CALL_INSTRUMENT, 100)
        await self.command(env, Ev.CMD_INSTR_STATE, self.CALL_INSTRUMENT, StateCmd.OPEN)
        await env.cycles(1500)
        await self.settle(env)
        await env.quiesce()
        self.freed_step("uncross", "uncross", instrument=self.CALL_INSTRUMENT)
        await self.new_orders(env, "after the uncross", 192, 3)


@pyuvm.test()
class SweepHandleOrderTest(HandleOrderTest):
    """A full store in which continuous sweeps end iceberg pairs, a buy over three ask levels and a sell over
    three bid levels, and a mass cancel of icebergs that hold handles from the free list, not in entry order. After
    each, plain orders and icebergs in turn must take exactly the freed handles, in the order they were freed."""

    BOOK_INSTRUMENT = 22
    SWEEPER = 5
    QUOTER = 6

    async def scenario(self, env):
        asks = [(201, one_lot_icebergs(6)), (202, [(3, 1)] * 4 + [(1, 0)]), (203, [(2, 1), (1, 0), (2, 2)])]
        bids = [(199, [(2, 1), (1, 0)] * 3), (198, one_lot_icebergs(5)), (197, [(4, 2)] * 3)]
        for port, side, book in ((1, SELL, asks), (2, BUY, bids)):
            for price, orders in book:
                for quantity, display in orders:
                    self.rest_order(env, port, side, price, quantity, self.BOOK_INSTRUMENT, display=display)
        await self.settle(env, cycles=400)
        await self.fill_store(env)

        # Sweeps that leave nothing behind, so only the resting orders free handles
        for name, side, price, book in (("buy sweep", BUY, 203, asks), ("sell sweep", SELL, 197, bids)):
            total = sum(quantity for _, orders in book for quantity, _ in orders)
            handles = sum(2 if display else 1 for _, orders in book for _, display in orders)
            clordid = self.order(env, self.SWEEPER, side, price, total, self.BOOK_INSTRUMENT, tif=Tif.IOC)
            await self.settle(env, (self.SWEEPER,), cycles=400)
            await env.quiesce()
            self.freed_step(name, "sweep", port=self.SWEEPER, clordid=clordid)
            await self.new_orders(env, f"after the {name}", handles, self.QUOTER)

        # The quoter's orders now hold free-list handles, so a mass cancel frees them out of entry order
        held = sum(2 if is_iceberg else 1 for step in self.steps if step[0] == "take"
                   for _, is_iceberg in step[3])
        clordid = self.clordid(self.QUOTER)
        self.post(env, self.QUOTER, OrderMsg(msg_type=Msg.MASS_CANCEL, clordid=clordid))
        await wait_sent(env, (self.QUOTER,))
        await env.cycles(600)
        await env.quiesce()
        self.freed_step("mass cancel", "mass", port=self.QUOTER, clordid=clordid)
        await self.new_orders(env, "after the mass cancel", held, 7)
