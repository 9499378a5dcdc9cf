#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL over the unit and top-level tests.

The passing runs of the default test set are merged and reported per file of
rtl/ after the exclusions of dv/coverage_waivers.txt; the annotated sources
go to <out>/annotated. Every covergroup bin and checker cover property is
listed as hit, missed or known (a COVER-<name> line of dv/known_issues.txt).
"""
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

from run_units import load_known

ROOT = pathlib.Path(__file__).resolve().parents[1]
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s+(line|branch)\s+:\s+[\d.]+% \(\s*(\d+)/\s*(\d+)\)")


def load_waivers():
    """Waiver lines: file, line, range (first-last) or 'all', reason."""
    waivers = []
    for number, text in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or not re.fullmatch(r"all|\d+(-\d+)?", fields[1]):
            sys.exit("%s:%d: expected 'file line|first-last|all reason'" % (WAIVERS.name, number))
        if fields[1] == "all":
            first, last = 0, 1 << 30
        else:
            first, _, last = fields[1].partition("-")
            first, last = int(first), int(last or first)
        waivers.append({"file": fields[0], "first": first, "last": last,
                        "reason": fields[2], "text": "%s %s" % tuple(fields[:2]), "used": 0})
    return waivers


def read_points(path):
    """Records of a coverage data file as (keys, count)."""
    points = []
    for line in path.read_text().splitlines():
        match = RECORD.match(line)
        if match:
            fields = match.group(1).split("\x01")
            keys = dict(f.split("\x02", 1) for f in fields if "\x02" in f)
            points.append((keys, int(match.group(2))))
    return points


def point_lines(keys):
    """Source lines of a point: its own line and the lines of its block (S key)."""
    lines = {int(keys.get("l", 0))}
    for span in filter(None, keys.get("S", "").split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def write_points(path, points):
    """Writes records in which a source point is named by its file alone.

    Instances and parameter sets of one module would otherwise count as
    separate points, so the hierarchy and page keys are replaced by the
    module name (one module per file) and verilator_coverage sums the records
    that become identical.
    """
    lines = ["# SystemC::Coverage-3"]
    for keys, count in points:
        module = pathlib.Path(keys["f"]).stem
        keys = dict(keys, h=module, page="v_%s/%s" % (keys.get("t", ""), module))
        lines.append("C '%s' %d" % ("".join("\x01%s\x02%s" % kv for kv in keys.items()), count))
    raw = path.with_suffix(".raw")
    raw.write_text("\n".join(lines) + "\n")
    subprocess.run(["verilator_coverage", "--write", str(path), str(raw)], cwd=ROOT, check=True)


def run_logged(cmd, log):
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return log.read_text()


def run_tests(out, jobs):
    """Runs the unit and top-level tests; returns (data files of passing runs, failures)."""
    python = sys.executable
    units = sorted(p.name for p in (ROOT / "dv" / "unit").iterdir() if (p / "tb.f").exists())
    (out / "logs").mkdir(parents=True, exist_ok=True)
    top_cmd = [python, "dv/run_tests.py", "--sim", "verilator", "--coverage", str(out),
               "--out", str(out / "top"), "-j", str(jobs)]
    with concurrent.futures.ThreadPoolExecutor(max(2, jobs // 2)) as pool:
        top = pool.submit(run_logged, top_cmd, out / "logs" / "top.log")
        unit_runs = [pool.submit(run_logged,
                                 [python, "dv/run_units.py", "--sim", "verilator",
                                  "--coverage", str(out), "--out", str(out / "logs"), unit],
                                 out / "logs" / ("unit_%s.log" % unit))
                     for unit in units]
        texts = [f.result() for f in unit_runs] + [top.result()]

    data, failures = [], []
    for text in texts:
        for line in text.splitlines():
            unit = re.match(r"^(PASS|FAIL|KNOWN|XPASS)\s+(\S+)\s+seed (\d+)", line)
            test = re.match(r"^(PASS|FAIL|KNOWN|XPASS)\s+(TOP-\S+)", line)
            if unit:
                name = "unit_%s_seed%s.dat" % (unit.group(2), unit.group(3))
            elif test:
                name = "top_%s.dat" % test.group(2)
            else:
                if line.startswith("build ") and not line.endswith(" ok"):
                    failures.append(line)
                continue
            status = (unit or test).group(1)
            if status == "PASS":
                data.append(out / "data" / name)
            elif status == "KNOWN":
                print("not counted, known issue: %s" % line.split(None, 1)[1][:100])
            else:
                failures.append(line)
        if not re.search(r"^\d+ passed, \d+ failed$", text, re.M):
            failures.append("runner ended without a summary: %s" % text.splitlines()[0][:100])
    missing = [str(p.name) for p in data if not p.exists()]
    failures += ["no coverage data from a passing run: %s" % m for m in missing]
    return [p for p in data if p.exists()], failures


def report(merged, out, waivers, target):
    """Filters the merged data to the RTL, applies the waivers and prints the figures."""
    rtl_points, kept_points, user = [], [], []
    for keys, count in read_points(merged):
        if keys.get("t") in ("user", "covergroup"):
            user.append((keys, count))
        name = keys.get("f", "")
        if not re.fullmatch(r"rtl/[^/]+\.v", name):
            continue
        rtl_points.append((keys, count))
        lines = point_lines(keys)
        waiver = next((w for w in waivers if w["file"] == name
                       and any(w["first"] <= n <= w["last"] for n in lines)), None)
        if waiver:
            waiver["used"] += 1
        else:
            kept_points.append((keys, count))
    write_points(out / "rtl.dat", rtl_points)
    write_points(out / "rtl_waived.dat", kept_points)

    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-all",
                    str(out / "rtl.dat")], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    text = subprocess.run(["verilator_coverage", "--report", "summary,hier",
                           str(out / "rtl_waived.dat")], cwd=ROOT, check=True,
                          stdout=subprocess.PIPE, text=True).stdout
    (out / "report.txt").write_text(text)

    # totals and design units (one module per file)
    total, units, section, unit = {}, {}, None, None
    for line in text.splitlines():
        if line.startswith("Coverage Summary"):
            section = "total"
        elif line.startswith("Design Unit Coverage Summary"):
            section = "units"
        elif line.startswith("Hierarchy Coverage Summary"):
            section = None
        elif section == "units" and re.match(r"^  \S", line):
            unit = units.setdefault(line.strip(), {})
        match = SUMMARY.match(line)
        if match and section == "total":
            total[match.group(1)] = (int(match.group(2)), int(match.group(3)))
        elif match and section == "units" and unit is not None:
            unit[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if "line" not in total or "branch" not in total or not units:
        sys.exit("coverage report not understood, see %s" % (out / "report.txt"))

    def percent(pair):
        return "%6.1f%% %6s" % (100.0 * pair[0] / pair[1], "%d/%d" % pair) if pair[1] \
            else "%15s" % "-"

    problems = []
    whole = {w["file"] for w in waivers if w["first"] == 0}
    print("%-32s %15s %15s" % ("file", "line", "branch"))
    for path in sorted((ROOT / "rtl").glob("*.v")):
        name = "rtl/" + path.name
        figures = units.get(path.stem)
        if figures:
            print("%-32s %s %s" % (name, percent(figures.get("line", (0, 0))),
                                   percent(figures.get("branch", (0, 0)))))
        elif name in whole:
            print("%-32s %31s" % (name, "waived"))
        elif re.search(r"\b(always|initial)\b", path.read_text()):
            print("%-32s %31s" % (name, "not elaborated"))
            problems.append("%s has procedural code but no coverage points" % name)
        else:
            # instances and continuous assignments only, which carry no points
            print("%-32s %31s" % (name, "no points"))
    line_pct = 100.0 * total["line"][0] / total["line"][1]
    branch_pct = 100.0 * total["branch"][0] / total["branch"][1]
    print("%-32s %s %s" % ("total", percent(total["line"]), percent(total["branch"])))

    # A cover point counts once over all its instances and builds: a covergroup bin by its
    # group.point.bin name, a checker's cover property by its checker and label.
    hits, groups = {}, 0
    for keys, count in user:
        if keys.get("t") == "covergroup":
            name = keys["h"]
            groups += 1
        else:
            name = "%s.%s" % (pathlib.Path(keys.get("f", "")).stem, keys.get("o", keys.get("l")))
        hits[name] = hits.get(name, 0) + count
    known = {name[len("COVER-"):]: reason for name, reason in load_known().items()
             if name.startswith("COVER-")}
    missed = [name for name, count in hits.items() if count == 0]
    print("cover points: %d of %d hit, %d missed, %d of them known"
          % (len(hits) - len(missed), len(hits), len(missed),
             len([m for m in missed if m in known])))
    for name, count in sorted(hits.items()):
        if count and name in known:
            print("  HIT   %10d %s, listed as a known miss" % (count, name))
            problems.append("cover point listed in known_issues.txt but hit: %s" % name)
        elif count:
            print("  HIT   %10d %s" % (count, name))
        elif name in known:
            print("  KNOWN %10d %s (%s)" % (count, name, known[name]))
        else:
            print("  MISS  %10d %s" % (count, name))
            problems.append("cover point never hit: %s" % name)
    if not groups:
        problems.append("no covergroup bins in the coverage data")
    problems += ["known cover point miss that is not in the build: %s" % name
                 for name in known if name not in hits]
    problems += ["waiver matches no coverage point: %s" % w["text"]
                 for w in waivers if not w["used"] and w["first"] > 0]
    met = [pct >= target for pct in (line_pct, branch_pct)]
    if not all(met):
        problems.append("line %.1f%% and branch %.1f%% against a target of %.0f%%"
                        % (line_pct, branch_pct, target))
    print("summary: line %.1f%% %s, branch %.1f%% %s, cover points %d/%d hit, %d known misses"
          % (line_pct, "%d/%d" % total["line"], branch_pct, "%d/%d" % total["branch"],
             len(hits) - len(missed), len(hits), len([m for m in missed if m in known])))
    return problems, len(hits) - len(missed) + sum(met)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the passing runs of the last full run again")
    args = parser.parse_args()
    out = pathlib.Path(args.out).resolve()
    waivers = load_waivers()
    start = time.time()

    counted = out / "counted.txt"
    if args.report_only:
        data, failures = [pathlib.Path(p) for p in counted.read_text().split()], []
    else:
        for old in (out / "data").glob("*.dat"):
            old.unlink()
        data, failures = run_tests(out, args.jobs)
        counted.write_text("".join("%s\n" % p for p in data))
    if not data:
        print("no coverage data")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data],
                   cwd=ROOT, check=True)
    print("%d runs merged into %s" % (len(data), merged))
    problems, passed = report(merged, out, waivers, args.target)
    problems = failures + problems
    print("annotated RTL in %s, %.0f s" % (out / "annotated", time.time() - start))
    for problem in problems:
        print("FAIL %s" % problem)
    # checks: each cover point and the line and branch figures
    print("coverage: %d passed, %d failed" % (passed, len(problems)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
