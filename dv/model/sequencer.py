"""Release order of the fair sequencer and the ingress acceptance rules."""

from dataclasses import dataclass, field

from .codes import NUM_PORTS, Msg
from .layouts import OrderMsg


class SequencerError(AssertionError):
    pass


class Ranks:
    """Port ranks: after reset rank(p) = p, a released port drops to the back."""

    def __init__(self):
        self.rank = list(range(NUM_PORTS))

    def released(self, port):
        old = self.rank[port]
        for other in range(NUM_PORTS):
            if self.rank[other] > old:
                self.rank[other] -= 1
        self.rank[port] = NUM_PORTS - 1


def release_order(port_streams, events, ranks=None):
    """Merge per-port streams and the event queue by (timestamp, class, rank).

    port_streams maps a port to its released messages in arrival order, each a
    (timestamp, key) pair, and events is the event queue as (timestamp, key)
    pairs. Returns the keys in release order. The merge is the order the
    release rule gives once every port has shown enough of its stream, which
    is why it only needs the streams and not their arrival cycles.
    """
    ranks = ranks or Ranks()
    for port, stream in port_streams.items():
        for (before, _), (after, key) in zip(stream, stream[1:]):
            if after < before:
                raise SequencerError(f"port {port} stream goes back in time at {key}")
    for (before, _), (after, key) in zip(events, events[1:]):
        if after < before:
            raise SequencerError(f"event queue goes back in time at {key}")

    position = {port: 0 for port in port_streams}
    event_position = 0
    order = []
    while True:
        best = None
        if event_position < len(events):
            best = (events[event_position][0], 0, 0, None)
        for port, stream in port_streams.items():
            if position[port] < len(stream):
                candidate = (stream[position[port]][0], 1, ranks.rank[port], port)
                if best is None or candidate < best:
                    best = candidate
        if best is None:
            return order
        port = best[3]
        if port is None:
            order.append(events[event_position][1])
            event_position += 1
        else:
            order.append(port_streams[port][position[port]][1])
            position[port] += 1
            ranks.released(port)


@dataclass
class Taken:
    """A message the ingress took, with the cycles of its first and last beat."""

    port: int
    beats: list
    first_cycle: int
    last_cycle: int
    time_at_first: int
    index: int = 0
    keeps: list = None  # tkeep of every beat

    @property
    def payload(self):
        word = 0
        for i, beat in enumerate(self.beats[:4]):
            word |= beat << (64 * i)
        return word

    @property
    def msg(self):
        return OrderMsg.unpack(self.payload)


@dataclass
class IngressTracker:
    """Ingress drop rules for one port, given the join time and the future bound."""

    port: int
    watermark: int = 0
    join_ts: int = None
    future_bound: int = 0
    drops: list = field(default_factory=list)

    def join(self, join_ts):
        self.join_ts = join_ts

    def accept(self, taken):
        """Returns (kept, reason): kept means buffered for release."""
        beats = taken.beats
        if len(beats) != 4:
            return False, "length"
        if taken.keeps is not None and any(keep != 0xFF for keep in taken.keeps):
            return False, "tkeep"
        msg = taken.msg
        if msg.msg_type not in (Msg.NEW_ORDER, Msg.CANCEL, Msg.REPLACE, Msg.MASS_CANCEL, Msg.HEARTBEAT):
            return False, "type"
        if msg.timestamp < self.watermark:
            return False, "regression"
        if self.join_ts is not None and msg.timestamp <= self.join_ts:
            return False, "join"
        if self.future_bound and msg.timestamp > taken.time_at_first + self.future_bound:
            return False, "future"
        self.watermark = msg.timestamp
        if msg.msg_type == Msg.HEARTBEAT:
            return False, "heartbeat"
        return True, ""
