"""Order-ID map tests: every response is checked against the reference model."""

import collections

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import ame_tb
from map_model import (
    MAP_DELETE_HANDLE, MAP_DELETE_KEY, MAP_INSERT, MAP_KICK, MAP_LOOKUP, MAP_OK, NUM_BUCKETS,
    OP_NAMES, STATUS_NAMES, TAG_BITS, MapModel, bucket_of, key_in_bucket,
)

HANDLE_BITS = 14
KEY_BITS = 35
INIT_LIMIT = 2200
NUM_HANDLES = 1 << HANDLE_BITS


def pack_request(op, key, handle):
    return (op << (KEY_BITS + HANDLE_BITS)) | (key << HANDLE_BITS) | handle


class MapBench:
    """Drives requests one at a time and checks responses in order."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = ame_tb.rng(salt)
        self.model = MapModel(kick_steps=int(dut.KickSteps.value))
        self.expected = collections.deque()
        self.counts = collections.Counter()
        self.last_key = 0
        self.observer = None

    async def start(self):
        dut = self.dut
        dut.req_valid_i.value = 0
        dut.req_i.value = self.rng.getrandbits(49)
        await ame_tb.start(dut)
        cycles = 0
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.init_done_o.value):
                break
            assert not int(dut.req_ready_o.value), "ready before the initialisation pass ended"
            cycles += 1
            assert cycles < INIT_LIMIT, "initialisation pass did not end"
        return cycles

    def _check_response(self):
        dut = self.dut
        if not int(dut.rsp_valid_o.value):
            return
        assert self.expected, "response without a request"
        op, key, handle, want = self.expected.popleft()
        raw = int(dut.rsp_o.value)
        got = (raw >> HANDLE_BITS, raw & (NUM_HANDLES - 1))
        assert got == want, (
            f"{OP_NAMES[op]} key {key:#x} handle {handle}: got {STATUS_NAMES[got[0]]} "
            f"{got[1]}, model {STATUS_NAMES[want[0]]} {want[1]}")
        self.counts[(OP_NAMES[op], STATUS_NAMES[want[0]])] += 1

    async def run(self, source, gap=0.0):
        """Send requests from source() until it returns None, then wait for the responses."""
        dut = self.dut
        current = None
        exhausted = False
        while True:
            await FallingEdge(dut.clk_i)
            if current is None and not exhausted and self.rng.random() >= gap:
                current = source()
                exhausted = current is None
            if current is None:
                dut.req_valid_i.value = 0
                dut.req_i.value = self.rng.getrandbits(49)
            else:
                dut.req_valid_i.value = 1
                dut.req_i.value = pack_request(*current)
            await ReadOnly()
            self._check_response()
            if current is not None and int(dut.req_ready_o.value):
                op, key, handle = current
                result = self.model.request(op, key, handle)
                self.expected.append((op, key, handle, result))
                self.counts[OP_NAMES[op]] += 1
                self.last_key = key
                if self.observer is not None:
                    self.observer(op, key, handle, result)
                current = None
            if exhausted and not self.expected:
                break
        await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 0

    async def send(self, requests, gap=0.0):
        pending = list(requests)
        pending.reverse()
        await self.run(lambda: pending.pop() if pending else None, gap)

    def report(self):
        model = self.model
        self.dut._log.info("live %d stash %d evictions %d placements %d moved %d",
                           model.live(), model.stash_count(), model.evictions,
                           model.placements, len(model.moved))
        for name, count in sorted(self.counts.items(), key=str):
            self.dut._log.info("  %s: %d", name, count)


class HandleSet:
    """Live handles with constant-time add, remove and random choice."""

    def __init__(self):
        self.items = []
        self.index = {}

    def add(self, handle):
        if handle not in self.index:
            self.index[handle] = len(self.items)
            self.items.append(handle)

    def remove(self, handle):
        position = self.index.pop(handle)
        last = self.items.pop()
        if position < len(self.items):
            self.items[position] = last
            self.index[last] = position

    def __contains__(self, handle):
        return handle in self.index

    def __len__(self):
        return len(self.items)


class Traffic:
    """Random requests over a key pool, keeping handles unique among live entries."""

    def __init__(self, bench, keys, weights, kick_every=None, nearby=0.2):
        self.bench = bench
        self.nearby = nearby
        self.rng = bench.rng
        self.keys = keys
        self.weights = weights
        self.kick_every = kick_every
        self.since_kick = 0
        self.live = HandleSet()
        self.live_keys = []
        for key in bench.model.where:
            self.live.add(bench.model.handle_of(key))
            self.live_keys.append(key)
        self.free = [h for h in range(NUM_HANDLES) if h not in self.live]
        self.rng.shuffle(self.free)
        bench.observer = self.observe

    def observe(self, op, key, handle, result):
        status, result_handle = result
        if op == MAP_INSERT:
            if status == MAP_OK:
                self.live.add(handle)
                self.live_keys.append(key)
            else:
                self.free.append(handle)
        elif op in (MAP_DELETE_KEY, MAP_DELETE_HANDLE) and status == MAP_OK:
            self.live.remove(result_handle)
            self.free.insert(0, result_handle)

    def _live_handle(self):
        moved = self.bench.model.moved
        choice = None
        for _ in range(6):
            choice = self.rng.choice(self.live.items)
            if choice in moved:
                break
        return choice

    def _key(self):
        model = self.bench.model
        roll = self.rng.random()
        if roll < 0.25 and self.live_keys:
            key = self.rng.choice(self.live_keys[-3000:])
            if model.handle_of(key) is not None:
                return key
        if roll < 0.35:
            return self.bench.last_key
        if roll < 0.35 + self.nearby:
            # Same bucket of one table as the request just sent
            table = self.rng.randrange(3)
            bucket = bucket_of(table, self.bench.last_key)
            return key_in_bucket(table, bucket, self.rng.getrandbits(TAG_BITS))
        return self.rng.choice(self.keys)

    def __call__(self):
        self.since_kick += 1
        if self.kick_every is not None and self.since_kick >= self.kick_every:
            self.since_kick = 0
            return (MAP_KICK, self.rng.getrandbits(KEY_BITS), self.rng.getrandbits(HANDLE_BITS))
        op = self.rng.choices([MAP_LOOKUP, MAP_INSERT, MAP_DELETE_KEY, MAP_DELETE_HANDLE,
                               MAP_KICK], self.weights)[0]
        if op == MAP_DELETE_HANDLE and len(self.live):
            return (op, self.rng.getrandbits(KEY_BITS), self._live_handle())
        if op == MAP_DELETE_HANDLE:
            op = MAP_LOOKUP
        key = self._key()
        if op == MAP_INSERT and self.free:
            return (op, key, self.free.pop())
        if op == MAP_INSERT:
            op = MAP_LOOKUP
        return (op, key, self.rng.getrandbits(HANDLE_BITS))


def hot_keys(rng, count):
    """Keys that crowd a few buckets of every table.

    Table 0 gets four buckets through the inverse hash, and a key is kept only if its
    table 1 and table 2 buckets are among 128 chosen ones, so the pool overflows its
    candidate slots and reaches the stash.
    """
    hot0 = [rng.randrange(NUM_BUCKETS) for _ in range(4)]
    hot1 = set(rng.sample(range(NUM_BUCKETS), 128))
    hot2 = set(rng.sample(range(NUM_BUCKETS), 128))
    keys = []
    while len(keys) < count:
        key = key_in_bucket(0, rng.choice(hot0), rng.getrandbits(TAG_BITS))
        if bucket_of(1, key) in hot1 and bucket_of(2, key) in hot2:
            keys.append(key)
    return keys


@cocotb.test()
async def init_pass(dut):
    bench = MapBench(dut, "map-init")
    cycles = await bench.start()
    assert cycles >= 2040, f"initialisation took only {cycles} cycles"
    # Every bucket must read empty, whatever the RAMs held before
    probes = [(MAP_LOOKUP, bench.rng.getrandbits(KEY_BITS), 0) for _ in range(400)]
    await bench.send(probes)
    assert bench.counts[("LOOKUP", "MISS")] == 400


@cocotb.test()
async def directed_duplicates(dut):
    bench = MapBench(dut, "map-dup")
    await bench.start()
    rng = bench.rng
    key = (3 << 32) | 0x1234
    other = key_in_bucket(0, bucket_of(0, key), rng.getrandbits(TAG_BITS))
    await bench.send([
        (MAP_INSERT, key, 10),
        (MAP_INSERT, key, 11),
        (MAP_LOOKUP, key, 0),
        (MAP_INSERT, other, 12),
        (MAP_INSERT, other, 13),
        (MAP_DELETE_KEY, key, 0),
        (MAP_INSERT, key, 14),
        (MAP_LOOKUP, key, 0),
        (MAP_DELETE_HANDLE, 0, 14),
        (MAP_LOOKUP, key, 0),
        (MAP_DELETE_KEY, key, 0),
        (MAP_LOOKUP, other, 0),
    ])
    assert bench.counts[("INSERT", "DUP")] == 2
    assert bench.counts[("DELETE_KEY", "MISS")] == 1

    # Fill one table-0 bucket and its neighbours' ways until the stash is used, then kick
    keys = [key_in_bucket(0, 5, rng.getrandbits(TAG_BITS)) for _ in range(40)]
    requests = []
    for index, item in enumerate(keys):
        requests.append((MAP_INSERT, item, 100 + index))
        requests.append((MAP_INSERT, item, 200 + index))
    requests += [(MAP_LOOKUP, item, 0) for item in keys]
    requests += [(MAP_KICK, 0, 0)] * 20
    requests += [(MAP_DELETE_HANDLE, 0, 100 + index) for index in range(0, 40, 3)]
    requests += [(MAP_LOOKUP, item, 0) for item in keys]
    await bench.send(requests)
    bench.report()


@cocotb.test()
async def random_hazards(dut):
    bench = MapBench(dut, "map-random")
    await bench.start()
    keys = hot_keys(bench.rng, 900)

    # Grow the crowded pool until the stash overflows, then churn
    for weights, nearby, requests in (([10, 60, 5, 5, 5], 0.02, 8000),
                                      ([25, 30, 12, 13, 20], 0.2, 24000)):
        traffic = Traffic(bench, keys, weights, nearby=nearby)
        count = [0]

        def source():
            count[0] += 1
            return traffic() if count[0] <= requests else None

        await bench.run(source, gap=0.15)
        bench.report()
    assert bench.model.evictions > 50, "too few evictions to exercise kicks"
    assert bench.counts[("INSERT", "FULL")] > 0, "the stash never filled"
    assert bench.counts[("INSERT", "DUP")] > 100
    assert bench.counts[("DELETE_HANDLE", "OK")] > 500


@cocotb.test()
async def near_full(dut):
    bench = MapBench(dut, "map-full")
    await bench.start()
    rng = bench.rng
    model = bench.model

    # Fill with random keys, one kick after every insert as the book engine does
    handles = list(range(NUM_HANDLES))
    rng.shuffle(handles)
    state = {"kick": False}

    def fill():
        if state["kick"]:
            state["kick"] = False
            return (MAP_KICK, 0, 0)
        if model.live() >= NUM_HANDLES:
            return None
        key = rng.getrandbits(KEY_BITS)
        if model.handle_of(key) is not None:
            return (MAP_LOOKUP, key, 0)
        state["kick"] = True
        return (MAP_INSERT, key, handles[-1])

    def used(op, key, handle, result):
        if op == MAP_INSERT and result[0] == MAP_OK:
            handles.pop()

    bench.observer = used
    await bench.run(fill)
    bench.report()
    assert model.live() == NUM_HANDLES
    dut._log.info("fill: %d inserts refused with MAP_FULL", bench.counts[("INSERT", "FULL")])

    # Churn on the full map: inserts beyond capacity, deletes by handle of moved entries,
    # and back-to-back requests on the same buckets
    keys = [rng.getrandbits(KEY_BITS) for _ in range(4000)]
    traffic = Traffic(bench, keys, [25, 30, 15, 20, 10], kick_every=4)
    count = [0]

    def churn():
        count[0] += 1
        return traffic() if count[0] <= 20000 else None

    await bench.run(churn, gap=0.1)
    bench.report()
    assert len(model.moved) > 100
    assert bench.counts[("DELETE_HANDLE", "OK")] > 1000
    # The final state must agree entry by entry
    await bench.send([(MAP_LOOKUP, key, 0) for key in list(model.where)[:3000]])
    assert bench.counts[("INSERT", "FULL")] > 0, "the map never reported full"
    await ClockCycles(dut.clk_i, 4)
