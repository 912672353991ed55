"""Session stage tests: directed checks, and random streams against the model."""

import cocotb
from cocotb.triggers import FallingEdge

import ame_tb
from session_model import (
    CMD_INSTR_STATE, CMD_KILL_SESSION, CMD_UNKILL_SESSION, EV_JOURNAL_STALL, EV_PORT_DEAD,
    EV_PORT_DOWN, EV_PORT_UP, EV_SLOW_CONSUMER, EV_TICK, EVENT_CODES, MSG_CANCEL,
    MSG_MASS_CANCEL, MSG_NEW_ORDER, MSG_REPLACE, ORD_MARKET, RSN_BAD_FIELD,
    RSN_DISCONNECT, RSN_FEATURE_ABSENT, RSN_NONE, RSN_SEQ_DUPLICATE,
    RSN_SEQ_GAP, RSN_SESSION_DISABLED, RSN_SESSION_KILL, RSN_SESSION_KILLED,
    RSN_THROTTLED, RSN_ZERO_QTY, TIF_FOK, TIF_IOC, TIF_RSVD, BookReq, OrderMsg,
    SessionModel, event_item, order_item, reason_name, session_cfg,
)

IDLE_AFTER = 20


def feat_iceberg(dut):
    return bool(int(dut.FeatIceberg.value))


class Stream:
    """Builds a list of sequenced items with gseq numbers in order."""

    def __init__(self):
        self.items = []
        self.expect = []
        self.timestamp = 1000

    def _add(self, item, expect):
        self.items.append(item)
        self.expect.append(expect)
        return item

    def order(self, port, seq, expect=None, step=1, **fields):
        self.timestamp = fields.pop("timestamp", self.timestamp + step)
        fields.setdefault("instrument", port)
        fields.setdefault("clordid", len(self.items) + 1)
        fields.setdefault("price", 100)
        msg = OrderMsg(timestamp=self.timestamp, session_seq=seq, **fields)
        return self._add(order_item(len(self.items) + 1, port, msg), expect)

    def event(self, code, session, arg=0, expect=None):
        item = event_item(len(self.items) + 1, code, session, arg=arg,
                          timestamp=self.timestamp)
        return self._add(item, expect)

    def port_up(self, session, cfg=0):
        return self.event(EV_PORT_UP, session, arg=cfg)


async def run_stream(dut, items, *, in_valid_prob=1.0, out_ready_prob=1.0, salt="stream",
                     model=None):
    """Drive items through the DUT and check every output against the model.

    Returns the list of (verdict, mass_cancel, cancel_reason, cfg) the DUT gave.
    Inputs change at the falling edge, and both in_ready_o and out_valid_o come
    from flops, so what is seen there holds for the next rising edge.
    """
    rng = ame_tb.rng(salt)
    model = model or SessionModel(feat_iceberg=feat_iceberg(dut))
    expected = [model.step(item) for item in items]
    expected_rejects = sum(1 for item, e in zip(items, expected)
                           if not item.is_event and e[0] != RSN_NONE)
    got = []
    rejects = 0
    index = 0
    holding = False
    idle = 0

    while idle < IDLE_AFTER:
        await FallingEdge(dut.clk_i)
        rejects += int(dut.reject_o.value)

        # Output side
        ready = rng.random() < out_ready_prob
        dut.out_ready_i.value = int(ready)
        if int(dut.out_valid_o.value) and ready:
            request = BookReq.unpack(int(dut.out_o.value))
            position = len(got)
            assert position < len(items), f"extra output {request}"
            assert request.item == items[position], (
                f"item {position}: got {request.item} expected {items[position]}")
            result = (request.verdict, request.mass_cancel, request.cancel_reason, request.cfg)
            want = expected[position]
            assert result == want, (
                f"item {position} ({'event' if items[position].is_event else 'order'} "
                f"port {items[position].port}): got verdict {reason_name(result[0])} "
                f"mass {result[1]} reason {reason_name(result[2])} cfg {result[3]:#x}, "
                f"model {reason_name(want[0])} mass {want[1]} reason {reason_name(want[2])} "
                f"cfg {want[3]:#x}")
            got.append(result)

        # Input side
        if holding or (index < len(items) and rng.random() < in_valid_prob):
            holding = True
            dut.in_valid_i.value = 1
            dut.in_i.value = items[index].pack()
            if int(dut.in_ready_o.value):
                index += 1
                holding = False
        else:
            dut.in_valid_i.value = 0
            dut.in_i.value = rng.getrandbits(324)

        if index == len(items) and len(got) == len(items) and not holding:
            idle += 1

    dut.in_valid_i.value = 0
    assert len(got) == len(items), f"{len(got)} outputs for {len(items)} inputs"
    assert rejects == expected_rejects, f"{rejects} reject pulses, model {expected_rejects}"
    return got


