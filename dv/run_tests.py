#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
import traceback
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import top_tests  # noqa: E402
from run_units import UNOPTIMISED, load_known  # noqa: E402

TB_FILES = ["dv/tb/tb_apb_host.sv", "dv/tb/tb_axi_mem.sv", "dv/tb/tb_scoreboard.sv",
            "dv/tb/tb_top.sv"]
# Covergroups of the test plan, bound into asg_top in coverage builds only
COVER_FILE = "dv/tb/tb_cover.sv"
TEST_TIMEOUT = 1800
# Tests that also start the engine from unknown values (four-state), so that a
# control register left out of reset shows up as X; all others start from
# random values.
X_START = {"TOP-REG-01", "TOP-RST-01", "TOP-BYP-01"}


def select(tests, patterns, run_long, run_all):
    chosen = []
    for test in tests:
        if patterns:
            if any(re.fullmatch(p.replace("*", ".*"), test.test_id) or p in test.tags
                   for p in patterns):
                chosen.append(test)
        elif run_all or run_long == ("long" in test.tags):
            chosen.append(test)
    return chosen


def sram_models():
    """The PDK's SRAM macro models, for runs on the synthesis path of the RAM wrappers."""
    folder = Path(os.environ.get("PDK_ROOT", "/nonexistent")) / "ihp-sg13g2" / "libs.ref" / \
        "sg13g2_sram" / "verilog"
    cores = [folder / "RM_IHPSG13_1P_core_behavioral_bm_bist.v",
             folder / "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"]
    macros = sorted(folder.glob("RM_IHPSG13_*_c?_bm_bist.v"))
    missing = [str(p) for p in cores if not p.is_file()]
    if missing or not macros:
        raise FileNotFoundError("no SRAM macro models under %s (check PDK_ROOT)" % folder)
    return [str(p) for p in cores + macros]


def rtl_defines(test):
    """Defines of an RTL run: the behavioural array with injection sites, or the
    synthesis path of the RAM wrappers with the functional macro models."""
    if test.synthesis_rams:
        return ["FUNCTIONAL"]
    return ["ASG_BEHAVIOURAL_RAM", "ASG_TB_FLIP_SITES"]


def rtl_options(test):
    """Options of tools/simulate.py that select the RTL of a test."""
    cmd = []
    for define in rtl_defines(test):
        cmd += ["--define", define]
    cmd += ["--filelist", "rtl/asg.f"]
    if test.synthesis_rams:
        for model in sram_models():
            cmd += ["--library", model]
    return cmd


def sim_command(config, test, case_dir, netlist=None):
    """The simulator command that compiles and runs one case of tb_top.

    A netlist (a Netlist) replaces the RTL: it runs from unknown values with the
    cell models, without the bound checkers and injection sites.
    """
    cfg = top_tests.BUILDS[config]
    cmd = [sys.executable, str(ROOT / "tools" / "simulate.py"), "--top", "tb_top",
           "--seed", str(test.seed), "--incdir", "rtl", "--incdir", "dv/tb",
           "--param=MAX_WIDTH=%d" % cfg.max_width,
           "--param=MAX_DISP=%d" % cfg.max_disp, "--param=LANES=%d" % cfg.lanes,
           "--param=SPK_ROWS=%d" % cfg.spk_rows]
    if netlist:
        cmd += ["--define", "ASG_NETLIST", "--gate-level", "--threads", str(netlist.threads)]
        for cells in netlist.cells:
            cmd += ["--library", cells]
        if netlist.activity:
            cmd += ["--activity", str(netlist.activity), "--activity-scope", "tb_top.u_dut",
                    "--activity-from", "%.3f" % netlist.activity_from]
        return cmd + [netlist.path] + TB_FILES + ["+test=%s" % test.test_id,
                                                  "+case=%s" % case_dir]
    sva = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "dv" / "sva").glob("*.sv"))
    cmd += rtl_options(test)
    if test.test_id not in X_START:
        cmd += ["--random-init", "asg_top"]
    return cmd + TB_FILES + sva + ["+test=%s" % test.test_id, "+case=%s" % case_dir]


@dataclass
class Netlist:
    """A synthesized netlist of one build, with the cell and macro models it needs."""

    path: str
    cells: list
    threads: int = 2
    activity: Path = None
    activity_from: float = 0.0


def variant(test):
    """Name of the Verilator build that runs a test: its build configuration, with
    a suffix when it runs the synthesis path of the RAM wrappers."""
    return test.build + ("_synthesis_rams" if test.synthesis_rams else "")


