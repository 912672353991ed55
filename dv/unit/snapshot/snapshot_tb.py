"""ame_match_snapshot against a Python level stream serving levels from a Python book."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import ame_tb
from model.codes import MASK32, InstrState, Oc
from unit.report.report_model import OUTCOME_FIELDS, SNAP_BEGIN, SNAP_END, SNAP_LEVEL, Outcome

NUM_WALKS = 2
WINDOW_TICKS = 512
STREAM_GAP = 4  # cycles from a start or a pop to the next entry at the slowest allowed rate

# Layouts, most significant field first, as declared in ame_pkg
WALK_REQ_FIELDS = (("instrument", 6), ("side", 1), ("reverse", 1), ("from_valid", 1),
                   ("from_slot", 9), ("base", 32))
LEVEL_REC_FIELDS = (("instrument", 6), ("side", 1), ("slot", 9), ("total_qty", 32),
                    ("display_qty", 32), ("tail", 14), ("head", 14))
WALK_LEVEL_FIELDS = (("last", 1), ("slot", 9), ("price", 32), ("level", 12), ("rec", 108))


def pack(layout, values):
    word = 0
    for name, width in layout:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(layout, word):
    values = {}
    for name, width in reversed(layout):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def bound(depth):
    """The specification's snapshot time while the market data port is ready."""
    return 8 * depth + 24


class Book:
    """Displayed levels of one instrument, each side kept best first."""

    def __init__(self, rng, instrument, bids, asks):
        self.instrument = instrument
        self.base = rng.randrange(-(1 << 20), 1 << 20) * 64
        prices = rng.sample(range(WINDOW_TICKS), bids + asks)
        prices.sort()
        low, high = prices[:asks], prices[asks:]
        # Bids sit below asks, as in continuous trading, unless a call phase left a cross
        if rng.random() < 0.2:
            rng.shuffle(prices)
            low, high = prices[:asks], prices[asks:]
        self.sides = []
        for side, offsets in ((0, high), (1, low)):
            levels = []
            for offset in offsets:
                display = rng.choice([1, rng.randrange(1, 1 << 16), rng.randrange(1, 1 << 32)])
                hidden = rng.choice([0, 0, rng.randrange(1 << 16)])
                levels.append(dict(price=self.base + offset, display=display,
                                   total=min(display + hidden, MASK32),
                                   level=rng.randrange(4096)))
            levels.sort(key=lambda lv: -lv["price"] if side == 0 else lv["price"])
            self.sides.append(levels)

    def entry(self, side, index):
        levels = self.sides[side]
        if index >= len(levels):
            return pack(WALK_LEVEL_FIELDS, dict(last=1))
        lv = levels[index]
        slot = lv["price"] & (WINDOW_TICKS - 1)
        rec = pack(LEVEL_REC_FIELDS, dict(instrument=self.instrument, side=side, slot=slot,
                                          total_qty=lv["total"], display_qty=lv["display"],
                                          tail=7, head=9))
        return pack(WALK_LEVEL_FIELDS, dict(slot=slot, price=lv["price"] & MASK32,
                                            level=lv["level"], rec=rec))

    def expected(self, depth, last_price, state):
        """The outcomes of a snapshot, written from the specification."""
        out = [Outcome(kind=Oc.SNAPSHOT, snap_part=SNAP_BEGIN, instrument=self.instrument,
                       price=last_price & MASK32, quantity=state)]
        for side in (0, 1):
            for lv in self.sides[side][:depth]:
                out.append(Outcome(kind=Oc.SNAPSHOT, snap_part=SNAP_LEVEL,
                                   instrument=self.instrument, side=side,
                                   price=lv["price"] & MASK32, quantity=lv["display"]))
        out.append(Outcome(kind=Oc.SNAPSHOT, snap_part=SNAP_END, instrument=self.instrument,
                           quantity=len(out) - 1, last=1))
        return out