def check_directed(stream, got):
    for position, (want, result) in enumerate(zip(stream.expect, got)):
        if want is None:
            continue
        verdict = result[0]
        if isinstance(want, tuple):
            assert result[:3] == want, f"item {position}: got {result[:3]}, written {want}"
        else:
            assert verdict == want, (
                f"item {position}: got {reason_name(verdict)}, written {reason_name(want)}")


async def reset(dut):
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def setup(dut):
    dut.in_valid_i.value = 0
    dut.in_i.value = 0
    dut.out_ready_i.value = 1
    await ame_tb.start(dut)


@cocotb.test()
async def reject_reasons(dut):
    """Each reject reason alone and the priority between them."""
    await setup(dut)
    s = Stream()
    iceberg = feat_iceberg(dut)

    # Not enabled wins over everything
    s.order(0, 7, RSN_SESSION_DISABLED, reserved=1, quantity=0)
    s.port_up(0, session_cfg(throttle_limit=2, throttle_shift=20))
    s.order(0, 1, RSN_NONE)

    # Killed wins over sequence, throttle and fields
    s.event(CMD_KILL_SESSION, 0, expect=(RSN_NONE, 1, RSN_SESSION_KILL))
    s.order(0, 9, RSN_SESSION_KILLED, tif=TIF_RSVD)
    s.order(0, 2, RSN_SESSION_KILLED)
    s.event(CMD_UNKILL_SESSION, 0, expect=(RSN_NONE, 0, RSN_NONE))

    # Sequence wins over fields, and does not reach the throttle
    s.order(0, 1, RSN_SEQ_DUPLICATE, reserved=3)
    s.order(0, 5, RSN_SEQ_GAP, quantity=0)
    s.order(0, 2, RSN_NONE)

    # Window holds two, the third is throttled even with a bad field
    s.order(0, 3, RSN_THROTTLED, instrument=70)
    s.order(0, 4, RSN_THROTTLED)

    # Field checks, one per session window
    s.port_up(1)
    seq = 1
    cases = [
        (RSN_BAD_FIELD, dict(instrument=64)),
        (RSN_BAD_FIELD, dict(instrument=255, msg_type=MSG_CANCEL)),
        (RSN_BAD_FIELD, dict(instrument=64, msg_type=MSG_REPLACE)),
        (RSN_NONE, dict(instrument=64, msg_type=MSG_MASS_CANCEL)),
        (RSN_BAD_FIELD, dict(instrument=64, msg_type=MSG_MASS_CANCEL, mc_instr_filter=1)),
        (RSN_NONE, dict(instrument=63, msg_type=MSG_MASS_CANCEL, mc_instr_filter=1)),
        (RSN_BAD_FIELD, dict(reserved=0x100)),
        (RSN_BAD_FIELD, dict(reserved=1, msg_type=MSG_CANCEL)),
        (RSN_BAD_FIELD, dict(tif=TIF_RSVD)),
        (RSN_BAD_FIELD, dict(tif=TIF_RSVD, msg_type=MSG_CANCEL)),
        (RSN_BAD_FIELD, dict(ord_type=ORD_MARKET, post_only=1)),
        (RSN_BAD_FIELD, dict(msg_type=0)),
        (RSN_BAD_FIELD, dict(msg_type=7)),
        (RSN_BAD_FIELD, dict(instrument=64, quantity=0)),
        (RSN_ZERO_QTY, dict(quantity=0)),
        (RSN_ZERO_QTY, dict(quantity=0, msg_type=MSG_REPLACE)),
        (RSN_ZERO_QTY, dict(quantity=0, orig_or_display=5)),
        (RSN_NONE, dict(quantity=0, msg_type=MSG_CANCEL, orig_or_display=3)),
        (RSN_FEATURE_ABSENT if not iceberg else RSN_NONE, dict(orig_or_display=5)),
        (RSN_FEATURE_ABSENT if not iceberg else RSN_NONE, dict(orig_or_display=5, quantity=3)),
        (RSN_BAD_FIELD, dict(orig_or_display=5, ord_type=ORD_MARKET)),
        (RSN_BAD_FIELD, dict(orig_or_display=5, tif=TIF_IOC)),
        (RSN_BAD_FIELD, dict(orig_or_display=5, tif=TIF_FOK)),
        (RSN_ZERO_QTY, dict(orig_or_display=5, quantity=0)),
        (RSN_NONE, dict(msg_type=MSG_REPLACE, orig_or_display=2)),
        (RSN_BAD_FIELD, dict(msg_type=MSG_REPLACE, ord_type=ORD_MARKET)),
        (RSN_BAD_FIELD, dict(msg_type=MSG_REPLACE, tif=TIF_IOC)),
        (RSN_BAD_FIELD, dict(msg_type=MSG_REPLACE, tif=TIF_FOK)),
        (RSN_BAD_FIELD, dict(msg_type=MSG_REPLACE, post_only=1)),
        (RSN_BAD_FIELD, dict(msg_type=MSG_REPLACE, post_only=1, quantity=0)),
        (RSN_NONE, dict(ord_type=ORD_MARKET)),
        (RSN_NONE, dict(ord_type=ORD_MARKET, tif=TIF_FOK)),
        (RSN_NONE, dict(ord_type=ORD_MARKET, tif=TIF_IOC)),
        (RSN_NONE, dict(tif=TIF_IOC)),
        (RSN_NONE, dict(tif=TIF_FOK)),
        (RSN_NONE, dict(post_only=1)),
        (RSN_BAD_FIELD, dict(post_only=1, tif=TIF_IOC)),
        (RSN_BAD_FIELD, dict(post_only=1, tif=TIF_FOK)),
        (RSN_BAD_FIELD, dict(post_only=1, ord_type=ORD_MARKET, tif=TIF_IOC)),
        (RSN_NONE, dict(msg_type=MSG_CANCEL, tif=TIF_IOC, post_only=1, ord_type=ORD_MARKET,
                        orig_or_display=9)),
        (RSN_NONE, dict(msg_type=MSG_MASS_CANCEL, mc_side_filter=1, side=1)),
        (RSN_NONE, dict(quantity=0xffffffff, price=-5)),
    ]
    for reason, fields in cases:
        s.order(1, seq, reason, **fields)
        seq += 1

    # Events are never checked
    s.event(EV_TICK, 3, expect=(RSN_NONE, 0, RSN_NONE))
    s.event(CMD_INSTR_STATE, 0, expect=(RSN_NONE, 0, RSN_NONE))

    got = await run_stream(dut, s.items, salt="reasons")
    check_directed(s, got)