def build(test, out_dir, jobs, log, sim="verilator", coverage=None):
    """Verilate tb_top for the variant of a test; returns (ok, binary or message).

    The default simulator compiles each case itself, so nothing is built here.
    With a coverage folder, lines, branches and cover points are counted.
    """
    if sim != "verilator":
        return True, sim
    config = test.build
    cfg = top_tests.BUILDS[config]
    mdir = out_dir / variant(test)
    filelist = ROOT / "rtl" / "asg.f"
    if not filelist.exists():
        return False, "rtl/asg.f missing"
    sva = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "dv" / "sva").glob("*.sv"))
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", str(jobs),
           "--timescale", "1ns/1ps"]
    cmd += ["+define+%s" % d for d in rtl_defines(test)] + ["-Irtl", "-Idv/tb", "-f", "rtl/asg.f"]
    if test.synthesis_rams:
        try:
            for model in sram_models():
                cmd += ["-v", model]
        except FileNotFoundError as err:
            return False, str(err)
    cmd += TB_FILES + sva
    cmd += ["--top-module", "tb_top", "-GMAX_WIDTH=%d" % cfg.max_width,
            "-GMAX_DISP=%d" % cfg.max_disp, "-GLANES=%d" % cfg.lanes,
            "-GSPK_ROWS=%d" % cfg.spk_rows, "-Mdir", str(mdir)]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user", COVER_FILE]
        # The sweep builds run a few short tests each, so they compile without optimisation,
        # which takes about a third of the time.
        if config != top_tests.DEFAULT:
            cmd += ["-MAKEFLAGS", UNOPTIMISED]
    mdir.mkdir(parents=True, exist_ok=True)
    with open(mdir / "build.log", "w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    binary = mdir / "Vtb_top"
    if result.returncode != 0 or not binary.exists():
        errors = [l for l in (mdir / "build.log").read_text().splitlines() if "%Error" in l]
        return False, "build failed: %s" % (errors[0] if errors else "see %s" % log)
    return True, binary


def run_one(test, binary, out_dir, coverage=None, netlist=None, timeout=TEST_TIMEOUT):
    """Generate and run one case; returns (passed, message, seconds)."""
    start = time.time()
    case_dir = out_dir / test.build / "cases" / test.test_id
    try:
        case = test.generate()
    except Exception as err:  # a generator that cannot produce its case fails the test
        return False, "generation failed: %s: %s" % (type(err).__name__, err), 0.0
    if case_dir.exists():
        shutil.rmtree(case_dir)
    case.save(case_dir)
    if binary == "default":
        cmd = sim_command(test.build, test, case_dir, netlist)
    else:
        cmd = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+%d" % test.seed,
               "+test=%s" % test.test_id, "+case=%s" % case_dir]
        if coverage:
            cmd.append("+verilator+coverage+file+%s"
                       % (coverage / "data" / ("top_%s.dat" % test.test_id)))
    try:
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=timeout, cwd=ROOT)
    except subprocess.TimeoutExpired:
        return False, "timed out after %d s" % timeout, time.time() - start
    (case_dir / "run.log").write_text(" ".join(cmd) + "\n" + result.stdout)
    lines = result.stdout.splitlines()
    passed = result.returncode == 0 and any(l.startswith("PASS %s" % test.test_id)
                                            for l in lines)
    if passed:
        perf = [l.strip() for l in lines if l.strip().startswith("perf:")]
        return True, perf[0] if perf else "", time.time() - start
    reasons = [l.strip() for l in lines
               if "FAIL" in l or "%Error" in l or "Assertion" in l or "ERROR" in l
               or re.match(r"^\S+:\d+: error", l)]
    reason = reasons[0] if reasons else "exit code %d, no PASS line" % result.returncode
    return False, reason, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="test IDs (wildcards allowed) or tags")
    parser.add_argument("--list", action="store_true", help="list the selected tests")
    parser.add_argument("--long", action="store_true", help="run only the tests tagged long")
    parser.add_argument("--all", action="store_true", help="run every test")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", default=str(ROOT / "build" / "top"),
                        help="build and case folder")
    parser.add_argument("--sim", default="default", choices=("default", "verilator"),
                        help="default: the team simulator (tools/simulate.py) compiles each "
                             "case; verilator builds once per build configuration")
    parser.add_argument("--coverage", metavar="DIR", default=None,
                        help="count lines, branches and cover points (verilator only); "
                             "each test writes DIR/data/top_<test>.dat")
    parser.add_argument("--netlist", metavar="FILE", default=None,
                        help="run a synthesized netlist of asg_top instead of the RTL")
    parser.add_argument("--netlist-build", metavar="NAME", default=None,
                        help="the build that the netlist was synthesized at")
    parser.add_argument("--cells", metavar="FILE", action="append", default=[],
                        help="cell or macro models of the netlist, repeated")
    parser.add_argument("--timeout", type=int, default=TEST_TIMEOUT,
                        help="seconds a test (default %(default)s)")
    parser.add_argument("--seeds", metavar="FIRST:COUNT[:PROFILE]", default=None,
                        help="run the random speckle cases of these seeds in place of the "
                             "list, profile mixed (default), dense or wide")
    args = parser.parse_args()
    if args.coverage and args.sim != "verilator":
        parser.error("--coverage needs --sim verilator")
    netlist = None
    if args.netlist:
        if args.sim != "default" or args.coverage:
            parser.error("--netlist runs in the default simulator, without coverage")
        if args.netlist_build not in top_tests.BUILDS or not args.cells:
            parser.error("--netlist needs --netlist-build (one of %s) and --cells"
                         % ", ".join(top_tests.BUILDS))
        if not Path(args.netlist).is_file():
            parser.error("no netlist %s" % args.netlist)
        netlist = Netlist(str(Path(args.netlist).resolve()), args.cells,
                          threads=max(1, args.jobs))
    coverage = Path(args.coverage).resolve() if args.coverage else None
    if coverage:
        (coverage / "data").mkdir(parents=True, exist_ok=True)

    if args.seeds:
        fields = args.seeds.split(":")
        first, count = int(fields[0]), int(fields[1])
        profile = fields[2] if len(fields) > 2 else "mixed"
        tests = [top_tests.speckle_random(seed, profile=profile)
                 for seed in range(first, first + count)]
    else:
        tests = select(top_tests.TESTS, args.patterns, args.long, args.all)
    if netlist:
        other = [t.test_id for t in tests if t.build != args.netlist_build]
        if other:
            parser.error("not of build %s: %s" % (args.netlist_build, " ".join(other)))
    known = load_known()
    if args.list:
        for t in tests:
            note = "  [known: %s]" % known[t.test_id] if t.test_id in known else ""
            print("%-11s %-15s %-24s %s%s" % (t.test_id, t.build, ",".join(t.tags),
                                              " ".join(t.reqs), note))
        print("%d tests" % len(tests))
        return 0
    if not tests:
        print("no test matches")
        print("0 passed, 1 failed")
        return 1

    out_dir = Path(args.out).resolve()
    firsts = {}
    for t in tests:
        firsts.setdefault(variant(t), t)
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(firsts)) as pool:
        # The default build runs most tests and takes longest, so it gets every job slot.
        share = max(2, args.jobs // len(firsts))
        futures = {name: pool.submit(build, t, out_dir,
                                     args.jobs if name == top_tests.DEFAULT else share,
                                     out_dir / name / "build.log", args.sim, coverage)
                   for name, t in sorted(firsts.items())}
        for name, future in futures.items():
            ok, value = future.result()
            binaries[name] = value if ok else None
            print("build %-15s %s" % (name, "ok" if ok else value), flush=True)

    results = {}

    def task(test):
        binary = binaries[variant(test)]
        if binary is None:
            return test, False, "build %s failed" % variant(test), 0.0
        try:
            return (test,) + run_one(test, binary, out_dir, coverage, netlist, args.timeout)
        except Exception:
            return test, False, traceback.format_exc().splitlines()[-1], 0.0

    passed = failed = known_failed = 0
    workers = max(1, args.jobs // 2) if args.sim == "default" else max(1, args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for test, ok, message, seconds in pool.map(task, tests):
            results[test.test_id] = ok
            if test.test_id in known:
                if ok:
                    status = "XPASS"
                    failed += 1
                    message = "listed in known_issues.txt but passes: %s" % message
                else:
                    status = "KNOWN"
                    known_failed += 1
                    message = "%s (%s)" % (known[test.test_id], message)
            elif ok:
                status = "PASS"
                passed += 1
            else:
                status = "FAIL"
                failed += 1
            print("%-5s %-11s %6.1fs  %s" % (status, test.test_id, seconds, message),
                  flush=True)

    if known_failed:
        print("%d known failures (dv/known_issues.txt)" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
