import numpy as np

import casegen as C
import top_tests as T
from casegen import M

STR = ["REQ-STR-01"]             # bit-exact stripe jobs
SEAMS = ["REQ-STR-02"]          # every byte once at odd layouts, seams inside a beat
COUNT = ["REQ-STR-06"]          # CNT_MISSES and CNT_SPECKLE of a stripe job
DEFAULT, SMALL = T.DEFAULT, T.LAYOUT


# GRIDS

def seam_outside_grid(seam, reach=64):
    """Identity, except that the node columns within reach of the seam send the left
    camera far right and up and the right camera far left and down, past every border."""
    def grid(w, h, nx, ny):
        def near(x):
            return abs(x - seam) <= reach

        return C.mapped_grid(
            nx, ny,
            lambda x, y: (min(x + 900, 2040), y - 40) if near(x) else (x, y),
            lambda x, y: (x - 1100, y + 40) if near(x) else (x - 2, y))
    return grid


# JOB CHECKS

def seam_offsets(params, build):
    """Byte offsets within an 8-byte beat of the first core pixel of every pass after the
    first, per row: (disparity, confidence)."""
    p = params
    out = []
    for _, _, core, _ in M.job_passes(p, build)[1:]:
        for y in range(p.height):
            out.append(((p.disp_addr + y * p.disp_stride + 2 * core) % 8,
                        (p.conf_addr + y * p.conf_stride + core) % 8))
    return out


def seams_in_beat(params, build):
    offsets = seam_offsets(params, build)
    return any(d for d, _ in offsets) and any(c for _, c in offsets)


def stripe_job(rng, build, w, h, d, stripe_pass, margin, grid="identity", family=None,
               seam_in_beat=False, tries=40, **extra):
    """A stripe job; with family a speckle scene pair, with seam_in_beat a layout whose
    seams fall inside a beat of both planes in some row."""
    for _ in range(tries):
        grid_fn = grid if callable(grid) else None
        job = C.make_job(rng, build, w, h, d, stripe_pass=stripe_pass, stripe_margin=margin,
                         grid="identity" if grid_fn else grid, **extra)
        if grid_fn:
            job.grid = grid_fn(w, h, job.params.nx, job.params.ny)
        if family:
            T.speckle_pair(job, family, rng, rows=build.spk_rows)
        if seam_in_beat and not seams_in_beat(job.params, build):
            continue
        return job
    raise AssertionError("no layout with seams inside a beat in %d tries" % tries)


