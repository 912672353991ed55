"""Release order of the fair sequencer, computed from the streams alone.

Once every message of every port is known, the release rule reduces to a
merge: the next release is the head with the smallest (timestamp, class, rank),
where the internal class wins ties and ranks rotate after each port release.
"""

NUM_PORTS = 8
EVENT_CLASS = 0
PORT_CLASS = 1


def merge(port_streams, events=()):
    """Release order of port messages and internal events.

    port_streams: one list of (timestamp, tag) per port, in stream order.
    events: (timestamp, tag) in queue order.
    Returns a list of ("event", tag) and ("port", port, tag).
    """
    ranks = list(range(NUM_PORTS))
    position = [0] * NUM_PORTS
    event_position = 0
    events = list(events)
    order = []
    while True:
        best = None
        if event_position < len(events):
            best = (events[event_position][0], EVENT_CLASS, 0, None)
        for port, stream in enumerate(port_streams):
            if position[port] < len(stream):
                key = (stream[position[port]][0], PORT_CLASS, ranks[port], port)
                if best is None or key < best:
                    best = key
        if best is None:
            return order
        if best[1] == EVENT_CLASS:
            order.append(("event", events[event_position][1]))
            event_position += 1
            continue
        port = best[3]
        order.append(("port", port, port_streams[port][position[port]][1]))
        position[port] += 1
        released_rank = ranks[port]
        for other in range(NUM_PORTS):
            if ranks[other] > released_rank:
                ranks[other] -= 1
        ranks[port] = NUM_PORTS - 1


MIN_TICK_INTERVAL = 1024


def effective_interval(value):
    """The interval the timer runs at for a TICK_INTERVAL value."""
    return MIN_TICK_INTERVAL if 0 < value < MIN_TICK_INTERVAL else value


def tick_stamps(interval, set_time, times):
    """Tick stamps for a time sequence, one tick per crossing of multiples.

    The first tick is the first multiple strictly above set_time. At each
    later time, if one or more multiples lie in (last tick, time], one tick
    is stamped at the largest of them.
    """
    if interval == 0:
        return []
    last = (set_time // interval) * interval
    stamps = []
    for now in times:
        largest = (now // interval) * interval
        if largest > last:
            stamps.append(largest)
            last = largest
    return stamps
