"""The software register header agrees with the RTL's register map."""
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
DEFS = ROOT / "rtl" / "asg_defs.vh"
HEADER = ROOT / "sw" / "asg_regs.h"

# defines that name a bit position in the RTL and a mask in the header
BIT_GROUPS = ("ASG_CMD_", "ASG_REFUSE_", "ASG_IRQ_", "ASG_STATUS_RUNNING",
              "ASG_STATUS_ABORTING", "ASG_STATUS_HALTED", "ASG_COMPL_MEMERR",
              "ASG_COMPL_VALID")


def verilog_value(text):
    text = text.strip().replace("_", "")
    m = re.fullmatch(r"(\d*)'([hdb])([0-9a-fA-F]+)", text)
    if m:
        return int(m.group(3), {"h": 16, "d": 10, "b": 2}[m.group(2)])
    return int(text, 0)


def rtl_defines():
    out = {}
    for line in DEFS.read_text().splitlines():
        m = re.match(r"`define\s+(ASG_\w+)\s+(\S+)", line)
        if m and not m.group(2).startswith("`"):
            try:
                out[m.group(1)] = verilog_value(m.group(2))
            except ValueError:
                pass
    return out


def header_defines():
    out = {}
    for line in HEADER.read_text().splitlines():
        m = re.match(r"#define\s+(ASG_\w+)\s+(\S.*)$", line)
        if not m or "(" in m.group(1):
            continue
        body = m.group(2).strip()
        shift = re.fullmatch(r"\(1u << (\d+)\)", body)
        if shift:
            out[m.group(1)] = ("bit", int(shift.group(1)))
            continue
        num = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u", body)
        if num:
            out[m.group(1)] = ("value", int(num.group(1), 0))
    return out


def test_register_offsets_match():
    rtl = rtl_defines()
    hdr = header_defines()
    offsets = [n for n in rtl if n.startswith("ASG_REG_")]
    assert len(offsets) >= 30
    for name in offsets:
        assert name in hdr, f"{name} missing from the header"
        assert hdr[name] == ("value", rtl[name]), f"{name}: header {hdr[name]} rtl {rtl[name]:#x}"


def test_bit_positions_match():
    rtl = rtl_defines()
    hdr = header_defines()
    checked = 0
    for name, (kind, value) in hdr.items():
        if name.startswith(BIT_GROUPS) and name in rtl and kind == "bit":
            assert value == rtl[name], f"{name}: header bit {value} rtl bit {rtl[name]}"
            checked += 1
    assert checked >= 20


def test_codes_and_identification_match():
    rtl = rtl_defines()
    hdr = header_defines()
    for name in ("ASG_ID_VALUE", "ASG_VERSION_VALUE", "ASG_JOB_DONE", "ASG_JOB_ABORTED",
                 "ASG_JOB_BUS_ERROR", "ASG_JOB_PROT_ERROR", "ASG_RAM_CLASS_CACHE",
                 "ASG_RAM_CLASS_MEDIAN"):
        assert hdr[name] == ("value", rtl[name]), name


def test_header_compiles(tmp_path):
    src = tmp_path / "use.c"
    src.write_text('#include "asg_regs.h"\n'
                   "int main(void) { return (int)(ASG_REG_ECC_UNCORR_N(5) != 0x154u)"
                   " + (int)(ASG_SIZE(1024, 768) != 0x03000400u)"
                   " + (int)(ASG_STRIPE(64, 10) != 0x0A40u); }\n")
    exe = tmp_path / "use"
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent),
                    str(src), "-o", str(exe)], check=True)
    assert subprocess.run([str(exe)]).returncode == 0
