"""Top-level random runs with every order type, depth snapshots, full structures and the build options."""

import random

import cocotb
import pyuvm

from model.codes import NUM_PORTS, Ev, InstrState, Md, Msg, OrdType, Rsn, Rtype, Side, StateCmd, Tif
from model.layouts import OrderMsg, SessionCfg
from tb_book import (ACCEPT, BookTest, arg_bands, arg_limits, cancelled, md_messages, port_reports,
                     reject, replaced, scale)
from tb_top import wait_sent

BUY, SELL = Side.BUY, Side.SELL


class FeatureTraffic:
    """Random messages of one session over every order type, cancels, replaces and mass cancels."""

    WEIGHTS = {"limit": 34, "market": 5, "ioc": 8, "fok": 6, "post_only": 6, "iceberg": 7, "cancel": 14,
               "replace": 11, "mass": 2, "bad": 4}

    def __init__(self, port, rng, instruments, mid=200, spread=10, max_qty=20, weights=None):
        self.weights = weights or self.WEIGHTS
        self.port = port
        self.rng = rng
        self.instruments = instruments
        self.mid = mid
        self.spread = spread
        self.max_qty = max_qty
        self.live = []
        self.next_id = 0

    def clordid(self):
        self.next_id += 1
        return self.next_id

    def price(self, side):
        lean = self.rng.randint(0, self.spread // 2)
        return self.mid + self.rng.randint(-self.spread, self.spread) + (lean if side == BUY else -lean)

    def next(self):
        rng = self.rng
        kinds = [k for k in self.weights if k not in ("cancel", "replace") or self.live]
        kind = rng.choices(kinds, [self.weights[k] for k in kinds])[0]
        side = rng.choice((BUY, SELL))
        instrument = rng.choice(self.instruments)
        quantity = rng.randint(1, self.max_qty)
        msg = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=side, price=self.price(side),
                       quantity=quantity, clordid=self.clordid())
        if kind == "market":
            msg.ord_type = OrdType.MARKET
            msg.tif = rng.choice((Tif.DAY, Tif.DAY, Tif.IOC, Tif.FOK))
            msg.price = 0
        elif kind == "ioc":
            msg.tif = Tif.IOC
        elif kind == "fok":
            msg.tif = Tif.FOK
            msg.quantity = rng.randint(1, 3 * self.max_qty)
        elif kind == "post_only":
            msg.post_only = 1
        elif kind == "iceberg":
            msg.quantity = rng.randint(4, 6 * self.max_qty)
            msg.orig_or_display = rng.randint(1, max(1, msg.quantity // rng.choice((2, 3, 8))))
        elif kind == "cancel":
            orig, instrument, _ = rng.choice(self.live)
            return OrderMsg(msg_type=Msg.CANCEL, instrument=instrument, clordid=self.clordid(), orig_or_display=orig)
        elif kind == "replace":
            entry = rng.choice(self.live)
            orig, instrument, side = entry
            new_id = orig if rng.random() < 0.2 else self.clordid()
            if new_id != orig:
                self.live.remove(entry)
                self.live.append((new_id, instrument, side))
            return OrderMsg(msg_type=Msg.REPLACE, instrument=instrument, side=side, clordid=new_id,
                            orig_or_display=orig, price=self.price(side) if rng.random() < 0.6 else self.mid,
                            quantity=rng.randint(1, self.max_qty))
        elif kind == "mass":
            return OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=instrument, side=side,
                            mc_instr_filter=rng.choice((0, 1)), mc_side_filter=rng.choice((0, 1)),
                            clordid=self.clordid())
        elif kind == "bad":
            return self.bad(msg)
        if msg.tif == Tif.DAY and msg.ord_type == OrdType.LIMIT:
            self.live.append((msg.clordid, msg.instrument, msg.side))
            del self.live[:-48]
        return msg

    def bad(self, msg):
        choice = self.rng.choice(("zero", "market_post", "ioc_post", "display_fok", "window", "tick", "reserved",
                                  "duplicate"))
        if choice == "zero":
            msg.quantity = 0
        elif choice == "market_post":
            msg.ord_type, msg.post_only = OrdType.MARKET, 1
        elif choice == "ioc_post":
            msg.tif, msg.post_only = Tif.IOC, 1
        elif choice == "display_fok":
            msg.tif, msg.orig_or_display = Tif.FOK, 2
        elif choice == "window":
            msg.price = 100000
        elif choice == "tick":
            msg.price |= 1
        elif choice == "reserved":
            msg.reserved = 1
        elif self.live:
            msg.clordid = self.live[-1][0]
        return msg


class RandomFeatureTest(BookTest):
    """Eight sessions with STP groups and actions, every order type, and commands while trading."""

    PORTS = tuple(range(NUM_PORTS))
    CONFIGS = {port: SessionCfg(stp_group=(0, 3, 3, 5, 0, 5, 3, 5)[port], stp_action=port % 4,
                                cancel_on_disconnect=port % 2) for port in range(NUM_PORTS)}
    TICK_INTERVAL = 4096
    INSTRUMENT_COUNT = 64
    MESSAGES = ("AME_FEATURE_MESSAGES", 500)
    SNAPSHOT_DEPTH = 0
    WEIGHTS = None
    CALLS = True

    async def open_instruments(self, env, instruments, reference=200):
        rng = random.Random(self.rng.random())
        self.banded = set()
        for instrument in instruments:
            await self.paced_command(env, Ev.CMD_SET_REF_PRICE, instrument=instrument, arg=reference)
            await self.paced_command(env, Ev.CMD_SET_LIMITS, instrument=instrument,
                                   arg=arg_limits(max_qty=200, iceberg_shift=5, vi_ticks=rng.randint(1, 3)))
            if instrument % 3 == 0 and self.CALLS:
                self.banded.add(instrument)
                await self.paced_command(env, Ev.CMD_SET_BANDS, instrument=instrument, arg=arg_bands(dynamic=6))
            state = StateCmd.PREOPEN if instrument % 4 == 1 and self.CALLS else StateCmd.OPEN
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument=instrument, arg=state)

    async def scenario(self, env):
        instruments = tuple(range(self.INSTRUMENT_COUNT))
        await self.open_instruments(env, instruments)
        await env.cycles(400)

        rng = random.Random(self.rng.random())
        messages = scale(*self.MESSAGES)
        for port in self.PORTS:
            traffic = FeatureTraffic(port, random.Random(rng.random()), instruments, weights=self.WEIGHTS)
            gateway = env.gateways[port]
            low = rng.randint(0, 6)
            gateway.gap = (low, low + rng.randint(4, 20))
            gateway.heartbeat_every = rng.randint(8, 40)
            for _ in range(messages):
                gateway.post(traffic.next())
        commander = cocotb.start_soon(self.commands(env, random.Random(rng.random()), instruments))
        await wait_sent(env, self.PORTS, limit=390000)
        commander.cancel()
        await self.tidy(env, instruments)
        await env.cycles(400)

    async def commands(self, env, rng, instruments):
        """Halts, kills, session kills and a pre-open and open cycle, each undone a little later."""
        opening = True
        while True:
            await env.cycles(rng.randint(600, 1500))
            instrument = rng.choice(instruments)
            roll = rng.random() if self.CALLS else 0

            # The first command is an instrument kill, because the check wants
            # orders cancelled by one and a short run can draw none
            if self.CALLS and opening:
                roll = 0.3
            opening = False

            if roll < 0.3:
                first, then = (StateCmd.HALT,), (StateCmd.RESUME,)
            elif roll < 0.45:
                # A kill cancels only what rests, so we aim it at a book that
                # market data shows with a level
                instrument = self.book_with_levels(env, rng, instrument)
                first, then = ("kill",), (StateCmd.RESUME,)
            elif roll < 0.65:
                first, then = (StateCmd.CLOSE, StateCmd.PREOPEN), (StateCmd.OPEN,)
            elif roll < 0.8:
                session = rng.randrange(NUM_PORTS)
                await self.paced_command(env, Ev.CMD_KILL_SESSION, session=session)
                await env.cycles(rng.randint(200, 800))
                await self.paced_command(env, Ev.CMD_UNKILL_SESSION, session=session)
                continue
            else:
                first, then = (), (StateCmd.OPEN,)
            for step in first:
                if step == "kill":
                    await self.paced_command(env, Ev.CMD_KILL_INSTR, instrument=instrument)
                else:
                    await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument=instrument, arg=step)
            await env.cycles(rng.randint(200, 900))
            for step in then:
                await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument=instrument, arg=step)

    @staticmethod
    def book_with_levels(env, rng, fallback):
        """An instrument whose last level updates left a displayed quantity, or fallback if none has."""
        levels = {}
        for message in md_messages(env):
            if message.mtype == Md.LEVEL:
                levels[(message.instrument, message.side, message.price)] = message.quantity
        shown = sorted({key[0] for key, quantity in levels.items() if quantity})
        return rng.choice(shown) if shown else fallback

    async def tidy(self, env, instruments):
        """Open every instrument, so the final books are in continuous trading."""
        for instrument in instruments:
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument=instrument, arg=StateCmd.RESUME)
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument=instrument, arg=StateCmd.OPEN)

    def check(self, env):
        counts = {}
        for group in self.groups:
            for record in group.records:
                key = Rtype(record.rtype).name
                if record.rtype in (Rtype.CANCELLED, Rtype.REJECTED):
                    key += "." + Rsn(record.reason).name
                counts[key] = counts.get(key, 0) + 1
        auctions = sum(1 for m in md_messages(env) if m.mtype == Md.AUCTION)
        env.log.info("random feature run: %d items, %d auctions, outcomes %s", len(self.groups), auctions,
                     sorted(counts.items()))
        self.check_coverage(counts, auctions)

    def check_coverage(self, counts, auctions):
        wanted = ["JNL_TRADE", "REPLACED", "CANCELLED.IOC_REMAINDER", "CANCELLED.MARKET_REMAINDER",
                  "CANCELLED.FOK_KILL", "REJECTED.POST_ONLY_CROSS", "CANCELLED.INSTR_KILL"]
        if self.features["stp"]:
            wanted.append("CANCELLED.STP")
        if self.features["auction"]:
            self.errors.expect(auctions > 0, "no uncross in the run")
        else:
            wanted.append("CANCELLED.BAND_BREACH")
        missing = [name for name in wanted if not counts.get(name)]
        self.errors.expect(not missing, f"the run never gave {missing}")


