"""Order store tests: every response and the free-head outputs are checked against the model."""

import collections

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import ame_tb
from store_model import (
    BODY_BITS, HANDLE_BITS, NUM_SESSIONS, OP_NAMES, STORE_ALLOC, STORE_FREE, STORE_OWN_FIND,
    STORE_READ, STORE_WRITE, StoreModel,
)

REQUEST_BITS = 3 + HANDLE_BITS + 3 + 3 + 2 * HANDLE_BITS + BODY_BITS
HANDLE_MASK = (1 << HANDLE_BITS) - 1
INIT_LIMIT = 2200
WAIT = "wait"


def request(op, handle=0, session=0, we=(0, 0, 0), next_link=0, prev_link=0, body=0):
    return (op, handle, session, we, next_link, prev_link, body)


def pack(req):
    op, handle, session, we, next_link, prev_link, body = req
    value = op
    for field, bits in ((handle, HANDLE_BITS), (session, 3), (we[0], 1), (we[1], 1),
                        (we[2], 1), (next_link, HANDLE_BITS), (prev_link, HANDLE_BITS),
                        (body, BODY_BITS)):
        value = (value << bits) | field
    return value


def unpack_response(raw):
    body = raw & ((1 << BODY_BITS) - 1)
    raw >>= BODY_BITS
    prev_link = raw & HANDLE_MASK
    raw >>= HANDLE_BITS
    next_link = raw & HANDLE_MASK
    raw >>= HANDLE_BITS
    handle = raw & HANDLE_MASK
    found = raw >> HANDLE_BITS
    return {"found": found, "handle": handle, "next": next_link, "prev": prev_link, "body": body}


class StoreBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = ame_tb.rng(salt)
        self.num_handles = int(dut.NumHandles.value)
        self.model = StoreModel(self.num_handles)
        self.expected = collections.deque()
        self.counts = collections.Counter()
        self.head_checks = 0

    async def start(self):
        dut = self.dut
        dut.req_valid_i.value = 0
        dut.req_i.value = self.rng.getrandbits(REQUEST_BITS)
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

    def _apply(self, req):
        op, handle, session, we, next_link, prev_link, body = req
        model = self.model
        if op == STORE_READ:
            return model.read(handle)
        if op == STORE_WRITE:
            return model.write(handle, *we, next_link, prev_link, body)
        if op == STORE_ALLOC:
            return model.alloc(session)
        if op == STORE_FREE:
            return model.free(handle, session, (next_link, prev_link) if we[1] else None)
        return model.own_find(session, handle)

    def _check_response(self):
        dut = self.dut
        if not int(dut.rsp_valid_o.value):
            return
        assert self.expected, "response without a request"
        req, want = self.expected.popleft()
        got = unpack_response(int(dut.rsp_o.value))
        for field, value in want.items():
            if value is None:
                continue
            assert got[field] == value, (
                f"{OP_NAMES[req[0]]} handle {req[1]} session {req[2]}: {field} {got[field]:#x}, "
                f"model {value:#x}")
        self.counts[(OP_NAMES[req[0]], want["found"])] += 1

    def _check_free_head(self):
        dut = self.dut
        want = self.model.next_alloc()
        avail = int(dut.free_avail_o.value)
        assert avail == (want is not None), f"free_avail_o {avail}, model head {want}"
        if want is not None:
            head = int(dut.free_head_o.value)
            assert head == want, f"free_head_o {head}, model {want}"
        self.head_checks += 1

    async def run(self, source, gap=0.0):
        """Send requests from source() until it returns None.

        source() may return WAIT to hold off until every response is in, as a request that
        depends on an earlier answer must.
        """
        dut = self.dut
        current = None
        exhausted = False
        waiting = False
        while True:
            await FallingEdge(dut.clk_i)
            waiting = waiting and bool(self.expected)
            if current is None and not exhausted and not waiting and self.rng.random() >= gap:
                current = source()
                exhausted = current is None
                waiting = current is WAIT
                if waiting:
                    current = None
            if current is None:
                dut.req_valid_i.value = 0
                dut.req_i.value = self.rng.getrandbits(REQUEST_BITS)
            else:
                dut.req_valid_i.value = 1
                dut.req_i.value = pack(current)
            await ReadOnly()
            self._check_response()
            if current is None and not self.expected:
                self._check_free_head()
            if current is not None and int(dut.req_ready_o.value):
                want = self._apply(current)
                self.expected.append((current, want))
                self.counts[OP_NAMES[current[0]]] += 1
                if current[0] == STORE_FREE and current[3][1]:
                    self.counts["FREE_RELINK"] += 1
                current = None
            if exhausted and not self.expected:
                break
        await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 0

    async def send(self, requests, gap=0.0):
        pending = list(requests)
        pending.reverse()

        def source():
            return pending.pop() if pending else None

        await self.run(source, gap)

    def report(self):
        self.dut._log.info("live %d bump %d free fifo %d, free head checked %d times",
                           self.model.live(), self.model.bump, len(self.model.free_fifo),
                           self.head_checks)
        for name, count in sorted(self.counts.items(), key=str):
            self.dut._log.info("  %s: %d", name, count)


def owned_by(model, session):
    return [h for h, s in model.owner.items() if s == session]


