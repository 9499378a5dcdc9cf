#!/usr/bin/env python3
import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import run_tests  # noqa: E402
import saif_pins  # noqa: E402
import top_tests  # noqa: E402

TB_PERIOD_NS = 10.416          # clock of tb_top
ENGINE_PERIOD_NS = 10.417      # 96 MHz of the constraints
SCOPE = "tb_top/u_dut"

# TARGETS
ENERGY_RATIO_LIMIT = 0.35      # energy a frame at D = 32 over that at D = 128
IDLE_RATIO_LIMIT = 0.05        # power with the queue empty over active power

CASES = {
    "bypass": {"d32": "TOP-PWR-01", "d128": "TOP-PWR-02", "idle": "TOP-PWR-03"},
    "rectify": {"d32": "TOP-PWR-04", "d128": "TOP-PWR-05", "idle": "TOP-PWR-03"},
    "speckle": {"d32": "TOP-PWR-06", "d128": "TOP-PWR-07", "idle": "TOP-PWR-03"},
}
TITLES = {
    "bypass": "rectification bypassed",
    "rectify": "rectified jobs",
    "speckle": "speckle filter on, rectification bypassed",
}


def find_test(test_id):
    return next(t for t in top_tests.TESTS if t.test_id == test_id)


def simulate(label, test, args, out_dir):
    """Run one case on the netlist; returns a dict of the run or raises."""
    start = time.time()
    case_dir = out_dir / label
    if case_dir.exists():
        shutil.rmtree(case_dir)
    test.generate().save(case_dir)
    saif = case_dir / "nets.saif"
    netlist = run_tests.Netlist(str(Path(args.netlist).resolve()), args.cells,
                                threads=args.sim_threads, activity=saif,
                                activity_from=top_tests.POWER_START * TB_PERIOD_NS)
    cmd = run_tests.sim_command(test.build, test, case_dir, netlist)
    try:
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=args.timeout, cwd=ROOT)
    except subprocess.TimeoutExpired:
        raise RuntimeError("%s: simulation timed out after %d s" % (label, args.timeout))
    (case_dir / "run.log").write_text(" ".join(cmd) + "\n" + result.stdout)
    lines = result.stdout.splitlines()
    if result.returncode != 0 or not any(l.startswith("PASS %s" % test.test_id) for l in lines):
        reasons = [l.strip() for l in lines if "FAIL" in l or "rror" in l]
        raise RuntimeError("%s: %s failed on the netlist: %s" % (
            label, test.test_id, reasons[0] if reasons else "exit %d" % result.returncode))
    cycles = None
    for line in lines:
        match = re.match(r"\s*register 0x110: (\d+)", line)
        if match:
            cycles = int(match.group(1))
    if label != "idle" and cycles is None:
        raise RuntimeError("%s: no CNT_CYCLES in the run" % label)
    return {"case_dir": case_dir, "saif": saif, "cycles": cycles,
            "sim_s": time.time() - start}


def analyse(label, run, args):
    """Pin activity and report_power of one case; adds power and window to run."""
    start = time.time()
    case_dir = run["case_dir"]
    nets, header = saif_pins.read_activity(run["saif"])
    pins = case_dir / "pins.saif"
    missing = saif_pins.write_pin_activity(nets, header, args.netlist, SCOPE, pins)
    if missing:
        raise RuntimeError("%s: %d nets of the netlist have no activity, such as %s"
                           % (label, len(missing), sorted(missing)[0]))
    multiplier, unit = header["TIMESCALE"].split()
    seconds = {"fs": 1e-15, "ps": 1e-12, "ns": 1e-9, "us": 1e-6}[unit] * float(multiplier)
    run["window_s"] = int(header["DURATION"]) * seconds

    sta_dir = case_dir / "sta"
    sta_dir.mkdir(exist_ok=True)
    script = sta_dir / "run.tcl"
    script.write_text("\n".join([
        "set liberty_files {%s}" % " ".join(args.liberty),
        "set netlist %s" % Path(args.netlist).resolve(),
        "set top asg_top",
        "set sdc %s" % Path(args.sdc).resolve(),
        "set saif %s" % pins,
        "set scope %s" % SCOPE,
        "set out %s" % sta_dir,
        "set group_depth %d" % args.group_depth,
        "set clock_slew %g" % args.clock_slew,
        "source %s" % (Path(__file__).resolve().parent / "power.tcl"),
        ""]))
    with open(sta_dir / "sta.log", "w") as log:
        result = subprocess.run([args.sta, "-no_init", "-exit", str(script)], stdout=log,
                                stderr=subprocess.STDOUT, cwd=ROOT)
    if result.returncode != 0:
        raise RuntimeError("%s: the timing tool failed, see %s" % (label, sta_dir / "sta.log"))
    run["annotation"] = read_annotation(sta_dir / "annotation.txt")
    run["power"] = read_power(sta_dir / "power.txt")
    run["units"] = read_units(sta_dir / "units.txt")
    (case_dir / "nets.saif").unlink()
    pins.unlink()
    run["sta_s"] = time.time() - start
    return run