@pyuvm.test()
class FeatureRandomTest(RandomFeatureTest):
    """Sixty-four instruments and eight ports with every order type, STP action and command."""


@pyuvm.test()
class SnapshotRandomTest(RandomFeatureTest):
    """Depth snapshots on every tick, each instrument's top levels rebuilt from them and the level stream."""

    TICK_INTERVAL = 1024
    SNAPSHOT_DEPTH = 4
    MESSAGES = ("AME_SNAPSHOT_MESSAGES", 250)

    async def scenario(self, env):
        await super().scenario(env)

        # Enough ticks for every instrument to be snapshot after the traffic
        await env.cycles(int(70 * self.TICK_INTERVAL / 2.5))

    def check(self, env):
        super().check(env)
        if not self.features["snapshot"]:
            snapshots = [m for m in md_messages(env) if m.mtype in (Md.SNAP_BEGIN, Md.SNAP_LEVEL, Md.SNAP_END)]
            self.errors.expect(not snapshots, f"{len(snapshots)} snapshot messages without the snapshot option")
            return
        begins = {m.instrument for m in md_messages(env) if m.mtype == Md.SNAP_BEGIN}
        self.errors.expect(len(begins) == 64, f"snapshots of {len(begins)} instruments, expected all 64")
        env.scoreboard.compare_books(self.model)


