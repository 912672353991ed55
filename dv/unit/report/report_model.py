"""Outcome records and the expected report, market data and journal streams."""

from dataclasses import dataclass, field, replace

from model.codes import MASK32, WIRE_NO_HANDLE, Ev, Md, Oc, Rsn, Rtype

SNAP_BEGIN, SNAP_LEVEL, SNAP_END = 1, 2, 3
FILL_END_OPEN, FILL_END_SEND, FILL_END_FOLD = 0, 1, 2
from model.layouts import EventMsg, MdMsg, Report, to_beats

# outcome_t fields, most significant first, as declared in ame_pkg
OUTCOME_FIELDS = (
    ("kind", 4), ("snap_part", 2), ("uncross", 1), ("fill_end", 2), ("reason", 8), ("last", 1), ("session", 3),
    ("instrument", 8), ("side", 1),
    ("clordid", 32), ("handle_valid", 1), ("handle", 14), ("price", 32), ("quantity", 32),
    ("leaves", 32), ("passive_session", 3), ("passive_handle", 14), ("passive_leaves", 32),
    ("md_valid", 1), ("md_side", 1), ("md_price", 32), ("md_qty", 32),
    ("gseq", 64), ("is_event", 1), ("port", 3), ("payload", 256),
)
OUTCOME_WIDTH = sum(width for _, width in OUTCOME_FIELDS)
JNL_DATA_WIDTH = 6 * 64


@dataclass
class Outcome:
    kind: int = Oc.INPUT
    snap_part: int = 0
    uncross: int = 0
    fill_end: int = 0  # FILL_END_OPEN, FILL_END_SEND or FILL_END_FOLD
    reason: int = 0
    last: int = 0
    session: int = 0
    instrument: int = 0
    side: int = 0
    clordid: int = 0
    handle_valid: int = 0
    handle: int = 0
    price: int = 0  # raw 32 bits
    quantity: int = 0
    leaves: int = 0
    passive_session: int = 0
    passive_handle: int = 0
    passive_leaves: int = 0
    md_valid: int = 0
    md_side: int = 0
    md_price: int = 0
    md_qty: int = 0
    gseq: int = 0
    is_event: int = 0
    port: int = 0
    payload: int = 0

    def pack(self):
        word = 0
        for name, width in OUTCOME_FIELDS:
            value = getattr(self, name)
            if value < 0 or value >> width:
                raise ValueError(f"outcome {name} = {value} does not fit {width} bits")
            word = (word << width) | value
        return word

    @property
    def event_code(self):
        return EventMsg.unpack(self.payload).code


@dataclass
class Expected:
    reports: list = field(default_factory=list)  # per outcome with reports: {port: (Report, reopen)}
    journal: list = field(default_factory=list)  # beat lists
    md: list = field(default_factory=list)  # MdMsg
    fills: int = 0
    folds: int = 0
    report_positions: list = field(default_factory=list)  # journal position of each report group
    md_positions: list = field(default_factory=list)  # journal position of each md message


# md_entry_t fields, most significant first
MD_ENTRY_FIELDS = (("quantity", 32), ("price", 32), ("side", 1), ("instrument", 6), ("mcode", 3))


def md_entry(word, seq):
    """The wire message of a queued md_entry_t, numbered seq."""
    values = {}
    shift = 0
    for name, width in reversed(MD_ENTRY_FIELDS):
        values[name] = (word >> shift) & ((1 << width) - 1)
        shift += width
    beat0 = seq | values["mcode"] << 32 | values["instrument"] << 40 | values["side"] << 48
    beat1 = values["price"] | values["quantity"] << 32
    return MdMsg.unpack(beat0 | beat1 << 64)


# Remainder cancels that the book decides when it tries to rest, after the last trade record has gone
REST_REFUSALS = (Rsn.MAP_FULL, Rsn.LEVEL_FULL, Rsn.LEVEL_TOTAL)


def folds(previous, o):
    """Whether o is the cancel of the aggressor remainder of the trade just before it, other than a rest
    refusal."""
    return (previous is not None and previous.kind == Oc.FILL and not previous.uncross
            and o.kind == Oc.CANCELLED and o.reason not in REST_REFUSALS
            and (o.session, o.clordid, o.handle_valid, o.handle) ==
            (previous.session, previous.clordid, previous.handle_valid, previous.handle))


def _record(o, rtype):
    return Report(rtype=rtype, reason=o.reason, instrument=o.instrument, side=o.side,
                  session=o.session, clordid=o.clordid,
                  handle=o.handle if o.handle_valid else WIRE_NO_HANDLE,
                  price=o.price, quantity=o.quantity, leaves=o.leaves)


def _md(mtype, instrument, side, price, quantity):
    return MdMsg(mtype=mtype, instrument=instrument, side=side, price=price, quantity=quantity)


OWNER_TYPES = {
    Oc.ACCEPTED: Rtype.ACCEPTED,
    Oc.REJECTED: Rtype.REJECTED,
    Oc.CANCELLED: Rtype.CANCELLED,
    Oc.REPLACED: Rtype.REPLACED,
    Oc.MASS_DONE: Rtype.MASS_DONE,
}


