import random

import pytest

from .codes import NUM_PORTS
from .sequencer import Ranks, SequencerError, release_order


def test_rank_rule_at_equal_timestamps():
    streams = {3: [(10, "p3a"), (10, "p3b")], 1: [(10, "p1a")], 5: [(10, "p5a"), (11, "p5b")]}
    events = [(10, "ev")]
    # the event wins the tie, then ports by rank; a released port goes to the back
    assert release_order(streams, events) == ["ev", "p1a", "p3a", "p5a", "p3b", "p5b"]


def test_rank_update():
    ranks = Ranks()
    ranks.released(2)
    assert ranks.rank == [0, 1, 7, 2, 3, 4, 5, 6]
    ranks.released(0)
    assert ranks.rank == [7, 0, 6, 1, 2, 3, 4, 5]


def test_stream_must_be_ordered():
    with pytest.raises(SequencerError):
        release_order({0: [(5, "a"), (4, "b")]}, [])


class CycleSequencer:
    """Cycle-by-cycle release rule, used to check the merge against arrival timing."""

    def __init__(self, arrivals, events, delay):
        self.arrivals = arrivals  # port -> [(cycle, timestamp, key or None for a heartbeat)]
        self.events = events  # [(cycle, timestamp, key)]
        self.delay = delay
        self.ranks = Ranks()
        self.buffers = {p: [] for p in arrivals}
        self.watermark = {p: 0 for p in arrivals}
        self.queue = []
        self.released = []

    def eligible_port(self, port, time_watermark):
        t = self.buffers[port][0][0]
        for other in self.buffers:
            if other == port or self.buffers[other]:
                continue
            wm = self.watermark[other]
            if not (wm > t or (wm == t and self.ranks.rank[other] > self.ranks.rank[port])):
                return False
        return bool(self.queue) or time_watermark > t

    def eligible_event(self):
        t = self.queue[0][0]
        return all(self.buffers[p] or self.watermark[p] >= t for p in self.buffers)

    def run(self, cycles, time_of):
        for cycle in range(cycles):
            for port, items in self.arrivals.items():
                for arrival, timestamp, key in items:
                    if arrival == cycle:
                        self.watermark[port] = timestamp
                        if key is not None:
                            self.buffers[port].append((timestamp, key))
            for arrival, timestamp, key in self.events:
                if arrival == cycle:
                    self.queue.append((timestamp, key))
            time_watermark = time_of(cycle - self.delay)
            heads = [(self.queue[0][0], 0, 0, None)] if self.queue else []
            heads += [(b[0][0], 1, self.ranks.rank[p], p) for p, b in self.buffers.items() if b]
            if not heads:
                continue
            _, _, _, port = min(heads)
            if port is None and self.eligible_event():
                self.released.append(self.queue.pop(0)[1])
            elif port is not None and self.eligible_port(port, time_watermark):
                self.released.append(self.buffers[port].pop(0)[1])
                self.ranks.released(port)
        return self.released


@pytest.mark.parametrize("seed", range(40))
def test_merge_matches_cycle_rule(seed):
    rng = random.Random(seed)
    cycles = 400

    def time_of(cycle):
        return 1000 + cycle * 5 // 2

    arrivals = {}
    for port in range(NUM_PORTS):
        items = []
        cycle = rng.randint(0, 10)
        timestamp = time_of(0)
        while cycle < cycles - 60:
            # coarse stamps repeat across ports, so that ranks matter
            timestamp = max(timestamp, (time_of(cycle) - rng.choice((0, 3, 9))) // 8 * 8)
            key = None if rng.random() < 0.25 else f"p{port}.{len(items)}"
            items.append((cycle, timestamp, key))
            cycle += rng.randint(1, 12)
        items.append((cycles - 50, time_of(cycles) + 100, None))
        arrivals[port] = items
    events = []
    last = 0
    for cycle in sorted(rng.sample(range(cycles - 60), 12)):
        last = max(last, time_of(cycle))
        events.append((cycle, last, f"e{len(events)}"))
    released = CycleSequencer(arrivals, events, delay=2).run(cycles, time_of)
    streams = {p: [(t, k) for _, t, k in items if k is not None] for p, items in arrivals.items()}
    expected = release_order(streams, [(t, k) for _, t, k in events])
    assert len(released) == len(expected)
    assert released == expected