@cocotb.test()
async def alloc_until_full(dut):
    bench = StoreBench(dut, "store-full")
    cycles = await bench.start()
    assert cycles >= 2040 or bench.num_handles < 16384, f"initialisation took {cycles} cycles"
    rng = bench.rng
    count = bench.num_handles
    await bench.send([request(STORE_ALLOC, session=rng.randrange(NUM_SESSIONS))
                      for _ in range(count + 3)])
    assert bench.counts[("ALLOC", 1)] == count
    assert bench.counts[("ALLOC", 0)] == 3
    await bench.send([request(STORE_OWN_FIND, session=s) for s in range(NUM_SESSIONS)])

    # Free everything in a random order, then take it all back in that order
    handles = list(range(count))
    rng.shuffle(handles)
    await bench.send([request(STORE_FREE, handle=h, session=bench.model.owner[h])
                      for h in handles])
    await bench.send([request(STORE_OWN_FIND, session=s) for s in range(NUM_SESSIONS)])
    await bench.send([request(STORE_ALLOC, session=rng.randrange(NUM_SESSIONS))
                      for _ in range(count + 1)])
    assert bench.counts[("ALLOC", 0)] == 4
    bench.report()


@cocotb.test()
async def reuse_order(dut):
    bench = StoreBench(dut, "store-reuse")
    await bench.start()
    rng = bench.rng
    count = bench.num_handles

    # Frees during the bump phase wait behind every never-used handle
    first = min(200, count // 2)
    await bench.send([request(STORE_ALLOC, session=rng.randrange(NUM_SESSIONS))
                      for _ in range(first)])
    early = rng.sample(range(first), first * 3 // 10)
    await bench.send([request(STORE_FREE, handle=h, session=bench.model.owner[h])
                      for h in early], gap=0.3)
    requests = []
    for index in range(count - first + len(early) + 20):
        requests.append(request(STORE_ALLOC, session=rng.randrange(NUM_SESSIONS)))
        if index % 97 == 5:
            requests.append(WAIT)
    requests.reverse()
    await bench.run(lambda: requests.pop() if requests else None)
    bench.report()
    assert bench.counts[("ALLOC", 0)] == 20


@cocotb.test()
async def fields(dut):
    bench = StoreBench(dut, "store-fields")
    await bench.start()
    rng = bench.rng
    hot = list(range(min(64, bench.num_handles)))
    await bench.send([request(STORE_ALLOC, session=rng.randrange(NUM_SESSIONS)) for _ in hot])
    requests = []
    for _ in range(6000):
        handle = rng.choice(hot)
        if rng.random() < 0.5:
            we = (rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1))
            requests.append(request(STORE_WRITE, handle=handle, we=we,
                                    next_link=rng.getrandbits(HANDLE_BITS),
                                    prev_link=rng.getrandbits(HANDLE_BITS),
                                    body=rng.getrandbits(BODY_BITS)))
        else:
            requests.append(request(STORE_READ, handle=handle))
    await bench.send(requests, gap=0.1)
    bench.report()


@cocotb.test()
async def random_mixed(dut):
    bench = StoreBench(dut, "store-mixed")
    await bench.start()
    rng = bench.rng
    model = bench.model
    steps = [0]
    follow = []

    def source():
        steps[0] += 1
        if steps[0] > 40000:
            return None
        # Cancel-all walk: find, then free what was found
        if follow:
            return follow.pop(0)
        roll = rng.random()
        live = model.recent()
        if roll < 0.25 and live:
            handle = rng.choice(live)
            return request(STORE_WRITE, handle=handle,
                           we=(rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1)),
                           next_link=rng.getrandbits(HANDLE_BITS),
                           prev_link=rng.getrandbits(HANDLE_BITS),
                           body=rng.getrandbits(BODY_BITS))
        if roll < 0.45 and live:
            return request(STORE_READ, handle=rng.choice(live))
        if roll < 0.6 and live:
            handle = rng.choice(live)
            # Half of these frees also write the prev link of another live order, then read it
            others = [h for h in live if h != handle]
            if others and rng.random() < 0.5:
                target = rng.choice(others)
                follow.append(request(STORE_READ, handle=target))
                return request(STORE_FREE, handle=handle, session=model.owner[handle],
                               we=(0, 1, 0), next_link=target,
                               prev_link=rng.getrandbits(HANDLE_BITS))
            return request(STORE_FREE, handle=handle, session=model.owner[handle])
        if roll < 0.85:
            if model.live() > bench.num_handles - 8 and live:
                handle = rng.choice(live)
                return request(STORE_FREE, handle=handle, session=model.owner[handle])
            return request(STORE_ALLOC, session=rng.randrange(NUM_SESSIONS))
        session = rng.randrange(NUM_SESSIONS)
        if roll < 0.9:
            owned = owned_by(model, session)
            if owned:
                lowest = min(owned)
                follow.extend([request(STORE_FREE, handle=lowest, session=session),
                               request(STORE_OWN_FIND, session=session)])
        if roll < 0.95:
            # A lower bound just above, at or below an owned handle, so the
            # bound's own word is empty above it as often as not
            owned = owned_by(model, session)
            if owned:
                bound = (rng.choice(owned) + rng.choice((-1, 0, 1))) % bench.num_handles
            else:
                bound = rng.randrange(bench.num_handles)
            return request(STORE_OWN_FIND, handle=bound, session=session)
        return request(STORE_OWN_FIND, session=session)

    await bench.run(source, gap=0.1)
    bench.report()
    assert bench.counts[("OWN_FIND", 1)] > 1000
    assert bench.counts[("FREE", 1)] > 3000
    assert bench.counts["FREE_RELINK"] > 1000