@pyuvm.test()
class SnapshotLimitTest(SnapshotRandomTest):
    """Snapshots over limit orders, cancels and mass cancels only, with halts and resumes but no call phases."""

    WEIGHTS = {"limit": 60, "cancel": 25, "mass": 3, "bad": 2}
    CALLS = False
    MESSAGES = ("AME_SNAPSHOT_MESSAGES", 250)

    def check_coverage(self, counts, auctions):
        self.errors.expect(counts.get("JNL_TRADE"), "no trade in the run")


@pyuvm.test()
class StoreFullTest(BookTest):
    """Icebergs fill all 16,384 handles from the ports, then every order type meets the full store."""

    PORTS = tuple(range(NUM_PORTS))
    INSTRUMENTS = tuple(range(1, 9))

    async def scenario(self, env):
        icebergs = scale("AME_STORE_ICEBERGS", 8191)
        for port in self.PORTS:
            env.gateways[port].gap = (0, 1)
        for index in range(icebergs):
            port = index % NUM_PORTS
            side = BUY if index % 2 else SELL
            level = (index // 16) % 16
            price = 100 + level if side == BUY else 300 + level
            self.order(env, port, side, price, 5, 1 + (index // 2) % 8, display=1)
        await self.settle(env, cycles=800)
        for port in self.PORTS:
            env.gateways[port].gap = (0, 4)

        # One plain order leaves one handle
        last = self.order(env, 0, SELL, 330, 1, 1)
        await self.settle(env)
        self.expect(0, last, [ACCEPT], [])

        ids = self.order(env, 0, SELL, 331, 4, 1, display=2)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.STORE_FULL)], [], note="iceberg with one free handle")
        ids = self.order(env, 0, BUY, 300, 2, 2, display=1)
        self.expect(0, ids, [ACCEPT], [(300, 1), (300, 1)], note="iceberg filled on entry")
        ids = self.market(env, 0, BUY, 3, 3)
        self.expect(0, ids, [ACCEPT], [(300, 1), (300, 1), (300, 1)], note="market")
        ids = self.ioc(env, 0, SELL, 100, 2, 4)
        self.expect(0, ids, [ACCEPT], [(115, 1), (115, 1)], note="IOC")
        ids = self.fok(env, 0, SELL, 100, 2, 5)
        self.expect(0, ids, [ACCEPT], [(115, 1), (115, 1)], note="FOK")
        await self.settle(env)
        plain = self.order(env, 0, SELL, 332, 1, 1)
        self.expect(0, plain, [ACCEPT], [], note="plain order takes the last handle")
        ids = self.order(env, 0, SELL, 333, 1, 1)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.STORE_FULL)], [], note="plain order with no handle")
        ids = self.replace(env, 0, last, SELL, 334, 2, 1)
        self.expect(0, ids, [(Rtype.REPLACED, 0)], [], msg_type=Msg.REPLACE, note="replace keeps its handle")
        ids = self.order(env, 0, SELL, 335, 3, 1, tif=Tif.IOC)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.IOC_REMAINDER)], [], note="IOC remainder with a full store")
        await self.settle(env)

        # One handle back is not enough for an iceberg, two are
        self.cancel(env, 0, plain, 1)
        await self.settle(env)
        ids = self.order(env, 0, SELL, 336, 4, 1, display=2)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.STORE_FULL)], [], note="iceberg with one freed handle")
        ids = self.order(env, 0, SELL, 337, 1, 1)
        self.expect(0, ids, [ACCEPT], [], note="plain order on the freed handle")
        await self.settle(env)
        self.cancel(env, 1, 2001, 1)
        await self.settle(env)
        ids = self.order(env, 0, SELL, 338, 4, 1, display=2)
        self.expect(0, ids, [ACCEPT], [], note="iceberg on two freed handles")
        await self.settle(env)


