from dataclasses import dataclass, field

import numpy as np

from . import census as census_mod
from . import cost as cost_mod
from . import post as post_mod
from . import rcache as rcache_mod
from . import rectify as rectify_mod
from . import select as select_mod
from . import sgm as sgm_mod
from . import speckle as speckle_mod
from . import warp as warp_mod
from .params import Build, Params, is_stripe, job_passes, validate
from .secded import CAMERA_LEFT, CAMERA_RIGHT, CLASS_SPECKLE, CLASSES, Inject


@dataclass
class JobResult:
    """Outputs, intermediate stages and statistics of one job.

    Planes are indexed [y, x] (and [..., d] for per-disparity planes).
    """

    disp: np.ndarray = None            # (H, W) uint16, written plane
    conf: np.ndarray = None            # (H, W) uint8, written plane
    source_left: np.ndarray = None     # (H, W) source pixels as read
    source_right: np.ndarray = None
    coords: np.ndarray = None          # (H, W, 4) 12.4 source coordinates, None without rectify
    rect_left: np.ndarray = None       # (H, W) int32 rectified pixels I
    rect_right: np.ndarray = None
    poison_left: np.ndarray = None     # (H, W) bool rectified pixel poison
    poison_right: np.ndarray = None
    census_left: np.ndarray = None     # (H, W) uint64 descriptors as streamed (poisoned ones zero)
    census_right: np.ndarray = None
    desc_zero_left: np.ndarray = None  # (H, W) bool descriptors zeroed by pixel poison
    desc_zero_right: np.ndarray = None
    grads: np.ndarray = None           # (H, W, 4) g_left, g_upleft, g_up, g_upright
    cost: np.ndarray = None            # (H, W, D) uint8 C
    paths: np.ndarray = None           # (4, H, W, D) uint8 Lr, only with keep_paths
    sums: np.ndarray = None            # (H, W, D) uint16 S
    dstar: np.ndarray = None           # (H, W) winner
    best: np.ndarray = None
    second: np.ndarray = None
    unique: np.ndarray = None
    offset: np.ndarray = None          # subpixel offset in 1/16
    dleft: np.ndarray = None           # 16 d* + off
    dright: np.ndarray = None          # (H, W) dR indexed by right pixel xr
    valid: np.ndarray = None
    E: np.ndarray = None               # (H, W) uint16 pre-median plane
    median: np.ndarray = None          # (H, W) uint16 post-median plane, before the speckle filter
    removed: np.ndarray = None         # (H, W) bool pixels removed by the speckle filter
    flag: np.ndarray = None            # (H, W) bool pre-median memory-error flag
    margin: np.ndarray = None          # (H, W) uint8
    memerr_bit: np.ndarray = None      # (H, W) bool confidence bit 6
    stats: dict = field(default_factory=dict)
    passes: list = None                # stripe job: (a, e, c, c_next, JobResult) per pass


def _split(items, short):
    """Items of length ``short`` and the longer ones."""
    everywhere = [i for i in items if len(i) == short]
    uses = [i for i in items if len(i) != short]
    return everywhere, uses


def run_job(params, mem, build=Build(), inject=None, keep_paths=False, write=True,
            keep_passes=False):
    """Compute one job bit-exactly and write its two output planes into mem.

    params: Params (register field values; they are truncated to the field
    widths). mem: Memory holding the inputs. inject: optional Inject with
    the effects of SECDED events; flips in the speckle filter's RAMs that the
    specification leaves to the labeller's order raise speckle.Undecided.
    keep_paths keeps the four Lr planes.
    write=False leaves mem untouched. Raises ValueError for a descriptor the
    engine would refuse. stats holds ecc_corr and ecc_uncorr (one count
    per RAM class), memerr (the record's MEMERR bit), misses (the CNT_MISSES
    increment, strip fills of both cameras) and speckle (the CNT_SPECKLE
    value, pixels removed by the speckle filter).

    A stripe job runs the pipeline once per pass on the sub-image of the
    pass's input columns and stitches the core columns of the passes into
    disp, conf, removed and memerr_bit. Its passes holds (a, e, c, c_next,
    JobResult of the pass), whose planes are in pass columns. inject is then
    a dict from pass index to the Inject of that pass, in pass coordinates
    (source pixels of a rectified pass are absolute). Without keep_passes the
    per-disparity planes of the passes (cost, sums, paths) are dropped.
    """
    p = params.masked()
    refused = validate(p, build)
    if refused:
        raise ValueError('descriptor refused, REFUSE bits %s' % sorted(refused))
    w, h = p.width, p.height
    src = [mem.get_image(p.left_addr, p.left_stride, w, h, p.pix12),
           mem.get_image(p.right_addr, p.right_stride, w, h, p.pix12)]
    nodes = mem.get_grid(p.grid_addr, p.grid_stride, p.nx, p.ny) if p.rectify else None

    if not is_stripe(p, build):
        res = _run_pass(p, build, src, nodes, w, inject or Inject(), keep_paths,
                        rcache_mod.last_column(w, p.pix12))
    else:
        res = _run_stripes(p, build, src, nodes, inject or {}, keep_paths, keep_passes)
    res.source_left, res.source_right = src

    if write:
        mem.put_plane16(p.disp_addr, p.disp_stride, res.disp)
        mem.put_plane8(p.conf_addr, p.conf_stride, res.conf)
    return res


