#!/usr/bin/env python3
"""Run the unit testbenches under dv/unit/ in the simulator.

Each folder dv/unit/<unit>/ holds tb_<unit>.sv and tb.f. A test passes when the
simulator exits 0 and prints "PASS"; a test named in dv/known_issues.txt that
fails is reported as known. The last line is "N passed, N failed".

A unit folder may also hold cases.py, which writes the unit's cases into a
folder of the run's logs before the unit is built; the testbench gets that
folder as +cases=DIR.
"""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
TIMEOUT = 900
OUTPUT_KEEP = 1 << 20
SEEDS = (1, 2)
COMPILE_ERROR = re.compile(r"^\S+:\d+:(\d+:)? error", re.M)
SIMULATE = ROOT / "tools" / "simulate.py"
UNOPTIMISED = "OPT_FAST=-O0 OPT_GLOBAL=-O0"


def load_known():
    known = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def make_cases(unit, root, log_dir):
    """Run the unit's case generator, if it has one; (folder or None, error or "")."""
    script = root / "dv" / "unit" / unit / "cases.py"
    if not script.exists():
        return None, ""
    out = (log_dir / ("%s_cases" % unit)).resolve()
    res = subprocess.run([sys.executable, str(script), "--out", str(out)], cwd=root,
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (log_dir / ("%s_cases.log" % unit)).write_text(res.stdout)
    if res.returncode != 0:
        lines = res.stdout.strip().splitlines()
        return None, "case generation failed: %s" % (lines[-1] if lines else "exit code %d"
                                                      % res.returncode)
    return out, ""


def sim_command(sim, unit, seed, root, params=(), coverage=None, cases=None):
    """The command that compiles and runs one unit testbench.

    With a coverage folder, the build counts lines, branches and cover points
    and goes to <coverage>/unit/<unit>, and each run writes its own data file.
    """
    tb_files = [l.strip() for l in (root / "dv" / "unit" / unit / "tb.f").read_text().splitlines()
                if l.strip() and not l.startswith("#")]
    sva = sorted(str(p.relative_to(root)) for p in (root / "dv" / "sva").glob("*.sv"))
    top = "tb_%s" % unit
    plusargs = ["+seed=%d" % seed] + (["+cases=%s" % cases] if cases else [])
    if sim == "default":
        cmd = [sys.executable, str(SIMULATE), "--top", top, "--seed", str(seed),
               "--define", "ASG_BEHAVIOURAL_RAM", "--incdir", "rtl", "--filelist", "rtl/asg.f"]
        cmd += ["--param=%s" % p for p in params]
        return [cmd + tb_files + sva + plusargs]
    mdir = root / "build" / "unit" / unit
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", "4",
             "+define+ASG_BEHAVIOURAL_RAM", "-Irtl", "-f", "rtl/asg.f"] + tb_files + sva
    if coverage:
        # Without optimisation the C++ compile takes about a third of the time, and the
        # short unit runs lose less than that.
        mdir = coverage / "unit" / unit
        build += ["--coverage-line", "--coverage-user", "-MAKEFLAGS", UNOPTIMISED]
    mdir.parent.mkdir(parents=True, exist_ok=True)
    build += ["--top-module", top, "-Mdir", str(mdir)] + ["-G%s" % p for p in params]
    run = [str(mdir / ("V" + top)), "+verilator+rand+reset+2",
           "+verilator+seed+%d" % seed] + plusargs
    if coverage:
        run.append("+verilator+coverage+file+%s" % (coverage / "data" /
                                                       ("unit_%s_seed%d.dat" % (unit, seed))))
    return [build, run]


def run_capped(cmd, root, spool):
    """Run a step with its output spooled to a file, and keep at most the first and
    last OUTPUT_KEEP bytes, since a checker that fires in every cycle until
    the watchdog can print gigabytes."""
    with open(spool, "w") as out:
        res = subprocess.run(cmd, cwd=root, stdout=out, stderr=subprocess.STDOUT,
                             timeout=TIMEOUT)
    size = spool.stat().st_size
    with open(spool, "rb") as out:
        if size <= 2 * OUTPUT_KEEP:
            text = out.read().decode(errors="replace")
        else:
            head = out.read(OUTPUT_KEEP).decode(errors="replace")
            out.seek(size - OUTPUT_KEEP)
            text = "%s\n[%d bytes left out]\n%s" % (head, size - 2 * OUTPUT_KEEP,
                                                  out.read().decode(errors="replace"))
    res.stdout = text
    spool.unlink()
    return res


