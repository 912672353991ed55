"""Instrument states, commands and volatility interruption counts as the specification gives them."""

from dataclasses import dataclass, replace

from model.codes import MASK32 as M32
from model.codes import Ev, InstrState, Rsn, StateCmd
from model.layouts import _signed

# Short names for the codes of the shared code table
CLOSED, PREOPEN, CONTINUOUS, HALTED, VOLATILITY = (
    InstrState.CLOSED, InstrState.PREOPEN, InstrState.CONTINUOUS, InstrState.HALTED, InstrState.VOLATILITY)
STATE_NAMES = ["closed", "pre-open", "continuous", "halted", "volatility"]

CLOSE, PREOPEN_CMD, OPEN, HALT, RESUME = (
    StateCmd.CLOSE, StateCmd.PREOPEN, StateCmd.OPEN, StateCmd.HALT, StateCmd.RESUME)

CMD_INSTR_STATE = Ev.CMD_INSTR_STATE
CMD_SET_TICK = Ev.CMD_SET_TICK
CMD_SET_BANDS = Ev.CMD_SET_BANDS
CMD_SET_LIMITS = Ev.CMD_SET_LIMITS
CMD_SET_REF_PRICE = Ev.CMD_SET_REF_PRICE
CMD_RECENTER = Ev.CMD_RECENTER
CMD_KILL_INSTR = Ev.CMD_KILL_INSTR

RSN_NONE = Rsn.NONE
RSN_BAD_COMMAND = Rsn.BAD_COMMAND


def signed32(value):
    return _signed(value & M32, 32)


@dataclass(frozen=True)
class Record:
    state: int = CLOSED
    halted_from: int = CLOSED
    base: int = 0
    tick_shift: int = 0
    static_band: int = 0
    dynamic_band: int = 0
    max_qty: int = 0
    iceberg_shift: int = 0
    ref_price: int = 0
    last_price: int = 0
    vi_ticks: int = 0
    vi_count: int = 0


# Field widths of instr_rec_t, first field in the top bits
FIELDS = [("state", 3), ("halted_from", 3), ("base", 32), ("tick_shift", 5),
          ("static_band", 32), ("dynamic_band", 32), ("max_qty", 32), ("iceberg_shift", 5),
          ("ref_price", 32), ("last_price", 32), ("vi_ticks", 8), ("vi_count", 8)]
SIGNED = {"base", "ref_price", "last_price"}


def unpack_record(value):
    fields = {}
    for name, width in reversed(FIELDS):
        field = value & ((1 << width) - 1)
        fields[name] = signed32(field) if name in SIGNED else field
        value >>= width
    return Record(**fields)


@dataclass
class Result:
    ok: bool
    record: Record
    recenter: bool = False
    to_continuous: bool = False


class TradingModel:
    def __init__(self, auction=True, iceberg=True):
        self.auction = auction
        self.iceberg = iceberg
        self.table = [Record() for _ in range(64)]
        self.halt = False

    def evaluate(self, code, instrument, arg):
        """What a command would do, without doing it."""
        old = self.table[instrument & 63]
        new = old
        ok = True
        recenter = False
        to_continuous = False

        if code == CMD_INSTR_STATE:
            command = arg & 7
            if command == CLOSE:
                new = replace(old, state=CLOSED)
            elif command == PREOPEN_CMD:
                ok = old.state == CLOSED
                new = replace(old, state=PREOPEN)
            elif command == OPEN:
                ok = old.state in (CLOSED, PREOPEN) and not self.halt
                new = replace(old, state=CONTINUOUS)
                to_continuous = True
            elif command == HALT:
                ok = old.state in (PREOPEN, CONTINUOUS, VOLATILITY)
                new = replace(old, state=HALTED, halted_from=old.state)
            elif command == RESUME:
                ok = old.state == HALTED and not self.halt
                new = replace(old, state=old.halted_from)
                to_continuous = old.halted_from == CONTINUOUS
            else:
                ok = False
        elif code == CMD_KILL_INSTR:
            remembered = old.halted_from if old.state == HALTED else old.state
            new = replace(old, state=HALTED, halted_from=remembered)
        elif code == CMD_SET_TICK:
            new = replace(old, tick_shift=arg & 31)
        elif code == CMD_SET_BANDS:
            new = replace(old, static_band=arg & M32, dynamic_band=(arg >> 32) & M32)
        elif code == CMD_SET_LIMITS:
            shift = (arg >> 32) & 31 if self.iceberg else 0
            new = replace(old, max_qty=arg & M32, iceberg_shift=shift,
                          vi_ticks=(arg >> 40) & 0xFF)
        elif code == CMD_SET_REF_PRICE:
            new = replace(old, ref_price=signed32(arg), last_price=signed32(arg))
        elif code == CMD_RECENTER:
            recenter = True
            ok = arg % 64 == 0 and old.state in (CLOSED, PREOPEN, HALTED)
            new = replace(old, base=signed32(arg))
        else:
            ok = False

        if instrument > 63:
            ok = False
        return Result(ok, new, ok and recenter, ok and to_continuous and self.auction)

    def commit(self, instrument, record):
        self.table[instrument] = record

    def set_last_price(self, instrument, price):
        self.table[instrument] = replace(self.table[instrument], last_price=signed32(price))

    def enter_interruption(self, instrument):
        assert self.table[instrument].state == CONTINUOUS
        self.table[instrument] = replace(self.table[instrument], state=VOLATILITY, vi_count=0)

    def tick(self):
        """Count one tick and return the instruments whose interruption it ends."""
        ending = []
        if self.halt:
            return ending
        for instrument, record in enumerate(self.table):
            if record.state != VOLATILITY:
                continue
            count = min(record.vi_count + 1, 255)
            self.table[instrument] = replace(record, vi_count=count)
            if count >= max(record.vi_ticks, 1):
                ending.append(instrument)
        return ending

    def end_interruption(self, instrument):
        assert self.table[instrument].state == VOLATILITY
        self.table[instrument] = replace(self.table[instrument], state=CONTINUOUS)