def _run_stripes(p, build, src, nodes, injects, keep_paths, keep_passes=True, passes=None):
    """Passes of a stripe job, stitched at their core columns.

    passes replaces the passes of the descriptor, for model tests of
    geometries that the STRIPE rules refuse.
    """
    w, h = p.width, p.height
    res = JobResult()
    res.disp = np.zeros((h, w), np.uint16)
    res.conf = np.zeros((h, w), np.uint8)
    res.removed = np.zeros((h, w), bool)
    res.memerr_bit = np.zeros((h, w), bool)
    if p.rectify:
        res.coords = warp_mod.interpolate(nodes, w, h)
    res.passes = []
    corr, uncorr = [0] * CLASSES, [0] * CLASSES
    misses = speckle = 0
    for index, (start, end, core, core_end) in enumerate(passes or job_passes(p, build)):
        if p.rectify:
            # the pass grid starts at the node of its first input column
            first = start // 16
            part_nodes = nodes[:, first:first + Params(width=end - start).nx]
            part_src = src
        else:
            part_nodes = None
            part_src = [image[:, start:end] for image in src]
        part = _run_pass(p, build, part_src, part_nodes, end - start,
                         injects.get(index) or Inject(), keep_paths,
                         rcache_mod.last_column(end, p.pix12))
        if not keep_passes:
            part.cost = part.sums = part.paths = None
        res.passes.append((start, end, core, core_end, part))

        # CORES
        cut = slice(core - start, core_end - start)
        res.disp[:, core:core_end] = part.disp[:, cut]
        res.conf[:, core:core_end] = part.conf[:, cut]
        res.removed[:, core:core_end] = part.removed[:, cut]
        res.memerr_bit[:, core:core_end] = part.memerr_bit[:, cut]
        speckle += int(part.removed[:, cut].sum())
        misses += part.stats['misses']
        corr = [a + b for a, b in zip(corr, part.stats['ecc_corr'])]
        uncorr = [a + b for a, b in zip(uncorr, part.stats['ecc_uncorr'])]
    res.stats = dict(ecc_corr=corr, ecc_uncorr=uncorr, memerr=any(uncorr), misses=misses,
                     speckle=speckle)
    return res