def read_annotation(path):
    text = path.read_text()
    unannotated = re.search(r"unannotated\s+(\d+)", text)
    annotated = re.search(r"saif\s+(\d+)", text)
    if not unannotated or not annotated:
        raise RuntimeError("no annotation counts in %s" % path)
    if int(unannotated.group(1)) != 0:
        raise RuntimeError("%s pins without activity, see %s" % (unannotated.group(1), path))
    return int(annotated.group(1))


def read_power(path):
    """{group: (internal, switching, leakage, total)} of report_power, in watts."""
    groups = {}
    for line in path.read_text().splitlines():
        match = re.match(r"^(Sequential|Combinational|Clock|Macro|Pad|Total)\s+(\S+)\s+(\S+)\s+"
                         r"(\S+)\s+(\S+)", line)
        if match:
            groups[match.group(1)] = tuple(float(v) for v in match.group(2, 3, 4, 5))
    if "Total" not in groups:
        raise RuntimeError("no total in %s" % path)
    return groups


def read_units(path):
    rows = {}
    lines = path.read_text().splitlines()
    fields = lines[0].split()
    for line in lines[1:]:
        words = line.split()
        rows[words[0]] = dict(zip(fields[1:], (float(w) for w in words[1:])))
    return rows


# REPORT

def milli(watts):
    return "%.3f" % (watts * 1e3)


def report(runs, args):
    d32, d128, idle = runs["d32"], runs["d128"], runs["idle"]
    for run in (d32, d128):
        run["energy_j"] = run["power"]["Total"][3] * run["window_s"]
        run["energy_cycles_j"] = run["power"]["Total"][3] * run["cycles"] * ENGINE_PERIOD_NS * 1e-9
    energy_ratio = d32["energy_j"] / d128["energy_j"]
    active = min(d32["power"]["Total"][3], d128["power"]["Total"][3])
    idle_ratio = idle["power"]["Total"][3] / active

    out = []
    out.append("Power at the typical corner, %s" % TITLES[args.mode])
    out.append("")
    out.append("%-6s %-11s %10s %10s %10s %10s %10s %11s %11s" % (
        "case", "test", "window_us", "CNT_CYCLES", "total_mW", "internal", "switching",
        "leakage_mW", "energy_uJ"))
    for label in ("d32", "d128", "idle"):
        run = runs[label]
        internal, switching, leakage, total = run["power"]["Total"]
        energy = "%.4f" % (run["energy_j"] * 1e6) if "energy_j" in run else "-"
        out.append("%-6s %-11s %10.2f %10s %10s %10s %10s %11s %11s" % (
            label, CASES[args.mode][label], run["window_s"] * 1e6,
            run["cycles"] if run["cycles"] is not None else "-", milli(total), milli(internal),
            milli(switching), milli(leakage), energy))
    out.append("")
    out.append("energy a frame from CNT_CYCLES: D = 32 %.4f uJ, D = 128 %.4f uJ" % (
        d32["energy_cycles_j"] * 1e6, d128["energy_cycles_j"] * 1e6))
    verdict_energy = "met" if energy_ratio <= ENERGY_RATIO_LIMIT else "MISSED"
    verdict_idle = "met" if idle_ratio <= IDLE_RATIO_LIMIT else "MISSED"
    out.append("energy ratio D = 32 / D = 128: %.3f (target at most %.2f) %s" % (
        energy_ratio, ENERGY_RATIO_LIMIT, verdict_energy))
    out.append("idle power / active power: %.4f (target at most %.2f, against the lower "
               "active power) %s" % (idle_ratio, IDLE_RATIO_LIMIT, verdict_idle))

    for label in ("d32", "d128", "idle"):
        units = runs[label]["units"]
        total = runs[label]["power"]["Total"][3]
        out.append("")
        out.append("units by power, %s (mW: total, registers, logic, macros; share)" % label)
        top_level = sorted((k for k in units if "." not in k), key=lambda k: -units[k]["total_w"])
        for key in top_level:
            row = units[key]
            out.append("  %-12s %9s %9s %9s %9s %6.1f%%" % (
                key, milli(row["total_w"]), milli(row["register_w"]), milli(row["logic_w"]),
                milli(row["macro_w"]), 100.0 * row["total_w"] / total))
        inner = sorted((k for k in units if "." in k), key=lambda k: -units[k]["total_w"])
        out.append("  largest parts:")
        for key in inner[:args.parts]:
            row = units[key]
            out.append("  %-40s %9s %7d cells %6.1f%%" % (
                key, milli(row["total_w"]), int(row["cells"]), 100.0 * row["total_w"] / total))
    out.append("")
    for label in ("d32", "d128", "idle"):
        run = runs[label]
        out.append("run time %s: simulation %.0f s, power %.0f s, %d pins annotated" % (
            label, run["sim_s"], run["sta_s"], run["annotation"]))
    text = "\n".join(out) + "\n"
    return text, energy_ratio <= ENERGY_RATIO_LIMIT and idle_ratio <= IDLE_RATIO_LIMIT