@cocotb.test()
async def sequence_numbers(dut):
    """Duplicates and gaps leave the expected number alone, later rejects move it."""
    await setup(dut)
    s = Stream()
    s.port_up(2)
    s.order(2, 1, RSN_NONE)
    s.order(2, 1, RSN_SEQ_DUPLICATE)
    s.order(2, 0, RSN_SEQ_DUPLICATE)
    s.order(2, 3, RSN_SEQ_GAP)
    s.order(2, 0xffffffff, RSN_SEQ_GAP)
    s.order(2, 2, RSN_NONE)

    # A field reject still uses up its number
    s.order(2, 3, RSN_ZERO_QTY, quantity=0)
    s.order(2, 3, RSN_SEQ_DUPLICATE)
    s.order(2, 4, RSN_NONE)

    # Disabled and killed messages do not use up a number
    s.event(CMD_KILL_SESSION, 2)
    s.order(2, 5, RSN_SESSION_KILLED)
    s.event(CMD_UNKILL_SESSION, 2)
    s.order(2, 5, RSN_NONE)
    s.event(EV_PORT_DOWN, 2)
    s.order(2, 6, RSN_SESSION_DISABLED)

    # Sessions keep their own numbers
    s.port_up(3)
    s.port_up(2)
    s.order(3, 1, RSN_NONE)
    s.order(2, 6, RSN_SEQ_GAP)
    s.order(2, 1, RSN_NONE)
    s.order(3, 2, RSN_NONE)
    s.order(2, 2, RSN_NONE)
    got = await run_stream(dut, s.items, salt="seq")
    check_directed(s, got)