def _run_pass(p, build, src, nodes, w, inj, keep_paths, last_column):
    """One pass of width w: a job on the source images src (cut to the pass in
    bypass, whole with rectify) and the pass grid nodes."""
    h, nd = p.height, p.ndisp
    res = JobResult()
    # CACHE POISON
    src_w = src[0].shape[1]
    cache_all = [np.zeros((h, src_w), bool), np.zeros((h, src_w), bool)]
    cache_uses = [[], []]
    for item in inj.items('cache'):
        cam = item[0]
        if len(item) == 3:
            if 0 <= item[1] < src_w and 0 <= item[2] < h:
                cache_all[cam][item[2], item[1]] = True
        else:
            cache_uses[cam].append(tuple(item[1:]))

    # RECTIFICATION
    rect, poison = [None, None], [None, None]
    misses = 0
    if p.rectify:
        coords, grid_poison = warp_mod.interpolate_with_faults(
            nodes, w, h, inj.items('grid'))
        res.coords = coords
        for cam in (CAMERA_LEFT, CAMERA_RIGHT):
            rect[cam], poison[cam] = rectify_mod.rectify(
                src[cam], coords[..., 2 * cam], coords[..., 2 * cam + 1],
                cache_all[cam], cache_uses[cam])
            poison[cam] |= grid_poison
        for cam in (CAMERA_LEFT, CAMERA_RIGHT):
            misses += rcache_mod.simulate(coords[..., 2 * cam], coords[..., 2 * cam + 1],
                                          src_w, h, p.pix12, 0, 0,
                                          last_column=last_column).misses
    else:
        for cam in (CAMERA_LEFT, CAMERA_RIGHT):
            rect[cam], poison[cam] = rectify_mod.bypass(
                src[cam], cache_all[cam], cache_uses[cam])
    res.rect_left, res.rect_right = rect
    res.poison_left, res.poison_right = poison

    # CENSUS AND PIXEL LINE POISON
    pix_uses = [[], []]
    for item in inj.items('pixline'):
        cam = item[0]
        if len(item) == 3:
            if 0 <= item[1] < w and 0 <= item[2] < h:
                poison[cam][item[2], item[1]] = True
        else:
            pix_uses[cam].append(tuple(item[1:]))
    desc, desc_zero = [None, None], [None, None]
    for cam in (CAMERA_LEFT, CAMERA_RIGHT):
        desc_zero[cam] = census_mod.descriptor_poison(poison[cam], pix_uses[cam], w, h)
        desc[cam] = census_mod.census(rect[cam], p.thresh)
        desc[cam][desc_zero[cam]] = 0
    res.census_left, res.census_right = desc
    res.desc_zero_left, res.desc_zero_right = desc_zero
    res.grads = census_mod.gradients(rect[CAMERA_LEFT])
    res.grads[desc_zero[CAMERA_LEFT]] = 0

    # DESCRIPTOR LINE ERRORS
    zero_all = [z.copy() for z in desc_zero]
    desc_in = [d.copy() for d in desc]
    desc_uses = []
    for item in inj.items('desc'):
        cam = item[0]
        if len(item) == 3:
            if 0 <= item[1] < w and 0 <= item[2] < h:
                desc_in[cam][item[2], item[1]] = 0
                zero_all[cam][item[2], item[1]] = True
                if cam == CAMERA_LEFT:
                    res.grads[item[2], item[1]] = 0
        else:
            desc_uses.append(tuple(item))
            # the gradients travel with the centre-row read only
            cam, x, y, yout = item
            if cam == CAMERA_LEFT and y == yout and 0 <= x < w and 0 <= y < h:
                res.grads[y, x] = 0
    stacks = [cost_mod.row_stacks(d, p.window) for d in desc_in]
    zero_stacks = [cost_mod.row_stacks(z, p.window) for z in zero_all]
    r = (p.window - 1) // 2
    for cam, x, y, yout in desc_uses:
        if not (0 <= x < w and 0 <= yout < h):
            continue
        for k, v in enumerate(range(-r, r + 1)):
            if min(max(yout + v, 0), h - 1) == y:
                stacks[cam][k, yout, x] = 0
                zero_stacks[cam][k, yout, x] = True

    # COSTS
    res.cost = cost_mod.costs_from_stacks(stacks[0], stacks[1], nd, p.window)
    flag = cost_mod.left_use_flags(zero_stacks[0], p.window)
    flag |= cost_mod.right_use_flags(zero_stacks[1], nd, p.window)

    # SGM
    restarts = inj.items('path')
    for path, x, y in restarts:
        if 0 <= x < w and 0 <= y < h:
            flag[y, x] = True
    res.sums, res.paths = sgm_mod.sgm(res.cost, res.grads, p.p1, p.p2, p.shift,
                                      restarts, keep_paths)

    # SELECTION
    for key, value in select_mod.select(res.sums, p.ratio).items():
        setattr(res, key, value)
    res.flag = flag

    # MEDIAN AND CONFIDENCE
    res.disp, median_hit = post_mod.median3(res.E, inj.items('median'))
    margin = res.margin.copy()
    for item in inj.items('median'):
        # the margin is stored with the centre value only
        if 0 <= item[0] < w and 0 <= item[1] < h and (len(item) == 2 or item[1] == item[2]):
            margin[item[1], item[0]] = 0
    res.conf, res.memerr_bit = post_mod.confidence(res.disp, flag, margin, median_hit)

    # SPECKLE FILTER
    res.median = res.disp
    spk = speckle_mod.speckle_errors(res.median, res.conf, p.spk_size, p.spk_diff,
                                     build.spk_rows, inj.speckle, build.max_width)
    res.disp, res.conf, removed = spk['disp'], spk['conf'], spk['removed']
    res.removed = spk['removed_mask']
    res.memerr_bit = (res.conf & speckle_mod.MEMERR) != 0

    # STATISTICS
    uncorr = inj.uncorr_counts()
    uncorr[CLASS_SPECKLE] += spk['uncorr']
    corr = list(inj.corr) + [0] * (CLASSES - len(inj.corr))
    corr[CLASS_SPECKLE] += spk['corr']
    res.stats = dict(ecc_corr=corr[:CLASSES], ecc_uncorr=uncorr,
                     memerr=any(uncorr), misses=misses, speckle=removed)
    return res