@pyuvm.test()
class LevelPoolFullTest(BookTest):
    """Orders at 4,096 different levels use up the level pool, then new levels, replaces and icebergs meet it."""

    PORTS = tuple(range(NUM_PORTS))
    INSTRUMENTS = tuple(range(64))

    async def scenario(self, env):
        count = scale("AME_LEVEL_ORDERS", 4096)
        for port in self.PORTS:
            env.gateways[port].gap = (0, 1)
        for index in range(count):
            instrument = index % 64
            side = BUY if (index // 64) % 2 else SELL
            step = index // 128
            price = 100 + step if side == BUY else 300 + step
            self.order(env, index % NUM_PORTS, side, price, 1, instrument)
        await self.settle(env, cycles=800)
        for port in self.PORTS:
            env.gateways[port].gap = (0, 4)

        # A second order on a level that exists, then the full paths
        second = self.order(env, 0, BUY, 100, 2, 0)
        await self.settle(env)
        self.expect(0, second, [ACCEPT], [])
        ids = self.order(env, 0, BUY, 150, 1, 0)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.LEVEL_FULL)], [], note="new level")
        ids = self.order(env, 0, BUY, 151, 9, 0, display=3)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.LEVEL_FULL)], [], note="iceberg at a new level")
        ids = self.replace(env, 0, second, BUY, 152, 2, 0)
        self.expect(0, ids, [(Rtype.REPLACED, 0), cancelled(Rsn.LEVEL_FULL)], [], msg_type=Msg.REPLACE,
                    note="replace to a new level")
        ids = self.ioc(env, 0, BUY, 300, 3, 1)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.IOC_REMAINDER)], [(300, 1)], note="IOC")
        await self.settle(env)

        # The IOC emptied a level, so one new level can be made
        ids = self.order(env, 0, BUY, 153, 1, 2)
        self.expect(0, ids, [ACCEPT], [], note="new level on the freed id")
        ids = self.order(env, 0, BUY, 154, 1, 2)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.LEVEL_FULL)], [], note="pool full again")
        ids = self.market(env, 0, SELL, 2, 3)
        self.expect(0, ids, [ACCEPT], [(131, 1), (130, 1)], note="market")
        await self.settle(env)
        ids = self.fok(env, 0, BUY, 301, 2, 4)
        self.expect(0, ids, [ACCEPT], [(300, 1), (301, 1)], note="FOK")
        await self.settle(env)


