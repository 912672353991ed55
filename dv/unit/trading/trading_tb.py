"""ame_trading_ctrl against trading_model: every command from every state, and interruptions."""

import os
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

import ame_tb
from trading_model import (CLOSE, CLOSED, CMD_INSTR_STATE, CMD_KILL_INSTR, CMD_RECENTER,
                           CMD_SET_BANDS, CMD_SET_LIMITS, CMD_SET_REF_PRICE, CMD_SET_TICK,
                           CONTINUOUS, HALT, HALTED, OPEN, PREOPEN, PREOPEN_CMD, RESUME,
                           RSN_BAD_COMMAND, RSN_NONE, STATE_NAMES, VOLATILITY, TradingModel,
                           unpack_record)

# The init pass writes one record a cycle
INIT_LIMIT = 80

# A command reads its record through the RAM and is done a few cycles later
DONE_LIMIT = 8

AUCTION = os.environ.get("AME_FEAT_AUCTION", "1") == "1"
ICEBERG = os.environ.get("AME_FEAT_ICEBERG", "1") == "1"


def shown(record):
    """The fields of a record that the read port shows."""
    return replace(record, vi_ticks=0, vi_count=0)


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.model = TradingModel(auction=AUCTION, iceberg=ICEBERG)
        self.commands = 0
        self.ticks = 0
        self.ends = 0

    async def reset(self):
        dut = self.dut
        for name in ("read_valid_i", "read_instr_i", "cmd_valid_i", "cmd_code_i", "cmd_instr_i",
                     "cmd_arg_i", "cmd_commit_i", "halt_set_i", "halt_clear_i", "last_valid_i",
                     "last_instr_i", "last_price_i", "vi_enter_i", "vi_end_commit_i",
                     "vi_instr_i", "tick_i"):
            getattr(dut, name).value = 0
        await ame_tb.start(dut)
        await FallingEdge(dut.clk_i)
        for _ in range(INIT_LIMIT):
            if int(dut.init_done_o.value):
                break
            await FallingEdge(dut.clk_i)
        assert int(dut.init_done_o.value) == 1, f"no init done within {INIT_LIMIT} cycles"

    async def cycle(self):
        await FallingEdge(self.dut.clk_i)

    async def read(self, instrument):
        dut = self.dut
        dut.read_valid_i.value = 1
        dut.read_instr_i.value = instrument
        await self.cycle()
        dut.read_valid_i.value = 0
        return unpack_record(int(dut.read_rec_o.value))

    async def check_record(self, instrument, note=""):
        # The record shows neither the interruption length nor a count, which only the ends show
        got = shown(await self.read(instrument))
        want = shown(self.model.table[instrument])
        assert got == want, f"instrument {instrument} {note}: got {got}, want {want}"

    async def command(self, code, instrument, arg=0, commit=True):
        """Evaluate a command, check the result ports and commit it when it passed."""
        dut = self.dut
        want = self.model.evaluate(code, instrument, arg)
        dut.cmd_valid_i.value = 1
        dut.cmd_code_i.value = code
        dut.cmd_instr_i.value = instrument
        dut.cmd_arg_i.value = arg
        await self.cycle()
        dut.cmd_valid_i.value = 0

        note = f"code {code:#x} arg {arg:#x} instrument {instrument}"
        for _ in range(DONE_LIMIT):
            if int(dut.cmd_done_o.value):
                break
            await self.cycle()
        assert int(dut.cmd_done_o.value) == 1, f"{note}: no done within {DONE_LIMIT} cycles"
        reason = int(dut.cmd_reason_o.value)
        assert reason == (RSN_NONE if want.ok else RSN_BAD_COMMAND), f"{note}: reason {reason}"
        if want.ok:
            assert int(dut.cmd_state_o.value) == want.record.state, note
            assert dut.cmd_ref_price_o.value.to_signed() == want.record.ref_price, note
            assert dut.cmd_base_o.value.to_signed() == want.record.base, note
        assert int(dut.cmd_recenter_o.value) == want.recenter, note
        assert int(dut.cmd_to_continuous_o.value) == want.to_continuous, note
        self.commands += 1

        if want.ok and commit:
            dut.cmd_commit_i.value = 1
            await self.cycle()
            dut.cmd_commit_i.value = 0
            self.model.commit(instrument, want.record)
        await self.cycle()
        assert int(dut.cmd_done_o.value) == 0
        return want

    async def set_halt(self, value):
        dut = self.dut
        (dut.halt_set_i if value else dut.halt_clear_i).value = 1
        await self.cycle()
        dut.halt_set_i.value = 0
        dut.halt_clear_i.value = 0
        self.model.halt = value
        assert int(dut.halt_o.value) == value

    async def enter(self, instrument):
        dut = self.dut
        dut.vi_enter_i.value = 1
        dut.vi_instr_i.value = instrument
        await self.cycle()
        dut.vi_enter_i.value = 0
        self.model.enter_interruption(instrument)

    async def last_price(self, instrument, price):
        dut = self.dut
        dut.last_valid_i.value = 1
        dut.last_instr_i.value = instrument
        dut.last_price_i.value = price & 0xFFFFFFFF
        await self.cycle()
        dut.last_valid_i.value = 0
        self.model.set_last_price(instrument, price)

    async def tick(self, end=True, gap=0):
        """One tick: check the end mask, then end the marked interruptions in ascending order."""
        dut = self.dut
        dut.tick_i.value = 1
        await self.cycle()
        dut.tick_i.value = 0
        ending = self.model.tick()
        want = sum(1 << instrument for instrument in ending)
        got = int(dut.vi_end_o.value)
        assert got == want, f"tick {self.ticks}: vi_end_o {got:#x}, want {want:#x}"
        self.ticks += 1
        if not end:
            return ending
        for instrument in ending:
            for _ in range(gap):
                await self.cycle()
            dut.vi_end_commit_i.value = 1
            dut.vi_instr_i.value = instrument
            await self.cycle()
            dut.vi_end_commit_i.value = 0
            self.model.end_interruption(instrument)
            assert int(dut.vi_end_o.value) == want, "vi_end_o moved before the next tick"
            self.ends += 1
        return ending

    async def check_all(self, note=""):
        for instrument in range(64):
            await self.check_record(instrument, note)

    async def reach(self, instrument, state, halted_from=None):
        """Drive one instrument from wherever it is into the given state."""
        await self.command(CMD_INSTR_STATE, instrument, CLOSE)
        if state == CLOSED:
            return
        if state == PREOPEN or halted_from == PREOPEN:
            await self.command(CMD_INSTR_STATE, instrument, PREOPEN_CMD)
        elif state in (CONTINUOUS, VOLATILITY) or halted_from in (CONTINUOUS, VOLATILITY):
            await self.command(CMD_INSTR_STATE, instrument, OPEN)
            if state == VOLATILITY or halted_from == VOLATILITY:
                await self.enter(instrument)
        if state == HALTED:
            if halted_from == CLOSED:
                await self.command(CMD_KILL_INSTR, instrument)
            else:
                await self.command(CMD_INSTR_STATE, instrument, HALT)
        assert self.model.table[instrument].state == state