class Walk:
    """One walk of the level stream: entries best first, a last entry, a start and a stop."""

    def __init__(self, index):
        self.index = index
        self.book = None
        self.active = False
        self.valid = False
        self.position = 0
        self.wait = 0
        self.pops = 0
        self.stopped = False
        self.ended = False

    def start(self, book, req):
        side = self.index
        want = dict(instrument=book.instrument, side=side, reverse=0, from_valid=0,
                    from_slot=0, base=book.base & MASK32)
        assert req == want, f"walk {side} request {req} expected {want}"
        self.book = book
        self.active = True
        self.valid = False
        self.position = 0
        self.wait = STREAM_GAP
        self.stopped = False
        self.ended = False

    def pop(self):
        assert self.active and self.valid, f"walk {self.index} popped without an entry"
        if self.position >= len(self.book.sides[self.index]):
            self.active = False
            self.ended = True
        self.position += 1
        self.pops += 1
        self.valid = False
        self.wait = STREAM_GAP

    def stop(self):
        assert self.active, f"walk {self.index} stopped while idle"
        self.active = False
        self.valid = False
        self.stopped = True

    def tick(self, rng, stall):
        """Advance one cycle, offering an entry once the gap and any random stall are over."""
        if not self.active or self.valid:
            return
        self.wait -= 1
        if stall:
            ready = self.wait <= 0 and rng.random() < 0.6
        else:
            ready = self.wait <= 0
        if ready:
            self.valid = True

    def entry(self):
        return self.book.entry(self.index, self.position) if self.valid else 0


class Harness:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.walks = [Walk(w) for w in range(NUM_WALKS)]
        self.cycle = 0
        self.max_excess = None

    async def reset(self):
        dut = self.dut
        dut.start_i.value = 0
        dut.instrument_i.value = 0
        dut.base_i.value = 0
        dut.last_price_i.value = 0
        dut.state_i.value = 0
        dut.depth_i.value = 0
        dut.walk_valid_i.value = 0
        for w in range(NUM_WALKS):
            dut.walk_i[w].value = 0
        dut.out_free_i.value = 0
        await ame_tb.start(dut)

    def drive_walks(self):
        dut = self.dut
        valid = 0
        for walk in self.walks:
            valid |= int(walk.valid) << walk.index
            dut.walk_i[walk.index].value = walk.entry()
        dut.walk_valid_i.value = valid

    async def snapshot(self, book, depth, stall, gap=0):
        """Run one snapshot and check its outcomes, walks and time."""
        dut = self.dut
        rng = self.rng
        last_price = rng.randrange(-(1 << 31), 1 << 31)
        state = rng.choice(list(InstrState))
        want = book.expected(depth, last_price, state)
        got = []
        for _ in range(gap):
            await FallingEdge(dut.clk_i)
            dut.out_free_i.value = int(rng.random() < 0.5)
            self.drive_walks()

        await FallingEdge(dut.clk_i)
        dut.start_i.value = 1
        dut.instrument_i.value = book.instrument
        dut.base_i.value = book.base & MASK32
        dut.last_price_i.value = last_price & MASK32
        dut.state_i.value = int(state)
        dut.depth_i.value = depth
        dut.out_free_i.value = int(not stall or rng.random() < 0.5)
        self.drive_walks()
        await ReadOnly()
        assert not int(dut.busy_o.value), "busy before start"
        start_cycle = self.cycle + 1
        done_cycle = None
        first = True

        while done_cycle is None:
            if not first:
                await FallingEdge(dut.clk_i)
                dut.start_i.value = 0
                # Stale inputs must not reach a snapshot that is under way
                dut.instrument_i.value = rng.randrange(64)
                dut.depth_i.value = rng.randrange(256)
                dut.out_free_i.value = int(not stall or rng.random() < 0.5)
                for walk in self.walks:
                    walk.tick(rng, stall)
                self.drive_walks()
                await ReadOnly()
            first = False
            self.cycle += 1
            assert self.cycle - start_cycle < 20 * bound(depth) + 1000, "snapshot never ended"

            starts = int(dut.walk_start_o.value)
            stops = int(dut.walk_stop_o.value)
            readies = int(dut.walk_ready_o.value)
            free = int(dut.out_free_i.value)
            for walk in self.walks:
                w = walk.index
                if walk.valid and (readies >> w) & 1:
                    walk.pop()
                if (stops >> w) & 1:
                    walk.stop()
                if (starts >> w) & 1:
                    assert depth != 0, "a zero-depth snapshot started a walk"
                    walk.start(book, unpack(WALK_REQ_FIELDS, int(dut.walk_req_o[w].value)))
            if int(dut.emit_o.value):
                assert free, "emit while the output register was not free"
                got.append(int(dut.emit_oc_o.value))
            if int(dut.done_o.value):
                done_cycle = self.cycle
            elif self.cycle > start_cycle:
                assert int(dut.busy_o.value), "not busy during the snapshot"

        # Outcomes
        assert len(got) == len(want), f"{len(got)} outcomes, expected {len(want)}"
        for n, (word, expect) in enumerate(zip(got, want)):
            assert word == expect.pack(), (
                f"outcome {n}: {unpack(OUTCOME_FIELDS, word)} expected {expect}")

        # Walks: each side ended on its last entry or was stopped at the depth
        for walk in self.walks:
            side_levels = len(book.sides[walk.index])
            if depth == 0:
                continue
            assert not walk.active, f"walk {walk.index} left running"
            if side_levels >= depth:
                assert walk.stopped and walk.pops == depth, (
                    f"walk {walk.index}: {walk.pops} pops, stopped {walk.stopped}")
            else:
                assert walk.ended and walk.pops == side_levels + 1, (
                    f"walk {walk.index}: {walk.pops} pops, ended {walk.ended}")
            walk.pops = 0

        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert not int(dut.busy_o.value), "busy after done"

        cycles = done_cycle - start_cycle
        if not stall:
            assert cycles <= bound(depth), (
                f"depth {depth} snapshot took {cycles} cycles, bound {bound(depth)}")
            excess = cycles - 8 * depth
            self.max_excess = excess if self.max_excess is None else max(self.max_excess, excess)
        return cycles