def expected_streams(outcomes):
    """Everything ame_report must produce for a list of outcomes, in order."""
    exp = Expected()
    match = 1
    jseq = 1
    mseq = 1
    item_is_event = False
    previous = None

    for o in outcomes:
        reports = {}
        journal = None
        md = []
        folded = folds(previous, o)
        if previous is not None and previous.kind == Oc.FILL and previous.fill_end == FILL_END_FOLD:
            assert folded and o.reason == previous.reason, "a fill marked to fold is not followed by its cancel"
        if previous is not None and previous.kind == Oc.FILL and previous.fill_end == FILL_END_SEND:
            assert not folded, "a fill marked to send is followed by a cancel that folds"
        previous = o

        if o.kind == Oc.INPUT:
            item_is_event = bool(o.is_event)
            header = Report(rtype=Rtype.JNL_INPUT_EVENT if o.is_event else Rtype.JNL_INPUT_MSG,
                            session=o.port)
            journal = [header.beats()[0], o.gseq] + to_beats(o.payload, 4)
        elif o.kind in OWNER_TYPES:
            rec = _record(o, OWNER_TYPES[o.kind])
            if not (o.kind == Oc.REJECTED and item_is_event):
                reports[o.session] = (rec, False)
            if folded:
                # Beat 0 bits 47:40 of the trade record take the cancel's reason, which a fill marked to
                # fold already carries
                exp.journal[-1][0] |= o.reason << 40
                exp.folds += 1
            else:
                journal = rec
        elif o.kind == Oc.SESSION:
            rec = _record(o, Rtype.SESSION)
            rec.reason = Rsn.NONE
            rec.quantity = o.event_code
            reports[o.session] = (rec, bool(o.is_event) and o.event_code == Ev.PORT_UP)
            journal = rec
        elif o.kind == Oc.FILL:
            # The uncross has no aggressor. The buy order takes the aggressor's fields, every
            # record has the aggressor bit clear, and the client order ID field names the buy
            # order's handle.
            aggressor = 0 if o.uncross else 1
            clordid = o.handle if o.uncross else o.clordid
            if o.passive_session == o.session:
                rec = _record(o, Rtype.FILL_SELF)
                rec.reason = Rsn.NONE
                rec.aggressor = aggressor
                rec.clordid = clordid
                rec.handle = o.passive_handle
                rec.other_session = o.session
                rec.match_or_leaves2 = o.passive_leaves
                reports[o.session] = (rec, False)
            else:
                agg = _record(o, Rtype.FILL)
                agg.reason = Rsn.NONE
                agg.aggressor = aggressor
                agg.clordid = clordid
                agg.match_or_leaves2 = match
                pas = Report(rtype=Rtype.FILL, reason=Rsn.NONE, instrument=o.instrument,
                             side=1 - o.side, aggressor=0, session=o.passive_session,
                             clordid=clordid if o.uncross else 0,
                             handle=o.passive_handle, price=o.price, quantity=o.quantity,
                             leaves=o.passive_leaves, match_or_leaves2=match)
                reports[o.session] = (agg, False)
                reports[o.passive_session] = (pas, False)
            match = (match + 1) & MASK32
            exp.fills += 1
            journal = Report(rtype=Rtype.JNL_TRADE,
                             reason=o.reason if o.fill_end == FILL_END_FOLD and not o.uncross else Rsn.NONE,
                             instrument=o.instrument,
                             side=o.side, aggressor=aggressor, session=o.session, clordid=clordid,
                             handle=o.passive_handle, other_session=o.passive_session,
                             price=o.price, quantity=o.quantity, leaves=o.leaves,
                             match_or_leaves2=o.passive_leaves)
            if not o.uncross:
                md.append(_md(Md.TRADE, o.instrument, o.side, o.price, o.quantity))
        elif o.kind == Oc.STATE:
            journal = _record(o, Rtype.JNL_STATE)
            md.append(_md(Md.STATE, o.instrument, 0, o.price, o.quantity))
        elif o.kind == Oc.AUCTION:
            md.append(_md(Md.AUCTION, o.instrument, 0, o.price, o.quantity))
        elif o.kind == Oc.SNAPSHOT:
            if o.snap_part == SNAP_BEGIN:
                md.append(_md(Md.SNAP_BEGIN, o.instrument, 0, o.price, o.quantity))
            elif o.snap_part == SNAP_LEVEL:
                md.append(_md(Md.SNAP_LEVEL, o.instrument, o.side, o.price, o.quantity))
            elif o.snap_part == SNAP_END:
                md.append(_md(Md.SNAP_END, o.instrument, 0, 0, o.quantity))
            else:
                raise ValueError("snapshot outcome without a part")
        elif o.kind == Oc.LEVEL:
            pass
        else:
            raise ValueError(f"outcome kind {o.kind} is not generated")

        if o.md_valid:
            md.append(_md(Md.LEVEL, o.instrument, o.md_side, o.md_price, o.md_qty))

        if journal is not None:
            if isinstance(journal, Report):
                journal = replace(journal, seq=jseq).beats()
            else:
                journal[0] |= jseq
            exp.journal.append(journal)
            jseq = (jseq + 1) & MASK32
        position = len(exp.journal)
        if reports:
            exp.reports.append(reports)
            exp.report_positions.append(position)
        for msg in md:
            msg.seq = mseq
            mseq = (mseq + 1) & MASK32
            exp.md.append(msg)
            exp.md_positions.append(position)
    return exp
