"""Top-level stress tests of the book engine's overlap, with every message sequenced back to back."""

import os
import random

import pyuvm

from model.codes import NUM_ORDERS, WIRE_NO_HANDLE, Ev, Msg, OrdType, Rsn, Rtype, Side, StateCmd, Tif
from model.layouts import JournalRecord, OrderMsg, SessionCfg
from tb_book import arg_bands, scale
from tb_top import pause_pattern, wait_sent
from tb_top_hazard import PACER, QUIET, GatedTest

BUY, SELL = Side.BUY, Side.SELL
PORT_BURST = 48


def other_side(side):
    return SELL if side == BUY else BUY


def behind(side, price, ticks):
    """The price ticks behind price on the resting side."""
    return price - ticks if side == BUY else price + ticks


class LevelTraffic:
    """Random messages of several sessions on one instrument, resting on a few prices next to the touch of each
    resting side, and runs of messages that meet the same level one after the other."""

    KINDS = {"rest": 30, "iceberg": 8, "post_only": 4, "cross": 10, "ioc": 6, "fok": 5, "market": 4, "sweep": 2,
             "cancel": 10, "keep": 5, "lose": 5, "mass": 1, "bad": 2,
             "emptied": 5, "new_level": 4, "after_mass": 2, "after_cancel": 4, "after_fill": 4, "chain": 4,
             "same_key": 2}

    def __init__(self, test, rng, instrument, touch, depth=2, max_qty=4, kinds=None, ports=None):
        self.test = test
        self.ports = ports or test.SENDERS
        self.rng = rng
        self.instrument = instrument
        self.sides = tuple(touch)
        self.touch = dict(touch)
        for side in self.sides:
            self.touch.setdefault(other_side(side), behind(side, touch[side], -1))
        self.depth = depth
        self.max_qty = max_qty
        self.kinds = dict(kinds or self.KINDS)
        self.live = {port: [] for port in self.ports}
        self.counts = {}

    def forget(self):
        for orders in self.live.values():
            orders.clear()

    # Single messages

    def new(self, port, side, price, quantity, display=0, clordid=None, **fields):
        msg = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=self.instrument, side=side, price=price,
                       quantity=quantity, orig_or_display=display, clordid=clordid or self.test.clordid(port),
                       **fields)
        if msg.ord_type == OrdType.LIMIT and msg.tif == Tif.DAY:
            self.live[port].append([msg.clordid, side, price])
            del self.live[port][:-48]
        return port, msg

    def resting_price(self, side, depth=None):
        return behind(side, self.touch[side], self.rng.randint(0, self.depth if depth is None else depth))

    def crossing_price(self, side):
        """A limit for an aggressor against side, from one tick short of the touch to past the last level."""
        return behind(side, self.touch[side], self.rng.randint(-1, self.depth + 2))

    def rest(self, port, side=None, price=None):
        side = self.rng.choice(self.sides) if side is None else side
        price = self.resting_price(side) if price is None else price
        return self.new(port, side, price, self.rng.randint(1, self.max_qty))

    def iceberg(self, port, side=None, price=None):
        side = self.rng.choice(self.sides) if side is None else side
        price = self.resting_price(side) if price is None else price
        display = self.rng.randint(1, 3)
        return self.new(port, side, price, self.rng.randint(display + 1, 8 * display), display)

    def aggressor(self, port, tif, quantity, against=None, price=None):
        against = self.rng.choice(self.sides) if against is None else against
        price = self.crossing_price(against) if price is None else price
        return self.new(port, other_side(against), price, quantity, tif=tif)

    def market(self, port, quantity):
        against = self.rng.choice(self.sides)
        tif = self.rng.choice((Tif.DAY, Tif.IOC, Tif.FOK))
        return self.new(port, other_side(against), 0, quantity, ord_type=OrdType.MARKET, tif=tif)

    def pick(self, port):
        orders = self.live[port]
        return self.rng.choice(orders[-6:]) if orders else None

    def cancel(self, port, entry=None):
        entry = entry or self.pick(port)
        if entry is None:
            return self.rest(port)
        if entry in self.live[port]:
            self.live[port].remove(entry)
        return port, OrderMsg(msg_type=Msg.CANCEL, instrument=self.instrument, side=entry[1],
                              orig_or_display=entry[0], clordid=self.test.clordid(port))

    def replace(self, port, keep, entry=None):
        entry = entry or self.pick(port)
        if entry is None:
            return self.rest(port)
        orig, side, price = entry
        if keep:
            quantity = self.rng.randint(1, 2)
        elif self.rng.random() < 0.5:
            price = self.resting_price(side)
            quantity = self.rng.randint(1, self.max_qty)
        else:
            quantity = self.rng.randint(self.max_qty, 3 * self.max_qty)
        clordid = orig if self.rng.random() < 0.3 else self.test.clordid(port)
        entry[0], entry[2] = clordid, price
        return port, OrderMsg(msg_type=Msg.REPLACE, instrument=self.instrument, side=side, price=price,
                              quantity=quantity, orig_or_display=orig, clordid=clordid)

    def mass(self, port):
        side = self.rng.choice(self.sides)
        by_side = self.rng.random() < 0.3
        self.live[port] = [o for o in self.live[port] if by_side and o[1] != side]
        return port, OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=self.instrument, side=side, mc_instr_filter=1,
                              mc_side_filter=int(by_side), clordid=self.test.clordid(port))

    def bad(self, port):
        if self.live[port] and self.rng.random() < 0.5:
            orig, side, price = self.live[port][-1]
            return port, OrderMsg(msg_type=Msg.NEW_ORDER, instrument=self.instrument, side=side, price=price,
                                  quantity=1, clordid=orig)
        port, msg = self.rest(port)
        self.live[port].pop()
        msg.quantity = 0
        return port, msg

    # Runs of messages on one level

    def emptied(self, ports):
        """An IOC that takes the touch level and more, then orders resting on the price it emptied."""
        side = self.rng.choice(self.sides)
        price = self.touch[side]
        run = [self.aggressor(ports[0], Tif.IOC, 4 * self.max_qty, against=side, price=price),
               self.rest(ports[1], side, price)]
        if self.rng.random() < 0.5:
            run.append(self.rest(ports[2], other_side(side), price))
        return run

    def new_level(self, ports):
        """Two orders, the first making a level just behind the others and the second joining it."""
        side = self.rng.choice(self.sides)
        price = behind(side, self.touch[side], self.depth + self.rng.randint(1, 3))
        first = self.iceberg(ports[0], side, price) if self.rng.random() < 0.3 else self.rest(ports[0], side, price)
        second = ports[0] if self.rng.random() < 0.3 else ports[1]
        return [first, self.rest(second, side, price)]

    def after_mass(self, ports):
        """A mass cancel and the same session's order right behind it, which sets a bit in the word just cleared."""
        run = [self.mass(ports[0]), self.rest(ports[0])]
        if self.rng.random() < 0.5:
            run.append(self.iceberg(ports[0]))
        return run

    def after_cancel(self, ports):
        return [self.cancel(ports[0]), self.iceberg(ports[1]) if self.rng.random() < 0.3 else self.rest(ports[1])]

    def after_fill(self, ports):
        side = self.rng.choice(self.sides)
        return [self.aggressor(ports[0], self.rng.choice((Tif.DAY, Tif.IOC)), self.rng.randint(1, self.max_qty),
                               against=side, price=self.touch[side]),
                self.rest(ports[1], side, self.touch[side])]

    def chain(self, ports):
        """An order and, right behind it, its own session's replaces and cancel, each naming the ID just given."""
        port = ports[0]
        run = [self.iceberg(port) if self.rng.random() < 0.3 else self.rest(port)]
        entry = self.live[port][-1]
        for _ in range(self.rng.randint(0, 2)):
            run.append(self.replace(port, self.rng.random() < 0.5, entry))
        if self.rng.random() < 0.6:
            run.append(self.cancel(port, entry))
        return run

    def same_key(self, ports):
        """An order that may fill whole, and a new order of the same session and client order ID behind it."""
        port = ports[0]
        side = self.rng.choice(self.sides)
        first = self.aggressor(port, self.rng.choice((Tif.DAY, Tif.IOC)), self.rng.randint(1, 2 * self.max_qty),
                               against=side)
        price = self.resting_price(side)
        return [first, self.new(port, side, price, self.rng.randint(1, self.max_qty), clordid=first[1].clordid)]

    def next(self):
        """The next message, or run of messages, as (port, message) pairs."""
        rng = self.rng
        ports = [rng.choice(self.ports) for _ in range(3)]
        port = ports[0]
        kind = rng.choices(list(self.kinds), list(self.kinds.values()))[0]
        self.counts[kind] = self.counts.get(kind, 0) + 1
        if kind in ("emptied", "new_level", "after_mass", "after_cancel", "after_fill", "chain", "same_key"):
            return getattr(self, kind)(ports)
        if kind == "rest":
            return [self.rest(port)]
        if kind == "iceberg":
            return [self.iceberg(port)]
        if kind == "post_only":
            side = rng.choice(self.sides)
            return [self.new(port, side, self.resting_price(side, 1), rng.randint(1, self.max_qty), post_only=1)]
        if kind in ("cross", "ioc", "fok"):
            tif = {"cross": Tif.DAY, "ioc": Tif.IOC, "fok": Tif.FOK}[kind]
            return [self.aggressor(port, tif, rng.randint(1, 4 * self.max_qty))]
        if kind == "market":
            return [self.market(port, rng.randint(1, 3 * self.max_qty))]
        if kind == "sweep":
            if rng.random() < 0.5:
                return [self.market(port, 50 * self.max_qty)]
            side = rng.choice(self.sides)
            return [self.aggressor(port, rng.choice((Tif.DAY, Tif.IOC, Tif.FOK)), 50 * self.max_qty, against=side,
                                   price=behind(side, self.touch[side], self.depth + 4))]
        if kind == "cancel":
            return [self.cancel(port)]
        if kind in ("keep", "lose"):
            return [self.replace(port, kind == "keep")]
        if kind == "mass":
            return [self.mass(port)]
        return [self.bad(port)]


