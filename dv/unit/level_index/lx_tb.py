"""ame_level_index against lx_model under random and directed request streams, with walks."""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

import ame_tb
from lx_model import (BUY, NUM_INSTR, NUM_LEVELS, OP_CREATE, OP_FIND, OP_NAMES, OP_READ,
                      OP_RECENTER, OP_REMOVE, OP_WRITE, SELL, WINDOW, LevelIndex, bucket_of,
                      dir_hash, dir_key, key_of, rec_pack, rec_with_key, split_key, walk_next)

INIT_BOUND = 1100
NUM_WALKS = 2
M32 = (1 << 32) - 1
# Answer latency from the cycle a request enters the pipeline, and the same for a remove of the
# best level that searches
DIRECT = 3
DELAYED = 7


def pack_req(op, key=0, level=0, rec=0, new_base=0, old_base=0):
    value = op
    for width, field in ((16, key), (12, level), (108, rec), (32, new_base & M32),
                         (32, old_base & M32)):
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def pack_walk(instrument, side, reverse, from_slot, base):
    value = instrument
    for width, field in ((1, side), (1, reverse), (1, from_slot is not None),
                         (9, from_slot or 0), (32, base & M32)):
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def unpack_walk(value):
    rec = value & ((1 << 108) - 1)
    level = (value >> 108) & 0xFFF
    price = (value >> 120) & M32
    slot = (value >> 152) & 0x1FF
    last = (value >> 161) & 1
    return last, slot, price, level, rec


def op_of(packed):
    return packed >> (16 + 12 + 108 + 32 + 32)


def set_bit(signal, index, bit):
    value = int(signal.value)
    signal.value = (value & ~(1 << index)) | (int(bit) << index)


class Walker:
    """Drives the level stream's walks and checks every pop against the requests taken so far."""

    def __init__(self, dut, rng, shadow):
        self.dut = dut
        self.rng = rng
        self.shadow = shadow
        self.walks = [None] * NUM_WALKS
        self.ready_chance = 0.6
        self.pops = 0
        self.lasts = 0
        self.restarts = 0
        self.popped = [[] for _ in range(NUM_WALKS)]
        self.plan = [None] * NUM_WALKS
        self.gate = None

    def finished(self):
        return all(p is None for p in self.plan) and all(
            w is None or w["done"] for w in self.walks)

    def running(self, instrument, side):
        return any(w is not None and w["pair"] == (instrument, side) for w in self.walks)

    def start(self, index, instrument, side, reverse=0, from_slot=None, base=0):
        self.plan[index] = ("start", instrument, side, reverse, from_slot, base)

    def stop(self, index):
        self.plan[index] = ("stop",)

    async def step(self):
        """Called at every falling edge, after the requests taken at the last rising edge."""
        dut = self.dut
        starts = 0
        stops = 0
        ready = 0
        for index in range(NUM_WALKS):
            plan, self.plan[index] = self.plan[index], None
            if plan and plan[0] == "start":
                _, instrument, side, reverse, from_slot, base = plan
                self.walks[index] = {"pair": (instrument, side), "reverse": reverse, "base": base,
                                     "after": from_slot, "inclusive": from_slot is not None,
                                     "done": False}
                dut.walk_req_i[index].value = pack_walk(instrument, side, reverse, from_slot, base)
                starts |= 1 << index
                self.restarts += 1
            elif plan:
                self.walks[index] = None
                stops |= 1 << index
            elif self.walks[index] is not None and self.rng.random() < self.ready_chance:
                if self.gate is None or self.gate(index):
                    ready |= 1 << index
        dut.walk_start_i.value = starts
        dut.walk_stop_i.value = stops
        dut.walk_ready_i.value = ready
        await Timer(1, unit="ps")
        valid = int(dut.walk_valid_o.value)
        for index in range(NUM_WALKS):
            walk = self.walks[index]
            if walk is None or starts >> index & 1 or not valid >> index & 1:
                continue
            assert not walk["done"], f"walk {index} gave an entry after its last one"
            if not ready >> index & 1:
                continue
            self.check_pop(index, walk, unpack_walk(int(dut.walk_o[index].value)))

    def check_pop(self, index, walk, got):
        instrument, side = walk["pair"]
        slots = self.shadow.slots.setdefault((instrument, side), set())
        slot = walk_next(slots, side, walk["reverse"], walk["base"], walk["after"],
                         walk["inclusive"])
        self.pops += 1
        if slot is None:
            assert got[0] == 1, f"walk {index} on {walk['pair']}: got slot {got[1]}, expected last"
            walk["done"] = True
            self.lasts += 1
            self.popped[index].append(None)
            return
        key = key_of(instrument, side, slot)
        level = self.shadow.levels[key]
        price = (walk["base"] + (slot - walk["base"]) % WINDOW) & M32
        want = (0, slot, price, level, self.shadow.records[level])
        names = ("last", "slot", "price", "level", "rec")
        for name, expect, have in zip(names, want, got):
            assert expect == have, (
                f"walk {index} on {walk['pair']} after {walk['after']}: {name} {have:#x} "
                f"expected {expect:#x}")
        walk["after"] = slot
        walk["inclusive"] = False
        self.popped[index].append(slot)


class Shadow:
    """Levels as left by the requests taken so far."""

    def __init__(self):
        self.slots = {}
        self.levels = {}
        self.records = {}
        self.base = [0] * NUM_INSTR

    def apply(self, op, key, level, rec, answer):
        instrument, side, slot = split_key(key)
        if op == OP_CREATE and answer[0]:
            self.slots.setdefault((instrument, side), set()).add(slot)
            self.levels[key] = answer[2]
            self.records[answer[2]] = rec_with_key(rec, key)
        elif op == OP_REMOVE:
            self.slots[(instrument, side)].discard(slot)
            del self.levels[key]
        elif op == OP_WRITE:
            self.records[level] = rec


def unpack_rsp(value):
    rec = value & ((1 << 108) - 1)
    level = (value >> 108) & 0xFFF
    full = (value >> 120) & 1
    ok = (value >> 121) & 1
    return ok, full, level, rec