# Every source state, halted ones with each remembered state
SOURCES = [(CLOSED, None), (PREOPEN, None), (CONTINUOUS, None), (VOLATILITY, None),
           (HALTED, CLOSED), (HALTED, PREOPEN), (HALTED, CONTINUOUS), (HALTED, VOLATILITY)]

COMMANDS = ([(CMD_INSTR_STATE, arg) for arg in range(8)] +
            [(CMD_INSTR_STATE, 0xFFFF_FFFF_FFFF_FFF8 | HALT),
             (CMD_KILL_INSTR, 0), (CMD_KILL_INSTR, 0x1234),
             (CMD_SET_TICK, 0x23), (CMD_SET_BANDS, 0x0000_0007_0000_0003),
             (CMD_SET_LIMITS, 0x00AB_0CDE_0000_0100), (CMD_SET_REF_PRICE, 0xFFFF_FF00),
             (CMD_SET_REF_PRICE, 0x1_0000_0200), (CMD_RECENTER, 0x140), (CMD_RECENTER, 0x141),
             (CMD_RECENTER, 0xFFFF_FFC0), (0x17, 0), (0x18, 0), (0x19, 0), (0x01, 0),
             (0x1A, 0), (0x00, 0)])


@cocotb.test()
async def every_command_every_state(dut):
    """Each command from each state, with the global halt clear and set, committed or not."""
    tb = Harness(dut)
    await tb.reset()
    instrument = 5
    for halt in (False, True):
        for state, halted_from in SOURCES:
            for code, arg in COMMANDS:
                if tb.model.halt:
                    await tb.set_halt(False)
                await tb.reach(instrument, state, halted_from)
                before = tb.model.table[instrument]
                if halt:
                    await tb.set_halt(True)
                want = await tb.command(code, instrument, arg)
                name = STATE_NAMES[state] + (f" from {STATE_NAMES[halted_from]}"
                                             if halted_from is not None else "")
                await tb.check_record(instrument, f"after {code:#x}/{arg:#x} in {name}")
                if not want.ok:
                    assert tb.model.table[instrument] == before
    dut._log.info("%d commands checked", tb.commands)


