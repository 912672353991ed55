"""Session stage corner cases at session 7: number wrap and a full throttle count."""

import cocotb

from session_model import (RSN_NONE, RSN_SEQ_DUPLICATE, RSN_SEQ_GAP, RSN_THROTTLED, SessionModel,
                           session_cfg)
from session_tb import Stream, check_directed, feat_iceberg, reset, run_stream, setup

PORT = 7
M32 = (1 << 32) - 1


def deposit(dut, model, expected=None, window=None, count=None):
    """Load one session's state into the unit and the model alike."""
    state = model.sessions[PORT]
    if expected is not None:
        dut.expected_q[PORT].value = expected
        dut.expected_next_q[PORT].value = (expected + 1) & M32
        state.expected = expected
    if window is not None:
        dut.window_q[PORT].value = window
        state.window = window
    if count is not None:
        dut.count_q[PORT].value = count
        state.count = count


@cocotb.test()
async def number_wrap(dut):
    """The expected number runs through 0xffffffff to 0, back to back and with stalls."""
    await setup(dut)
    for salt, in_prob, out_prob in (("wrap", 1.0, 1.0), ("wrap-stall", 0.5, 0.5)):
        await reset(dut)
        model = SessionModel(feat_iceberg=feat_iceberg(dut))
        s = Stream()
        s.port_up(PORT, session_cfg())
        await run_stream(dut, s.items, model=model, salt=salt)

        deposit(dut, model, expected=M32 - 1)
        s = Stream()
        s.order(PORT, M32 - 1, RSN_NONE, instrument=63)
        s.order(PORT, 0, RSN_SEQ_DUPLICATE, instrument=63)
        s.order(PORT, M32, RSN_NONE, instrument=63)
        s.order(PORT, M32, RSN_SEQ_GAP, instrument=63)
        s.order(PORT, 0, RSN_NONE, instrument=63)
        s.order(PORT, 1, RSN_NONE, instrument=63)
        got = await run_stream(dut, s.items, model=model, in_valid_prob=in_prob,
                               out_ready_prob=out_prob, salt=salt)
        check_directed(s, got)


@cocotb.test()
async def throttle_count_full(dut):
    """A limit of 0xffff throttles the 65,536th message of a window and every later one."""
    await setup(dut)
    model = SessionModel(feat_iceberg=feat_iceberg(dut))
    shift = 31
    s = Stream()
    s.port_up(PORT, session_cfg(throttle_limit=0xFFFF, throttle_shift=shift))
    await run_stream(dut, s.items, model=model, salt="count")

    timestamp = 5 << shift
    deposit(dut, model, window=5, count=0xFFFD)
    s = Stream()
    seq = 1
    for reason in (RSN_NONE, RSN_NONE, RSN_THROTTLED, RSN_THROTTLED, RSN_THROTTLED):
        s.order(PORT, seq, reason, timestamp=timestamp + seq, instrument=63, price=-(1 << 31))
        seq += 1
    # A new window starts the count again
    s.order(PORT, seq, RSN_NONE, timestamp=6 << shift, quantity=M32)
    got = await run_stream(dut, s.items, model=model, salt="count")
    check_directed(s, got)
