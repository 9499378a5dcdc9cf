#!/usr/bin/env python3

import argparse
import json
import os

import numpy as np
from scipy import ndimage

SUPER = 8           # samples per pixel of the forward warp
OCCLUSION_TOL = 0.25


def texture(rng, h, w, bits, margin):
    """Band-limited random texture over [-margin, w + margin) columns."""
    noise = rng.standard_normal((4, h, w + 2 * margin))
    tex = (1.0 * ndimage.gaussian_filter(noise[0], 0.8)
           + 0.8 * ndimage.gaussian_filter(noise[1], 1.6)
           + 1.2 * ndimage.gaussian_filter(noise[2], 4.0)
           + 1.5 * ndimage.gaussian_filter(noise[3], 12.0))
    tex = (tex - tex.mean()) / tex.std()
    top = (1 << bits) - 1
    return np.clip(top * (0.5 + 0.16 * tex), 0.02 * top, 0.98 * top)


def sample_texture(tex, u, margin):
    """Texture of one row at continuous columns u (cubic)."""
    return ndimage.map_coordinates(tex, [u + margin], order=3, mode='nearest')


def terrain_disparity(rng, w, h, scale):
    """Ground plane rising toward the camera, undulation and rocks, in pixels."""
    y, x = np.mgrid[0:h, 0:w].astype(np.float64)
    d = scale * (6.0 + 34.0 * y / (h - 1))
    d += scale * 1.5 * np.sin(2 * np.pi * x / (w / 2.3) + rng.uniform(0, 6)) \
        * np.cos(2 * np.pi * y / (h / 1.7) + rng.uniform(0, 6))
    for _ in range(14):
        cx, cy = rng.uniform(0, w), rng.uniform(0.2 * h, h)
        sigma = scale * rng.uniform(4.0, 12.0)
        amp = scale * rng.uniform(4.0, 14.0) * (0.4 + cy / h)
        d += amp * np.exp(-((x - cx) ** 2 + (y - cy) ** 2) / (2 * sigma ** 2))
    return d


def plane_disparity(w, h, scale):
    """Slanted plane with a slow subpixel drift in both directions."""
    y, x = np.mgrid[0:h, 0:w].astype(np.float64)
    return scale * (14.0 + 18.0 * x / (w - 1) + 7.0 * y / (h - 1))


def forward_warp(tex, disparity_fn, w, h, margin):
    """Right view by forward-warping the left surface with a z-buffer.

    Left column u maps to right column u - d(u). Between samples spaced
    1/SUPER the map is taken as linear, and each integer right column keeps
    the crossing with the largest disparity. A left pixel is occluded when a
    surface point further right lands left of it in the right view, or when
    it leaves the right image.
    """
    u = np.arange(-margin * SUPER, (w + margin) * SUPER) / SUPER
    right = np.zeros((h, w))
    occluded = np.zeros((h, w), bool)
    for y in range(h):
        d = disparity_fn(u, y)
        f = u - d
        f0, f1 = f[:-1], f[1:]
        lo, hi = np.minimum(f0, f1), np.maximum(f0, f1)
        n = np.ceil(lo)
        assert (hi - lo < 1).all(), 'disparity too steep for the warp sampling'
        hit = (n <= hi) & (n >= 0) & (n <= w - 1) & (hi > lo)
        t = np.where(hit, (n - f0) / np.where(hi > lo, f1 - f0, 1), 0)
        uu = u[:-1] + t / SUPER
        dd = disparity_fn(uu, y)
        cols = n[hit].astype(int)
        order = np.argsort(dd[hit], kind='stable')
        value = sample_texture(tex[y], uu[hit], margin)
        right[y, cols[order]] = value[order]
        # visibility of the integer left pixels
        suffix = np.minimum.accumulate(f[::-1])[::-1]
        after = np.append(suffix[SUPER:], np.inf)[:len(u)]
        idx = (np.arange(w) + margin) * SUPER
        occluded[y] = (after[idx] < f[idx] - OCCLUSION_TOL) | (f[idx] < 0)
    return right, occluded


def radial(w, h, k1):
    """distort(x, y): source position of rectified pixel (x, y), and its inverse."""
    cx, cy, focal = (w - 1) / 2.0, (h - 1) / 2.0, float(w)

    def distort(x, y):
        r2 = ((x - cx) ** 2 + (y - cy) ** 2) / focal ** 2
        return cx + (x - cx) * (1 + k1 * r2), cy + (y - cy) * (1 + k1 * r2)

    def undistort(xd, yd):
        x, y = xd.copy(), yd.copy()
        for _ in range(30):
            ex, ey = distort(x, y)
            x, y = x - (ex - xd), y - (ey - yd)
        return x, y

    return distort, undistort


