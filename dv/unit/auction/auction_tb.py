"""ame_auction against auction_model, with a Python level stream serving a Python book."""

import cocotb
from cocotb.triggers import FallingEdge

import ame_tb
from auction_model import WINDOW, candidates, uncross

NUM_WALKS = 2
BUY, SELL = 0, 1
M32 = (1 << 32) - 1
MAX_QTY = M32


def signed32(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


def unpack_walk_req(value):
    base = signed32(value)
    value >>= 32
    from_slot = value & 0x1FF
    value >>= 9
    from_valid = value & 1
    reverse = (value >> 1) & 1
    side = (value >> 2) & 1
    instrument = (value >> 3) & 0x3F
    return instrument, side, reverse, from_valid, from_slot, base


def pack_walk_level(last, slot, price, level, total):
    # level_rec_t: key (16), total (32), display (32), tail (14), head (14)
    rec = (total & M32) << 60
    rec |= (total & 0xFFFF) << 28
    return ((last << 161) | ((slot & 0x1FF) << 152) | ((price & M32) << 120)
            | ((level & 0xFFF) << 108) | rec)


class Book:
    def __init__(self, instrument, base, bids=None, asks=None):
        self.instrument = instrument
        self.base = base
        self.bids = dict(bids or {})
        self.asks = dict(asks or {})
        for price in list(self.bids) + list(self.asks):
            assert base <= price < base + WINDOW, price

    def levels(self, side, reverse, from_valid, from_slot):
        """Levels of one side in walk order, ended by the last entry."""
        levels = self.bids if side == BUY else self.asks
        descending = (side == BUY) != bool(reverse)
        prices = sorted(levels, reverse=descending)
        if from_valid:
            start = self.base + (from_slot - self.base) % WINDOW
            prices = [p for p in prices if (p <= start if descending else p >= start)]
        entries = [pack_walk_level(0, price % WINDOW, price, price % 4096, levels[price])
                   for price in prices]
        end_slot = (self.base if descending else self.base + WINDOW - 1) % WINDOW
        entries.append(pack_walk_level(1, end_slot, 0, 0, 0))
        return entries


class Walk:
    """One level stream: first entry latency cycles after a start, then random gaps."""

    def __init__(self, harness, index):
        self.harness = harness
        self.index = index
        self.entries = []
        self.wait = 0
        self.holding = False
        self.starts = []
        self.pops = 0

    def step(self, start, stop, ready):
        """Drive this cycle, then take a start or stop, which the stream sees at the clock edge."""
        tb = self.harness
        if self.wait:
            self.wait -= 1
        valid = self.holding or bool(self.entries and not self.wait and
                                     tb.rng.random() >= tb.valid_stall)
        data = self.entries[0] if valid else 0
        if valid:
            self.holding = not ready
            if ready:
                self.entries.pop(0)
                self.pops += 1

        if start:
            request = unpack_walk_req(tb.walk_req(self.index))
            instrument, side, reverse, from_valid, from_slot, base = request
            assert instrument == tb.book.instrument and base == tb.book.base, request
            assert not (valid and ready), "entry taken in the cycle of a start"
            self.starts.append(request)
            self.entries = tb.book.levels(side, reverse, from_valid, from_slot)
            self.wait = tb.latency
            self.holding = False
        elif stop:
            self.entries = []
            self.holding = False
        return int(valid), data


class Harness:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = ame_tb.rng(salt)
        self.book = None
        self.latency = 1
        self.valid_stall = 0.0
        self.walks = [Walk(self, w) for w in range(NUM_WALKS)]
        self.searches = 0
        self.crossed = 0
        self.rules = {}

    def walk_req(self, index):
        return int(self.dut.walk_req_o[index].value)

    async def reset(self):
        dut = self.dut
        dut.start_i.value = 0
        dut.instrument_i.value = 0
        dut.base_i.value = 0
        dut.ref_price_i.value = 0
        dut.walk_valid_i.value = 0
        for w in range(NUM_WALKS):
            dut.walk_i[w].value = 0
        await ame_tb.start(dut)
        await FallingEdge(dut.clk_i)

    def drive_walks(self):
        dut = self.dut
        start = int(dut.walk_start_o.value)
        stop = int(dut.walk_stop_o.value)
        ready = int(dut.walk_ready_o.value)
        valid = 0
        for w, walk in enumerate(self.walks):
            walk_valid, data = walk.step((start >> w) & 1, (stop >> w) & 1, (ready >> w) & 1)
            valid |= walk_valid << w
            if walk_valid:
                dut.walk_i[w].value = data
        dut.walk_valid_i.value = valid

    async def search(self, book, reference, note="", limit=20_000):
        """Run one search and check it against the model. Returns the cycles to done."""
        dut = self.dut
        self.book = book
        for walk in self.walks:
            walk.starts = []
        assert int(dut.busy_o.value) == 0
        dut.start_i.value = 1
        dut.instrument_i.value = book.instrument
        dut.base_i.value = book.base & M32
        dut.ref_price_i.value = reference & M32
        self.drive_walks()
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        dut.instrument_i.value = self.rng.getrandbits(6)
        dut.base_i.value = self.rng.getrandbits(32)
        dut.ref_price_i.value = self.rng.getrandbits(32)

        cycles = 1
        while not int(dut.done_o.value):
            assert int(dut.busy_o.value) == 1, note
            self.drive_walks()
            await FallingEdge(dut.clk_i)
            cycles += 1
            assert cycles < limit, f"{note}: no done after {limit} cycles"

        want = uncross(book.bids, book.asks, reference)
        crossed = int(dut.crossed_o.value)
        got = (crossed, dut.price_o.value.to_signed(), int(dut.volume_o.value))
        if want is None:
            assert crossed == 0, f"{note}: crossed_o set on a book that is not crossed"
        else:
            price, volume, rule = want
            assert got == (1, price, volume), (
                f"{note}: got crossed {got[0]} price {got[1]} volume {got[2]}, "
                f"want price {price} volume {volume} (rule {rule})")
            self.crossed += 1
            self.rules[rule] = self.rules.get(rule, 0) + 1
        self.searches += 1

        # The stream is left stopped, and the done cycle already allows the next search
        self.drive_walks()
        await FallingEdge(dut.clk_i)
        assert int(dut.done_o.value) == 0
        return cycles


async def setup(dut, salt, latency=1, valid_stall=0.0):
    tb = Harness(dut, salt)
    tb.latency = latency
    tb.valid_stall = valid_stall
    await tb.reset()
    return tb


def expect_rule(book, reference, rule):
    want = uncross(book.bids, book.asks, reference)
    assert want is not None and want[2] == rule, f"case does not reach rule {rule}: {want}"
    return want


@cocotb.test()
async def specification_example(dut):
    """The example under the auction uncross, decided by sell-side pressure."""
    tb = await setup(dut, "example")
    book = Book(3, 64, {102: 10, 100: 5}, {99: 8, 101: 6})
    assert expect_rule(book, 100, 3)[:2] == (101, 10)
    await tb.search(book, 100, "example")


# (bids, asks, reference, deciding rule, price)
RULE_CASES = [
    # volume: only 101 executes 10
    ({101: 10, 99: 1}, {100: 4, 101: 6}, 0, 1, 101),
    # surplus: 100 and 101 execute 5, and 100 leaves 1 over
    ({101: 5, 100: 1}, {100: 5, 101: 2}, 0, 2, 100),
    # buy pressure: 100 and 102 tie with a buy surplus of 2, the highest wins
    ({102: 9}, {99: 3, 100: 4}, 0, 3, 102),
    # sell pressure: 98 and 99 tie with a sell surplus of 3, the lowest wins
    ({100: 1, 99: 1}, {98: 5}, 200, 3, 98),
    # reference: zero surpluses at 100 and 101
    ({102: 3, 101: 2}, {100: 5}, 0, 4, 100),
    ({102: 3, 101: 2}, {100: 5}, 200, 4, 101),
    # reference over mixed surpluses at 101, 102 and 103
    ({102: 1, 103: 7}, {103: 1, 101: 7}, 102, 4, 102),
    # higher price: 100 and 102 are both 1 from the reference
    ({102: 5}, {100: 5}, 101, 5, 102),
    ({101: 5, 103: 4}, {103: 5, 101: 4}, 102, 5, 103),
]


@cocotb.test()
async def rule_cases(dut):
    """One case or more for each rule of the chain, with and without stream stalls."""
    tb = await setup(dut, "rules")
    for latency, stall in ((1, 0.0), (5, 0.4), (2, 0.8)):
        tb.latency = latency
        tb.valid_stall = stall
        for bids, asks, reference, rule, price in RULE_CASES:
            for shift in (0, -1_000_000):
                book = Book(2, 64 + shift, {p + shift: q for p, q in bids.items()},
                            {p + shift: q for p, q in asks.items()})
                want = expect_rule(book, reference + shift, rule)
                assert want[0] == price + shift
                await tb.search(book, reference + shift, f"rule {rule} case at {shift}")

    # A reference far outside the window on either side
    for reference in (-10_000, 10_000):
        book = Book(4, -512, {-300: 7}, {-310: 7})
        expect_rule(book, reference, 4)
        await tb.search(book, reference, "far reference")


@cocotb.test()
async def books_not_crossed(dut):
    """Empty, one-sided and spread books finish with crossed_o clear; touching ones cross."""
    tb = await setup(dut, "not crossed", 3, 0.3)
    books = [
        (Book(0, 0), None),
        (Book(0, 0, {10: 5, 9: 1}), None),
        (Book(0, 0, {}, {10: 5, 11: 1}), None),
        (Book(0, 0, {9: 5}, {10: 5}), None),
        (Book(0, 0, {0: 5}, {511: 5}), None),
        (Book(5, 128, {200: 5, 150: 3}, {200: 2, 300: 1}), 200),
        (Book(5, 128, {200: 5}, {200: 5}), 200),
    ]
    for book, price in books:
        want = uncross(book.bids, book.asks, 0)
        assert (want is None) == (price is None) and (want is None or want[0] == price)
        await tb.search(book, 0, f"book {book.bids} {book.asks}")


@cocotb.test()
async def whole_window(dut):
    """Levels on every slot of both sides, crossed over the whole window."""
    tb = await setup(dut, "window")
    for latency in (1, 4, 8):
        tb.latency = latency
        base = 1024
        bids = {base + i: 1 + (i * 37) % 1000 for i in range(WINDOW)}
        asks = {base + i: 1 + (i * 91) % 1000 for i in range(WINDOW)}
        book = Book(7, base, bids, asks)
        count = candidates(bids, asks)
        assert count == WINDOW
        cycles = await tb.search(book, base + 300, "whole window")
        dut._log.info("whole window: %d candidates, walk latency %d, %d cycles from start_i "
                      "to done_o", count, latency, cycles)
        bound = 2 * count + 40
        assert cycles <= bound, f"{cycles} cycles for {count} candidates, bound {bound}"

    # The largest totals, for the 46-bit sums
    tb.latency = 1
    tb.valid_stall = 0.2
    book = Book(7, -256, {-256 + i: MAX_QTY for i in range(WINDOW)},
                {-256 + i: MAX_QTY - i for i in range(WINDOW)})
    await tb.search(book, 0, "whole window, largest totals")


@cocotb.test()
async def random_books(dut):
    """Random books, references and stream stalls."""
    tb = await setup(dut, "random")
    rng = tb.rng
    for case in range(1500):
        tb.latency = rng.choice([1, 1, 2, 3, 7])
        tb.valid_stall = rng.choice([0.0, 0.0, 0.2, 0.5, 0.8])
        base = rng.randrange(-64, 64) * 64
        span = rng.choice([4, 8, 16, 64, WINDOW])
        low = base + rng.randrange(WINDOW - span + 1)
        quantity = rng.choice([3, 20, 1000, MAX_QTY])
        bids = {}
        asks = {}
        for _ in range(rng.randrange(0, 12)):
            bids[rng.randrange(low, low + span)] = rng.randint(1, quantity)
        for _ in range(rng.randrange(0, 12)):
            asks[rng.randrange(low, low + span)] = rng.randint(1, quantity)
        if rng.random() < 0.3 and bids and asks:
            # Many equal totals, so the later rules decide
            same = rng.randint(1, 4)
            bids = {price: same for price in bids}
            asks = {price: same for price in asks}
        reference = rng.choice([low + rng.randrange(span), low - 5, low + span + 5, 0,
                                -(1 << 31), (1 << 31) - 1])
        prices = sorted(set(bids) | set(asks))
        if len(prices) > 1 and rng.random() < 0.3:
            # Halfway between two levels, so a tie on distance is possible
            pair = rng.sample(prices, 2)
            if (pair[0] + pair[1]) % 2 == 0:
                reference = (pair[0] + pair[1]) // 2
        await tb.search(Book(rng.getrandbits(6), base, bids, asks), reference, f"case {case}")

    # Mirrored books, where every rule up to the reference can tie
    for case in range(300):
        base = rng.randrange(-64, 64) * 64
        centre = base + rng.randrange(20, WINDOW - 20)
        bids = {}
        asks = {}
        for _ in range(rng.randrange(1, 6)):
            offset = rng.randrange(0, 20)
            quantity = rng.randint(1, 50)
            bids[centre + offset] = quantity
            asks[centre - offset] = quantity
        reference = centre + rng.choice([0, 0, 1, -1, 3, -7])
        await tb.search(Book(rng.getrandbits(6), base, bids, asks), reference, f"mirror {case}")

    dut._log.info("%d searches, %d crossed, deciding rules %s", tb.searches, tb.crossed,
                  dict(sorted(tb.rules.items())))
    assert tb.crossed > 600 and set(tb.rules) == {1, 2, 3, 4, 5}, tb.rules
