#!/usr/bin/env python3
"""Write the frames of the asg_spk unit testbench and their expected outputs.

Each case is a folder with input.txt and expect.txt from the speckle case
generator and reference model, and list.txt names the cases in the order the
testbench runs them. The first case must have the filter on, because the
testbench measures the paced rate on it.
"""
import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tests" / "cases"))

import gen_speckle  # noqa: E402

SPK_ROWS = 16

# name, family, width, height, SPK_SIZE, SPK_DIFF, seed
CASES = [
    ("random_w333", "random", 333, 24, 100, 16, 7),
    ("blobs_w64", "blobs", 64, 40, 100, 16, 1),
    ("bypass_w64", "blobs", 64, 24, 0, 16, 2),
    ("bypass_w333", "random", 333, 10, 0, 255, 3),
    ("blobs_w16", "blobs", 16, 30, 100, 16, 4),
    ("blobs_w64_h8", "blobs", 64, 8, 100, 16, 5),
    ("random_w64_h12", "random", 64, 12, 100, 16, 6),
    ("random_size1_diff255", "random", 64, 24, 1, 255, 8),
    ("blobs_size255_diff0", "blobs", 64, 40, 255, 0, 9),
    ("comb_w64", "comb", 64, 40, 255, 0, 10),
    ("u_w64", "u", 64, 40, 255, 16, 11),
    ("spiral_w64", "spiral", 64, 40, 255, 16, 12),
    ("sliver_w64", "sliver", 64, 40, 100, 16, 13),
    ("border_w64", "border", 64, 24, 100, 16, 14),
    ("border_w16_h8", "border", 16, 8, 100, 16, 15),
    ("checker_w64", "checker", 64, 24, 1, 0, 16),
    ("limits_w64", "limits", 64, 40, 100, 16, 17),
    ("dense_w64", "dense", 64, 40, 255, 16, 18),
    ("dense_w333", "dense", 333, 24, 100, 16, 19),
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
        # a frame in bypass still gets the shapes of a filter at size 100
        disp = gen_speckle.plane(family, width, height, size or 100, diff, SPK_ROWS, rng)
        conf = gen_speckle.confidence(disp, rng)
        gen_speckle.write_unit_case(out / name, disp, conf, size, diff, SPK_ROWS)
        names.append(name)
    (out / "list.txt").write_text("\n".join(names) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
