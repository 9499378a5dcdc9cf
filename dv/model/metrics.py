#!/usr/bin/env python3

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from asgmodel import Build, Memory, Params, run_job  # noqa: E402

INVALID = 0xFFFF


def _pixels(disp):
    disp = np.asarray(disp)
    valid = disp != INVALID
    return valid, np.where(valid, disp, 0).astype(np.float64) / 16.0


def accuracy(disp, gt, occluded, tolerance=1.0):
    """Share of non-occluded valid pixels within ``tolerance`` pixels of gt."""
    valid, value = _pixels(disp)
    use = valid & ~occluded
    if not use.any():
        return 0.0
    return float((np.abs(value - gt)[use] <= tolerance).mean())


def density(disp, occluded=None):
    """Share of pixels (non-occluded ones when a mask is given) that are valid."""
    valid, _ = _pixels(disp)
    if occluded is None:
        return float(valid.mean())
    return float(valid[~occluded].mean())


def subpixel_rms(disp, gt, occluded, inlier=None):
    """RMS error in pixels over the non-occluded valid pixels.

    inlier limits the pixels to those within that many pixels of gt.
    """
    valid, value = _pixels(disp)
    use = valid & ~occluded
    error = value - gt
    if inlier is not None:
        use &= np.abs(error) <= inlier
    if not use.any():
        return float('nan')
    return float(np.sqrt(np.mean(error[use] ** 2)))


def scene_job(scene, ndisp, window, p1, p2, shift, thresh, ratio, rectify=None):
    """Params and memory for one scene (planes placed apart with padded strides)."""
    h, w = scene['gt'].shape
    pix12 = int(scene['bits']) > 8
    if rectify is None:
        rectify = int(scene['rectify'])
    bpp = 2 if pix12 else 1
    p = Params(left_addr=0x0100000, right_addr=0x0400000, grid_addr=0x0700000,
               disp_addr=0x0800000, conf_addr=0x0C00000,
               left_stride=w * bpp + 8, right_stride=w * bpp + 8,
               disp_stride=2 * w, conf_stride=w, width=w, height=h, ndisp=ndisp,
               p1=p1, p2=p2, shift=shift, window=window, thresh=thresh, ratio=ratio,
               pix12=int(pix12), rectify=int(rectify))
    p.grid_stride = 8 * p.nx
    mem = Memory()
    mem.put_image(p.left_addr, p.left_stride, scene['left'], pix12)
    mem.put_image(p.right_addr, p.right_stride, scene['right'], pix12)
    if rectify:
        mem.put_grid(p.grid_addr, p.grid_stride, scene['grid'])
    return p, mem


def figures(disp, scene):
    gt, occluded = scene['gt'], scene['occluded']
    return dict(within_1px=accuracy(disp, gt, occluded),
                density=density(disp, occluded),
                density_all=density(disp),
                rms=subpixel_rms(disp, gt, occluded),
                rms_inliers=subpixel_rms(disp, gt, occluded, inlier=1.0))


def main():
    parser = argparse.ArgumentParser(description='Run the model on the scenes and print the accuracy figures.')
    parser.add_argument('scenes', help='folder written by gen_scenes.py')
    parser.add_argument('--names', nargs='*')
    parser.add_argument('--ndisp', type=int, default=64)
    parser.add_argument('--windows', type=int, nargs='*', default=[5, 1])
    parser.add_argument('--p1', type=int, default=10)
    parser.add_argument('--p2', type=int, default=100)
    parser.add_argument('--shift', type=int, default=2)
    parser.add_argument('--thresh', type=int, default=2)
    parser.add_argument('--ratio', type=int, default=5)
    parser.add_argument('--json')
    args = parser.parse_args()
    with open(os.path.join(args.scenes, 'index.json')) as handle:
        names = list(json.load(handle))
    if args.names:
        names = [n for n in names if n in args.names]
    results = []
    for name in names:
        scene = dict(np.load(os.path.join(args.scenes, name + '.npz')))
        if scene['gt'].shape[1] > 320 and not args.names:
            continue
        bits = int(scene['bits'])
        # 12-bit pixels: the threshold and the gradient shift follow the 16x scale
        thresh = args.thresh << (bits - 8)
        shift = args.shift + (bits - 8)
        for window in args.windows:
            p, mem = scene_job(scene, args.ndisp, window, args.p1, args.p2, shift,
                               thresh, args.ratio)
            start = time.time()
            res = run_job(p, mem, Build())
            row = dict(scene=name, window=window, ndisp=args.ndisp, p1=args.p1, p2=args.p2,
                       shift=shift, thresh=thresh, ratio=args.ratio,
                       seconds=round(time.time() - start, 1))
            row.update(figures(res.disp, scene))
            results.append(row)
            print('%-22s win %d  within1 %.4f  density %.4f  rms %.3f (inliers %.3f)  %.1fs'
                  % (name, window, row['within_1px'], row['density'], row['rms'],
                     row['rms_inliers'], row['seconds']), flush=True)
    if args.json:
        with open(args.json, 'w') as handle:
            json.dump(results, handle, indent=1)


if __name__ == '__main__':
    main()
