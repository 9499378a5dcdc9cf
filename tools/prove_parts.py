#!/usr/bin/env python3
"""Prove a netlist that keeps its modules against the RTL, one module at a time."""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

MODULE = re.compile(r"^module\s+(\S+?)\s*\(.*?^endmodule\b", re.M | re.S)
INSTANCE = re.compile(r"^\s+(\\\S+ |[A-Za-z_][\w$]*)\s+(\\\S+ |[A-Za-z_][\w$\[\].]*)\s*\(", re.M)
BOX_NOTE = re.compile(r"^// (\S+): (\S+)(?: #\((.*)\))?\s*$", re.M)
BOX_PARAMETER = re.compile(r"\.(\w+)\((.*?)\)(?:, |$)")
LITERAL = re.compile(r"^(\d+)'(s?)([hdbo])([0-9a-fA-F_xzXZ]+)$")
INPUT_PORT = re.compile(r"^\s*input\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;", re.M)


def read_modules(path):
    """Module name to its text, for every module in a Verilog file."""
    text = path.read_text()
    return {match.group(1): match.group(0) for match in MODULE.finditer(text)}


def instances(text, types):
    """Instance name to type, for instances of the given types."""
    found = {}
    for match in INSTANCE.finditer(text):
        kind, name = match.group(1).strip(), match.group(2).strip()
        if kind in types:
            found[name] = kind
    return found


def literal_value(text):
    """A parameter value as the reference notes give it, in decimal."""
    match = LITERAL.match(text.strip())
    if not match:
        raise ValueError(f"parameter value {text} is not a plain number")
    width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[base])
    if signed and value >> (int(width) - 1):
        value -= 1 << int(width)
    return str(value)


def box_notes(path):
    """Box name to (module, parameters) from the notes of a boxes file."""
    notes = {}
    for name, module, values in BOX_NOTE.findall(path.read_text()):
        parameters = [f"{key}={literal_value(value)}" for key, value in BOX_PARAMETER.findall(values or "")]
        notes[name] = (module, parameters)
    return notes


def connection(text, instance, pin):
    """The net on one pin of one instance, as written."""
    body = re.search(rf"^\s+\S+\s+{re.escape(instance)}\s*\((.*?)\n\s*\);", text, re.M | re.S)
    if body is None:
        return None
    net = re.search(rf"\.{re.escape(pin)}\((.*?)\)(?:,|\s*$)", body.group(1), re.M)
    return net.group(1).strip() if net else None


def folder_name(module):
    return re.sub(r"[^\w]", "_", module)


class Part:
    def __init__(self, module, base, parameters, reset):
        self.module = module  # name in the netlist
        self.base = base  # name in the RTL
        self.parameters = parameters
        self.reset = reset
        self.children = {}  # instance to netlist module
        self.boxes = {}  # netlist module of a child to its box name in the reference
        self.status = None
        self.seconds = None