@cocotb.test()
async def instrument_out_of_range(dut):
    """Instrument numbers above 63 are refused for every command and change nothing."""
    tb = Harness(dut)
    await tb.reset()
    for instrument in (64, 65, 127, 128, 255):
        for code, arg in COMMANDS:
            want = await tb.command(code, instrument, arg)
            assert not want.ok
    await tb.check_all("after refused commands")


@cocotb.test()
async def kill_keeps_memory(dut):
    """A kill of a halted instrument keeps what it remembers, and a resume returns there."""
    tb = Harness(dut)
    await tb.reset()
    await tb.command(CMD_SET_LIMITS, 9, 3 << 40)
    await tb.reach(9, VOLATILITY)
    await tb.tick()
    await tb.command(CMD_INSTR_STATE, 9, HALT)
    await tb.command(CMD_KILL_INSTR, 9)
    await tb.command(CMD_KILL_INSTR, 9)
    assert tb.model.table[9].halted_from == VOLATILITY
    await tb.command(CMD_INSTR_STATE, 9, RESUME)
    assert tb.model.table[9].state == VOLATILITY and tb.model.table[9].vi_count == 1
    await tb.tick()
    ending = await tb.tick()
    assert ending == [9]
    await tb.check_record(9)

    # Kill from continuous, then resume moves back into continuous trading
    await tb.command(CMD_KILL_INSTR, 9)
    want = await tb.command(CMD_INSTR_STATE, 9, RESUME)
    assert want.ok and want.to_continuous == AUCTION
    await tb.check_record(9)


