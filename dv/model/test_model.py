import os
import sys

import numpy as np
import pytest
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from asgmodel import (ABORTED, BUS_ERROR, DONE, PROT_ERROR, Build, Engine,  # noqa: E402
                      Inject, Memory, Params, run_job, validate)
from asgmodel import census as census_mod  # noqa: E402
from asgmodel import cost as cost_mod  # noqa: E402
from asgmodel import post as post_mod  # noqa: E402
from asgmodel import ram_map as ram_map_mod  # noqa: E402
from asgmodel import rcache as rcache_mod  # noqa: E402
from asgmodel import rectify as rectify_mod  # noqa: E402
from asgmodel import select as select_mod  # noqa: E402
from asgmodel import sgm as sgm_mod  # noqa: E402
from asgmodel import warp as warp_mod  # noqa: E402


def make_params(w, h, nd, window=5, pix12=0, rectify=0, **extra):
    bpp = 2 if pix12 else 1
    p = Params(left_addr=0x10000, right_addr=0x200000, grid_addr=0x400000,
               disp_addr=0x500000, conf_addr=0x700000,
               left_stride=w * bpp + 6, right_stride=w * bpp + 2,
               disp_stride=2 * w + 4, conf_stride=w + 3, width=w, height=h,
               ndisp=nd, p1=8, p2=96, shift=3, window=window, thresh=2,
               ratio=5, pix12=pix12, rectify=rectify)
    p.grid_stride = 8 * p.nx + 8
    for key, value in extra.items():
        setattr(p, key, value)
    return p


def shifted_pair(rng, w, h, shift, top):
    left = rng.integers(0, top, (h, w))
    right = np.empty_like(left)
    right[:, :w - shift] = left[:, shift:]
    right[:, w - shift:] = rng.integers(0, top, (h, shift))
    return left, right


def load(mem, p, left, right, nodes=None):
    mem.put_image(p.left_addr, p.left_stride, left, p.pix12)
    mem.put_image(p.right_addr, p.right_stride, right, p.pix12)
    if nodes is not None:
        mem.put_grid(p.grid_addr, p.grid_stride, nodes)


def identity_grid(p, dx=0):
    g = np.zeros((p.ny, p.nx, 4), np.int64)
    g[..., 0] = np.arange(p.nx)[None, :] * 256
    g[..., 2] = np.arange(p.nx)[None, :] * 256 + dx
    g[..., 1] = g[..., 3] = np.arange(p.ny)[:, None] * 256
    return g


# SCALAR REFERENCES