@cocotb.test()
async def throttle_windows(dut):
    """Counts per window of 2^shift ns, restart on a new window, limit 0 is off."""
    await setup(dut)
    s = Stream()

    # Windows of 1024 ns, three messages each
    s.port_up(4, session_cfg(throttle_limit=3, throttle_shift=10))
    seq = 1
    for timestamp, reason in [(4096, RSN_NONE), (4100, RSN_NONE), (5119, RSN_NONE),
                              (5119, RSN_THROTTLED), (5119, RSN_THROTTLED),
                              (5120, RSN_NONE), (5121, RSN_NONE), (6000, RSN_NONE),
                              (6143, RSN_THROTTLED), (1 << 40, RSN_NONE),
                              ((1 << 40) + 1, RSN_NONE)]:
        s.order(4, seq, reason, timestamp=timestamp)
        seq += 1

    # Throttled and field-rejected messages count, duplicates and gaps do not
    s.order(4, seq, RSN_ZERO_QTY, timestamp=(1 << 40) + 2, quantity=0)
    seq += 1
    s.order(4, seq, RSN_THROTTLED, timestamp=(1 << 40) + 3)
    seq += 1
    s.order(4, 1, RSN_SEQ_DUPLICATE, timestamp=(2 << 40))
    s.order(4, seq + 4, RSN_SEQ_GAP, timestamp=(2 << 40))
    s.order(4, seq, RSN_NONE, timestamp=(2 << 40))
    seq += 1

    # Windows that differ only in the upper word
    for offset, reason in [(5, RSN_NONE), (6, RSN_NONE), (7, RSN_NONE), (8, RSN_THROTTLED)]:
        s.order(4, seq, reason, timestamp=(3 << 42) + offset)
        seq += 1
    s.order(4, seq, RSN_NONE, timestamp=(5 << 42) + 5)
    seq += 1

    # Limit 1 with shift 0, one message per ns
    s.port_up(5, session_cfg(throttle_limit=1, throttle_shift=0))
    s.order(5, 1, RSN_NONE, timestamp=7000)
    s.order(5, 2, RSN_THROTTLED, timestamp=7000)
    s.order(5, 3, RSN_NONE, timestamp=7001)

    # Largest shift, and limit 0 never throttles
    s.port_up(6, session_cfg(throttle_limit=2, throttle_shift=31))
    s.order(6, 1, RSN_NONE, timestamp=0x7fffffff)
    s.order(6, 2, RSN_NONE, timestamp=0x7fffffff)
    s.order(6, 3, RSN_THROTTLED, timestamp=0x7fffffff)
    s.order(6, 4, RSN_NONE, timestamp=0x80000000)
    s.port_up(7, session_cfg(throttle_limit=0, throttle_shift=0))
    for seq7 in range(1, 6):
        s.order(7, seq7, RSN_NONE, timestamp=9000)
    got = await run_stream(dut, s.items, salt="throttle")
    check_directed(s, got)


