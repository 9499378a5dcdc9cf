import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "cases"))

import casegen as C  # noqa: E402
import gen_speckle as G  # noqa: E402
from casegen import M  # noqa: E402

# The build is drawn from the seed alone, so that a runner knows it before the
# case is generated.
BUILD_CHOICES = (("w1024_d128_l16", 0.40), ("w256_d64_l16_r8", 0.30),
                 ("w256_d64_l16", 0.25), ("w16_d8_l4", 0.05))
CASE_CYCLES = 120_000   # ideal cycles of all the jobs of a case
HEIGHT_TOP = 48
FAMILIES = sorted(G.FAMILIES)
GRIDS = ("identity", "radial", "lifted", "zoom", "outside")
BASE = 0x1000_0000
JOB_SPAN = 0x0100_0000
# The dense profile keeps to narrow frames full of small regions under heavy
# back-pressure, where the walker's bursts meet the shortest spare row. The wide
# profile keeps to the widest frames of the build, cutting rows to fit the budget.
DENSE_FAMILIES = ("dense", "checker", "random", "comb", "spiral")
STEP_KINDS = (("single", 0.40), ("queue", 0.20), ("abort", 0.15), ("reset", 0.10),
              ("refused", 0.10), ("clear", 0.05))


def build_name(seed):
    rng = np.random.default_rng([int(seed), 0x5B])
    names = [name for name, _ in BUILD_CHOICES]
    weights = np.array([weight for _, weight in BUILD_CHOICES])
    return names[int(rng.choice(len(names), p=weights / weights.sum()))]


def weighted(rng, *choices):
    """One of (weight, value) pairs; a callable value is called for its draw."""
    weights = np.array([weight for weight, _ in choices], float)
    value = choices[int(rng.choice(len(choices), p=weights / weights.sum()))][1]
    return value() if callable(value) else value


def draw_int(rng, low, high):
    return int(rng.integers(low, high + 1))


# REGISTER FIELDS

def draw_size(rng, profile="mixed"):
    if profile == "dense":
        return weighted(rng, (0.6, 255), (0.3, lambda: draw_int(rng, 64, 254)),
                        (0.1, lambda: draw_int(rng, 1, 63)))
    return weighted(rng, (0.10, 0), (0.25, lambda: draw_int(rng, 1, 8)),
                    (0.15, lambda: draw_int(rng, 9, 64)), (0.20, lambda: draw_int(rng, 65, 254)),
                    (0.30, 255))


def draw_diff(rng):
    return weighted(rng, (0.20, 0), (0.15, 1), (0.20, 16), (0.15, 255),
                    (0.30, lambda: draw_int(rng, 0, 255)))


# GEOMETRY