def random_book(rng, instrument=None):
    instrument = rng.randrange(64) if instrument is None else instrument
    shape = rng.randrange(5)
    if shape == 0:
        bids, asks = 0, 0
    elif shape == 1:
        bids, asks = rng.randrange(12), 0
    elif shape == 2:
        bids, asks = 0, rng.randrange(12)
    elif shape == 3:
        bids, asks = rng.randrange(40), rng.randrange(40)
    else:
        bids, asks = rng.randrange(6), rng.randrange(6)
    return Book(rng, instrument, bids, asks)


@cocotb.test()
async def directed_books(dut):
    """Empty and one-sided books, depth 0, 1, exactly the level count, and 255."""
    rng = ame_tb.rng("snapshot-directed")
    harness = Harness(dut, rng)
    await harness.reset()
    cases = [
        (Book(rng, 0, 0, 0), 5),
        (Book(rng, 1, 3, 0), 5),
        (Book(rng, 2, 0, 4), 5),
        (Book(rng, 3, 3, 4), 0),
        (Book(rng, 4, 3, 4), 1),
        (Book(rng, 5, 4, 4), 4),
        (Book(rng, 6, 5, 3), 4),
        (Book(rng, 63, 260, 250), 255),
        (Book(rng, 7, 2, 2), 255),
    ]
    for book, depth in cases:
        cycles = await harness.snapshot(book, depth, stall=False)
        dut._log.info("depth %d, %d bids, %d asks: %d cycles, bound %d", depth,
                      len(book.sides[0]), len(book.sides[1]), cycles, bound(depth))
    for book, depth in cases:
        await harness.snapshot(book, depth, stall=True, gap=rng.randrange(3))


@cocotb.test()
async def random_stalls(dut):
    """Random books and depths under random stream stalls and a randomly free output."""
    rng = ame_tb.rng("snapshot-random")
    harness = Harness(dut, rng)
    await harness.reset()
    for n in range(300):
        depth = rng.choice([0, 1, 2, 3, rng.randrange(1, 16), rng.randrange(1, 256)])
        await harness.snapshot(random_book(rng), depth, stall=True, gap=rng.randrange(3))


@cocotb.test()
async def time_bound(dut):
    """With the slowest allowed stream and the output always free, every snapshot is in time."""
    rng = ame_tb.rng("snapshot-bound")
    harness = Harness(dut, rng)
    await harness.reset()
    for n in range(120):
        depth = rng.choice([0, 1, 2, rng.randrange(1, 16), rng.randrange(1, 256)])
        await harness.snapshot(random_book(rng), depth, stall=False, gap=rng.randrange(2))
    dut._log.info("largest time over 8 d: %d cycles", harness.max_excess)
