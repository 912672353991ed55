"""Wire layouts: order message, event frame, report, md message, journal records."""

from dataclasses import dataclass, field, fields, replace

from .codes import MASK64, Rtype


def to_beats(word, count):
    return [(word >> (64 * i)) & MASK64 for i in range(count)]


def from_beats(beats):
    word = 0
    for i, beat in enumerate(beats):
        word |= (beat & MASK64) << (64 * i)
    return word


def beats_to_bytes(beats):
    return b"".join(beat.to_bytes(8, "little") for beat in beats)


def bytes_to_beats(data):
    if len(data) % 8:
        raise ValueError(f"frame of {len(data)} bytes is not whole beats")
    return [int.from_bytes(data[i:i + 8], "little") for i in range(0, len(data), 8)]


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


class Record:
    """Packed record with fields given as (name, lsb, width, signed)."""

    LAYOUT = ()
    BEATS = 4

    def pack(self):
        word = 0
        for name, lsb, width, _ in self.LAYOUT:
            value = getattr(self, name)
            if value < 0:
                value += 1 << width
            if value >> width:
                raise ValueError(f"{type(self).__name__}.{name} = {getattr(self, name)} does not fit {width} bits")
            word |= value << lsb
        return word

    @classmethod
    def unpack(cls, word):
        values = {}
        for name, lsb, width, signed in cls.LAYOUT:
            value = (word >> lsb) & ((1 << width) - 1)
            values[name] = _signed(value, width) if signed else value
        return cls(**values)

    def beats(self):
        return to_beats(self.pack(), self.BEATS)

    @classmethod
    def from_beats(cls, beats):
        if len(beats) != cls.BEATS:
            raise ValueError(f"{cls.__name__} needs {cls.BEATS} beats, got {len(beats)}")
        return cls.unpack(from_beats(beats))

    def to_bytes(self):
        return beats_to_bytes(self.beats())

    def diff(self, other, ignore=()):
        return [(f.name, getattr(self, f.name), getattr(other, f.name))
                for f in fields(self)
                if f.name not in ignore and getattr(self, f.name) != getattr(other, f.name)]


@dataclass
class OrderMsg(Record):
    timestamp: int = 0
    session_seq: int = 0
    msg_type: int = 0
    instrument: int = 0
    side: int = 0
    ord_type: int = 0
    tif: int = 0
    post_only: int = 0
    mc_instr_filter: int = 0
    mc_side_filter: int = 0
    reserved: int = 0
    clordid: int = 0
    orig_or_display: int = 0
    price: int = 0
    quantity: int = 0

    LAYOUT = (
        ("timestamp", 0, 64, False),
        ("session_seq", 64, 32, False),
        ("msg_type", 96, 8, False),
        ("instrument", 104, 8, False),
        ("side", 112, 1, False),
        ("ord_type", 113, 1, False),
        ("tif", 114, 2, False),
        ("post_only", 116, 1, False),
        ("mc_instr_filter", 117, 1, False),
        ("mc_side_filter", 118, 1, False),
        ("reserved", 119, 9, False),
        ("clordid", 128, 32, False),
        ("orig_or_display", 160, 32, False),
        ("price", 192, 32, True),
        ("quantity", 224, 32, False),
    )


@dataclass
class EventMsg(Record):
    timestamp: int = 0
    code: int = 0
    session: int = 0
    instrument: int = 0
    reserved: int = 0
    arg: int = 0
    reserved_hi: int = 0

    LAYOUT = (
        ("timestamp", 0, 64, False),
        ("code", 64, 8, False),
        ("session", 72, 8, False),
        ("instrument", 80, 8, False),
        ("reserved", 88, 40, False),
        ("arg", 128, 64, False),
        ("reserved_hi", 192, 64, False),
    )


