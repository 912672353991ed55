"""ame_level_index against lx_model under random and directed request streams."""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

import ame_tb
from lx_model import (BUY, NUM_INSTR, NUM_LEVELS, OP_CREATE, OP_FIND, OP_NAMES, OP_READ,
                      OP_RECENTER, OP_REMOVE, OP_WRITE, SELL, LevelIndex, bucket_of, dir_hash,
                      key_of, rec_pack, split_key)

INIT_BOUND = 1100
OP_NEXT = 6  # next-level request, on its own port
M32 = (1 << 32) - 1


def pack_req(op, key=0, level=0, rec=0, new_base=0, old_base=0):
    value = op
    for width, field in ((16, key), (12, level), (108, rec), (32, new_base & M32),
                         (32, old_base & M32)):
        value = (value << width) | (field & ((1 << width) - 1))
    return value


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
        self.next_expected = deque()
        self.next_accept_cycles = deque()
        self.next_answered = 0
        self.base = [0] * NUM_INSTR
        self.cycle = 0
        self.accepted = 0
        self.answered = 0
        self.tob_checks = 0
        self.results = {}
        self.accept_cycles = deque()
        self.latency = {}

    async def reset(self):
        dut = self.dut
        dut.req_valid_i.value = 0
        dut.req_i.value = 0
        dut.next_valid_i.value = 0
        dut.next_key_i.value = 0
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
        latency = 3
        if (op == OP_REMOVE and self.model.top(instrument, side)[1] == slot
                and not self.model.answer_known(instrument, side, slot)):
            latency = None
        answer = self.model.apply(op, key, level, rec, new_base, old_base)
        if latency is None:
            valid, best, _ = self.model.top(instrument, side)
            latency = 4 if not valid else 7 if best >> 6 == slot >> 6 else 10
        pairs = []
        if op in (OP_CREATE, OP_REMOVE):
            pairs = [(instrument, side)]
        elif op == OP_RECENTER:
            pairs = [(instrument, BUY), (instrument, SELL)]
            if answer[0]:
                self.base[instrument] = new_base
        tops = [(i, s, self.model.top(i, s)) for i, s in pairs]
        self.expected.append((op, key, level, answer, tops, latency))
        self.results.setdefault((op, answer[0], answer[1]), 0)
        self.results[(op, answer[0], answer[1])] += 1
        return pack_req(op, key, level, rec, new_base, old_base), answer

    def issue_next(self, key):
        """Next-level request on its own port, applied to the model in issue order."""
        instrument, side, slot = split_key(key)
        answer = self.model.next_level(key)
        best = self.model.next_after(instrument, side, slot)
        latency = 4 if best is None else 8 if best >> 6 == slot >> 6 else 11
        self.next_expected.append((key, answer, latency))
        self.results.setdefault((OP_NEXT, answer[0], 0), 0)
        self.results[(OP_NEXT, answer[0], 0)] += 1
        return ("next", key)

    async def check_next_response(self):
        dut = self.dut
        if not int(dut.next_rsp_valid_o.value):
            return
        assert self.next_expected, f"next-level answer without a request at cycle {self.cycle}"
        key, answer, expect_latency = self.next_expected.popleft()
        latency = self.cycle - self.next_accept_cycles.popleft()
        assert latency == expect_latency, (
            f"NEXT key {key:#06x} answered after {latency} cycles, expected {expect_latency}")
        got = (int(dut.next_rsp_found_o.value), int(dut.next_rsp_level_o.value),
               int(dut.next_rsp_rec_o.value))
        for name, want, have in zip(("found", "level", "rec"), answer, got):
            assert want is None or want == have, (
                f"NEXT key {key:#06x}: {name} {have:#x} expected {want:#x} at cycle {self.cycle}")
        self.next_answered += 1

    async def check_tob(self, instrument, side, expect):
        dut = self.dut
        dut.tob_instr_i.value = instrument
        dut.tob_side_i.value = side
        await Timer(20, unit="ps")
        got = (int(dut.tob_valid_o.value), int(dut.tob_slot_o.value), int(dut.tob_level_o.value))
        if not expect[0]:
            got = (got[0], 0, 0)
        assert got == expect, (
            f"top of book ({instrument},{side}) got {got} expected {expect} at cycle {self.cycle}")
        self.tob_checks += 1

    async def check_response(self):
        dut = self.dut
        if not int(dut.rsp_valid_o.value):
            return
        assert self.expected, f"response without a request at cycle {self.cycle}"
        op, key, level, answer, tops, expect_latency = self.expected.popleft()
        latency = self.cycle - self.accept_cycles.popleft()
        assert latency == expect_latency, (
            f"{OP_NAMES[op]} key {key:#06x} answered after {latency} cycles, expected "
            f"{expect_latency}")
        self.latency[OP_NAMES[op]] = max(self.latency.get(OP_NAMES[op], 0), latency)
        got = unpack_rsp(int(dut.rsp_o.value))
        for name, want, have in zip(("ok", "full", "level", "rec"), answer, got):
            assert want is None or want == have, (
                f"{OP_NAMES[op]} key {key:#06x} level {level}: {name} {have:#x} expected "
                f"{want:#x} at cycle {self.cycle}")
        self.answered += 1
        for instrument, side, expect in tops:
            await self.check_tob(instrument, side, expect)

    async def run(self, requests, gap=0.0, drain_bound=64):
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
            await self.check_next_response()
            await self.check_response()
            if taken:
                driven = None
                self.accepted += 1
            if driven is None and not exhausted:
                if gap and self.rng.random() < gap:
                    dut.req_valid_i.value = 0
                else:
                    try:
                        driven = next(source)
                    except StopIteration:
                        exhausted = True
            dut.req_valid_i.value = 0
            dut.next_valid_i.value = 0
            if driven is None:
                if exhausted and not self.expected and not self.next_expected:
                    break
                if exhausted:
                    idle += 1
                    assert idle < drain_bound, "answers missing after the last request"
                taken = False
            elif isinstance(driven, tuple):
                dut.next_valid_i.value = 1
                dut.next_key_i.value = driven[1]
                await Timer(1, unit="ps")
                taken = bool(int(dut.next_ready_o.value))
                if taken:
                    self.next_accept_cycles.append(self.cycle)
            else:
                dut.req_valid_i.value = 1
                dut.req_i.value = driven
                taken = bool(int(dut.req_ready_o.value))
                if taken:
                    self.accept_cycles.append(self.cycle)
        dut.req_valid_i.value = 0
        dut.next_valid_i.value = 0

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
        return self.issue(OP_RECENTER, key_of(instrument, 0, 0), new_base=new_base,
                          old_base=self.base[instrument])[0]

    def random_new_key(self, instruments):
        r = self.rng
        while True:
            key = key_of(r.choice(instruments), r.randrange(2), r.randrange(512))
            if key not in self.model.levels:
                return key

    def top_key(self, key):
        instrument, side, _ = split_key(key)
        valid, slot, _ = self.model.top(instrument, side)
        return key_of(instrument, side, slot) if valid else key