@cocotb.test()
async def session_events(dut):
    """Events change the state in stream order and set the mass cancel fields."""
    await setup(dut)
    s = Stream()
    cfg_a = session_cfg(throttle_limit=5, throttle_shift=3, cancel_on_disconnect=1,
                        stp_action=2, stp_group=9)
    cfg_b = session_cfg(throttle_limit=0, throttle_shift=7, cancel_on_disconnect=0,
                        stp_group=0x44)

    # Port up resets the number and latches cfg
    s.port_up(0, cfg_a)
    s.order(0, 1, RSN_NONE)
    s.order(0, 2, RSN_NONE)
    s.order(0, 3, RSN_NONE)
    s.port_up(0, cfg_b)
    s.order(0, 4, RSN_SEQ_GAP)
    s.order(0, 1, RSN_NONE)

    # Down and dead with and without cancel on disconnect
    s.event(EV_PORT_DOWN, 0, expect=(RSN_NONE, 0, RSN_NONE))
    s.order(0, 2, RSN_SESSION_DISABLED)
    s.port_up(0, cfg_a)
    s.event(EV_PORT_DOWN, 0, expect=(RSN_NONE, 1, RSN_DISCONNECT))
    s.port_up(1, cfg_b)
    s.event(EV_PORT_DEAD, 1, expect=(RSN_NONE, 0, RSN_NONE))
    s.port_up(1, cfg_a)
    s.event(EV_PORT_DEAD, 1, expect=(RSN_NONE, 1, RSN_DISCONNECT))
    s.order(1, 1, RSN_SESSION_DISABLED)

    # Slow consumer always cancels, even without cancel on disconnect
    s.port_up(2, cfg_b)
    s.order(2, 1, RSN_NONE)
    s.event(EV_SLOW_CONSUMER, 2, expect=(RSN_NONE, 1, RSN_DISCONNECT))
    s.order(2, 2, RSN_SESSION_DISABLED)

    # Kill and unkill, the kill survives a port up
    s.port_up(3, cfg_b)
    s.event(CMD_KILL_SESSION, 3, expect=(RSN_NONE, 1, RSN_SESSION_KILL))
    s.order(3, 1, RSN_SESSION_KILLED)
    s.event(EV_PORT_DOWN, 3)
    s.order(3, 1, RSN_SESSION_DISABLED)
    s.port_up(3, cfg_b)
    s.order(3, 1, RSN_SESSION_KILLED)
    s.event(CMD_UNKILL_SESSION, 3, expect=(RSN_NONE, 0, RSN_NONE))
    s.order(3, 1, RSN_NONE)

    # Kill of a disabled session still asks for the mass cancel
    s.event(CMD_KILL_SESSION, 5, expect=(RSN_NONE, 1, RSN_SESSION_KILL))
    s.event(CMD_UNKILL_SESSION, 5)

    # Other events touch nothing
    for code in (EV_TICK, EV_JOURNAL_STALL, CMD_INSTR_STATE):
        s.event(code, 3, expect=(RSN_NONE, 0, RSN_NONE))
    s.order(3, 2, RSN_NONE)

    # A session command naming session 8 or more is ignored
    s.event(CMD_KILL_SESSION, 11, expect=(RSN_NONE, 0, RSN_NONE))
    s.order(3, 3, RSN_NONE)
    s.event(EV_PORT_UP, 8 + 4, arg=cfg_a, expect=(RSN_NONE, 0, RSN_NONE))
    s.order(4, 1, RSN_SESSION_DISABLED)
    got = await run_stream(dut, s.items, salt="events")
    check_directed(s, got)

    # cfg attached to each request is the session's cfg after the item
    assert got[0][3] == cfg_a and got[4][3] == cfg_b and got[5][3] == cfg_b


@cocotb.test()
async def back_to_back(dut):
    """Items of one session one cycle apart, across port ups that change the window."""
    await setup(dut)
    s = Stream()
    s.port_up(0, session_cfg(throttle_limit=2, throttle_shift=4))
    for seq in range(1, 9):
        s.order(0, seq, step=3)
    s.port_up(0, session_cfg(throttle_limit=1, throttle_shift=0))
    s.order(0, 1, RSN_NONE, timestamp=s.timestamp)
    s.order(0, 2, RSN_THROTTLED, timestamp=s.timestamp)
    s.port_up(0, session_cfg(throttle_limit=3, throttle_shift=12))
    s.order(0, 1, RSN_NONE, timestamp=s.timestamp)
    s.order(0, 1, RSN_SEQ_DUPLICATE, timestamp=s.timestamp)
    s.order(0, 2, RSN_NONE, timestamp=s.timestamp)
    s.port_up(1, session_cfg(throttle_limit=1, throttle_shift=5))
    s.order(0, 3, RSN_NONE, timestamp=s.timestamp)
    s.port_up(0, session_cfg(throttle_limit=1, throttle_shift=1))
    s.order(1, 1, RSN_NONE, timestamp=s.timestamp)
    base = (s.timestamp + 2) & ~1
    s.order(0, 1, RSN_NONE, timestamp=base)
    s.order(0, 2, RSN_THROTTLED, timestamp=base + 1)
    s.order(0, 3, RSN_NONE, timestamp=base + 2)
    s.order(0, 4, RSN_THROTTLED, timestamp=base + 3)
    s.event(CMD_KILL_SESSION, 0)
    s.order(0, 5, RSN_SESSION_KILLED)
    s.event(CMD_UNKILL_SESSION, 0)
    s.order(0, 5, RSN_NONE, step=100)
    s.event(EV_SLOW_CONSUMER, 0)
    s.order(0, 6, RSN_SESSION_DISABLED)
    got = await run_stream(dut, s.items, salt="b2b")
    check_directed(s, got)

    # The same items with gaps on the input and stalls on the output
    await reset(dut)
    got = await run_stream(dut, s.items, in_valid_prob=0.6, out_ready_prob=0.6,
                           salt="b2b-gaps")
    check_directed(s, got)