class Harness:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = LevelIndex()
        self.expected = deque()
        self.issued = deque()
        self.shadow = Shadow()
        self.walker = Walker(dut, rng, self.shadow)
        self.walks_on = False
        self.known_removes = 0
        self.base = [0] * NUM_INSTR
        self.cycle = 0
        self.accepted = 0
        self.answered = 0
        self.tob_checks = 0
        self.results = {}
        self.accept_cycles = deque()
        self.latency = {}
        self.on_cycle = None
        self.base_of_recenter = {}
        self.issues = 0
        self.queued = 0
        self.remove_accepts = []
        self.queue_pops = []
        self.delayed = 0
        self.answer_cycles = []
        self.tops_after = deque()
        self.searches = deque()
        self.best_checks = 0

    async def reset(self):
        dut = self.dut
        dut.req_valid_i.value = 0
        dut.req_i.value = 0
        dut.walk_start_i.value = 0
        dut.walk_stop_i.value = 0
        dut.walk_ready_i.value = 0
        for index in range(NUM_WALKS):
            dut.walk_req_i[index].value = 0
        dut.tob_instr_i.value = 0
        dut.tob_side_i.value = 0
        await ame_tb.start(dut)
        for waited in range(INIT_BOUND):
            await FallingEdge(dut.clk_i)
            assert not int(dut.req_ready_o.value) or int(dut.init_done_o.value)
            if int(dut.init_done_o.value):
                dut._log.info("init done after %d cycles", waited)
                break
        else:
            raise AssertionError(f"init_done_o still low after {INIT_BOUND} cycles")

    # Request generation, applied to the model in issue order
    def issue(self, op, key=0, level=0, rec=0, new_base=0, old_base=0):
        instrument, side, slot = split_key(key)
        remove_top = op == OP_REMOVE and self.model.top(instrument, side) == (1, slot)
        answer = self.model.apply(op, key, level, rec, new_base, old_base)
        self.issued.append((op, key, level, rec, answer))
        pairs = []
        if op in (OP_CREATE, OP_REMOVE):
            pairs = [(instrument, side)]
        elif op == OP_RECENTER:
            pairs = [(instrument, BUY), (instrument, SELL)]
            if answer[0]:
                self.base[instrument] = new_base
        tops = [(i, s, self.model.top(i, s)) for i, s in pairs]
        self.expected.append((op, key, level, answer, tops, remove_top))
        if remove_top:
            self.tops_after.append((key, self.model.top(instrument, side)))
        self.results.setdefault((op, answer[0], answer[1]), 0)
        self.results[(op, answer[0], answer[1])] += 1
        return pack_req(op, key, level, rec, new_base, old_base), answer

    async def check_tob(self, instrument, side, expect):
        dut = self.dut
        dut.tob_instr_i.value = instrument
        dut.tob_side_i.value = side
        await Timer(20, unit="ps")
        got = (int(dut.tob_valid_o.value), int(dut.tob_slot_o.value))
        if not expect[0]:
            got = (got[0], 0)
        assert got == expect, (
            f"top of book ({instrument},{side}) got {got} expected {expect} at cycle {self.cycle}")
        self.tob_checks += 1

    async def check_response(self):
        dut = self.dut
        if not int(dut.rsp_valid_o.value):
            return
        assert self.expected, f"response without a request at cycle {self.cycle}"
        op, key, level, answer, tops, remove_top = self.expected.popleft()
        entered = self.accept_cycles.popleft()
        latency = self.cycle - entered
        # A remove of the best level searches unless a walk knows the new best, and its answer
        # waits until the search has written the top of book. Answers leave in order, one a cycle.
        decide = entered + 2
        last = self.answer_cycles[-1] if self.answer_cycles else 0
        direct = max(decide + 1, last + 1)
        searched = max(decide + 5, last + 1)
        # The new best is known at once from a walk or an empty side, unless a search of the
        # side is still in flight
        empty = remove_top and tops[0][2] == (0, 0)
        if remove_top:
            expect_cycles = (searched, direct) if self.walks_on or empty else (searched,)
        else:
            expect_cycles = (direct,)
        assert self.cycle in expect_cycles, (
            f"{OP_NAMES[op]} key {key:#06x} answered after {latency} cycles, expected "
            f"{tuple(c - entered for c in expect_cycles)}")
        if self.cycle > decide + 1:
            self.delayed += 1
        if remove_top and self.cycle < decide + 5 and not empty:
            self.known_removes += 1
        self.answer_cycles.append(self.cycle)
        if self.cycle == decide + 1:
            self.latency[OP_NAMES[op]] = max(self.latency.get(OP_NAMES[op], 0), latency)
        got = unpack_rsp(int(dut.rsp_o.value))
        for name, want, have in zip(("ok", "full", "level", "rec"), answer, got):
            assert want is None or want == have, (
                f"{OP_NAMES[op]} key {key:#06x} level {level}: {name} {have:#x} expected "
                f"{want:#x} at cycle {self.cycle}")
        self.answered += 1
        # The cache is exact for a side once no later create or remove of it waits for its
        # answer, and later ones may already have decided while this answer was delayed
        later = {top[:2] for entry in self.expected for top in entry[4]}
        for instrument, side, expect in tops:
            if (instrument, side) not in later:
                await self.check_tob(instrument, side, expect)

    def check_best(self):
        """Every removal of the best level takes the walk's answer or starts a search in its decide
        stage, and the search writes the best level after that removal four cycles later."""
        dut = self.dut
        if int(dut.best_done.value):
            assert self.searches, f"search answer without a search at cycle {self.cycle}"
            pair, top = self.searches.popleft()
            got = ((int(dut.best_instrument.value), int(dut.best_side.value)),
                   (int(dut.best_found.value), int(dut.best_slot.value)))
            assert got == (pair, top), (
                f"search of {pair} gave {got[1]}, expected {top} at cycle {self.cycle}")
            self.best_checks += 1
        searched = int(dut.search_start.value)
        known = int(dut.remove_known.value)
        if not (searched or known):
            return
        key = int(dut.s2_key.value)
        assert self.tops_after and self.tops_after[0][0] == key, (
            f"removal of {key:#06x} taken as the best level at cycle {self.cycle}, expected "
            f"{self.tops_after[0][0] if self.tops_after else None}")
        _, top = self.tops_after.popleft()
        if searched:
            self.searches.append((split_key(key)[:2], top))
        else:
            got = (int(dut.s2_known_found.value), int(dut.s2_known_slot.value))
            assert got[0] == top[0] and (not top[0] or got[1] == top[1]), (
                f"walk answer {got} for the removal of {key:#06x}, expected {top}")
            self.best_checks += 1

    async def run(self, requests, gap=0.0, drain_bound=400):
        """Drive requests (an iterator of packed values built by issue) and check every answer."""
        dut = self.dut
        driven = None
        taken = False
        source = iter(requests)
        exhausted = False
        idle = 0
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            await self.check_response()
            self.check_best()
            if taken:
                driven = None
                self.accepted += 1
                issued = self.issued.popleft()
                self.shadow.apply(*issued)
                if issued[0] == OP_RECENTER and issued[4][0]:
                    instrument = split_key(issued[1])[0]
                    self.shadow.base[instrument] = self.base_of_recenter.pop(id(issued), 0)
                    for index, walk in enumerate(self.walker.walks):
                        if walk is not None and walk["pair"][0] == instrument:
                            self.walker.stop(index)
            if self.walks_on:
                await self.walker.step()
            if self.on_cycle:
                self.on_cycle(self)
            if driven is None and not exhausted:
                if gap and self.rng.random() < gap:
                    dut.req_valid_i.value = 0
                else:
                    try:
                        driven = next(source)
                    except StopIteration:
                        exhausted = True
            dut.req_valid_i.value = 0
            if driven is None:
                if exhausted and not self.expected and not self.searches:
                    break
                if exhausted:
                    idle += 1
                    assert idle < drain_bound, "answers missing after the last request"
                taken = False
            else:
                dut.req_valid_i.value = 1
                dut.req_i.value = driven
            # Ready depends on the request's op, so it is read after the inputs settle. Removes
            # may wait in the index's queue, so latency counts from the cycle a request enters
            # the pipeline.
            await Timer(1, unit="ps")
            if driven is not None:
                taken = bool(int(dut.req_ready_o.value))
            if int(dut.issue.value):
                self.accept_cycles.append(self.cycle)
                self.issues += 1
            if taken and int(dut.u_entry.queue_push.value):
                self.queued += 1
            if int(dut.u_entry.queue_pop.value):
                self.queue_pops.append((self.cycle, int(dut.u_entry.u_remove_queue.count_q.value)))
            if taken and op_of(driven) == OP_REMOVE:
                self.remove_accepts.append(self.cycle)
        dut.req_valid_i.value = 0

    async def sweep_tob(self):
        for instrument in range(NUM_INSTR):
            for side in (BUY, SELL):
                await self.check_tob(instrument, side, self.model.top(instrument, side))

    # Request builders
    def live(self):
        return list(self.model.levels.items())

    def random_rec(self, key):
        r = self.rng
        return rec_pack(key, r.getrandbits(32), r.getrandbits(32), r.getrandbits(14),
                        r.getrandbits(14))

    def create(self, key):
        return self.issue(OP_CREATE, key, rec=self.random_rec(self.rng.getrandbits(16)))[0]

    def remove(self, key):
        return self.issue(OP_REMOVE, key, self.model.levels[key])[0]

    def find(self, key):
        return self.issue(OP_FIND, key)[0]

    def read(self, level):
        return self.issue(OP_READ, level=level)[0]

    def write(self, level):
        return self.issue(OP_WRITE, level=level, rec=self.random_rec(self.rng.getrandbits(16)))[0]

    def recenter(self, instrument, new_base):
        packed = self.issue(OP_RECENTER, key_of(instrument, 0, 0), new_base=new_base,
                            old_base=self.base[instrument])[0]
        self.base_of_recenter[id(self.issued[-1])] = new_base
        return packed

    def random_walks(self, instruments, chance=0.02):
        """Per-cycle hook that starts and stops walks at random on the given instruments."""
        r = self.rng

        def hook(h):
            for index in range(NUM_WALKS):
                if h.walker.plan[index] is not None:
                    continue
                if r.random() < chance:
                    instrument = r.choice(instruments)
                    side = r.randrange(2)
                    from_slot = r.randrange(512) if r.random() < 0.3 else None
                    reverse = int(r.random() < 0.3)
                    h.walker.start(index, instrument, side, reverse, from_slot,
                                   h.shadow.base[instrument])
                elif r.random() < chance / 4:
                    h.walker.stop(index)
        return hook

    def random_new_key(self, instruments):
        r = self.rng
        while True:
            key = key_of(r.choice(instruments), r.randrange(2), r.randrange(512))
            if key not in self.model.levels:
                return key

    def top_key(self, key):
        instrument, side, _ = split_key(key)
        valid, slot = self.model.top(instrument, side)
        return key_of(instrument, side, slot) if valid else key