def draw_width(rng, build, profile="mixed"):
    low, high = build.min_width, build.max_width
    if profile == "dense":
        return draw_int(rng, low, min(high, low + 32))
    if profile == "wide":
        return weighted(rng, (0.6, high), (0.4, lambda: draw_int(rng, max(low, high - 40), high)))
    edges = sorted({w for w in (low, low + 1, 65, 127, 129, 333, high // 2 + 1, high - 1, high)
                    if low <= w <= high})
    return weighted(rng, (0.45, lambda: draw_int(rng, low, min(high, 2 * low + 40))),
                    (0.25, lambda: draw_int(rng, low, high)),
                    (0.30, lambda: int(rng.choice(edges))))


def draw_height(rng, build):
    rows = build.spk_rows
    held = rows + M.speckle.HELD_EXTRA
    return weighted(rng, (0.35, lambda: draw_int(rng, M.params.HEIGHT_MIN, max(8, rows))),
                    (0.35, lambda: draw_int(rng, max(8, rows - 2), held + 4)),
                    (0.30, lambda: draw_int(rng, M.params.HEIGHT_MIN, HEIGHT_TOP)))


def draw_disparities(rng, build):
    steps = list(range(build.min_disp, build.max_disp + 1, build.lanes))
    return weighted(rng, (0.7, build.min_disp), (0.3, lambda: int(rng.choice(steps))))


IDLE_LIMIT = 100_000  # the testbench's default


def fit_budget(build, w, h, d, budget, keep_width=False):
    """Width, then height, cut until the job's ideal cycles fit the budget; the
    height first with keep_width."""
    groups = max(1, d // build.lanes)
    if keep_width and w * h * groups > budget:
        h = max(M.params.HEIGHT_MIN, budget // (w * groups))
    if w * h * groups > budget:
        w = max(build.min_width, budget // (h * groups))
    if w * h * groups > budget:
        h = max(M.params.HEIGHT_MIN, budget // (w * groups))
    return w, h


# SCENES

def family_pair(rng, family, p, build, unit, size, step):
    scene = G.pair(family, p.width, p.height, p.ndisp, rng, unit=unit,
                   bits=12 if p.pix12 else 8, size=size, rows=build.spk_rows, step=step)
    return scene["left"].astype(np.int64), scene["right"].astype(np.int64)


def scene_images(rng, job, build, scene):
    """Left and right images of a scene: one family, bands of several, or the plain pair.

    A family whose levels do not fit the disparity range falls back to the plain
    pair of make_job, and the scene's name says so.
    """
    p = job.params
    if scene["kind"] == "plain":
        return "plain"
    names = []
    left, right = job.left.copy(), job.right.copy()
    families = scene["families"]
    span = p.height if scene["bands"] == "rows" else p.width
    cuts = [0, span]
    if span > len(families):
        inner = rng.choice(np.arange(1, span), len(families) - 1, replace=False)
        cuts = [0] + sorted(int(c) for c in inner) + [span]
    for k, family in enumerate(families[:len(cuts) - 1]):
        try:
            band_left, band_right = family_pair(rng, family, p, build, scene["unit"],
                                                scene["size"], scene["step"])
        except ValueError:
            names.append("plain")
            continue
        names.append(family)
        part = slice(cuts[k], cuts[k + 1])
        if scene["bands"] == "rows":
            left[part], right[part] = band_left[part], band_right[part]
        else:
            left[:, part], right[:, part] = band_left[:, part], band_right[:, part]
    job.left, job.right = left, right
    if len(names) == 1:
        return names[0]
    return "%s bands %s at %s" % (scene["bands"], "+".join(names),
                                  ",".join(str(c) for c in cuts[1:-1]))


def draw_scene(rng, spk_size, profile="mixed"):
    count = weighted(rng, (0.55, 1), (0.30, lambda: draw_int(rng, 2, 3)), (0.15, 0))
    if profile == "dense":
        count = max(count, 1)
    families = DENSE_FAMILIES if profile == "dense" else FAMILIES
    if count == 0:
        return dict(kind="plain")
    return dict(kind="family", families=[str(f) for f in rng.choice(families, count)],
                bands=weighted(rng, (0.5, "rows"), (0.5, "columns")),
                unit=weighted(rng, (0.25, 1), (0.5, 2), (0.25, 3)),
                size=weighted(rng, (0.7, max(spk_size, 1)), (0.3, lambda: draw_int(rng, 1, 255))),
                step=weighted(rng, (0.7, None), (0.3, lambda: draw_int(rng, 1, 12))))


# JOBS

def draw_job(rng, build, index, budget, previous=None, profile="mixed"):
    """A valid job with the filter's fields, its geometry and scene drawn, model run later.

    With a previous job, sometimes the same images and geometry with other
    filter fields, so that on, off and changed settings meet the same plane.
    """
    base = BASE + JOB_SPAN * index
    if previous is not None and rng.random() < 0.35:
        p = previous.params
        size = weighted(rng, (0.4, 0 if p.spk_size else draw_size(rng, profile)),
                        (0.6, draw_size(rng, profile)))
        job = C.make_job(rng, build, p.width, p.height, p.ndisp, window=p.window,
                         pix12=p.pix12, rectify=p.rectify, base=base, grid=previous.grid_name,
                         p1=p.p1, p2=p.p2, spk_size=size, spk_diff=draw_diff(rng))
        job.left, job.right = previous.left.copy(), previous.right.copy()
        if p.rectify:
            job.grid = previous.grid.copy()
        job.grid_name = previous.grid_name
        job.scene = previous.scene if previous.scene.startswith("as job") else \
            "as job %d" % previous.index
        job.index = index
        return job
    d = draw_disparities(rng, build)
    w, h = fit_budget(build, draw_width(rng, build, profile), draw_height(rng, build), d,
                      budget, profile == "wide")
    rectify = int(rng.random() < 0.15)
    grid = str(rng.choice(GRIDS)) if rectify else "identity"
    p1 = draw_int(rng, 2, 20)
    size = draw_size(rng, profile)
    job = C.make_job(rng, build, w, h, d,
                     window=weighted(rng, (0.6, 1), (0.25, 3), (0.15, 5)),
                     pix12=int(rng.random() < 0.2), rectify=rectify, base=base, grid=grid,
                     p1=p1, p2=draw_int(rng, p1 + 8, 127), odd=bool(rng.random() < 0.7),
                     spk_size=size, spk_diff=draw_diff(rng))
    job.grid_name = grid
    job.scene = scene_images(rng, job, build, draw_scene(rng, size, profile))
    job.index = index
    return job


def describe(job):
    p = job.params
    text = "job %d: %dx%d D %d window %d %s-bit%s, SPK_SIZE %d SPK_DIFF %d, scene %s" % (
        job.index, p.width, p.height, p.ndisp, p.window, 12 if p.pix12 else 8,
        ", rectified %s grid" % job.grid_name if p.rectify else "", p.spk_size, p.spk_diff,
        job.scene)
    if job.result is not None:
        valid = int((job.result.median != 0xFFFF).sum())
        text += "; %d of %d valid pixels removed" % (job.result.stats["speckle"], valid)
    return text


def draw_refused(rng, build, index):
    """A descriptor whose height (or width) breaks the rules, filter fields set."""
    w, h = build.min_width, M.params.HEIGHT_MIN
    choice = weighted(rng, (0.7, "height"), (0.15, "narrow"), (0.15, "wide"))
    if choice == "height":
        h = draw_int(rng, 1, M.params.HEIGHT_MIN - 1)
    elif choice == "narrow" and build.min_width > 1:
        w = draw_int(rng, 1, build.min_width - 1)
    else:
        w = build.max_width + draw_int(rng, 1, 64)
    job = C.make_job(rng, build, w, h, build.min_disp, base=BASE + JOB_SPAN * index,
                     spk_size=draw_size(rng), spk_diff=draw_diff(rng))
    job.index = index
    return job


def draw_memory(rng, profile="mixed"):
    if profile == "dense":
        return [("latency", draw_int(rng, 1, 100), draw_int(rng, 100, 200)),
                ("reorder", draw_int(rng, 0, 2)), ("ready_low", draw_int(rng, 20, 45)),
                ("gap", draw_int(rng, 10, 30))]
    low = weighted(rng, (0.2, 1), (0.5, 40), (0.3, lambda: draw_int(rng, 2, 150)))
    high = low + weighted(rng, (0.2, 3), (0.6, lambda: draw_int(rng, 0, 160)), (0.2, 0))
    return [("latency", low, high), ("reorder", draw_int(rng, 0, 2)),
            ("ready_low", weighted(rng, (0.4, 0), (0.6, lambda: draw_int(rng, 5, 40)))),
            ("gap", weighted(rng, (0.5, 0), (0.5, lambda: draw_int(rng, 5, 30))))]


def draw_steps(rng):
    kinds = [kind for kind, _ in STEP_KINDS]
    weights = np.array([weight for _, weight in STEP_KINDS])
    count = weighted(rng, (0.3, 1), (0.3, 2), (0.25, 3), (0.15, 4))
    steps = [str(k) for k in rng.choice(kinds, count, p=weights / weights.sum())]
    # a case ends with a job that must complete, after any abort or reset
    if steps[-1] not in ("single", "queue"):
        steps.append("single")
    return steps


def job_count(rng, kind):
    if kind == "queue":
        return draw_int(rng, 2, 4)
    if kind == "abort":
        return 1 + draw_int(rng, 0, 2)
    if kind == "reset":
        return 1 + draw_int(rng, 0, 1)
    if kind == "single":
        return 1
    return 0


# CASE FLOW

class Flow:
    """Case, register-level model and draws of one random case."""

    def __init__(self, test_id, build, rng, profile="mixed", seed=0):
        self.profile = profile
        self.case = C.Case(test_id, build)
        self.build = build
        self.rng = rng
        # register writes during a running job come from a stream of their own, so
        # they leave the other draws of a seed as they were
        self.during_rng = np.random.default_rng([int(seed), 0xD0])
        self.engine = M.Engine(build)

    def submit(self, job):
        case, engine = self.case, self.engine
        C.program(case, job.params)
        ok, tag, bits = engine.submit(job.params)
        assert ok, bits
        case.cmd("submit")
        case.read(C.SUBMIT_TAG, 0x100 | tag)

    def complete(self, job):
        self.engine.cache_fills(job.result.stats["misses"])
        self.engine.job_end(C.DONE, removed=job.result.stats["speckle"])

    def end_segment(self):
        case, engine = self.case, self.engine
        case.read(C.STATUS, engine.status)
        case.read(C.IRQ_STATUS, engine.irq_status)
        case.write(C.IRQ_STATUS, 0x1F)
        engine.irq_status = 0

    def memory(self):
        lines = draw_memory(self.rng, self.profile)
        for line in lines:
            self.case.cmd(*line)
        return lines

    def files(self, name, done, partial=()):
        self.case.expect_file("expect_%s.txt" % name, done, partial)
        self.case.reads_file("reads_%s.txt" % name, done, partial)

    def single(self, job):
        case = self.case
        self.files("%d" % job.index, [job])
        if job.params.rectify:
            case.ar_order_file("ar_order_%d.txt" % job.index, job)
        self.submit(job)
        self.during(job)
        case.cmd("wait_irq", C.job_timeout(job.params, self.build, job.result.stats["misses"]))
        self.complete(job)
        case.cmd("record", self.engine.read_completion(), C.ALL, 0x1000)
        self.end_segment()
        C.check_counters(case, self.engine, C.ideal_cycles(job.params, self.build))
        case.cmd("check_output")
        C.check_removed(case, job)
        if job.params.rectify:
            case.cmd("check_ar_order")
        case.cmd("check_idle")

    def during(self, job):
        """Writes while the job runs: SPECKLE and SIZE, which the running job must not
        see, and CLEAR_COUNTERS, after which the counters loaded at the job's end still
        hold its figures (bypass jobs only, whose other counts start at the clear)."""
        rng, case = self.during_rng, self.case
        if rng.random() < 0.3:
            value = int(rng.integers(0, 1 << 32))
            case.comment("SPECKLE and SIZE written while the job runs")
            case.write(C.SPECKLE, value)
            case.speckle_register = value & 0xFFFF
            case.write(0x068, int(rng.integers(0, 1 << 32)))
        if not job.params.rectify and rng.random() < 0.2:
            case.comment("CLEAR_COUNTERS while the job runs")
            case.write(C.CMD, 0x4)
            self.engine.clear_counters()

    def queue(self, jobs, rewrite=None, gaps=None):
        case = self.case
        self.files("%d_to_%d" % (jobs[0].index, jobs[-1].index), jobs)
        for job in jobs:
            self.submit(job)
        if rewrite is None:
            rewrite = self.rng.random() < 0.5
        if rewrite:
            value = draw_int(self.rng, 0, 0xFFFFFFFF)
            case.comment("SPECKLE written while the jobs wait")
            case.write(C.SPECKLE, value)
            case.read(C.SPECKLE, value & 0xFFFF)
            case.speckle_register = value & 0xFFFF
        timeout = sum(C.job_timeout(j.params, self.build, j.result.stats["misses"])
                      for j in jobs)
        for k, job in enumerate(jobs):
            self.complete(job)
            gap = gaps[k] if gaps else draw_int(self.rng, 0, 2)
            case.cmd("poll_record", self.engine.read_completion(), C.ALL, timeout, gap)
        self.end_segment()
        C.check_counters(case, self.engine, C.ideal_cycles(jobs[-1].params, self.build))
        case.cmd("check_output")
        C.check_removed(case, jobs[-1])
        case.cmd("check_idle")

    def stop_point(self, job, stop=None):
        """Script words of an abort or reset point inside the running job.

        w: output bytes, leaving at least two rows unwritten; b: bursts, fewer
        than the job's input rows (bypass only); c: cycles after the last SUBMIT,
        at most half the job's ideal cycles.
        """
        p = job.params
        rng = self.rng
        if stop is not None:
            return stop[0], stop[1], "%s %d" % stop
        choices = [(0.5, "w"), (0.25, "c")] + ([] if p.rectify else [(0.25, "b")])
        unit = weighted(rng, *choices)
        if unit == "w":
            row = draw_int(rng, 0, p.height - 3)
            return unit, 3 * p.width * row + draw_int(rng, 1, 3 * p.width), "row %d" % row
        if unit == "b":
            count = draw_int(rng, 1, p.height - 1)
            return unit, count, "%d bursts" % count
        cycles = draw_int(rng, 1, C.ideal_cycles(p, self.build) // 2)
        return unit, cycles, "%d cycles after SUBMIT" % cycles

    def abort(self, jobs, stop=None):
        case, engine = self.case, self.engine
        running = jobs[0]
        self.files("%d_aborted" % running.index, [], jobs)
        unit, amount, where = self.stop_point(running, stop)
        case.comment("abort at %s of job %d, %d queued" % (where, running.index, len(jobs) - 1))
        if unit != "c":
            case.cmd("abort_at", unit, amount)
        for job in jobs:
            self.submit(job)
        if unit == "c":
            case.cmd("abort_at", amount)
        engine.abort()
        timeout = sum(C.job_timeout(j.params, self.build, j.result.stats["misses"])
                      for j in jobs)
        case.cmd("wait_status", 0x73, 0x00, timeout)
        while engine.fifo:
            case.cmd("record", engine.read_completion(), C.ALL, 0x1000)
        case.read(C.CNT_ABORTED, engine.cnt_aborted)
        self.end_segment()
        case.cmd("check_idle")
        case.cmd("check_partial")
        case.cmd("check_output")
        if len(jobs) == 1:
            C.check_removed(case, running, complete=False)
        else:
            # queued jobs' records may or may not load CNT_SPECKLE
            case.cmd("read_le", C.CNT_SPECKLE, running.result.stats["speckle"])
        # the fills and cycles of a job cut short depend on timing
        case.write(C.CMD, 0x4)
        engine.clear_counters()

    def reset(self, jobs):
        case = self.case
        running = jobs[0]
        self.files("%d_reset" % running.index, [], jobs)
        unit, amount, where = self.stop_point(running)
        hold = draw_int(self.rng, 1, 8)
        case.comment("reset at %s of job %d, %d queued" % (where, running.index, len(jobs) - 1))
        if unit != "c":
            case.cmd("reset_at", unit, amount, hold)
        for job in jobs:
            self.submit(job)
        if unit == "c":
            case.cmd("reset_at", "c", amount, hold)
        case.cmd("wait_reset", 2_000_000)
        # the jobs' SPECKLE writes came after the reset_at line, so forget them here
        case.speckle_register = 0
        self.engine = M.Engine(self.build)
        engine = self.engine
        first = weighted(self.rng, (0.25, "status"), (0.25, "speckle"), (0.25, "enable"),
                         (0.25, "submit"))
        case.comment("first access after reset: %s" % first)
        speckle = 0
        if first == "status":
            case.read(C.STATUS, 0)
        elif first == "speckle":
            speckle = draw_int(self.rng, 1, 0xFFFF)
            case.write(C.SPECKLE, speckle)
            case.speckle_register = speckle
        elif first == "enable":
            case.write(C.IRQ_ENABLE, 0x1F)
        else:
            ok, _, _ = engine.submit(M.Params())
            assert not ok
            case.cmd("submit")
            case.read(C.REFUSE, engine.refuse)
            case.write(C.REFUSE, C.ALL)
            engine.refuse = 0
        case.read(C.STATUS, 0)
        case.read(C.SPECKLE, speckle)
        case.read(C.CNT_SPECKLE, 0)
        case.read(C.COMPLETION, 0)
        case.read(C.SUBMIT_TAG, 0)
        case.cmd("check_idle")
        case.write(C.IRQ_ENABLE, 0x1F)
        engine.irq_enable = 0x1F

    def refused(self, job):
        case, engine = self.case, self.engine
        C.program(case, job.params)
        ok, _, _ = engine.submit(job.params)
        assert not ok
        case.cmd("submit")
        case.read(C.REFUSE, engine.refuse)
        case.read(C.SUBMIT_TAG, engine.submit_tag)
        case.read(C.STATUS, engine.status)
        case.write(C.REFUSE, C.ALL)
        engine.refuse = 0

    def clear(self):
        self.case.write(C.CMD, 0x4)
        self.engine.clear_counters()
        self.case.read(C.CNT_SPECKLE, 0)
        self.case.read(C.CNT_DONE, 0)


def generate(test, build, rng, steps=None, budget=CASE_CYCLES, profile="mixed"):
    """A random sequence of speckle filter jobs, each checked against the model.

    steps fixes the kinds of the segments (single, queue, abort, reset, refused,
    clear); otherwise they are drawn. Every job gets an equal share of the
    budget of ideal cycles. profile "dense" draws narrow frames dense in small
    regions under heavy back-pressure, "wide" the widest frames of the build.
    """
    flow = Flow(test.test_id, build, rng, profile, test.seed)
    case = flow.case
    steps = steps or draw_steps(rng)
    segments = draw_segments(case, build, rng, steps, budget, profile)
    describe_case(flow, test, steps, segments)
    case.memory_file()
    limit = idle_limit(build, [job for _, jobs in segments for job in jobs])
    if limit > IDLE_LIMIT:
        case.comment("the filter may hold a whole frame while the bus is quiet")
        case.cmd("idle_limit", limit)
    case.write(C.IRQ_ENABLE, 0x1F)
    flow.engine.irq_enable = 0x1F
    for kind, jobs in segments:
        case.comment("step %s: jobs %s" % (kind, " ".join(str(j.index) for j in jobs)))
        if kind in ("single", "queue", "abort", "reset"):
            case.comment("memory: %s" % ", ".join(" ".join(str(v) for v in line)
                                                   for line in flow.memory()))
        if kind == "single":
            flow.single(jobs[0])
        elif kind == "queue":
            flow.queue(jobs)
        elif kind == "abort":
            flow.abort(jobs)
        elif kind == "reset":
            flow.reset(jobs)
        elif kind == "refused":
            flow.refused(jobs[0])
        else:
            flow.clear()
    case.read(C.STATUS, 0)
    case.cmd("check_idle")
    return case


def replay_sweep(test, build, rng, done, cut, stops, memory, profile="mixed"):
    """Jobs of a random case run again in turn: job done completes, then job cut is
    aborted at the first of stops; and so on for every stop, each job under its
    memory lines."""
    flow = Flow(test.test_id, build, rng, profile, test.seed)
    case = flow.case
    steps = draw_steps(rng)
    segments = draw_segments(case, build, rng, steps, CASE_CYCLES, profile)
    jobs = {job.index: job for _, group in segments for job in group}
    case.comment("jobs %d and %d of the random case of seed %d, %d aborts" % (
        done, cut, test.seed, len(stops)))
    case.comment(describe(jobs[done]))
    case.comment(describe(jobs[cut]))
    case.memory_file()
    case.write(C.IRQ_ENABLE, 0x1F)
    flow.engine.irq_enable = 0x1F
    for stop in stops:
        for line in memory[0]:
            case.cmd(*line)
        flow.queue([jobs[done]], rewrite=False, gaps=[0])
        for line in memory[1]:
            case.cmd(*line)
        flow.abort([jobs[cut]], stop)
    case.read(C.STATUS, 0)
    case.cmd("check_idle")
    return case


def idle_limit(build, jobs):
    """Bus silence the testbench allows while it waits for the engine. Once a frame
    is read, the speckle filter writes nothing until it has labelled SPK_ROWS + 3
    rows, so a frame that the input caches hold whole can keep the bus quiet for
    its group cycles; twice those are allowed."""
    quiet = [job.params.width * min(job.params.height, build.spk_rows + 4) *
             max(1, job.params.ndisp // build.lanes)
             for job in jobs if job.params.spk_size]
    return max([IDLE_LIMIT] + [2 * q for q in quiet])


def draw_segments(case, build, rng, steps, budget, profile):
    """Jobs of every step, loaded into the case memory and run in the model."""
    counts = [job_count(rng, kind) for kind in steps]
    share = budget // max(1, sum(counts))
    segments = []
    index = 0
    previous = None
    for kind, count in zip(steps, counts):
        jobs = []
        if kind == "refused":
            jobs.append(draw_refused(rng, build, index))
            index += 1
        for _ in range(count):
            job = draw_job(rng, build, index, share, previous, profile)
            C.add_job(case, job)
            C.compute(case, job)
            jobs.append(job)
            previous = job
            index += 1
        segments.append((kind, jobs))
    return segments


def describe_case(flow, test, steps, segments):
    case, build = flow.case, flow.build
    case.comment("seed %d, build %s, SPK_ROWS %d, profile %s, steps %s" % (
        test.seed, test.build, build.spk_rows, flow.profile, " ".join(steps)))
    for kind, jobs in segments:
        for job in jobs:
            note = describe(job) if kind != "refused" else \
                "job %d: refused descriptor %dx%d" % (job.index, job.params.width,
                                                      job.params.height)
            case.comment(note)
