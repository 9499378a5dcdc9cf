#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy of the tree and run its test.

The mutants are deliberate test bugs. A mutant is killed when its test fails,
including by the testbench's cycle watchdog; a build error or a wall-clock
time-out is not a kill. The test column names the check of each row:
unit:<unit> or top:<TEST-ID> must fail, eqy:<file> must prove the mutant
equivalent (the proof runs on a copy of the original and of the mutated RTL),
and "waived: <reason>" is reported and counted apart. A row with "-" fails.
A top-level check may name an assertion (top:<TEST-ID>/<assertion>), which
must then appear in the failing log. The rows of dv/mutants/directed.tsv are
deliberate test bugs written for one checker and run after the drawn ones.
With --find, each drawn mutant is tried against the candidate tests of its
unit, and the first that kills it is written into the table.
"""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_units import load_known  # noqa: E402
from run_tests import sim_command  # noqa: E402
import top_tests  # noqa: E402
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
DIRECTED = ROOT / "dv" / "mutants" / "directed.tsv"
WALL_TIMEOUT = 900
EQY_TIMEOUT = 900
TOP_CANDIDATES = ["TOP-BYP-02", "TOP-ABT-01", "TOP-ERR-03", "TOP-ERR-01", "TOP-ERR-09",
                  "TOP-REF-01", "TOP-REG-01", "TOP-QUE-01", "TOP-MEM-01", "TOP-WIN-02",
                  "TOP-PIX-01", "TOP-RST-01", "TOP-STR-01", "TOP-STR-ERR-01", "TOP-STR-RST-01",
                  "TOP-STR-ABT-02", "TOP-STR-QUE-01"]


def read_table(path=TABLE):
    lines = [l for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")]
    head = lines[0].split("\t")
    return head, [dict(zip(head, l.split("\t"))) for l in lines[1:]]


def write_table(head, rows):
    TABLE.write_text("\t".join(head) + "\n" +
                     "".join("\t".join(r[h] for h in head) + "\n" for r in rows))


def locate(lines, row):
    """Index of the mutated line: the drawn line number, or where the same text
    has moved since the draw (the nearest occurrence); None when it is gone."""
    n = int(row["line"]) - 1
    if n < len(lines) and lines[n].strip() == row["old"]:
        return n
    hits = [i for i, l in enumerate(lines) if l.strip() == row["old"]]
    return min(hits, key=lambda i: abs(i - n)) if hits else None


def make_copy(row, work):
    """A copy of rtl/ and dv/ with the mutant applied; None when its line is gone."""
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / part, copy / part,
                        ignore=shutil.ignore_patterns("__pycache__"))
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    n = locate(lines, row)
    if n is None:
        return None
    indent = lines[n][:len(lines[n]) - len(lines[n].lstrip())]
    lines[n] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return copy


def top_test(test_id):
    return next(t for t in top_tests.TESTS if t.test_id == test_id)


def top_case(test_id, cases):
    """Generate the case of a top-level test once, from the unmutated model."""
    folder = cases / test_id
    if not (folder / "script.txt").exists():
        top_test(test_id).generate().save(folder)
    return folder


def run_test(test, tree, cases, log):
    """Returns 'pass', 'fail', 'other' (failed without the named assertion) or
    'error' (build error or wall-clock time-out)."""
    kind, _, name = test.partition(":")
    name, _, assertion = name.partition("/")
    if kind == "unit":
        cmd = [sys.executable, str(tree / "dv" / "run_units.py"), name, "--root", str(tree),
               "--seeds", "1", "-j", "2", "--out", str(log.parent / (log.stem + "_units"))]
    else:
        # the same command as the top-level runner, seed and random start state included
        test_def = top_test(name)
        cmd = sim_command(test_def.build, test_def, top_case(name, cases))
    try:
        res = subprocess.run(cmd, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             text=True, timeout=WALL_TIMEOUT)
    except subprocess.TimeoutExpired:
        log.write_text("wall-clock time-out\n")
        return "error"
    log.write_text(" ".join(cmd) + "\n" + res.stdout)
    out = res.stdout
    # A runner or simulator ended by a signal (out of memory, for one) is no kill.
    if res.returncode < 0:
        return "error"
    if kind == "unit":
        if "build error" in out or "killed by signal" in out:
            return "error"
        return "pass" if res.returncode == 0 else "fail"
    if re.search(r"^\S+:\d+:(\d+:)? error", out, re.M) and "ProcAssertFail" not in out \
            and "PASS" not in out and "FAIL" not in out:
        return "error"
    passed = res.returncode == 0 and any(l.startswith("PASS %s" % name) for l in out.splitlines())
    if passed:
        return "pass"
    return "fail" if not assertion or re.search(r"\b%s\b" % re.escape(assertion), out) else "other"


def run_eqy(config, copy, log):
    """Prove the mutant equivalent: 'proved', 'unproved' or 'error'."""
    work = copy / "eqy"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir()
    shutil.copytree(ROOT / "rtl", work / "gold" / "rtl")
    shutil.copytree(copy / "rtl", work / "gate" / "rtl")
    cmd = ["eqy", "-f", "-j", "4", "-d", "proof", str(ROOT / config)]
    # eqy in a session of its own, so that a time-out also ends its solvers
    proc = subprocess.Popen(cmd, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        out, _ = proc.communicate(timeout=EQY_TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        log.write_text("wall-clock time-out\n")
        return "error"
    log.write_text(" ".join(cmd) + "\n" + out)
    last = out.rstrip().splitlines()[-1:]
    if proc.returncode == 0 and (work / "proof" / "PASS").exists() and \
            last and last[0].endswith("DONE (PASS, rc=0)"):
        return "proved"
    return "unproved"


def candidates(row):
    own = "unit:asg_%s" % row["unit"]
    tests = [own] if (ROOT / "dv" / "unit" / ("asg_" + row["unit"])).exists() else []
    return tests + ["top:%s" % t for t in TOP_CANDIDATES]


def process(row, work, cases, find):
    copy = make_copy(row, work)
    if copy is None:
        return row["id"], "line gone", None
    tests = candidates(row) if find else [row["test"]]
    if tests[0].startswith("eqy:"):
        log = work / ("%s_eqy.log" % row["id"])
        outcome = run_eqy(tests[0][4:], copy, log)
        return row["id"], "%s by %s" % (outcome, tests[0]), None
    for test in tests:
        log = work / ("%s_%s.log" % (row["id"], test.replace(":", "_").replace("/", "_")))
        outcome = run_test(test, copy, cases, log)
        if outcome == "error":
            return row["id"], "does not build or timed out (%s)" % test, None
        if outcome == "fail":
            return row["id"], "killed by %s" % test, test
        if outcome == "other":
            return row["id"], "failed %s, but not by its assertion" % test, None
    return row["id"], "survived %s" % ",".join(tests), None


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("ids", nargs="*")
    ap.add_argument("--find", action="store_true")
    ap.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    ap.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    args = ap.parse_args()

    work = pathlib.Path(args.out).resolve()
    cases = work / "cases"
    work.mkdir(parents=True, exist_ok=True)
    head, rows = read_table()
    directed = [] if args.find else read_table(DIRECTED)[1]
    chosen = [r for r in rows + directed if not args.ids or r["id"] in args.ids]
    failed = waived = 0
    if not args.find:
        for r in [r for r in chosen if r["test"] == "-"]:
            print("%s not run: no catching test recorded" % r["id"])
            failed += 1
        for r in [r for r in chosen if r["test"].startswith("waived:")]:
            print("%s %s" % (r["id"], r["test"]))
            waived += 1
        chosen = [r for r in chosen if r["test"] != "-" and not r["test"].startswith("waived:")]
    for name in {r["test"].partition(":")[2].partition("/")[0] for r in chosen
                 if r["test"].startswith("top:")} | (set(TOP_CANDIDATES) if args.find else set()):
        top_case(name, cases)

    known = {name[4:]: reason for name, reason in load_known().items()
             if name.startswith("MUT-")}
    passed = known_failed = 0
    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for mid, verdict, test in pool.map(lambda r: process(r, work, cases, args.find), chosen):
            results[mid] = (verdict, test)
            print("%s %s" % (mid, verdict))
            sys.stdout.flush()
            ok = verdict.startswith(("killed", "proved"))
            if mid in known and ok:
                print("%s listed in dv/known_issues.txt but now passes" % mid)
                failed += 1
            elif mid in known:
                print("%s known: %s" % (mid, known[mid]))
                known_failed += 1
            elif ok:
                passed += 1
            else:
                failed += 1
    if args.find:
        for r in rows:
            if r["id"] in results and results[r["id"]][1]:
                r["test"] = results[r["id"]][1]
        write_table(head, rows)
    if waived:
        print("%d waived" % waived)
    if known_failed:
        print("%d known failures (dv/known_issues.txt)" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
