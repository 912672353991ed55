"""Top-level tests of messages sequenced back to back on the same book resources."""

import random

import pyuvm

from model.codes import NUM_ORDERS, Ev, Msg, OrdType, Rsn, Rtype, Side, Tif
from model.layouts import JournalRecord, OrderMsg, SessionCfg
from model.structures import dir_hash, level_key, map_hash, map_key
from tb_book import (ACCEPT, NO_HANDLE, BookTest, arg_bands, cancelled, md_messages, reject, replaced, scale)
from tb_top import wait_sent

BUY, SELL = Side.BUY, Side.SELL
PACER = 7
QUIET = 10 ** 9
LEAD_NS = 40


class Drain:
    """Waits until every message that ingress took is journaled and every mass cancel has its done report.

    A mass cancel that skips orders of other instruments leaves the outputs idle for tens of cycles between
    cancels, which the output check alone would take for the end of the run.
    """

    def __init__(self):
        self.cursor = 0
        self.inputs = 0
        self.done = 0
        self.taken_cursor = {}
        self.taken = 0
        self.masses = 0

    def scan(self, env):
        frames = env.jnl.frames
        for frame in frames[self.cursor:]:
            record = JournalRecord.from_beats(frame.beats)
            if record.is_input:
                self.inputs += not record.item.is_event
            elif record.report.rtype == Rtype.MASS_DONE:
                self.done += 1
        self.cursor = len(frames)
        for gateway in env.gateways:
            start = self.taken_cursor.get(gateway.port, 0)
            for taken in gateway.taken[start:]:
                kind = taken.msg.msg_type if len(taken.beats) == 4 else Msg.HEARTBEAT
                self.taken += kind != Msg.HEARTBEAT
                self.masses += kind == Msg.MASS_CANCEL
            self.taken_cursor[gateway.port] = len(gateway.taken)

    async def wait(self, env, limit=300000):
        for _ in range(limit // 32):
            self.scan(env)
            if self.inputs >= self.taken and self.done >= self.masses:
                await env.quiesce()
                return
            await env.cycles(32)
        raise AssertionError(f"{self.inputs} messages journaled of {self.taken} taken and {self.done} mass "
                             f"cancels done of {self.masses} after {limit} cycles")


class GatedTest(BookTest):
    """Book tests whose messages wait in the ingress buffers until a silent port lets the sequencer past them.

    The pacer port is live and sends nothing until a gate, so the release rule holds every message stamped above
    its watermark. When its heartbeat comes, everything buffered is released at the engine's own rate, so the
    messages of a burst reach the book engine back to back.
    """

    PORTS = (0, 1, 2, 3, PACER)
    SENDERS = (0, 1, 2, 3)
    FLUSH_AT_END = True

    async def body(self, env):
        self.bursts = []
        self.burst = None
        self.drain = Drain()
        await super().body(env)

    async def finish(self, env, segment=None):
        await self.drain.wait(env)
        return await super().finish(env, segment)

    def post(self, env, port, msg, timestamp=None):
        if self.burst is not None and timestamp is None:
            timestamp = self.burst_stamp + (0 if self.equal else len(self.burst))
            self.burst.append((port, msg))
        env.gateways[port].post(msg, timestamp=timestamp)
        return msg.clordid

    def open_burst(self, env, equal=False):
        """Messages posted from here are stamped one nanosecond apart in posting order, or all alike."""
        self.burst = []
        self.equal = equal
        self.burst_stamp = env.time.now + LEAD_NS

    async def gate(self, env, note=""):
        """Release everything the senders hold, then wait for the outputs to drain."""
        if self.burst is not None:
            self.bursts.append((note, self.burst))
            self.burst = None
        await wait_sent(env, self.SENDERS)
        env.gateways[PACER].post(OrderMsg(msg_type=Msg.HEARTBEAT))
        await wait_sent(env, (PACER,))
        await self.drain.wait(env)

    async def scenario(self, env):
        for port in self.SENDERS:
            env.gateways[port].gap = (0, 0)
        env.gateways[PACER].heartbeat_every = QUIET
        await self.cases(env)

        # Every session's remaining orders come out through the model comparison
        if self.FLUSH_AT_END:
            await self.flush(env)
        env.gateways[PACER].heartbeat_every = 40

    async def flush(self, env):
        for port in self.SENDERS:
            self.post(env, port, OrderMsg(msg_type=Msg.MASS_CANCEL, clordid=self.clordid(port)))
        await self.gate(env)

    async def cases(self, env):
        raise NotImplementedError

    def check(self, env):
        # The stimulus is only worth something if each burst was sequenced without a gap
        by_seq = {(g.port, g.msg.session_seq): g.item.gseq for g in self.groups if not g.item.is_event}
        for note, burst in self.bursts:
            gseqs = sorted(by_seq.get((port, msg.session_seq)) or 0 for port, msg in burst)
            self.errors.expect(0 not in gseqs and gseqs[-1] - gseqs[0] == len(gseqs) - 1,
                               f"burst {note}: sequence numbers {gseqs} are not consecutive")
        env.scoreboard.compare_books(self.model)

    # Journal look-ups for directed checks

    def handle_of(self, port, clordid, rtype=Rtype.ACCEPTED, msg_type=None):
        group = self.group(port, clordid, msg_type)
        found = group.of(rtype) if group else []
        return found[0].handle if found else None


def map_bucket(session, clordid):
    return map_hash(0, map_key(session, clordid))[0]


def same_map_bucket(session, bucket, count, start):
    """Client order IDs from start upwards whose key lands in the given table-0 bucket of the order-ID map."""
    found = []
    clordid = start
    while len(found) < count:
        if map_bucket(session, clordid) == bucket:
            found.append(clordid)
        clordid += 1
    return found


def same_dir_bucket(instrument, side, price, candidates):
    """The first (instrument, price) of candidates, on the same side, whose level key shares the directory's
    table-0 bucket with the given level."""
    bucket = dir_hash(0, level_key(instrument, side, price))[0]
    for other, other_price in candidates:
        if (other, other_price) != (instrument, price) and \
                dir_hash(0, level_key(other, side, other_price))[0] == bucket:
            return other, other_price
    return None


@pyuvm.test()
class HazardTest(GatedTest):
    """Pairs and runs of messages on one book resource, sequenced back to back from one port and from several,
    last with every handle in use so that the free FIFO hands back the handle just freed."""

    INSTRUMENTS = tuple(range(1, 13)) + tuple(range(20, 24)) + tuple(range(40, 48)) + (50,)
    FLUSH_AT_END = False
    FILL_INSTRUMENTS = tuple(range(40, 48))
    WRAP_INSTRUMENT = 50

    async def cases(self, env):
        await self.cancel_just_rested(env)
        await self.same_new_level(env)
        await self.level_emptied(env)
        await self.handles_in_order(env)
        await self.map_bucket_pairs(env)
        await self.mass_cancel_then_order(env)
        await self.replace_after_fill(env)
        await self.cross_new_level(env)
        await self.band_reference_moved(env)
        await self.handles_from_fifo(env)

    async def cancel_just_rested(self, env):
        """The cancel reads the map entry and the level tail that the rest just wrote."""
        instr = 1
        self.open_burst(env)
        ids = self.order(env, 0, BUY, 190, 5, instr)
        done = self.cancel(env, 0, ids, instr)
        await self.gate(env, "cancel of a new level")
        self.expect(0, ids, [ACCEPT], [])
        self.expect(0, done, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="only order of its level")

        self.order(env, 1, BUY, 191, 3, instr)
        await self.gate(env)
        self.open_burst(env)
        tail = self.order(env, 0, BUY, 191, 4, instr)
        done = self.cancel(env, 0, tail, instr)
        head = self.order(env, 0, BUY, 191, 2, instr)
        await self.gate(env, "cancel of the tail")
        self.expect(0, done, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="tail just rested")

        # Rested after a partial fill, and an iceberg
        self.order(env, 1, SELL, 210, 2, instr)
        await self.gate(env)
        self.open_burst(env)
        part = self.order(env, 0, BUY, 210, 6, instr)
        done = self.cancel(env, 0, part, instr)
        ice = self.order(env, 0, SELL, 220, 9, instr, display=2)
        gone = self.cancel(env, 0, ice, instr)
        again = self.cancel(env, 0, ice, instr)
        await self.gate(env, "cancel after a partial fill, iceberg")
        self.expect(0, part, [ACCEPT], [(210, 2)])
        self.expect(0, done, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="partly filled remainder")
        self.expect(0, gone, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="iceberg just rested")
        self.expect(0, again, [reject(Rsn.UNKNOWN_ORDER)], msg_type=Msg.CANCEL, note="iceberg just cancelled")
        self.cancel_checks = [(0, done, 4), (0, gone, 9)]

        # From two ports the cancel cannot name the other session's order
        self.open_burst(env)
        other = self.order(env, 2, BUY, 192, 1, instr)
        wrong = self.post(env, 3, OrderMsg(msg_type=Msg.CANCEL, instrument=instr, orig_or_display=other,
                                           clordid=self.clordid(3)))
        await self.gate(env, "cancel from another session")
        self.expect(3, wrong, [reject(Rsn.UNKNOWN_ORDER)], msg_type=Msg.CANCEL, note="other session's ID")
        self.cancel(env, 2, other, instr)
        self.cancel(env, 0, head, instr)
        await self.gate(env)

    async def same_new_level(self, env):
        """The second order looks up the level whose directory entry, leaf bit and pool id the first just made."""
        instr = 2
        self.open_burst(env)
        first = self.order(env, 0, BUY, 185, 1, instr)
        second = self.order(env, 1, BUY, 185, 2, instr)
        third = self.order(env, 1, BUY, 185, 3, instr)
        await self.gate(env, "one new level from two ports")
        self.open_burst(env)
        ids = self.order(env, 2, SELL, 185, 6, instr)
        await self.gate(env, "sweep of the level")
        self.expect(2, ids, [ACCEPT], [(185, 1), (185, 2), (185, 3)], note="time order of one new level")

        # Same port, equal stamps from two ports, and both sides at once
        self.open_burst(env)
        self.order(env, 0, BUY, 184, 2, instr)
        self.order(env, 0, BUY, 184, 3, instr)
        await self.gate(env, "one new level from one port")
        self.open_burst(env, equal=True)
        self.order(env, 2, SELL, 225, 2, instr)
        self.order(env, 3, SELL, 225, 3, instr)
        self.order(env, 1, BUY, 183, 1, instr)
        self.order(env, 0, SELL, 226, 1, instr)
        await self.gate(env, "equal stamps on one new level")

        # Two new levels in one leaf word, so the second write must keep the first bit
        self.open_burst(env)
        self.order(env, 0, BUY, 130, 1, instr)
        self.order(env, 1, BUY, 131, 1, instr)
        self.order(env, 2, BUY, 129, 1, instr)
        await self.gate(env, "new levels in one leaf word")
        self.open_burst(env)
        ids = self.market(env, 3, SELL, 12, instr)
        await self.gate(env, "market sweep of the bids")
        self.expect(3, ids, [ACCEPT, cancelled(Rsn.MARKET_REMAINDER)],
                    [(184, 2), (184, 3), (183, 1), (131, 1), (130, 1), (129, 1)], note="bids after new levels")

        # Two new levels whose keys share a directory bucket
        candidates = [(i, p) for i in range(20, 24) for p in range(512)]
        pair = same_dir_bucket(instr, SELL, 220, candidates)
        assert pair, "no level key shares the directory bucket of instrument 2 sell 220"
        self.open_burst(env)
        self.order(env, 0, SELL, 220, 1, instr)
        self.order(env, 1, SELL, pair[1], 1, pair[0])
        lookup = self.order(env, 2, BUY, 220, 1, instr)
        crossed = self.order(env, 3, BUY, pair[1], 1, pair[0])
        await self.gate(env, "two levels in one directory bucket")
        self.expect(2, lookup, [ACCEPT], [(220, 1)], note="first of a directory bucket")
        self.expect(3, crossed, [ACCEPT], [(pair[1], 1)], note="second of a directory bucket")

    async def level_emptied(self, env):
        """The next message meets the level that the fill just removed, so the directory entry, the leaf bit and the
        best price must all be up to date."""
        instr = 3
        self.order(env, 1, SELL, 215, 3, instr)
        self.order(env, 1, SELL, 217, 2, instr)
        await self.gate(env)
        self.open_burst(env)
        ids = self.order(env, 0, BUY, 215, 3, instr)
        rest = self.order(env, 2, SELL, 215, 4, instr)
        await self.gate(env, "rest on the level just emptied")
        self.expect(0, ids, [ACCEPT], [(215, 3)])
        self.expect(2, rest, [ACCEPT], [], note="rests on the emptied level")
        self.open_burst(env)
        ids = self.order(env, 0, BUY, 215, 1, instr)
        await self.gate(env, "fill from the recreated level")
        self.expect(0, ids, [ACCEPT], [(215, 1)], note="recreated level")

        # The aggressor's own side rests where the other side's level was
        self.open_burst(env)
        ids = self.order(env, 0, BUY, 215, 3, instr)
        bid = self.order(env, 0, BUY, 215, 2, instr)
        ask = self.order(env, 3, SELL, 215, 2, instr)
        await self.gate(env, "other side on the emptied price")
        self.expect(0, ids, [ACCEPT], [(215, 3)])
        self.expect(0, bid, [ACCEPT], [], note="bid where the ask level was")
        self.expect(3, ask, [ACCEPT], [(215, 2)], note="ask meets the new bid")

        # The best level goes and the next order crosses the one behind it
        self.order(env, 1, SELL, 216, 1, instr)
        await self.gate(env)
        self.open_burst(env)
        self.order(env, 0, BUY, 216, 1, instr)
        ids = self.order(env, 2, BUY, 217, 2, instr)
        await self.gate(env, "next best after an emptied level")
        self.expect(2, ids, [ACCEPT], [(217, 2)], note="next best level")

        # A cancel empties a level and the same port rests there at once
        alone = self.order(env, 1, BUY, 150, 5, instr)
        await self.gate(env)
        self.open_burst(env)
        self.cancel(env, 1, alone, instr)
        back = self.order(env, 1, BUY, 150, 2, instr)
        hit = self.order(env, 2, SELL, 150, 1, instr)
        await self.gate(env, "rest on the level a cancel emptied")
        self.expect(2, hit, [ACCEPT], [(150, 1)], note="order on the level a cancel emptied")
        self.cancel(env, 1, back, instr)
        await self.gate(env)

        # A sweep empties two levels, and the next orders rest on both prices
        self.order(env, 1, SELL, 221, 1, instr)
        self.order(env, 1, SELL, 222, 1, instr, display=1)
        await self.gate(env)
        self.open_burst(env)
        self.order(env, 0, BUY, 222, 2, instr)
        first = self.order(env, 2, SELL, 222, 1, instr)
        second = self.order(env, 3, SELL, 221, 1, instr)
        take = self.order(env, 0, BUY, 222, 2, instr)
        await self.gate(env, "two emptied levels refilled")
        self.expect(0, take, [ACCEPT], [(221, 1), (222, 1)], note="both refilled levels in price order")
        self.expect(2, first, [ACCEPT], [])
        self.expect(3, second, [ACCEPT], [])

    async def handles_in_order(self, env):
        """The accept report gives the allocator's next handle, which the message just before has moved."""
        instr = 4
        self.open_burst(env)
        plain = self.order(env, 0, SELL, 230, 1, instr)
        ice = self.order(env, 1, SELL, 231, 6, instr, display=2)
        after = self.order(env, 2, SELL, 232, 1, instr)
        ioc = self.ioc(env, 3, BUY, 100, 1, instr)
        last = self.order(env, 3, SELL, 233, 1, instr)
        await self.gate(env, "handles taken back to back")
        self.handle_runs = [([(0, plain), (1, ice), (2, after), (3, last)], [0, 1, 3, 4],
                             "plain, iceberg, plain, IOC, plain")]
        self.expect(3, ioc, [ACCEPT, cancelled(Rsn.IOC_REMAINDER)], [])
        self.no_handle = [(3, ioc)]

        # A fill that ends a resting order does not give its handle back before the store wraps
        self.open_burst(env)
        fill = self.order(env, 0, BUY, 230, 1, instr)
        rest = self.order(env, 1, BUY, 229, 1, instr)
        await self.gate(env, "handle after a fill")
        self.handle_runs.append(([(0, plain), (0, fill), (1, rest)], [0, 5, 5], "a freed handle waits for the wrap"))

    async def map_bucket_pairs(self, env):
        """Keys of one order-ID map bucket: each insert looks for the first empty way that the one before may have
        just taken, and a duplicate ID meets the entry written a message earlier."""
        instr = 5
        base = 0x5000
        bucket = map_bucket(0, base)
        ids = same_map_bucket(0, bucket, 5, base)
        shared = same_map_bucket(1, bucket, 2, base)
        self.open_burst(env)
        for index, clordid in enumerate(ids):
            self.order(env, 0, BUY, 170 + index, 1, instr, clordid=clordid)
        for index, clordid in enumerate(shared):
            self.order(env, 1, BUY, 175 + index, 1, instr, clordid=clordid)
        duplicate = self.order(env, 0, BUY, 190, 1, instr, clordid=ids[-1])
        await self.gate(env, "five keys of one map bucket and two of another session")
        # The last key is checked by its duplicate, which is the later message of that ID
        for clordid in ids[:-1] + shared:
            self.expect(0 if clordid in ids else 1, clordid, [ACCEPT], [], msg_type=Msg.NEW_ORDER,
                        note=f"key {clordid:#x} in bucket {bucket}")
        self.expect(0, duplicate, [reject(Rsn.DUPLICATE_ID)], msg_type=Msg.NEW_ORDER, note="duplicate of a new key")

        # Cancels in the same bucket, each straight behind the insert or removal of a neighbour
        extra = same_map_bucket(0, bucket, 1, ids[-1] + 1)[0]
        self.open_burst(env)
        cancels = [self.cancel(env, 0, ids[1], instr)]
        self.order(env, 0, BUY, 160, 1, instr, clordid=extra)
        cancels.append(self.cancel(env, 0, extra, instr))
        cancels.append(self.cancel(env, 0, ids[0], instr))
        self.order(env, 0, BUY, 161, 1, instr, clordid=ids[1])
        cancels.append(self.cancel(env, 0, ids[1], instr))
        cancels.append(self.post(env, 1, OrderMsg(msg_type=Msg.CANCEL, instrument=instr, orig_or_display=shared[0],
                                                  clordid=self.clordid(1))))
        await self.gate(env, "cancels and inserts in one map bucket")
        for port, clordid in [(0, c) for c in cancels[:-1]] + [(1, cancels[-1])]:
            self.expect(port, clordid, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="same bucket")

        # A replace moves an entry to a new ID of the same bucket, and the old ID is free at once
        moved = same_map_bucket(0, bucket, 1, extra + 1)[0]
        self.open_burst(env)
        done = self.replace(env, 0, ids[2], BUY, 172, 1, instr, clordid=moved)
        reuse = self.order(env, 0, BUY, 165, 1, instr, clordid=ids[2])
        gone = self.cancel(env, 0, moved, instr)
        await self.gate(env, "replace to a key of the same bucket")
        self.expect(0, done, [replaced()], msg_type=Msg.REPLACE, note="new ID in the same bucket")
        self.expect(0, reuse, [ACCEPT], [], msg_type=Msg.NEW_ORDER, note="old ID free after the replace")
        self.expect(0, gone, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="cancel by the new ID")

    async def mass_cancel_then_order(self, env):
        """The order right behind a mass cancel of its own session sets its ownership bit in the word just cleared."""
        instr, other = 6, 7
        self.order(env, 2, BUY, 190, 1, instr)
        self.order(env, 2, SELL, 210, 2, instr)
        kept = self.order(env, 2, BUY, 191, 3, other)
        self.order(env, 3, BUY, 188, 1, instr)
        await self.gate(env)
        self.open_burst(env)
        first = self.post(env, 2, OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=instr, mc_instr_filter=1,
                                           clordid=self.clordid(2)))
        fresh = self.order(env, 2, BUY, 189, 4, instr)
        hit = self.order(env, 3, SELL, 190, 1, instr)
        await self.gate(env, "mass cancel, then an order of the session")
        self.expect(2, fresh, [ACCEPT], [], note="rests behind the mass cancel")
        self.expect(3, hit, [ACCEPT], [], note="the cancelled bid is gone")
        self.mass_counts = [(2, first, 2)]

        # Filtered by side, then the session's own orders on both sides, a cancel and a reused ID
        self.open_burst(env)
        second = self.post(env, 2, OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=instr, side=BUY, mc_instr_filter=1,
                                            mc_side_filter=1, clordid=self.clordid(2)))
        late = self.order(env, 2, BUY, 187, 2, instr)
        unknown = self.cancel(env, 2, fresh, instr)
        reused = self.order(env, 2, BUY, 186, 2, instr, clordid=fresh)
        await self.gate(env, "filtered mass cancel, then orders of the session")
        self.mass_counts.append((2, second, 1))
        self.expect(2, unknown, [reject(Rsn.UNKNOWN_ORDER)], msg_type=Msg.CANCEL, note="order just mass cancelled")
        self.expect(2, reused, [ACCEPT], [], msg_type=Msg.NEW_ORDER, note="ID of an order just mass cancelled")
        self.expect(2, late, [ACCEPT], [])

        # Two mass cancels of one session back to back, with an order between them
        self.open_burst(env)
        third = self.post(env, 2, OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=other, mc_instr_filter=1,
                                           clordid=self.clordid(2)))
        between = self.order(env, 2, SELL, 230, 1, other)
        fourth = self.post(env, 2, OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=other, mc_instr_filter=1,
                                            clordid=self.clordid(2)))
        await self.gate(env, "two mass cancels around an order")
        self.mass_counts += [(2, third, 1), (2, fourth, 1)]
        self.expect(2, between, [ACCEPT], [])
        self.mass_kept = kept

    async def replace_after_fill(self, env):
        """The replace looks up an order that the fill just before ended or cut, so it must see the map entry
        removed and the open quantity written."""
        instr, equal_instr, cross_instr = 8, 11, 12
        whole = self.order(env, 1, SELL, 205, 5, instr)
        part = self.order(env, 1, SELL, 206, 5, instr)
        equal = self.order(env, 1, SELL, 207, 6, equal_instr)
        moving = self.order(env, 1, SELL, 209, 4, cross_instr)
        await self.gate(env)
        self.order(env, 3, SELL, 206, 4, instr)
        self.order(env, 3, SELL, 207, 4, equal_instr)
        self.order(env, 3, BUY, 200, 3, cross_instr)
        await self.gate(env)

        self.open_burst(env)
        fill = self.order(env, 0, BUY, 205, 5, instr)
        late = self.replace(env, 1, whole, SELL, 205, 3, instr)
        cancel = self.cancel(env, 1, whole, instr)
        await self.gate(env, "replace and cancel after a full fill")
        self.expect(0, fill, [ACCEPT], [(205, 5)])
        self.expect(1, late, [reject(Rsn.UNKNOWN_ORDER)], msg_type=Msg.REPLACE, note="replace of a filled order")
        self.expect(1, cancel, [reject(Rsn.UNKNOWN_ORDER)], msg_type=Msg.CANCEL, note="cancel of a filled order")

        # After a partial fill, a decrease below the new open quantity keeps the place
        self.open_burst(env)
        self.order(env, 0, BUY, 206, 2, instr)
        keep = self.replace(env, 1, part, SELL, 206, 2, instr)
        take = self.order(env, 2, BUY, 206, 3, instr)
        await self.gate(env, "decrease after a partial fill")
        self.expect(1, keep, [replaced()], [], msg_type=Msg.REPLACE, note="keeps its place")
        self.expect(2, take, [ACCEPT], [(206, 2), (206, 1)], note="decreased order first")

        # A quantity equal to the open quantity after the fill loses it
        self.open_burst(env)
        self.order(env, 0, BUY, 207, 2, equal_instr)
        lose = self.replace(env, 1, equal, SELL, 207, 4, equal_instr)
        take = self.order(env, 2, BUY, 207, 5, equal_instr)
        await self.gate(env, "equal quantity after a partial fill")
        self.expect(1, lose, [replaced()], [], msg_type=Msg.REPLACE, note="loses its place")
        self.expect(2, take, [ACCEPT], [(207, 4), (207, 1)], note="replaced order behind")

        # A replace to a crossing price, then an order against what it left
        self.open_burst(env)
        cross = self.replace(env, 1, moving, SELL, 200, 4, cross_instr)
        rest = self.order(env, 0, BUY, 200, 2, cross_instr)
        await self.gate(env, "replace crossing, then an order")
        self.expect(1, cross, [replaced()], [(200, 3)], msg_type=Msg.REPLACE, note="replace crosses")
        self.expect(0, rest, [ACCEPT], [(200, 1)], note="against the replaced remainder")

    async def cross_new_level(self, env):
        """The aggressor starts from a best price and a level that the message just before created."""
        instr = 9
        self.open_burst(env)
        self.order(env, 1, SELL, 210, 3, instr)
        ids = self.order(env, 0, BUY, 210, 2, instr)
        await self.gate(env, "cross a new level")
        self.expect(0, ids, [ACCEPT], [(210, 2)])

        # A new best in front of a level, then a market order through both
        self.order(env, 1, SELL, 212, 4, instr)
        await self.gate(env)
        self.open_burst(env)
        self.order(env, 1, SELL, 211, 2, instr)
        ids = self.market(env, 0, BUY, 4, instr)
        await self.gate(env, "new best then a market order")
        self.expect(0, ids, [ACCEPT], [(210, 1), (211, 2), (212, 1)])

        # An iceberg, a post-only, an FOK and the same session's own order
        self.open_burst(env)
        self.order(env, 1, SELL, 209, 6, instr, display=2)
        ice = self.order(env, 0, BUY, 209, 5, instr)
        self.order(env, 2, SELL, 208, 1, instr)
        post = self.post_only(env, 3, BUY, 208, 1, instr)
        self.order(env, 2, SELL, 207, 4, instr)
        fok = self.fok(env, 3, BUY, 207, 4, instr)
        self.order(env, 2, BUY, 195, 2, instr)
        own = self.order(env, 2, SELL, 195, 3, instr)
        await self.gate(env, "iceberg, post-only, FOK and self-fill on new levels")
        self.expect(0, ice, [ACCEPT], [(209, 2), (209, 2), (209, 1)], note="iceberg just rested")
        self.expect(3, post, [reject(Rsn.POST_ONLY_CROSS)], note="post-only against a new level")
        self.expect(3, fok, [ACCEPT], [(207, 4)], note="FOK over a new level")
        self.expect(2, own, [ACCEPT], [(195, 2)], note="self-fill against a new level")

        # Equal stamps: whichever of the two goes first rests, and the other fills against it
        self.open_burst(env, equal=True)
        self.order(env, 0, BUY, 180, 3, instr)
        self.order(env, 1, SELL, 180, 3, instr)
        await self.gate(env, "equal stamps crossing")
        self.cross_checks = [(instr, 180, 3)]

        # A fill that only uncovers a level still there, and an IOC against a level about to go
        self.open_burst(env)
        self.order(env, 1, BUY, 179, 2, instr)
        self.order(env, 2, BUY, 179, 3, instr)
        ids = self.ioc(env, 3, SELL, 179, 4, instr)
        more = self.ioc(env, 0, SELL, 179, 4, instr)
        await self.gate(env, "IOCs against a new level")
        self.expect(3, ids, [ACCEPT], [(179, 2), (179, 2)])
        self.expect(0, more, [ACCEPT, cancelled(Rsn.IOC_REMAINDER)], [(179, 1)])

    async def band_reference_moved(self, env):
        """The band reference of each message is the last trade price that the fill just before set, and the
        interruption that a breach starts takes the very next order as a call phase, or refuses it without the
        auction."""
        instr = 10
        await self.command(env, Ev.CMD_SET_BANDS, instr, arg_bands(dynamic=3))
        for price in (202, 205, 215, 216):
            last = self.order(env, 1, SELL, price, 1, instr)
        await self.gate(env)
        self.open_burst(env)
        first = self.order(env, 0, BUY, 202, 1, instr)
        second = self.order(env, 2, BUY, 205, 1, instr)
        breach = self.order(env, 3, BUY, 216, 2, instr)
        refused = self.order(env, 0, BUY, 190, 1, instr)
        taken = self.cancel(env, 1, last, instr)
        await self.gate(env, "band reference after each fill")
        self.expect(0, first, [ACCEPT], [(202, 1)])
        self.expect(2, second, [ACCEPT], [(205, 1)], note="within the band of the fill just before")
        # With the auction the remainder rests in the interruption, which takes orders as a call phase
        if env.scoreboard.features["auction"]:
            self.expect(3, breach, [ACCEPT, (Rtype.JNL_STATE, 0)], [], note="breach against the moved reference")
            self.expect(0, refused, [ACCEPT], [], note="order right behind the breach")
        else:
            self.expect(3, breach, [ACCEPT, cancelled(Rsn.BAND_BREACH), (Rtype.JNL_STATE, 0)], [],
                        note="breach against the moved reference")
            self.expect(0, refused, [reject(Rsn.INSTR_STATE)], note="order right behind the breach")
        self.expect(1, taken, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="cancel in the interruption")

    async def handles_from_fifo(self, env):
        """Once every handle has been handed out, a resting order takes the handle that the message just before
        freed, because the free FIFO holds only that one."""
        instr = self.WRAP_INSTRUMENT

        # Empty the book, then fill the store with icebergs and one plain order a port
        await self.flush(env)
        env.gateways[PACER].heartbeat_every = 8
        plain = [self.order(env, port, SELL, 400 + port, 1, instr) for port in self.SENDERS]
        icebergs = (NUM_ORDERS - len(plain)) // 2
        for index in range(icebergs):
            port = self.SENDERS[index % len(self.SENDERS)]
            instrument = self.FILL_INSTRUMENTS[index % len(self.FILL_INSTRUMENTS)]
            clordid = self.order(env, port, SELL, 300 + (index // 64) % 32, 3, instrument, display=1)
            if index == 0:
                first_iceberg = (port, clordid, instrument)
        await wait_sent(env, self.SENDERS, limit=390000)
        await env.cycles(400)
        env.gateways[PACER].heartbeat_every = QUIET
        await self.gate(env)
        ids = self.order(env, 0, SELL, 450, 1, instr)
        await self.gate(env)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.STORE_FULL)], [], note="store full")
        self.no_handle.append((0, ids))

        # A cancel, then an order of the same port
        self.open_burst(env)
        freed = self.cancel(env, 0, plain[0], instr)
        taker = self.order(env, 0, SELL, 451, 2, instr)
        await self.gate(env, "cancel, then the freed handle")
        self.fifo_pairs = [((0, freed, Rtype.CANCELLED, Msg.CANCEL), (0, taker), "after a cancel")]

        # A fill that ends an order, then an order of another port
        self.open_burst(env)
        filler = self.ioc(env, 2, BUY, 401, 1, instr)
        taker = self.order(env, 3, SELL, 452, 1, instr)
        await self.gate(env, "fill, then the freed handle")
        self.expect(2, filler, [ACCEPT], [(401, 1)])
        self.fifo_pairs.append(((2, filler, Rtype.JNL_TRADE, Msg.NEW_ORDER), (3, taker), "after a fill"))

        # One handle back is not enough for an iceberg, but the plain order behind it takes it
        self.open_burst(env)
        freed = self.cancel(env, 2, plain[2], instr)
        ice = self.order(env, 1, SELL, 453, 4, instr, display=2)
        small = self.order(env, 1, SELL, 454, 1, instr)
        await self.gate(env, "iceberg after one freed handle")
        self.expect(1, ice, [ACCEPT, cancelled(Rsn.STORE_FULL)], [], note="iceberg with one freed handle")
        self.expect(1, small, [ACCEPT], [], note="plain order on the freed handle")
        self.no_handle.append((1, ice))
        self.fifo_pairs.append(((2, freed, Rtype.CANCELLED, Msg.CANCEL), (1, small), "past a refused iceberg"))

        # An iceberg frees two handles, main first, and the next iceberg takes them in that order
        port, clordid, instrument = first_iceberg
        self.open_burst(env)
        gone = self.cancel(env, port, clordid, instrument)
        again = self.order(env, port, SELL, 455, 6, instr, display=3)
        full = self.order(env, 2, SELL, 456, 1, instr)
        await self.gate(env, "iceberg on an iceberg's two handles")
        self.expect(port, again, [ACCEPT], [], note="iceberg on two freed handles")
        self.expect(2, full, [ACCEPT, cancelled(Rsn.STORE_FULL)], [], note="store full again")
        self.fifo_pairs.append(((port, gone, Rtype.CANCELLED, Msg.CANCEL), (port, again), "iceberg after an iceberg"))
        self.no_handle.append((2, full))

        # A mass cancel frees many handles in ascending order, and orders behind it take them in that order
        port = self.SENDERS[3]
        self.open_burst(env)
        mass = self.post(env, port, OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=self.FILL_INSTRUMENTS[3],
                                             mc_instr_filter=1, clordid=self.clordid(port)))
        takers = [self.order(env, port, SELL, 460 + n, 1, instr) for n in range(3)]
        takers.append(self.order(env, 0, SELL, 463, 5, instr, display=2))
        await self.gate(env, "orders behind a mass cancel on a full store")
        self.mass_takers = (port, mass, takers)

    def check(self, env):
        super().check(env)
        groups = self.groups

        def first(port, clordid, rtype, msg_type=None):
            group = self.group(port, clordid, msg_type)
            found = group.of(rtype) if group else []
            return found[0] if found else None

        for port, clordid, quantity in self.cancel_checks:
            record = first(port, clordid, Rtype.CANCELLED, Msg.CANCEL)
            self.errors.expect(record is not None and record.quantity == quantity,
                               f"cancel {clordid} on port {port}: {record}, expected quantity {quantity}")
        for orders, steps, note in self.handle_runs:
            handles = [self.handle_of(port, clordid) for port, clordid in orders]
            ok = None not in handles and all(h - handles[0] == s for h, s in zip(handles, steps))
            self.errors.expect(ok, f"handles {handles} ({note}), expected steps {steps} from the first")
        for port, clordid in self.no_handle:
            self.errors.expect(self.handle_of(port, clordid) == NO_HANDLE,
                               f"port {port} id {clordid}: accept handle {self.handle_of(port, clordid)}, "
                               f"expected none")
        for port, clordid, count in self.mass_counts:
            record = first(port, clordid, Rtype.MASS_DONE, Msg.MASS_CANCEL)
            self.errors.expect(record is not None and record.quantity == count,
                               f"mass cancel {clordid}: {record and record.quantity} cancelled, expected {count}")
        for instr, price, quantity in self.cross_checks:
            trades = [r for g in groups for r in g.records
                      if r.rtype == Rtype.JNL_TRADE and r.instrument == instr and r.price == price]
            self.errors.expect([r.quantity for r in trades] == [quantity],
                               f"instrument {instr} at {price}: trades {[r.quantity for r in trades]}")

        # Handles from the FIFO: the taker gets exactly what the message before freed
        for (port, clordid, rtype, msg_type), (taker_port, taker), note in self.fifo_pairs:
            group = self.group(port, clordid, msg_type)
            records = group.of(rtype) if group else []
            freed = records[0].handle if records else None
            got = self.handle_of(taker_port, taker)
            self.errors.expect(freed is not None and got == freed,
                               f"handle {got} taken {note}, expected the freed handle {freed}")
        port, mass, takers = self.mass_takers
        group = self.group(port, mass, Msg.MASS_CANCEL)
        freed = sorted(r.handle for r in group.of(Rtype.CANCELLED)) if group else []
        # The plain takers get main, extension and main handles, and the iceberg the next extension and main,
        # which the ports never show
        got = [self.handle_of(port, clordid) for clordid in takers[:3]] + [self.handle_of(0, takers[3])]
        want = freed[:2]
        self.errors.expect(len(freed) >= 3 and [got[0], got[2]] == want and got[3] not in freed + got[:3],
                           f"handles {got} behind a mass cancel, expected main handles {want} at places 0 and 2, "
                           f"and an extension handle for the iceberg")
        levels = [m for m in md_messages(env) if m.instrument == self.WRAP_INSTRUMENT]
        self.errors.expect(levels, "no market data on the wrap instrument")