@cocotb.test()
async def interruption_counts(dut):
    """Counts on ticks only in the interruption and while the global halt is clear."""
    tb = Harness(dut)
    await tb.reset()

    # Lengths 0 (one tick), 1, 2, 5 and 255 on five instruments
    lengths = {0: 0, 1: 1, 2: 2, 3: 5, 63: 255}
    for instrument, length in lengths.items():
        await tb.command(CMD_SET_LIMITS, instrument, (length << 40) | 0xFFFF_00FF_0000_0000)
        await tb.reach(instrument, VOLATILITY)
    await tb.check_all("after entering")

    assert await tb.tick() == [0, 1]
    await tb.set_halt(True)
    for _ in range(3):
        assert await tb.tick() == []
    await tb.set_halt(False)
    assert await tb.tick(gap=2) == [2]

    # A halt of the instrument keeps the count through ticks
    await tb.command(CMD_INSTR_STATE, 3, HALT)
    for _ in range(6):
        assert await tb.tick() == []
    await tb.set_halt(True)
    ending = await tb.command(CMD_INSTR_STATE, 3, RESUME)
    assert not ending.ok
    await tb.set_halt(False)
    await tb.command(CMD_INSTR_STATE, 3, RESUME)
    assert tb.model.table[3].vi_count == 2
    for _ in range(2):
        assert await tb.tick() == []
    assert await tb.tick() == [3]

    # Re-entry clears the count
    await tb.enter(2)
    assert tb.model.table[2].vi_count == 0
    assert await tb.tick() == []
    await tb.enter(1)
    assert await tb.tick() == [1, 2]

    # The long one saturates only at its end
    for _ in range(255 - tb.model.table[63].vi_count - 1):
        assert await tb.tick(end=False) == []
    assert await tb.tick() == [63]
    await tb.check_all("after the interruptions")

    # A shorter length set during the interruption ends it on the next tick
    await tb.command(CMD_SET_LIMITS, 4, 9 << 40)
    await tb.reach(4, VOLATILITY)
    for _ in range(4):
        assert await tb.tick() == []
    await tb.command(CMD_SET_LIMITS, 4, 2 << 40)
    assert await tb.tick() == [4]

    # Close during the interruption stops the count
    await tb.reach(6, VOLATILITY)
    await tb.command(CMD_INSTR_STATE, 6, CLOSE)
    assert await tb.tick() == []
    await tb.check_all("at the end")


@cocotb.test()
async def random_mix(dut):
    """Random commands, band breaches, ticks, halts and last prices over a few instruments."""
    tb = Harness(dut)
    await tb.reset()
    rng = ame_tb.rng("trading random_mix")
    instruments = [0, 1, 2, 31, 62, 63]
    for step in range(3000):
        instrument = rng.choice(instruments)
        record = tb.model.table[instrument]
        choice = rng.random()
        if choice < 0.45:
            code = rng.choice([CMD_INSTR_STATE] * 6 + [CMD_KILL_INSTR, CMD_SET_LIMITS,
                                                       CMD_SET_REF_PRICE, CMD_RECENTER,
                                                       CMD_SET_TICK, CMD_SET_BANDS])
            arg = rng.getrandbits(64)
            if code == CMD_INSTR_STATE:
                arg = rng.randrange(5) if rng.random() < 0.95 else arg
            elif code == CMD_SET_LIMITS:
                arg = (arg & ~(0xFF << 40)) | (rng.choice([0, 1, 2, 3, 7]) << 40)
            elif code == CMD_RECENTER and rng.random() < 0.7:
                arg &= ~63
            await tb.command(code, instrument, arg, commit=rng.random() < 0.9)
        elif choice < 0.6 and record.state == CONTINUOUS:
            await tb.enter(instrument)
        elif choice < 0.85:
            await tb.tick(gap=rng.randrange(3))
        elif choice < 0.9:
            await tb.set_halt(not tb.model.halt)
        else:
            await tb.last_price(instrument, rng.getrandbits(32))
        if step % 50 == 0:
            for instrument in instruments:
                await tb.check_record(instrument, f"step {step}")
    await tb.check_all("at the end")
    dut._log.info("%d commands, %d ticks, %d interruptions ended", tb.commands, tb.ticks,
                  tb.ends)
    assert tb.ends > 20


@cocotb.test()
async def command_after_init(dut):
    """A command in the first cycle after the init pass sees the cleared record."""
    tb = Harness(dut)
    await tb.reset()
    await tb.command(CMD_SET_BANDS, 63, 0x0000_0011_0000_0022)
    await tb.command(CMD_INSTR_STATE, 0, OPEN)
    await tb.check_all("after the first commands")