class StressTest(GatedTest):
    """Bursts of generated messages from seven ports, each burst released back to back at the engine's rate and
    checked against the model."""

    SENDERS = tuple(range(7))
    PORTS = SENDERS + (PACER,)
    CONFIGS = {1: SessionCfg(stp_group=3, stp_action=0), 2: SessionCfg(stp_group=3, stp_action=1),
               4: SessionCfg(stp_group=6, stp_action=2), 5: SessionCfg(stp_group=6, stp_action=3)}
    FLUSH_AT_END = False
    BURST = 160
    WANTED = ()

    def seed(self, env):
        seed = int(os.environ.get("AME_STRESS_SEED", self.rng.getrandbits(32)))
        env.log.info("%s seed %d (AME_STRESS_SEED=%d repeats the run)", type(self).__name__, seed, seed)
        return random.Random(seed)

    async def stream(self, env, messages, step, note):
        """Post messages from step() in bursts, gating each, until messages have gone."""
        sent = 0
        bursts = 0
        while sent < messages:
            if bursts:
                await self.between(env)
            self.open_burst(env)
            per_port = dict.fromkeys(self.SENDERS, 0)
            count = 0
            while count < self.BURST and max(per_port.values()) < PORT_BURST:
                for port, msg in step():
                    self.post(env, port, msg)
                    per_port[port] += 1
                    count += 1
            sent += count
            bursts += 1
            await self.gate(env, f"{note} {bursts}")
        return sent

    async def between(self, env):
        pass

    def outcome_counts(self, journal):
        counts = {}
        for record in journal:
            if record.is_input:
                continue
            key = Rtype(record.report.rtype).name
            if record.report.rtype in (Rtype.CANCELLED, Rtype.REJECTED):
                key += "." + Rsn(record.report.reason).name
            counts[key] = counts.get(key, 0) + 1
        return counts

    def wanted_outcomes(self, env):
        features = env.scoreboard.features
        return [name for name in self.WANTED
                if not (name == "CANCELLED.STP" and not features["stp"])]

    def check(self, env):
        super().check(env)
        counts = self.outcome_counts(self.model.journal)
        env.log.info("%s outcomes %s", type(self).__name__, sorted(counts.items()))
        missing = [name for name in self.wanted_outcomes(env) if not counts.get(name)]
        self.errors.expect(not missing, f"the run never gave {missing}")


