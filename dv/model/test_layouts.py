import random

from .codes import Rtype
from .layouts import (EventMsg, JournalRecord, MdMsg, OrderMsg, Report, SeqItem, beats_to_bytes, bytes_to_beats,
                      from_beats, to_beats)


def test_order_message_bits():
    msg = OrderMsg(timestamp=0x0123456789ABCDEF, session_seq=0x11223344, msg_type=1, instrument=0x3F, side=1,
                   ord_type=1, tif=2, post_only=1, mc_instr_filter=1, mc_side_filter=1, reserved=0x1FF,
                   clordid=0xAABBCCDD, orig_or_display=0x55667788, price=-2, quantity=0x01020304)
    beats = msg.beats()
    assert beats[0] == 0x0123456789ABCDEF
    assert beats[1] == (0x1FF << 55) | (1 << 54) | (1 << 53) | (1 << 52) | (2 << 50) | (1 << 49) | (1 << 48) \
        | (0x3F << 40) | (1 << 32) | 0x11223344
    assert beats[2] == 0x55667788AABBCCDD
    assert beats[3] == 0x01020304FFFFFFFE
    assert OrderMsg.from_beats(beats) == msg
    assert msg.to_bytes()[0] == 0xEF


def test_report_and_md_bits():
    rep = Report(seq=7, rtype=Rtype.FILL, reason=45, instrument=9, side=1, aggressor=1, session=5, clordid=3,
                 handle=0xFFFF, other_session=6, price=-100, quantity=10, leaves=2, match_or_leaves2=99)
    beats = rep.beats()
    assert beats[0] == (5 << 58) | (1 << 57) | (1 << 56) | (9 << 48) | (45 << 40) | (0x03 << 32) | 7
    assert beats[1] == (6 << 48) | (0xFFFF << 32) | 3
    assert beats[2] == (10 << 32) | (0xFFFFFFFF - 99)
    assert beats[3] == (99 << 32) | 2
    assert Report.from_beats(beats) == rep
    md = MdMsg(seq=1, mtype=2, instrument=4, side=1, price=5, quantity=6)
    assert md.beats() == [(1 << 48) | (4 << 40) | (2 << 32) | 1, (6 << 32) | 5]


def test_event_and_journal_round_trip():
    rng = random.Random(4)
    for _ in range(200):
        event = EventMsg(timestamp=rng.getrandbits(64), code=rng.getrandbits(8), session=rng.getrandbits(8),
                         instrument=rng.getrandbits(8), arg=rng.getrandbits(64))
        assert EventMsg.unpack(event.pack()) == event
        item = SeqItem(gseq=rng.getrandbits(64), is_event=True, port=rng.getrandbits(3), payload=event.pack())
        record = JournalRecord(report=Report(seq=5, rtype=Rtype.JNL_INPUT_EVENT, session=item.port), item=item)
        beats = record.beats()
        assert len(beats) == 6 and beats[1] == item.gseq
        back = JournalRecord.from_beats(beats)
        assert back.item == item and back.report == record.report
    assert bytes_to_beats(beats_to_bytes([1, 2])) == [1, 2]
    assert to_beats(from_beats([3, 4, 5]), 3) == [3, 4, 5]
