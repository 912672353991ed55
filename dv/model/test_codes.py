import re
from pathlib import Path

import pytest

from .codes import SV_ENUMS
from .layouts import EventMsg, MdMsg, OrderMsg, Report, SessionCfg

PKG = Path(__file__).resolve().parents[2] / "rtl" / "ame_pkg.sv"


def sv_literal(text):
    width, value = text.split("'")
    base = {"h": 16, "d": 10, "b": 2}[value[0]]
    return int(value[1:], base)


def sv_enums():
    text = PKG.read_text()
    enums = {}
    for body, name in re.findall(r"typedef enum logic(?: \[\d+:0\])? \{(.*?)\}\s*(\w+);", text, re.S):
        enums[name] = {key: sv_literal(value) for key, value in re.findall(r"(\w+)\s*=\s*(\d+'[hdb]\w+)", body)}
    return enums


@pytest.mark.parametrize("sv_name", sorted(SV_ENUMS))
def test_enum_matches_package(sv_name):
    enum, prefix = SV_ENUMS[sv_name]
    values = sv_enums()[sv_name]
    assert values, f"{sv_name} not found in {PKG}"
    ours = {member.name: member.value for member in enum}
    theirs = {(key[len(prefix):] if key.startswith(prefix) else key): value for key, value in values.items()}
    assert ours == theirs


@pytest.mark.parametrize("record, bits", [(OrderMsg, 256), (EventMsg, 256), (Report, 256), (MdMsg, 128),
                                          (SessionCfg, 32)])
def test_layout_covers_every_bit(record, bits):
    covered = 0
    for _, lsb, width, _ in record.LAYOUT:
        mask = ((1 << width) - 1) << lsb
        assert not covered & mask
        covered |= mask
    assert covered == (1 << bits) - 1