def random_stream(h, count, instruments, weights, max_live=NUM_LEVELS):
    r = h.rng
    ops = [OP_FIND, OP_CREATE, OP_REMOVE, OP_READ, OP_WRITE, OP_RECENTER]
    for _ in range(count):
        live = h.live()
        op = r.choices(ops, weights)[0]
        if op in (OP_REMOVE, OP_READ, OP_WRITE) and not live:
            op = OP_CREATE
        if op == OP_CREATE and len(live) >= max_live:
            op = OP_REMOVE
        if op == OP_FIND:
            if live and r.random() < 0.6:
                yield h.find(r.choice(live)[0])
            else:
                yield h.find(key_of(r.choice(instruments), r.randrange(2), r.randrange(512)))
        elif op == OP_CREATE:
            yield h.create(h.random_new_key(instruments))
        elif op == OP_REMOVE:
            key = r.choice(live)[0]
            if r.random() < 0.5:
                key = h.top_key(key)
            yield h.remove(key)
        elif op == OP_READ:
            yield h.read(r.choice(live)[1])
        elif op == OP_WRITE:
            yield h.write(r.choice(live)[1])
        else:
            instrument = r.choice(instruments)
            shift = r.choice([r.randrange(-9, 10), r.randrange(-100, 100)])
            yield h.recenter(instrument, h.base[instrument] + 64 * shift)


async def setup(dut, salt):
    h = Harness(dut, ame_tb.rng(salt))
    await h.reset()
    return h


@cocotb.test()
async def random_mix(dut):
    """Random requests over a few instruments, with gaps and back to back."""
    h = await setup(dut, "random_mix")
    instruments = [0, 1, 17, 63]
    h.walks_on = True
    h.on_cycle = h.random_walks(instruments)
    await h.run(random_stream(h, 3000, instruments, [3, 4, 3, 2, 2, 2], max_live=24), gap=0.2)
    await h.run(random_stream(h, 3000, instruments, [2, 4, 4, 2, 1, 1]))
    await h.sweep_tob()
    dut._log.info("answers %d, top-of-book checks %d, results %s", h.answered, h.tob_checks,
                  sorted(h.results.items()))
    dut._log.info("worst latency in cycles %s", h.latency)
    dut._log.info("walk pops %d, last entries %d, walk starts %d, removes of the best level "
                  "known from a walk %d", h.walker.pops, h.walker.lasts, h.walker.restarts,
                  h.known_removes)
    assert all(h.latency[name] <= DIRECT for name in ("FIND", "CREATE", "READ", "WRITE", "RECENTER"))
    assert h.latency["REMOVE"] <= DELAYED
    assert h.walker.pops > 1000 and h.walker.lasts > 20
    assert h.results.get((OP_REMOVE, 1, 0), 0) > 500
    assert h.results.get((OP_RECENTER, 1, 0), 0) > 20
    assert h.results.get((OP_RECENTER, 0, 0), 0) > 20


@cocotb.test()
async def wrap_around(dut):
    """Top of book across the slot wrap for every window start, both sides."""
    h = await setup(dut, "wrap_around")
    r = h.rng

    def stream():
        for start in range(8):
            instrument = 5 + start
            yield h.recenter(instrument, 64 * (start + 8 * r.randrange(-3, 4)))
            slots = r.sample(range(512), 40) + [(start * 64 + d) % 512 for d in (0, 511, 63, 64)]
            for side in (BUY, SELL):
                for slot in dict.fromkeys(slots):
                    yield h.create(key_of(instrument, side, slot))
            # Removals of the best level, half of them behind a best-first walk as in a sweep
            for side in (BUY, SELL):
                walking = r.random() < 0.5
                if walking:
                    h.walker.start(0, instrument, side, 0, None, h.base[instrument])
                while h.model.pair_slots(instrument, side):
                    valid, slot = h.model.top(instrument, side)
                    yield h.remove(key_of(instrument, side, slot))
                if walking:
                    h.walker.stop(0)

    h.walks_on = True
    await h.run(stream())
    await h.sweep_tob()
    dut._log.info("removes of the best level known from a walk %d, top-of-book checks %d, new "
                  "best levels checked %d", h.known_removes, h.tob_checks, h.best_checks)
    assert h.tob_checks > 150
    assert h.best_checks > 600 and not h.tops_after


