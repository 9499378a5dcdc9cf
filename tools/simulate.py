#!/usr/bin/env python3
"""Simulator hook: compiles and runs one testbench with the team's simulator.

The test runners describe a run in neutral terms; this hook turns them into the
simulator's own options. It exits with the simulator's code, which is 1 on an
$error or a failed assertion.
"""
import argparse
import os
import sys

SIMULATOR = os.environ.get("SIM", "poppy")


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--top", required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--threads", type=int, default=2)
    ap.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    ap.add_argument("--define", action="append", default=[])
    ap.add_argument("--incdir", action="append", default=[])
    ap.add_argument("--filelist", action="append", default=[])
    ap.add_argument("--random-init", metavar="MODULE",
                    help="start MODULE's registers from random values (else unknown)")
    ap.add_argument("--library", action="append", default=[],
                    help="file of cell or macro models, whose modules are never tops")
    ap.add_argument("--gate-level", action="store_true",
                    help="a netlist run: the cell models' delays and timing checks off")
    ap.add_argument("--activity", metavar="FILE", help="write switching activity (SAIF)")
    ap.add_argument("--activity-scope", metavar="PATH", help="instance whose nets are counted")
    ap.add_argument("--activity-from", metavar="NS", type=float, default=0.0,
                    help="start of the counted window")
    ap.add_argument("sources", nargs="*", help="source files, then +plusargs")
    args = ap.parse_args()

    cmd = [SIMULATOR, "sim", "--timescale", "1ns/1ps"]
    cmd += ["+define+%s" % d for d in args.define]
    cmd += ["-I%s" % d for d in args.incdir]
    for f in args.filelist:
        cmd += ["-f", f]
    cmd += [s for s in args.sources if not s.startswith("+")]
    for f in args.library:
        cmd += ["-v", f]
    if args.gate_level:
        cmd += ["-nospecify"]
    if args.activity:
        # the window starts at a time in ticks of the 1 ps precision
        ticks = int(round(args.activity_from * 1000))
        cmd += ["--activity", args.activity, "--activity-from", str(ticks)]
        if args.activity_scope:
            cmd += ["--activity-scope", args.activity_scope]
    cmd += ["--top", args.top, "--seed", str(args.seed), "--threads", str(args.threads)]
    cmd += ["-G%s" % p for p in args.param]
    if args.random_init:
        cmd += ["--two-state=random:%d" % args.seed, "--two-state-module", args.random_init]
    cmd += [s for s in args.sources if s.startswith("+")]
    sys.stdout.flush()
    os.execvp(cmd[0], cmd)


if __name__ == "__main__":
    main()
