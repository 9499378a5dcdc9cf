import os
import subprocess
import sys
import time
from collections import deque
from pathlib import Path

import numpy as np
import pytest
from scipy import ndimage

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "tests" / "cases"))

import gen_speckle as G  # noqa: E402
from asgmodel import Build, Engine, Inject, Memory, Params, run_job  # noqa: E402
from asgmodel import ram_map as ram_map_mod  # noqa: E402
from asgmodel import speckle as S  # noqa: E402
from asgmodel import speckle_records as records  # noqa: E402
from asgmodel.secded import CLASS_SPECKLE  # noqa: E402

INVALID = 0xFFFF


# INDEPENDENT REFERENCES

def bfs_removed(disp, size, diff, rows):
    """Removed mask by a plain breadth-first flood fill, one region at a time."""
    h, w = disp.shape
    seen = np.zeros((h, w), bool)
    removed = np.zeros((h, w), bool)
    for y0 in range(h):
        for x0 in range(w):
            if seen[y0, x0] or disp[y0, x0] == INVALID:
                continue
            seen[y0, x0] = True
            members = [(y0, x0)]
            queue = deque(members)
            while queue:
                y, x = queue.popleft()
                for ny, nx in ((y - 1, x), (y + 1, x), (y, x - 1), (y, x + 1)):
                    if (0 <= ny < h and 0 <= nx < w and not seen[ny, nx]
                            and disp[ny, nx] != INVALID
                            and abs(int(disp[ny, nx]) - int(disp[y, x])) <= diff):
                        seen[ny, nx] = True
                        members.append((ny, nx))
                        queue.append((ny, nx))
            ys = [m[0] for m in members]
            if len(members) <= size and (rows is None or max(ys) - min(ys) + 1 <= rows):
                for m in members:
                    removed[m] = True
    return removed


def lattice_labels(disp, diff):
    """Regions by ndimage.label on a lattice with the joins between the pixels."""
    h, w = disp.shape
    right, down = S.joins(disp, diff)
    lattice = np.zeros((2 * h - 1, 2 * w - 1), bool)
    lattice[::2, ::2] = disp != INVALID
    lattice[::2, 1::2] = right
    lattice[1::2, ::2] = down
    labels, _ = ndimage.label(lattice)
    return labels[::2, ::2]


def same_partition(a, b):
    """Two label maps describe the same regions (negative or zero: no region)."""
    valid = a >= 0
    if not np.array_equal(valid, b > 0):
        return False
    pairs = np.unique(np.stack([a[valid], b[valid]]), axis=1)
    return (len(np.unique(pairs[0])) == pairs.shape[1]
            and len(np.unique(pairs[1])) == pairs.shape[1])


def opencv_filter(disp, size, diff):
    """cv2.filterSpeckles with 0xFFFF taken as -1 and -1 as the new value."""
    import cv2
    image = np.where(disp == INVALID, -1, disp.astype(np.int32)).astype(np.int16)
    out, _ = cv2.filterSpeckles(image, -1, int(size), int(diff))
    return np.where(out == -1, INVALID, out.astype(np.int32)).astype(np.uint16)


def random_plane(rng, h, w, levels=6, scale=None, holes=None):
    scale = int(rng.integers(1, 40)) if scale is None else scale
    disp = (rng.integers(0, levels, (h, w)) * scale).astype(np.uint16)
    holes = rng.random() * 0.5 if holes is None else holes
    disp[rng.random((h, w)) < holes] = INVALID
    return disp


# HAND-WORKED CASES

def picture(text, values):
    """Plane from rows of letters: '.' invalid, a letter its value; uppercase marks removal."""
    lines = [line.strip() for line in text.strip().splitlines()]
    disp = np.full((len(lines), len(lines[0])), INVALID, np.uint16)
    expect = np.zeros(disp.shape, bool)
    for y, line in enumerate(lines):
        for x, char in enumerate(line):
            if char != ".":
                disp[y, x] = values[char.lower()]
                expect[y, x] = char.isupper()
    return disp, expect


def check(disp, expect, size, diff, rows):
    conf = (np.arange(disp.size) % 256).astype(np.uint8).reshape(disp.shape)
    out, conf_out, count = S.speckle(disp, conf, size, diff, rows)
    assert np.array_equal(out == INVALID, (disp == INVALID) | expect)
    assert np.array_equal(out[~expect], disp[~expect])
    assert np.array_equal(conf_out, conf)
    assert count == int(expect.sum())
    assert np.array_equal(bfs_removed(disp, size, diff, rows), expect)


def test_design_review_comb():
    # three one-pixel prongs at columns 0, 10 and 20 from rows 6, 4 and 2, bar in rows 8 and 9
    disp = np.full((12, 24), INVALID, np.uint16)
    for column, start in ((0, 6), (10, 4), (20, 2)):
        disp[start:8, column] = 500
    disp[8:10, 0:21] = 500
    comb = disp != INVALID
    assert comb.sum() == 2 + 4 + 6 + 42
    check(disp, comb, 255, 0, 16)
    check(disp, comb, 54, 0, 8)
    check(disp, np.zeros_like(comb), 53, 0, 8)
    check(disp, np.zeros_like(comb), 54, 0, 7)
    # a background just over SPK_DIFF away leaves the comb a region of its own
    disp[~comb] = 756
    check(disp, comb, 54, 0, 8)
    check(disp, comb, 54, 255, 8)
    disp[~comb] = 755
    check(disp, comb, 54, 254, 8)
    check(disp, np.zeros_like(comb), 54, 255, 8)


def test_u_and_inverted_u():
    text = """
        a...a..bbbbb
        a...a..b...b
        a...a..b...b
        a...a..b...b
        aaaaa..b...b
        ............
    """
    disp, _ = picture(text, dict(a=100, b=300))
    u_shape, cap = disp == 100, disp == 300
    assert u_shape.sum() == 13 and cap.sum() == 13
    check(disp, u_shape | cap, 13, 0, 5)
    check(disp, np.zeros_like(u_shape), 12, 0, 5)
    check(disp, np.zeros_like(u_shape), 13, 0, 4)
    # a bridge in row 5 one SPK_DIFF away from both joins them into one region of 30
    disp[5, 4:8] = 200
    bridge = disp == 200
    check(disp, u_shape | cap | bridge, 30, 100, 6)
    check(disp, np.zeros_like(u_shape), 29, 100, 6)
    check(disp, np.zeros_like(u_shape), 30, 100, 5)
    check(disp, u_shape | cap | bridge, 13, 99, 6)
    check(disp, bridge, 12, 99, 6)


def test_spiral_merging_at_the_bottom():
    text = """
        AAAAA.b
        ....A.b
        AAA.A.b
        A...A.b
        AAAAA.b
        ......b
    """
    disp, expect = picture(text, dict(a=40, b=40))
    assert expect.sum() == 17
    check(disp, expect, 17, 0, 5)
    check(disp, np.zeros_like(expect), 16, 0, 5)
    check(disp, disp != INVALID, 17, 0, 6)
    assert S.regions(disp, 0)[2, 0] == S.regions(disp, 0)[0, 0] == 0


def test_checkerboard_of_single_pixels():
    h, w = 9, 14
    yy, xx = np.mgrid[0:h, 0:w]
    for diff in (0, 7, 255):
        disp = np.where((yy + xx) % 2, 1000, 1000 + diff + 1).astype(np.uint16)
        check(disp, np.ones((h, w), bool), 1, diff, 4)
        check(disp, np.zeros((h, w), bool), 0, diff, 4)
    holes = np.where((yy + xx) % 2, INVALID, 37).astype(np.uint16)
    check(holes, holes != INVALID, 1, 255, 4)