@cocotb.test()
async def recenter_cases(dut):
    """Recenter allowed and refused at each edge of the leaving blocks."""
    h = await setup(dut, "recenter_cases")

    def stream():
        instrument = 9
        yield h.recenter(instrument, 1024)                      # empty book, far move
        yield h.create(key_of(instrument, BUY, (1024 + 70) % 512))   # block 1 of the window
        yield h.create(key_of(instrument, SELL, (1024 + 500) % 512))  # block 7
        yield h.recenter(instrument, 1024 + 64)                 # block 0 leaves, empty: allowed
        yield h.recenter(instrument, 1024 + 128)                # block 1 leaves: refused
        yield h.recenter(instrument, 1024 - 64)                 # old block 7 (500) leaves: refused
        yield h.remove(key_of(instrument, SELL, (1024 + 500) % 512))
        yield h.recenter(instrument, 1024)                      # allowed now
        yield h.recenter(instrument, 1024 + 64 * 9)             # everything leaves: refused
        yield h.recenter(instrument, 1024 - 64 * 8)             # everything leaves: refused
        yield h.recenter(instrument, 1024 + 64)                 # allowed
        yield h.create(key_of(instrument, SELL, 0))             # price 1536, top block
        yield h.recenter(instrument, -64 * 3)                   # negative base: refused
        yield h.remove(key_of(instrument, BUY, (1024 + 70) % 512))
        yield h.remove(key_of(instrument, SELL, 0))
        yield h.recenter(instrument, -64 * 3)                   # negative base: allowed
        yield h.create(key_of(instrument, BUY, (-64 * 3 + 5) % 512))
        yield h.recenter(instrument, -64 * 2)                   # refused
        yield h.recenter(instrument, -64 * 4)                   # allowed
        yield h.find(key_of(instrument, BUY, (-64 * 3 + 5) % 512))

    await h.run(stream())
    assert h.results[(OP_RECENTER, 1, 0)] >= 6
    assert h.results[(OP_RECENTER, 0, 0)] >= 5
    await h.sweep_tob()


@cocotb.test()
async def pool_fill(dut):
    """Pool filled to 4,096 levels with random prices and then churned; full only at 4,096."""
    h = await setup(dut, "pool_fill")
    r = h.rng
    instruments = list(range(NUM_INSTR))
    bases = [64 * r.randrange(0, 1 << 12) for _ in instruments]
    fulls = []

    def stream():
        for instrument in instruments:
            yield h.recenter(instrument, bases[instrument])
        while len(h.model.levels) < NUM_LEVELS:
            yield h.create(h.random_new_key(instruments))
            if h.expected[-1][3][1]:
                fulls.append(len(h.model.levels))
        yield h.create(h.random_new_key(instruments))
        assert h.expected[-1][3][1] == 1
        for _ in range(3000):
            live = h.live()
            if len(live) == NUM_LEVELS or r.random() < 0.5:
                yield h.remove(r.choice(live)[0])
            else:
                yield h.create(h.random_new_key(instruments))
                if h.expected[-1][3][1]:
                    fulls.append(len(h.model.levels))
            if r.random() < 0.2:
                yield h.find(r.choice(h.live())[0])

    await h.run(stream())
    await h.sweep_tob()
    assert not fulls, f"full answers below {NUM_LEVELS} levels at {fulls}"
    dut._log.info("directory kicks %d, stashed %d", h.model.dir.kicks, h.model.dir.stashed)


@cocotb.test()
async def same_bucket_and_word(dut):
    """Back-to-back requests on one directory bucket and on one leaf word."""
    h = await setup(dut, "same_bucket_and_word")
    r = h.rng
    target = bucket_of(dir_hash(0, key_of(3, BUY, 100)))
    same_bucket = [k for k in range(1 << 16) if bucket_of(dir_hash(0, k)) == target]
    target1 = bucket_of(dir_hash(1, key_of(3, BUY, 100)))
    same_bucket += [k for k in range(1 << 16) if bucket_of(dir_hash(1, k)) == target1]
    same_word = [key_of(7, SELL, 192 + i) for i in range(64)] + [key_of(7, BUY, 192 + i)
                                                                for i in range(64)]

    def stream(keys, count):
        for _ in range(count):
            key = r.choice(keys)
            if key in h.model.levels:
                choice = r.random()
                if choice < 0.4:
                    yield h.remove(key)
                elif choice < 0.7:
                    yield h.find(key)
                elif choice < 0.85:
                    yield h.read(h.model.levels[key])
                else:
                    yield h.write(h.model.levels[key])
            elif r.random() < 0.7:
                yield h.create(key)
            else:
                yield h.find(key)

    await h.run(stream(same_bucket, 3000))
    await h.run(stream(same_word, 3000))
    await h.sweep_tob()


@cocotb.test()
async def directory_stress(dut):
    """Keys confined to 128 buckets per table, so kicks, the stash and directory full all occur."""
    h = await setup(dut, "directory_stress")
    r = h.rng
    keys = [k for k in range(1 << 16)
            if bucket_of(dir_hash(0, k)) < 128 and bucket_of(dir_hash(1, k)) < 128]
    dut._log.info("%d keys in the confined buckets", len(keys))
    # Walks run alongside, so that their lookups meet kicks, stash drains and full buckets
    h.walks_on = True
    h.on_cycle = h.random_walks(sorted({split_key(k)[0] for k in keys})[:6], chance=0.05)

    def stream():
        for _ in range(8000):
            live = h.live()
            choice = r.random()
            free = [k for k in keys if k not in h.model.levels]
            if live and (choice < 0.08 or not free):
                yield h.remove(r.choice(live)[0])
            elif live and choice < 0.15:
                yield h.find(r.choice(live)[0])
            else:
                yield h.create(r.choice(free))

    await h.run(stream())
    await h.sweep_tob()
    dut._log.info("kicks %d, stashed %d, results %s", h.model.dir.kicks, h.model.dir.stashed,
                  sorted(h.results.items()))
    dut._log.info("worst latency in cycles %s", h.latency)
    assert h.latency["CREATE"] <= 3
    assert h.walker.pops > 500
    assert h.model.dir.kicks > 50
    assert h.model.dir.stashed > 10
    assert h.results.get((OP_CREATE, 0, 1), 0) > 10


async def idle_until(h, done, bound=4000):
    """Let cycles pass with no requests until done() holds."""
    for _ in range(bound):
        if done():
            return
        await h.run(iter(()))
    raise AssertionError("walks did not finish")