def random_stream(h, count, instruments, weights, max_live=NUM_LEVELS):
    r = h.rng
    ops = [OP_FIND, OP_CREATE, OP_REMOVE, OP_READ, OP_WRITE, OP_RECENTER]
    for _ in range(count):
        live = h.live()
        if live and r.random() < 0.15:
            key = r.choice(live)[0]
            yield h.issue_next(h.top_key(key) if r.random() < 0.6 else key)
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
    await h.run(random_stream(h, 3000, instruments, [3, 4, 3, 2, 2, 2], max_live=24), gap=0.2)
    await h.run(random_stream(h, 3000, instruments, [2, 4, 4, 2, 1, 1]))
    await h.sweep_tob()
    dut._log.info("answers %d, top-of-book checks %d, results %s", h.answered, h.tob_checks,
                  sorted(h.results.items()))
    dut._log.info("worst latency in cycles %s", h.latency)
    assert all(h.latency[name] <= 3 for name in ("FIND", "CREATE", "READ", "WRITE", "RECENTER"))
    assert h.latency["REMOVE"] <= 10
    assert h.results.get((OP_NEXT, 1, 0), 0) > 100 and h.results.get((OP_NEXT, 0, 0), 0) > 20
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
            # Half the removals follow a next-level request about the same slot, as in a sweep
            for side in (BUY, SELL):
                while h.model.pair_slots(instrument, side):
                    valid, slot, _ = h.model.top(instrument, side)
                    if r.random() < 0.5:
                        yield h.issue_next(key_of(instrument, side, slot))
                        best = h.model.next_after(instrument, side, slot)
                        if best is not None and r.random() < 0.5:
                            yield h.issue_next(key_of(instrument, side, best))
                    yield h.remove(key_of(instrument, side, slot))

    await h.run(stream())
    await h.sweep_tob()
    assert h.tob_checks > 700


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

    def stream():
        for _ in range(8000):
            live = h.live()
            choice = r.random()
            if live and choice < 0.08:
                yield h.remove(r.choice(live)[0])
            elif live and choice < 0.15:
                yield h.find(r.choice(live)[0])
            else:
                yield h.create(r.choice([k for k in keys if k not in h.model.levels]))

    await h.run(stream())
    await h.sweep_tob()
    dut._log.info("kicks %d, stashed %d, results %s", h.model.dir.kicks, h.model.dir.stashed,
                  sorted(h.results.items()))
    dut._log.info("worst latency in cycles %s", h.latency)
    assert h.latency["CREATE"] <= 3
    assert h.model.dir.kicks > 50
    assert h.model.dir.stashed > 10
    assert h.results.get((OP_CREATE, 0, 1), 0) > 10
