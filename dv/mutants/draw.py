#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv.

Lines are drawn with shuf from a fixed random source, half from control logic
(conditions, state and handshake lines) and half from datapath lines. Each drawn
line gets the first operator of the fixed list that applies to it. Existing rows
are kept; a later draw only adds rows. A file given as file:first-last (spans
separated by commas) is drawn from those lines only.
"""
import argparse
import hashlib
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "),
    (" > ", " >= "), ("&&", "||"), ("||", "&&"), (" + ", " - "), (" - ", " + "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" & ", " | "), (" | ", " & "),
    (" ^ ", " | "), ("<<", ">>"), (">>", "<<"),
]
CONTROL_HINT = re.compile(r"\b(if|case|state|valid|ready|last|done|idle|stop|clear|"
                          r"start|full|empty|cnt|count|credit|busy|abort|err)\w*", re.I)
ASSIGN = re.compile(r"(<=|=)")


def unit_of(path):
    stem = path.stem
    for unit in ("regs", "rd", "wr", "rcache", "census", "cost", "sgm", "select",
                 "post", "pwr", "warp", "ram", "secded", "clock_gate", "spk"):
        if stem == f"asg_{unit}" or stem.startswith(f"asg_{unit}_"):
            return unit
    return stem


def target(arg):
    """A file argument: the path and the set of lines to draw from, None for all."""
    name, _, spans = arg.partition(":")
    lines = None
    if spans:
        lines = set()
        for span in spans.split(","):
            first, _, last = span.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    return ROOT / name, lines


def candidates(files):
    out = []
    for f, only in files:
        for n, text in enumerate(f.read_text().splitlines(), 1):
            if only is not None and n not in only:
                continue
            code = text.split("//")[0]
            if not code.strip() or code.strip().startswith(("`", "input", "output", "wire",
                                                            "reg", "localparam", "parameter")):
                continue
            if not ASSIGN.search(code) and not code.strip().startswith(("if", "else if")):
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL_HINT.search(code) else "data"
            out.append((f.relative_to(ROOT).as_posix(), n, kind, text))
    return out


def shuf(lines, seed):
    src = ROOT / "build" / "mutant_seed.bin"
    src.parent.mkdir(parents=True, exist_ok=True)
    src.write_bytes(hashlib.sha256(seed.encode()).digest() * 4096)
    res = subprocess.run(["shuf", "--random-source", str(src)], input="\n".join(lines),
                         capture_output=True, text=True, check=True)
    return res.stdout.splitlines()


ASSIGN_SPLIT = re.compile(r"^(\s*(?:assign\s+)?[\w\[\]\s:+*\-`'{},.]+?\s(?:<=|=)\s)(.*)$")


def mutate(text):
    """Apply the first operator that occurs in the expression of the line.

    The assignment itself (the target and its = or <=) is never changed, so a
    mutant always parses as the same kind of statement.
    """
    code, sep, comment = text.partition("//")
    m = ASSIGN_SPLIT.match(code)
    head, expr = (m.group(1), m.group(2)) if m else ("", code)
    for old, new in OPERATORS:
        if old in expr:
            return head + expr.replace(old, new, 1) + sep + comment
    return None


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--count", type=int, default=30)
    ap.add_argument("--seed", default="asg-mutants-1")
    ap.add_argument("files", nargs="+")
    args = ap.parse_args()

    rows = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(r.split("\t")[2], int(r.split("\t")[3])) for r in rows}
    files = [target(f) for f in args.files]
    pool = [c for c in candidates(files) if (c[0], c[1]) not in taken]
    keyed = {f"{c[0]}:{c[1]}": c for c in pool}
    order = shuf(sorted(keyed), args.seed)

    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    next_id = max([int(r.split("\t")[0][1:]) for r in rows] + [0]) + 1
    for key in order:
        path, line, kind, text = keyed[key]
        if want[kind] == 0:
            continue
        new = mutate(text)
        if new is None:
            continue
        rows.append("\t".join([f"M{next_id:02d}", unit_of(pathlib.Path(path)), path, str(line),
                               kind, text.strip(), new.strip(), "-"]))
        next_id += 1
        want[kind] -= 1
        if not any(want.values()):
            break
    TABLE.write_text(HEADER + "\n".join(rows) + "\n")
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