def main():
    parser = argparse.ArgumentParser(
        description="Power and energy a frame of the netlist from its gate-level activity")
    parser.add_argument("--netlist", required=True, help="flat netlist with cells named by path")
    parser.add_argument("--cells", action="append", default=[], required=True,
                        help="cell or macro simulation models, repeated")
    parser.add_argument("--liberty", action="append", default=[], required=True,
                        help="Liberty files of the corner: cells first, then macros")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--mode", choices=sorted(CASES), default="bypass",
                        help="the job cases: rectification bypassed, rectified, or the "
                             "speckle filter on with rectification bypassed")
    parser.add_argument("--sta", default="sta", help="timing tool")
    parser.add_argument("-j", "--jobs", type=int, default=3, help="cases at once")
    parser.add_argument("--sim-threads", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=7200, help="seconds a simulation")
    parser.add_argument("--group-depth", type=int, default=3, help="levels of the unit table")
    parser.add_argument("--clock-slew", type=float, default=0.15,
                        help="ns at the clock pins, as the clock tree will give")
    parser.add_argument("--parts", type=int, default=12, help="parts listed a case")
    args = parser.parse_args()

    out_dir = Path(args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    tests = {label: find_test(test_id) for label, test_id in CASES[args.mode].items()}
    for test in tests.values():
        if test.build != top_tests.POWER:
            sys.exit("%s is not of the power build" % test.test_id)

    runs = {}
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(lambda l=label, t=test: analyse(l, simulate(l, t, args, out_dir),
                                                               args)): label
                   for label, test in tests.items()}
        for future in concurrent.futures.as_completed(futures):
            label = futures[future]
            try:
                runs[label] = future.result()
                print("done %-5s simulation %.0f s, power %.0f s, %.3f mW" % (
                    label, runs[label]["sim_s"], runs[label]["sta_s"],
                    runs[label]["power"]["Total"][3] * 1e3), flush=True)
            except Exception as err:
                failed.append(label)
                print("FAIL %s: %s" % (label, err), flush=True)
    if failed:
        print("power: %s did not complete, no figures" % ", ".join(sorted(failed)))
        return 1
    text, met = report(runs, args)
    (out_dir / "summary.txt").write_text(text)
    print(text, end="")
    print("power: %s, summary in %s" % ("both targets met" if met else "a target MISSED",
                                        out_dir / "summary.txt"))
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