def run(command, log, cwd=None):
    with open(log, "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd).returncode


def reference(args, part, folder, children):
    command = [args.gatesyn, "ref", "--top", part.base]
    for parameter in part.parameters:
        command += ["-G", parameter]
    command += ["--modules-apart", "--boxes-by-parameters", "--hierarchical"]
    for child in sorted(children):
        command += ["--blackbox", child]
    command += args.ref_option
    command += ["--findings", str(folder / "findings.txt"), "-o", str(folder / "in" / "ref.v")]
    return run(command, folder / "ref.log")


def job_text(args, part, hints):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{part.base}'",
        f"verilog_design2_top: '{part.module}'",
        "liberty_files: [" + ", ".join(f"'{lib}'" for lib in args.liberty) + "]",
        "mode: replace",
        f"clock: [{', '.join(repr(clock) for clock in args.clock)}]",
        f"budget_wall_s: {args.wall}",
        "golden_x: free",
        "coarse_cells: true",
        "report_json: 'report.json'",
    ]
    if args.control_rule_off:
        lines.append("control_rule: off")
    if hints:
        lines.append(f"hints: [{', '.join(repr(hint) for hint in hints)}]")
    if part.reset:
        lines.append(f"reset: {{{args.reset}: 0}}")
        lines.append(f"reset_cycles: {args.reset_cycles}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=pathlib.Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("-G", dest="parameter", action="append", default=[])
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--ref-option", action="append", default=[], help="passed to the reference as is")
    parser.add_argument("--liberty", action="append", default=[])
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--hints", type=pathlib.Path, help="stages of the whole design, for the top part")
    parser.add_argument("--wall", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--control-rule-off", action="store_true")
    parser.add_argument("--only", help="prove this module of the netlist alone")
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()
    args.clock = args.clock or ["clk"]

    modules = read_modules(args.netlist)
    if args.top not in modules:
        print(f"parts: no module {args.top} in {args.netlist}")
        return 4
    shutil.rmtree(args.out, ignore_errors=True)
    args.out.mkdir(parents=True)

    # REFERENCES, TOP DOWN
    # Each module is proved against its own RTL at the parameters of its place,
    # which come from the box notes of its parent's reference, paired with the
    # netlist by instance name. The modules it instantiates are black boxes on
    # both sides. A module is held in reset only if its reset pin is the reset
    # port of a parent that is itself held, and its other inputs stay free.
    top_reset = args.reset in INPUT_PORT.findall(modules[args.top])
    parts = {args.top: Part(args.top, args.top, args.parameter, top_reset)}
    queue = [args.top]
    faults = []
    while queue:
        part = parts[queue.pop(0)]
        folder = args.out / folder_name(part.module)
        (folder / "in").mkdir(parents=True)
        part.children = instances(modules[part.module], set(modules))
        bases = {re.sub(r"(__[0-9a-f]+|\$v?\d+)$", "", module) for module in part.children.values()}
        if reference(args, part, folder, bases) != 0:
            faults.append(f"{part.module}: reference failed, log in {folder / 'ref.log'}")
            part.status = 4
            continue
        ref_text = (folder / "in" / "ref.v").read_text()
        notes = box_notes(folder / "in" / "ref.v.boxes")
        ref_boxes = instances(ref_text, set(notes))
        for instance, module in sorted(part.children.items()):
            box = ref_boxes.get(instance)
            if box is None:
                faults.append(f"{part.module}: instance {instance} of {module} has no box in the reference")
                continue
            base, parameters = notes[box]
            if part.boxes.setdefault(module, box) != box:
                faults.append(f"{part.module}: {module} stands for two boxes of the reference")
                continue
            reset = part.reset and connection(ref_text, instance, args.reset) == args.reset
            known = parts.get(module)
            if known is None:
                parts[module] = Part(module, base, parameters, reset)
                queue.append(module)
            elif (known.base, known.parameters) != (base, parameters):
                faults.append(f"{module}: placed with unlike parameters")
            else:
                known.reset = known.reset and reset

    missing = set(modules) - set(parts)
    for module in sorted(missing):
        faults.append(f"{module}: in the netlist but placed nowhere below {args.top}")

    # CANDIDATES
    for part in parts.values():
        if part.status is not None:
            continue
        folder = args.out / folder_name(part.module)
        text = modules[part.module]
        for module, box in part.boxes.items():
            text = re.sub(rf"^(\s+){re.escape(module)}(\s)", rf"\g<1>{box}\g<2>", text, flags=re.M)
        (folder / "in" / "net.v").write_text(text + "\n")
        hints = []
        if part.module == args.top and args.hints:
            shutil.copytree(args.hints, folder / "in" / "stages")
            hints.append("in/stages")
        (folder / "job.yaml").write_text(job_text(args, part, hints))

    # PROOFS
    def prove(part):
        folder = args.out / folder_name(part.module)
        start = time.time()
        status = run([args.eqcheck, "--config", "job.yaml"], folder / "eqcheck.log", cwd=folder)
        return part, status, round(time.time() - start)

    if args.only and args.only not in parts:
        faults.append(f"{args.only}: no such part to prove alone")
    proved = [part for part in parts.values() if not args.only or part.module == args.only]
    pending = [part for part in proved if part.status is None]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for part, status, seconds in pool.map(prove, pending):
            part.status, part.seconds = status, seconds

    with open(args.out / "parts.txt", "w") as table:
        table.write("module\treference\treset\tstatus\tseconds\tparameters\n")
        for part in parts.values():
            table.write(
                f"{part.module}\t{part.base}\t{int(part.reset)}\t{part.status}\t"
                f"{part.seconds if part.seconds is not None else '-'}\t{' '.join(part.parameters) or '-'}\n"
            )
        for fault in faults:
            table.write(f"fault\t{fault}\n")
    for fault in faults:
        print(f"parts: {fault}")
    statuses = {part.status for part in proved}
    if faults or not statuses:
        return 4
    if 1 in statuses:
        return 1
    return max(statuses)


if __name__ == "__main__":
    sys.exit(main())