@pyuvm.test()
class BuildOptionTest(BookTest):
    """Each option's behaviour in this build: icebergs, STP, the call-phase cross, band breaches and snapshots."""

    PORTS = (0, 1, 2)
    CONFIGS = {0: SessionCfg(stp_group=4, stp_action=1)}
    INSTRUMENTS = (2, 3)
    TICK_INTERVAL = 2048
    SNAPSHOT_DEPTH = 3

    async def scenario(self, env):
        features = self.features

        # Iceberg
        ids = self.order(env, 1, SELL, 210, 10, 2, display=2)
        self.expect(1, ids, [ACCEPT] if features["iceberg"] else [reject(Rsn.FEATURE_ABSENT)], [])
        await self.settle(env)

        # STP on the session's own order
        self.order(env, 0, SELL, 205, 2, 2)
        await self.settle(env)
        ids = self.order(env, 0, BUY, 205, 2, 2)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.STP)] if features["stp"] else [ACCEPT],
                    [] if features["stp"] else [(205, 2)])
        await self.settle(env)

        # A crossing order in pre-open
        await self.command(env, Ev.CMD_SET_REF_PRICE, 4, 200)
        await self.command(env, Ev.CMD_INSTR_STATE, 4, StateCmd.PREOPEN)
        await env.cycles(60)
        self.order(env, 1, SELL, 199, 3, 4)
        await self.settle(env)
        ids = self.order(env, 2, BUY, 201, 2, 4)
        self.expect(2, ids, [ACCEPT] if features["auction"] else [reject(Rsn.CALL_PHASE)], [])
        await self.settle(env)

        # A replace in pre-open, first to a price that crosses, then to one that does not
        low = self.order(env, 2, BUY, 195, 1, 4)
        self.expect(2, low, [ACCEPT], [], msg_type=Msg.NEW_ORDER)
        await self.settle(env)
        self.replace(env, 2, low, BUY, 200, 1, 4, clordid=low)
        self.expect(2, low, [replaced()] if features["auction"] else [reject(Rsn.CALL_PHASE)], [],
                    msg_type=Msg.REPLACE, note="replace that crosses")
        await self.settle(env)
        ids = self.replace(env, 2, low, BUY, 197, 1, 4)
        self.expect(2, ids, [replaced()], [], msg_type=Msg.REPLACE, note="replace that does not cross")
        await self.settle(env)
        await self.command(env, Ev.CMD_INSTR_STATE, 4, StateCmd.OPEN)
        await env.cycles(200)

        # A band breach
        await self.command(env, Ev.CMD_SET_BANDS, 3, arg_bands(dynamic=4))
        await self.command(env, Ev.CMD_SET_LIMITS, 3, arg_limits(iceberg_shift=8, vi_ticks=2))
        await env.cycles(60)
        for price in (202, 210):
            self.order(env, 1, SELL, price, 2, 3)
        spare = self.order(env, 1, SELL, 230, 1, 3)
        await self.settle(env)
        ids = self.order(env, 2, BUY, 211, 5, 3)
        state = (Rtype.JNL_STATE, 0)
        self.expect(2, ids, [ACCEPT, state] if features["auction"] else
                    [ACCEPT, cancelled(Rsn.BAND_BREACH), state], [(202, 2)])
        await self.settle(env)
        ids = self.order(env, 2, BUY, 150, 1, 3)
        self.expect(2, ids, [ACCEPT] if features["auction"] else [reject(Rsn.INSTR_STATE)], [],
                    note="new order in the interruption")
        await self.settle(env)
        self.replace(env, 1, spare, SELL, 231, 1, 3, clordid=spare)
        self.expect(1, spare, [replaced()] if features["auction"] else [reject(Rsn.INSTR_STATE)], [],
                    msg_type=Msg.REPLACE, note="replace in the interruption")
        await self.settle(env)
        ids = self.cancel(env, 1, spare, 3)
        self.expect(1, ids, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="cancel in the interruption")
        await self.settle(env)
        await self.wait_ticks(env, 3)
        ids = self.order(env, 2, BUY, 149, 1, 3)
        self.expect(2, ids, [ACCEPT], [], note="continuous again")
        await self.settle(env)

        await self.wait_ticks(env, 2)

    def check(self, env):
        want = 3 if self.features["snapshot"] else 0
        self.errors.expect(self.depth == want, f"SNAPSHOT_DEPTH reads {self.depth} after a write of 3")
        snapshots = [m for m in md_messages(env) if m.mtype == Md.SNAP_BEGIN]
        self.errors.expect(bool(snapshots) == self.features["snapshot"],
                           f"{len(snapshots)} snapshots with the snapshot option {self.features['snapshot']}")
        auctions = [m for m in md_messages(env) if m.mtype == Md.AUCTION]
        self.errors.expect(bool(auctions) == self.features["auction"], f"{len(auctions)} auctions")
        states = [r.quantity for g in self.groups for r in g.records
                  if r.rtype == Rtype.JNL_STATE and r.instrument == 3]
        self.errors.expect(states[-2:] == [InstrState.VOLATILITY, InstrState.CONTINUOUS],
                           f"instrument 3 states {states}")
        fills = [r for r in port_reports(env, 0) if r.rtype == Rtype.FILL_SELF]
        self.errors.expect(bool(fills) != self.features["stp"], f"{len(fills)} self-fills on the STP session")