def sgm_scalar(cost, grads, p1, p2, shift, restarts=()):
    h, w, nd = cost.shape
    lr = np.zeros((4, h, w, nd), np.int64)
    previous = {0: (-1, 0), 1: (-1, -1), 2: (0, -1), 3: (1, -1)}
    restarts = set(restarts)
    for y in range(h):
        for x in range(w):
            for path, (dx, dy) in previous.items():
                px, py = x + dx, y + dy
                c = [int(v) for v in cost[y, x]]
                if not (0 <= px < w and 0 <= py < h) or (path, x, y) in restarts:
                    lr[path, y, x] = c
                    continue
                g = int(grads[y, x, path])
                p2p = max(p1, p2 // (1 + (g >> shift)))
                prev = [int(v) for v in lr[path, py, px]]
                m = min(prev)
                for d in range(nd):
                    terms = [prev[d], m + p2p]
                    if d >= 1:
                        terms.append(prev[d - 1] + p1)
                    if d <= nd - 2:
                        terms.append(prev[d + 1] + p1)
                    lr[path, y, x, d] = c[d] + min(terms) - m
    return lr


def census_scalar(img, x, y, thresh):
    h, w = img.shape
    c = int(img[y, x])
    value = 0
    k = 0
    for dy in range(-3, 4):
        for dx in range(-4, 5):
            if dx == 0 and dy == 0:
                continue
            n = int(img[min(max(y + dy, 0), h - 1), min(max(x + dx, 0), w - 1)])
            if n > c + thresh:
                value |= 1 << k
            k += 1
    return value


def cost_scalar(cl, cr, x, y, d, window):
    h, w = cl.shape
    r = (window - 1) // 2
    if d > x:
        return 127
    total = 0
    for u in range(-r, r + 1):
        xc = min(max(x + u, 0), w - 1)
        for v in range(-r, r + 1):
            yc = min(max(y + v, 0), h - 1)
            if xc >= d:
                total += bin(int(cl[yc, xc]) ^ int(cr[yc, xc - d])).count('1')
            else:
                total += 62
    return min(127, total >> {1: 0, 3: 2, 5: 3}[window])


# RESAMPLING

def test_rectify_against_map_coordinates():
    # The model rounds the exact bilinear value v (in 1/256 units) half up,
    # so |I - v| <= 0.5 and I = floor(v + 0.5). SciPy's float result differs
    # from v only by float rounding, hence the bound 0.5 + 1e-9.
    rng = np.random.default_rng(11)
    h, w = 37, 53
    src = rng.integers(0, 4096, (h, w))
    sx = rng.integers(-40 * 16, (w + 40) * 16, (h, w))
    sy = rng.integers(-40 * 16, (h + 40) * 16, (h, w))
    img, poison = rectify_mod.rectify(src, sx, sy)
    ref = ndimage.map_coordinates(src.astype(np.float64), [sy / 16.0, sx / 16.0],
                                  order=1, mode='nearest')
    diff = np.abs(img - ref)
    assert diff.max() <= 0.5 + 1e-9
    clear = np.abs((ref % 1) - 0.5) > 1e-6
    assert np.array_equal(img[clear], np.floor(ref[clear] + 0.5).astype(np.int32))
    assert not poison.any()


def test_grid_interpolation_against_map_coordinates():
    rng = np.random.default_rng(12)
    w, h = 333, 70
    p = make_params(w, h, 32, rectify=1)
    nodes = rng.integers(-32768, 32768, (p.ny, p.nx, 4))
    coords = warp_mod.interpolate(nodes, w, h)
    y, x = np.mgrid[0:h, 0:w]
    for f in range(4):
        ref = ndimage.map_coordinates(nodes[..., f].astype(np.float64), [y / 16.0, x / 16.0],
                                      order=1, mode='nearest')
        assert np.abs(coords[..., f] - ref).max() <= 0.5 + 1e-9
    # nodes of zero weight are never used: garbage past the grid changes nothing
    wide = np.concatenate([nodes, np.full((p.ny, 1, 4), 12345)], axis=1)
    wide = np.concatenate([wide, np.full((1, p.nx + 1, 4), -999)], axis=0)
    assert np.array_equal(warp_mod.interpolate(wide, w, h), coords)
    assert coords[0, 0, 0] == nodes[0, 0, 0]
    assert coords[16, 32, 3] == nodes[1, 2, 3]


def test_rectify_zero_weight_taps_and_identity():
    rng = np.random.default_rng(13)
    h, w = 20, 30
    src = rng.integers(0, 256, (h, w))
    y, x = np.mgrid[0:h, 0:w]
    img, _ = rectify_mod.rectify(src, x * 16, y * 16)
    assert np.array_equal(img, src)
    poison = np.zeros((h, w), bool)
    poison[5, 6] = True
    # half a pixel to the right: pixel (6, 5) feeds outputs (5, 5) and (6, 5)
    _, out = rectify_mod.rectify(src, x * 16 + 8, y * 16, poison)
    assert set(zip(*np.nonzero(out))) == {(5, 5), (5, 6)}


def test_median_against_median_filter():
    rng = np.random.default_rng(14)
    for h, w in ((9, 9), (31, 64), (8, 333)):
        plane = rng.integers(0, 2041, (h, w)).astype(np.uint16)
        plane[rng.random((h, w)) < 0.35] = 0xFFFF
        median, hit = post_mod.median3(plane)
        ref = ndimage.median_filter(plane, size=3, mode='nearest')
        assert np.array_equal(median, ref)
        assert not hit.any()


# CENSUS AND COSTS

def test_census_and_costs_against_scalar():
    rng = np.random.default_rng(15)
    h, w, nd = 11, 23, 8
    left = rng.integers(0, 4096, (h, w))
    right = rng.integers(0, 4096, (h, w))
    cl = census_mod.census(left, 300)
    cr = census_mod.census(right, 300)
    for y in range(h):
        for x in range(w):
            assert int(cl[y, x]) == census_scalar(left, x, y, 300)
    for window in (1, 3, 5):
        c = cost_mod.costs(cl, cr, nd, window)
        for y in range(h):
            for x in range(w):
                for d in range(nd):
                    assert c[y, x, d] == cost_scalar(cl, cr, x, y, d, window)


def test_census_bit_order():
    img = np.zeros((9, 11), np.int32)
    img[4 - 3, 5 - 4] = 10     # (dy, dx) = (-3, -4) is bit 0
    img[4 - 3, 5 - 3] = 10     # (-3, -3) is bit 1
    img[4, 5 + 1] = 10         # (0, 1) is bit 31
    img[4 + 3, 5 + 4] = 10     # (3, 4) is bit 61
    desc = census_mod.census(img, 9)
    assert int(desc[4, 5]) == (1 << 0) | (1 << 1) | (1 << 31) | (1 << 61)
    assert int(census_mod.census(img, 10)[4, 5]) == 0


def test_gradients_clamped():
    img = np.array([[1, 5, 2], [7, 3, 9], [4, 4, 4]])
    g = census_mod.gradients(img)
    assert list(g[1, 1]) == [4, 2, 2, 1]
    assert list(g[0, 0]) == [0, 0, 0, 4]
    assert list(g[1, 2]) == [6, 4, 7, 7]


def test_cost_saturation_and_edges():
    h, w, nd = 8, 40, 16
    ones = np.full((h, w), (1 << 62) - 1, np.uint64)
    ten = np.full((h, w), (1 << 10) - 1, np.uint64)
    zeros = np.zeros((h, w), np.uint64)
    x = np.arange(w)
    c5 = cost_mod.costs(ones, zeros, nd, 5)
    assert (c5 == 127).all()                    # 25 * 62 >> 3 saturates
    c1 = cost_mod.costs(ten, zeros, nd, 1)
    c3 = cost_mod.costs(ten, zeros, nd, 3)
    c5 = cost_mod.costs(ten, zeros, nd, 5)
    for d in range(nd):
        assert (c1[:, x < d, d] == 127).all() and (c5[:, x < d, d] == 127).all()
        assert (c1[:, x >= d, d] == 10).all()
        assert (c3[:, x >= d + 1, d] == 90 >> 2).all()
        assert (c5[:, x >= d + 2, d] == 250 >> 3).all()
    # box columns left of d read h = 62
    for d in range(2, nd):
        assert (c3[:, d, d] == (3 * 62 + 6 * 10) >> 2).all()
        assert (c5[:, d, d] == (10 * 62 + 15 * 10) >> 3).all()
        assert (c5[:, d + 1, d] == (5 * 62 + 20 * 10) >> 3).all()
    assert (c5[:, 0, 0] == 250 >> 3).all()


# SGM

@pytest.mark.parametrize('seed', range(6))
def test_sgm_against_scalar(seed):
    rng = np.random.default_rng(100 + seed)
    h, w, nd = int(rng.integers(3, 8)), int(rng.integers(3, 12)), 8
    cost = rng.integers(0, 128, (h, w, nd)).astype(np.uint8)
    if seed % 2:
        cost[..., :] = np.where(rng.random((h, w, nd)) < 0.5, 127, 0)
    grads = rng.integers(0, 4096, (h, w, 4))
    grads[rng.random((h, w, 4)) < 0.3] = 0
    p1 = int(rng.integers(0, 128))
    p2 = int(rng.integers(0, 128)) if seed else 127
    shift = int(rng.integers(0, 16))
    restarts = {(int(rng.integers(0, 4)), int(rng.integers(0, w)), int(rng.integers(0, h)))
                for _ in range(3)}
    sums, paths = sgm_mod.sgm(cost, grads, p1, p2, shift, restarts, keep_paths=True)
    ref = sgm_scalar(cost, grads, p1, p2, shift, restarts)
    assert np.array_equal(paths, ref)
    assert np.array_equal(sums, ref.sum(axis=0))
    assert ref.max() <= sgm_mod.LR_MAX and ref.sum(axis=0).max() <= sgm_mod.SUM_MAX


def test_sgm_bounds_worst_case():
    rng = np.random.default_rng(7)
    h, w, nd = 16, 40, 32
    cost = np.where(rng.random((h, w, nd)) < 0.5, 127, 0).astype(np.uint8)
    grads = np.zeros((h, w, 4), np.int32)
    sums, paths = sgm_mod.sgm(cost, grads, 127, 127, 0, keep_paths=True)
    assert paths.max() <= 254 and sums.max() <= 1016
    assert paths.max() > 200


def test_adaptive_p2():
    assert sgm_mod.adaptive_p2(0, 10, 100, 0) == 100
    assert sgm_mod.adaptive_p2(3, 10, 100, 0) == 25
    assert sgm_mod.adaptive_p2(7, 10, 100, 1) == 25
    assert sgm_mod.adaptive_p2(4095, 10, 100, 0) == 10
    assert sgm_mod.adaptive_p2(0, 50, 20, 5) == 50


# SELECTION

def test_subpixel_against_parabola():
    rng = np.random.default_rng(16)
    n, nd = 4000, 16
    sums = rng.integers(0, 1017, (1, n, nd))
    dstar, _, _ = select_mod.winner(sums)
    off = select_mod.subpixel(sums, dstar)
    checked = 0
    for k in range(n):
        d = dstar[0, k]
        s = sums[0, k].astype(float)
        if d == 0 or d == nd - 1:
            assert off[0, k] == 0
            continue
        den = 2 * (s[d - 1] + s[d + 1] - 2 * s[d])
        if den == 0:
            assert off[0, k] == 0
            continue
        vertex = (s[d - 1] - s[d + 1]) / den
        assert abs(off[0, k] / 16.0 - vertex) <= 1 / 32 + 1e-12
        checked += 1
    assert checked > 3000


def test_winner_ties_second_and_uniqueness():
    s = np.array([[[50, 40, 40, 41, 90, 40, 60, 70]]])
    dstar, best, second = select_mod.winner(s)
    assert dstar[0, 0] == 1 and best[0, 0] == 40 and second[0, 0] == 40
    assert bool(select_mod.uniqueness(best, second, 0)[0, 0])
    assert not bool(select_mod.uniqueness(best, second, 1)[0, 0])
    # 100 * 44 < 110 * 40 is false, so ratio 10 still passes at second = 44
    assert bool(select_mod.uniqueness(np.array([40]), np.array([44]), 10)[0])
    assert not bool(select_mod.uniqueness(np.array([40]), np.array([43]), 10)[0])


def test_right_disparity_range_and_ties():
    h, w, nd = 1, 6, 4
    sums = np.full((h, w, nd), 500)
    sums[0, 5, 0] = 10     # S(xr + d, d) at xr = 5, d = 0
    sums[0, 3, 1] = 10     # xr = 2, d = 1
    sums[0, 4, 2] = 10     # xr = 2, d = 2, tie with d = 1 goes to 1
    dr = select_mod.right_disparity(sums)
    assert dr[0, 5] == 0 and dr[0, 2] == 1
    # xr = 5 may only use d = 0
    sums[0, 5, :] = 900
    sums[0, 5, 0] = 800
    dr = select_mod.right_disparity(sums)
    assert dr[0, 5] == 0


# WHOLE JOB

def test_run_job_bypass_bit_exact_pieces():
    rng = np.random.default_rng(17)
    w, h, nd = 65, 12, 32
    p = make_params(w, h, nd, pix12=1)
    left, right = shifted_pair(rng, w, h, 6, 4096)
    mem = Memory()
    load(mem, p, left | (rng.integers(0, 16, left.shape) << 12), right)
    res = run_job(p, mem, Build())
    assert np.array_equal(res.rect_left, left)
    v = (res.dstar[:, 20:-10] == 6)
    assert v.mean() > 0.9
    # written planes only, stride padding untouched
    assert np.array_equal(mem.get_plane16(p.disp_addr, p.disp_stride, w, h), res.disp)
    assert np.array_equal(mem.get_plane8(p.conf_addr, p.conf_stride, w, h), res.conf)
    for y in range(h):
        pad = mem.read(p.disp_addr + y * p.disp_stride + 2 * w, p.disp_stride - 2 * w)
        assert pad == bytes(len(pad))
    assert res.stats == dict(ecc_corr=[0] * 7, ecc_uncorr=[0] * 7, memerr=False, misses=0,
                             speckle=0)
    # the selection and confidence follow from the sums
    assert np.array_equal(res.E, np.where(res.valid, 16 * res.dstar + res.offset, 0xFFFF))
    assert np.array_equal(res.conf >> 7, (res.disp != 0xFFFF).astype(np.uint8))
    assert np.array_equal(res.conf & 63, np.minimum(63, (res.second - res.best) >> 2))


def test_run_job_rectify_identity_equals_bypass():
    rng = np.random.default_rng(18)
    w, h, nd = 64, 20, 32
    p = make_params(w, h, nd, rectify=1, window=3)
    left, right = shifted_pair(rng, w, h, 3, 256)
    mem = Memory()
    load(mem, p, left, right, identity_grid(p))
    a = run_job(p, mem, Build(), write=False)
    p0 = make_params(w, h, nd, rectify=0, window=3)
    b = run_job(p0, mem, Build(), write=False)
    assert np.array_equal(a.disp, b.disp) and np.array_equal(a.conf, b.conf)
    # a shifted right grid moves the right camera's coordinates by 5 pixels
    load(mem, p, left, right, identity_grid(p, dx=-80))
    c = run_job(p, mem, Build(), write=False)
    assert np.array_equal(c.rect_right[:, 5:], right[:, :-5])
    assert np.array_equal(c.rect_right[:, :5], np.repeat(right[:, :1], 5, axis=1))


def test_refused_descriptor_raises():
    with pytest.raises(ValueError):
        run_job(make_params(63, 10, 32), Memory(), Build())


# VALIDATION

def good(build=Build(), **extra):
    w = extra.pop('width', build.min_width)
    p = make_params(w, 8, build.min_disp, rectify=1)
    for key, value in extra.items():
        setattr(p, key, value)
    return p


def refuse(p, build=Build()):
    return validate(p, build)


def test_validation_edges():
    b = Build()
    assert refuse(good()) == set()
    assert refuse(good(width=63, conf_stride=100, disp_stride=200, left_stride=100,
                       right_stride=100)) == {0, 16}
    assert refuse(good(width=1024, conf_stride=1024, disp_stride=2048, left_stride=1024,
                       right_stride=1024, grid_stride=8 * 65)) == set()
    assert refuse(good(width=1025, conf_stride=2000, disp_stride=4000, left_stride=2000,
                       right_stride=2000, grid_stride=8 * 66)) == {0, 23}
    assert refuse(good(width=2034, conf_stride=2034, disp_stride=4068, left_stride=2034,
                       right_stride=2034, grid_stride=8 * 129, stripe_pass=64,
                       stripe_margin=10)) == {0, 16}
    assert refuse(good(height=7)) == {0, 17}
    assert refuse(good(height=8)) == set()
    p = good(height=2033)
    assert refuse(p) == set() and p.ny == 128
    assert refuse(good(height=2034)) == {0, 17}
    for nd, ok in ((16, False), (32, True), (40, False), (48, True), (128, True), (144, False),
                   (0, False)):
        assert (refuse(good(ndisp=nd)) == set()) == ok, nd
    assert refuse(good(p1=127, p2=127)) == set()
    assert refuse(good(p1=128)) == {0, 19}
    assert refuse(good(p2=255)) == {0, 19}
    for window in range(8):
        assert (refuse(good(window=window)) == set()) == (window in (1, 3, 5))
    assert refuse(good(shift=15, thresh=4095, ratio=255)) == set()
    assert b.min_width == 64 and b.min_disp == 32


def test_validation_alignment_and_strides():
    assert refuse(good(left_addr=1)) == set()
    assert refuse(good(left_addr=1, pix12=1, left_stride=128, right_stride=128)) == {0, 21}
    assert refuse(good(right_addr=3, pix12=1, left_stride=128, right_stride=128)) == {0, 21}
    assert refuse(good(disp_addr=1)) == {0, 21}
    assert refuse(good(conf_addr=1)) == set()
    assert refuse(good(grid_addr=4)) == {0, 21}
    assert refuse(good(grid_addr=4, rectify=0)) == set()
    assert refuse(good(left_stride=63)) == {0, 22}
    assert refuse(good(left_stride=64, right_stride=64)) == set()
    assert refuse(good(pix12=1, left_stride=128, right_stride=128)) == set()
    assert refuse(good(pix12=1, left_stride=127, right_stride=128)) == {0, 22}
    assert refuse(good(pix12=1, left_stride=129, right_stride=130)) == {0, 22}
    assert refuse(good(disp_stride=127)) == {0, 22}
    assert refuse(good(disp_stride=129)) == {0, 22}
    assert refuse(good(disp_stride=130)) == set()
    assert refuse(good(conf_stride=63)) == {0, 22}
    p = good()
    assert p.nx == 5
    assert refuse(good(grid_stride=40)) == set()
    assert refuse(good(grid_stride=32)) == {0, 22}
    assert refuse(good(grid_stride=44)) == {0, 22}
    assert refuse(good(grid_stride=0, rectify=0)) == set()
    assert refuse(good(disp_addr=1, disp_stride=3, width=2)) == {0, 16, 21, 22}


def test_validation_small_builds():
    proof = Build(16, 8, 4)
    assert proof.min_width == 16 and proof.min_disp == 8
    p = make_params(16, 8, 8, rectify=1)
    assert validate(p, proof) == set()
    p.ndisp = 12
    assert validate(p, proof) == {0, 18}
    p.ndisp = 10
    assert validate(p, proof) == {0, 18}
    p.ndisp = 4
    assert validate(p, proof) == {0, 18}
    lanes32 = Build(256, 64, 32)
    assert validate(make_params(64, 8, 32), lanes32) == set()
    assert validate(make_params(64, 8, 48), lanes32) == {0, 18}
    assert validate(make_params(257, 8, 32), lanes32) == {0, 23}


def test_registers_pack_fields():
    p = make_params(640, 480, 128, window=3, pix12=1, rectify=1)
    regs = dict(p.registers())
    assert regs[0x068] == 640 | (480 << 16)
    assert regs[0x070] == 8 | (96 << 8) | (3 << 16)
    assert regs[0x074] == 3 | (2 << 8) | (5 << 24)
    assert regs[0x078] == 3
    assert regs[0x07C] == 0
    assert Params.from_registers(regs) == p.masked()
    assert sorted(regs) == list(range(0x040, 0x084, 4))
    p.spk_size, p.spk_diff = 0x1A5, 0x3C
    regs = dict(p.registers())
    assert regs[0x07C] == 0xA5 | (0x3C << 8)
    assert Params.from_registers(regs) == p.masked()
    assert (p.masked().spk_size, p.masked().spk_diff) == (0xA5, 0x3C)


# ENGINE

def job_params():
    return make_params(64, 8, 32)


def test_engine_queue_order_and_counters():
    e = Engine(Build())
    tags = [e.submit(job_params())[1] for _ in range(5)]
    assert tags == [0, 1, 2, 3, 4]
    assert e.status == 1 | (4 << 4)
    ok, tag, bits = e.submit(job_params())
    assert not ok and tag is None and bits == {1}
    assert e.refuse == 0b10 and e.submit_tag == 4
    e.job_end(DONE)
    e.responses(bus=1)
    e.job_end(DONE)
    e.responses(bus=2, prot=1)
    assert e.status == 1 | (0 << 4) | (4 << 8)
    e.job_end(DONE)
    assert [e.read_completion() for _ in range(6)] == [
        0x80000100, 0x80000301, 0x80000102, 0x80000403, 0x80000104, 0]
    assert (e.cnt_done, e.cnt_bus_err, e.cnt_prot_err) == (3, 3, 1)
    assert e.irq_status == 0b101 and e.irq == 0
    e.write(0x028, 0x4)
    assert e.irq == 1


def test_engine_abort_running_and_queued():
    e = Engine(Build())
    for _ in range(5):
        e.submit(job_params())
    e.abort()
    assert [r.status for r in e.records] == [ABORTED] * 5
    assert [r.tag for r in e.records] == [0, 1, 2, 3, 4]
    assert e.cnt_aborted == 5 and e.status == 5 << 8
    assert e.irq_status & 0b10
    # abort when the running job already reached its end keeps that status
    e = Engine(Build())
    for _ in range(3):
        e.submit(job_params())
    e.job_end(BUS_ERROR, drained=False)
    e.abort(drained=False)
    assert e.status & 0b10
    assert e.submit(job_params())[2] == {3}
    e.drain_done()
    assert [(r.tag, r.status) for r in e.records] == [(0, BUS_ERROR), (1, ABORTED), (2, ABORTED)]
    assert e.status & 0b10 == 0


def test_engine_design_review_full_fifo_abort():
    e = Engine(Build())
    for _ in range(7):
        assert e.submit(job_params())[0]
        e.job_end(DONE)
    assert e.status == 7 << 8
    ok, tag, _ = e.submit(job_params())
    assert ok and tag == 7 and e.status == 1 | (7 << 8)
    for _ in range(4):
        ok, _, bits = e.submit(job_params())
        assert not ok and bits == {2}
    e.abort()
    values = [e.read_completion() for _ in range(9)]
    assert values[:7] == [0x80000100 | k for k in range(7)]
    assert values[7] == 0x80000207 and values[8] == 0
    assert e.irq_status & 0b10

    # 3 unread, one running, four queued: the abort needs five entries
    e = Engine(Build())
    for _ in range(3):
        e.submit(job_params())
        e.job_end(DONE)
    accepted = [e.submit(job_params())[0] for _ in range(6)]
    assert accepted == [True] * 5 + [False]
    assert e.reserved() == 8
    assert e.submit(job_params())[2] == {1, 2}
    e.abort()
    assert len(e.fifo) == 8
    assert [r.tag for r in e.fifo] == list(range(8))
    assert [r.status for r in e.fifo] == [DONE] * 3 + [ABORTED] * 5


def test_engine_submit_with_abort_halt_and_tags():
    e = Engine(Build())
    for offset, value in job_params().registers():
        e.write(offset, value)
    e.command(0b11)
    assert e.refuse == 1 << 3 and e.records == [] and e.irq_status == 0b10
    e.command(0b01)
    assert e.submit_tag == 0x100
    e.submit(job_params())
    e.halt()
    assert [(r.tag, r.status) for r in e.records] == [(0, ABORTED), (1, ABORTED)]
    assert e.status & 0b100 and e.irq_status & 0b10000
    assert e.submit(job_params())[2] == {4}
    e.reset()
    for k in range(300):
        assert e.submit(job_params())[1] == k & 0xFF
        e.job_end(PROT_ERROR if k == 299 else DONE)
        e.read_completion()
    assert e.cnt_done == 299 and e.records[-1].value == 0x8000042B
    bad = job_params()
    bad.width = 10
    assert e.submit(bad)[2] == {0, 16} and e.submit_tag == 43


def test_engine_ecc_sets_memerr():
    e = Engine(Build())
    e.submit(job_params())
    e.ecc(corr=[1, 0, 0, 0, 0, 0])
    e.ecc(uncorr=[0, 0, 0, 2, 0, 0])
    e.job_end(DONE)
    assert e.read_completion() == 0x80001100
    assert e.ecc_corr[0] == 1 and e.ecc_uncorr[3] == 2 and e.irq_status & 0b1000
    assert e.read(0x14C) == (2, False)
    assert e.read(0x200) == (0, True)
    e.command(0b100)
    assert e.read(0x14C) == (0, False)


# MEMORY ERRORS

def small_job(seed=19, w=64, h=16, nd=32, window=3, rectify=0):
    rng = np.random.default_rng(seed)
    p = make_params(w, h, nd, window=window, rectify=rectify)
    left, right = shifted_pair(rng, w, h, 4, 256)
    mem = Memory()
    load(mem, p, left, right, identity_grid(p) if rectify else None)
    return p, mem


def test_path_restart_effect():
    p, mem = small_job()
    base = run_job(p, mem, Build(), write=False)
    inj = Inject(path=[[(2, 10, 5)], [(0, 30, 7)]])
    res = run_job(p, mem, Build(), inject=inj, write=False)
    expect, _ = sgm_mod.sgm(base.cost, base.grads, p.p1, p.p2, p.shift,
                            {(2, 10, 5), (0, 30, 7)})
    assert np.array_equal(res.sums, expect)
    assert set(zip(*np.nonzero(res.flag))) == {(5, 10), (7, 30)}
    assert res.memerr_bit.sum() == 18
    assert ((res.conf >> 6) & 1).sum() == 18
    assert res.stats['ecc_uncorr'] == [0, 0, 0, 2, 0, 0, 0] and res.stats['memerr']


def test_descriptor_zero_flags_match_enumeration():
    p, mem = small_job(window=5)
    w, h, nd = p.width, p.height, p.ndisp
    for cam, x, y in ((0, 20, 4), (1, 40, 0), (1, 0, 9), (1, 63, 15)):
        res = run_job(p, mem, Build(), inject=Inject(desc=[[(cam, x, y)]]), write=False)
        expect = np.zeros((h, w), bool)
        for yy in range(h):
            rows = {min(max(yy + v, 0), h - 1) for v in range(-2, 3)}
            if y not in rows:
                continue
            for xx in range(w):
                cols = {min(max(xx + u, 0), w - 1) for u in range(-2, 3)}
                if cam == 0:
                    expect[yy, xx] = x in cols
                else:
                    expect[yy, xx] = any(c - d == x for c in cols
                                         for d in range(min(xx, nd - 1) + 1) if c >= d)
        assert np.array_equal(res.flag, expect), (cam, x, y)
        desc = (res.census_left if cam == 0 else res.census_right).copy()
        desc[y, x] = 0
        other = res.census_right if cam == 0 else res.census_left
        pair = (desc, other) if cam == 0 else (other, desc)
        assert np.array_equal(res.cost, cost_mod.costs(pair[0], pair[1], nd, 5))


def test_pixel_poison_zeroes_window_descriptors():
    p, mem = small_job()
    res = run_job(p, mem, Build(), inject=Inject(cache=[[(1, 30, 8), (1, 31, 8)]]),
                  write=False)
    zero = res.desc_zero_right
    assert zero.sum() == 7 * 10
    assert (res.census_right[zero] == 0).all()
    assert res.stats['ecc_uncorr'] == [1, 0, 0, 0, 0, 0, 0]
    # per-row use of a census pixel line word
    res = run_job(p, mem, Build(), inject=Inject(pixline=[[(0, 0, 0, 2)]]), write=False)
    assert set(zip(*np.nonzero(res.desc_zero_left))) == {(2, x) for x in range(5)}


def test_grid_zero_poisons_users():
    p, mem = small_job(rectify=1, w=70, h=20)
    res = run_job(p, mem, Build(), inject=Inject(grid=[[(2, 1)]]), write=False)
    users = warp_mod.node_users(2, 1, 70, 20)
    assert users.sum() == 31 * 19
    assert np.array_equal(res.poison_left, users) and np.array_equal(res.poison_right, users)
    nodes = identity_grid(p)
    nodes[1, 2] = 0
    assert np.array_equal(res.coords, warp_mod.interpolate(nodes, 70, 20))


def test_median_forced_values():
    p, mem = small_job()
    base = run_job(p, mem, Build(), write=False)
    res = run_job(p, mem, Build(), inject=Inject(median=[[(5, 5), (6, 5)], [(0, 0, 1)]]),
                  write=False)
    forced = base.E.copy()
    forced[5, 5] = forced[5, 6] = 0xFFFF
    expect = ndimage.median_filter(forced, size=3, mode='nearest')
    row1 = forced.copy()
    row1[0, 0] = 0xFFFF
    expect[1] = ndimage.median_filter(row1, size=3, mode='nearest')[1]
    assert np.array_equal(res.disp, expect)
    hit = np.zeros_like(base.flag)
    hit[4:7, 4:8] = True
    hit[1, 0:2] = True
    assert np.array_equal(res.memerr_bit, hit)
    assert res.stats['ecc_uncorr'] == [0, 0, 0, 0, 0, 2, 0]


def test_poisoned_pixels_read_zero_and_zero_descriptors_carry_no_gradients():
    rng = np.random.default_rng(23)
    src = rng.integers(1, 256, (6, 8))
    poison = np.zeros((6, 8), bool)
    poison[2, 3] = True
    img, _ = rectify_mod.bypass(src, poison)
    assert img[2, 3] == 0 and img.sum() == src.sum() - src[2, 3]
    y, x = np.mgrid[0:6, 0:8]
    img, out = rectify_mod.rectify(src, x * 16 + 8, y * 16, poison)
    assert img[2, 2] == (8 * 16 * src[2, 2] + 128) >> 8 and out[2, 2]
    p, mem = small_job(window=1)
    res = run_job(p, mem, Build(), inject=Inject(cache=[[(0, 30, 8)]]), write=False)
    assert res.desc_zero_left.sum() == 7 * 9
    assert not res.grads[res.desc_zero_left].any()
    assert res.grads[~res.desc_zero_left].any()
    res = run_job(p, mem, Build(), inject=Inject(desc=[[(0, 12, 4)], [(0, 20, 6, 6)],
                                                       [(0, 40, 7, 8)]]), write=False)
    zero = np.zeros((p.height, p.width), bool)
    zero[4, 12] = zero[6, 20] = True
    base = run_job(p, mem, Build(), write=False)
    changed = (res.grads != base.grads).any(axis=2)
    assert not res.grads[zero].any() and not changed[~zero].any()


def test_median_error_zeroes_centre_margin():
    p, mem = small_job()
    base = run_job(p, mem, Build(), write=False)
    res = run_job(p, mem, Build(), inject=Inject(median=[[(9, 4, 4), (9, 3, 4), (9, 4, 5)]]),
                  write=False)
    margin = res.conf & 0x3F
    expect = base.conf & 0x3F
    expect[4, 9] = 0
    assert np.array_equal(margin, expect)


# END TO END, SCALAR

def select_scalar(s, ratio):
    nd = len(s)
    best = min(s)
    dstar = s.index(best)
    second = min(s[d] for d in range(nd) if abs(d - dstar) >= 2)
    unique = not (100 * second < (100 + ratio) * best)
    off = 0
    if 0 < dstar < nd - 1:
        num = s[dstar - 1] - s[dstar + 1]
        den = 2 * (s[dstar - 1] + s[dstar + 1] - 2 * s[dstar])
        if den:
            q = (32 * abs(num) + den) // (2 * den)
            off = q if num > 0 else -q if num < 0 else 0
    return dstar, best, second, unique, off


def pipeline_scalar(p, left, right, nodes):
    w, h, nd = p.width, p.height, p.ndisp

    def coord(x, y, f):
        i, fx, j, fy = x >> 4, x & 15, y >> 4, y & 15
        node = lambda a, b: int(nodes[b, a, f])  # noqa: E731
        a = node(i, j) * (16 - fy) + (node(i, j + 1) * fy if fy else 0)
        b = (node(i + 1, j) * (16 - fy) + (node(i + 1, j + 1) * fy if fy else 0)) if fx else 0
        return (a * (16 - fx) + b * fx + 128) >> 8

    def pixel(src, sx, sy):
        ix, fx, iy, fy = sx >> 4, sx & 15, sy >> 4, sy & 15
        tap = lambda u, v: int(src[min(max(iy + v, 0), h - 1), min(max(ix + u, 0), w - 1)])  # noqa
        return ((16 - fx) * (16 - fy) * tap(0, 0) + fx * (16 - fy) * tap(1, 0)
                + (16 - fx) * fy * tap(0, 1) + fx * fy * tap(1, 1) + 128) >> 8

    rect = [np.zeros((h, w), np.int64), np.zeros((h, w), np.int64)]
    for y in range(h):
        for x in range(w):
            rect[0][y, x] = pixel(left, coord(x, y, 0), coord(x, y, 1))
            rect[1][y, x] = pixel(right, coord(x, y, 2), coord(x, y, 3))
    cl = np.zeros((h, w), np.uint64)
    cr = np.zeros((h, w), np.uint64)
    for y in range(h):
        for x in range(w):
            cl[y, x] = census_scalar(rect[0], x, y, p.thresh)
            cr[y, x] = census_scalar(rect[1], x, y, p.thresh)
    cost = np.zeros((h, w, nd), np.int64)
    for y in range(h):
        for x in range(w):
            for d in range(nd):
                cost[y, x, d] = cost_scalar(cl, cr, x, y, d, p.window)
    img = rect[0]
    grads = np.zeros((h, w, 4), np.int64)
    for y in range(h):
        for x in range(w):
            at = lambda u, v: int(img[min(max(y + v, 0), h - 1), min(max(x + u, 0), w - 1)])  # noqa
            grads[y, x] = [abs(at(0, 0) - at(-1, 0)), abs(at(0, 0) - at(-1, -1)),
                           abs(at(0, 0) - at(0, -1)), abs(at(0, 0) - at(1, -1))]
    sums = sgm_scalar(cost, grads, p.p1, p.p2, p.shift).sum(axis=0)
    sel = {}
    for y in range(h):
        for x in range(w):
            sel[x, y] = select_scalar([int(v) for v in sums[y, x]], p.ratio)
    epl = np.zeros((h, w), np.int64)
    for y in range(h):
        dright = []
        for xr in range(w):
            cands = [(int(sums[y, xr + d, d]), d) for d in range(min(nd - 1, w - 1 - xr) + 1)]
            dright.append(min(cands)[1])
        for x in range(w):
            dstar, best, second, unique, off = sel[x, y]
            ok = x - dstar >= 0 and abs(dstar - dright[x - dstar]) <= 1 and unique
            epl[y, x] = 16 * dstar + off if ok else 0xFFFF
    disp = np.zeros((h, w), np.int64)
    conf = np.zeros((h, w), np.int64)
    for y in range(h):
        for x in range(w):
            vals = sorted(int(epl[min(max(y + v, 0), h - 1), min(max(x + u, 0), w - 1)])
                          for u in (-1, 0, 1) for v in (-1, 0, 1))
            disp[y, x] = vals[4]
            _, best, second, _, _ = sel[x, y]
            conf[y, x] = (128 if vals[4] != 0xFFFF else 0) | min(63, (second - best) >> 2)
    return disp, conf, epl


@pytest.mark.parametrize('window,pix12', [(1, 0), (3, 1), (5, 0)])
def test_end_to_end_against_scalar_pipeline(window, pix12):
    build = Build(16, 8, 4)
    rng = np.random.default_rng(20 + window)
    w, h, nd = 16, 9, 8
    p = make_params(w, h, nd, window=window, pix12=pix12, rectify=1)
    p.thresh = int(rng.integers(0, 30))
    p.p1, p.p2, p.shift, p.ratio = 6, 60, 2, 3
    top = 4096 if pix12 else 256
    left, right = shifted_pair(rng, w, h, 2, top)
    nodes = identity_grid(p) + rng.integers(-40, 40, (p.ny, p.nx, 4))
    mem = Memory()
    load(mem, p, left, right, nodes)
    res = run_job(p, mem, build)
    disp, conf, epl = pipeline_scalar(p, left, right, nodes)
    assert np.array_equal(res.E, epl)
    assert np.array_equal(res.disp, disp)
    assert np.array_equal(res.conf, conf)
    assert (epl != 0xFFFF).any() and (epl == 0xFFFF).any()


# MEMORY

def test_memory_formats():
    mem = Memory()
    nodes = np.array([[[-1, 2047 * 16 + 15, -32768, 5]]])
    mem.put_grid(0xFF8, 8, nodes)
    assert mem.read(0xFF8, 8) == bytes([0xFF, 0xFF, 0xFF, 0x7F, 0x00, 0x80, 0x05, 0x00])
    assert np.array_equal(mem.get_grid(0xFF8, 8, 1, 1), nodes)
    mem.put_image(0x2001, 7, np.array([[0xABC | 0xF000, 0x123]]), 1)
    assert mem.read(0x2001, 4) == bytes([0xBC, 0xFA, 0x23, 0x01])
    assert mem.get_image(0x2001, 7, 2, 1, 1).tolist() == [[0xABC, 0x123]]
    assert mem.read(0xFFFFFFFF, 2) == bytes(2)
    assert Build().build_register() == 1024 | (128 << 16) | (16 << 24)



# RECTIFICATION CACHE

def radial_coords(w, h, k1=-0.08, shift=(0, 0)):
    y, x = np.mgrid[0:h, 0:w].astype(np.float64)
    cx, cy = (w - 1) / 2, (h - 1) / 2
    r2 = ((x - cx) ** 2 + (y - cy) ** 2) / (cx * cx + cy * cy)
    sx = cx + (x - cx) * (1 + k1 * r2) + shift[0]
    sy = cy + (y - cy) * (1 + k1 * r2) + shift[1]
    return np.round(sx * 16).astype(np.int64), np.round(sy * 16).astype(np.int64)


def cache_streams():
    rng = np.random.default_rng(31)
    out = []
    for w, h, pix12 in ((64, 40, 0), (333, 45, 1), (1024, 24, 0), (200, 30, 1)):
        out.append(('radial', w, h, pix12) + radial_coords(w, h))
    w, h = 300, 40
    y, x = np.mgrid[0:h, 0:w]
    # rotation by about 10 degrees around the centre, partly outside the image
    sx = np.round(((x - 150) * 0.985 - (y - 20) * 0.174 + 150) * 16).astype(np.int64)
    sy = np.round(((x - 150) * 0.174 + (y - 20) * 0.985 + 20) * 16).astype(np.int64)
    out.append(('rotated', w, h, 0, sx, sy))
    w, h = 160, 20
    out.append(('random', w, h, 1, rng.integers(-300, (w + 20) * 16, (h, w)),
                rng.integers(-300, (h + 20) * 16, (h, w))))
    return out


def scalar_taps(sx, sy, w, h):
    ix, fx, iy, fy = sx >> 4, sx & 15, sy >> 4, sy & 15
    taps = []
    for t, (u, v) in enumerate(((0, 0), (1, 0), (0, 1), (1, 1))):
        weight = (fx if u else 16 - fx) * (fy if v else 16 - fy)
        if weight or t == 0:
            taps.append((min(max(ix + u, 0), w - 1), min(max(iy + v, 0), h - 1)))
    return taps


def scalar_strip(x, y, bpp):
    c = x * bpp // 128
    return c, (y + c % 8) // 8, (y + c % 8) % 8, (x * bpp // 8) % 16


@pytest.mark.parametrize('case', range(6))
def test_rcache_used_taps_held_set_rule_and_word_map(case):
    name, w, h, pix12, sx, sy = cache_streams()[case]
    bpp = 2 if pix12 else 1
    run = rcache_mod.simulate(sx, sy, w, h, pix12, 0x1000, w * bpp + 24)
    assert run.misses == len(run.fills)
    for c, b, line in run.fills:
        assert line // 4 == (c + 2 * b) % 4
        assert 0 <= c < -(-w * bpp // 128)
        assert 0 <= b <= (h - 1 + c % 8) // 8
    lines = [None] * 16
    filled = 0
    flat_x, flat_y = np.ravel(sx).tolist(), np.ravel(sy).tolist()
    for k in range(len(flat_x)):
        while filled < len(run.fills) and run.fill_coord[filled] <= k:
            c, b, line = run.fills[filled]
            lines[line] = (c, b)
            filled += 1
        words = []
        for x, y in scalar_taps(flat_x[k], flat_y[k], w, h):
            c, b, r, word = scalar_strip(x, y, bpp)
            assert (c, b) in lines, (name, k, x, y)
            line = lines.index((c, b))
            place = (2 * (r % 2) + word % 2, 32 * line + 8 * (r // 2) + word // 2)
            if place not in words:
                words.append(place)
        assert run.reads[k] == words
        assert len({bank for bank, _ in words}) == len(words) <= 4


@pytest.mark.parametrize('case', range(6))
def test_rcache_victim_is_oldest_of_its_set(case):
    name, w, h, pix12, sx, sy = cache_streams()[case]
    run = rcache_mod.simulate(sx, sy, w, h, pix12, 0, 4096, detail=True)
    # every demand read and every allocation stamps its line; prefetch hits do not
    stamp = {line: line % 4 - 10 for line in range(16)}
    now = 0
    filled = 0
    for k, taps in enumerate(run.taps):
        while filled < len(run.fills) and run.fill_coord[filled] == k:
            line = run.fills[filled][2]
            ways = range(4 * (line // 4), 4 * (line // 4) + 4)
            assert line == min(ways, key=lambda way: stamp[way]), (name, k)
            stamp[line] = now
            now += 1
            filled += 1
        for line in {bank_addr // 32 for _, _, _, bank_addr in taps}:
            stamp[line] = now
            now += 1
    assert filled == len(run.fills)


def test_rcache_hand_scenarios():
    # one column: sets 0 and 2, four ways each
    w, h = 64, 80
    rows = [0, 16, 32, 48, 0, 64, 16]
    run = rcache_mod.simulate([0] * len(rows), [16 * y for y in rows], w, h, 0, 0, 64)
    assert run.fills == [(0, 0, 0), (0, 2, 1), (0, 4, 2), (0, 6, 3), (0, 8, 1), (0, 2, 2)]
    # right prefetch on a new tap-0 strip only, so row 7 of strip (0, 0) does not fetch (1, 1)
    w, h = 640, 32
    points = [(0, 0), (0, 7), (200, 0), (130, 7), (131, 7)]
    run = rcache_mod.simulate([16 * x for x, _ in points], [16 * y for _, y in points],
                              w, h, 0, 0, 640)
    assert run.fills == [(0, 0, 0), (1, 0, 4), (0, 1, 8), (2, 0, 9), (1, 1, 12), (2, 1, 1)]
    assert run.fill_coord == [0, 0, 1, 2, 3, 3]
    # a quad across a column and a band edge uses three strips in tap order
    run = rcache_mod.simulate([127 * 16 + 8], [7 * 16 + 8], w, h, 0, 0, 640)
    assert [fill[:2] for fill in run.fills] == [(0, 0), (1, 1), (0, 1)]
    assert run.misses == 3
    # the last column of a 12-bit row is short: 333 x 2 bytes leaves 26 bytes in column 5,
    # whose band 0 starts five rows above the image
    run = rcache_mod.simulate([332 * 16], [0], 333, 8, 1, 0x100, 700)
    assert run.fills == [(5, 0, 4)]
    assert run.requests == [(0x100 + 700 * y + 640, 26) for y in range(3)]
    assert run.writes == [(2 * (r % 2) + word % 2, 128 + 8 * (r >> 1) + (word >> 1))
                          for r in (5, 6, 7) for word in range(4)]
    assert run.reads == [[(3, 128 + 16 + 1)]]


def test_rcache_identity_fills_exactly_the_image_strips():
    w, h, stride, base = 640, 480, 648, 0x10000
    y, x = np.mgrid[0:h, 0:w]
    run = rcache_mod.simulate(x * 16, y * 16, w, h, 0, base, stride)
    strips = {(c, b) for c in range(5) for b in range((h - 1 + c % 8) // 8 + 1)}
    assert sorted(fill[:2] for fill in run.fills) == sorted(strips)
    assert run.misses == len(strips) == 304
    covered = np.zeros((h, w), np.int64)
    for start, nbytes in run.requests:
        row, offset = divmod(start - base, stride)
        covered[row, offset:offset + nbytes] += 1
    assert (covered == 1).all()
    assert len(run.writes) == h * w // 8


@pytest.mark.parametrize('case', range(6))
def test_rcache_fills_stay_in_the_image(case):
    name, w, h, pix12, sx, sy = cache_streams()[case]
    bpp = 2 if pix12 else 1
    base, stride = 0x3000 + 2 * case + 1, w * bpp + 36
    run = rcache_mod.simulate(sx, sy, w, h, pix12, base, stride)
    index = 0
    words = 0
    for c, b, line in run.fills:
        top = 8 * b - c % 8
        for y in range(max(0, top), min(h, top + 8)):
            start, nbytes = run.requests[index]
            index += 1
            row, offset = divmod(start - base, stride)
            assert (row, offset) == (y, 128 * c)
            assert 0 < nbytes <= 128 and offset + nbytes <= w * bpp
            words += -(-nbytes // 8)
    assert index == len(run.requests)
    assert words == len(run.writes) == len(run.write_fill)


def test_rcache_requests_follow_the_burst_rule():
    w, h, pix12 = 1024, 40, 1
    sx, sy = radial_coords(w, h)
    for base, stride in ((0x10000, 2048), (0x10003 * 2, 2056), (0xFC0, 4100)):
        run = rcache_mod.simulate(sx, sy, w, h, pix12, base, stride)
        for start, nbytes in run.requests:
            parts = rcache_mod.bursts(start, nbytes)
            beats = [a + 8 * i for a, n in parts for i in range(n)]
            first, last = start - start % 8, start + nbytes - 1 - (start + nbytes - 1) % 8
            assert beats == list(range(first, last + 8, 8))
            for a, n in parts:
                assert a % 8 == 0 and 1 <= n <= 16 and a // 4096 == (a + 8 * n - 1) // 4096
            crosses = start // 4096 != (start + nbytes - 1) // 4096
            if nbytes == 128:
                assert len(parts) == (1 if start % 8 == 0 and not crosses else 2)
            else:
                assert len(parts) == (2 if crosses else 1)
    assert rcache_mod.bursts(0xFF8, 128) == [(0xFF8, 1), (0x1000, 15)]
    assert rcache_mod.bursts(0x1003, 128) == [(0x1000, 16), (0x1080, 1)]


@pytest.mark.parametrize('pix12', [0, 1])
def test_rcache_pixels_match_map_coordinates(pix12):
    rng = np.random.default_rng(33 + pix12)
    w, h = 300, 40
    bpp = 2 if pix12 else 1
    src = rng.integers(0, 4096 if pix12 else 256, (h, w))
    mem = Memory()
    base, stride = 0x20005 * (1 + pix12), w * bpp + 10
    mem.put_image(base, stride, src, pix12)
    for sx, sy in (radial_coords(w, h, -0.12, (3.3, -1.7)), cache_streams()[4][4:]):
        run = rcache_mod.simulate(sx, sy, w, h, pix12, base, stride, mem)
        ref = ndimage.map_coordinates(src.astype(np.float64), [sy / 16.0, sx / 16.0],
                                      order=1, mode='nearest')
        assert np.abs(run.pixels - ref).max() <= 0.5 + 1e-9
        img, _ = rectify_mod.rectify(src, sx, sy)
        assert np.array_equal(run.pixels, img)



# RAM WORD MAPS OF THE CACHE DATA AND THE GRID ROWS

def test_ram_map_streaming_banks():
    p = make_params(333, 40, 32, pix12=1)
    words = -(-666 // 8)
    for n in (0, 1, 5, 2047, 2048, 2049, words * 40 - 1):
        flip = ram_map_mod.stream_flip(1, n)
        assert flip.instance == (1, n % 4)
        assert (flip.address, flip.writes) == ((n >> 2) % 512, n // 2048 + 1)
        y, w = divmod(n, words)
        assert ram_map_mod.reads(flip, p, Build()) == [
            [(1, x, y) for x in range(4 * w, min(4 * w + 4, 333))]]
    # past the last word of the job: never written
    flip = ram_map_mod.stream_flip(0, words * 40)
    assert ram_map_mod.reads(flip, p, Build()) == []


def test_ram_map_grid_node_reads():
    build = Build()
    p = make_params(65, 40, 32, rectify=1)
    flip = ram_map_mod.grid_flip(4, 2, build)
    assert (flip.address, flip.writes) == (2 * 65 + 4, 1)
    uses = ram_map_mod.reads(flip, p, build)
    assert [read[0] for read in uses] == [(4, 2, y) for y in range(17, 40)]
    p = make_params(1024, 40, 32, rectify=1)
    flip = ram_map_mod.grid_flip(10, 3, build)
    assert (flip.address, flip.writes) == (10, 2)
    assert len(ram_map_mod.reads(flip, p, build)) == 40 - 33
    # a slot address past NX is never written
    p = make_params(64, 16, 32, rectify=1)
    assert ram_map_mod.reads(ram_map_mod.grid_flip(p.nx, 0, build), p, build) == []
    small = Build(256, 64, 8)
    assert ram_map_mod.grid_flip(3, 4, small).address == 1 * 17 + 3


def cache_mode_job(w=256, h=40, pix12=1, seed=41):
    rng = np.random.default_rng(seed)
    p = make_params(w, h, 32, pix12=pix12, rectify=1)
    nodes = identity_grid(p)
    nodes[:, 1::2, 1] += 16 * 40
    nodes[:, ::2, 3] += 16 * 40
    top = 4096 if pix12 else 256
    mem = Memory()
    load(mem, p, rng.integers(0, top, (h, w)), rng.integers(0, top, (h, w)), nodes)
    return p, mem


def test_ram_map_cache_mode_follows_the_writes():
    p, mem = cache_mode_job()
    coords = ram_map_mod.job_coords(p, mem)
    run = rcache_mod.simulate(coords[..., 0], coords[..., 1], p.width, p.height, p.pix12,
                              0, 0, detail=True)
    assert len(run.writes) > 4 * 2048
    rng = np.random.default_rng(42)
    checked = 0
    for index in rng.integers(0, len(run.writes), 100):
        bank, address = run.writes[index]
        writes = run.writes[:index + 1].count((bank, address))
        # replay in stream order: fills of a lookup are written before its reads
        damaged, expect, position = False, [], 0
        seen = 0
        for k, words in enumerate(run.reads):
            while position < len(run.writes) and \
                    run.fill_coord[run.write_fill[position]] == k:
                if run.writes[position] == (bank, address):
                    seen += 1
                    damaged = seen == writes
                position += 1
            if damaged and (bank, address) in words:
                expect.append(k)
        uses = ram_map_mod.cache_word_reads(run, 0, bank, address, writes, p.width)
        assert [read[0][3] + p.width * read[0][4] for read in uses] == expect
        for read, k in zip(uses, expect):
            taps = [(x, y) for x, y, b, a in run.taps[k] if (b, a) == (bank, address)]
            assert [item[1:3] for item in read] == taps and taps
        checked += bool(expect)
    assert checked >= 10


def test_cache_mode_injection_counts_and_poison():
    p, mem = cache_mode_job(pix12=1, seed=43)
    coords = ram_map_mod.job_coords(p, mem)
    run = rcache_mod.simulate(coords[..., 2], coords[..., 3], p.width, p.height, 1, 0, 0,
                              detail=True)
    index = next(i for i in range(len(run.writes) // 2, len(run.writes))
                 if run.writes[i + 1:].count(run.writes[i]) and
                 len(ram_map_mod.cache_word_reads(run, 1, *run.writes[i],
                                                  run.writes[:i + 1].count(run.writes[i]),
                                                  p.width)) > 1)
    bank, address = run.writes[index]
    writes = run.writes[:index + 1].count((bank, address))
    readers = ram_map_mod.cache_word_reads(run, 1, bank, address, writes, p.width)
    flip = ram_map_mod.Flip(ram_map_mod.CLASS_CACHE, (1, bank), address, writes,
                            ram_map_mod.bit_mask([3, 40]))
    inj = ram_map_mod.inject([flip], p, Build(), mem)
    assert ram_map_mod.counts(inj) == ([0] * 7, [len(readers), 0, 0, 0, 0, 0, 0])
    res = run_job(p, mem.copy(), inject=inj, write=False)
    outputs = {(read[0][4], read[0][3]) for read in readers}
    assert set(zip(*np.nonzero(res.poison_right))) == outputs
    assert not res.poison_left.any()
    clean = run_job(p, mem.copy(), write=False)
    src = clean.source_right
    for read in readers:
        xo, yo = read[0][3], read[0][4]
        bad = {(x, y) for _, x, y, _, _ in read}
        total = 128
        for tx, ty, weight in rectify_mod.taps(coords[yo, xo, 2], coords[yo, xo, 3],
                                                p.width, p.height):
            if weight and (int(tx), int(ty)) not in bad:
                total += int(weight) * int(src[ty, tx])
        assert res.rect_right[yo, xo] == total >> 8
    single = ram_map_mod.Flip(ram_map_mod.CLASS_CACHE, (1, bank), address, writes, 1 << 70)
    assert ram_map_mod.counts(ram_map_mod.inject([single], p, Build(), mem))[0][0] == \
        len(readers)


def test_grid_flip_moves_the_cache_lookups():
    p, mem = cache_mode_job(pix12=0, seed=44)
    flip = ram_map_mod.grid_flip(3, 1, Build())
    flip.mask = ram_map_mod.bit_mask([5, 9])
    inj = ram_map_mod.inject([flip], p, Build(), mem)
    assert ram_map_mod.counts(inj)[1][4] == len(ram_map_mod.reads(flip, p, Build()))
    res = run_job(p, mem.copy(), inject=inj, write=False)
    nodes = mem.get_grid(p.grid_addr, p.grid_stride, p.nx, p.ny)
    users = warp_mod.node_users(3, 1, p.width, p.height)
    assert np.array_equal(res.poison_left, users) and np.array_equal(res.poison_right, users)
    zeroed = nodes.copy()
    zeroed[1, 3] = 0
    coords = warp_mod.interpolate(zeroed, p.width, p.height)
    assert np.array_equal(res.coords, coords)
    expect = sum(rcache_mod.simulate(coords[..., 2 * c], coords[..., 2 * c + 1], p.width,
                                     p.height, 0, 0, 0).misses for c in (0, 1))
    assert res.stats['misses'] == expect
    # the zero node pulls the lookups towards the image origin
    clean = run_job(p, mem.copy(), write=False).coords
    before = rcache_mod.simulate(clean[..., 0], clean[..., 1], p.width, p.height, 0, 0, 0)
    after = rcache_mod.simulate(coords[..., 0], coords[..., 1], p.width, p.height, 0, 0, 0)
    moved = [k for k in range(p.width * p.height) if before.reads[k] != after.reads[k]]
    assert moved and all(users.flat[k] for k in moved)


def test_misses_in_job_statistics():
    p, mem = cache_mode_job(w=128, h=24, pix12=0, seed=45)
    res = run_job(p, mem.copy(), write=False)
    runs = rcache_mod.camera_runs(p, res.coords)
    assert res.stats['misses'] == runs[0].misses + runs[1].misses > 0
    p.rectify = 0
    assert run_job(p, mem.copy(), write=False).stats['misses'] == 0


def test_engine_counts_misses_and_clears_them():
    engine = Engine(Build())
    engine.cache_fills(304)
    engine.cache_fills(0xFFFFFFFF)
    assert engine.read(0x114) == (303, False)
    engine.write(0x010, 0x4)
    assert engine.read(0x114) == (0, False)
    assert engine.write(0x114, 5)