@cocotb.test()
async def read_around_commit(dut):
    """A read in the cycle of a commit, right after it, and one held across it, show the new record."""
    tb = Harness(dut)
    await tb.reset()
    dut = tb.dut
    for instrument, arg in ((7, 0x40), (7, 0x80), (12, 0x1C0)):
        # Read held from before the command
        dut.read_valid_i.value = 1
        dut.read_instr_i.value = instrument
        await tb.cycle()
        dut.read_valid_i.value = 0
        want = tb.model.evaluate(CMD_RECENTER, instrument, arg)
        dut.cmd_valid_i.value = 1
        dut.cmd_code_i.value = CMD_RECENTER
        dut.cmd_instr_i.value = instrument
        dut.cmd_arg_i.value = arg
        await tb.cycle()
        dut.cmd_valid_i.value = 0
        while not int(dut.cmd_done_o.value):
            await tb.cycle()
        # Commit with a read of the same instrument in the same cycle
        dut.cmd_commit_i.value = 1
        dut.read_valid_i.value = 1
        dut.read_instr_i.value = instrument
        await tb.cycle()
        dut.cmd_commit_i.value = 0
        dut.read_valid_i.value = 0
        tb.model.commit(instrument, want.record)
        got = unpack_record(int(dut.read_rec_o.value))
        assert got.base == want.record.base, f"read with commit: base {got.base}"
        # Read in each of the next cycles while the write may still wait
        for _ in range(3):
            await tb.check_record(instrument, "right after the commit")

    # A commit while the record of that instrument is shown changes what is shown
    dut.read_valid_i.value = 1
    dut.read_instr_i.value = 20
    await tb.cycle()
    dut.read_valid_i.value = 0
    await tb.command(CMD_SET_REF_PRICE, 20, 0x1234)
    got = unpack_record(int(dut.read_rec_o.value))
    assert got.ref_price == 0x1234 and got.last_price == 0x1234, f"shown record {got}"

    # Back-to-back reads of the same instrument keep the buffered write from draining
    want = tb.model.evaluate(CMD_SET_TICK, 21, 4)
    dut.cmd_valid_i.value = 1
    dut.cmd_code_i.value = CMD_SET_TICK
    dut.cmd_instr_i.value = 21
    dut.cmd_arg_i.value = 4
    await tb.cycle()
    dut.cmd_valid_i.value = 0
    while not int(dut.cmd_done_o.value):
        await tb.cycle()
    dut.cmd_commit_i.value = 1
    await tb.cycle()
    dut.cmd_commit_i.value = 0
    tb.model.commit(21, want.record)
    dut.read_valid_i.value = 1
    for instrument in (21, 22, 21, 20, 21):
        dut.read_instr_i.value = instrument
        await tb.cycle()
        got = shown(unpack_record(int(dut.read_rec_o.value)))
        assert got == shown(tb.model.table[instrument]), f"back-to-back {instrument}"
    dut.read_valid_i.value = 0
    await tb.check_all("after the reads")


@cocotb.test()
async def end_and_start_on_one_tick(dut):
    """Interruptions ending on a tick next to one that starts there, and one that ends and restarts."""
    tb = Harness(dut)
    await tb.reset()
    await tb.command(CMD_SET_LIMITS, 10, 2 << 40)
    await tb.command(CMD_SET_LIMITS, 11, 1 << 40)
    await tb.command(CMD_SET_LIMITS, 12, 3 << 40)
    await tb.reach(10, VOLATILITY)
    assert await tb.tick() == []

    # 11 starts after the first tick with a length of one, so both end on the next
    await tb.reach(11, VOLATILITY)
    await tb.reach(12, VOLATILITY)
    assert await tb.tick() == [10, 11]

    # 10 starts again at once and counts its whole length from here
    await tb.enter(10)
    assert await tb.tick() == []
    assert await tb.tick() == [10, 12]
    await tb.check_all("after the ends")

    # Back-to-back ticks with no end between them
    await tb.enter(10)
    assert await tb.tick(end=False) == []
    assert await tb.tick() == [10]
    await tb.check_all("at the end")
