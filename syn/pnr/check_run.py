#!/usr/bin/env python3
"""Check the reports of layout runs and fail on anything unmet or missing."""

import argparse
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
PLATFORM = "ihp-sg13g2"

SLACK_LINE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)", re.M)
END_LINE = re.compile(
    r"^\S+(?:\s+\(\S+\))?\s+-?\d+\.\d+\s+-?\d+\.\d+\s+(-?\d+\.\d+)\s+\(VIOLATED\)", re.M
)
PATH_START = re.compile(r"^Startpoint: (\S+)", re.M)
PATH_END = re.compile(r"^Endpoint: (\S+)", re.M)
DRC_ITEM = re.compile(r"^\s*violation type:", re.M | re.I)

# The gated clock outputs of asg_pwr carry clocks and have no output delay.
CLOCK_PORTS = re.compile(r"^gclk_")

# Hold is repaired after clock tree synthesis and after global routing.
HOLD_REPAIR_LOGS = ("4_1_cts.log", "5_1_grt.log")
HOLD_MARGIN_LINE = re.compile(r"^repair_timing .*-hold_margin (-?[\d.]+)", re.M)
CONFIG_MARGIN = re.compile(r"^export\s+HOLD_SLACK_MARGIN\s*=\s*(-?[\d.]+)\s*$", re.M)
CONFIG = pathlib.Path(__file__).resolve().parent / "config.mk"


def read(path):
    try:
        return path.read_text(errors="replace")
    except OSError:
        return None


def read_number(path):
    text = read(path)
    if text is None or not text.strip().lstrip("-").isdigit():
        return None
    return int(text.strip())


def check_timing(reports, corner, check, result, faults):
    text = read(reports / f"6_signoff_{corner}_{check}.rpt")
    key = f"{check}_{corner}"
    if text is None:
        faults.append(f"{check} report of corner {corner} missing")
        return
    # The report holds one worst path a group (ports, register to register),
    # so the worst slack is the smallest of them, not the first.
    paths = list(SLACK_LINE.finditer(text))
    if not paths:
        faults.append(f"{check} report of corner {corner} holds no path")
        return
    worst = min(paths, key=lambda m: float(m.group(1)))
    slack = float(worst.group(1))
    total = sum(float(s) for s in END_LINE.findall(text))
    result[f"wns_{key}"] = f"{slack:.3f}"
    result[f"tns_{key}"] = f"{total:.3f}"
    if slack < 0 and total > slack + 0.0005:
        faults.append(f"{check} endpoints of corner {corner} unreadable")
    if total < 0 and slack >= 0:
        faults.append(f"{check} endpoints of corner {corner} violate with no violating path")
    if slack < 0:
        head = text[:worst.start()]
        start = list(PATH_START.finditer(head))
        end = list(PATH_END.finditer(head))
        faults.append(
            f"{check} at {corner}: {slack:.3f} ns from "
            f"{start[-1].group(1) if start else '?'} to {end[-1].group(1) if end else '?'}"
        )


def check_parts(table_path, result, faults):
    text = read(table_path)
    if text is None:
        faults.append("table of the proof by parts missing")
        return
    rows = [line.split("\t") for line in text.splitlines()[1:] if line.strip()]
    parts = []
    for row in rows:
        if row[0] == "fault":
            faults.append(f"proof by parts: {' '.join(row[1:])}")
        elif len(row) < 5:
            faults.append(f"proof by parts: unreadable line {' '.join(row)}")
        else:
            module, status, seconds = row[0], row[3], row[4]
            parts.append(f"{module}:{status}:{seconds}")
            if status != "0":
                verdict = "not run" if status == "None" else f"exit {status}"
                faults.append(f"equivalence of part {module}: {verdict}")
    if not parts:
        faults.append("proof by parts holds no part")
    result["parts"] = " ".join(parts) if parts else "none"


