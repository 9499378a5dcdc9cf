import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from asgmodel import (Build, Memory, Params, job_passes, rcache, run_job,  # noqa: E402
                      stripe_passes, validate)
from asgmodel import job as job_mod  # noqa: E402
from asgmodel import post as post_mod  # noqa: E402
from asgmodel import warp as warp_mod  # noqa: E402
from asgmodel.params import STRIPE_PASSES_MAX, WIDTH_MAX_BYPASS  # noqa: E402

SMALL = Build(256, 64, 16)
FULL = Build(2048, 128, 16)     # runs every width of a stripe job as one pass


def stripe_params(w, h, nd, window=5, pix12=0, rectify=0, stripe_pass=64, margin=None,
                  **extra):
    bpp = 2 if pix12 else 1
    if margin is None:
        margin = (nd + 32) // 16
    p = Params(left_addr=0x100000, right_addr=0x300000, grid_addr=0x500000,
               disp_addr=0x600000, conf_addr=0x900000,
               left_stride=w * bpp + 6, right_stride=w * bpp + 2,
               disp_stride=2 * w + 4, conf_stride=w + 3, width=w, height=h, ndisp=nd,
               p1=8, p2=96, shift=3, window=window, thresh=2 if not pix12 else 24, ratio=5,
               pix12=pix12, rectify=rectify, stripe_pass=stripe_pass, stripe_margin=margin)
    p.grid_stride = 8 * p.nx + 8
    for key, value in extra.items():
        setattr(p, key, value)
    return p


def textured_pair(rng, w, h, pix12, shift=5):
    top = 4096 if pix12 else 256
    base = rng.integers(0, top, (h, w + shift))
    smooth = (base + np.roll(base, 1, 1) + np.roll(base, 1, 0)) // 3
    left = smooth[:, shift:]
    right = np.clip(smooth[:, :w] + rng.integers(-2, 3, (h, w)), 0, top - 1)
    return left, right


def radial_nodes(p, k1=-0.08):
    cx, cy = (p.width - 1) / 2, (p.height - 1) / 2
    norm = max(p.width, p.height) / 2
    nodes = np.zeros((p.ny, p.nx, 4), np.int64)
    for j in range(p.ny):
        for i in range(p.nx):
            x, y = 16 * i, 16 * j
            scale = 1 + k1 * ((x - cx) ** 2 + (y - cy) ** 2) / norm ** 2
            sx, sy = cx + (x - cx) * scale, cy + (y - cy) * scale
            nodes[j, i] = (round(16 * sx), round(16 * sy), round(16 * sx - 40),
                           round(16 * sy))
    return nodes


def identity_nodes(p, dx=0):
    nodes = np.zeros((p.ny, p.nx, 4), np.int64)
    nodes[..., 0] = np.arange(p.nx)[None, :] * 256
    nodes[..., 2] = np.arange(p.nx)[None, :] * 256 + dx
    nodes[..., 1] = nodes[..., 3] = np.arange(p.ny)[:, None] * 256
    return nodes


def loaded(p, seed, nodes=None):
    rng = np.random.default_rng(seed)
    left, right = textured_pair(rng, p.width, p.height, p.pix12)
    mem = Memory()
    mem.put_image(p.left_addr, p.left_stride, left, p.pix12)
    mem.put_image(p.right_addr, p.right_stride, right, p.pix12)
    if p.rectify:
        mem.put_grid(p.grid_addr, p.grid_stride, radial_nodes(p) if nodes is None else nodes)
    return mem