@cocotb.test()
async def walk_order_cases(dut):
    """Walks within a word, across words, to the window's end, reversed and from a slot."""
    h = await setup(dut, "walk_order_cases")
    r = h.rng
    h.walks_on = True
    h.walker.ready_chance = 1.0
    layouts = {
        (2, BUY): list(range(128, 150)),                  # one word, successive slots
        (2, SELL): [3, 64, 130, 200, 255, 256, 400, 511],  # every word but two, with gaps
        (3, BUY): [(64 * 5 + d) % 512 for d in (0, 1, 63, 64, 511, 448, 300)],
        (3, SELL): [(64 * 5 + d) % 512 for d in (0, 63, 64, 200, 447, 448, 511)],
        (4, BUY): [r.randrange(512) for _ in range(120)],
        (4, SELL): list(range(0, 512, 9)),
    }
    bases = {2: 64 * 16, 3: 64 * (5 - 8 * 3), 4: 64 * 7}

    def build():
        for instrument, base in bases.items():
            yield h.recenter(instrument, base)
        for (instrument, side), slots in layouts.items():
            for slot in dict.fromkeys(slots):
                yield h.create(key_of(instrument, side, slot))

    await h.run(build())
    cases = []
    for (instrument, side), slots in layouts.items():
        for reverse in (0, 1):
            cases.append((instrument, side, reverse, None))
            for from_slot in r.sample(sorted(set(slots)), 3) + [r.randrange(512), slots[0]]:
                cases.append((instrument, side, reverse, from_slot))
    for number, (instrument, side, reverse, from_slot) in enumerate(cases):
        index = number % NUM_WALKS
        h.walker.start(index, instrument, side, reverse, from_slot, bases[instrument])
        if index == NUM_WALKS - 1 or number == len(cases) - 1:
            await idle_until(h, h.walker.finished)
    # Slow consumer with both walks at once
    h.walker.ready_chance = 0.2
    h.walker.start(0, 4, BUY, 0, None, bases[4])
    h.walker.start(1, 4, SELL, 1, None, bases[4])
    await idle_until(h, h.walker.finished)
    dut._log.info("walk pops %d, last entries %d", h.walker.pops, h.walker.lasts)
    assert h.walker.lasts == len(cases) + 2


@cocotb.test()
async def walk_coherence(dut):
    """Levels written, emptied and created around running walks, and a sweep-like consumer."""
    h = await setup(dut, "walk_coherence")
    r = h.rng
    h.walks_on = True
    instrument = 6
    base = 64 * 3

    def build(side, slots):
        for slot in slots:
            if key_of(instrument, side, slot) not in h.model.levels:
                yield h.create(key_of(instrument, side, slot))

    await h.run(h.recenter(instrument, base) for _ in range(1))
    for rounds in range(40):
        side = r.randrange(2)
        await h.run(build(side, r.sample(range(512), 30)))
        h.walker.ready_chance = r.choice([0.1, 0.3, 1.0])
        h.walker.start(0, instrument, side, int(r.random() < 0.3),
                       r.randrange(512) if r.random() < 0.3 else None, base)
        if r.random() < 0.5:
            h.walker.start(1, instrument, side, 0, None, base)

        def churn():
            for _ in range(60):
                live = [k for k in h.model.levels if split_key(k)[:2] == (instrument, side)]
                choice = r.random()
                if choice < 0.3 and live:
                    yield h.write(h.model.levels[r.choice(live)])
                elif choice < 0.55 and live:
                    yield h.remove(r.choice(live))
                elif choice < 0.8:
                    yield h.create(h.random_new_key([instrument]))
                elif live:
                    yield h.find(r.choice(live))

        await h.run(churn(), gap=0.3)
        await idle_until(h, h.walker.finished)

        # Sweep-like consumer: pop the best level, write it, then remove it
        h.walker.ready_chance = 1.0
        h.walker.start(0, instrument, side, 0, None, base)
        h.walker.start(1, instrument, 1 - side, 0, None, base)

        def sweep():
            while True:
                popped = [s for s in h.walker.popped[0] if s is not None]
                done = h.walker.walks[0] is None or h.walker.walks[0]["done"]
                pending = [s for s in popped if key_of(instrument, side, s) in h.model.levels]
                if not pending:
                    if done:
                        return
                    yield h.find(key_of(instrument, side, 0))
                    continue
                key = key_of(instrument, side, pending[0])
                yield h.write(h.model.levels[key])
                yield h.remove(key)

        def one_ahead(index):
            return index != 0 or sum(key_of(instrument, side, s) in h.model.levels
                                     for s in h.walker.popped[0] if s is not None) < 2

        h.walker.popped = [[] for _ in range(NUM_WALKS)]
        h.walker.gate = one_ahead
        await h.run(sweep())
        h.walker.gate = None
        await idle_until(h, h.walker.finished)
    await h.sweep_tob()
    dut._log.info("walk pops %d, last entries %d, walk starts %d, removes of the best level "
                  "known from a walk %d", h.walker.pops, h.walker.lasts, h.walker.restarts,
                  h.known_removes)
    assert h.known_removes > 100