@pyuvm.test()
class OneSideStressTest(StressTest):
    """One instrument, mostly bids on three prices, with every order type of the build and runs of messages
    that meet the same level: a fill empties a level and the next order rests there, two orders make one new
    level, and an order follows its own session's mass cancel."""

    INSTRUMENT = 3
    INSTRUMENTS = (INSTRUMENT,)
    WANTED = ("JNL_TRADE", "REPLACED", "CANCELLED.USER_CANCEL", "CANCELLED.IOC_REMAINDER",
              "CANCELLED.MARKET_REMAINDER", "CANCELLED.FOK_KILL", "CANCELLED.STP", "CANCELLED.MASS_CANCEL",
              "REJECTED.POST_ONLY_CROSS", "REJECTED.UNKNOWN_ORDER", "REJECTED.DUPLICATE_ID", "MASS_DONE")

    async def cases(self, env):
        self.traffic = LevelTraffic(self, self.seed(env), self.INSTRUMENT, {BUY: 200})
        await self.stream(env, scale("AME_STRESS_MESSAGES", 4000), self.traffic.next, "one side")
        env.log.info("runs of the generator: %s", sorted(self.traffic.counts.items()))


@pyuvm.test()
class FullStoreStressTest(OneSideStressTest):
    """The traffic of the one-side test with the store a few handles short of full, so that every handle freed
    is taken by the next order that rests, and orders behind a mass cancel take the handles it just freed.

    One port fills the store with icebergs on other instruments and then stays out of the traffic, because a
    mass cancel with an instrument filter reads every order of its session."""

    FILL_PORT = 6
    FILL_INSTRUMENTS = tuple(range(20, 28))
    INSTRUMENTS = (OneSideStressTest.INSTRUMENT,) + FILL_INSTRUMENTS
    HEADROOM = 12
    WANTED = OneSideStressTest.WANTED + ("CANCELLED.STORE_FULL",)

    async def cases(self, env):
        env.gateways[PACER].heartbeat_every = 8
        for index in range((NUM_ORDERS - self.HEADROOM) // 2):
            instrument = self.FILL_INSTRUMENTS[index % len(self.FILL_INSTRUMENTS)]
            self.order(env, self.FILL_PORT, SELL, 300 + (index // 64) % 32, 3, instrument, display=1)
        await wait_sent(env, self.SENDERS, limit=390000)
        await env.cycles(400)
        env.gateways[PACER].heartbeat_every = QUIET
        await self.gate(env)
        env.log.info("store filled to %d free handles", self.HEADROOM)

        ports = tuple(port for port in self.SENDERS if port != self.FILL_PORT)
        self.traffic = LevelTraffic(self, self.seed(env), self.INSTRUMENT, {BUY: 200}, ports=ports)
        await self.stream(env, scale("AME_STRESS_MESSAGES", 1500), self.traffic.next, "full store")
        env.log.info("runs of the generator: %s", sorted(self.traffic.counts.items()))

    def check(self, env):
        super().check(env)

        # Handles freed by one message and handed out by the next one, as the model gives them
        reused = 0
        previous = freed = set()
        for record in self.model.journal:
            report = record.report
            if record.is_input:
                previous, freed = freed, set()
                continue
            if report.rtype == Rtype.CANCELLED or (report.rtype == Rtype.JNL_TRADE and report.match_or_leaves2 == 0):
                freed.add(report.handle)
            if report.rtype == Rtype.ACCEPTED and report.handle != WIRE_NO_HANDLE and report.handle in previous:
                reused += 1
        env.log.info("orders accepted on the handle the message before freed: %d", reused)
        self.errors.expect(reused >= 10, f"only {reused} orders took the handle that the message before freed")


@pyuvm.test()
class TwoInstrumentStressTest(StressTest):
    """Two instruments with levels on both sides, whose messages alternate one by one with now and then two of
    one instrument in a row, so the order ahead and the one before it are each on the same or the other
    instrument. Sweeps go through several levels and FOK orders are killed. The second instrument has a dynamic
    band, so the last trade price and the state that one message sets are what the next one reads, and it is
    closed and opened again between bursts to end its volatility interruptions."""

    INSTRUMENTS = (5, 6)
    BAND = 4
    KINDS = dict(LevelTraffic.KINDS, sweep=6, fok=8, after_mass=1)
    WANTED = ("JNL_TRADE", "REPLACED", "CANCELLED.USER_CANCEL", "CANCELLED.IOC_REMAINDER",
              "CANCELLED.MARKET_REMAINDER", "CANCELLED.FOK_KILL", "CANCELLED.STP", "CANCELLED.BAND_BREACH",
              "REJECTED.UNKNOWN_ORDER", "MASS_DONE")

    async def between(self, env):
        for command in (StateCmd.CLOSE, StateCmd.OPEN):
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument=self.INSTRUMENTS[1], arg=command)

    async def cases(self, env):
        rng = self.seed(env)
        await self.paced_command(env, Ev.CMD_SET_BANDS, instrument=self.INSTRUMENTS[1],
                                 arg=arg_bands(dynamic=self.BAND))
        books = [LevelTraffic(self, random.Random(rng.random()), instrument, {BUY: 199, SELL: 201}, depth=5,
                              max_qty=6, kinds=self.KINDS) for instrument in self.INSTRUMENTS]
        self.turn = 0

        def step():
            if rng.random() >= 0.2:
                self.turn ^= 1
            return books[self.turn].next()

        await self.stream(env, scale("AME_STRESS_MESSAGES", 4500), step, "two instruments")
        for book in books:
            env.log.info("runs of the generator on instrument %d: %s", book.instrument, sorted(book.counts.items()))

    def check(self, env):
        super().check(env)
        inputs = [r.item.message() for r in self.model.journal if r.is_input and not r.item.is_event]
        pairs = [(a.instrument, b.instrument) for a, b in zip(inputs, inputs[1:])
                 if a.msg_type != Msg.HEARTBEAT and b.msg_type != Msg.HEARTBEAT]
        changes = sum(a != b for a, b in pairs)
        env.log.info("successors on the other instrument: %d of %d", changes, len(pairs))
        self.errors.expect(len(pairs) and changes > len(pairs) // 2,
                           f"only {changes} of {len(pairs)} successors were on the other instrument")


@pyuvm.test()
class IcebergRefreshStressTest(StressTest):
    """Icebergs of small peaks on one ask price, refreshed by small buys, while new orders, replaces that keep
    and lose place, cancels and FOK orders arrive on the same level."""

    INSTRUMENT = 8
    INSTRUMENTS = (INSTRUMENT,)
    PRICE = 205
    WANTED = ("JNL_TRADE", "REPLACED", "CANCELLED.USER_CANCEL", "CANCELLED.IOC_REMAINDER",
              "CANCELLED.FOK_KILL", "CANCELLED.STP", "REJECTED.UNKNOWN_ORDER")
    KINDS = {"rest": 6, "iceberg": 18, "cross": 10, "ioc": 8, "fok": 4, "market": 3, "sweep": 1, "cancel": 8,
             "keep": 8, "lose": 6, "mass": 1, "after_cancel": 4, "after_fill": 6, "chain": 4}

    async def cases(self, env):
        rng = self.seed(env)
        self.traffic = LevelTraffic(self, rng, self.INSTRUMENT, {SELL: self.PRICE}, depth=0, max_qty=3,
                                    kinds=self.KINDS)
        self.traffic.replace = self.replace
        await self.stream(env, scale("AME_STRESS_MESSAGES", 4500), self.traffic.next, "iceberg level")
        env.log.info("runs of the generator: %s", sorted(self.traffic.counts.items()))

    def replace(self, port, keep, entry=None):
        """Replaces on the one price: a keep lowers the quantity, a loss raises it or moves a tick away and back."""
        traffic = self.traffic
        rng = traffic.rng
        entry = entry or traffic.pick(port)
        if entry is None:
            return traffic.iceberg(port)
        orig, side, price = entry
        if keep:
            price, quantity = self.PRICE, rng.randint(1, 4)
        elif rng.random() < 0.3 and price == self.PRICE:
            price, quantity = self.PRICE + 1, rng.randint(1, 8)
        else:
            price, quantity = self.PRICE, rng.randint(4, 20)
        clordid = orig if rng.random() < 0.3 else self.clordid(port)
        entry[0], entry[2] = clordid, price
        return port, OrderMsg(msg_type=Msg.REPLACE, instrument=self.INSTRUMENT, side=side, price=price,
                              quantity=quantity, orig_or_display=orig, clordid=clordid)


class ShortLevelTraffic(LevelTraffic):
    """Books of many short levels, one to three orders each with icebergs at the heads and behind plain orders,
    met by aggressors that run through several levels while cancels, replaces and new orders for the levels
    just ahead of them follow right behind."""

    KINDS = {"refill": 24, "sweep": 30, "nibble": 12, "double": 8, "ahead": 10, "mass": 1}
    SPAN = 10

    def __init__(self, test, rng, instrument, bid=199, ask=201, kinds=None):
        super().__init__(test, rng, instrument, {BUY: bid, SELL: ask}, depth=self.SPAN - 1, max_qty=3,
                         kinds=kinds or self.KINDS)
        self.levels = {BUY: {}, SELL: {}}
        self.home = {BUY: bid, SELL: ask}

    # Book as the generator believes it to be

    def place(self, port, msg):
        if msg.ord_type == OrdType.LIMIT and msg.tif == Tif.DAY and msg.price:
            self.levels[msg.side].setdefault(msg.price, []).append([msg.clordid, msg.side, msg.price, port])
        return port, msg

    def prices(self, side):
        return sorted(self.levels[side], reverse=side == BUY)

    def best(self, side):
        prices = [price for price in self.prices(side) if self.levels[side][price]]
        return prices[0] if prices else self.home[side]

    def taken(self, side, last):
        """Forget the levels an aggressor priced at last may have emptied, and most of the orders at last."""
        for price in list(self.levels[side]):
            if behind(side, last, 0) == price:
                self.levels[side][price] = [o for o in self.levels[side][price] if self.rng.random() < 0.5]
            elif (price < last) if side == SELL else (price > last):
                self.levels[side][price] = []

    def drop(self, entry):
        orders = self.levels[entry[1]].get(entry[2], [])
        if entry in orders:
            orders.remove(entry)

    # Single messages

    def order(self, port, side, price):
        if self.rng.random() < 0.35:
            display = self.rng.randint(1, 2)
            quantity = self.rng.randint(display + 1, 6 * display)
        else:
            display, quantity = 0, self.rng.randint(1, 3)
        return self.place(*self.new(port, side, price, quantity, display))

    def refill(self, ports):
        """Orders on every empty or thin level of one side, so the book is dense again."""
        side = self.rng.choice((BUY, SELL))
        run = []
        for ticks in range(self.SPAN):
            price = behind(side, self.home[side], ticks)
            want = self.rng.choice((1, 1, 2, 3))
            for _ in range(want - len(self.levels[side].get(price, []))):
                run.append(self.order(self.rng.choice(self.ports), side, price))
        return run or [self.order(ports[0], side, self.home[side])]

    def aggressor_run(self, port, side, levels, quantity):
        touch = self.best(side)
        limit = behind(side, touch, levels - 1)
        roll = self.rng.random()
        if roll < 0.15:
            quantity = quantity if self.rng.random() < 0.7 else 400
            msg = self.new(port, other_side(side), 0, quantity, ord_type=OrdType.MARKET,
                           tif=self.rng.choice((Tif.IOC, Tif.FOK)))[1]
            limit = behind(side, touch, self.SPAN + 4)
        else:
            tif = Tif.DAY if roll < 0.45 else Tif.IOC if roll < 0.85 else Tif.FOK
            msg = self.place(*self.new(port, other_side(side), limit, quantity, tif=tif))[1]
        self.taken(side, limit)
        return (port, msg), touch

    def ahead(self, ports, side=None, touch=None):
        """A cancel, replace or new order on one of the three levels behind the touch."""
        side = self.rng.choice((BUY, SELL)) if side is None else side
        touch = self.best(side) if touch is None else touch
        price = behind(side, touch, self.rng.randint(1, 3))
        orders = self.levels[side].get(price) or []
        port = ports[0]
        roll = self.rng.random()
        if orders and roll < 0.75:
            entry = self.rng.choice(orders)
            port = entry[3]
            if roll < 0.35:
                self.drop(entry)
                return port, OrderMsg(msg_type=Msg.CANCEL, instrument=self.instrument, side=side,
                                      orig_or_display=entry[0], clordid=self.test.clordid(port))
            keep = roll < 0.5
            quantity = 1 if keep else self.rng.randint(3, 8)
            new_price = price
            if not keep and self.rng.random() < 0.4:
                new_price = behind(side, touch, self.rng.randint(0, 5))
            clordid = self.test.clordid(port)
            self.drop(entry)
            self.levels[side].setdefault(new_price, []).append([clordid, side, new_price, port])
            return port, OrderMsg(msg_type=Msg.REPLACE, instrument=self.instrument, side=side, price=new_price,
                                  quantity=quantity, orig_or_display=entry[0], clordid=clordid)
        return self.order(port, side, price)

    def sweep(self, ports, levels=None, quantity=None):
        side = self.rng.choice((BUY, SELL))
        levels = levels or self.rng.randint(2, 8)
        quantity = quantity or self.rng.randint(2 * levels, 6 * levels)
        first, touch = self.aggressor_run(ports[0], side, levels, quantity)
        run = [first]
        for _ in range(self.rng.randint(1, 3)):
            run.append(self.ahead(ports[1:], side, touch))
        return run

    def nibble(self, ports):
        """A small aggressor at the touch, which mostly refreshes an iceberg or empties a short level."""
        return self.sweep(ports, levels=1, quantity=self.rng.randint(1, 3))

    def double(self, ports):
        """Two sweeps of one side back to back, the second starting where the first stops."""
        run = self.sweep(ports)
        side = SELL if run[0][1].side == BUY else BUY
        second, _ = self.aggressor_run(ports[2], side, self.rng.randint(1, 5), self.rng.randint(2, 20))
        return run[:1] + [second] + run[1:]

    def mass_run(self, ports):
        port, msg = self.mass(ports[0])
        for side in (BUY, SELL):
            for orders in self.levels[side].values():
                orders[:] = [o for o in orders if o[3] != port or (msg.mc_side_filter and o[1] != msg.side)]
        return [(port, msg), self.ahead(ports[1:])]

    def crossed_call(self, ports, orders):
        """Call-phase orders on both sides over a crossed range, with cancels and replaces among them."""
        run = []
        for _ in range(orders):
            side = self.rng.choice((BUY, SELL))
            price = behind(side, 200, self.rng.randint(-4, 3))
            if self.rng.random() < 0.15:
                run.append(self.ahead(ports, side, behind(side, 200, -4)))
            else:
                run.append(self.order(self.rng.choice(self.ports), side, price))
        return run

    def uncrossed(self):
        """After the open, no bid can sit at or above an ask, so forget the crossed part of the call book."""
        for side in (BUY, SELL):
            for price in list(self.levels[side]):
                if (price >= self.home[SELL]) if side == BUY else (price <= self.home[BUY]):
                    self.levels[side][price] = [o for o in self.levels[side][price] if self.rng.random() < 0.2]

    def next(self):
        rng = self.rng
        ports = [rng.choice(self.ports) for _ in range(4)]
        kind = rng.choices(list(self.kinds), list(self.kinds.values()))[0]
        self.counts[kind] = self.counts.get(kind, 0) + 1
        if kind == "ahead":
            return [self.ahead(ports)]
        if kind == "mass":
            return self.mass_run(ports)
        return getattr(self, kind)(ports)


class TwoRunStressTest(StressTest):
    """Runs the same sequenced input twice, with a reset in between: first with random backpressure on every
    output port, then with every output always ready. Both runs are checked against the model, and the two
    journals must be the same record for record.

    The ready run waits at each step for the cycle at which the backpressure run took it, so that every message,
    port-up and command carries the same stamp relative to the start of its run. Only the stamps then differ, by
    the distance between the two starts."""

    CONFIGS = {1: SessionCfg(stp_group=3, stp_action=0), 2: SessionCfg(stp_group=3, stp_action=1),
               4: SessionCfg(stp_group=6, stp_action=2), 5: SessionCfg(stp_group=6, stp_action=1),
               6: SessionCfg(stp_group=3, stp_action=3)}
    SLACK = 64
    READY = {"rpt": (0.4, 0.8), "md": (0.3, 0.8), "jnl": (0.3, 0.8)}

    async def body(self, env):
        self.run_seed = super().seed(env).getrandbits(64)
        self.pause_seed = self.rng.getrandbits(64)
        self.offsets = []
        self.journals = []
        first_start = env.time.edge
        for backpressure in (True, False):
            if not backpressure:
                await self.restart(env, first_start)
            self.backpressure = backpressure
            self.start = env.time.edge
            self.steps = 0
            self.lag = 0
            await super().body(env)
        self.runs_match(env, self.journals, env.time.at(self.start) - env.time.at(first_start))

    async def restart(self, env, first_start):
        env.dut.rst_ni.value = 0
        await env.cycles(3)
        env.dut.rst_ni.value = 1
        env.clear()
        await env.host.wait_init()
        await self.check_identity()
        while (env.time.edge - first_start) % 2:
            await env.cycles(1)

    def seed(self, env):
        return random.Random(self.run_seed)

    async def scenario(self, env):
        if self.backpressure:
            pauses = random.Random(self.pause_seed)
            for port in env.outputs():
                low, high = self.READY[port.prefix[:3]]
                ready = pauses.uniform(low, high)
                port.sink.set_pause_generator(pause_pattern(random.Random(pauses.random()), 1 - ready))
        await super().scenario(env)
        for port in env.outputs():
            port.sink.clear_pause_generator()
            port.sink.pause = False

    async def keep_time(self, env):
        """The backpressure run notes the cycle of each step, and the ready run waits for it."""
        offset = env.time.edge - self.start
        if self.backpressure:
            await env.cycles(self.SLACK)
            self.offsets.append(offset + self.SLACK)
        else:
            wanted = self.offsets[self.steps] if self.steps < len(self.offsets) else offset
            if offset < wanted:
                await env.cycles(wanted - offset)
            self.lag = max(self.lag, offset - wanted)
        self.steps += 1

    async def stream(self, env, messages, step, note):
        sent = 0
        bursts = 0
        while sent < messages:
            await self.between(env, bursts)
            await self.keep_time(env)
            self.open_burst(env)
            per_port = dict.fromkeys(self.SENDERS, 0)
            count = 0
            for port, msg in self.opening(bursts):
                self.post(env, port, msg)
                per_port[port] += 1
                count += 1
            while count < self.BURST and max(per_port.values()) < PORT_BURST:
                for port, msg in step():
                    self.post(env, port, msg)
                    per_port[port] += 1
                    count += 1
            sent += count
            bursts += 1
            await self.gate(env, f"{note} {bursts}")
        return sent

    async def between(self, env, bursts):
        pass

    def opening(self, bursts):
        return []

    async def command(self, env, code, instrument=0, arg=0, session=0):
        await self.keep_time(env)
        await env.host.command(code, instrument=instrument, arg=arg, session=session)

    def outcome_counts(self, journal):
        counts = super().outcome_counts(journal)
        for record in journal:
            if not record.is_input and record.report.rtype == Rtype.JNL_TRADE and record.report.reason:
                key = "CANCELLED." + Rsn(record.report.reason).name
                counts[key] = counts.get(key, 0) + 1
        return counts

    def check(self, env):
        super().check(env)
        run = "backpressure" if self.backpressure else "ready"
        self.errors.expect(not self.lag, f"{run} run: a step came {self.lag} cycles after its cycle in the "
                                         f"backpressure run, so the stamps differ")
        codes = [r.item.message().code for r in self.model.journal if r.is_input and r.item.is_event]
        for code in (Ev.SLOW_CONSUMER, Ev.JOURNAL_STALL):
            self.errors.expect(code not in codes, f"{run} run: a {code.name} event, so the runs cannot match")
        self.journals.append([list(frame.beats) for frame in env.jnl.frames])

    def runs_match(self, env, journals, shift):
        first, second = journals
        first = [beats[:2] + [beats[2] + shift] + beats[3:] if len(beats) == 6 else beats for beats in first]
        env.log.info("%s: %d journal records in each run, stamps %d ns apart", type(self).__name__, len(first),
                     shift)
        if first == second:
            return
        index = next((i for i, (a, b) in enumerate(zip(first, second)) if a != b), min(len(first), len(second)))
        shown = [f"{i}: {JournalRecord.from_beats(a)} | {JournalRecord.from_beats(b)}"
                 for i, (a, b) in enumerate(zip(first, second)) if index - 3 <= i <= index + 3]
        raise AssertionError(f"{type(self).__name__}: journals differ from record {index} of {len(first)} and "
                             f"{len(second)} (with backpressure | ready)\n  " + "\n  ".join(shown))


@pyuvm.test()
class ShortLevelSweepTest(TwoRunStressTest):
    """Sweeps over many short levels with icebergs at the heads and behind plain orders, from sessions of three
    STP groups with every action, each sweep followed right behind by cancels, replaces and new orders on the
    levels just ahead of its touch, and small aggressors that refresh icebergs. Each burst starts by filling the
    thin levels of both sides again."""

    INSTRUMENT = 12
    INSTRUMENTS = (INSTRUMENT,)
    WANTED = ("JNL_TRADE", "REPLACED", "CANCELLED.USER_CANCEL", "CANCELLED.IOC_REMAINDER",
              "CANCELLED.MARKET_REMAINDER", "CANCELLED.FOK_KILL", "CANCELLED.STP", "REJECTED.UNKNOWN_ORDER")

    async def cases(self, env):
        self.traffic = ShortLevelTraffic(self, self.seed(env), self.INSTRUMENT)
        await self.stream(env, scale("AME_STRESS_MESSAGES", 3000), self.traffic.next, "short levels")
        env.log.info("runs of the generator: %s", sorted(self.traffic.counts.items()))

    def opening(self, bursts):
        return self.traffic.refill(self.SENDERS[:1]) + self.traffic.refill(self.SENDERS[:1])


@pyuvm.test()
class ShortLevelCallTest(ShortLevelSweepTest):
    """The traffic of the short-level sweep test, with every third burst a call: a close and a pre-open, a
    crossed call book of short levels with icebergs, cancels and replaces, then the open, whose uncross is
    followed right behind by sweeps and by cancels and replaces for the levels ahead."""

    INSTRUMENT = 13
    INSTRUMENTS = (INSTRUMENT,)
    WANTED = ShortLevelSweepTest.WANTED + ("JNL_STATE",)

    async def between(self, env, bursts):
        if bursts % 3 != 1:
            return
        await self.command(env, Ev.CMD_INSTR_STATE, self.INSTRUMENT, StateCmd.CLOSE)
        await self.command(env, Ev.CMD_INSTR_STATE, self.INSTRUMENT, StateCmd.PREOPEN)
        self.open_burst(env)
        for port, msg in self.traffic.crossed_call(self.SENDERS, 90):
            self.post(env, port, msg)
        await self.gate(env, f"call {bursts}")
        await self.command(env, Ev.CMD_INSTR_STATE, self.INSTRUMENT, StateCmd.OPEN)
        self.traffic.uncrossed()

    def opening(self, bursts):
        if bursts % 3 == 1:
            return [item for _ in range(4) for item in self.traffic.sweep(self.SENDERS)]
        return super().opening(bursts)

    def check(self, env):
        super().check(env)
        opens = [g for g in self.groups if g.item.is_event and g.msg.code == Ev.CMD_INSTR_STATE
                 and g.msg.arg == StateCmd.OPEN and g.msg.instrument == self.INSTRUMENT]
        fills = sum(len(g.of(Rtype.JNL_TRADE)) for g in opens)
        env.log.info("%d opens with %d uncross fills", len(opens), fills)
        self.errors.expect(fills >= 2 * len(opens), f"only {fills} uncross fills in {len(opens)} opens")