def make_scene(seed, w, h, bits, kind, distortion, scale=None):
    """One scene as a dict of arrays, a deterministic function of its arguments.

    rect_left, rect_right: the rectified pair. left, right: the source images
    the engine reads (the rectified pair without distortion). grid: the 12.4
    warp grid that rectifies them (NY x NX x 4, identity without
    distortion). gt: left disparity in pixels. occluded: left pixels that the
    right camera cannot see. bits: pixel depth. rectify: 1 with distortion.
    scale multiplies the disparities and feature sizes of a 320-wide scene; it
    follows the width unless given, which keeps a wide pair inside D.
    """
    rng = np.random.default_rng(seed)
    if scale is None:
        scale = w / 320.0
    margin = int(140 * scale)
    tex = texture(rng, h, w, bits, margin)
    if kind == 'terrain':
        dmap = terrain_disparity(rng, w + 2 * margin, h, scale)

        def disparity_fn(u, y):
            return np.interp(u + margin, np.arange(w + 2 * margin), dmap[y])
        gt = dmap[:, margin:margin + w]
    else:
        gt = plane_disparity(w, h, scale)
        slope_x = scale * 18.0 / (w - 1)

        def disparity_fn(u, y):
            return scale * (14.0 + 7.0 * y / (h - 1)) + slope_x * u
    rect_left = np.stack([sample_texture(tex[y], np.arange(w, dtype=float), margin)
                          for y in range(h)])
    rect_right, occluded = forward_warp(tex, disparity_fn, w, h, margin)
    top = (1 << bits) - 1
    rect_left = np.clip(np.rint(rect_left + rng.normal(0, top / 400, (h, w))), 0, top)
    rect_right = np.clip(np.rint(rect_right + rng.normal(0, top / 400, (h, w))), 0, top)

    nx = -((1 - w) // 16) + 1
    ny = -((1 - h) // 16) + 1
    jj, ii = np.mgrid[0:ny, 0:nx].astype(np.float64) * 16
    grid = np.zeros((ny, nx, 4), np.int64)
    if distortion:
        distort, undistort = radial(w, h, distortion)
        sx, sy = distort(ii, jj)
        yd, xd = np.mgrid[0:h, 0:w].astype(np.float64)
        ux, uy = undistort(xd, yd)
        left = ndimage.map_coordinates(rect_left, [uy, ux], order=3, mode='nearest')
        right = ndimage.map_coordinates(rect_right, [uy, ux], order=3, mode='nearest')
        left = np.clip(np.rint(left), 0, top)
        right = np.clip(np.rint(right), 0, top)
    else:
        sx, sy = ii, jj
        left, right = rect_left, rect_right
    grid[..., 0] = grid[..., 2] = np.rint(16 * sx)
    grid[..., 1] = grid[..., 3] = np.rint(16 * sy)
    return dict(left=left.astype(np.uint16), right=right.astype(np.uint16),
                rect_left=rect_left.astype(np.uint16), rect_right=rect_right.astype(np.uint16),
                grid=grid, gt=gt.astype(np.float64), occluded=occluded,
                bits=np.int64(bits), rectify=np.int64(bool(distortion)))


SCENES = [
    # name, seed, width, height, bits, kind, radial k1
    ('terrain_320_8', 1, 320, 240, 8, 'terrain', 0.0),
    ('terrain_320_12', 2, 320, 240, 12, 'terrain', 0.0),
    ('terrain_320_8_radial', 1, 320, 240, 8, 'terrain', -0.12),
    ('plane_320_8', 3, 320, 240, 8, 'plane', 0.0),
    ('terrain_640_8', 4, 640, 480, 8, 'terrain', 0.0),
    ('terrain_640_12', 5, 640, 480, 12, 'terrain', 0.0),
    ('terrain_640_8_radial', 4, 640, 480, 8, 'terrain', -0.12),
    # stripe jobs: the disparities of the 320 x 240 scenes, and of the 640 x 480 ones
    ('terrain_2032_8', 6, 2032, 240, 8, 'terrain', 0.0, 1.0),
    ('terrain_2032_8_radial', 6, 2032, 240, 8, 'terrain', -0.12, 1.0),
    ('terrain_2032x480_8_radial', 7, 2032, 480, 8, 'terrain', -0.12, 2.0),
    ('terrain_2032x480_12_radial', 8, 2032, 480, 12, 'terrain', -0.12, 2.0),
    ('terrain_2032x480_12', 8, 2032, 480, 12, 'terrain', 0.0, 2.0),
]


def main():
    parser = argparse.ArgumentParser(description='Write the synthetic stereo scenes as .npz files.')
    parser.add_argument('outdir')
    parser.add_argument('--only', nargs='*', help='scene names to write')
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    index = {}
    for name, *entry in SCENES:
        if args.only and name not in args.only:
            continue
        seed, w, h, bits, kind, k1 = entry[:6]
        scene = make_scene(*entry)
        np.savez_compressed(os.path.join(args.outdir, name + '.npz'), **scene)
        index[name] = dict(seed=seed, width=w, height=h, bits=bits, kind=kind, k1=k1,
                           occluded=float(scene['occluded'].mean()),
                           gt_min=float(scene['gt'].min()), gt_max=float(scene['gt'].max()))
        print(name, json.dumps(index[name]))
    with open(os.path.join(args.outdir, 'index.json'), 'w') as handle:
        json.dump(index, handle, indent=1)


if __name__ == '__main__':
    main()