def test_slivers_around_the_row_limit():
    disp = np.full((20, 13), INVALID, np.uint16)
    parts = {}
    for name, rows, columns in (("column", slice(0, 6), 0), ("tall", slice(0, 7), 2),
                                ("block", slice(3, 9), slice(4, 6)), ("left", 19, slice(0, 3)),
                                ("right", 19, slice(4, 13))):
        parts[name] = np.zeros(disp.shape, bool)
        parts[name][rows, columns] = True
    parts["stair"] = np.zeros(disp.shape, bool)
    for k in range(7):
        parts["stair"][k, 7 + k // 2] = True
        parts["stair"][k, 7 + (k + 1) // 2] = True
    for mask in parts.values():
        disp[mask] = 10
    area = {name: int(mask.sum()) for name, mask in parts.items()}
    assert area == dict(column=6, tall=7, block=12, stair=10, left=3, right=9)
    assert S.region_table(S.regions(disp, 0))[1].tolist() == [6, 7, 10, 12, 3, 9]

    def removed(*names):
        return np.any([parts[n] for n in names], axis=0)

    check(disp, removed("column", "block", "left", "right"), 12, 0, 6)
    check(disp, removed(*parts), 12, 0, 7)
    check(disp, removed("column", "tall", "left", "right"), 9, 0, 7)


def test_regions_on_every_border_and_the_last_row():
    text = """
        AA..bbbbbbbbb..C
        A..............C
        ................
        D..............e
        D..............e
        D..............e
        ...............e
        FF.GGGG.H.IIIII.
    """
    disp, expect = picture(text, dict(a=5, b=5, c=5, d=5, e=5, f=5, g=5, h=5, i=5))
    check(disp, expect, 5, 0, 3)
    check(disp, np.zeros_like(expect), 0, 0, 3)
    # the last row alone is the whole height of a one-row frame
    row = disp[-1:].copy()
    check(row, expect[-1:], 5, 0, 1)


def test_area_height_and_difference_limits():
    for size, diff, rows in ((1, 0, 4), (7, 3, 4), (100, 16, 16), (255, 255, 32)):
        half = size // 2 + 1
        disp = np.full((rows + 3, 2 * size + 8), INVALID, np.uint16)
        h, w = disp.shape
        # area limit in one row block, height limit in a column
        block = G.rectangle(size, min(rows, size))
        blob = np.zeros((h, w), bool)
        blob[:block.shape[0], :block.shape[1]] = block
        assert blob.sum() == size
        disp[blob] = 300
        expect = blob.copy()
        check(disp, expect, size, diff, rows)
        check(disp, np.zeros_like(expect), size - 1, diff, rows)
        # a difference of exactly SPK_DIFF joins, one more does not
        pair = np.full((1, 2 * half), INVALID, np.uint16)
        for offset, joined in ((0, True), (1, False)):
            pair[0, :half] = 2000
            pair[0, half:] = 2000 + diff + offset
            check(pair, np.full(pair.shape, not joined), size, diff, rows)
            pair[0, :half] = 2000 + diff + offset
            pair[0, half:] = 2000
            check(pair, np.full(pair.shape, not joined), size, diff, rows)
        # height limit
        column = np.full((rows + 1, 1), 700, np.uint16)
        check(column, np.zeros(column.shape, bool), 255, diff, rows)
        check(column[1:], np.ones((rows, 1), bool), 255, diff, rows)


def test_invalid_never_joins_and_zero_is_valid():
    disp = np.array([[0xFFFE, INVALID, 0, 0],
                     [INVALID, 0xFFFE, INVALID, 0]], np.uint16)
    right, down = S.joins(disp, 255)
    assert right.tolist() == [[False, False, True], [False, False, False]]
    assert down.tolist() == [[False, False, False, True]]
    labels = S.regions(disp, 255)
    assert labels.tolist() == [[0, -1, 2, 2], [-1, 5, -1, 2]]
    out, _, count = S.speckle(disp, np.zeros(disp.shape, np.uint8), 1, 255, 4)
    assert count == 2 and out[0, 0] == out[1, 1] == INVALID and out[0, 2] == 0


def test_argument_checks():
    disp = np.zeros((2, 2), np.uint16)
    conf = np.zeros((2, 2), np.uint8)
    for size, diff in ((256, 0), (0, 256), (-1, 0)):
        with pytest.raises(ValueError):
            S.speckle(disp, conf, size, diff, 4)
    with pytest.raises(ValueError):
        S.speckle(disp, conf, 1, 0, 0)


# AGAINST THE INDEPENDENT REFERENCES

@pytest.mark.parametrize("seed", range(6))
def test_against_flood_fill_and_lattice_labelling(seed):
    rng = np.random.default_rng(seed)
    for _ in range(40):
        h, w = (int(v) for v in rng.integers(1, 30, 2))
        disp = random_plane(rng, h, w)
        diff = int(rng.choice([0, 1, 15, 16, 40, 255]))
        size = int(rng.integers(0, 256)) if rng.random() < 0.5 else int(rng.integers(0, 12))
        rows = int(rng.integers(1, 12))
        labels = S.regions(disp, diff)
        assert same_partition(labels, lattice_labels(disp, diff))
        expect = bfs_removed(disp, size, diff, rows)
        assert np.array_equal(S.removed_mask(disp, size, diff, rows), expect)
        names, area, top, bottom = S.region_table(labels)
        assert area.sum() == (disp != INVALID).sum()
        assert (top <= bottom).all() and (names // w == top).all()


def test_cv2_is_installed():
    import cv2
    assert hasattr(cv2, "filterSpeckles")


@pytest.mark.parametrize("family", sorted(G.FAMILIES))
def test_against_opencv_without_the_row_limit(family):
    rng = np.random.default_rng(7)
    for size, diff, h, w in ((1, 0, 9, 40), (16, 4, 24, 64), (100, 16, 40, 96),
                             (255, 255, 48, 128), (37, 9, 20, 333)):
        disp = G.plane(family, w, h, size, diff, 16, rng)
        expect = opencv_filter(disp, size, diff)
        for rows in (None, h, h + 5):
            out, _, count = S.speckle(disp, G.confidence(disp, rng), size, diff, rows)
            assert np.array_equal(out, expect)
            assert count == int(((out == INVALID) & (disp != INVALID)).sum())


def test_against_opencv_where_small_regions_fit_the_row_limit():
    rng = np.random.default_rng(11)
    compared = 0
    differed = 0
    for trial in range(120):
        rows = int(rng.choice([4, 8, 16]))
        h, w = int(rng.integers(rows + 1, 3 * rows)), int(rng.integers(8, 80))
        size = int(rng.integers(1, 256))
        if trial % 2:
            diff = int(rng.integers(0, 256))
            disp = random_plane(rng, h, w)
        else:
            diff = int(rng.integers(0, 64))
            family = sorted(G.FAMILIES)[trial // 2 % len(G.FAMILIES)]
            disp = G.plane(family, w, h, size, diff, rows, rng)
        names, area, top, bottom = S.region_table(S.regions(disp, diff))
        tall = (area <= size) & (bottom - top + 1 > rows)
        expect = opencv_filter(disp, size, diff)
        out = S.speckle(disp, np.zeros((h, w), np.uint8), size, diff, rows)[0]
        if not tall.any():
            assert np.array_equal(out, expect)
            compared += 1
        else:
            # OpenCV also removes the small regions taller than SPK_ROWS, and only those
            keep = np.isin(S.regions(disp, diff), names[tall])
            assert np.array_equal(np.where(keep, disp, expect), out)
            differed += 1
    assert compared >= 30 and differed >= 10


def test_row_limit_at_the_frame_height_is_no_limit():
    rng = np.random.default_rng(3)
    for _ in range(30):
        h, w = int(rng.integers(1, 40)), int(rng.integers(1, 40))
        disp = random_plane(rng, h, w, levels=3)
        size, diff = int(rng.integers(0, 256)), int(rng.integers(0, 40))
        assert np.array_equal(S.removed_mask(disp, size, diff, h),
                              S.removed_mask(disp, size, diff, None))
        assert np.array_equal(S.removed_mask(disp, size, diff, h + 20),
                              S.removed_mask(disp, size, diff, None))


def test_full_frame_speed():
    rng = np.random.default_rng(5)
    disp = G.plane("random", 1024, 480, 255, 16, 16, rng)
    start = time.perf_counter()
    count = S.speckle(disp, np.zeros(disp.shape, np.uint8), 255, 16, 16)[2]
    assert count > 0
    assert time.perf_counter() - start < 5.0


# GENERATORS

@pytest.mark.parametrize("family", sorted(G.FAMILIES))
def test_plane_regions_are_the_layout_objects(family):
    for size, diff, rows, h, w in ((100, 16, 16, 24, 64), (5, 0, 4, 12, 40),
                                   (255, 255, 32, 40, 333)):
        rng = np.random.default_rng(size + rows)
        lay = G.layout(family, w, h, size, rows, rng)
        rng = np.random.default_rng(size + rows)
        disp = G.plane(family, w, h, size, diff, rows, rng)
        cells = lay.cells
        assert np.array_equal(disp == INVALID, cells == G.HOLE)
        right, down = S.joins(disp, diff)
        same_right = (cells[:, :-1] == cells[:, 1:]) & (cells[:, 1:] != G.HOLE)
        same_down = (cells[:-1, :] == cells[1:, :]) & (cells[1:, :] != G.HOLE)
        for number, offset in lay.fixed.items():
            if offset == 0:
                assert lay.fixed[number - 1] is None
                same_right |= (cells[:, :-1] == number - 1) & (cells[:, 1:] == number)
        assert np.array_equal(right, same_right)
        assert np.array_equal(down, same_down)


def test_limits_family_outcome():
    rng = np.random.default_rng(1)
    disp = G.plane("limits", 64, 24, 100, 16, 16, rng)
    # area 100, a column of 16 rows and the split pair of 51 and 51
    assert S.speckle(disp, np.zeros(disp.shape, np.uint8), 100, 16, 16)[2] == 100 + 16 + 102


def test_families_are_rich_in_removals():
    for family in G.FAMILIES:
        rng = np.random.default_rng(2)
        disp = G.plane(family, 96, 32, 64, 8, 16, rng)
        assert S.speckle(disp, np.zeros(disp.shape, np.uint8), 64, 8, 16)[2] > 0, family


def test_confidence_generator():
    rng = np.random.default_rng(4)
    disp = G.plane("random", 64, 16, 20, 4, 16, rng)
    conf = G.confidence(disp, rng)
    assert np.array_equal(conf >> 7 == 1, disp != INVALID)
    assert ((conf >> 6) & 1).any() and (conf & 0x3F).max() > 32


def test_pair_follows_its_truth():
    rng = np.random.default_rng(9)
    scene = G.pair("blobs", 96, 40, 32, rng, unit=3, size=60, rows=16)
    left, right, truth = scene["left"], scene["right"], scene["truth"]
    assert left.shape == right.shape == truth.shape == (40, 96)
    assert left.max() <= 255 and right.max() <= 255
    assert truth.min() >= 2 and truth.max() <= 31 and len(np.unique(truth)) >= 2
    ys, xs = np.nonzero(np.ones(truth.shape, bool))
    xr = xs - truth.ravel()
    seen = xr >= 0
    error = np.abs(right[ys[seen], xr[seen]].astype(int) - left[ys[seen], xs[seen]].astype(int))
    assert (error <= 2).mean() > 0.8


def unit_file(path):
    lines = path.read_text().splitlines()
    header = [int(v, 16) for v in lines[0].split()]
    disp = np.array([int(line.split()[0], 16) for line in lines[1:]], np.uint16)
    conf = np.array([int(line.split()[1], 16) for line in lines[1:]], np.uint8)
    assert all(len(line) == 7 for line in lines[1:])
    w, h = header[:2]
    return header, disp.reshape(h, w), conf.reshape(h, w)


def test_unit_case_files(tmp_path):
    rng = np.random.default_rng(6)
    disp = G.plane("comb", 64, 24, 100, 16, 16, rng)
    conf = G.confidence(disp, rng)
    removed = G.write_unit_case(tmp_path, disp, conf, 100, 16, 16)
    head_in, disp_in, conf_in = unit_file(tmp_path / "input.txt")
    head_out, disp_out, conf_out = unit_file(tmp_path / "expect.txt")
    assert head_in == head_out == [64, 24, 100, 16, 16, removed] and removed > 0
    assert np.array_equal(disp_in, disp) and np.array_equal(conf_in, conf)
    assert np.array_equal(conf_out, conf)
    changed = disp_out != disp_in
    assert changed.sum() == removed and (disp_out[changed] == INVALID).all()
    assert (conf_out[changed] >> 7 == 1).all()


def test_unit_case_command_line(tmp_path):
    script = HERE.parent / "tests" / "cases" / "gen_speckle.py"
    listing = subprocess.run([sys.executable, str(script), "--list"], check=True,
                             capture_output=True, text=True).stdout.split()
    for family in G.FAMILIES:
        assert family in listing
    subprocess.run([sys.executable, str(script), "--out", str(tmp_path), "--family", "spiral",
                    "--width", "40", "--height", "20", "--size", "60", "--diff", "0",
                    "--rows", "8", "--seed", "3"], check=True, capture_output=True)
    header, disp, conf = unit_file(tmp_path / "input.txt")
    assert header[:5] == [40, 20, 60, 0, 8]
    out = unit_file(tmp_path / "expect.txt")[1]
    assert header[5] == S.speckle(disp, conf, 60, 0, 8)[2] == int((out != disp).sum())


# ENGINE MODEL

def job(w=64, h=24, nd=32, **extra):
    p = Params(left_addr=0x10000, right_addr=0x40000, disp_addr=0x80000, conf_addr=0xC0000,
               left_stride=w + 3, right_stride=w + 1, disp_stride=2 * w + 6, conf_stride=w + 5,
               width=w, height=h, ndisp=nd, p1=8, p2=96, shift=2, window=3, thresh=2, ratio=10)
    for key, value in extra.items():
        setattr(p, key, value)
    return p


def loaded(p, family="blobs", seed=1):
    rng = np.random.default_rng(seed)
    scene = G.pair(family, p.width, p.height, p.ndisp, rng, unit=2, size=64, rows=16)
    mem = Memory()
    mem.put_image(p.left_addr, p.left_stride, scene["left"].astype(np.int64), 0)
    mem.put_image(p.right_addr, p.right_stride, scene["right"].astype(np.int64), 0)
    return mem


def test_job_with_the_filter_off_writes_the_median():
    p = job()
    mem = loaded(p)
    res = run_job(p, mem, Build())
    assert np.array_equal(res.disp, res.median) and res.stats["speckle"] == 0
    assert not res.removed.any()
    assert np.array_equal(mem.get_plane16(p.disp_addr, p.disp_stride, p.width, p.height),
                          res.median)
    # the filter's rule at size 0 removes nothing either, at every difference and row limit
    for diff in (0, 255):
        for rows in (4, 32):
            assert S.speckle(res.median, res.conf, 0, diff, rows)[2] == 0


@pytest.mark.parametrize("family", ["comb", "checker", "dense", "random"])
def test_job_with_the_filter_on(family):
    for size, diff, rows in ((255, 16, 16), (1, 0, 4), (40, 255, 8)):
        p = job(spk_size=size, spk_diff=diff)
        mem = loaded(p, family)
        res = run_job(p, mem, Build(spk_rows=rows))
        plain = run_job(job(), loaded(p, family), Build(spk_rows=rows), write=False)
        assert np.array_equal(res.median, plain.disp) and np.array_equal(res.conf, plain.conf)
        expect, conf, count = S.speckle(plain.disp, plain.conf, size, diff, rows)
        assert np.array_equal(res.disp, expect) and res.stats["speckle"] == count
        assert np.array_equal(mem.get_plane16(p.disp_addr, p.disp_stride, p.width, p.height),
                              expect)
        assert np.array_equal(mem.get_plane8(p.conf_addr, p.conf_stride, p.width, p.height),
                              plain.conf)
        # disparity 0xFFFF with VALID set marks exactly the removed pixels
        marked = (res.disp == INVALID) & (res.conf >> 7 == 1)
        assert np.array_equal(marked, res.removed) and marked.sum() == count
        if size == 255:
            assert count > 0


def test_descriptor_register_and_counters():
    e = Engine(Build())
    assert Build().spk_rows == 16
    assert e.write(0x07C, 0x2A05) is False
    assert e.read(0x07C) == (0x2A05, False)
    for offset, value in job(spk_size=5, spk_diff=42).registers():
        e.write(offset, value)
    p = e.descriptor()
    assert (p.spk_size, p.spk_diff) == (5, 42)
    ok, tag, _ = e.submit(p)
    assert ok and e.running.params.spk_size == 5
    e.ecc(corr=[0] * 6 + [3], uncorr=[0] * 6 + [1])
    e.job_end(removed=77)
    assert e.read(0x118) == (77, False)
    assert e.read(0x138) == (3, False) and e.read(0x158) == (1, False)
    assert e.read_completion() & (1 << 12)
    e.submit(p)
    assert e.read(0x118) == (77, False)
    e.job_end(removed=0)
    assert e.read(0x118) == (0, False)
    e.submit(p)
    e.job_end(removed=9)
    e.command(0b100)
    assert e.read(0x118) == (0, False) and e.read(0x138) == (0, False)
    assert e.read(0x15C) == (0, True)


def test_speckle_flips_go_through_run_job():
    p = job(spk_size=100, spk_diff=16)
    mem = loaded(p)
    plain = run_job(p, mem, Build(), write=False)
    inj = Inject()
    inj.corr[CLASS_SPECKLE] = 2
    res = run_job(p, mem, Build(), inject=inj, write=False)
    assert res.stats["ecc_corr"] == [0] * 6 + [2] and res.stats["ecc_uncorr"] == [0] * 7
    with pytest.raises(ValueError):
        ram_map_mod.reads(ram_map_mod.Flip(CLASS_SPECKLE, ("store", 0), 0, 1, 1), p, Build())

    # a double flip in the store word of a removed pixel, on its input write
    y, x = [int(v) for v in np.argwhere(plain.removed)[0]]
    flip = ram_map_mod.speckle_flip("store", x, y, 1, Build())
    flip.mask = 0b101
    inj = ram_map_mod.inject([flip], p, Build())
    assert ram_map_mod.counts(inj) == ([0] * 7, [0] * 7)
    res = run_job(p, mem, Build(), inject=inj, write=False)
    assert res.stats["ecc_uncorr"] == [0] * 6 + [1] and res.stats["memerr"]
    assert res.stats["speckle"] == plain.stats["speckle"] - 1
    assert (res.disp[y, x], res.conf[y, x]) == (INVALID, 0x40) and res.memerr_bit[y, x]
    changed = (res.disp != plain.disp) | (res.conf != plain.conf)
    assert changed.sum() == 1 and not res.removed[y, x]


# SPECKLE RAM ERRORS
# Hand-worked schedules at SPK_ROWS 4, so eight rows are held and rows y and y + 8
# share a bank.

ROWS = 4


def flip(ram, x, y, writes, bits=2):
    return ram_map_mod.Flip(CLASS_SPECKLE, (ram, y % S.held_rows(ROWS)), x, writes,
                            (1 << bits) - 1)


def errors(disp, size, flips, diff=0):
    conf = np.full(disp.shape, 0x85, np.uint8)
    return S.speckle_errors(disp, conf, size, diff, ROWS, flips)


def test_labelling_order_and_link_writes():
    text = """
        aaa....b..c.
        aaa...bb..cc
        .......b...c
        .......b....
        dd..d.......
        .ddd........
    """
    disp, _ = picture(text, dict(a=10, b=20, c=30, d=40))
    rank = S.labelling_order(*disp.shape)
    assert rank[0].tolist() == list(range(12)) and rank[1].tolist() == list(range(23, 11, -1))
    labels = S.regions(disp, 0)
    names = S.region_table(labels)[0]
    writes = S.link_writes(disp, 0, labels, names)
    # a: labelled (0,0) (0,1) (0,2) then (1,2) (1,1) (1,0); the last two are the tails
    assert writes[0, 0:3].tolist() == [1, 1, 1] and writes[1, 0:3].tolist() == [0, 0, 1]
    # b: (0,7), then row 1 from the right (1,7) joins up, (1,6) joins it; then (2,7), (3,7)
    assert writes[0:4, 7].tolist() == [1, 1, 0, 0] and writes[1, 6] == 1
    # c: row 1 from the right meets (1,11) before (1,10), which joins (0,10) above: the
    # labeller starts a second record at (1,11), so only the order decides what follows
    assert (writes[labels == labels[0, 10]] == -1).all()
    # d: two pieces in row 4 joined in row 5, and the root (4,0) is followed by (4,1):
    # the third pixel (4,4) starts a record of its own, so nothing is decided
    assert (writes[labels == labels[4, 0]] == -1).all()
    assert (writes[disp == INVALID] == 0).all()
    # a region that is not walked (kept) leaves its links to the labeller
    kept = S.link_writes(disp, 0, labels, names[names != labels[0, 0]])
    assert (kept[0:2, 0:3] == -1).all() and np.array_equal(kept[:, 4:], writes[:, 4:])


def test_lead_example_is_not_enough():
    # a root alone on its top row with three pixels in all: (1,6) is labelled before
    # (1,5), has no join yet and starts a record, so the merge order decides the tails
    text = """
        .....a.
        .....aa
    """
    disp, _ = picture(text, dict(a=10))
    labels = S.regions(disp, 0)
    writes = S.link_writes(disp, 0, labels, S.region_table(labels)[0])
    assert writes[0, 5] == -1


BLOCKS = """
    aaa.....
    aaa.....
    ........
    ..bbbbbb
    ..bbbbbb
    ..bbbbbb
    ........
    ...c....
    ...c....
    ........
"""


def test_store_word_errors():
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    removed = (disp == 10) | (disp == 30)
    clean = errors(disp, 6, [])
    assert np.array_equal(clean["removed_mask"], removed) and clean["removed"] == 8
    # every pixel, valid or not, is written, so bank 0 takes rows 0 and 8, and a flip
    # past the last write is lost
    for writes, count in ((1, 1), (2, 1), (3, 0)):
        res = errors(disp, 6, [flip("store", 1, 0, writes, 1)])
        assert (res["corr"], res["uncorr"]) == (count, 0)
        assert np.array_equal(res["disp"], clean["disp"]) and res["removed"] == 8
    # rows 0 and 8 share bank 0: the second write of word 3 is pixel (3, 8) of region c
    res = errors(disp, 6, [flip("store", 3, 0, 2)])
    assert (res["corr"], res["uncorr"]) == (0, 1) and res["removed"] == 7
    assert (res["disp"][8, 3], res["conf"][8, 3]) == (INVALID, 0x40)
    assert res["disp"][0, 3] == INVALID and res["conf"][0, 3] == 0x85
    # a kept pixel leaves as 0xFFFF with MEMERR alone too
    res = errors(disp, 6, [flip("store", 4, 4, 1)])
    assert (res["disp"][4, 4], res["conf"][4, 4]) == (INVALID, 0x40) and res["removed"] == 8
    # the filter off selects no RAM
    res = errors(disp, 0, [flip("store", 4, 4, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 0, 0)


def test_mark_word_errors():
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    clean = errors(disp, 6, [])
    # the input write of a removed pixel's mark is overwritten by the walker
    res = errors(disp, 6, [flip("mark", 1, 1, 1)])
    assert (res["corr"], res["uncorr"]) == (0, 0) and np.array_equal(res["disp"], clean["disp"])
    # the walker's write is read at emission
    res = errors(disp, 6, [flip("mark", 1, 1, 2)])
    assert (res["corr"], res["uncorr"]) == (0, 1) and res["removed"] == 7
    assert (res["disp"][1, 1], res["conf"][1, 1]) == (10, 0x85 | 0x40)
    res = errors(disp, 6, [flip("mark", 1, 1, 2, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (1, 0, 8)
    # a kept pixel has one write, and its second write is the next row of the bank
    res = errors(disp, 6, [flip("mark", 5, 3, 1)])
    assert (res["uncorr"], res["disp"][3, 5], res["conf"][3, 5]) == (1, 20, 0xC5)
    assert errors(disp, 6, [flip("mark", 5, 3, 2)])["uncorr"] == 0
    # pixel (3, 0) has one write in bank 0, so the third write is the walker's at (3, 8)
    res = errors(disp, 6, [flip("mark", 3, 0, 3)])
    assert res["uncorr"] == 1 and (res["disp"][8, 3], res["disp"][0, 3]) == (30, INVALID)


def test_link_word_errors():
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    clean = errors(disp, 6, [])
    # a: (0,0) (0,1) (0,2) (1,2) (1,1) (1,0), tails (1,1) and (1,0)
    res = errors(disp, 6, [flip("link", 2, 0, 1, 1)])
    assert (res["corr"], res["uncorr"]) == (1, 0) and np.array_equal(res["disp"], clean["disp"])
    res = errors(disp, 6, [flip("link", 2, 0, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 2)
    region = disp == 10
    assert np.array_equal(res["disp"][region], disp[region])
    assert res["conf"][0, 2] == 0xC5 and (res["conf"] == 0xC5).sum() == 1
    # a tail's link is never written, so its first write in bank 1 is none
    for x in (0, 1):
        assert errors(disp, 6, [flip("link", x, 1, 1)])["uncorr"] == 0
    # both pixels of c are tails, so word 3 of bank 7 takes no link write
    assert errors(disp, 6, [flip("link", 3, 7, 1)])["uncorr"] == 0
    # a flag also reads and writes back the store word, which meets a flip on its input write
    for bits, expect in ((1, (10, 0xC5, 1, 1)), (2, (INVALID, 0x40, 0, 2))):
        res = errors(disp, 6, [flip("link", 2, 0, 1), flip("store", 2, 0, 1, bits)])
        assert (res["disp"][0, 2], res["conf"][0, 2], res["corr"], res["uncorr"]) == expect
    # and a flip on the write-back is read at emission
    res = errors(disp, 6, [flip("link", 2, 0, 1), flip("store", 2, 0, 2)])
    assert (res["disp"][0, 2], res["conf"][0, 2], res["uncorr"]) == (INVALID, 0x40, 2)
    # the marks of the kept region keep their input write
    res = errors(disp, 6, [flip("link", 2, 0, 1), flip("mark", 1, 1, 1)])
    assert res["uncorr"] == 2 and res["conf"][1, 1] == 0xC5 and res["disp"][1, 1] == 10


def test_link_flips_that_the_labeller_decides():
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    # region b is kept: whether its pixels write links is the labeller's business
    with pytest.raises(S.Undecided):
        errors(disp, 6, [flip("link", 4, 4, 1)])
    # two link flips in one region, one of them double: the walker's order decides
    with pytest.raises(S.Undecided):
        errors(disp, 6, [flip("link", 0, 0, 1), flip("link", 2, 1, 1, 1)])
    res = errors(disp, 6, [flip("link", 0, 0, 1, 1), flip("link", 2, 1, 1, 1)])
    assert (res["corr"], res["uncorr"]) == (2, 0)
    with pytest.raises(ValueError):
        errors(disp, 6, [flip("link", 0, 0, 1), flip("link", 1, 0, 1)])
    with pytest.raises(ValueError):
        errors(disp, 6, [flip("rows", 0, 0, 1)])


# LABELLER RAM ERRORS
# Row lines and root lists at {row mod 3, column}, the row-above line at the column,
# parent and fields words at the slot; rows 0 to 7 are the first use of each slot.

def lflip(ram, x, y, writes, bits=2):
    address = S.labeller_address(ram, x, y, 1024, ROWS)
    return ram_map_mod.Flip(CLASS_SPECKLE, (ram, None), address, writes, (1 << bits) - 1)


def test_labelling_walk():
    # every region starts once more than it merges, and its last pixel ends a run of its root
    rng = np.random.default_rng(11)
    for _ in range(200):
        h, w = (int(v) for v in rng.integers(2, 12, 2))
        disp = rng.integers(0, 4, (h, w)).astype(np.uint16)
        disp[rng.random((h, w)) < 0.3] = INVALID
        right, down = S.joins(disp, 0)
        lab = S.Labelling(disp != INVALID, right, down, 255, 32)
        assert np.array_equal(lab.labels, S.regions(disp, 0))
        earlier = S.joined_earlier(disp, 0)
        for name in lab.names.tolist():
            region = lab.labels == name
            assert (region & ~earlier).sum() - (region & lab.merge).sum() == 1
            y, x = lab.completion(name)
            root_y, root_x = lab.root(name)
            assert lab.run_root[y, x] == root_y * w + root_x
            assert lab.rank[root_y, root_x] == lab.rank[region].min()


def test_row_line_errors():
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    clean = errors(disp, 6, [])
    # pixel (1, 1) is the first write of word {1, 1}
    res = errors(disp, 6, [lflip("lines", 1, 1, 1, 1)])
    assert (res["corr"], res["uncorr"]) == (1, 0) and np.array_equal(res["disp"], clean["disp"])
    res = errors(disp, 6, [lflip("lines", 1, 1, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 7)
    assert (res["disp"][1, 1], res["conf"][1, 1]) == (10, 0xC5)
    assert (res["conf"] == 0xC5).sum() == 1
    # word {2, 3} is written by rows 2 and 5 and 8: the third write is pixel (3, 8) of c
    res = errors(disp, 6, [lflip("lines", 3, 8, 3)])
    assert res["uncorr"] == 1 and res["disp"][8, 3] == 30 and res["disp"][7, 3] == INVALID
    assert errors(disp, 6, [lflip("lines", 3, 8, 4)])["uncorr"] == 0
    # an invalid pixel is read and flagged too
    res = errors(disp, 6, [lflip("lines", 0, 2, 1)])
    assert res["uncorr"] == 1 and res["conf"][2, 0] == 0xC5 and res["removed"] == 8
    # a dead pixel splits a kept bar of seven into two removed pieces
    bar, _ = picture("""
        ddddddd
        .......
    """, dict(d=10))
    assert errors(bar, 6, [])["removed"] == 0
    res = errors(bar, 6, [lflip("lines", 3, 0, 1)])
    assert res["removed"] == 6 and res["disp"][0, 3] == 10 and res["conf"][0, 3] == 0xC5
    # the flag's store read meets a flip on the store word's input write
    res = errors(disp, 6, [lflip("lines", 1, 1, 1), flip("store", 1, 1, 1)])
    assert (res["uncorr"], res["disp"][1, 1], res["conf"][1, 1]) == (2, INVALID, 0x40)


def test_row_above_errors():
    column, _ = picture("""
        ...e....
        ...e....
        ...e....
        ...e....
        ...e....
        ...e....
        ...e....
        ...e....
    """, dict(e=10))
    assert errors(column, 6, [])["removed"] == 0
    # write 4 is row 3's, read by pixel (3, 4): the column splits into two of four rows
    res = errors(column, 6, [lflip("up", 3, 4, 4)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 8)
    assert res["conf"][4, 3] == 0xC5 and (res["conf"] == 0xC5).sum() == 1
    res = errors(column, 6, [lflip("up", 3, 4, 4, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (1, 0, 0)
    # the last row's write is never read, and an invalid pixel above is read all the same
    assert errors(column, 6, [lflip("up", 3, 8, 8)])["uncorr"] == 0
    res = errors(column, 6, [lflip("up", 2, 4, 4)])
    assert res["uncorr"] == 1 and res["conf"][4, 2] == 0xC5 and res["removed"] == 0
    # a cut that leaves the region in one piece changes nothing but the flag
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    res = errors(disp, 6, [lflip("up", 1, 1, 1)])
    assert res["removed"] == 8 and res["conf"][1, 1] == 0xC5 and res["disp"][1, 1] == INVALID


def test_root_list_errors():
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    # a ends at (0, 1) in labelling order, its completion entry, read in row 3
    res = errors(disp, 6, [lflip("list", 0, 1, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 2)
    assert res["conf"][1, 0] == 0xC5 and (res["disp"][0:2, 0:3] == 10).all()
    assert errors(disp, 6, [lflip("list", 0, 1, 1, 1)])["corr"] == 1
    # c completes at (3, 8), the third write of word {2, 3}
    res = errors(disp, 6, [lflip("list", 3, 8, 3)])
    assert res["removed"] == 6 and res["disp"][7, 3] == 30
    # entries of an invalid pixel and of a kept region have no other effect
    for x, y in ((0, 2), (4, 4)):
        res = errors(disp, 6, [lflip("list", x, y, 1 + y // 3)])
        assert res["uncorr"] == 1 and res["removed"] == 8 and res["conf"][y, x] == 0xC5
    # any other entry of a region to be removed has no effect but the flag
    res = errors(disp, 6, [lflip("list", 2, 0, 1)])
    assert (res["uncorr"], res["removed"], res["conf"][0, 2]) == (1, 8, 0xC5)
    assert (res["conf"] == 0xC5).sum() == 1


# REGION POOL RECORDS
# Entries come from the counter in the order in which regions start, so in these
# small frames the n-th region started in labelling order holds entry n - 1 and
# each of its words takes its first writes in the job.

def pflip(ram, address, writes, bits=2, max_width=1024):
    flip = ram_map_mod.pool_flip(ram, address, writes, Build(max_width=max_width))
    flip.mask = (1 << bits) - 1
    return flip


def flagged(res, memerr=0xC5):
    return sorted((int(y), int(x)) for y, x in zip(*np.nonzero(res["conf"] == memerr)))


def test_pool_addresses():
    build = Build()
    assert ram_map_mod.pool_words(build) == 2112 and S.entry_bits(1024) == 12
    assert [S.pool_size(w) for w in (640, 512, 256, 16)] == [1344, 1088, 576, 96]
    assert S.entry_bits(16) == 7
    bits = {ram: ram_map_mod.labeller_data_bits(ram, build) for ram in S.LABELLER_RAMS}
    assert bits == dict(lines=16, up=42, list=13, parent=12, fields=86, free=12, pend=25)
    with pytest.raises(ValueError):
        S.labeller_address("parent", 0, 0, 1024, ROWS)
    with pytest.raises(ValueError):
        ram_map_mod.pool_flip("parent", 2112, 1, build)
    with pytest.raises(ValueError):
        errors(np.zeros((2, 2), np.uint16), 6, [pflip("pend", 0, 1), pflip("pend", 0, 1, 1)])


def test_parent_word_errors():
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    # a (entry 0) never merges: its three vertical joins each look up its entry
    res = errors(disp, 6, [pflip("parent", 0, 1, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (3, 0, 8)
    res = errors(disp, 6, [pflip("parent", 0, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 3, 2)
    # each lookup flags the pixel above it
    assert flagged(res) == [(0, 0), (0, 1), (0, 2)]
    # c: entry 2 from (3, 7), one vertical join
    res = errors(disp, 6, [pflip("parent", 2, 1)])
    assert (res["uncorr"], res["removed"], flagged(res)) == (1, 6, [(7, 3)])
    # a region on the last row is never looked up
    res = errors(disp[:8], 6, [pflip("parent", 2, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 0, 7)
    # a write that never comes, and an entry that is never taken
    for case in (pflip("parent", 0, 2), pflip("parent", 3, 1)):
        res = errors(disp, 6, [case])
        assert (res["corr"], res["uncorr"], res["removed"]) == (0, 0, 8)
    # with a lost row-above word of b as well, both are counted and flagged
    res = errors(disp, 6, [pflip("parent", 0, 1), lflip("up", 4, 4, 4)])
    assert (res["uncorr"], res["removed"]) == (4, 2)
    assert flagged(res) == [(0, 0), (0, 1), (0, 2), (4, 4)]


def test_fields_word_errors():
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    # a has run ends (2, 0) and (0, 1); the last is read by the checks of rows 2 and 3
    res = errors(disp, 6, [pflip("fields", 0, 2, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (2, 0, 8)
    # the check of (2, 2) meets it first and flags the entry's pixel (2, 0)
    res = errors(disp, 6, [pflip("fields", 0, 2)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 2)
    assert flagged(res) == [(0, 2)]
    # the first record, of row 0, is read once by the lookup of (2, 1)
    res = errors(disp, 6, [pflip("fields", 0, 1)])
    assert (res["corr"], res["uncorr"], res["removed"], flagged(res)) == (0, 1, 2, [(0, 2)])
    # row 0 ends eight pixels after the last pixel (1, 2), outside the window
    wide, _ = picture("""
        ffffffffff
        f.........
        ff........
    """, dict(f=10))
    res = errors(wide, 13, [pflip("fields", 0, 3, 1)])
    assert (res["corr"], res["uncorr"]) == (3, 0)
    res = errors(wide, 13, [pflip("fields", 0, 3)])
    assert (res["uncorr"], res["removed"], flagged(res)) == (1, 0, [(0, 9)])
    near, _ = picture("""
        ffffff
        f.....
        ff....
    """, dict(f=10))
    # row 0 ends four pixels after it: the check of row 2 takes the record from the
    # window, and rows 3 and 4 read it
    res = errors(near, 13, [pflip("fields", 0, 3, 1)])
    assert (res["corr"], res["uncorr"]) == (2, 0)
    res = errors(near, 13, [pflip("fields", 0, 3)])
    assert (res["uncorr"], res["removed"], flagged(res)) == (1, 0, [(1, 0)])
    # a dropped completion entry is not checked, so its read of the record goes too
    res = errors(disp, 6, [pflip("fields", 0, 2), lflip("list", 0, 1, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 2, 2)
    assert flagged(res) == [(0, 2), (1, 0)]


CUP = """
    e.e.
    eee.
    ....
    ....
"""


def test_records_of_a_cup():
    disp, _ = picture(CUP, dict(e=10))
    # A (0,0) takes entry 0 and B (2,0) entry 1. Row 1 runs right to left, starts a run
    # under B and meets A at (0,1), where the younger B loses. Row 2 replays B under
    # (0,1) and checks row 0; row 3 hands A over.
    cases = [
        # A's creation: lookups of (0,1) and the replay lookup of (0,2)
        (("parent", 0, 1), (2, 0, 1), [(0, 0)]),
        # B's creation: lookup of (2,1); the loser's write and the replay are never read
        (("parent", 1, 1), (1, 0, 1), [(0, 2)]),
        (("parent", 1, 2), (0, 0, 0), []),
        (("parent", 1, 3), (0, 0, 0), []),
        # A's record of row 0, read by the lookup of (0,1)
        (("fields", 0, 1), (1, 0, 1), [(0, 0)]),
        # the winner's record of row 1: replay lookup and check in the slot of (0,2), then
        # the completion check in row 3; the lookup flags (0,1), the check (0,0)
        (("fields", 0, 2), (3, 0, 2), [(0, 0), (1, 0)]),
        # B's record, read by the lookup of (2,1), and its merged-away mark by one check
        (("fields", 1, 1), (1, 0, 1), [(0, 2)]),
        (("fields", 1, 2), (1, 0, 1), [(0, 2)]),
    ]
    for (ram, address, writes), (single, missed, double), flags in cases:
        res = errors(disp, 6, [pflip(ram, address, writes, 1)])
        assert (res["corr"], res["uncorr"], res["removed"]) == (single, missed, 5), \
            (ram, address)
        res = errors(disp, 6, [pflip(ram, address, writes)])
        assert res["uncorr"] == double, (ram, address, writes)
        assert res["removed"] == (0 if double else 5)
        assert flagged(res) == flags, (ram, address, writes)


def test_record_of_a_merge_from_the_log():
    # the record of the region that loses at (0,1) of the cup: its merged-away mark is
    # write 2 of fields word 1, read once by the check of (2,2)
    disp, _ = picture(CUP, dict(e=10))
    schedule = S.pool_log(disp, 6, 0, ROWS)
    assert schedule.writes_at(0, 1, "fields", "merged") == [("fields", 1, 2, "merged", 1)]
    assert schedule.writes_at(0, 1, "parent") == [("parent", 1, 2, "loser", 1)]
    assert schedule.writes_at(0, 1, "pend") == [("pend", 0, 1, "merged", 1)]
    reads = schedule.reads_of("fields", 1, 2)
    assert [(a.y, a.x, a.cause, a.root) for a in reads] == [(2, 2, "check", (0, 2))]
    assert schedule.pixel_entry[(1, 0)] == 0 and schedule.pixel_entry[(1, 2)] == 1


def test_cup_pool_lists():
    disp, _ = picture(CUP, dict(e=10))
    log = S.pool_log(disp, 6, 0, ROWS)
    # B is pushed at (0,1), the pixel decided eighth, and is due eight pixels later at
    # (0,3), where A is handed over first
    assert [(a.op, a.count, a.y, a.x, a.entry) for a in log.log[("pend", 0)]] == [
        ("write", 1, 1, 0, 1), ("read", 1, 3, 0, 1)]
    assert log.words["pend"][0] == (1, 7)
    assert [(a.op, a.y, a.x, a.cause, a.entry) for a in log.log[("free", 0)]] == [
        ("write", 3, 0, "hand-over", 0)]
    assert [(a.op, a.y, a.x, a.cause, a.entry) for a in log.log[("free", 1)]] == [
        ("write", 3, 0, "pending", 1)]
    # a double flip in the pending word is not looked at before the third pixel after the
    # push: B leaves at (2,2), stamp 7 against count 10, is dropped and flags that pixel
    res = errors(disp, 6, [pflip("pend", 0, 1)])
    assert (res["corr"], res["uncorr"], res["removed"], flagged(res)) == (0, 1, 5, [(2, 2)])
    assert res["schedule"].lost == {1}
    damaged = S.pool_log(disp, 6, 0, ROWS, flips=[pflip("pend", 0, 1)])
    assert [(a.op, a.y, a.x, a.kind) for a in damaged.log[("pend", 0)]] == [
        ("write", 1, 0, None), ("read", 2, 2, "uncorr")]
    assert [(a.cause, a.entry) for a in damaged.log[("free", 0)]] == [("hand-over", 0)]
    assert ("free", 1) not in damaged.log
    res = errors(disp, 6, [pflip("pend", 0, 1, 1)])
    assert (res["corr"], res["uncorr"], res["removed"], flagged(res)) == (1, 0, 5, [])
    # the free list is never read while the counter has entries
    res = errors(disp, 6, [pflip("free", 0, 1), pflip("free", 1, 1)])
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 0, 5)


def test_record_read_through_two_hops():
    # row 1 merges C (15,1), entry 2, into B (2,0), entry 1, at (2,1); row 2 replays C to
    # B at (2,2), then merges B into A (entry 0) at (3,2) and meets C's labels: from
    # (10,2) on both hops are beyond the window, (8,2) and (9,2) do not join above
    disp, _ = picture("""
        a.c.............
        a.cbbbbbccbbbbbb
        aaaaaaaaaaaaaaaa
        ................
    """, dict(a=10, b=20, c=30))
    assert errors(disp, 40, [], 16)["removed"] == 33
    above = [(1, x) for x in range(10, 16)]
    # B's word after its loss is read at hop 2, C's replayed word at hop 1
    for address, writes in ((1, 2), (2, 3)):
        res = errors(disp, 40, [pflip("parent", address, writes, 1)], 16)
        assert (res["corr"], res["uncorr"], res["removed"]) == (6, 0, 33)
        # each damaged read repairs to A, the entry of the run, which is kept
        res = errors(disp, 40, [pflip("parent", address, writes)], 16)
        assert (res["corr"], res["uncorr"], res["removed"]) == (0, 6, 0)
        assert flagged(res) == above
    # with (8,2) and (9,2) joined above, (8,2) takes both words from the window (the
    # replay six pixels before it and the merge of (3,2)), and (9,2) reads C's word
    # but takes B's from the window, five pixels after the merge
    disp[1, 8:10] = 20
    res = errors(disp, 40, [pflip("parent", 1, 2, 1)], 16)
    assert (res["corr"], res["uncorr"]) == (6, 0)
    res = errors(disp, 40, [pflip("parent", 2, 3, 1)], 16)
    assert (res["corr"], res["uncorr"]) == (7, 0)


def test_two_hop_example_of_the_note():
    # (2,2) takes C's word from the replay of (1,2), which names B, and (3,2) then takes
    # A from the merge of (2,2) as well, with no read. B's creation word is read by
    # (1,1) and by the replay lookup of (1,2).
    disp = np.array([[3, 79, INVALID, INVALID], [3, 82, 57, 32], [12, 9, 10, 68]], np.uint16)
    res = errors(disp, 255, [pflip("parent", 1, 1, 1)], 50)
    assert (res["corr"], res["uncorr"]) == (2, 0)
    # B's record of row 1 is read by that lookup and by the check of (1,0)
    res = errors(disp, 255, [pflip("fields", 1, 2, 1)], 50)
    assert (res["corr"], res["uncorr"]) == (2, 0)
    res = errors(disp, 255, [pflip("parent", 0, 1, 1)], 50)
    assert (res["corr"], res["uncorr"]) == (2, 0)


def test_record_of_a_region_kept_through_a_kept_one():
    # k passes SPK_SIZE in row 0; p (entry 1) is looked up by (9,1) and by (9,2), whose
    # kept run marks it kept
    disp, _ = picture("""
        kkkkkkk..p
        k........p
        kkkkkkkkkp
        ..........
    """, dict(k=10, p=10))
    assert errors(disp, 6, [])["removed"] == 0
    cases = [(("parent", 1), (2, 1), [(0, 9)]), (("fields", 1), (1, 1), [(0, 9)]),
             (("fields", 2), (2, 2), [(0, 9), (1, 9)]), (("fields", 3), (1, 1), [(1, 9)])]
    for (ram, writes), (single, double), flags in cases:
        res = errors(disp, 6, [pflip(ram, 1, writes, 1)])
        assert (res["corr"], res["uncorr"]) == (single, 0)
        res = errors(disp, 6, [pflip(ram, 1, writes)])
        assert (res["corr"], res["uncorr"], res["removed"]) == (0, double, 0)
        assert np.array_equal(res["disp"], disp) and flagged(res) == flags
    # k is pushed with its kept mark at (6,0) and leaves at (6,2); p's absorbed entry is
    # pushed at (9,2) and never leaves, since the extra rows release nothing
    log = S.pool_log(disp, 6, 0, ROWS)
    assert [(a.op, a.y, a.x, a.entry) for a in log.log[("pend", 0)]] == [
        ("write", 0, 6, 0), ("read", 2, 6, 0)]
    assert [(a.op, a.y, a.x, a.entry) for a in log.log[("pend", 1)]] == [("write", 2, 9, 1)]


def test_runs_under_kept_records():
    # k passes SPK_SIZE at (6,0), so the labels of (0,0) to (5,0) name a kept entry. (3,1)
    # starts a run under one of them and (0,1) another; both name no entry, so (2,1)
    # reads k's record as a region above, and each of the three lookups reads both words
    disp, _ = picture("""
        kkkkkkk...
        k.kk......
    """, dict(k=10))
    for ram in ("fields", "parent"):
        res = errors(disp, 6, [pflip(ram, 0, 1, 1)])
        assert (res["corr"], res["uncorr"]) == (3, 0)
    log = S.pool_log(disp, 6, 0, ROWS)
    assert len(log.taken) == 1 and log.pixel_entry[(1, 3)] is None
    assert log.writes_at(0, 1) == []


def test_repair_at_the_merge_of_the_run_being_labelled():
    # E (3,0), entry 1, loses to W (0,0), entry 0, in row 1. At (3,2) the check of E's
    # entry meets its damaged merged-away mark and the repair finds W, while the pixel's
    # own merge makes W the entry of its run (d, entry 2, loses), which goes on to (4,2):
    # the region is kept
    disp, _ = picture("""
        a..b.
        abbb.
        .dcce
        .....
    """, dict(a=10, b=20, c=30, d=40, e=30))
    disp[2, 2] = 35
    assert errors(disp, 20, [], 10)["removed"] == 10
    res = errors(disp, 20, [pflip("fields", 1, 2, 1)], 10)
    assert (res["corr"], res["uncorr"], res["removed"]) == (1, 0, 10)
    res = errors(disp, 20, [pflip("fields", 1, 2)], 10)
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 0)
    assert flagged(res) == [(0, 3)]
    # the run end writes W's kept mark and pushes W after E (at (0,1)) and d (at (3,2))
    schedule = S.pool_log(disp, 20, 10, ROWS, flips=[pflip("fields", 1, 2)])
    assert schedule.repair_runs == [(2, 3, "merge")]
    assert schedule.writes_at(4, 2) == [("fields", 0, 3, "kept", 0), ("pend", 2, 1, "kept", 0)]
    assert schedule.leaked == set() and schedule.lost == set()


def test_record_schedule_against_the_rule():
    # without flips the schedule hands over exactly the regions to be removed, each at its
    # completion entry and named by its root slot, and no lookup reaches a freed entry
    rng = np.random.default_rng(23)
    for _ in range(300):
        h, w = int(rng.integers(2, 20)), int(rng.integers(2, 40))
        disp = (rng.integers(0, int(rng.integers(1, 4)), (h, w)) * 20).astype(np.uint16)
        disp[rng.random((h, w)) < rng.uniform(0.1, 0.5)] = INVALID
        size, rows = int(rng.integers(1, 60)), int(rng.choice([4, 8, 16]))
        right, down = S.joins(disp, 0)
        valid = disp != INVALID
        lab = S.Labelling(valid, right, down, size, rows)
        schedule = S.record_schedule(valid, right, down, size, rows, 1024)
        assert sorted(schedule.handed) == sorted((lab.completion(n), lab.root(n))
                                                 for n in lab.removable)
        assert not schedule.stale and (schedule.corr, schedule.uncorr) == (0, 0)


def test_record_schedule_against_the_closed_forms():
    # where the region never merges, the schedule gives the reads that parent_reads and
    # fields_reads derive for its entry
    rng = np.random.default_rng(29)
    checked = 0
    for _ in range(60):
        h, w = int(rng.integers(3, 12)), int(rng.integers(3, 24))
        disp = (rng.integers(0, 3, (h, w)) * 20).astype(np.uint16)
        disp[rng.random((h, w)) < 0.4] = INVALID
        right, down = S.joins(disp, 0)
        lab = S.Labelling(disp != INVALID, right, down, 30, ROWS)
        taken = S.pool_log(disp, 30, 0, ROWS).taken
        for name in sorted(lab.removable):
            entry = taken[lab.root(name)]
            try:
                every, first = S.parent_reads(lab, name)
            except S.NoClosedForm:
                continue
            assert errors(disp, 30, [pflip("parent", entry, 1, 1)])["corr"] == every
            assert errors(disp, 30, [pflip("parent", entry, 1)])["uncorr"] == first
            try:
                writes, reads = S.fields_reads(lab, name)
            except S.NoClosedForm:
                continue
            res = errors(disp, 30, [pflip("fields", entry, writes, 1)])
            assert res["corr"] == reads
            checked += 1
    assert checked > 30

# POOL INVARIANTS
# Checked from the log alone: an entry is taken (its creation write) only while it is
# free, every parent and fields access of an entry falls in one of its lives, the
# lists are read in the order written, and no slot makes more accesses than the
# unit notes give.

def check_pool_log(schedule, errors_expected=False):
    accesses = sorted((a.order, ram, address, a) for (ram, address), events
                      in schedule.log.items() for a in events)
    live = set()
    lives = {}
    free_reads = []
    pend_reads = []
    for _, ram, address, a in accesses:
        if ram == "parent" and a.op == "write" and a.cause == "creation":
            assert address not in live, "entry %d taken twice" % address
            live.add(address)
            lives[address] = lives.get(address, 0) + 1
        elif ram == "free" and a.op == "write":
            assert a.value in live, "entry %d freed while not live" % a.value
            live.remove(a.value)
        elif ram in ("parent", "fields"):
            assert address in live, "entry %d used while not live" % address
        elif a.op == "read":
            (free_reads if ram == "free" else pend_reads).append((address, a.count))
    pool = schedule.pool
    for reads in (free_reads, pend_reads):
        assert [address + (count - 1) * pool for address, count in reads] == \
            list(range(len(reads)))
    limits = {("parent", "read"): 2, ("parent", "write"): 2, ("fields", "read"): 2,
              ("fields", "write"): 3 if errors_expected else 2, ("free", "read"): 2,
              ("free", "write"): 2, ("pend", "read"): 1, ("pend", "write"): 2}
    for key, most in schedule.slot_peak.items():
        assert most <= limits[key], key
    assert not schedule.stale
    return live, lives


def worst_frame(h, w):
    """Checkerboard rows of single pixels, each followed by a row that merges them all."""
    yy, xx = np.mgrid[0:h, 0:w]
    base = np.where(yy % 4 < 2, 10, 50)
    disp = np.where((yy + xx) % 2, base, base + 20)
    disp[1::2] = (base + 10)[1::2]
    return disp.astype(np.uint16)


def checkerboard(h, w, low=10, high=20):
    yy, xx = np.mgrid[0:h, 0:w]
    return np.where((yy + xx) % 2, low, high).astype(np.uint16)


def dr17_frame(w=32, h=3):
    disp = np.full((h, w), INVALID, np.uint16)
    disp[0, 10], disp[0, 15] = 100, 0
    disp[1, 10], disp[1, 15:26] = 100, 20
    disp[2, 10:16], disp[2, 16:19], disp[2, 25] = 80, 60, 20
    return disp


def assert_pool_bound(disp, size, diff, rows, max_width):
    w = disp.shape[1]
    schedule = S.pool_log(disp, size, diff, rows, max_width)
    live, _ = check_pool_log(schedule)
    assert schedule.peak_live <= 2 * w + 3
    assert schedule.min_free >= schedule.pool - (2 * w + 3) >= S.POOL_LOW
    assert not schedule.low_pool and not schedule.lost and not schedule.leaked
    right, down = S.joins(disp, diff)
    lab = S.Labelling(disp != INVALID, right, down, size, rows)
    assert sorted(schedule.handed) == sorted((lab.completion(n), lab.root(n))
                                             for n in lab.removable)
    pending = {schedule.words["pend"][p % schedule.pool][0] for p in schedule.pend_list}
    assert live == pending
    return schedule


def test_dr17_lookup_reads():
    disp = dr17_frame()
    schedule = assert_pool_bound(disp, 255, 50, 16, 32)
    # R2 (10,0) takes entry 0, R1 (15,0) entry 1, L (25,1) entry 2; L loses to R1 at (15,1)
    # and R1 to R2 at (16,2). At (25,2) the lookup reads L's replayed word and R1's word
    # of its loss, nine pixels back, then R2's record of (18,2), seven pixels back
    assert schedule.taken == {(0, 10): 0, (0, 15): 1, (1, 25): 2}
    reads = [(ram, a.entry, a.cause) for (ram, _), events in schedule.log.items()
             for a in events if a.op == "read" and (a.y, a.x) == (2, 25)]
    assert sorted(reads) == [("fields", 0, "lookup after hop 2"), ("parent", 1, "hop 2"),
                             ("parent", 2, "hop 1")]
    res = S.speckle_errors(disp, np.zeros(disp.shape, np.uint8), 255, 50, 16, [], 32)
    assert res["removed"] == 24
    # a double flip in R1's word of its loss keeps the region through repair 1 and
    # flags (25,1); in R2's record of (18,2), the same
    for flip in (pflip("parent", 1, 2, max_width=32), pflip("fields", 0, 3, max_width=32)):
        res = S.speckle_errors(disp, np.full(disp.shape, 0x85, np.uint8), 255, 50, 16, [flip],
                               32)
        assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 0)
        assert flagged(res) == [(1, 25)]


def test_dr17_repair_past_a_second_damaged_parent_word():
    # L's replayed word (write 3 of entry 2) is damaged at hop 1 of (25,2). Repair 1 reads
    # L's merged-away mark and searches from R1, whose word of its loss (write 2 of entry 1)
    # is damaged too. R1's merged-away mark names R2, whose word names itself, so R2 gets
    # the kept mark and the whole region is kept
    disp = dr17_frame()
    conf = np.full(disp.shape, 0x85, np.uint8)
    flips = [pflip("parent", 2, 3, max_width=32), pflip("parent", 1, 2, max_width=32)]
    for size in (24, 23):
        res = S.speckle_errors(disp, conf, size, 50, 16, flips, 32, log=True)
        assert (res["corr"], res["uncorr"], res["removed"]) == (0, 2, 0)
        assert flagged(res) == [(1, 25)]
        schedule = res["schedule"]
        assert schedule.handed == []
        assert schedule.writes_at(25, 2) == [("fields", 0, 4, "kept by damage", 0)]
        reads = sorted((ram, a.entry, a.cause, a.kind) for (ram, _), events
                       in schedule.log.items() for a in events
                       if a.op == "read" and (a.y, a.x) == (2, 25))
        assert reads == [("fields", 1, "repair", None), ("fields", 2, "repair", None),
                         ("parent", 0, "repair", None), ("parent", 1, "repair", "uncorr"),
                         ("parent", 2, "hop 1", "uncorr")]


def test_dr17_repair_that_stops_on_an_entry_with_both_words_damaged():
    # as above, with R1's merged-away mark (write 3 of its fields word) damaged as well:
    # the search ends at R1, which takes the kept mark. (25,2) starts its run under that
    # mark and names no entry, while R2 keeps its record of (18,2) and is handed over there
    # with the other 23 pixels, also at SPK_SIZE 23, which keeps all 24 without the flips
    disp = dr17_frame()
    conf = np.full(disp.shape, 0x85, np.uint8)
    flips = [pflip("parent", 2, 3, max_width=32), pflip("parent", 1, 2, max_width=32),
             pflip("fields", 1, 3, max_width=32)]
    for size in (24, 23):
        res = S.speckle_errors(disp, conf, size, 50, 16, flips, 32, log=True)
        assert (res["corr"], res["uncorr"], res["removed"]) == (0, 3, 23)
        assert flagged(res) == [(1, 25)]
        expect = disp != INVALID
        expect[2, 25] = False
        assert np.array_equal(res["removed_mask"], expect)
        assert res["disp"][2, 25] == 20
        schedule = res["schedule"]
        assert schedule.handed == [((2, 18), (0, 10))]
        assert schedule.pixel_entry[(2, 25)] is None
        assert schedule.writes_at(25, 2) == [("fields", 1, 4, "kept by damage", 1)]
    # without the flips, SPK_SIZE 23 keeps all 24 pixels
    clean = S.speckle_errors(disp, conf, 23, 50, 16, [], 32, log=True)
    assert clean["removed"] == 0


def test_pool_bound_on_worst_frames():
    for w in (16, 33, 64):
        # every pixel its own region: 2W + 1 live entries at the peak
        schedule = assert_pool_bound(checkerboard(40, w), 1, 0, 16, w)
        assert schedule.peak_live == 2 * w + 1
        for size in (1, 40, 255):
            assert_pool_bound(worst_frame(48, w), size, 10, 16, w)
    assert_pool_bound(dr17_frame(), 255, 50, 16, 32)


@pytest.mark.parametrize("family", sorted(G.FAMILIES))
def test_pool_bound_on_scene_families(family):
    rng = np.random.default_rng(31)
    for size, diff, rows, h, w in ((100, 16, 16, 48, 64), (5, 0, 4, 40, 16),
                                   (255, 255, 32, 40, 37), (1, 3, 8, 30, 20)):
        disp = G.plane(family, w, h, size, diff, rows, rng)
        assert_pool_bound(disp, size, diff, rows, w)


def test_pool_bound_on_random_frames():
    rng = np.random.default_rng(37)
    reused = 0
    for _ in range(150):
        h, w = int(rng.integers(2, 40)), int(rng.integers(2, 30))
        disp = (rng.integers(0, int(rng.integers(1, 5)), (h, w)) * 20).astype(np.uint16)
        disp[rng.random((h, w)) < rng.uniform(0.0, 0.6)] = INVALID
        size, rows = int(rng.integers(1, 60)), int(rng.choice([4, 8, 16]))
        schedule = assert_pool_bound(disp, size, 0, rows, w)
        reused += schedule.counter == schedule.pool
    assert reused >= 20


# FREE AND PENDING LISTS

def test_free_list_words():
    # a checkerboard of 16 x 16 single pixels at MAX_WIDTH 16 (96 entries): pixels 0 to 95
    # take entries 0 to 95 from the counter, and the hand-overs of rows 2 to 5 free the
    # entries of rows 0 to 3 in order, so (0,6) takes the word of position 0, entry 0
    disp = checkerboard(16, 16)
    conf = np.full(disp.shape, 0x85, np.uint8)
    clean = S.speckle_errors(disp, conf, 1, 0, 16, [], 16)
    assert clean["removed"] == 256
    schedule = S.pool_log(disp, 1, 0, 16, 16)
    check_pool_log(schedule)
    take = [a for a in schedule.log[("free", 0)] if a.op == "read" and a.count == 1]
    assert [(a.y, a.x, a.value) for a in take] == [(6, 0, 0)]
    assert schedule.taken[(6, 0)] == 0 and schedule.taken[(6, 1)] == 1
    res = S.speckle_errors(disp, conf, 1, 0, 16, [pflip("free", 0, 1, 1, 16)], 16)
    assert (res["corr"], res["uncorr"], res["removed"], flagged(res)) == (1, 0, 256, [])
    # a damaged word is dropped, (0,6) takes entry 1 instead and is flagged, and its region
    # is decided as without the error
    res = S.speckle_errors(disp, conf, 1, 0, 16, [pflip("free", 0, 1, 2, 16)], 16)
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 256)
    assert flagged(res) == [(6, 0)] and np.array_equal(res["disp"], clean["disp"])
    damaged = res["schedule"]
    assert damaged.lost == {0} and damaged.taken[(6, 0)] == 1 and damaged.taken[(6, 1)] == 2
    check_pool_log(S.pool_log(disp, 1, 0, 16, 16, [pflip("free", 0, 1, 2, 16)]), True)
    # two damaged words: both entries are dropped, and the region of (0,6) is kept
    flips = [pflip("free", 0, 1, 2, 16), pflip("free", 1, 1, 2, 16)]
    res = S.speckle_errors(disp, conf, 1, 0, 16, flips, 16)
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 2, 255)
    assert flagged(res) == [(6, 0)] and res["disp"][6, 0] == disp[6, 0]
    assert res["schedule"].lost == {0, 1} and res["schedule"].low_pool == [(6, 0)]
    # a word read ahead but never taken is never counted: the last frees of the job
    last = schedule.free_written - 1
    res = S.speckle_errors(disp, conf, 1, 0, 16, [pflip("free", last % 96, last // 96 + 1,
                                                        2, 16)], 16)
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 0, 256)


def test_pending_list_words():
    # the worst merge frame: each merge row pushes its 15 losers, each due two rows later
    disp = worst_frame(12, 16)
    conf = np.full(disp.shape, 0x85, np.uint8)
    schedule = S.pool_log(disp, 255, 10, 16, 16)
    check_pool_log(schedule)
    clean = S.speckle_errors(disp, conf, 255, 10, 16, [], 16)
    pushes = [a for a in schedule.log[("pend", 5)] if a.op == "write"]
    leave = [a for a in schedule.log[("pend", 5)] if a.op == "read"]
    (push,), (out,) = pushes, leave
    # row 1 runs right to left from (15,1): the sixth push is the loser met at (9,1), due
    # at (9,3), 32 pixels later
    assert (push.y, push.x, push.cause, out.y, out.x) == (1, 9, "merged", 3, 9)
    assert push.value == (push.entry, 16 + 6)
    res = S.speckle_errors(disp, conf, 255, 10, 16, [pflip("pend", 5, 1, 1, 16)], 16)
    assert (res["corr"], res["uncorr"], res["removed"]) == (1, 0, clean["removed"])
    # damaged, it leaves when it is the head: the five before it leave at their due
    # points (15,3) to (10,3), so it leaves at (9,3) all the same; its entry is lost and
    # no region changes
    res = S.speckle_errors(disp, conf, 255, 10, 16, [pflip("pend", 5, 1, 2, 16)], 16)
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, clean["removed"])
    assert np.array_equal(res["disp"], clean["disp"])
    assert flagged(res) == [(3, 9)] and res["schedule"].lost == {push.entry}
    # the first push, the loser met at (14,1), is the head at once; damaged, it waits for
    # the third pixel after its push and leaves at (11,1), while the pushes of (13,1) and
    # (12,1) queue behind it
    first = [a for a in schedule.log[("pend", 0)] if a.op == "write"][0]
    assert (first.y, first.x, first.value[1]) == (1, 14, 17)
    flips = [pflip("pend", 0, 1, 2, 16)]
    res = S.speckle_errors(disp, conf, 255, 10, 16, flips, 16)
    assert (res["uncorr"], res["removed"], flagged(res)) == (1, clean["removed"], [(1, 11)])
    damaged = S.pool_log(disp, 255, 10, 16, 16, flips)
    check_pool_log(damaged, True)
    (out,) = [a for a in damaged.log[("pend", 0)] if a.op == "read"]
    assert (out.y, out.x, out.kind) == (1, 11, "uncorr")
    # the next word is then the head and leaves at its own due point, (13,3)
    out = [a for a in damaged.log[("pend", 1)] if a.op == "read"][0]
    assert (out.y, out.x) == (3, 13)


def test_dr18_pending_word():
    # SPK_DIFF 0, A (3,10) entry 0, B (5,10) entry 1, row 11 (3..5,11): B loses at (3,11)
    # and is the first word of the pending list, due at (3,13)
    disp = np.full((16, 16), INVALID, np.uint16)
    disp[10, 3] = disp[10, 5] = 7
    disp[11, 3:6] = 7
    conf = np.full(disp.shape, 0x85, np.uint8)
    schedule = S.pool_log(disp, 255, 0, 16, 16)
    assert [(a.op, a.y, a.x, a.entry) for a in schedule.log[("pend", 0)]] == [
        ("write", 11, 3, 1), ("read", 13, 3, 1)]
    assert schedule.log[("free", 1)][0][:6] == ("write", 1, 13, 3, "pending", 1)
    push = schedule.log[("pend", 0)][0]
    assert push.value == (1, (11 * 16 + 12) % 128)
    # corrected, the word leaves at its due point as a clean one and counts there
    res = S.speckle_errors(disp, conf, 255, 0, 16, [pflip("pend", 0, 1, 1, 16)], 16, log=True)
    assert (res["corr"], res["uncorr"], res["removed"], flagged(res)) == (1, 0, 5, [])
    assert [(a.op, a.y, a.x, a.kind) for a in res["schedule"].log[("pend", 0)]] == [
        ("write", 11, 3, None), ("read", 13, 3, "corr")]
    # damaged, the word is the head at once but its damage is not looked at before the
    # third pixel after the push: it leaves at (0,11), the pixel count then less the stamp
    # is 3, B's entry is lost, (0,11) is flagged, and the region is removed as without the
    # error. Nothing more leaves, so B's entry is never freed.
    res = S.speckle_errors(disp, conf, 255, 0, 16, [pflip("pend", 0, 1, 2, 16)], 16, log=True)
    assert (res["corr"], res["uncorr"], res["removed"]) == (0, 1, 5)
    assert np.array_equal(res["removed_mask"], disp != INVALID)
    damaged = res["schedule"]
    assert flagged(res) == [(11, 0)] and damaged.flags == {(11, 0): 1} and damaged.lost == {1}
    (write, out) = damaged.log[("pend", 0)]
    assert (write.op, write.y, write.x, out.op, out.y, out.x, out.kind) == (
        "write", 11, 3, "read", 11, 0, "uncorr")
    order = S.labelling_order(16, 16)
    assert order[out.y, out.x] - order[write.y, write.x] == 3
    assert not damaged.pend_list and damaged.free_written == 1
    assert [(a.cause, a.entry) for a in damaged.log[("free", 0)]] == [("hand-over", 0)]



def test_flags_once_per_decision():
    # the DR-18 pending word leaves damaged at (0,11), whose row-line word is damaged too:
    # two reads count, and the decision flags the pixel once, with one write-back of its
    # store word (write 2 of the use; a write 3 never comes)
    disp = np.full((16, 16), INVALID, np.uint16)
    disp[10, 3] = disp[10, 5] = 7
    disp[11, 3:6] = 7
    conf = np.full(disp.shape, 0x85, np.uint8)
    line = ram_map_mod.Flip(CLASS_SPECKLE, ("lines", None),
                            S.labeller_address("lines", 0, 11, 16, 16), 11 // 3 + 1, 3)
    for writes, count in ((2, 1), (3, 0)):
        store = ram_map_mod.Flip(CLASS_SPECKLE, ("store", 11), 0, writes, 1)
        res = S.speckle_errors(disp, conf, 255, 0, 16, [pflip("pend", 0, 1, 2, 16), line, store],
                               16)
        assert (res["corr"], res["uncorr"], res["flags"]) == (count, 2, {(11, 0): 1})
        assert res["removed"] == 5 and res["conf"][11, 0] == 0xC5
    # two decisions flag (1,1) of BLOCKS: its own, for the damaged row-line word, and the
    # root-list check of (1,3) for its dropped entry; two write-backs follow, so the store
    # word of the use takes a fourth write before row 9 (bank 1) writes it again
    disp, _ = picture(BLOCKS, dict(a=10, b=20, c=30))
    for extra, flags, count in (([], 1, 0), ([lflip("list", 1, 1, 1)], 2, 1)):
        res = errors(disp, 6, [lflip("lines", 1, 1, 1), flip("store", 1, 1, 4, 1)] + extra)
        assert (res["corr"], res["uncorr"], res["flags"]) == (count, 1 + len(extra),
                                                            {(1, 1): flags})


def test_repair_search_read_limits():
    valid = np.ones((2, 4), bool)
    right, down = S.joins(np.zeros((2, 4), np.uint16), 0)

    def schedule(parents, damaged=(), records_=None, bad_fields=()):
        pool = records.PoolSchedule(valid, right, down, 8, 4, 16, log=True)
        pool.y, pool.x, pool.flagged_now = 1, 2, set()
        pool.live = set(parents)
        pool.words["parent"] = dict(parents)
        pool.words["fields"] = dict(records_ or {})
        for entry in damaged:
            pool.damaged[("parent", entry)] = "uncorr"
        for entry in bad_fields:
            pool.damaged[("fields", entry)] = "uncorr"
        return pool

    def reads(pool, ram="parent"):
        return sorted(entry for (word, entry), events in pool.log.items() for a in events
                      if a.op == "read" and word == ram)

    # 1 -> 2 -> 3, which names itself on the third read
    chain = {0: 1, 1: 2, 2: 3, 3: 3}
    pool = schedule(chain)
    assert pool.search(1, (0, 2)) == 3 and reads(pool) == [1, 2, 3]
    assert not pool.flagged_now and pool.corr == pool.uncorr == 0
    # from 0 the third read names another entry: the search ends at the third entry
    pool = schedule(chain)
    assert pool.search(0, (0, 2)) == 2 and reads(pool) == [0, 1, 2]
    # a root-list repair reads a fourth word and ends at its entry whatever it holds
    longer = {0: 1, 1: 2, 2: 3, 3: 4, 4: 4}
    pool = schedule(longer)
    assert pool.search(0, (0, 2), 4, last_fields=False) == 3 and reads(pool) == [0, 1, 2, 3]
    pool = schedule(longer, damaged=[3], records_={3: ("merged", 4)})
    assert pool.search(0, (0, 2), 4, last_fields=False) == 3 and reads(pool) == [0, 1, 2, 3]
    assert reads(pool, "fields") == [] and pool.uncorr == 1
    assert pool.flagged_now == {(0, 2)}
    # a lookup repair whose third word is damaged reads that entry's fields word and
    # stops there, although the word marks it merged away
    pool = schedule(chain, damaged=[2], records_={2: ("merged", 3)})
    assert pool.search(0, (0, 2)) == 2 and reads(pool) == [0, 1, 2]
    assert reads(pool, "fields") == [2] and pool.uncorr == 1
    # a mark followed counts as the read of its winner's word
    pool = schedule(longer, damaged=[1], records_={1: ("merged", 3)})
    assert pool.search(0, (0, 2), 4, last_fields=False) == 4 and reads(pool) == [0, 1, 3, 4]
    pool = schedule(longer, damaged=[1], records_={1: ("merged", 2)})
    assert pool.search(0, (0, 2)) == 2 and reads(pool) == [0, 1, 2]
    # a damaged word reads its entry's fields word; a record that is not merged away
    # ends the search at that entry, and the pixel given is flagged
    pool = schedule(chain, damaged=[2], records_={2: ("record", (0, 0), (0, 0))})
    assert pool.search(0, (0, 2)) == 2 and reads(pool) == [0, 1, 2]
    assert reads(pool, "fields") == [2]
    assert pool.flagged_now == {(0, 2)} and pool.uncorr == 1
    # a clean merged-away mark goes on from its winner, within the three reads
    pool = schedule(chain, damaged=[1], records_={1: ("merged", 3)})
    assert pool.search(0, (0, 2)) == 3 and reads(pool) == [0, 1, 3]
    assert pool.uncorr == 1
    # a damaged fields word ends the search at its entry
    pool = schedule(chain, damaged=[1], records_={1: ("merged", 3)}, bad_fields=[1])
    assert pool.search(0, (0, 2)) == 1 and reads(pool) == [0, 1]
    assert pool.uncorr == 2
    # a corrected word is read as a clean one
    pool = schedule(chain)
    pool.damaged[("parent", 2)] = "corr"
    assert pool.search(1, (0, 2)) == 3
    assert not pool.flagged_now and (pool.corr, pool.uncorr) == (1, 0)


def leaky_job(h, w, every_pend, every_free, until):
    """A long job of merge rows, with double flips on every every_pend-th pending word and
    every every_free-th free-list word pushed or freed before row until, then a
    checkerboard of single pixels (DR-18)."""
    disp = worst_frame(h, w)
    board = checkerboard(h - until, w, 200, 220)
    disp[until:] = board
    clean = S.pool_log(disp, 255, 10, 16, w)
    pool = clean.pool
    flips = []
    for ram, every in (("pend", every_pend), ("free", every_free)):
        positions = sorted({address + (a.count - 1) * pool
                            for (word, address), events in clean.log.items() if word == ram
                            for a in events if a.op == "write" and a.y < until})
        for position in positions[::every]:
            flips.append(pflip(ram, position % pool, position // pool + 1, 2, w))
    return disp, flips


def run_leaky(h, w, every_pend, every_free, until):
    disp, flips = leaky_job(h, w, every_pend, every_free, until)
    conf = np.full(disp.shape, 0x85, np.uint8)
    res = S.speckle_errors(disp, conf, 255, 10, 16, flips, w, log=True)
    schedule = res["schedule"]
    live, _ = check_pool_log(schedule, True)
    pool = schedule.pool

    # every damaged word read counts once and drops its entry
    damaged = [a for (ram, _), events in schedule.log.items() if ram in ("free", "pend")
               for a in events if a.op == "read" and a.kind == "uncorr"]
    read_positions = {ram: {address + (a.count - 1) * pool
                            for (word, address), events in schedule.log.items() if word == ram
                            for a in events if a.op == "read"} for ram in ("free", "pend")}
    hit = [f for f in flips if int(f.address) + (f.writes - 1) * pool
           in read_positions[f.instance[0]]]
    assert res["uncorr"] == len(damaged) == len(hit)
    assert schedule.lost == {a.value if isinstance(a.value, int) else a.value[0]
                             for a in damaged}
    assert flagged(res) == sorted({(a.y, a.x) for a in damaged})

    # every entry handed out is not freed (live or lost from the pending list), in the
    # free list, or lost from the free list
    free = set(schedule.words["free"][p % pool] for p in schedule.free_list)
    assert len(free) == len(schedule.free_list) and not free & (live | schedule.lost)
    assert len(live) + len(free) + len(schedule.lost - live) == schedule.counter

    # while fewer than 8 entries are free a new region is kept, and only its region
    right, down = S.joins(disp, 10)
    lab = S.Labelling(disp != INVALID, right, down, 255, 16)
    kept = {int(lab.labels[pixel]) for pixel in schedule.low_pool}
    expect = np.isin(lab.labels, sorted(lab.removable - kept))
    assert np.array_equal(res["removed_mask"], expect)
    assert res["removed"] == int(expect.sum())
    return res, schedule


def test_repeated_list_errors_down_to_the_low_pool_rule():
    # 16 wide at MAX_WIDTH 16: 96 entries; a third of the pending words and a fifth of the
    # free-list words of the first 120 rows are damaged
    res, schedule = run_leaky(200, 16, 3, 5, 120)
    assert schedule.min_free < S.POOL_LOW and schedule.low_pool
    # the checkerboard after them meets the rule: some of its pixels are kept alone
    board = [pixel for pixel in schedule.low_pool if pixel[0] >= 120]
    assert board and all(res["disp"][pixel] != INVALID for pixel in board)
    assert res["removed"] > 0


def test_random_pool_flips():
    # flips on words that the clean log shows read: a single flip counts once per read
    # and changes nothing; a double flip flags the pixel that the unit notes name for
    # each damaged read, keeps the whole region that pixel belongs to for a record word
    # unless a repair met an entry with both words damaged, and changes no region for a
    # list word; lost row-above words join in
    rng = np.random.default_rng(41)
    checked = whole = 0
    for trial in range(160):
        h, w = int(rng.integers(3, 24)), int(rng.integers(3, 24))
        disp = (rng.integers(0, int(rng.integers(2, 5)), (h, w)) * 20).astype(np.uint16)
        disp[rng.random((h, w)) < rng.uniform(0.0, 0.5)] = INVALID
        size, rows = int(rng.integers(1, 60)), int(rng.choice([4, 8, 16]))
        max_width = w if trial % 2 else 1024
        conf = np.full(disp.shape, 0x85, np.uint8)
        clean = S.speckle_errors(disp, conf, size, 0, rows, [], max_width, log=True)
        schedule = clean["schedule"]
        words = sorted({(ram, address, a.count) for (ram, address), events
                        in schedule.log.items() for a in events
                        if a.op == "write" and schedule.reads_of(ram, address, a.count)})
        if not words:
            continue
        picks = [words[i] for i in rng.choice(len(words), min(3, len(words)), replace=False)]
        single = [pflip(ram, address, count, 1, max_width) for ram, address, count in picks]
        res = S.speckle_errors(disp, conf, size, 0, rows, single, max_width)
        assert res["corr"] == sum(len(schedule.reads_of(*pick)) for pick in picks)
        assert res["uncorr"] == 0 and np.array_equal(res["disp"], clean["disp"])
        assert np.array_equal(res["conf"], conf)

        double = [pflip(ram, address, count, 2, max_width) for ram, address, count in picks]
        if trial % 3 == 0:
            double.append(ram_map_mod.Flip(CLASS_SPECKLE, ("up", None), int(rng.integers(w)),
                                           int(rng.integers(1, h)), 3))
        res = S.speckle_errors(disp, conf, size, 0, rows, double, max_width, log=True)
        damaged = res["schedule"]
        check_pool_log(damaged, True)
        parts = S.regions_of(damaged.valid, damaged.right, damaged.down)
        bad = {}
        for (ram, address), events in damaged.log.items():
            for a in events:
                if a.op == "read" and a.kind == "uncorr":
                    bad.setdefault((a.y, a.x, address), set()).add(ram)
        both = any(rams >= {"parent", "fields"} for rams in bad.values())
        expect = set()
        for (ram, _), events in damaged.log.items():
            for a in events:
                if a.op != "read" or a.kind != "uncorr":
                    continue
                pixel = {"check": (a.y - 2, a.x), "take": (a.y, a.x),
                         "leave": (a.y, a.x)}.get(a.cause, (a.y - 1, a.x))
                if a.cause == "repair":
                    continue
                expect.add(pixel)
                if ram in ("parent", "fields"):
                    assert not res["removed_mask"][pixel]
                    if not both:
                        whole += 1
                        assert not (res["removed_mask"] & (parts == parts[pixel])).any()
        assert expect <= set(damaged.flags)
        if all(f.instance[0] in ("free", "pend") for f in double):
            if len(damaged.low_pool) == len(schedule.low_pool):
                assert np.array_equal(res["disp"], clean["disp"])
        checked += 1
    assert checked >= 120 and whole >= 200


long_case = pytest.mark.skipif(not os.environ.get("ASG_LONG"),
                               reason="long case, run with ASG_LONG=1")


@long_case
@pytest.mark.parametrize("w, every", [(16, 1), (64, 2), (256, 4)])
def test_list_errors_in_every_row_of_a_long_job(w, every):
    # DR-18: a flip armed again in every row of a 2048-row job
    _, schedule = run_leaky(2048, w, every, 3 * every, 1900)
    assert schedule.min_free < S.POOL_LOW and schedule.low_pool


if __name__ == "__main__":
    sys.exit(pytest.main([os.path.abspath(__file__), "-q"]))