@cocotb.test()
async def back_to_back_removes(dut):
    """Removes on consecutive cycles, on one side and on both, down to the last level of a side,
    next to creates in the same leaf word and with the walk far ahead of them."""
    h = await setup(dut, "back_to_back_removes")
    h.walks_on = True
    h.walker.ready_chance = 1.0
    instrument = 9
    base = 64 * 2
    bids = list(range(140, 200))
    asks = list(range(200, 262))

    def build():
        yield h.recenter(instrument, base)
        for side, slots in ((BUY, bids), (SELL, asks)):
            for slot in slots:
                yield h.create(key_of(instrument, side, slot))

    await h.run(build())

    def popped_live(index, side):
        return [s for s in h.walker.popped[index]
                if s is not None and key_of(instrument, side, s) in h.model.levels]

    def removes_of(plan):
        """Removes of the popped best levels, one per request, in the given side order. A find
        fills in while the walk has nothing popped yet."""
        for side in plan:
            index = 0 if side == BUY else 1
            while not popped_live(index, side):
                yield h.find(key_of(instrument, side, 0))
            yield h.remove(key_of(instrument, side, popped_live(index, side)[0]))

    async def walk_both(ahead):
        h.walker.popped = [[] for _ in range(NUM_WALKS)]
        h.walker.start(0, instrument, BUY, 0, None, base)
        h.walker.start(1, instrument, SELL, 0, None, base)
        sides = (BUY, SELL)
        h.walker.gate = lambda index: len(popped_live(index, sides[index])) < ahead
        for _ in range(40):
            await h.run(iter(()))

    # One side: eight removes of the best bid in a row, with the walk four levels ahead
    await walk_both(4)
    accepts = len(h.remove_accepts)
    known = h.known_removes
    await h.run(removes_of([BUY] * 8))
    gaps = [b - a for a, b in zip(h.remove_accepts[accepts:], h.remove_accepts[accepts + 1:])]
    dut._log.info("one side: accept gaps %s, quick answers %d of 8", gaps,
                  h.known_removes - known)
    assert gaps.count(1) >= 4, f"removes on one side were not taken back to back: {gaps}"
    assert h.known_removes - known == 8, "the walk did not answer every new best bid"

    # Both sides: removes alternate between the best bid and the best ask
    await walk_both(6)
    accepts = len(h.remove_accepts)
    known = h.known_removes
    await h.run(removes_of([BUY, SELL] * 6))
    gaps = [b - a for a, b in zip(h.remove_accepts[accepts:], h.remove_accepts[accepts + 1:])]
    dut._log.info("both sides: accept gaps %s, quick answers %d of 12", gaps,
                  h.known_removes - known)
    assert gaps.count(1) >= 6, f"removes on both sides were not taken back to back: {gaps}"
    assert h.known_removes - known == 12, "the walks did not answer every new best level"

    # The walk far ahead: eight levels popped past the best, then removes of the best levels,
    # and one level ahead of the consumer removed in between, which restarts the walk
    await walk_both(8)
    known = h.known_removes

    def behind_and_ahead():
        yield from removes_of([BUY] * 3)
        ahead_slot = max(s for s in bids if key_of(instrument, BUY, s) in h.model.levels
                         and s not in h.walker.popped[0])
        yield h.remove(key_of(instrument, BUY, ahead_slot))
        yield from removes_of([BUY] * 3)

    restarts = h.walker.restarts
    await h.run(behind_and_ahead())
    dut._log.info("walk ahead: quick answers %d of 6", h.known_removes - known)
    assert h.known_removes - known == 6, "the walk far ahead did not answer the new best"
    assert h.walker.restarts == restarts

    # Removes and creates in one leaf word on consecutive cycles, both orders
    h.walker.gate = None
    best = h.model.top(instrument, BUY)[1]
    span = range(best // 64 * 64, best // 64 * 64 + 64)
    word = [s for s in span if key_of(instrument, BUY, s) in h.model.levels]
    free = [s for s in span if key_of(instrument, BUY, s) not in h.model.levels]

    def same_word():
        yield h.remove(key_of(instrument, BUY, word[0]))
        yield h.create(key_of(instrument, BUY, free[0]))
        yield h.create(key_of(instrument, BUY, free[1]))
        yield h.remove(key_of(instrument, BUY, free[0]))
        yield h.remove(key_of(instrument, BUY, word[1]))
        yield h.create(key_of(instrument, BUY, free[2]))

    await h.run(same_word())
    await h.sweep_tob()

    # Every remaining ask removed back to back, best first, down to an empty side
    await walk_both(8)
    h.walker.gate = None

    def empty_side():
        while True:
            live = popped_live(1, SELL)
            if not live:
                if h.walker.walks[1]["done"] or not any(
                        split_key(k)[:2] == (instrument, SELL) for k in h.model.levels):
                    return
                yield h.find(key_of(instrument, SELL, 0))
                continue
            yield h.remove(key_of(instrument, SELL, live[0]))

    await h.run(empty_side())
    assert not any(split_key(k)[:2] == (instrument, SELL) for k in h.model.levels)
    await h.check_tob(instrument, SELL, (0, 0))
    await idle_until(h, h.walker.finished)
    await h.sweep_tob()
    dut._log.info("removes queued %d, quick answers %d", h.queued, h.known_removes)
    assert h.queued > 20


@cocotb.test()
async def record_behind_remove(dut):
    """Level reads and writes right behind removes of levels that are not the best, and behind
    removes of the best level, which start the search."""
    h = await setup(dut, "record_behind_remove")
    instrument = 5
    base = 64 * 1
    bids = list(range(80, 130))

    def build():
        yield h.recenter(instrument, base)
        for slot in bids:
            yield h.create(key_of(instrument, BUY, slot))

    await h.run(build())

    def level_of(slot):
        return h.model.levels[key_of(instrument, BUY, slot)]

    # Removes of the worst bids, each followed by a read or write of the best bid
    issues = h.issues
    start = h.cycle

    def worst_first():
        for slot in bids[:24]:
            yield h.remove(key_of(instrument, BUY, slot))
            if slot % 2:
                yield h.read(level_of(bids[-1]))
            else:
                yield h.write(level_of(bids[-1]))

    await h.run(worst_first())
    cycles = h.cycle - start
    dut._log.info("24 removes with a record access each: %d issues in %d cycles", h.issues - issues,
                  cycles)
    assert h.issues - issues == 48
    assert cycles <= 24 * 3 + 8, f"record accesses did not follow the removes: {cycles} cycles"

    # Removes of the best bid, which start the search, each followed by a read of another level
    def best_first():
        for slot in reversed(bids[-8:]):
            yield h.remove(key_of(instrument, BUY, slot))
            yield h.read(level_of(bids[30]))

    await h.run(best_first())
    await h.sweep_tob()


# Forwarding paths of the RAM buffers, as signals of the design sampled every cycle
FORWARD_PATHS = {
    "leaf word held beside a read": lambda d: int(d.u_leaf.read.value) and int(d.u_leaf.write_i.value),
    "leaf read from a side buffer": lambda d: int(d.u_leaf.forward_q.value),
    "leaf read from the side not written last": lambda d: int(d.u_leaf.forward_q.value) and int(
        d.u_leaf.forward_side_q.value) != int(d.u_leaf.written_side_q.value),
    "leaf buffer drained before its next write": lambda d: int(d.u_leaf.drain_due_o.value),
    "directory entry held beside a read": lambda d: any(
        int(d.u_dir.table_read.value) >> t & 1 and int(d.u_dir.table_write.value) >> t & 1
        for t in range(2)),
    "directory read from a table buffer": lambda d: any(
        int(t.u_table.forward_q.value) for t in (d.u_dir.g_table[0], d.u_dir.g_table[1])),
    "directory buffer drained before its next write": lambda d: int(d.u_dir.drain_due.value),
    "stash refill read beside its write": lambda d: int(d.u_dir.refill_read.value),
    "remove at its walk's place": lambda d: int(d.u_dir.decide_known.value),
    "remove beside the decide of a remove": lambda d: int(d.u_dir.accept.value) and int(
        d.u_dir.cmd_op_i.value) == OP_REMOVE and int(d.u_dir.decide_remove.value),
}


def count_paths(counts):
    def hook(h):
        for name, probe in FORWARD_PATHS.items():
            if probe(h.dut):
                counts[name] = counts.get(name, 0) + 1
    return hook


def dir_keys_of(h, table, bucket):
    """Live keys held in one bucket of one directory table, from the model."""
    keys = []
    for entry in h.model.dir.tables[table][bucket]:
        if entry is not None:
            keys.append(dir_key(table, entry[0] << 10 | bucket))
    return keys


@cocotb.test()
async def forwarding_paths(dut):
    """Removes, finds, reads and writes aimed back to back at one leaf word, at the two sides of
    one pair, at one directory bucket and at a bucket that a stash entry refills, with and without
    walks that know the removed levels."""
    h = await setup(dut, "forwarding_paths")
    r = h.rng
    counts = {}
    h.on_cycle = count_paths(counts)
    instrument = 12
    base = 64 * 3
    words = [range(64 * 3, 64 * 3 + 64), range(64 * 4, 64 * 4 + 64)]

    def build():
        yield h.recenter(instrument, base)
        for side in (BUY, SELL):
            for word in words:
                for slot in word[::2]:
                    yield h.create(key_of(instrument, side, slot))

    await h.run(build())

    def live_slots(side, word):
        return [s for s in word if key_of(instrument, side, s) in h.model.levels]

    def worst(side, word):
        slots = live_slots(side, word)
        return key_of(instrument, side, slots[0] if side == BUY else slots[-1])

    # One leaf word, then the two sides of the pair in turn, then two words of one side in turn,
    # each remove followed at times by a level read or write of the pair
    def leaf_words():
        plans = [[(BUY, 1)] * 6, [(BUY, 1), (SELL, 1)] * 5, [(SELL, 0), (SELL, 1)] * 5,
                 [(BUY, 0), (SELL, 0), (BUY, 1), (SELL, 1)] * 3]
        for plan in plans:
            for side, word in plan:
                key = worst(side, words[word])
                yield h.remove(key)
                if r.random() < 0.3:
                    other = r.choice(h.live())
                    yield h.read(other[1]) if r.random() < 0.5 else h.write(other[1])

    await h.run(leaf_words())
    await h.sweep_tob()

    # The best levels of both sides removed as the walks pop them, so each remove knows its place
    h.walks_on = True
    h.walker.ready_chance = 1.0
    h.walker.popped = [[] for _ in range(NUM_WALKS)]
    h.walker.start(0, instrument, BUY, 0, None, base)
    h.walker.start(1, instrument, SELL, 0, None, base)

    def popped_live(index, side):
        return [s for s in h.walker.popped[index]
                if s is not None and key_of(instrument, side, s) in h.model.levels]

    h.walker.gate = lambda index: len(popped_live(index, (BUY, SELL)[index])) < 6
    for _ in range(30):
        await h.run(iter(()))

    def known_places():
        for side in [BUY, SELL] * 10:
            index = 0 if side == BUY else 1
            while not popped_live(index, side):
                yield h.find(key_of(instrument, side, 0))
            yield h.remove(key_of(instrument, side, popped_live(index, side)[0]))

    await h.run(known_places())
    h.walker.gate = None
    h.walker.stop(0)
    h.walker.stop(1)
    await h.run(iter(()))
    h.walks_on = False
    await h.sweep_tob()

    # Keys of one table-0 bucket: removes back to back, each followed by a find in the bucket
    target = bucket_of(dir_hash(0, key_of(13, BUY, 50)))
    bucket_keys = [k for k in range(1 << 16) if bucket_of(dir_hash(0, k)) == target]
    bucket_keys = [k for k in bucket_keys if split_key(k)[0] != instrument][:12]

    def one_bucket():
        for key in bucket_keys:
            yield h.create(key)
        for _ in range(3):
            live = [k for k in bucket_keys if k in h.model.levels]
            for key in r.sample(live, len(live)):
                yield h.remove(key)
                if r.random() < 0.5:
                    yield h.find(r.choice(bucket_keys))
            for key in bucket_keys:
                if key not in h.model.levels:
                    yield h.create(key)

    await h.run(one_bucket())
    await h.sweep_tob()

    # Confined keys until the stash holds entries, then removes that refill a bucket from the
    # stash, each followed by a remove of another key of that bucket or of the refilled key
    keys = [k for k in range(1 << 16)
            if bucket_of(dir_hash(0, k)) < 128 and bucket_of(dir_hash(1, k)) < 128]
    keys = [k for k in keys if split_key(k)[0] != instrument]

    def fill():
        for key in r.sample(keys, len(keys)):
            if h.model.dir.stash_count() >= 6:
                return
            if key not in h.model.levels and h.model.dir.can_insert(key):
                yield h.create(key)

    refills = 0
    for _ in range(6):
        await h.run(fill())

        def refill_pairs():
            nonlocal refills
            for entry in list(h.model.dir.stash):
                if entry is None or entry[0] not in h.model.levels:
                    continue
                stashed = entry[0]
                table = r.randrange(2)
                bucket = bucket_of(dir_hash(table, stashed))
                held = dir_keys_of(h, table, bucket)
                if len(held) < 2:
                    continue
                first = held[0]
                yield h.remove(first)
                refills += 1
                second = stashed if r.random() < 0.5 else held[1]
                yield h.remove(second)

        await h.run(refill_pairs())
    await h.sweep_tob()

    dut._log.info("stash refills aimed %d, forwarding paths hit %s", refills,
                  sorted(counts.items()))
    missed = [name for name in FORWARD_PATHS if not counts.get(name)]
    assert not missed, f"forwarding paths never used: {missed}"
    assert refills > 10


@cocotb.test()
async def places_after_kicks(dut):
    """Levels popped by a walk, then creates whose kicks move directory entries, with removes of the
    popped levels queued behind them and after them, which must not use the places the walk found
    before the kicks."""
    h = await setup(dut, "places_after_kicks")
    r = h.rng
    keys = [k for k in range(1 << 16)
            if bucket_of(dir_hash(0, k)) < 128 and bucket_of(dir_hash(1, k)) < 128]
    by_pair = {}
    for key in keys:
        by_pair.setdefault(split_key(key)[:2], []).append(key)
    pairs = sorted(by_pair, key=lambda pair: -len(by_pair[pair]))[:2]
    walked = [key for pair in pairs for key in by_pair[pair]]
    others = [key for key in keys if key not in walked]
    moved = 0
    for round_index in range(8):
        def build():
            for key in walked:
                if key not in h.model.levels and h.model.dir.can_insert(key):
                    yield h.create(key)

        await h.run(build())

        # Both walks pop every level of their pair, so each remove below finds its place
        h.walks_on = True
        h.walker.ready_chance = 1.0
        h.walker.popped = [[] for _ in range(NUM_WALKS)]
        for index, (instrument, side) in enumerate(pairs):
            h.walker.start(index, instrument, side, 0, None, 0)
        await idle_until(h, lambda: all(
            w is not None and w["done"] for w in h.walker.walks))

        kicks = h.model.dir.kicks

        def kick():
            for key in r.sample(others, len(others)):
                if h.model.dir.kicks >= kicks + 40 or h.model.dir.stash_count() >= 7:
                    return
                if key not in h.model.levels and h.model.dir.can_insert(key):
                    yield h.create(key)
                    live = [k for k in walked if k in h.model.levels]
                    if live and round_index % 2 and r.random() < 0.3:
                        yield h.remove(r.choice(live))

        await h.run(kick())
        moved += h.model.dir.kicks - kicks

        def remove_walked():
            for key in r.sample(walked, len(walked)):
                if key in h.model.levels:
                    yield h.remove(key)

        await h.run(remove_walked())
        h.walker.stop(0)
        h.walker.stop(1)
        await h.run(iter(()))
        h.walks_on = False

        def clear_others():
            for key in r.sample(others, len(others)):
                if key in h.model.levels and r.random() < 0.7:
                    yield h.remove(key)

        await h.run(clear_others())

    def check():
        for key in walked + others:
            yield h.find(key)

    await h.run(check())
    await h.sweep_tob()
    dut._log.info("%d levels walked on %s, %d kicks between the walks and the removes",
                  len(walked), pairs, moved)
    assert moved > 100


@cocotb.test()
async def best_removes_overlap(dut):
    """Removes of the best level back to back with no walk to answer them, each followed by a
    level read as a bulk cancel sends them: on one side, on both sides in turn, and with every new
    best in another leaf word. The searches overlap each other and the reads, so a remove and its
    read take at most 4 cycles together."""
    h = await setup(dut, "best_removes_overlap")
    instrument = 12
    base = 768
    reference = 1000

    def slot_of(price):
        return price % WINDOW

    def build(bids, asks):
        for price in bids:
            yield h.create(key_of(instrument, BUY, slot_of(price)))
        for price in asks:
            yield h.create(key_of(instrument, SELL, slot_of(price)))

    def removes_with_reads(plan):
        for side in plan:
            slot = h.model.top(instrument, side)[1]
            yield h.remove(key_of(instrument, side, slot))
            yield h.read(kept_level)

    async def timed(name, plan):
        start = h.cycle
        answers = len(h.answer_cycles)
        await h.run(removes_with_reads(plan))
        cycles = h.answer_cycles[-1] - start
        bound = 4 * len(plan) + 12
        dut._log.info("%s: %d removes of the best level with a read each in %d cycles, bound %d",
                      name, len(plan), cycles, bound)
        assert len(h.answer_cycles) - answers == 2 * len(plan)
        assert cycles <= bound, f"{name}: {cycles} cycles over the bound of {bound}"
        await h.sweep_tob()

    await h.run(iter([h.recenter(instrument, base)]))

    # One level a tick below and above the reference, and a far level on each side that stays
    # for the reads
    await h.run(build([reference - 1 - i for i in range(40)] + [800],
                      [reference + 1 + i for i in range(40)] + [1250]))
    kept_level = h.model.levels[key_of(instrument, BUY, slot_of(800))]
    await timed("one side", [BUY] * 40)
    await timed("the other side", [SELL] * 40)

    await h.run(build([reference - 1 - i for i in range(30)], [reference + 1 + i for i in range(30)]))
    await timed("both sides in turn", [BUY, SELL] * 30)

    # A walk that has popped the levels below the best two. The third removal could take the
    # walk's answer, but searches, because the search of the second is still in flight.
    await h.run(build([reference - 1 - i for i in range(8)], []))
    h.walks_on = True
    h.walker.ready_chance = 1.0
    h.walker.popped = [[] for _ in range(NUM_WALKS)]
    h.walker.start(0, instrument, BUY, 0, slot_of(reference - 3), base)
    h.walker.gate = lambda index: len(h.walker.popped[0]) < 4
    await idle_until(h, lambda: len(h.walker.popped[0]) >= 4)
    known = h.known_removes
    held = []

    def count_held(h):
        d = h.dut
        if int(d.u_pipeline.remove_top.value) and int(d.u_pipeline.s2_known_q.value):
            held.append(int(d.best_pair_busy.value))

    h.on_cycle = count_held
    await timed("behind a walk", [BUY] * 3)
    h.on_cycle = None
    assert h.known_removes == known and held == [1], (
        f"walk answers {h.known_removes - known}, held behind a search {held}")
    h.walker.gate = None
    h.walker.stop(0)
    await h.run(iter(()))
    h.walks_on = False
    await timed("the rest of the walked side", [BUY] * 5)

    # One level in each block, so every search reads the next leaf word
    await h.run(build([999, 959, 895, 831], [1001, 1024, 1088, 1152, 1216]))
    await timed("a new leaf word each time", [BUY, SELL, BUY, SELL, BUY, SELL, BUY, SELL, SELL])
    assert h.model.top(instrument, BUY) == (1, slot_of(800))
    assert h.model.top(instrument, SELL) == (1, slot_of(1250))
    dut._log.info("answers delayed behind a search %d", h.delayed)


@cocotb.test()
async def removes_beside_walks(dut):
    """An uncross across a window of one-lot levels on both sides: each fill pops the best level of
    each side from its walk and removes both, while the walks look up the levels behind them. The
    fills are paced 4 cycles apart, and the remove queue must drain one remove every 2 cycles, so
    that the fills keep their pace. The same removes are then sent as fast as the queue takes them,
    with the walks further ahead."""
    h = await setup(dut, "removes_beside_walks")
    instrument = 3
    base = 1024
    slots = range(96, 96 + 160)

    def build():
        yield h.recenter(instrument, base)
        for slot in slots:
            yield h.create(key_of(instrument, BUY, slot))
            yield h.create(key_of(instrument, SELL, slot))

    def popped_live(index, side):
        return [s for s in h.walker.popped[index]
                if s is not None and key_of(instrument, side, s) in h.model.levels]

    async def walk_both(ahead):
        h.walks_on = True
        h.walker.ready_chance = 1.0
        h.walker.popped = [[] for _ in range(NUM_WALKS)]
        h.walker.start(0, instrument, BUY, 0, None, base)
        h.walker.start(1, instrument, SELL, 0, None, base)
        h.walker.gate = lambda index: len(popped_live(index, (BUY, SELL)[index])) < ahead
        await idle_until(h, lambda: all(len(popped_live(i, s)) >= ahead
                                        for i, s in enumerate((BUY, SELL))))

    def fills(count, pace, starts):
        for _ in range(count):
            while not (popped_live(0, BUY) and popped_live(1, SELL)):
                yield None
            start = h.cycle
            starts.append(start)
            yield h.remove(key_of(instrument, BUY, popped_live(0, BUY)[0]))
            yield h.remove(key_of(instrument, SELL, popped_live(1, SELL)[0]))
            while h.cycle < start + pace:
                yield None

    def drain_gaps(first):
        """Cycles from each remove leaving the queue to the next, while more were queued"""
        pops = [p for p in h.queue_pops if p[0] >= first]
        return [b[0] - a[0] for a, b in zip(pops, pops[1:]) if a[1] > 1]

    async def timed(name, count, pace, ahead):
        await walk_both(ahead)
        starts = []
        first = h.cycle
        queued = h.queued
        await h.run(fills(count, pace, starts))
        gaps = [b - a for a, b in zip(starts, starts[1:])]
        drain = drain_gaps(first)
        mean_fill = (starts[-1] - starts[0]) / (len(starts) - 1)
        mean_drain = sum(drain) / len(drain) if drain else 0.0
        dut._log.info("%s: %d fills, cycles between fills worst %d mean %.2f, %d removes queued, "
                      "cycles between removes leaving the queue %s, mean %.2f", name, count,
                      max(gaps), mean_fill, h.queued - queued,
                      {g: drain.count(g) for g in sorted(set(drain))}, mean_drain)
        h.walker.gate = None
        h.walker.stop(0)
        h.walker.stop(1)
        await h.run(iter(()))
        h.walks_on = False
        return max(gaps), mean_drain

    await h.run(build())
    paced_worst, paced_drain = await timed("paced fills", 64, 4, 2)
    _, queued_drain = await timed("fills back to back", 64, 1, 16)
    await h.sweep_tob()
    assert paced_worst <= 4, f"fills paced 4 apart came up to {paced_worst} apart"
    assert paced_drain <= 2.0 and queued_drain <= 2.0, (
        f"queued removes left at {paced_drain:.2f} and {queued_drain:.2f} cycles each")