def gen_stripe(test, build, rng, w, h, d, stripe_pass, margin, memory=T.RANDOM_LATENCY,
               perf=None, scene=None, removals=False, top_plane=None, **extra):
    """A stripe job; with top_plane, that plane is moved to end at 0xFFFFFFFF."""
    job = stripe_job(rng, build, w, h, d, stripe_pass, margin, **extra)
    if scene is not None:
        job.left, job.right, job.grid = T.scene_images(scene, job.params)
    if top_plane is not None:
        job.params = C.replace(job.params, **{top_plane + "_addr":
                                              C.top_address(job.params, top_plane)})
    p = job.params
    assert M.is_stripe(p, build) and not M.validate(p, build), M.validate(p, build)
    if p.spk_size:
        # the filter holds SPK_ROWS + 2 rows, so a pass no taller writes nothing until its
        # end, and the bus can rest for the whole pass
        widest = max(end - start for start, end, _, _ in M.job_passes(p, build))
        memory = list(memory) + [("idle_limit", 2 * widest * p.height * (d // build.lanes)
                                  + 100_000)]
    case = C.single_job_case(test.test_id, build, job, memory=memory, perf_limit=perf)
    passes = M.job_passes(p, build)
    case.comment("passes (input, core): " + ", ".join(
        "[%d, %d) [%d, %d)" % stripe for stripe in passes))
    case.comment("model: CNT_MISSES %d, CNT_SPECKLE %d, %d processed pixels, %d written" % (
        job.result.stats["misses"], job.result.stats["speckle"],
        C.processed_pixels(p, build), p.width * p.height))
    if removals and job.result.stats["speckle"] == 0:
        raise AssertionError("the filter removes no pixel of the cores")
    return case


# ACCURACY

def seam_figures(disp, scene, columns):
    gt, keep = scene["gt"], ~scene["occluded"]
    valid = disp != 0xFFFF
    err = np.abs(disp.astype(np.float64) / 16 - gt)
    keep, valid, err = keep[:, columns], valid[:, columns], err[:, columns]
    return float(valid[keep].mean()), float((err[keep & valid] <= 1.0).mean())


def gen_stripe_accuracy(test, build, rng, scene, limits, d=64, window=5, band=32):
    """Terrain pair in stripe mode: accuracy and density over the frame and near each seam."""
    import sys
    sys.path.insert(0, str(C.ROOT / "dv" / "tests" / "cases"))
    import gen_scenes
    entry = [e for e in gen_scenes.SCENES if e[0] == scene][0]
    data = gen_scenes.make_scene(*entry[1:])
    h, w = data["left"].shape
    pix12 = int(int(data["bits"]) == 12)
    job = C.make_job(rng, build, w, h, d, window=window, pix12=pix12,
                     rectify=int(data["rectify"]), p1=8, p2=96, thresh=32 if pix12 else 2,
                     ratio=5, odd=False, stripe_pass=40 if pix12 and data["rectify"] else 64,
                     stripe_margin=(d + 32) // 16)
    job.left = data["left"].astype(np.int64)
    job.right = data["right"].astype(np.int64)
    job.grid = data["grid"]
    case = C.single_job_case(test.test_id, build, job, memory=T.RANDOM_LATENCY)
    disp = job.result.disp
    regions = [("frame", slice(0, w))] + [
        ("seam %d" % core, slice(core - band, core + band))
        for _, _, core, _ in M.job_passes(job.params, build)[1:]]
    failed = []
    for name, columns in regions:
        density, within = seam_figures(disp, data, columns)
        case.comment("model output, %s: density %.4f, within 1 px %.4f" %
                     (name, density, within))
        if density < limits["density"]:
            failed.append("%s density %.3f < %.2f" % (name, density, limits["density"]))
        if within < limits["within"]:
            failed.append("%s within 1 px %.3f < %.2f" % (name, within, limits["within"]))
    if failed:
        raise AssertionError("accuracy target missed: " + ", ".join(failed))
    return case


# THE LIST

def _stripe(test_id, reqs, w, h, d, stripe_pass, margin, build=DEFAULT, tags=(), seed=1,
            **args):
    first = ["REQ-STR-08"] if "perf" in tags else STR
    return T.Test(test_id, first + list(reqs), gen_stripe, build, ["stripe"] + list(tags), seed,
                  dict(w=w, h=h, d=d, stripe_pass=stripe_pass, margin=margin, **args))


FILTER_ON = dict(spk_size=100, spk_diff=16, family="random", removals=True)
PERF = dict(memory=T.THROUGHPUT, odd=False, rectify=1)
LIMITS = dict(within=0.95, density=0.90)

STRIPE_TESTS = [
    # default build: widths 1025, 1500, 2033 rectified and 2048 bypass
    _stripe("TOP-STR-01", COUNT + ["REQ-FUN-05", "REQ-FUN-06"], 1025, 12, 128, 64, 10, tags=["rectify"],
            seed=401, rectify=1, window=5, grid="radial"),
    _stripe("TOP-STR-02", ["REQ-FUN-03"], 1025, 16, 32, 64, 3, seed=402, pix12=1, window=3),
    _stripe("TOP-STR-03", COUNT + ["REQ-FUN-05", "REQ-FUN-03"], 1500, 12, 32, 40, 4, tags=["rectify"],
            seed=403, rectify=1, pix12=1, window=1, grid="radial"),
    _stripe("TOP-STR-04", COUNT + ["REQ-FUN-06", "REQ-SPK-01"], 1500, 16, 128, 64, 9,
            tags=["speckle"], seed=404, window=3, **FILTER_ON),
    _stripe("TOP-STR-05", COUNT + ["REQ-FUN-05", "REQ-FUN-06"], 2033, 8, 128, 64, 20,
            tags=["rectify"], seed=405, rectify=1, window=5, grid="zigzag"),
    _stripe("TOP-STR-06", COUNT + ["REQ-FUN-05", "REQ-FUN-03", "REQ-SPK-01"], 2033, 12, 32, 40, 4,
            tags=["rectify", "speckle"], seed=406, rectify=1, pix12=1, window=5, **FILTER_ON),
    _stripe("TOP-STR-07", ["REQ-FUN-03", "REQ-FUN-06"], 2048, 8, 128, 64, 10, seed=407,
            pix12=1, window=1),
    # passes of 384 pixels, seven passes
    _stripe("TOP-STR-08", COUNT + ["REQ-SPK-01"], 2048, 12, 32, 24, 3, tags=["speckle"], seed=408,
            window=5, **FILTER_ON),
    # odd strides and unaligned bases with the seams inside a beat of both planes
    _stripe("TOP-STR-09", SEAMS + ["REQ-MEM-01"], 1500, 16, 32, 40, 3, seed=409, window=3,
            seam_in_beat=True),
    _stripe("TOP-STR-10", SEAMS + ["REQ-MEM-01", "REQ-FUN-05"], 2033, 10, 64, 32, 6, tags=["rectify"],
            seed=410, rectify=1, pix12=1, window=1, seam_in_beat=True, grid="lifted"),
    # a grid that leaves the source image on both sides and above and below at the seam
    _stripe("TOP-STR-11", COUNT + ["REQ-FUN-05"], 1200, 16, 32, 64, 4, tags=["rectify"], seed=411,
            rectify=1, window=3, grid=seam_outside_grid(960)),
    _stripe("TOP-STR-12", COUNT + ["REQ-FUN-05"], 1500, 12, 128, 40, 10, tags=["rectify"], seed=412,
            rectify=1, pix12=1, window=3, grid="outside"),
    # an output plane that ends at 0xFFFFFFFF, with a seam in its last row
    _stripe("TOP-STR-16", ["REQ-MEM-05", "REQ-FUN-06"], 2048, 8, 32, 64, 3,
            tags=["address"], seed=416, top_plane="disp"),
    _stripe("TOP-STR-17", ["REQ-MEM-05", "REQ-FUN-05"], 2033, 8, 32, 40, 4,
            tags=["rectify", "address"], seed=417, rectify=1, grid="radial", top_plane="conf"),

    # MAX_WIDTH 256: D = 64 with margins of 80 and 96
    _stripe("TOP-STR-13", ["REQ-BLD-01"], 300, 16, 64, 16, 5, SMALL, ["sweep"], seed=413,
            window=5),
    _stripe("TOP-STR-14", COUNT + ["REQ-BLD-01", "REQ-FUN-05"], 600, 12, 64, 16, 6, SMALL,
            ["sweep", "rectify"], seed=414, rectify=1, pix12=1, window=3, grid="radial"),
    _stripe("TOP-STR-15", ["REQ-BLD-01"], 2048, 8, 64, 16, 5, SMALL, ["sweep"], seed=415,
            window=1),

    # on the synthesized netlist of the layout build (make netlist-test)
    _stripe("TOP-STR-GLS-01", ["REQ-NET-01", "REQ-BLD-01"], 300, 8, 64, 16, 5, SMALL,
            ["netlist", "long"], seed=441),

    # terrain accuracy over the frame and near each seam
    T.Test("TOP-STR-ACC-01", ["REQ-STR-07", "REQ-ACC-01"], gen_stripe_accuracy, DEFAULT,
           ["stripe", "accuracy", "long"], 421, dict(scene="terrain_2032_8", limits=LIMITS)),
    T.Test("TOP-STR-ACC-02", ["REQ-STR-07", "REQ-ACC-01", "REQ-FUN-05"], gen_stripe_accuracy, DEFAULT,
           ["stripe", "accuracy", "rectify", "long"], 422,
           dict(scene="terrain_2032_8_radial", limits=LIMITS)),

    # cycles per processed pixel at the recommended pass widths
    _stripe("TOP-STR-PRF-01", ["REQ-PERF-01", "REQ-FUN-05"], 2032, 480, 128, 64, 10,
            tags=["rectify", "perf", "long"], seed=431, perf=8.5,
            scene="terrain_2032x480_8_radial", **PERF),
    _stripe("TOP-STR-PRF-02", ["REQ-PERF-02", "REQ-FUN-05"], 2032, 480, 32, 64, 4,
            tags=["rectify", "perf", "long"], seed=432, perf=2.3,
            scene="terrain_2032x480_8_radial", **PERF),
    _stripe("TOP-STR-PRF-03", ["REQ-PERF-01", "REQ-FUN-05", "REQ-FUN-03"], 2032, 480, 128, 40,
            10, tags=["rectify", "perf", "long"], seed=433, perf=8.5, pix12=1,
            scene="terrain_2032x480_12_radial", **PERF),
    _stripe("TOP-STR-PRF-04", ["REQ-PERF-02", "REQ-FUN-05", "REQ-FUN-03"], 2032, 480, 32, 40,
            4, tags=["rectify", "perf", "long"], seed=434, perf=2.3, pix12=1,
            scene="terrain_2032x480_12_radial", **PERF),
    # 12-bit with the identity grid, as the 640-wide throughput tests run 12-bit jobs
    _stripe("TOP-STR-PRF-05", ["REQ-PERF-02", "REQ-FUN-05", "REQ-FUN-03"], 2032, 480, 32, 40,
            4, tags=["rectify", "perf", "long"], seed=435, perf=2.3, pix12=1,
            scene="terrain_2032x480_12", **PERF),
    _stripe("TOP-STR-PRF-06", ["REQ-PERF-01", "REQ-FUN-05", "REQ-FUN-03"], 2032, 480, 128, 40,
            10, tags=["rectify", "perf", "long"], seed=436, perf=8.5, pix12=1,
            scene="terrain_2032x480_12", **PERF),
]