def check_run(run):
    name = run.name
    result = {"run": name}
    faults = []

    summary = read(run / "synth" / "summary.txt")
    if summary is None:
        faults.append("synthesis summary missing")
    else:
        cells = re.search(r"^cells (\d+)", summary, re.M)
        result["cells"] = cells.group(1) if cells else "?"

    flow_rc = read_number(run / "flow.rc")
    if flow_rc != 0:
        faults.append(f"layout flow ended with {flow_rc if flow_rc is not None else 'no status'}")

    reports = run / "flow" / "reports" / PLATFORM / name / "base"

    routing = read(reports / "6_signoff_routing.rpt")
    if routing is None:
        faults.append("routing report missing")
    else:
        fields = dict(re.findall(r"^(\w+) (\d+)$", routing, re.M))
        if "open_nets" not in fields or int(fields.get("routed_nets", 0)) == 0:
            faults.append("routing report unreadable")
        else:
            result["open_nets"] = fields["open_nets"]
            if int(fields["open_nets"]) > 0:
                faults.append(f"{fields['open_nets']} nets not routed")

    drc = read(reports / "5_route_drc.rpt")
    if drc is None:
        faults.append("router DRC report missing")
    else:
        count = len(DRC_ITEM.findall(drc))
        result["drc"] = str(count)
        if count > 0:
            faults.append(f"{count} router DRC violations")

    ports = read(reports / "6_signoff_ports.rpt")
    if ports is None:
        faults.append("port delay report missing")
    else:
        bare = [
            word
            for line in ports.splitlines()
            for word in line.split()
            if line.startswith(" ") and not CLOCK_PORTS.match(word)
        ]
        if bare:
            faults.append(f"ports without delay: {' '.join(bare[:8])}")

    for corner in CORNERS:
        for check in CHECKS:
            check_timing(reports, corner, check, result, faults)

    # The hold margin of the layout config, in every hold repair
    config = CONFIG_MARGIN.search(read(CONFIG) or "")
    logs = run / "flow" / "logs" / PLATFORM / name / "base"
    if config is None:
        faults.append("hold margin not found in the layout config")
    else:
        result["hold_margin"] = config.group(1)
        for log in HOLD_REPAIR_LOGS:
            margins = HOLD_MARGIN_LINE.findall(read(logs / log) or "")
            if not margins:
                faults.append(f"no hold repair found in {log}")
            elif any(float(margin) != float(config.group(1)) for margin in margins):
                faults.append(f"hold repair in {log} with margin {' '.join(margins)}, not {config.group(1)}")

    # The RTL against the synthesized netlist, and that against the routed one
    verdicts = []
    for step in ("netlist", "layout"):
        status = read_number(run / "eq" / f"{step}.rc")
        verdict = {None: "not run", 0: "equal"}.get(status, f"exit {status}")
        verdicts.append(verdict)
        if status != 0:
            faults.append(f"equivalence of the {step}: {verdict}")
    result["equivalence"] = "equal" if verdicts == ["equal", "equal"] else "/".join(verdicts)

    # A first step by parts passes only if every part was proved equal
    method = (read(run / "eq" / "method") or "").strip()
    result["first_step"] = method or "?"
    if method == "parts":
        check_parts(run / "eq" / "parts" / "parts.txt", result, faults)
    elif method != "whole":
        faults.append("method of the first proof step missing")

    # Array reads that can pass the end are RTL faults
    reads = read(run / "eq" / "x_reads.txt")
    if reads is None:
        faults.append("list of reads past an array end missing")
    else:
        places = [line.split()[0] for line in reads.splitlines() if line.strip()]
        result["x_reads"] = " ".join(places) if places else "none"
        if places:
            faults.append(f"array reads can pass the end at {' '.join(places)}")

    for column, path in (("run_time_s", run / "run_time_s"), ("proof_time_s", run / "eq" / "run_time_s")):
        seconds = read_number(path)
        result[column] = str(seconds) if seconds is not None else "?"
    result["status"] = "pass" if not faults else "FAIL"

    lines = [f"{key} {value}" for key, value in result.items()]
    lines += [f"fault {fault}" for fault in faults]
    (run / "result.txt").write_text("\n".join(lines) + "\n")
    return result, faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", type=pathlib.Path, help="run folders")
    parser.add_argument("--table", action="store_true", help="print one row for each run")
    args = parser.parse_args()

    columns = ["run", "cells", "hold_margin", "open_nets", "drc"]
    columns += [f"{w}_{c}_{k}" for c in CHECKS for k in CORNERS for w in ("wns", "tns")]
    columns += ["equivalence", "x_reads", "run_time_s", "proof_time_s", "status"]

    failed = False
    rows = []
    for run in args.runs:
        result, faults = check_run(run)
        failed |= bool(faults)
        rows.append([result.get(column, "-") for column in columns])
        if not args.table:
            for column in columns + [key for key in result if key not in columns]:
                print(f"{column:20s} {result.get(column, '-')}")
        for fault in faults:
            print(f"{run.name}: {fault}")

    if args.table:
        print("\t".join(columns))
        for row in rows:
            print("\t".join(row))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
