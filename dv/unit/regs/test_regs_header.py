"""The C register header against the package and the register file RTL."""

import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "ame_regs.h"
sys.path.insert(0, str(ROOT / "dv" / "unit" / "session"))
from session_model import session_cfg  # noqa: E402


def snake(name):
    return re.sub(r"(?<!^)(?=[A-Z])", "_", name).upper()


def header_values(names, build_dir):
    """Compile a program that prints each macro, so the C preprocessor decides."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to check the header with"
    lines = ['#include <stdio.h>', f'#include "{HEADER}"', "int main(void) {"]
    for name in names:
        lines.append(f'  printf("%llu\\n", (unsigned long long)({name}));')
    lines += ["  return 0;", "}"]
    source = build_dir / "header_check.c"
    binary = build_dir / "header_check"
    source.write_text("\n".join(lines) + "\n")
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-o", str(binary), str(source)],
                   check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    values = [int(line) for line in output.splitlines()]
    assert len(values) == len(names)
    return dict(zip(names, values))


def expected_values():
    package = (ROOT / "rtl" / "ame_pkg.sv").read_text()
    regs = (ROOT / "rtl" / "ame_regs.sv").read_text()
    tick = (ROOT / "rtl" / "ame_seq_tick.sv").read_text()
    expect = {}
    for name, value in re.findall(r"\b(RSN_\w+)\s*=\s*8'd(\d+)", package):
        expect[f"AME_{name}"] = int(value)
    for name, value in re.findall(r"\b((?:EV|CMD)_\w+)\s*=\s*8'h([0-9a-fA-F]+)", package):
        if name != "EV_NONE":
            expect[f"AME_{name}"] = int(value, 16)
    for name, value in re.findall(r"\b(STATE_CMD_\w+)\s*=\s*3'd(\d+)", package):
        expect[f"AME_{name}"] = int(value)
    for name, value in re.findall(r"\b(STP_CANCEL_\w+)\s*=\s*2'd(\d+)", package):
        expect[f"AME_{name}"] = int(value)
    for name, value in re.findall(r"localparam logic \[ApbAddrW-1:0\] Addr(\w+) = 12'h(\w+);",
                                  regs):
        macro = f"AME_REG_{snake(name)}"
        if name in ("SessionCfg", "DropCount", "EgressDrop"):
            macro += "(0)"
        expect[macro] = int(value, 16)
    expect["AME_ID_VALUE"] = int(
        re.search(r"IdValue = 32'h([0-9a-fA-F_]+);", regs).group(1).replace("_", ""), 16)
    expect["AME_HIGH_WATER_RESET"] = int(re.search(r"HighWaterReset = 8'd(\d+);", regs).group(1))
    expect["AME_CMD_DEPTH"] = int(re.search(r"CmdDepth = (\d+);", regs).group(1))
    expect["AME_TICK_INTERVAL_MIN"] = int(
        re.search(r"MinInterval = ts_t'\((\d+)\);", tick).group(1))
    expect["AME_CMD_FIRST"] = expect["AME_CMD_INSTR_STATE"]
    expect["AME_CMD_LAST"] = expect["AME_CMD_RESUME_ALL"]
    expect["AME_CFG_THROTTLE_LIMIT_MASK"] = session_cfg(throttle_limit=0xffff)
    expect["AME_CFG_THROTTLE_SHIFT_MASK"] = session_cfg(throttle_shift=0x1f)
    expect["AME_CFG_CANCEL_ON_DISCONNECT"] = session_cfg(cancel_on_disconnect=1)
    expect["AME_CFG_STP_ACTION_MASK"] = session_cfg(stp_action=3)
    expect["AME_CFG_STP_GROUP_MASK"] = session_cfg(stp_group=0xff)
    expect["AME_CMD_WORD(0x17, 0x3f, 5)"] = 0x17 | 0x3F << 8 | 5 << 16
    expect["AME_REG_SESSION_CFG(7)"] = 0x05C
    expect["AME_REG_DROP_COUNT(7)"] = 0x11C
    expect["AME_REG_EGRESS_DROP(7)"] = 0x13C
    return expect


def test_header_matches_rtl(tmp_path):
    expect = expected_values()
    assert len([n for n in expect if n.startswith("AME_RSN_")]) == 36
    assert len([n for n in expect if n.startswith("AME_REG_")]) == 26
    got = header_values(sorted(expect), tmp_path)
    wrong = {name: (got[name], value) for name, value in expect.items() if got[name] != value}
    assert not wrong, f"header differs from RTL (header, RTL): {wrong}"