class OneSidedTraffic:
    """Random messages of one session on one instrument: most orders rest on one side near the touch, and the
    rest cross into them."""

    WEIGHTS = {"rest": 40, "iceberg": 8, "post_only": 5, "far": 4, "cross": 9, "market": 4, "sweep": 1, "ioc": 6,
               "fok": 4, "cancel": 11, "replace": 8, "mass": 1, "bad": 2}

    def __init__(self, rng, instrument, side, mid, max_qty=10):
        self.rng = rng
        self.instrument = instrument
        self.side = side
        self.mid = mid
        self.max_qty = max_qty
        self.live = []
        self.next_id = 0

    def clordid(self):
        self.next_id += 1
        return self.next_id

    def resting_price(self, depth=4):
        """A price on the resting side, at most depth ticks behind the mid."""
        offset = self.rng.randint(0, depth)
        return self.mid - offset if self.side == BUY else self.mid + offset

    def crossing_price(self):
        """An other-side limit between a little past the mid and a few ticks into the resting side."""
        offset = self.rng.randint(-1, 6)
        return self.mid - offset if self.side == BUY else self.mid + offset

    def next(self):
        rng = self.rng
        kinds = [k for k in self.WEIGHTS if k not in ("cancel", "replace") or self.live]
        kind = rng.choices(kinds, [self.WEIGHTS[k] for k in kinds])[0]
        other = SELL if self.side == BUY else BUY
        msg = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=self.instrument, side=self.side,
                       price=self.resting_price(), quantity=rng.randint(1, self.max_qty), clordid=self.clordid())
        if kind == "iceberg":
            msg.quantity = rng.randint(2, 6 * self.max_qty)
            msg.orig_or_display = rng.randint(1, max(1, msg.quantity // rng.choice((2, 3, 5))))
        elif kind == "post_only":
            msg.post_only = 1
            msg.price = self.resting_price(2)
        elif kind == "far":
            msg.side = other
            msg.price = self.mid + 8 if self.side == BUY else self.mid - 8
        elif kind in ("cross", "ioc", "fok"):
            msg.side = other
            msg.price = self.crossing_price()
            msg.quantity = rng.randint(1, 4 * self.max_qty)
            msg.tif = {"cross": Tif.DAY, "ioc": Tif.IOC, "fok": Tif.FOK}[kind]
        elif kind in ("market", "sweep"):
            msg.side = other
            msg.ord_type = OrdType.MARKET
            msg.tif = rng.choice((Tif.DAY, Tif.IOC, Tif.FOK))
            msg.price = 0
            msg.quantity = rng.randint(1, 3 * self.max_qty) if kind == "market" else 100 * self.max_qty
        elif kind == "cancel":
            orig, side = rng.choice(self.live[-12:])
            return OrderMsg(msg_type=Msg.CANCEL, instrument=self.instrument, side=side, clordid=self.clordid(),
                            orig_or_display=orig)
        elif kind == "replace":
            entry = rng.choice(self.live[-12:])
            orig, side = entry
            new_id = orig if rng.random() < 0.3 else self.clordid()
            if new_id != orig:
                self.live.remove(entry)
                self.live.append((new_id, side))
            price = self.resting_price() if side == self.side else msg.price
            return OrderMsg(msg_type=Msg.REPLACE, instrument=self.instrument, side=side, clordid=new_id,
                            orig_or_display=orig, price=price if rng.random() < 0.6 else self.mid,
                            quantity=rng.randint(1, self.max_qty))
        elif kind == "mass":
            return OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=self.instrument, side=self.side,
                            mc_instr_filter=1, mc_side_filter=rng.choice((0, 1)), clordid=self.clordid())
        elif kind == "bad":
            if self.live and rng.random() < 0.5:
                msg.clordid = self.live[-1][0]
            else:
                msg.quantity = 0
            return msg
        if msg.tif == Tif.DAY and msg.ord_type == OrdType.LIMIT:
            self.live.append((msg.clordid, msg.side))
            del self.live[:-48]
        return msg


@pyuvm.test()
class OneInstrumentRandomTest(BookTest):
    """Six ports at full rate on one instrument and mostly one side, with every order type, crossing orders
    and STP groups, in two runs: bids on one instrument, then asks on another. The single level and its
    neighbours are where the lookups of one message meet the writes of the one before."""

    PORTS = tuple(range(6))
    CONFIGS = {1: SessionCfg(stp_group=3, stp_action=0), 2: SessionCfg(stp_group=3, stp_action=1),
               4: SessionCfg(stp_group=6, stp_action=2), 5: SessionCfg(stp_group=6, stp_action=3)}
    INSTRUMENTS = (3, 4)
    ICEBERG_SHIFT = 5
    # Each run's prices straddle a 64-tick block, so the best level moves between two leaf words
    RUNS = ((3, BUY, 193), (4, SELL, 318))

    async def finish(self, env, segment=None):
        await Drain().wait(env)
        return await super().finish(env, segment)

    async def scenario(self, env):
        rng = random.Random(self.rng.random())
        messages = scale("AME_ONE_INSTRUMENT_MESSAGES", 600)
        for instrument, side, mid in self.RUNS:
            for port in self.PORTS:
                traffic = OneSidedTraffic(random.Random(rng.random()), instrument, side, mid)
                gateway = env.gateways[port]
                gateway.gap = (0, 0)
                gateway.heartbeat_every = 8
                for _ in range(messages):
                    gateway.post(traffic.next())
            await wait_sent(env, self.PORTS, limit=390000)
            await self.settle(env, cycles=400)

        # What is left comes out through the model comparison
        for port in self.PORTS:
            self.post(env, port, OrderMsg(msg_type=Msg.MASS_CANCEL, clordid=100000 + port))
        await self.settle(env, cycles=400)

    def check(self, env):
        counts = {}
        for group in self.groups:
            for record in group.records:
                key = Rtype(record.rtype).name
                if record.rtype in (Rtype.CANCELLED, Rtype.REJECTED):
                    key += "." + Rsn(record.reason).name
                counts[key] = counts.get(key, 0) + 1
        env.log.info("one-instrument run: %d items, outcomes %s", len(self.groups), sorted(counts.items()))
        wanted = ["JNL_TRADE", "REPLACED", "CANCELLED.USER_CANCEL", "CANCELLED.IOC_REMAINDER",
                  "CANCELLED.MARKET_REMAINDER", "CANCELLED.FOK_KILL", "REJECTED.POST_ONLY_CROSS", "CANCELLED.STP",
                  "REJECTED.UNKNOWN_ORDER", "REJECTED.DUPLICATE_ID", "MASS_DONE"]
        missing = [name for name in wanted if not counts.get(name)]
        self.errors.expect(not missing, f"the run never gave {missing}")
        env.scoreboard.compare_books(self.model)