def valid_stripes(build):
    """Every (PASS, MARGIN) that some D of the build accepts."""
    low = -(-(build.min_disp + 16) // 16)
    out = []
    for width in range(1, build.max_width // 16 + 1):
        for margin in range(low, 256):
            if 16 * width - 32 * margin >= 64:
                out.append((width, margin))
    return out


# PASS PROCEDURE

def test_passes_of_the_specification_table():
    table = {
        (1025, 128): [(0, 1024, 0, 864), (704, 1025, 864, 1025)],
        (1025, 32): [(0, 1024, 0, 960), (896, 1025, 960, 1025)],
        (1500, 128): [(0, 1024, 0, 864), (704, 1500, 864, 1500)],
        (1500, 32): [(0, 1024, 0, 960), (896, 1500, 960, 1500)],
        (2048, 128): [(0, 1024, 0, 864), (704, 1728, 864, 1568), (1408, 2048, 1568, 2048)],
        (2048, 32): [(0, 1024, 0, 960), (896, 1920, 960, 1856), (1792, 2048, 1856, 2048)],
    }
    for (w, nd), passes in table.items():
        p = stripe_params(w, 8, nd)
        assert validate(p, Build()) == set()
        assert job_passes(p, Build()) == passes


@pytest.mark.parametrize('build', [Build(), SMALL], ids=['w1024', 'w256'])
def test_pass_procedure_over_every_width_and_stripe(build):
    """Cores tile [0, W), boundaries on 16, at most 32 passes, and the step that
    widens a last pass below MIN_WIDTH never applies to an accepted descriptor."""
    stripes = valid_stripes(build)
    assert stripes
    most = 0
    for stripe_pass, margin in stripes:
        width, edge = 16 * stripe_pass, 16 * margin
        for w in range(build.max_width + 1, WIDTH_MAX_BYPASS + 1):
            moved = []
            passes = stripe_passes(w, width, edge, build.min_width, moved)
            assert not moved, (w, stripe_pass, margin)
            most = max(most, len(passes))
            assert len(passes) <= STRIPE_PASSES_MAX, (w, stripe_pass, margin)
            assert passes[0][0] == 0 and passes[0][2] == 0
            assert passes[-1][1] == w and passes[-1][3] == w
            assert w - passes[-1][0] > 2 * edge or len(passes) == 1
            for k, (start, end, core, core_end) in enumerate(passes):
                assert start <= core < core_end <= end
                assert end - start <= width
                assert end - start >= build.min_width
                assert start % 16 == 0 and core % 16 == 0
                assert end == w or end % 16 == 0
                assert core_end == w or core_end % 16 == 0
                if k:
                    assert core == passes[k - 1][3]
                    assert core - start == edge
                if k < len(passes) - 1:
                    assert end - core_end == edge
    assert most <= STRIPE_PASSES_MAX


def test_last_pass_step_applies_to_refused_stripes():
    """The last step of the procedure does fire, but only for STRIPE values the
    rules refuse (it needs 2M < MIN_WIDTH): here passes of 128 with a margin of 16."""
    for nd in (32, 128):
        assert 23 in validate(stripe_params(1100, 8, nd, stripe_pass=8, margin=1), Build())
    hits = []
    for w in range(1025, 1200):
        moved = []
        passes = stripe_passes(w, 128, 16, 64, moved)
        if moved:
            hits.append(w)
            assert w - passes[-1][0] >= 64
            assert passes[-1][0] % 16 == 0
    assert hits


# DESCRIPTOR RULES

def test_stripe_refusals():
    b = Build()
    assert validate(stripe_params(1025, 8, 128), b) == set()
    assert validate(stripe_params(2048, 8, 128), b) == set()
    assert validate(stripe_params(2049, 8, 128), b) == {0, 16}
    assert validate(stripe_params(2033, 8, 128, rectify=1), b) == set()
    assert validate(stripe_params(2034, 8, 128, rectify=1), b) == {0, 16}
    # PASS above MAX_WIDTH, margin below D + 16, inner core below 64
    assert validate(stripe_params(1500, 8, 32, stripe_pass=65), b) == {0, 23}
    assert validate(stripe_params(1500, 8, 32, margin=3), b) == set()
    assert validate(stripe_params(1500, 8, 48, margin=3), b) == {0, 23}
    assert validate(stripe_params(1500, 8, 32, stripe_pass=10, margin=3), b) == set()
    assert validate(stripe_params(1500, 8, 32, stripe_pass=9, margin=3), b) == {0, 23}
    # D checked with the STRIPE rules even when D fails
    assert validate(stripe_params(1500, 8, 40, margin=4), b) == {0, 18}
    assert validate(stripe_params(1500, 8, 48, margin=3), b) == {0, 23}
    assert validate(stripe_params(1500, 8, 144, margin=9), b) == {0, 18, 23}
    # ignored at W <= MAX_WIDTH
    assert validate(stripe_params(1024, 8, 32, stripe_pass=0, margin=0), b) == set()
    # the accepted D per build
    for build, largest in ((Build(), 128), (Build(512, 128, 16), 128),
                           (Build(640, 128, 16), 128), (SMALL, 64), (Build(256, 128, 16), 80),
                           (Build(16, 8, 4), 0)):
        accepted = [nd for nd in range(build.min_disp, build.max_disp + 1, build.lanes)
                    if any(validate(stripe_params(2048, 8, nd, stripe_pass=sp, margin=m),
                                    build) == set()
                           for sp in range(1, 65) for m in range(0, 33))]
        assert (max(accepted) if accepted else 0) == largest, build


# WHAT A PASS COMPUTES

MARGIN_CASES = [
    # w, D, window, pix12, rectify, PASS, MARGIN
    (1025, 128, 5, 0, 0, 64, 9),
    (1500, 32, 1, 1, 1, 64, 3),
    (2048, 128, 3, 0, 0, 40, 9),
    (2033, 64, 5, 1, 1, 40, 5),
    (1200, 32, 3, 0, 1, 24, 4),
    (1800, 96, 1, 1, 0, 64, 14),
]


@pytest.mark.parametrize('case', MARGIN_CASES, ids=lambda c: 'w%d_d%d_win%d_%s_%s' % (
    c[0], c[1], c[2], '12' if c[3] else '8', 'rect' if c[4] else 'byp'))
def test_margin_bound_core_costs_equal_full_width(case):
    w, nd, window, pix12, rectify, stripe_pass, margin = case
    p = stripe_params(w, 12, nd, window, pix12, rectify, stripe_pass, margin)
    assert validate(p, Build()) == set()
    mem = loaded(p, seed=w + nd)
    stripe = run_job(p, mem, Build(), write=False, keep_passes=True)
    full = run_job(p, mem, FULL, write=False)
    assert len(stripe.passes) >= 2
    for start, end, core, core_end, part in stripe.passes:
        assert part.cost.shape == (p.height, end - start, nd)
        inner = slice(core - start, core_end - start)
        np.testing.assert_array_equal(part.cost[:, inner], full.cost[:, core:core_end])
        np.testing.assert_array_equal(part.rect_left[:, inner], full.rect_left[:, core:core_end])
        np.testing.assert_array_equal(part.rect_right[:, inner],
                                      full.rect_right[:, core:core_end])


def test_margin_below_the_bound_changes_core_costs():
    """With a margin of D pixels, some core cost of the second pass differs: the
    bound D + 16 is needed, so the test above can fail."""
    p = stripe_params(1500, 12, 64, window=5, margin=5)
    mem = loaded(p, seed=3)
    full = run_job(p, mem, FULL, write=False)
    src = [mem.get_image(p.left_addr, p.left_stride, p.width, p.height, 0),
           mem.get_image(p.right_addr, p.right_stride, p.width, p.height, 0)]
    passes = stripe_passes(p.width, 1024, 64, 64)
    short = job_mod._run_stripes(p, Build(), src, None, {}, False, passes=passes)
    start, end, core, core_end, part = short.passes[1]
    inner = slice(core - start, core_end - start)
    assert not np.array_equal(part.cost[:, inner], full.cost[:, core:core_end])


def test_stitched_planes_and_counts():
    p = stripe_params(1500, 16, 32, window=3, rectify=1, spk_size=40, spk_diff=16)
    mem = loaded(p, seed=9)
    res = run_job(p, mem, Build())
    disp = mem.get_plane16(p.disp_addr, p.disp_stride, p.width, p.height)
    conf = mem.get_plane8(p.conf_addr, p.conf_stride, p.width, p.height)
    np.testing.assert_array_equal(disp, res.disp)
    np.testing.assert_array_equal(conf, res.conf)
    for start, end, core, core_end, part in res.passes:
        np.testing.assert_array_equal(res.disp[:, core:core_end],
                                      part.disp[:, core - start:core_end - start])
    # CNT_SPECKLE: pixels written with disparity 0xFFFF and VALID set
    written = (disp == 0xFFFF) & ((conf >> post_mod.CONF_VALID) & 1 == 1)
    assert res.stats['speckle'] == int(written.sum()) > 0
    assert res.stats['speckle'] < sum(int(part.removed.sum()) for *_, part in res.passes)
    assert res.stats['misses'] == sum(part.stats['misses'] for *_, part in res.passes)


def test_bypass_pass_replicates_its_edge_columns():
    """A bypass pass reads only its input columns: changing pixels left of a
    pass changes nothing of it, while the full-width run sees them."""
    p = stripe_params(1500, 10, 32, window=5)
    mem = loaded(p, seed=4)
    first = run_job(p, mem, Build(), write=False, keep_passes=True)
    left = mem.get_image(p.left_addr, p.left_stride, p.width, p.height, 0)
    start = first.passes[1][0]
    left[:, start - 1] = 255 - left[:, start - 1]
    mem.put_image(p.left_addr, p.left_stride, left, 0)
    second = run_job(p, mem, Build(), write=False, keep_passes=True)
    part_a, part_b = first.passes[1][4], second.passes[1][4]
    np.testing.assert_array_equal(part_a.cost, part_b.cost)
    np.testing.assert_array_equal(part_a.disp, part_b.disp)


def test_rectified_pass_takes_absolute_coordinates_and_clamps_to_the_image():
    p = stripe_params(1500, 16, 32, window=1, rectify=1, margin=3)
    nodes = identity_nodes(p, dx=-16 * 40)
    mem = loaded(p, seed=5, nodes=nodes)
    res = run_job(p, mem, Build(), write=False)
    coords = warp_mod.interpolate(nodes, p.width, p.height)
    src = mem.get_image(p.right_addr, p.right_stride, p.width, p.height, 0)
    for start, end, core, core_end, part in res.passes:
        np.testing.assert_array_equal(part.coords, coords[:, start:end])
        x = np.clip(np.arange(start, end) - 40, 0, p.width - 1)
        np.testing.assert_array_equal(part.rect_right, src[:, x])


# CACHE PER PASS

def test_cache_per_pass_right_prefetch_stops_at_the_pass_input():
    """Identity grid: each pass fills exactly the strips of its input columns,
    and with the right prefetch of the whole image (NC - 1) a pass that is not
    the last would also fetch the strip column after its input."""
    for pix12 in (0, 1):
        p = stripe_params(2032, 24, 32, pix12=pix12, rectify=1, stripe_pass=40)
        mem = loaded(p, seed=6, nodes=identity_nodes(p))
        res = run_job(p, mem, Build(), write=False)
        bpp = 2 if pix12 else 1
        total = 0
        for (start, end, core, core_end, part), (_, runs) in zip(
                res.passes, rcache.job_runs(p, res.coords, Build())):
            first, last = (start * bpp) >> 7, ((end - 1) * bpp) >> 7
            assert last == rcache.last_column(end, pix12)
            for run in runs:
                assert {c for c, b, line in run.fills} == set(range(first, last + 1))
                assert all(b < rcache.bands(c, p.height) for c, b, line in run.fills)
                total += run.misses
            assert part.stats['misses'] == sum(run.misses for run in runs)
            part_coords = res.coords[:, start:end]
            wide = rcache.simulate(part_coords[..., 0], part_coords[..., 1], p.width,
                                   p.height, pix12, 0, 0)
            beyond = {c for c, b, line in wide.fills} - set(range(first, last + 1))
            assert bool(beyond) == (end < p.width), (start, end, beyond)
        assert res.stats['misses'] == total


def test_cache_requests_of_a_pass_use_the_whole_image_rows():
    p = stripe_params(1500, 16, 32, pix12=1, rectify=1, stripe_pass=40)
    mem = loaded(p, seed=7)
    res = run_job(p, mem, Build(), write=False)
    row_bytes = 2 * p.width
    for _, runs in rcache.job_runs(p, res.coords, Build()):
        for cam, run in enumerate(runs):
            addr, stride = ((p.left_addr, p.left_stride), (p.right_addr, p.right_stride))[cam]
            for start, nbytes in run.requests:
                offset = (start - addr) % stride
                assert offset % 128 == 0 and offset + nbytes <= row_bytes
                assert (start - addr) // stride < p.height


def test_cache_pixels_through_the_banks_in_a_pass():
    p = stripe_params(1500, 16, 32, pix12=1, rectify=1, stripe_pass=40)
    mem = loaded(p, seed=8)
    res = run_job(p, mem, Build(), write=False)
    for (start, end, core, core_end, part), (_, runs) in zip(
            res.passes, rcache.job_runs(p, res.coords, Build(), mem=mem)):
        np.testing.assert_array_equal(runs[0].pixels, part.rect_left)
        np.testing.assert_array_equal(runs[1].pixels, part.rect_right)


# SMALL BUILD

@pytest.mark.parametrize('w', [300, 600, 2048])
def test_small_build_stripe_costs(w):
    p = stripe_params(w, 10, 64, window=3, stripe_pass=16, margin=6)
    assert validate(p, SMALL) == set()
    mem = loaded(p, seed=w)
    res = run_job(p, mem, SMALL, write=False, keep_passes=True)
    full = run_job(p, mem, FULL, write=False)
    assert len(res.passes) == len(job_passes(p, SMALL)) >= 2
    for start, end, core, core_end, part in res.passes:
        inner = slice(core - start, core_end - start)
        np.testing.assert_array_equal(part.cost[:, inner], full.cost[:, core:core_end])


def test_damaged_grid_node_moves_only_its_pass_lookups():
    """A node taken as zero in pass 1 (pass node indices) changes that pass's
    coordinates and fills, and the cache replay of the pass's own coordinates
    gives its misses; pass 0 is unchanged."""
    from asgmodel import Inject
    p = stripe_params(1100, 12, 32, window=3, rectify=1, margin=4)
    mem = loaded(p, seed=10)
    clean = run_job(p, mem, Build(), write=False)
    hit = run_job(p, mem, Build(), write=False, inject={1: Inject(grid=[[(3, 0)]])})
    (_, _, _, _, clean0), (_, end, _, _, clean1) = clean.passes
    (_, _, _, _, hit0), (_, _, _, _, hit1) = hit.passes
    np.testing.assert_array_equal(clean0.coords, hit0.coords)
    assert not np.array_equal(clean1.coords, hit1.coords)
    runs = rcache.pass_runs(p, hit1.coords, end)
    assert sum(run.misses for run in runs) == hit1.stats['misses']
    clean_runs = rcache.pass_runs(p, clean1.coords, end)
    assert [r.requests for r in runs] != [r.requests for r in clean_runs]
    assert hit.stats['ecc_uncorr'][4] == 1 and hit.stats['memerr']
