#!/usr/bin/env python3
"""Write the frames of the asg_spk testbench at MAX_WIDTH 320 and SPK_ROWS 4.

The build width is not a power of two, so the column field of a slot address
is wider than the widest row. The cases and list.txt follow the layout of the
asg_spk unit testbench, whose first case must have the filter on.
"""
import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tests" / "cases"))

import gen_speckle  # noqa: E402

SPK_ROWS = 4

# name, family, width, height, SPK_SIZE, SPK_DIFF, seed
CASES = [
    ("blobs_w320", "blobs", 320, 12, 40, 16, 31),
    ("random_w257", "random", 257, 12, 100, 16, 32),
    ("comb_w200", "comb", 200, 14, 255, 0, 33),
    ("border_w64_h8", "border", 64, 8, 20, 16, 34),
]


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--out", required=True, help="folder for the cases and list.txt")
    args = ap.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = []
    for name, family, width, height, size, diff, seed in CASES:
        rng = np.random.default_rng(seed)
        disp = gen_speckle.plane(family, width, height, size, diff, SPK_ROWS, rng)
        conf = gen_speckle.confidence(disp, rng)
        gen_speckle.write_unit_case(out / name, disp, conf, size, diff, SPK_ROWS)
        names.append(name)
    (out / "list.txt").write_text("\n".join(names) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