def run_unit(sim, unit, seed, root, log_dir, coverage=None, cases=(None, "")):
    start = time.time()
    log = log_dir / ("%s_seed%d.log" % (unit, seed))
    if cases[1]:
        log.write_text(cases[1] + "\n")
        return False, cases[1], time.time() - start
    text = []
    for step, cmd in enumerate(sim_command(sim, unit, seed, root, coverage=coverage,
                                           cases=cases[0])):
        try:
            res = run_capped(cmd, root, log_dir / ("%s_seed%d_step%d.out" % (unit, seed, step)))
        except subprocess.TimeoutExpired:
            log.write_text("\n".join(text) + "\ntimed out\n")
            return False, "timed out after %d s" % TIMEOUT, time.time() - start
        text.append(" ".join(shlex.quote(c) for c in cmd))
        text.append(res.stdout)
        if res.returncode < 0:
            log.write_text("\n".join(text))
            return False, "killed by signal %d" % -res.returncode, time.time() - start
        if res.returncode != 0:
            log.write_text("\n".join(text))
            # A Verilator build is the first step; the simulator reports
            # compile errors as file:line: error.
            compile_error = COMPILE_ERROR.search(res.stdout) if sim == "default" else None
            if (sim == "verilator" and step == 0) or compile_error:
                return False, "build error: %s" % (compile_error.group(0) if compile_error
                                                   else "see %s" % log), time.time() - start
            errors = [l.strip() for l in res.stdout.splitlines()
                      if "rror" in l or "FAIL" in l or "failed" in l]
            return False, errors[0] if errors else "exit code %d" % res.returncode, \
                time.time() - start
    log.write_text("\n".join(text))
    if not any(l.startswith("PASS") for l in text[-1].splitlines()):
        return False, "no PASS line", time.time() - start
    return True, "", time.time() - start


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("units", nargs="*", help="units to run (default: all)")
    ap.add_argument("--sim", default="default", choices=("default", "verilator"),
                    help="default: the team simulator through tools/simulate.py")
    ap.add_argument("--seeds", default=",".join(str(s) for s in SEEDS))
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--root", default=str(ROOT), help="tree to test (a mutant copy)")
    ap.add_argument("--out", default=None, help="log folder")
    ap.add_argument("--coverage", metavar="DIR", default=None,
                    help="build with line, branch and cover point coverage into DIR "
                         "(verilator only); each run writes DIR/data/unit_<unit>_seed<N>.dat")
    args = ap.parse_args()
    if args.coverage and args.sim != "verilator":
        ap.error("--coverage needs --sim verilator")
    coverage = pathlib.Path(args.coverage).resolve() if args.coverage else None
    if coverage:
        (coverage / "data").mkdir(parents=True, exist_ok=True)
        (coverage / "unit").mkdir(exist_ok=True)

    root = pathlib.Path(args.root).resolve()
    units = args.units or sorted(p.name for p in (root / "dv" / "unit").iterdir()
                                 if (p / "tb.f").exists())
    seeds = [int(s) for s in args.seeds.split(",")]
    log_dir = pathlib.Path(args.out or root / "build" / "unit_logs")
    log_dir.mkdir(parents=True, exist_ok=True)
    known = load_known()

    cases = {u: make_cases(u, root, log_dir) for u in units}
    jobs = [(u, s) for u in units for s in seeds]
    workers = 1 if args.sim == "verilator" else max(1, args.jobs // 2)
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        futures = {pool.submit(run_unit, args.sim, u, s, root, log_dir, coverage, cases[u]):
                   (u, s) for u, s in jobs}
        for fut in concurrent.futures.as_completed(futures):
            unit, seed = futures[fut]
            ok, msg, secs = fut.result()
            name = "UNIT-%s" % unit
            if ok and name in known:
                print("XPASS %-16s seed %d %6.1fs  listed in known_issues.txt but passes"
                      % (unit, seed, secs))
                failed += 1
            elif ok:
                print("PASS  %-16s seed %d %6.1fs" % (unit, seed, secs))
                passed += 1
            elif name in known:
                print("KNOWN %-16s seed %d %6.1fs  %s (%s)" % (unit, seed, secs, known[name], msg))
                known_failed += 1
            else:
                print("FAIL  %-16s seed %d %6.1fs  %s" % (unit, seed, secs, msg))
                failed += 1
            sys.stdout.flush()
    if known_failed:
        print("%d known failures (dv/known_issues.txt)" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