@dataclass
class Report(Record):
    seq: int = 0
    rtype: int = 0
    reason: int = 0
    instrument: int = 0
    side: int = 0
    aggressor: int = 0
    session: int = 0
    reserved0: int = 0
    clordid: int = 0
    handle: int = 0
    other_session: int = 0
    reserved1: int = 0
    price: int = 0
    quantity: int = 0
    leaves: int = 0
    match_or_leaves2: int = 0

    LAYOUT = (
        ("seq", 0, 32, False),
        ("rtype", 32, 8, False),
        ("reason", 40, 8, False),
        ("instrument", 48, 8, False),
        ("side", 56, 1, False),
        ("aggressor", 57, 1, False),
        ("session", 58, 3, False),
        ("reserved0", 61, 3, False),
        ("clordid", 64, 32, False),
        ("handle", 96, 16, False),
        ("other_session", 112, 3, False),
        ("reserved1", 115, 13, False),
        ("price", 128, 32, True),
        ("quantity", 160, 32, False),
        ("leaves", 192, 32, False),
        ("match_or_leaves2", 224, 32, False),
    )


@dataclass
class MdMsg(Record):
    seq: int = 0
    mtype: int = 0
    instrument: int = 0
    side: int = 0
    reserved: int = 0
    price: int = 0
    quantity: int = 0

    LAYOUT = (
        ("seq", 0, 32, False),
        ("mtype", 32, 8, False),
        ("instrument", 40, 8, False),
        ("side", 48, 1, False),
        ("reserved", 49, 15, False),
        ("price", 64, 32, True),
        ("quantity", 96, 32, False),
    )
    BEATS = 2


@dataclass
class SessionCfg(Record):
    stp_group: int = 0
    stp_action: int = 0
    cancel_on_disconnect: int = 0
    throttle_shift: int = 0
    throttle_limit: int = 0

    LAYOUT = (
        ("stp_group", 0, 8, False),
        ("stp_action", 8, 2, False),
        ("cancel_on_disconnect", 10, 1, False),
        ("throttle_shift", 11, 5, False),
        ("throttle_limit", 16, 16, False),
    )
    BEATS = 1


@dataclass
class CmdWord(Record):
    """Value written to the CMD register."""

    code: int = 0
    instrument: int = 0
    session: int = 0

    LAYOUT = (
        ("code", 0, 8, False),
        ("instrument", 8, 8, False),
        ("session", 16, 8, False),
    )
    BEATS = 1


@dataclass
class SeqItem:
    gseq: int
    is_event: bool
    port: int
    payload: int  # 256-bit order_msg_t or event_msg_t

    def message(self):
        return EventMsg.unpack(self.payload) if self.is_event else OrderMsg.unpack(self.payload)

    @property
    def timestamp(self):
        return self.payload & MASK64


@dataclass
class JournalRecord:
    """One journal record: an input record (6 beats) or a report-layout record (4 beats)."""

    report: Report
    item: SeqItem = None
    ignore: frozenset = field(default_factory=frozenset)

    @property
    def is_input(self):
        return self.report.rtype in (Rtype.JNL_INPUT_MSG, Rtype.JNL_INPUT_EVENT)

    def beats(self):
        if not self.is_input:
            return self.report.beats()
        header = self.report.beats()[0]
        return [header, self.item.gseq & MASK64] + to_beats(self.item.payload, 4)

    @classmethod
    def from_beats(cls, beats):
        if len(beats) == 6:
            header = Report.unpack(beats[0])
            if header.rtype not in (Rtype.JNL_INPUT_MSG, Rtype.JNL_INPUT_EVENT):
                raise ValueError(f"6-beat journal record with rtype {header.rtype:#x}")
            item = SeqItem(gseq=beats[1], is_event=header.rtype == Rtype.JNL_INPUT_EVENT,
                           port=header.session, payload=from_beats(beats[2:6]))
            return cls(report=header, item=item)
        if len(beats) == 4:
            return cls(report=Report.from_beats(beats))
        raise ValueError(f"journal record of {len(beats)} beats")

    def with_seq(self, seq):
        return replace(self, report=replace(self.report, seq=seq))