def random_items(rng, count, sessions=8, event_prob=0.08):
    """A stream that mostly follows each session's numbers, with bursts on one session."""
    items = []
    next_seq = [1] * 8
    timestamp = 1
    focus = 0
    for gseq in range(1, count + 1):
        timestamp += rng.choice([0, 0, 1, 1, 2, 5, 17, 300])
        if rng.random() < 0.2:
            focus = rng.randrange(sessions)
        port = focus if rng.random() < 0.7 else rng.randrange(sessions)
        if rng.random() < event_prob:
            code = rng.choice([EV_PORT_UP] * 4 + [EV_PORT_DOWN, EV_PORT_DEAD, EV_SLOW_CONSUMER,
                                                  CMD_KILL_SESSION, CMD_UNKILL_SESSION,
                                                  CMD_UNKILL_SESSION] + EVENT_CODES)
            session = port if rng.random() < 0.95 else rng.randrange(8, 256)
            arg = session_cfg(throttle_limit=rng.choice([0, 1, 2, 3, 5, 0xffff]),
                              throttle_shift=rng.choice([0, 1, 2, 3, 4, 6, 31]),
                              cancel_on_disconnect=rng.getrandbits(1),
                              stp_action=rng.getrandbits(2), stp_group=rng.getrandbits(8))
            arg |= rng.getrandbits(32) << 32
            if code == EV_PORT_UP and session < 8:
                next_seq[port] = 1
            items.append(event_item(gseq, code, session, arg=arg, timestamp=timestamp,
                                    instrument=rng.getrandbits(8)))
            continue

        roll = rng.random()
        if roll < 0.8:
            seq = next_seq[port]
            next_seq[port] += 1
        elif roll < 0.9:
            seq = max(0, next_seq[port] - rng.randrange(1, 4))
        else:
            seq = next_seq[port] + rng.randrange(1, 4)
        msg = OrderMsg(
            timestamp=timestamp, session_seq=seq,
            msg_type=rng.choice([MSG_NEW_ORDER] * 6 + [MSG_CANCEL] * 2
                                + [MSG_MASS_CANCEL, MSG_REPLACE, 0, 6]),
            instrument=rng.choice([rng.randrange(64)] * 9 + [rng.randrange(64, 256)]),
            side=rng.getrandbits(1),
            ord_type=ORD_MARKET if rng.random() < 0.05 else 0,
            tif=rng.choice([0] * 17 + [1, 2, 3]),
            post_only=int(rng.random() < 0.05),
            mc_instr_filter=rng.getrandbits(1),
            mc_side_filter=rng.getrandbits(1),
            reserved=0 if rng.random() < 0.95 else rng.getrandbits(9),
            clordid=rng.getrandbits(32),
            orig_or_display=0 if rng.random() < 0.9 else rng.getrandbits(32),
            price=rng.getrandbits(32),
            quantity=0 if rng.random() < 0.05 else rng.getrandbits(32))
        items.append(order_item(gseq, port, msg))
    return items


@cocotb.test()
async def random_stream(dut):
    """Random items at full rate against the model."""
    await setup(dut)
    rng = ame_tb.rng("random-stream")
    items = random_items(rng, 6000)
    got = await run_stream(dut, items, salt="random-stream")
    rejected = sum(1 for g in got if g[0] != RSN_NONE)
    accepted = len(got) - rejected
    assert rejected > 500 and accepted > 500, f"{accepted} passed, {rejected} rejected"


@cocotb.test()
async def random_backpressure(dut):
    """Random items with gaps on the input and stalls on the output."""
    await setup(dut)
    rng = ame_tb.rng("random-backpressure")
    for in_prob, out_prob in [(1.0, 0.5), (0.5, 1.0), (0.7, 0.3), (1.0, 0.9)]:
        items = random_items(rng, 1500, sessions=rng.choice([1, 2, 8]))
        await run_stream(dut, items, in_valid_prob=in_prob, out_ready_prob=out_prob,
                         salt=f"backpressure-{in_prob}-{out_prob}")
        # Each run starts from reset so the model starts fresh
        await reset(dut)
