from dataclasses import dataclass, field

import numpy as np

import casegen as C
from casegen import M
from asgmodel import ram_map as R

BUILDS = {
    "w1024_d128_l16": M.Build(1024, 128, 16),
    "w256_d64_l8": M.Build(256, 64, 8),
    "w256_d128_l32": M.Build(256, 128, 32),
    "w512_d128_l32": M.Build(512, 128, 32),
    "w16_d8_l4": M.Build(16, 8, 4),
    "w256_d64_l16": M.Build(256, 64, 16),
    "w256_d128_l16": M.Build(256, 128, 16),
    "w256_d64_l16_r8": M.Build(256, 64, 16, spk_rows=8),
}
LAYOUT = "w256_d64_l16"
POWER = "w256_d128_l16"
DEFAULT = "w1024_d128_l16"
SHORT_ROWS = "w256_d64_l16_r8"

# memory settings
RANDOM_LATENCY = [("latency", 40, 200), ("reorder", 1)]
STRESS = [("latency", 40, 200), ("reorder", 2), ("ready_low", 30), ("gap", 20)]
THROUGHPUT = [("latency", 100, 100), ("reorder", 1), ("ready_low", 25), ("gap", 25)]
SLOW_THROUGHPUT = [("latency", 200, 200), ("reorder", 1), ("ready_low", 25), ("gap", 25)]
IDLE_GAP = 200  # cycles with the queue empty, for the idle checker

FIELD_MASKS = {
    0x040: 0xFFFFFFFF, 0x044: 0xFFFFFFFF, 0x048: 0xFFFFFFFF, 0x04C: 0xFFFFFFFF,
    0x050: 0xFFFFFFFF, 0x054: 0xFFFF, 0x058: 0xFFFF, 0x05C: 0xFFFF, 0x060: 0xFFFF,
    0x064: 0xFFFF, 0x068: 0xFFFFFFFF, 0x06C: 0xFF, 0x070: 0xFFFFF, 0x074: 0xFF0FFF07,
    0x078: 0x3, C.SPECKLE: 0xFFFF, C.STRIPE: 0xFFFF,
}
COUNTERS = [C.CNT_DONE, C.CNT_ABORTED, C.CNT_BUS_ERR, C.CNT_PROT_ERR, C.CNT_CYCLES,
            C.CNT_MISSES, C.CNT_SPECKLE] + [C.ECC_CORR + 4 * k for k in range(C.RAM_CLASSES)] + \
           [C.ECC_UNCORR + 4 * k for k in range(C.RAM_CLASSES)]
READ_ONLY = [C.ID, C.VERSION, C.BUILD, C.BUILD_SPK, C.SUBMIT_TAG, C.STATUS,
             C.COMPLETION] + COUNTERS
UNMAPPED = [0x02C, 0x030, 0x03C, 0x084, 0x0F8, 0x0FC, 0x11C, 0x13C, 0x15C, 0x160, 0x17C,
            0x200, 0x800, 0xFFC]


@dataclass
class Test:
    """One top-level test."""

    test_id: str
    reqs: list
    gen: object
    build: str = DEFAULT
    tags: list = field(default_factory=list)
    seed: int = 1
    args: dict = field(default_factory=dict)
    # the RAM wrappers as synthesis reads them, flop arrays and SRAM macro models
    synthesis_rams: bool = False

    def generate(self):
        rng = np.random.default_rng(self.seed)
        return self.gen(self, BUILDS[self.build], rng, **self.args)


# REGISTERS

def fixed_values(build):
    return {C.ID: C.ID_VALUE, C.VERSION: C.VERSION_VALUE, C.BUILD: build.build_register(),
            C.BUILD_SPK: build.spk_rows}


def read_reset_values(case, build):
    """Every mapped register, ID first, against its reset value."""
    fixed = fixed_values(build)
    for offset in [C.ID, C.VERSION, C.BUILD, C.BUILD_SPK, C.CMD, C.SUBMIT_TAG, C.STATUS,
                   C.REFUSE, C.COMPLETION, C.IRQ_STATUS, C.IRQ_ENABLE] + sorted(FIELD_MASKS) + \
            COUNTERS:
        case.read(offset, fixed.get(offset, 0))


def gen_registers(test, build, rng):
    case = C.Case(test.test_id, build)
    case.comment("reset values")
    read_reset_values(case, build)
    fixed = fixed_values(build)

    case.comment("unmapped addresses")
    for offset in UNMAPPED:
        case.cmd("read_err", offset)
        case.cmd("write_err", offset, int(rng.integers(0, 1 << 32)))

    case.comment("read-only registers ignore writes")
    for offset in READ_ONLY:
        case.cmd("write_err", offset, 0xFFFFFFFF)
    for offset in READ_ONLY:
        case.read(offset, fixed.get(offset, 0))

    case.comment("descriptor registers, full and partial strobes, reserved bits")
    shadow = {}
    for offset, mask in FIELD_MASKS.items():
        value = int(rng.integers(0, 1 << 32))
        case.write(offset, value)
        shadow[offset] = value & mask
    for offset in FIELD_MASKS:
        case.read(offset, shadow[offset])
    for offset, mask in FIELD_MASKS.items():
        value = int(rng.integers(0, 1 << 32))
        strobe = int(rng.integers(1, 15))
        bytes_mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        case.write(offset, value, strobe)
        shadow[offset] = ((shadow[offset] & ~bytes_mask) | (value & bytes_mask)) & mask
    for offset in FIELD_MASKS:
        case.read(offset, shadow[offset])

    case.comment("interrupt enable, W1C status, write-only command")
    case.write(C.IRQ_ENABLE, 0xFFFFFFFF)
    case.read(C.IRQ_ENABLE, 0x1F)
    case.write(C.IRQ_ENABLE, 0x00, 0x1)
    case.read(C.IRQ_ENABLE, 0x00)
    case.write(C.IRQ_STATUS, 0xFFFFFFFF)
    case.read(C.IRQ_STATUS, 0)
    case.write(C.REFUSE, 0xFFFFFFFF)
    case.read(C.REFUSE, 0)
    case.write(C.CMD, 0x4)
    case.read(C.CMD, 0)
    case.read(C.STATUS, 0)
    case.cmd("wait", 20)
    case.read(C.IRQ_STATUS, 0)
    case.cmd("check_idle")
    return case


# REFUSED DESCRIPTORS

def refusal_variants(build, base):
    """(label, params) pairs that each break the descriptor rules in a chosen way."""
    w = base.width
    lanes = build.lanes
    out = []

    def v(label, **changes):
        out.append((label, C.replace(base, **changes)))

    v("width below MIN_WIDTH", width=build.min_width - 1)
    v("W = MAX_WIDTH + 1 with STRIPE 0, a stripe job", width=build.max_width + 1)
    v("width zero", width=0)
    v("height 7", height=7)
    v("height 2034", height=2034)
    v("height 0xFFFF", height=0xFFFF)
    if build.min_disp - lanes > 0:
        v("D below MIN_DISP", ndisp=build.min_disp - lanes)
    v("D zero", ndisp=0)
    v("D above MAX_DISP", ndisp=build.max_disp + lanes)
    v("D not a multiple of LANES", ndisp=build.min_disp + 1)
    v("P1 128", p1=128)
    v("P2 128", p2=128)
    v("P1 and P2 255", p1=255, p2=255)
    for window in (0, 2, 4, 6, 7):
        v("window %d" % window, window=window)
    v("odd left address, 12-bit", pix12=1, left_addr=base.left_addr | 1,
      left_stride=2 * w, right_stride=2 * w, right_addr=base.right_addr & ~1)
    v("odd right address, 12-bit", pix12=1, right_addr=base.right_addr | 1,
      left_stride=2 * w, right_stride=2 * w, left_addr=base.left_addr & ~1)
    v("odd disparity address", disp_addr=base.disp_addr | 1)
    v("grid address not 8-aligned", rectify=1, grid_addr=base.grid_addr | 4,
      grid_stride=8 * base.nx)
    v("left stride below W", left_stride=w - 1)
    v("right stride below W", right_stride=w - 1)
    v("left stride below 2W, 12-bit", pix12=1, left_stride=2 * w - 2, right_stride=2 * w,
      left_addr=base.left_addr & ~1, right_addr=base.right_addr & ~1)
    v("odd right stride, 12-bit", pix12=1, left_stride=2 * w, right_stride=2 * w + 1,
      left_addr=base.left_addr & ~1, right_addr=base.right_addr & ~1)
    v("disparity stride below 2W", disp_stride=2 * w - 2)
    v("odd disparity stride", disp_stride=2 * w + 1)
    v("confidence stride below W", conf_stride=w - 1)
    v("grid stride below 8 NX", rectify=1, grid_addr=base.grid_addr & ~7,
      grid_stride=8 * base.nx - 8)
    v("grid stride not a multiple of 8", rectify=1, grid_addr=base.grid_addr & ~7,
      grid_stride=8 * base.nx + 4)
    v("every rule", width=0, height=0, ndisp=0, p1=200, p2=200, window=0, pix12=1,
      left_addr=1, right_addr=1, disp_addr=1, rectify=1, grid_addr=3, left_stride=0,
      right_stride=0, disp_stride=0, conf_stride=0, grid_stride=0)
    return out


def gen_refusals(test, build, rng):
    case = C.Case(test.test_id, build)
    base = C.make_job(rng, build, min(333, build.max_width), 16, build.min_disp).params
    case.write(C.IRQ_ENABLE, 0x1F)
    for label, params in refusal_variants(build, base):
        bits = M.validate(params, build)
        assert bits, label
        case.comment(label)
        C.program(case, params)
        case.cmd("submit")
        case.read(C.REFUSE, M.refuse_mask(bits))
        case.read(C.SUBMIT_TAG, 0)
        case.read(C.STATUS, 0)
        case.read(C.IRQ_STATUS, 0)
        # clear one bit first to show the bits are separate
        low = min(bits)
        case.write(C.REFUSE, 1 << low)
        case.read(C.REFUSE, M.refuse_mask(bits - {low}))
        case.write(C.REFUSE, 0xFFFFFFFF)
        case.read(C.REFUSE, 0)
    case.read(C.CNT_DONE, 0)
    case.read(C.COMPLETION, 0)
    case.cmd("check_idle")
    return case


# BIT-EXACT JOBS

def gen_job(test, build, rng, w, h, d, window=1, pix12=0, rectify=0, odd=True,
            memory=RANDOM_LATENCY, grid="identity", perf=None, scene=None, **extra):
    job = C.make_job(rng, build, w, h, d, window=window, pix12=pix12, rectify=rectify, odd=odd,
                     grid=grid, **extra)
    if scene is not None:
        job.left, job.right, job.grid = scene_images(scene, job.params)
    return C.single_job_case(test.test_id, build, job, memory=memory, perf_limit=perf)


def scene_images(name, params):
    import sys
    sys.path.insert(0, str(C.ROOT / "dv" / "tests" / "cases"))
    import gen_scenes
    for entry in gen_scenes.SCENES:
        if entry[0] == name:
            scene = gen_scenes.make_scene(*entry[1:])
            assert scene["left"].shape == (params.height, params.width)
            return (scene["left"].astype(np.int64), scene["right"].astype(np.int64),
                    scene["grid"])
    raise KeyError(name)


# RESET IN MID-TRAFFIC

def gen_reset(test, build, rng):
    case = C.Case(test.test_id, build)
    first = C.make_job(rng, build, 333, 16, 32, base=0x1000_0000)
    second = C.make_job(rng, build, 200, 12, 64, base=0x2000_0000)
    for job in (first, second):
        C.add_job(case, job)
    C.compute(case, second)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[first])
    case.reads_file("reads_first.txt", [], partial=[first])
    for line in RANDOM_LATENCY + [("ready_low", 20)]:
        case.cmd(*line)

    case.comment("reset after 20 bursts of a running job, APB read in the first cycle")
    C.program(case, first.params)
    case.cmd("submit")
    case.cmd("reset_at", "b", 20, 6)
    case.cmd("wait_reset", 2_000_000)
    case.read(C.ID, 0x4153474D)
    case.read(C.STATUS, 0)
    case.read(C.SUBMIT_TAG, 0)
    case.read(0x040, 0)
    case.read(C.CNT_DONE, 0)
    case.cmd("check_idle")

    case.comment("reset again mid-traffic, SUBMIT in the first cycle after it")
    C.program(case, first.params)
    case.cmd("submit")
    case.cmd("reset_at", "b", 35, 3)
    case.cmd("wait_reset", 2_000_000)
    case.cmd("submit")
    zero = M.Params()
    case.read(C.REFUSE, M.refuse_mask(M.validate(zero, build)))
    case.read(C.SUBMIT_TAG, 0)
    case.read(C.STATUS, 0)
    case.write(C.REFUSE, 0xFFFFFFFF)

    case.comment("a full job after the resets is bit-exact and gets tag 0")
    case.expect_file("expect.txt", [second])
    case.reads_file("reads.txt", [second])
    case.write(C.IRQ_ENABLE, 0x1)
    C.program(case, second.params)
    case.cmd("submit")
    case.read(C.SUBMIT_TAG, 0x100)
    case.cmd("wait_irq", C.job_timeout(second.params, build))
    case.cmd("record", C.record_value(0, C.DONE), C.ALL, 0x1000)
    case.read(C.CNT_DONE, 1)
    case.read(C.CNT_ABORTED, 0)
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


def gen_reset_rectify(test, build, rng, hold=5, checks=False):
    """Reset halfway through a rectified job, with strip fills and grid reads in flight.

    The first access after reset is an IRQ_ENABLE write in the first cycle, or with
    checks the reads of after_reset, and the rectified job that follows must be
    exact with its own fills and tag 0.
    """
    case = C.Case(test.test_id, build)
    first = C.make_job(rng, build, 333, 24, 64, rectify=1, grid="radial", base=0x1000_0000)
    second = C.make_job(rng, build, 200, 16, 32, rectify=1, pix12=1, grid="radial",
                        base=0x3000_0000)
    for job in (first, second):
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[first])
    case.reads_file("reads_first.txt", [], partial=[first])
    for line in RANDOM_LATENCY + [("ready_low", 20), ("gap", 20)]:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, first.params)
    case.cmd("submit")
    halfway = C.ideal_cycles(first.params, build) // 2
    case.comment("reset at cycle %d of the job, about half its ideal length" % halfway)
    case.cmd("reset_at", "c", halfway, hold)
    case.cmd("wait_reset", 2_000_000)
    if checks:
        after_reset(case, build, second)
        case.comment("interrupt enable written, then the next job")
    else:
        case.comment("interrupt enable written in the first cycle after reset, then the next job")
    case.write(C.IRQ_ENABLE, 0x1F)
    case.read(C.IRQ_ENABLE, 0x1F)
    engine = M.Engine(build)
    next_job(case, engine, build, second)
    case.read(C.SUBMIT_TAG, 0x100)
    return case


def gen_reset_abort(test, build, rng):
    """Reset while an abort drains its bursts, then a read in the first cycle.

    The abort fires with four reads outstanding at 150 to 200 cycles of latency, so
    the drain outlasts the refused SUBMIT. The reset ends the abort, so no record
    or ABORT_DONE of the first job may be seen.
    """
    case = C.Case(test.test_id, build)
    first = C.make_job(rng, build, 333, 24, 64, base=0x1000_0000)
    second = C.make_job(rng, build, 100, 12, 32, base=0x2000_0000)
    for job in (first, second):
        C.add_job(case, job)
    C.compute(case, second)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[first])
    case.reads_file("reads_first.txt", [], partial=[first])
    for line in [("latency", 150, 200), ("reorder", 1)]:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, first.params)
    case.cmd("submit")
    case.cmd("abort_at", "r", 4, 30)
    case.cmd("wait_status", 0x2, 0x2, 2_000_000)
    case.read(C.STATUS, 0x3, 0x7)
    case.comment("SUBMIT while the abort drains is refused")
    case.cmd("submit")
    case.read(C.REFUSE, 1 << 3, 0x1F)
    case.read(C.SUBMIT_TAG, 0x000)
    case.read(C.STATUS, 0x3, 0x7)
    case.cmd("reset", 4)
    case.read(C.STATUS, 0)
    case.read(C.IRQ_STATUS, 0)
    case.read(C.COMPLETION, 0)
    case.read(C.CNT_ABORTED, 0)
    case.cmd("check_idle")

    case.comment("the next job is exact and gets tag 0")
    case.write(C.IRQ_ENABLE, 0x1F)
    engine = M.Engine(build)
    next_job(case, engine, build, second)
    return case


def gen_reset_writes(test, build, rng, hold=4, checks=False):
    """Reset with reads and writes outstanding up to the limit, then a read in the first cycle.

    The memory latency is raised to 4,000 cycles while the job writes, as in
    TOP-ABT-06, so that both kinds of burst fill up before the reset.
    """
    case = C.Case(test.test_id, build)
    first = C.make_job(rng, build, 1024, 32, 32, pix12=1, base=0x1000_0000)
    second = C.make_job(rng, build, 200, 12, 32, base=0x3000_0000)
    for job in (first, second):
        C.add_job(case, job)
    C.compute(case, second)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[first])
    case.reads_file("reads_first.txt", [], partial=[first])
    for line in STRESS:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, first.params)
    case.cmd("submit")
    case.cmd("wait", 20000)
    case.cmd("latency", 4000, 4000)
    case.cmd("wait", 3000)
    case.cmd("reset", hold)
    case.cmd(*STRESS[0])
    if checks:
        after_reset(case, build, second)
    else:
        case.read(C.STATUS, 0)
        case.read(C.IRQ_STATUS, 0)
        case.read(C.COMPLETION, 0)
        case.cmd("check_idle")

    case.comment("the next job is exact and gets tag 0")
    case.write(C.IRQ_ENABLE, 0x1F)
    engine = M.Engine(build)
    next_job(case, engine, build, second)
    return case


# RESETS OF TWO EDGES
# rst_n is held low for exactly two rising edges, the shortest reset allowed, at
# chosen points of a running job. Each reset is followed by after_reset and by a
# full job, exact with tag 0.

SHORT_HOLD = 2
START_OFFSETS = (0, 1, 2, 3, 4, 5, 6, 8, 12, 20, 40)
ABORT_OFFSETS = (0, 1, 2, 3, 4, 5)
LAST_B_SWEEP = 28       # cycles after the last W beat, past the record of a done job
LAST_B_MEMORY = [("latency", 30, 30), ("b_latency", 12, 12), ("reorder", 0)]


def after_reset(case, build, job):
    """Checks from the first cycle after a reset up to the next job.

    The files of the next job are loaded at the reset, so that a read or write of
    an interrupted or queued job from then on fails the scoreboard. Every register
    reads its reset value, and after an idle gap no burst is outstanding.
    """
    index = case.jobs.index(job)
    case.expect_file("expect_%d.txt" % index, [job])
    case.reads_file("reads_%d.txt" % index, [job])
    read_reset_values(case, build)
    case.cmd("wait", IDLE_GAP)
    case.cmd("check_idle")


def rerun(case, build, job):
    """The job after a reset: exact planes, counters from 0 and a done record with tag 0."""
    case.write(C.IRQ_ENABLE, 0x1F)
    next_job(case, M.Engine(build), build, job)
    case.read(C.COMPLETION, 0)


def start_cut(case, job, expect="partial"):
    """Program and submit a job that a reset will cut short."""
    if expect == "partial":
        case.expect_file("partial.txt", [], partial=[job])
        case.reads_file("reads_first.txt", [], partial=[job])
    else:
        case.expect_file("expect_first.txt", [job])
        case.reads_file("reads_first.txt", [job])
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, job.params)
    case.cmd("submit")


def gen_short_reset(test, build, rng, phase):
    """Resets of two edges at one phase of a running job, each followed by an exact job.

    start: 0 to 40 cycles after the SUBMIT access phase.
    reads: at the handshake of read burst 1, 4 and 8, which at 150 cycles of latency or
    more is still outstanding.
    writes: at a W beat inside a burst, with B responses 300 cycles after each burst.
    last_b: at fixed latencies, every cycle from the last W beat to past the record. A
    first run checks both ends of that window and resets with the record unread.
    prefetch: a rectified job whose output is complete and acknowledged, waiting for
    unused prefetches that the memory holds until 1,500 cycles after the last B.
    abort: 0 to 5 cycles after the ABORT access phase, with reads and writes outstanding.
    queue: a job running, three queued, and a record unread with its interrupt pending.
    """
    case = C.Case(test.test_id, build)
    if phase == "last_b":
        first = C.make_job(rng, build, 64, 8, 32, window=5, odd=False, base=0x1000_0000)
    elif phase == "prefetch":
        first = C.make_job(rng, build, 333, 24, 32, rectify=1, grid="lifted",
                           base=0x1000_0000)
    else:
        first = C.make_job(rng, build, 333, 16, 32, base=0x1000_0000)
    after = C.make_job(rng, build, 96, 8, 32, base=0x3000_0000)
    for job in (first, after):
        C.add_job(case, job)
    C.compute(case, after)
    if phase in ("last_b", "prefetch"):
        C.compute(case, first)
    if phase == "queue":
        done = C.make_job(rng, build, 64, 8, 32, base=0x4000_0000)
        queued = [C.make_job(rng, build, 64, 8, 32, base=0x5000_0000 + 0x0100_0000 * k)
                  for k in range(3)]
        for job in [done] + queued:
            C.add_job(case, job)
        C.compute(case, done)
    left_run = None
    if phase == "prefetch":
        left_run = M.rcache.camera_runs(first.params, first.result.coords)[0]
        fills = trailing_fills(left_run)
        case.comment("fills %s of the left camera held 1500 cycles past the last B" % fills)
    case.memory_file()
    memory = {"reads": [("latency", 150, 200), ("reorder", 1), ("ready_low", 50)],
              "writes": [("latency", 40, 80), ("reorder", 1), ("ready_low", 50),
                         ("b_latency", 300, 300)],
              "last_b": LAST_B_MEMORY,
              "prefetch": [("latency", 40, 80), ("reorder", 1)],
              "abort": [("latency", 300, 500), ("reorder", 1), ("b_latency", 100, 200)]}
    for line in memory.get(phase, RANDOM_LATENCY):
        case.cmd(*line)
    if left_run is not None:
        for (addr, nbytes), fill in zip(left_run.requests, left_run.request_fill):
            if fill in fills:
                case.cmd("hold_rd", addr + 8, addr + nbytes - 9, 1500)
    total = 3 * first.params.width * first.params.height

    if phase == "start":
        for offset in START_OFFSETS:
            case.comment("reset %d cycles after the SUBMIT access phase" % offset)
            start_cut(case, first)
            if offset:
                case.cmd("wait", offset)
            case.cmd("reset", SHORT_HOLD)
            after_reset(case, build, after)
            rerun(case, build, after)

    elif phase == "reads":
        for bursts in (1, 4, 8):
            case.comment("reset at the handshake of read burst %d" % bursts)
            start_cut(case, first)
            case.cmd("reset_at", "b", bursts, SHORT_HOLD)
            case.cmd("wait_reset", 20_000)
            after_reset(case, build, after)
            rerun(case, build, after)

    elif phase == "writes":
        for rows in (2, 5, 9):
            written = 3 * first.params.width * rows + 56
            case.comment("reset at the W beat that brings the output to %d bytes" % written)
            start_cut(case, first)
            case.cmd("reset_at", "w", written, SHORT_HOLD)
            case.cmd("wait_reset", C.job_timeout(first.params, build))
            after_reset(case, build, after)
            rerun(case, build, after)

    elif phase == "last_b":
        case.comment("the job runs at its last W beat and has pushed its record %d cycles later"
                     % LAST_B_SWEEP)
        start_cut(case, first, expect="full")
        case.cmd("wait_bytes", total, C.job_timeout(first.params, build))
        case.read(C.STATUS, 0x001, 0xF77)
        case.cmd("wait", LAST_B_SWEEP - 4)
        case.read(C.STATUS, 0x100, 0xF77)
        case.read(C.IRQ_STATUS, 0x1)
        case.cmd("check_output")
        case.cmd("reset", SHORT_HOLD)
        after_reset(case, build, after)
        rerun(case, build, after)
        for offset in range(LAST_B_SWEEP + 1):
            case.comment("reset %d cycles after the last W beat is seen" % offset)
            start_cut(case, first)
            case.cmd("wait_bytes", total, C.job_timeout(first.params, build))
            if offset:
                case.cmd("wait", offset)
            case.cmd("reset", SHORT_HOLD)
            after_reset(case, build, after)
            rerun(case, build, after)

    elif phase == "prefetch":
        for delay in (300, 1200):
            case.comment("reset %d cycles after the last W beat, the held reads outstanding"
                         % delay)
            start_cut(case, first, expect="full")
            case.cmd("wait_bytes", total, C.job_timeout(first.params, build))
            case.cmd("wait", delay - 2)
            case.read(C.STATUS, 0x001, 0xF77)
            case.cmd("check_output")
            case.cmd("reset", SHORT_HOLD)
            after_reset(case, build, after)
            rerun(case, build, after)

    elif phase == "abort":
        for offset in ABORT_OFFSETS:
            case.comment("reset %d cycles after the ABORT access phase" % offset)
            start_cut(case, first)
            case.cmd("wait_bytes", 6 * first.params.width, C.job_timeout(first.params, build))
            case.cmd("abort")
            if offset:
                case.cmd("wait", offset)
            case.cmd("reset", SHORT_HOLD)
            after_reset(case, build, after)
            rerun(case, build, after)

    elif phase == "queue":
        engine = M.Engine(build)
        case.expect_file("expect_first.txt", [done], partial=[first] + queued)
        case.reads_file("reads_first.txt", [done], partial=[first] + queued)
        case.write(C.IRQ_ENABLE, 0x1F)
        case.comment("a done job whose record stays unread")
        C.program(case, done.params)
        engine.submit(done.params)
        case.cmd("submit")
        case.cmd("wait_irq", C.job_timeout(done.params, build))
        engine.job_end(C.DONE)
        case.cmd("check_output")
        case.comment("one job running and three queued")
        for job in [first] + queued:
            C.program(case, job.params)
            _, tag, _ = engine.submit(job.params)
            case.cmd("submit")
            case.read(C.SUBMIT_TAG, 0x100 | tag)
        case.read(C.STATUS, engine.status)
        case.read(C.IRQ_STATUS, engine.irq_status)
        case.read(C.CNT_DONE, engine.cnt_done)
        case.cmd("reset", SHORT_HOLD)
        after_reset(case, build, after)
        rerun(case, build, after)
    else:
        raise ValueError(phase)
    return case


# QUEUE, SHADOWING AND ABORT

def gen_queue(test, build, rng):
    """Five jobs programmed back to back: one runs, four queue, a sixth is refused."""
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    jobs = [C.make_job(rng, build, int(w), 10, 32, base=0x1000_0000 + 0x0100_0000 * k)
            for k, w in enumerate((64, 97, 128, 65, 80))]
    for job in jobs:
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("expect.txt", jobs)
    case.reads_file("reads.txt", jobs)
    for line in RANDOM_LATENCY:
        case.cmd(*line)
    case.comment("idle after reset")
    case.cmd("wait", IDLE_GAP)
    case.write(C.IRQ_ENABLE, 0x1F)
    for job in jobs:
        C.program(case, job.params)
        ok, tag, _ = engine.submit(job.params)
        case.cmd("submit")
        case.read(C.SUBMIT_TAG, 0x100 | tag)
    case.comment("sixth SUBMIT with the queue full")
    ok, tag, bits = engine.submit(jobs[-1].params)
    assert not ok
    case.cmd("submit")
    case.read(C.REFUSE, M.refuse_mask(bits), 0x1F)
    case.read(C.SUBMIT_TAG, engine.submit_tag)
    case.comment("overwrite the descriptor while jobs are queued")
    C.program(case, C.replace(jobs[0].params, disp_addr=0x0800_0000, conf_addr=0x0900_0000))
    for job in jobs:
        engine.job_end(C.DONE)
    timeout = sum(C.job_timeout(j.params, build) for j in jobs)
    case.cmd("wait_status", 0x71, 0x00, timeout)
    for record in list(engine.fifo):
        case.cmd("record", record.value, C.ALL, 0x1000)
    case.read(C.COMPLETION, 0)
    case.read(C.CNT_DONE, len(jobs))
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


def gen_full_abort(test, build, rng, done=3, submitted=5):
    """Unread records plus running and queued jobs fill the completion FIFO, then ABORT.

    Every accepted job must still get exactly one record, in acceptance order.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    jobs = [C.make_job(rng, build, 64, 8, 32, base=0x1000_0000 + 0x0100_0000 * k)
            for k in range(done + submitted)]
    for job in jobs:
        C.add_job(case, job)
    for job in jobs[:done]:
        C.compute(case, job)
    case.memory_file()
    case.expect_file("expect.txt", jobs[:done], partial=jobs[done:])
    case.reads_file("reads.txt", jobs[:done], partial=jobs[done:])
    for line in RANDOM_LATENCY:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    case.comment("%d jobs done, records left unread" % done)
    for job in jobs[:done]:
        C.program(case, job.params)
        engine.submit(job.params)
        case.cmd("submit")
        engine.job_end(C.DONE)
        case.cmd("wait_status", 0x71, 0x00, C.job_timeout(job.params, build))
    case.read(C.STATUS, engine.status)
    case.comment("one running and four queued fill the eight entries")
    for job in jobs[done:]:
        C.program(case, job.params)
        ok, tag, _ = engine.submit(job.params)
        assert ok
        case.cmd("submit")
        case.read(C.SUBMIT_TAG, 0x100 | tag)
    ok, _, bits = engine.submit(jobs[-1].params)
    assert not ok
    case.cmd("submit")
    case.read(C.REFUSE, M.refuse_mask(bits), 0x1F)
    case.cmd("abort")
    engine.abort()
    case.cmd("wait_status", 0x73, 0x00, 200_000)
    case.read(C.STATUS, engine.status)
    for record in list(engine.fifo):
        case.cmd("record", record.value, C.ALL, 0x1000)
    case.read(C.COMPLETION, 0)
    case.read(C.CNT_DONE, engine.cnt_done)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.read(C.IRQ_STATUS, engine.irq_status, 0x3)
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


def gen_abort(test, build, rng, bursts=12, queued=0, stall=None, size=(333, 24, 64), pix12=0):
    """Abort with bursts in flight, then a job after it must be bit-exact.

    With stall=(cycles, latency, cycles), the memory latency is raised while the job
    writes, so that reads and writes both fill up to the outstanding limit before the
    abort. The job must then be larger than the input buffers, or its reads are done.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    running = C.make_job(rng, build, *size, pix12=pix12, base=0x1000_0000)
    extra = [C.make_job(rng, build, 64, 8, 32, base=0x2000_0000 + 0x0100_0000 * k)
             for k in range(queued)]
    after = C.make_job(rng, build, 200, 12, 32, base=0x3000_0000)
    for job in [running] + extra + [after]:
        C.add_job(case, job)
    C.compute(case, after)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[running] + extra)
    case.reads_file("reads_aborted.txt", [], partial=[running] + extra)
    for line in STRESS:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    for job in [running] + extra:
        C.program(case, job.params)
        engine.submit(job.params)
        case.cmd("submit")
    if stall:
        case.cmd("wait", stall[0])
        case.cmd("latency", stall[1], stall[1])
        case.cmd("wait", stall[2])
        case.cmd("abort")
    else:
        case.cmd("abort_at", "b", bursts)
    engine.abort()
    case.cmd("wait_status", 0x73, 0x00, 2_000_000)
    for record in list(engine.fifo):
        case.cmd("record", record.value, C.ALL, 0x1000)
    case.read(C.IRQ_STATUS, engine.irq_status, 0x3)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.cmd("check_idle")
    case.write(C.IRQ_STATUS, 0x1F)
    engine.fifo.clear()
    engine.irq_status = 0
    if stall:
        case.cmd(*STRESS[0])

    case.comment("idle between jobs, then the next job is bit-exact")
    case.cmd("wait", IDLE_GAP)
    case.expect_file("expect.txt", [after])
    case.reads_file("reads.txt", [after])
    C.program(case, after.params)
    ok, tag, _ = engine.submit(after.params)
    case.cmd("submit")
    case.cmd("wait_irq", C.job_timeout(after.params, build))
    engine.job_end(C.DONE)
    case.cmd("record", engine.read_completion(), C.ALL, 0x1000)
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


def gen_abort_fills(test, build, rng, reads=8, after_bursts=12):
    """Abort a rectified job once eight reads are outstanding during strip fills.

    CNT_MISSES then holds a timing-dependent count, so it is bounded, cleared
    and checked exactly on the rectified job that follows.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    running = C.make_job(rng, build, 333, 24, 64, rectify=1, grid="radial", base=0x1000_0000)
    after = C.make_job(rng, build, 200, 16, 32, rectify=1, pix12=1, grid="radial",
                       base=0x3000_0000)
    for job in (running, after):
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[running])
    case.reads_file("reads_aborted.txt", [], partial=[running])
    for line in [("latency", 150, 250), ("reorder", 1), ("ready_low", 10)]:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, running.params)
    engine.submit(running.params)
    case.cmd("submit")
    case.cmd("abort_at", "r", reads, after_bursts)
    engine.abort()
    case.cmd("wait_status", 0x73, 0x00, 2_000_000)
    for record in list(engine.fifo):
        case.cmd("record", record.value, C.ALL, 0x1000)
    case.read(C.IRQ_STATUS, engine.irq_status, 0x3)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.cmd("read_ge", C.CNT_MISSES, 1)
    case.cmd("read_le", C.CNT_MISSES, running.result.stats["misses"])
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("check_idle")
    case.write(C.IRQ_STATUS, 0x1F)
    case.write(C.CMD, 0x4)
    engine.fifo.clear()
    engine.irq_status = 0
    engine.clear_counters()
    case.read(C.CNT_MISSES, 0)

    case.comment("the next rectified job is bit-exact with exact fills")
    next_job(case, engine, build, after)
    return case


def next_job(case, engine, build, job, checks=()):
    """Run one more job after the first: planes, read order, record and counters exact."""
    case.expect_file("expect_%d.txt" % case.jobs.index(job), [job])
    case.reads_file("reads_%d.txt" % case.jobs.index(job), [job])
    if job.params.rectify:
        case.ar_order_file("ar_order_%d.txt" % case.jobs.index(job), job)
    C.program(case, job.params)
    ok, tag, _ = engine.submit(job.params)
    assert ok
    case.cmd("submit")
    case.cmd("wait_irq", C.job_timeout(job.params, build, job.result.stats["misses"]))
    for line in checks:
        case.cmd(*line)
    engine.ecc(job.result.stats["ecc_corr"], job.result.stats["ecc_uncorr"])
    engine.cache_fills(job.result.stats["misses"])
    engine.job_end(C.DONE, removed=job.result.stats["speckle"])
    case.cmd("record", engine.read_completion(), C.ALL, 0x1000)
    C.check_counters(case, engine)
    case.cmd("check_output")
    C.check_removed(case, job)
    if job.params.rectify:
        case.cmd("check_ar_order")
    case.cmd("check_idle")
    case.write(C.IRQ_STATUS, 0x1F)
    engine.irq_status = 0


def trailing_fills(run):
    """Fills after the last one that a lookup uses, which no lookup waits for."""
    used = M.rcache.fills_used(run)
    first = len(used)
    while first > 0 and not used[first - 1]:
        first -= 1
    if first == len(used):
        raise AssertionError("the grid leaves no unused prefetch at the end of the job")
    return list(range(first, len(used)))


def gen_late_halt(test, build, rng, hold=6000):
    """The trailing unused prefetches are answered after DRAIN_TIMEOUT.

    The output is complete, so the wait is a drain: it times out, the record is
    aborted and the engine halts. The late beats then count as protocol errors.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    job = C.make_job(rng, build, 333, 24, 32, rectify=1, grid="lifted", base=0x1000_0000)
    C.add_job(case, job)
    C.compute(case, job)
    run = M.rcache.camera_runs(job.params, job.result.coords)[0]
    fills = trailing_fills(run)
    case.comment("fills %s of the left camera held %d cycles past the last B" % (fills, hold))
    case.memory_file()
    case.expect_file("expect.txt", [job])
    case.reads_file("reads.txt", [job])
    case.ar_order_file("ar_order.txt", job)
    for line in [("latency", 40, 80), ("reorder", 1)]:
        case.cmd(*line)
    for (addr, nbytes), fill in zip(run.requests, run.request_fill):
        if fill in fills:
            case.cmd("hold_rd", addr + 8, addr + nbytes - 9, hold)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, job.params)
    engine.submit(job.params)
    case.cmd("submit")
    case.cmd("wait_status", 0x5, 0x4, C.job_timeout(job.params, build) + hold)
    case.cmd("mark")
    engine.cache_fills(job.result.stats["misses"])
    engine.halt()
    case.cmd("record", engine.read_completion(), C.ALL, 0x1000)
    case.read(C.STATUS, engine.status)
    case.read(C.IRQ_STATUS, engine.irq_status)
    case.read(C.CNT_DONE, engine.cnt_done)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.read(C.CNT_MISSES, engine.cnt_misses)
    case.cmd("submit")
    case.read(C.REFUSE, 1 << 4, 1 << 4)
    case.comment("the held reads come back while halted")
    case.cmd("wait", hold)
    case.cmd("check_counter", C.CNT_PROT_ERR, "since")
    case.cmd("read_ge", C.CNT_PROT_ERR, 1)
    case.cmd("check_output")
    case.cmd("check_idle")
    case.cmd("reset", 4)
    case.read(C.STATUS, 0)
    return case


def gen_late_prefetch(test, build, rng, hold=1500):
    """A prefetch that no lookup uses is answered 1,500 cycles after the last B.

    The job must wait for it before its record, and the next job must be exact.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    job = C.make_job(rng, build, 333, 24, 32, rectify=1, grid="lifted", base=0x1000_0000)
    after = C.make_job(rng, build, 200, 16, 32, rectify=1, grid="radial", base=0x3000_0000)
    for each in (job, after):
        C.add_job(case, each)
        C.compute(case, each)
    run = M.rcache.camera_runs(job.params, job.result.coords)[0]
    trailing = trailing_fills(run)[0]
    late = [request for request, fill in zip(run.requests, run.request_fill) if fill == trailing]
    case.comment("fill %d of the left camera, strip %s, allocated at coordinate %d of %d" %
                 ((trailing,) + (run.fills[trailing][:2], run.fill_coord[trailing],
                                 len(run.reads))))
    case.memory_file()
    for line in [("latency", 40, 80), ("reorder", 1)]:
        case.cmd(*line)
    for addr, nbytes in late:
        # the interior only, because the row's first and last beats can belong to neighbours
        case.cmd("hold_rd", addr + 8, addr + nbytes - 9, hold)
    case.write(C.IRQ_ENABLE, 0x1F)
    next_job(case, engine, build, job, checks=[("check_late",)])
    case.comment("the next job is bit-exact")
    next_job(case, engine, build, after)
    return case


def gen_thrash(test, build, rng, w, h, d, ratio=4, **extra):
    """A warp whose rows cross more strips than the cache holds; fills are counted exactly."""
    job = C.make_job(rng, build, w, h, d, rectify=1, **extra)
    case = C.single_job_case(test.test_id, build, job, memory=STRESS)
    p = job.params
    bpp = 2 if p.pix12 else 1
    strips = 2 * sum(M.rcache.bands(c, h) for c in range(-(-w * bpp // 128)))
    misses = job.result.stats["misses"]
    if misses < ratio * strips:
        raise AssertionError("the warp does not thrash: %d fills for %d strips" %
                             (misses, strips))
    case.lines.insert(0, "# %d strip fills for the %d strips of both images" % (misses, strips))
    return case


def gen_odd_strides(test, build, rng, w=320, h=24, d=32, strides=(333, 336)):
    """Strip rows at odd and even strides that span 17 beats and cross 4 KiB.

    The generator checks that both cameras have strip rows split at 16 beats
    and at a 4 KiB boundary, so the case cannot lose what it is for.
    """
    job = C.make_job(rng, build, w, h, d, rectify=1, grid="radial", odd=False)
    job.params = C.replace(job.params, left_stride=strides[0], right_stride=strides[1],
                           left_addr=0x1400_0000 + int(rng.integers(0, 0x1000)),
                           right_addr=0x1500_0000 + int(rng.integers(0, 0x1000)))
    case = C.single_job_case(test.test_id, build, job, memory=RANDOM_LATENCY)
    runs = M.rcache.camera_runs(job.params, job.result.coords)
    for camera, run in enumerate(runs):
        split = [M.rcache.bursts(a, n) for a, n in run.requests]
        long_rows = sum(1 for b in split if len(b) > 1 and sum(n for _, n in b) > 16)
        page = sum(1 for a, n in run.requests if a >> 12 != (a + n - 1) >> 12)
        if not long_rows or not page:
            raise AssertionError("camera %d: %d strip rows over 16 beats, %d across 4 KiB" %
                                 (camera, long_rows, page))
        case.lines.insert(0, "# camera %d, stride %d: %d strip rows over 16 beats, %d across 4 KiB"
                          % (camera, strides[camera], long_rows, page))
    return case


def gen_top_plane(test, build, rng, w, h, d, plane, **extra):
    """One plane moved so that its last byte is 0xFFFFFFFF, the job bit-exact."""
    job = C.make_job(rng, build, w, h, d, **extra)
    job.params = C.replace(job.params, **{plane + "_addr": C.top_address(job.params, plane)})
    rows = C.plane_rows(job.params, plane)
    assert rows[-1][0] + rows[-1][1] == 1 << 32
    case = C.single_job_case(test.test_id, build, job, memory=RANDOM_LATENCY)
    if job.params.rectify and plane in ("left", "right"):
        runs = M.rcache.job_runs(job.params, job.result.coords, build)
        camera = ("left", "right").index(plane)
        if not any(a + n == 1 << 32 for _, run in runs for a, n in run[camera].requests):
            raise AssertionError("no strip fill of the %s camera reads its last byte" % plane)
    case.lines.insert(0, "# %s plane at %08x, last row at %08x" % (plane, rows[0][0], rows[-1][0]))
    return case


def gen_overlap(test, build, rng, w, h, d, onto, offset, **extra):
    """The confidence plane placed at an offset from another plane of the job.

    The job must end done with its record and every byte of both output planes
    written once. Bytes whose contents the overlap leaves undefined are not
    compared, and the generator checks that some are and, for an overlap of the
    two output planes, that others are still compared.
    """
    job = C.make_job(rng, build, w, h, d, **extra)
    job.params = C.replace(job.params, conf_addr=getattr(job.params, onto + "_addr") + offset)
    case = C.single_job_case(test.test_id, build, job, memory=RANDOM_LATENCY)
    runs = C.undefined_runs(job.params)
    undefined = {name: sum(n for _, n in runs[name]) for name in runs}
    total = {"disp": 2 * w * h, "conf": w * h}
    if not undefined["conf"] or (onto == "disp" and undefined["disp"] == total["disp"]):
        raise AssertionError("overlap leaves %r of %r bytes undefined" % (undefined, total))
    for name in ("disp", "conf"):
        case.lines.insert(0, "# %s plane: %d of %d bytes undefined" %
                          (name, undefined[name], total[name]))
    return case


def gen_abort_idle(test, build, rng):
    """Abort with nothing running, and SUBMIT together with ABORT."""
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    base = C.make_job(rng, build, 64, 8, 32).params
    case.write(C.IRQ_ENABLE, 0x1F)
    engine.write(C.IRQ_ENABLE, 0x1F)
    case.write(C.CMD, 0x2)
    engine.write(C.CMD, 0x2)
    case.read(C.STATUS, engine.status)
    case.read(C.IRQ_STATUS, engine.irq_status)
    case.write(C.IRQ_STATUS, 0x2)
    engine.write(C.IRQ_STATUS, 0x2)
    C.program(case, base)
    for offset, value in base.registers():
        engine.write(offset, value)
    case.write(C.CMD, 0x3)
    engine.write(C.CMD, 0x3)
    case.read(C.REFUSE, engine.refuse)
    case.read(C.SUBMIT_TAG, engine.submit_tag)
    case.read(C.STATUS, engine.status)
    case.read(C.IRQ_STATUS, engine.irq_status)
    case.read(C.COMPLETION, 0)
    case.read(C.CNT_ABORTED, 0)
    case.cmd("check_idle")
    return case


# BUS ERRORS AND ILLEGAL RESPONSES

def error_case(test, build, rng, setup, status, queued):
    """A job ended by an injected response, and a second job that must be bit-exact.

    With queued the second job is submitted before the error and must not be affected;
    otherwise it follows the first record, and no burst may start after the error.
    """
    case = C.Case(test.test_id, build)
    faulty = C.make_job(rng, build, 333, 16, 32, base=0x1000_0000)
    second = C.make_job(rng, build, 100, 10, 32, base=0x2000_0000)
    for job in (faulty, second):
        C.add_job(case, job)
    C.compute(case, second)
    case.memory_file()
    case.expect_file("expect.txt", [second], partial=[faulty])
    case.reads_file("reads.txt", [second], partial=[faulty])
    for line in RANDOM_LATENCY:
        case.cmd(*line)
    setup(case, faulty.params)
    case.write(C.IRQ_ENABLE, 0x1F)
    if not queued:
        case.cmd("stop_check", 6)
    C.program(case, faulty.params)
    case.cmd("submit")
    if queued:
        C.program(case, second.params)
        case.cmd("submit")
    case.cmd("wait_irq", C.job_timeout(faulty.params, build))
    case.cmd("record", C.record_value(0, status), C.ALL, 0x1000)
    case.read(C.IRQ_STATUS, 0x5, 0x5)
    if not queued:
        case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
        case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
        case.cmd("check_idle")
        case.cmd("stop_check", 0)
        C.program(case, second.params)
        case.cmd("submit")
    case.write(C.IRQ_STATUS, 0x1F)
    case.cmd("wait_status", 0x71, 0x00, C.job_timeout(second.params, build))
    case.cmd("record", C.record_value(1, C.DONE), C.ALL, 0x1000)
    case.read(C.CNT_DONE, 1)
    case.read(C.CNT_ABORTED, 0)
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


def gen_bus_error(test, build, rng, channel="rd", resp=C.RESP_SLVERR, queued=False):
    """An error range inside one plane of the first job."""
    def setup(case, p):
        if channel == "rd":
            lo = p.right_addr + 6 * p.right_stride
            hi = lo + p.right_stride
        else:
            lo = p.disp_addr + 3 * p.disp_stride
            hi = lo + 2 * p.width
        case.cmd("err_range", channel, lo, hi, resp)
    return error_case(test, build, rng, setup, C.BUS_ERROR, queued)


def gen_protocol_error(test, build, rng, fault="unknown_rid", at=10, queued=False):
    def setup(case, p):
        case.cmd("fault", C.FAULTS[fault], at)
    return error_case(test, build, rng, setup, C.PROT_ERROR, queued)


def gen_halt(test, build, rng, fault="lose_r"):
    """A lost response, then ABORT: the drain times out and the engine halts until reset."""
    case = C.Case(test.test_id, build)
    job = C.make_job(rng, build, 333, 16, 32, base=0x1000_0000)
    C.add_job(case, job)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[job])
    case.reads_file("reads.txt", [], partial=[job])
    for line in RANDOM_LATENCY:
        case.cmd(*line)
    case.cmd("fault", C.FAULTS[fault], 6)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, job.params)
    case.cmd("submit")
    case.cmd("wait", 20000)
    case.cmd("abort")
    case.cmd("wait_status", 0x7, 0x4, 20000)
    case.cmd("record", C.record_value(0, C.ABORTED), C.ALL, 0x1000)
    case.read(C.IRQ_STATUS, 0x13, 0x13)
    case.cmd("submit")
    case.read(C.REFUSE, 1 << 4, 1 << 4)
    case.read(C.SUBMIT_TAG, 0x000)
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("reset", 4)
    case.read(C.STATUS, 0)
    return case


# ABORT AGAINST A JOB'S LAST RESPONSES
# A first run from reset finds the edge of the job's last B or of its error
# response, counted from the SUBMIT. Every later run repeats the job from reset
# with the ABORT's access phase placed at one offset from that edge. The memory
# answers at fixed latencies, in order and without back-pressure, so each run
# repeats the first up to the ABORT, and check_anchor fails any run where the
# edge moved or the ABORT missed its cycle.

def race_run(case, build, job, offset, anchor, fault, timeout):
    """One run of the job from reset: without an ABORT (offset None), which sets the
    anchor, or with the ABORT at that offset from it."""
    p = job.params
    engine = M.Engine(build)
    ends_done = anchor == "last_b" and (offset is None or offset >= 0)
    case.cmd("reset", 4)
    if ends_done:
        case.expect_file("expect.txt", [job])
    else:
        case.expect_file("partial.txt", [], partial=[job])
    case.reads_file("reads.txt", [job])
    if fault:
        case.cmd("fault_next", C.FAULTS[fault[0]], fault[1])
        case.cmd("stop_check", 6)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, p)
    engine.submit(p)
    case.cmd("submit")

    # order of the ABORT and the job's end at the ports
    if offset is not None and offset < 0:
        case.cmd("abort_anchor", "-%x" % -offset)
        engine.abort()
    elif offset is not None:
        case.cmd("abort_anchor", "%x" % offset)
    if anchor == "last_b":
        if engine.running is not None:
            engine.job_end(C.DONE, removed=job.result.stats["speckle"])
    else:
        engine.responses(bus=1)
    if offset is not None and offset >= 0:
        engine.abort()

    case.cmd("record", engine.read_completion(), C.ALL, timeout)
    case.cmd("wait_status", 0x73, 0x00, 20_000)
    if offset is None:
        case.cmd("anchor", anchor)
    else:
        case.cmd("check_anchor")
    case.read(C.STATUS, engine.status)
    case.read(C.IRQ_STATUS, engine.irq_status)
    case.read(C.CNT_DONE, engine.cnt_done)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.read(C.CNT_BUS_ERR, engine.cnt_bus_err)
    case.read(C.CNT_PROT_ERR, engine.cnt_prot_err)
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("check_output" if ends_done else "check_partial")
    case.cmd("check_idle")
    if fault:
        case.cmd("stop_check", 0)


def gen_abort_race(test, build, rng, offsets, anchor="last_b", latency=(30, 12), fault=None):
    case = C.Case(test.test_id, build)
    job = C.make_job(rng, build, 64, 8, 32, window=5, odd=False)
    C.add_job(case, job)
    C.compute(case, job)
    case.memory_file()
    for line in [("latency", latency[0], latency[0]), ("b_latency", latency[1], latency[1]),
                 ("reorder", 0)]:
        case.cmd(*line)
    timeout = C.job_timeout(job.params, build)
    case.comment("first run, which finds the %s edge" % anchor)
    race_run(case, build, job, None, anchor, fault, timeout)
    for offset in offsets:
        case.comment("ABORT access phase %d cycles from the %s" % (offset, anchor))
        race_run(case, build, job, offset, anchor, fault, timeout)
    return case


# STRAY RESPONSES WHILE IDLE

def gen_idle_strays(test, build, rng, strays, together=False, gap=0):
    """Responses on IDs with no burst outstanding, before any job has run: each one
    counts once in CNT_PROT_ERR, raises no interrupt, and the next job is exact.
    With a gap, each stray is followed by that many idle cycles."""
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    job = C.make_job(rng, build, 64, 8, 32, window=5)
    C.add_job(case, job)
    C.compute(case, job)
    case.memory_file()
    for line in RANDOM_LATENCY:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    case.read(C.STATUS, 0)
    for channel, ident in strays:
        case.cmd("stray", channel, ident)
        engine.responses(prot=1)
        if gap:
            case.cmd("wait", gap)
    case.cmd("strays_taken", 100, int(together))
    for _ in range(2):
        case.cmd("wait", 100)
        case.read(C.CNT_PROT_ERR, engine.cnt_prot_err)
        case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
        case.read(C.IRQ_STATUS, engine.irq_status)
        case.read(C.STATUS, engine.status)
        case.read(C.COMPLETION, 0)
    case.comment("the next job is exact")
    next_job(case, engine, build, job, checks=[("read", C.IRQ_STATUS, 1 << 0, C.ALL)])
    case.read(C.CNT_PROT_ERR, engine.cnt_prot_err)
    return case


# SECDED INJECTION

RAM_CLASSES = ["cache", "pixline", "desc", "path", "grid", "median"]


def secded_code_width(data_bits):
    """Stored bits of a SECDED word: data, Hamming check bits and the overall parity."""
    check = 1
    while (1 << check) < data_bits + check + 1:
        check += 1
    return data_bits + check + 1


def secded_site(ram, build, params, rng, row=None, camera=None, coords=None, rewritten=False):
    """(site, flip, data bits) of one word written in a chosen row, by default the middle one.

    In cache mode the word is one written by a fill in the middle half of the
    camera's writes (with rewritten, one that a later fill writes again), and
    the grid node is drawn from the whole grid.
    """
    w, h = params.width, params.height
    row = h // 2 if row is None else row
    drawn = int(rng.integers(0, 2))
    camera = drawn if camera is None else camera
    side = "lr"[camera]
    if ram == "cache" and params.rectify:
        run = M.rcache.simulate(coords[..., 2 * camera], coords[..., 2 * camera + 1], w, h,
                                params.pix12, 0, 0, detail=True)
        count = len(run.writes)
        start = int(rng.integers(count // 4, 3 * count // 4))
        for index in list(range(start, count)) + list(range(start)):
            bank, address = run.writes[index]
            writes = run.writes[:index + 1].count((bank, address))
            if rewritten and run.writes[index + 1:].count((bank, address)) == 0:
                continue
            if R.cache_word_reads(run, camera, bank, address, writes, w):
                flip = R.Flip(R.CLASS_CACHE, (camera, bank), address, writes, 0)
                return "cache_%s%d" % (side, bank), flip, 64
        raise AssertionError("no cache word is read after its write")
    if ram == "cache":
        words = -(-(2 * w if params.pix12 else w) // 8)
        n = row * words + int(rng.integers(0, words))
        flip = R.stream_flip(camera, n)
        return "cache_%s%d" % (side, n % R.CACHE_BANKS), flip, 64
    if ram == "grid":
        i = int(rng.integers(0, params.nx))
        j = int(rng.integers(0, params.ny))
        return "grid", R.grid_flip(i, j, build), 64
    if ram == "pixline":
        line = row % R.CENSUS_LINES
        word = int(rng.integers(0, w // R.CENSUS_LANES))
        flip = R.Flip(R.CLASS_PIXLINE, (camera, line), word, row // R.CENSUS_LINES + 1, 0)
        return "pix_%s%d" % (side, line), flip, 4 * 13
    if ram == "desc":
        line = row % R.COST_LINES
        flip = R.Flip(R.CLASS_DESC, (camera, line), int(rng.integers(0, w)), row // R.COST_LINES + 1, 0)
        return "desc_%s%d" % (side, line), flip, 111 if camera == 0 else 63
    if ram == "path":
        names = {1: "upleft", 2: "up", 3: "upright"}
        path = int(rng.integers(1, 4))
        column = int(rng.integers(1, w - 1))
        group = int(rng.integers(0, params.ndisp // build.lanes))
        max_g = build.max_disp // build.lanes
        bank = column % 2
        flip = R.Flip(R.CLASS_PATH, (path, bank), (column >> 1) * max_g + group, row, 0)
        return "path_%s%d" % (names[path], bank), flip, 8 * build.lanes
    if ram == "median":
        flip = R.Flip(R.CLASS_MEDIAN, None, int(rng.integers(0, w)), row + 1, 0)
        return "median", flip, 40
    raise NotImplementedError("class %s has no flip site" % ram)


def gen_secded(test, build, rng, ram="path", flips=1, row=None, window=1, pix12=0,
               camera=None, rectify=0, grid="radial", size=None, rewritten=False):
    """One flip armed before SUBMIT on a word written mid-frame; the model gets its damage.

    Grid rows exist only with rectify, so the grid class always runs rectified.
    """
    w = int(rng.integers(64, 101))
    h = int(rng.integers(12, 17))
    if size is not None:
        w, h = size
    rectify = 1 if ram == "grid" else rectify
    job = C.make_job(rng, build, w, h, 32, window=window, pix12=pix12, base=0x1000_0000,
                     rectify=rectify, grid=grid)
    scratch = C.Case(test.test_id, build)
    C.add_job(scratch, job)
    coords = R.job_coords(job.params, scratch.mem) if rectify else None
    site, flip, data_bits = secded_site(ram, build, job.params, rng, row, camera, coords,
                                        rewritten)
    stored = secded_code_width(data_bits)
    bits = sorted(int(b) for b in rng.choice(stored, flips, replace=False))
    flip.mask = R.bit_mask(bits)
    job.inject = R.inject([flip], job.params, build, scratch.mem)
    corr, uncorr = R.counts(job.inject)

    clean = M.run_job(job.params, scratch.mem.copy(), build, write=False)
    damaged = M.run_job(job.params, scratch.mem.copy(), build, inject=job.inject, write=False)
    if flips == 1:
        assert sum(corr) >= 1 and not any(uncorr), (corr, uncorr)
        assert np.array_equal(damaged.disp, clean.disp)
        assert np.array_equal(damaged.conf, clean.conf)
    else:
        assert sum(uncorr) >= 1 and not any(corr), (corr, uncorr)
        assert damaged.memerr_bit.any(), "the flip leaves no flag"

    case = C.single_job_case(test.test_id, build, job, memory=RANDOM_LATENCY)
    at = case.lines.index("submit")
    case.lines[at:at] = [
        "# %s word %x after %d writes, bits %s: corr %s uncorr %s, %d flagged pixels" %
        (site, flip.address, flip.writes, bits, corr, uncorr,
         int(damaged.memerr_bit.sum())),
        "flip %s %x %x %s" % (site, flip.address, flip.writes, " ".join("%x" % b for b in bits))]
    return case



def instance_flips(ram, build, params, rng):
    """(site, flip, data bits) of one word near the middle row in every RAM of a class."""
    w, h = params.width, params.height
    middle = h // 2
    names = {1: "upleft", 2: "up", 3: "upright"}
    out = []
    for camera, side in enumerate("lr"):
        if ram == "cache":
            words = -(-(2 * w if params.pix12 else w) // 8)
            for bank in range(R.CACHE_BANKS):
                start = middle * words + int(rng.integers(0, words - R.CACHE_BANKS))
                n = start + (bank - start) % R.CACHE_BANKS
                out.append(("cache_%s%d" % (side, bank), R.stream_flip(camera, n), 64))
        elif ram == "pixline":
            for row in range(middle - 3, middle + 3):
                line = row % R.CENSUS_LINES
                word = int(rng.integers(0, w // R.CENSUS_LANES))
                flip = R.Flip(R.CLASS_PIXLINE, (camera, line), word, row // R.CENSUS_LINES + 1, 0)
                out.append(("pix_%s%d" % (side, line), flip, 4 * 13))
        elif ram == "desc":
            for row in range(middle - 2, middle + 2):
                line = row % R.COST_LINES
                flip = R.Flip(R.CLASS_DESC, (camera, line), int(rng.integers(0, w)),
                              row // R.COST_LINES + 1, 0)
                out.append(("desc_%s%d" % (side, line), flip, 111 if camera == 0 else 63))
    if ram == "path":
        max_g = build.max_disp // build.lanes
        for path in (1, 2, 3):
            for bank in (0, 1):
                column = 2 * int(rng.integers(1, (w - 2) // 2)) + bank
                group = int(rng.integers(0, params.ndisp // build.lanes))
                flip = R.Flip(R.CLASS_PATH, (path, bank), (column >> 1) * max_g + group,
                              middle, 0)
                out.append(("path_%s%d" % (names[path], bank), flip, 8 * build.lanes))
    return out


def gen_secded_every(test, build, rng, ram="path", flips=1):
    """One flip in a word of every RAM of a class, all armed before SUBMIT.

    Each flip must be read at least once in the model, so no RAM of the class
    goes unchecked, and the counters sum over the RAMs.
    """
    w = int(rng.integers(64, 101))
    h = int(rng.integers(12, 17))
    job = C.make_job(rng, build, w, h, 32, base=0x1000_0000)
    scratch = C.Case(test.test_id, build)
    C.add_job(scratch, job)
    armed = []
    lines = []
    for site, flip, data_bits in instance_flips(ram, build, job.params, rng):
        bits = sorted(int(b) for b in rng.choice(secded_code_width(data_bits), flips,
                                                 replace=False))
        flip.mask = R.bit_mask(bits)
        corr, uncorr = R.counts(R.inject([flip], job.params, build, scratch.mem))
        if sum(corr) + sum(uncorr) == 0:
            raise AssertionError("%s word %x is never read" % (site, flip.address))
        armed.append(flip)
        lines.append("flip %s %x %x %s" % (site, flip.address, flip.writes,
                                           " ".join("%x" % b for b in bits)))
    job.inject = R.inject(armed, job.params, build, scratch.mem)
    corr, uncorr = R.counts(job.inject)

    clean = M.run_job(job.params, scratch.mem.copy(), build, write=False)
    damaged = M.run_job(job.params, scratch.mem.copy(), build, inject=job.inject, write=False)
    if flips == 1:
        assert sum(corr) >= len(armed) and not any(uncorr), (corr, uncorr)
        assert np.array_equal(damaged.disp, clean.disp)
        assert np.array_equal(damaged.conf, clean.conf)
    else:
        assert sum(uncorr) >= len(armed) and not any(corr), (corr, uncorr)
        assert damaged.memerr_bit.any(), "the flips leave no flag"

    case = C.single_job_case(test.test_id, build, job, memory=RANDOM_LATENCY)
    at = case.lines.index("submit")
    case.lines[at:at] = ["# %d RAMs of class %s: corr %s uncorr %s, %d flagged pixels" %
                         (len(armed), ram, corr, uncorr, int(damaged.memerr_bit.sum()))] + lines
    return case

# ACCURACY

def gen_accuracy(test, build, rng, scene="terrain_320_8", limits=None, window=5, spk_size=0,
                 spk_diff=0):
    """Bit-exact run on a synthetic scene; the model's output must meet the accuracy figures.

    With the speckle filter on, the figures are those of the filtered plane, in
    which a removed pixel counts as invalid.
    """
    import sys
    sys.path.insert(0, str(C.ROOT / "dv" / "tests" / "cases"))
    import gen_scenes
    entry = [e for e in gen_scenes.SCENES if e[0] == scene][0]
    data = gen_scenes.make_scene(*entry[1:])
    h, w = data["left"].shape
    bits = int(data["bits"])
    rectify = int(data["rectify"])
    job = C.make_job(rng, build, w, h, 64, window=window, pix12=int(bits == 12),
                     rectify=rectify, p1=8, p2=96, thresh=2 if bits == 8 else 32, ratio=5,
                     odd=False, spk_size=spk_size, spk_diff=spk_diff)
    job.left = data["left"].astype(np.int64)
    job.right = data["right"].astype(np.int64)
    job.grid = data["grid"]
    case = C.single_job_case(test.test_id, build, job, memory=RANDOM_LATENCY)
    disp = job.result.disp
    valid = disp != 0xFFFF
    keep = ~data["occluded"]
    err = np.abs(disp.astype(np.float64) / 16 - data["gt"])
    density = valid[keep].mean()
    within = (err[keep & valid] <= 1.0).mean()
    rms = float(np.sqrt(np.mean(err[keep & valid] ** 2)))
    case.comment("model output: density %.4f, within 1 px %.4f, RMS %.4f, %d pixels removed" %
                 (density, within, rms, job.result.stats["speckle"]))
    failed = []
    if limits.get("density") and density < limits["density"]:
        failed.append("density %.3f < %.2f" % (density, limits["density"]))
    if limits.get("within") and within < limits["within"]:
        failed.append("within 1 px %.3f < %.2f" % (within, limits["within"]))
    if limits.get("rms") and rms > limits["rms"]:
        failed.append("subpixel RMS %.3f > %.2f" % (rms, limits["rms"]))
    if failed:
        raise AssertionError("accuracy target missed: " + ", ".join(failed))
    return case


# POWER
# The activity window of a power case opens at a fixed cycle, so that the
# simulator can be told its start before the run, and closes at the end.
POWER_START = 0x400


def gen_power_job(test, build, rng, w, h, d, rectify=0, grid="identity", spk_size=0,
                  spk_diff=0):
    """One job under the throughput memory settings, submitted as the window opens."""
    job = C.make_job(rng, build, w, h, d, rectify=rectify, odd=False, grid=grid,
                     spk_size=spk_size, spk_diff=spk_diff)
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    C.add_job(case, job)
    C.compute(case, job)
    case.memory_file()
    case.expect_file("expect.txt", [job])
    case.reads_file("reads.txt", [job])
    for line in THROUGHPUT:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1)
    C.program(case, job.params)
    ok, tag, bits = engine.submit(job.params)
    assert ok, bits
    case.cmd("start_at", POWER_START)
    case.cmd("submit")
    case.cmd("wait_irq", C.job_timeout(job.params, build))
    case.cmd("show", C.CNT_CYCLES)
    engine.job_end(C.DONE, removed=job.result.stats["speckle"])
    case.cmd("record", engine.read_completion(), C.ALL, 0x1000)
    case.cmd("check_output")
    C.check_removed(case, job)
    case.cmd("check_idle")
    return case


def gen_power_idle(test, build, rng, cycles=0x1000):
    """The engine out of reset with the queue empty and both buses at rest."""
    case = C.Case(test.test_id, build)
    case.read(C.STATUS, 0)
    case.cmd("start_at", POWER_START)
    case.cmd("wait", cycles)
    case.cmd("check_idle")
    return case


# APB PORT TIMING

def gen_apb_port(test, build, rng, steps=400):
    """Random back-to-back transfers against the register-level model, then resets.

    Most transfers follow one another with no idle cycle, a write is mostly read
    back at once, and errors, read-only writes and commands fall between them. Idle
    cycles carry random address, data and strobes with PSEL low. Each reset is
    followed by an access in its first cycle.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    rw = sorted(FIELD_MASKS) + [C.IRQ_ENABLE]
    mapped = [C.ID, C.VERSION, C.BUILD, C.BUILD_SPK, C.CMD, C.SUBMIT_TAG, C.STATUS, C.REFUSE,
              C.COMPLETION, C.IRQ_STATUS, C.IRQ_ENABLE] + sorted(FIELD_MASKS) + COUNTERS
    misaligned = [int(a) + int(rng.integers(1, 4)) for a in mapped]

    def expected(offset):
        value, err = engine.read(offset)
        return value & FIELD_MASKS.get(offset, 0xFFFFFFFF), err

    def read(offset):
        value, err = expected(offset)
        if err:
            case.cmd("read_err", offset)
        else:
            case.read(offset, value)

    def write(offset, value, strobe=0xF):
        err = engine.write(offset, value, strobe)
        case.cmd("write_err" if err else "write", offset, value, strobe)

    def pick(options):
        return options[int(rng.integers(0, len(options)))]

    case.comment("random transfers, mostly back to back")
    for _ in range(steps):
        kind = float(rng.random())
        if kind < 0.30:
            offset = pick(rw)
            strobe = 0xF if rng.random() < 0.5 else int(rng.integers(1, 15))
            write(offset, int(rng.integers(0, 1 << 32)), strobe)
            read(offset)
        elif kind < 0.45:
            read(pick(rw))
        elif kind < 0.55:
            offset = pick(UNMAPPED + misaligned)
            if rng.random() < 0.5:
                read(offset)
            else:
                write(offset, int(rng.integers(0, 1 << 32)))
                read(offset & ~3 if (offset & ~3) in mapped and (offset & ~3) != C.COMPLETION
                     else C.STATUS)
        elif kind < 0.65:
            offset = pick(READ_ONLY)
            write(offset, int(rng.integers(0, 1 << 32)))
            read(offset if offset != C.COMPLETION else C.STATUS)
        elif kind < 0.75:
            command = int(rng.integers(1, 8))
            if command & 1 and not M.validate(engine.descriptor(), build):
                command &= ~1  # an accepted SUBMIT would start a job
            write(C.CMD, command)
            read(pick([C.REFUSE, C.SUBMIT_TAG, C.IRQ_STATUS, C.STATUS, C.CMD]))
        elif kind < 0.85:
            offset = pick([C.REFUSE, C.IRQ_STATUS])
            write(offset, int(rng.integers(0, 1 << 32)), pick([0x1, 0xF, 0x5]))
            read(offset)
        else:
            read(pick(mapped))
        if rng.random() < 0.2:
            case.cmd("idle", int(rng.integers(1, 4)))

    case.comment("an access in the first cycle after each reset")
    firsts = [("write_err", C.ID), ("read_err", 0x069), ("write", 0x068), ("write", C.CMD),
              ("read", C.COMPLETION), ("write_err", C.COMPLETION), ("write", C.IRQ_ENABLE)]
    for kind, offset in firsts:
        case.cmd("reset", int(rng.integers(1, 6)))
        engine.reset()
        if kind == "write" and offset == C.CMD:
            write(C.CMD, 0x3)
        elif kind.startswith("write"):
            write(offset, int(rng.integers(0, 1 << 32)))
        else:
            read(offset)
        for check in (offset & ~3, C.STATUS, C.REFUSE, C.IRQ_STATUS, C.SUBMIT_TAG):
            if check != C.COMPLETION:
                read(check)
    case.cmd("check_idle")
    return case


def gen_apb_records(test, build, rng):
    """Records read by COMPLETION polls with no or few idle cycles between them.

    Jobs of slightly different sizes end at every phase of the polling, so a record
    arrives in setup and in access phases. Each must be returned exactly once, in
    order, and every other read returns 0.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    widths = (64, 65, 67, 70, 71, 73, 76)
    jobs = [C.make_job(rng, build, w, 8, 32, base=0x1000_0000 + 0x0100_0000 * k)
            for k, w in enumerate(widths)]
    for job in jobs:
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("expect.txt", jobs)
    case.reads_file("reads.txt", jobs)
    for line in RANDOM_LATENCY:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    case.comment("one job at a time, polled with 0, 1 and 2 idle cycles between reads")
    for k, job in enumerate(jobs[:3]):
        C.program(case, job.params)
        engine.submit(job.params)
        case.cmd("submit")
        engine.job_end(C.DONE)
        if k == 0:
            case.comment("a write to COMPLETION with a record waiting removes nothing")
            case.cmd("wait_status", 0xF01, 0x100, C.job_timeout(job.params, build))
            case.cmd("write_err", C.COMPLETION, 0xFFFFFFFF)
            case.read(C.STATUS, engine.status)
        case.cmd("poll_record", engine.read_completion(), C.ALL,
                 C.job_timeout(job.params, build), k)
        case.read(C.COMPLETION, 0)
        case.read(C.STATUS, engine.status)
    case.comment("four jobs queued back to back, their records polled as they arrive")
    for job in jobs[3:]:
        C.program(case, job.params)
        ok, tag, _ = engine.submit(job.params)
        assert ok
        case.cmd("submit")
        case.read(C.SUBMIT_TAG, 0x100 | tag)
    for k, job in enumerate(jobs[3:]):
        engine.job_end(C.DONE)
        case.cmd("poll_record", engine.read_completion(), C.ALL,
                 C.job_timeout(job.params, build), k % 2)
    case.read(C.COMPLETION, 0)
    case.read(C.STATUS, 0)
    case.read(C.CNT_DONE, len(jobs))
    case.read(C.IRQ_STATUS, engine.irq_status)
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


# COUNTERS AT JOB END

def gen_cycles(test, build, rng, long_size=(333, 128)):
    """CNT_CYCLES against the RUNNING window of jobs from a few thousand cycles to
    several carries of a 16-bit half, read during, at and after each end, and a
    CMD.CLEAR_COUNTERS early in one job and in the middle of another."""
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    short = C.make_job(rng, build, 64, 8, 32, base=0x1000_0000)
    long = C.make_job(rng, build, *long_size, 128, base=0x2000_0000)
    lifted = C.make_job(rng, build, 200, 24, 32, rectify=1, grid="lifted", base=0x3000_0000)
    radial = C.make_job(rng, build, 200, 16, 64, rectify=1, grid="radial", base=0x4000_0000)
    middle = C.make_job(rng, build, 100, 16, 32, base=0x5000_0000)
    extra = [C.make_job(rng, build, 64 + k, 8, 32, base=0x6000_0000 + 0x0100_0000 * k)
             for k in range(3)]
    jobs = [short, long, lifted, radial, middle] + extra
    for job in jobs:
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("expect.txt", jobs)
    case.reads_file("reads.txt", jobs)
    case.write(C.IRQ_ENABLE, 0x1F)
    case.read(C.CNT_CYCLES, 0)

    def run(job, memory, gap, clear_at=0):
        for line in memory:
            case.cmd(*line)
        C.program(case, job.params)
        ok, _, bits = engine.submit(job.params)
        assert ok, bits
        timeout = C.job_timeout(job.params, build, job.result.stats["misses"])
        case.cmd("watch_job", timeout // 2, gap, clear_at)
        if clear_at:
            engine.clear_counters()
        engine.cache_fills(job.result.stats["misses"])
        engine.job_end(C.DONE)
        case.cmd("poll_record", engine.read_completion(), C.ALL, 0x1000, 0)
        C.check_counters(case, engine)
        case.cmd("check_cycles")
        case.cmd("idle", 1)
        case.cmd("check_cycles")
        case.cmd("wait", 50)
        case.cmd("check_cycles")
        case.cmd("read_ge", C.CNT_CYCLES, C.ideal_cycles(job.params, build))

    case.comment("short job, polled back to back")
    run(short, RANDOM_LATENCY, 0)
    case.comment("long job, one idle cycle between polls")
    run(long, RANDOM_LATENCY, 1)
    case.comment("rectified job with unused prefetches at its end, fast in-order memory")
    run(lifted, [("latency", 1, 4), ("reorder", 0)], 0)
    case.comment("counters cleared, then cleared again a few cycles into a rectified job")
    case.write(C.CMD, 0x4)
    engine.clear_counters()
    case.read(C.CNT_CYCLES, 0)
    C.check_counters(case, engine)
    # no strip fill can be allocated before the first grid row returns, 40 cycles on
    run(radial, RANDOM_LATENCY, 0, clear_at=1)
    case.comment("cleared in the middle of a job")
    run(middle, RANDOM_LATENCY, 0, clear_at=400)
    case.comment("short jobs polled at other periods narrow the difference to RUNNING")
    for k, job in enumerate(extra):
        run(job, RANDOM_LATENCY, 2 - k % 2)
    case.cmd("check_cycles_offset")
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


def gen_ecc_at_end(test, build, rng):
    """A double and then a single flip in a median line word of the last row, one job
    each, with a fast memory, so their counts and MEMERR come as late in the job as
    they can. Each job's counters are read right after its record."""
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    jobs = [C.make_job(rng, build, 130, 12, 32, base=0x1000_0000 + 0x1000_0000 * k)
            for k in range(2)]
    armed = []
    for job, count in zip(jobs, (2, 1)):
        p = job.params
        scratch = C.Case(test.test_id, build)
        C.add_job(scratch, job)
        flip = R.Flip(R.CLASS_MEDIAN, None, p.width - 1 - count, p.height, 0)
        bits = sorted(int(b) for b in rng.choice(secded_code_width(40), count, replace=False))
        flip.mask = R.bit_mask(bits)
        job.inject = R.inject([flip], p, build, scratch.mem)
        corr, uncorr = R.counts(job.inject)
        assert (corr if count == 1 else uncorr)[R.CLASS_MEDIAN] >= 1, (corr, uncorr)
        armed.append(("flip median %x %x %s" % (flip.address, flip.writes,
                                                " ".join("%x" % b for b in bits)),
                      corr, uncorr))
        C.add_job(case, job)
        C.compute(case, job)
    assert jobs[0].result.memerr_bit.any()
    case.memory_file()
    case.expect_file("expect.txt", jobs)
    case.reads_file("reads.txt", jobs)
    for line in [("latency", 1, 4), ("reorder", 0)]:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    for job, (flip, corr, uncorr) in zip(jobs, armed):
        p = job.params
        case.comment("median word of the last row: corr %s uncorr %s" % (corr, uncorr))
        case.lines.append(flip)
        C.program(case, p)
        engine.submit(p)
        case.cmd("submit")
        engine.ecc(job.result.stats["ecc_corr"], job.result.stats["ecc_uncorr"])
        engine.job_end(C.DONE)
        case.cmd("poll_record", engine.read_completion(), C.ALL, C.job_timeout(p, build), 0)
        C.check_counters(case, engine)
        case.read(C.IRQ_STATUS, engine.irq_status)
        case.write(C.IRQ_STATUS, 0x1F)
        engine.irq_status = 0
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


def gen_bus_error_at_end(test, build, rng):
    """SLVERR on every write of the last row of both planes, with a fast memory, so
    the error responses are the last of the job and its drain is short."""
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    job = C.make_job(rng, build, 130, 12, 32, base=0x1000_0000)
    second = C.make_job(rng, build, 64, 8, 32, base=0x2000_0000)
    for each in (job, second):
        C.add_job(case, each)
    C.compute(case, second)
    p = job.params
    case.memory_file()
    case.expect_file("expect.txt", [second], partial=[job])
    case.reads_file("reads.txt", [second], partial=[job])
    for line in [("latency", 1, 4), ("reorder", 0)]:
        case.cmd(*line)
    last_disp = p.disp_addr + (p.height - 1) * p.disp_stride
    last_conf = p.conf_addr + (p.height - 1) * p.conf_stride
    case.cmd("err_range", "wr", last_disp, last_disp + 2 * p.width, C.RESP_SLVERR)
    case.cmd("err_range", "wr", last_conf, last_conf + p.width, C.RESP_SLVERR)
    case.write(C.IRQ_ENABLE, 0x1F)
    case.cmd("stop_check", 6)
    C.program(case, p)
    engine.submit(p)
    case.cmd("submit")
    engine.job_end(C.BUS_ERROR)
    case.cmd("poll_record", engine.read_completion(), C.ALL, C.job_timeout(p, build), 0)
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.read(C.CNT_DONE, 0)
    case.read(C.IRQ_STATUS, 0x5, 0x5)
    case.cmd("check_idle")
    case.cmd("stop_check", 0)
    case.comment("the next job is exact")
    case.write(C.IRQ_STATUS, 0x1F)
    C.program(case, second.params)
    case.cmd("submit")
    case.cmd("poll_record", C.record_value(1, C.DONE), C.ALL,
             C.job_timeout(second.params, build), 1)
    case.read(C.CNT_DONE, 1)
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


# SPECKLE FILTER
# The top-level scenes are stereo pairs whose true disparity holds the shapes of
# one family of the speckle scene generator. The matcher and the median blur
# the shapes, so every generator measures the model's median plane and requires
# the feature that the test is for, drawing the pair again (up to SCENE_TRIES
# times) until the plane has it.
SCENE_TRIES = 12
FILTER_ON = dict(spk_size=100, spk_diff=16)


def speckle_module():
    import sys
    sys.path.insert(0, str(C.ROOT / "dv" / "tests" / "cases"))
    import gen_speckle
    return gen_speckle


def speckle_pair(job, family, rng, unit=2, rows=16, step=None):
    """Images of a speckle scene pair in place of a job's inputs, 8 or 12 bits."""
    p = job.params
    G = speckle_module()
    scene = G.pair(family, p.width, p.height, p.ndisp, rng, unit=unit,
                   bits=12 if p.pix12 else 8, size=max(p.spk_size, 1), rows=rows, step=step)
    job.left = scene["left"].astype(np.int64)
    job.right = scene["right"].astype(np.int64)


def region_features(median, size, diff, rows):
    """Regions of a post-median plane: their areas and heights and which are removed."""
    S = M.speckle
    labels = S.regions(median, diff)
    names, area, top, bottom = S.region_table(labels)
    height = bottom - top + 1
    removed = (area <= size) & (height <= rows)
    return dict(median=median, size=size, diff=diff, labels=labels, names=names, area=area,
                top=top, bottom=bottom, height=height, removed=removed,
                valid=int((median != 0xFFFF).sum()))


def merge_rows(f):
    """merges[k, y]: pieces of region k, separate in the rows above y, that row y joins.

    This is what a labeller that sees one row at a time meets: a comb of n
    prongs joined by a bar in row y has n - 1 merges in row y.
    """
    if "merges" in f:
        return f["merges"]
    S = M.speckle
    median, labels = f["median"], f["labels"]
    h = median.shape[0]
    slot = {int(n): k for k, n in enumerate(f["names"].tolist())}
    merges = np.zeros((len(f["names"]), h), np.int64)
    above = None
    for y in range(h):
        part = median.copy()
        part[y + 1:, :] = 0xFFFF
        now = S.regions(part, f["diff"])
        if above is not None:
            valid = above[:y] >= 0
            pairs = np.unique(np.stack([now[:y][valid], above[:y][valid]]), axis=1)
            joined, pieces = np.unique(pairs[0], return_counts=True)
            for label, count in zip(joined.tolist(), pieces.tolist()):
                if count > 1:
                    merges[slot[int(labels.flat[label])], y] += count - 1
        above = now
    f["merges"] = merges
    return merges


def feature_summary(f):
    removed = f["removed"]
    text = "%d regions, %d removed with %d pixels, %d single pixels" % (
        len(f["names"]), int(removed.sum()), int(f["area"][removed].sum()),
        int((f["area"] == 1).sum()))
    if "merges" in f and removed.any():
        text += ", at most %d pieces joined in one row of a removed region" % (
            int(f["merges"][removed].max()) + 1)
    return text


def speckle_scene_job(rng, build, w, h, d, family, require, unit=2, step=None,
                      tries=SCENE_TRIES, **extra):
    """A job on a speckle scene whose median plane passes require(features, params).

    require returns None when the plane has what the test needs, else the reason.
    """
    reason = None
    for _ in range(tries):
        job = C.make_job(rng, build, w, h, d, **extra)
        speckle_pair(job, family, rng, unit, build.spk_rows, step)
        scratch = C.Case("scratch", build)
        C.add_job(scratch, job)
        result = C.compute(scratch, job)
        p = job.params
        features = region_features(result.median, p.spk_size, p.spk_diff, build.spk_rows)
        reason = require(features, p)
        if reason is None:
            return job, features
    raise AssertionError("no %s scene in %d tries: %s" % (family, tries, reason))


# SCENE REQUIREMENTS

def needs_removals(count=1, fraction=0.0, kept=True):
    """At least count regions removed, holding a fraction of the pixels, and one kept."""
    def check(f, p):
        pixels = int(f["area"][f["removed"]].sum())
        total = f["labels"].size
        if f["removed"].sum() < count or pixels < fraction * total:
            return "%d regions and %d of %d pixels removed" % (int(f["removed"].sum()), pixels,
                                                              total)
        if kept and f["removed"].all():
            return "no region is kept"
        return None
    return check


def needs_comb(merges=2):
    """Removed regions with several pieces joined in one row, in an even and an odd row."""
    def check(f, p):
        rows = merge_rows(f)[f["removed"]]
        for parity in (0, 1):
            if rows[:, parity::2].max(initial=0) < merges:
                return "removed regions join at most %d pieces in one %s row" % (
                    rows[:, parity::2].max(initial=0) + 1, ("even", "odd")[parity])
        return None
    return check


def needs_late_merge(rows_merging=1):
    """A removed region whose pieces meet in its last row (a U), or in several rows."""
    def check(f, p):
        merges = merge_rows(f)
        for k in np.nonzero(f["removed"])[0]:
            merging = np.nonzero(merges[k])[0]
            if rows_merging == 1 and merging.size and merging[-1] == f["bottom"][k]:
                return None
            if rows_merging > 1 and merging.size >= rows_merging:
                return None
        return "no removed region merges %s" % ("in its last row" if rows_merging == 1
                                                 else "in %d rows" % rows_merging)
    return check


def needs_heights(rows):
    """Small regions of height exactly SPK_ROWS (removed) and SPK_ROWS + 1 (kept)."""
    def check(f, p):
        small = f["area"] <= p.spk_size
        for height in (rows, rows + 1):
            if not (small & (f["height"] == height)).any():
                return "no region of %d pixels or fewer and %d rows" % (p.spk_size, height)
        return None
    return check


def needs_borders(f, p):
    """Removed regions on the first and last row and on both side columns."""
    removed = np.isin(f["labels"], f["names"][f["removed"]])
    sides = dict(top=removed[0], bottom=removed[-1], left=removed[:, 0], right=removed[:, -1])
    missing = [name for name, line in sides.items() if not line.any()]
    return "no removed region on the %s border" % ", ".join(missing) if missing else None


def needs_singles(fraction):
    def check(f, p):
        singles = int((f["area"] == 1).sum())
        if singles < fraction * f["valid"]:
            return "%d single pixels of %d valid" % (singles, f["valid"])
        return None
    return check


def all_of(*checks):
    def check(f, p):
        for each in checks:
            reason = each(f, p)
            if reason:
                return reason
        return None
    return check


def annotate(case, text):
    case.lines.insert(0, "# " + text)
    return case


def gen_speckle(test, build, rng, w, h, d=32, family="blobs", size=100, diff=16, unit=2,
                require=None, memory=RANDOM_LATENCY, perf=None, step=None, **extra):
    """One job with the filter on, on a scene of one family, bit-exact with its counters."""
    job, features = speckle_scene_job(rng, build, w, h, d, family,
                                      require or needs_removals(), unit=unit, step=step,
                                      spk_size=size, spk_diff=diff, **extra)
    case = C.single_job_case(test.test_id, build, job, memory=memory, perf_limit=perf)
    return annotate(case, "%s scene: %s" % (family, feature_summary(features)))


def gen_speckle_limits(test, build, rng, w, h, d=32, family="limits", limit="size", size=100,
                       diff=16, unit=2, memory=RANDOM_LATENCY, **extra):
    """SPK_SIZE or SPK_DIFF set just at a limit that the scene's median plane has.

    limit "size": regions of exactly SPK_SIZE pixels (removed) and of SPK_SIZE + 1
    (kept), both at most SPK_ROWS tall. limit "diff": 4-neighbours that differ by
    exactly SPK_DIFF (joined) and by SPK_DIFF + 1 (not joined), where either join
    decides whether a region is removed. The median plane does not depend on the
    filter's fields, so they are chosen after it.
    """
    rows = build.spk_rows
    S = M.speckle
    reason = None
    for _ in range(SCENE_TRIES):
        job = C.make_job(rng, build, w, h, d, spk_size=size, spk_diff=diff, **extra)
        speckle_pair(job, family, rng, unit, rows)
        scratch = C.Case("scratch", build)
        C.add_job(scratch, job)
        median = C.compute(scratch, job).median
        if limit == "size":
            f = region_features(median, size, diff, rows)
            short = f["area"][f["height"] <= rows]
            present = set(short.tolist())
            fits = [a for a in sorted(present) if a + 1 in present and 2 <= a <= 254]
            if not fits:
                reason = "no two short regions of n and n + 1 pixels"
                continue
            # the pair of areas nearest the middle of the field
            chosen = min(fits, key=lambda a: abs(a - 128))
            job.params = C.replace(job.params, spk_size=chosen)
            note = "SPK_SIZE %d: regions of %d and %d pixels at most %d rows tall" % (
                chosen, chosen, chosen + 1, rows)
        else:
            value = median.astype(np.int64)
            valid = median != 0xFFFF
            steps = np.concatenate([
                np.abs(value[:, 1:] - value[:, :-1])[valid[:, 1:] & valid[:, :-1]],
                np.abs(value[1:] - value[:-1])[valid[1:] & valid[:-1]]])
            present = set(steps.tolist())
            fits = []
            for step in range(1, 255):
                if step not in present or step + 1 not in present:
                    continue
                at = S.removed_mask(median, size, step, rows)
                if (not np.array_equal(at, S.removed_mask(median, size, step - 1, rows))
                        and not np.array_equal(at, S.removed_mask(median, size, step + 1, rows))):
                    fits.append(step)
            if not fits:
                reason = "no difference whose joins decide a removal on both sides"
                continue
            chosen = fits[int(rng.integers(0, len(fits)))]
            job.params = C.replace(job.params, spk_diff=chosen)
            note = ("SPK_DIFF %d: joins at a difference of %d and %d each decide a removal"
                    % (chosen, chosen, chosen + 1))
        case = C.single_job_case(test.test_id, build, job, memory=memory)
        return annotate(case, note)
    raise AssertionError("no %s scene in %d tries: %s" % (family, SCENE_TRIES, reason))


def speckle_jobs(rng, build, settings, size=(64, 16), d=32, base=0x1000_0000):
    """Jobs on speckle scenes, one per (SPK_SIZE, SPK_DIFF), each with its own planes."""
    jobs = []
    families = ["blobs", "random", "comb", "u", "spiral"]
    for k, (spk_size, spk_diff) in enumerate(settings):
        job, _ = speckle_scene_job(rng, build, size[0], size[1], d, families[k % 5],
                                   needs_removals(kept=False) if spk_size
                                   else (lambda f, p: None),
                                   base=base + 0x0100_0000 * k,
                                   spk_size=spk_size, spk_diff=spk_diff)
        jobs.append(job)
    return jobs


def gen_speckle_sequence(test, build, rng, settings, queued=False):
    """Jobs with the filter on and off in turn, each exact with its own CNT_SPECKLE.

    Queued, they are submitted back to back, SPECKLE is then written with every
    bit set while they wait (reserved bits read 0, the queued jobs keep their
    own values), and the counters are those of the last job. One at a time, the
    counters are read after each record.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    jobs = speckle_jobs(rng, build, settings)
    for job in jobs:
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("expect.txt", jobs)
    case.reads_file("reads.txt", jobs)
    for line in RANDOM_LATENCY:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    for job in jobs:
        p = job.params
        case.comment("SPK_SIZE %d, SPK_DIFF %d" % (p.spk_size, p.spk_diff))
        C.program(case, p)
        ok, tag, bits = engine.submit(p)
        assert ok, bits
        case.cmd("submit")
        case.read(C.SUBMIT_TAG, 0x100 | tag)
        if queued:
            continue
        engine.job_end(C.DONE, removed=job.result.stats["speckle"])
        case.cmd("poll_record", engine.read_completion(), C.ALL, C.job_timeout(p, build), 1)
        C.check_counters(case, engine, C.ideal_cycles(p, build))
        C.check_removed(case, job)
    if queued:
        case.comment("every bit of SPECKLE written while the jobs wait")
        case.write(C.SPECKLE, 0xFFFFFFFF)
        case.read(C.SPECKLE, 0xFFFF)
        case.speckle_register = 0xFFFF
        timeout = sum(C.job_timeout(j.params, build) for j in jobs)
        for job in jobs:
            engine.job_end(C.DONE, removed=job.result.stats["speckle"])
            case.cmd("poll_record", engine.read_completion(), C.ALL, timeout, 1)
        C.check_counters(case, engine)
        C.check_removed(case, jobs[-1])
    case.read(C.STATUS, 0)
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


SLOW_DRAIN = [("latency", 150, 200), ("reorder", 1), ("ready_low", 20)]


def abort_ends(case, engine):
    """Wait for a speckle job's abort to be acknowledged, then check its records,
    counters and the partial planes."""
    case.cmd("wait_status", 0x2, 0x2, 2_000_000)
    case.cmd("wait_status", 0x73, 0x00, 2_000_000)
    for record in list(engine.fifo):
        case.cmd("record", record.value, C.ALL, 0x1000)
    case.read(C.IRQ_STATUS, engine.irq_status, 0x3)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.cmd("check_idle")
    case.cmd("check_partial")


def gen_speckle_abort(test, build, rng, rows_left=None, rows_done=4, size=(200, 40),
                      queued=1, memory=SLOW_DRAIN):
    """Abort with the filter holding rows, then a job with the filter on is exact.

    The abort fires once the output has reached row rows_done, or, with
    rows_left, once only that many rows are left to write, which is after the
    last input row has been read. Every byte written before the abort must be
    the model's, and the removed pixels written must be ones the model removes.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    w, h = size
    running, _ = speckle_scene_job(rng, build, w, h, 32, "random", needs_removals(8),
                                   base=0x1000_0000, **FILTER_ON)
    extra = speckle_jobs(rng, build, [(255, 0)] * queued, base=0x2000_0000)
    after, _ = speckle_scene_job(rng, build, 64, 16, 32, "comb", needs_removals(),
                                 base=0x3000_0000, spk_size=255, spk_diff=16)
    for job in [running] + extra + [after]:
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[running] + extra)
    case.reads_file("reads_aborted.txt", [], partial=[running] + extra)
    for line in memory:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    for job in [running] + extra:
        C.program(case, job.params)
        engine.submit(job.params)
        case.cmd("submit")
    row = h - rows_left if rows_left is not None else rows_done
    case.comment("abort once the output reaches row %d of %d, %d rows held by the filter"
                 % (row, h, build.spk_rows + 4))
    case.cmd("abort_at", "w", 3 * w * row)
    engine.abort()
    abort_ends(case, engine)
    if extra:
        # Whether the records of queued jobs, which never start, load CNT_SPECKLE with
        # 0 is left open by the specification, so only the bound that holds either way
        # is checked, with the removed pixels written.
        case.cmd("check_output")
        case.cmd("read_le", C.CNT_SPECKLE, running.result.stats["speckle"])
    else:
        C.check_removed(case, running, complete=False)
    case.write(C.IRQ_STATUS, 0x1F)
    engine.fifo.clear()
    engine.irq_status = 0
    case.cmd(*memory[0])

    case.comment("idle between jobs, then the next job is bit-exact")
    case.cmd("wait", IDLE_GAP)
    next_job(case, engine, build, after)
    return case


def gen_speckle_reset(test, build, rng, rows_left=None, rows_done=4, size=(200, 40)):
    """Reset with the filter holding rows, an access in the first cycle, then an exact job."""
    case = C.Case(test.test_id, build)
    w, h = size
    first, _ = speckle_scene_job(rng, build, w, h, 32, "random", needs_removals(8),
                                 base=0x1000_0000, **FILTER_ON)
    second, _ = speckle_scene_job(rng, build, 64, 16, 32, "u", needs_removals(),
                                  base=0x3000_0000, spk_size=60, spk_diff=32)
    for job in (first, second):
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[first])
    case.reads_file("reads_first.txt", [], partial=[first])
    for line in RANDOM_LATENCY + [("ready_low", 20)]:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, first.params)
    case.cmd("submit")
    row = h - rows_left if rows_left is not None else rows_done
    case.comment("reset once the output reaches row %d of %d" % (row, h))
    case.cmd("reset_at", "w", 3 * w * row, 5)
    case.cmd("wait_reset", 2_000_000)
    case.read(C.STATUS, 0)
    case.read(C.SPECKLE, 0)
    case.read(C.CNT_SPECKLE, 0)
    case.read(C.COMPLETION, 0)
    case.cmd("check_idle")

    case.comment("the next job is exact and gets tag 0")
    case.write(C.IRQ_ENABLE, 0x1F)
    engine = M.Engine(build)
    next_job(case, engine, build, second)
    case.read(C.SUBMIT_TAG, 0x100)
    return case


# RANDOM SPECKLE JOBS
# Seeded sequences of jobs with the filter's fields, geometry, scene, memory
# timing, queueing, aborts and resets drawn by dv/tests/cases/gen_spkrand.py. The
# build comes from the seed, so any seed can be run alone (run_tests.py --seeds).
SPK_RANDOM_REQS = ["REQ-SPK-01", "REQ-SPK-02", "REQ-SPK-03", "REQ-SPK-04", "REQ-MEM-04",
                   "REQ-JOB-01", "REQ-JOB-03", "REQ-RST-02", "REQ-BLD-01"]


def speckle_random_module():
    import sys
    sys.path.insert(0, str(C.ROOT / "dv" / "tests" / "cases"))
    import gen_spkrand
    return gen_spkrand


def gen_speckle_random(test, build, rng, **args):
    return speckle_random_module().generate(test, build, rng, **args)


def speckle_random(seed, test_id=None, tags=("speckle", "random"), profile="mixed", **args):
    """The random speckle case of one seed, in the build that the seed draws."""
    name = "TOP-SPK-RND-%s%d" % ({"dense": "D", "wide": "W"}.get(profile, "S"), seed)
    return Test(test_id or name, SPK_RANDOM_REQS, gen_speckle_random,
                speckle_random_module().build_name(seed), list(tags), seed=seed,
                args=dict(profile=profile, **args))


def gen_speckle_replay_sweep(test, build, rng, **args):
    return speckle_random_module().replay_sweep(test, build, rng, **args)


# Fixed seeds of the random speckle cases: a few in the default set, which cover every
# step kind on the builds of that set, and more under make test-long.
SPK_RANDOM_SHORT = [(2016, "mixed"), (2048, "mixed"), (2000, "mixed"), (2097, "mixed"),
                    (2039, "mixed"), (3002, "dense")]
# Wide seed 12055 holds a whole 14-row frame in the filter with the bus quiet for
# about 115,000 cycles, which found the testbench's default silence limit too short.
SPK_RANDOM_LONG = [(seed, "mixed") for seed in range(4000, 4030)] + \
                  [(seed, "dense") for seed in range(5000, 5010)] + [(4169, "mixed"),
                                                                      (12055, "wide")]


# SPECKLE FILTER SECDED
# Flips go into the delay store, the marks and the links, armed before SUBMIT on the
# write of a chosen pixel's word. Each target is drawn from the median plane of a
# speckle scene: a pixel of a removed or a kept region, and for the links a slot
# whose link write and read the model decides from the labelling order alone (see
# speckle.link_writes). The labeller's RAMs take one flip each: a row-line word, a
# row-above word, a root-list entry, and the parent or fields word of the root of a
# region whose reads speckle.parent_reads and speckle.fields_reads decide.
SPK_LABELLER = M.speckle.LABELLER_RAMS
# double flips that change CNT_SPECKLE, with every parent and fields target
SPK_DECIDING = {("lines", "removed"), ("lines", "split"), ("lines", "merge"), ("up", "split"),
                ("list", "completion")}


def spk_data_bits(ram, build):
    if ram in SPK_LABELLER:
        return R.labeller_data_bits(ram, build)
    held = M.speckle.held_rows(build.spk_rows)
    column = int(np.ceil(np.log2(build.max_width)))
    slot = int(np.ceil(np.log2(held))) + column
    return dict(store=24, mark=2, link=slot)[ram]


def spk_labelling(f, build):
    """The model's walk of the plane in labelling order, with the joins of the plane."""
    if "labelling" not in f:
        S = M.speckle
        right, down = S.joins(f["median"], f["diff"])
        f["labelling"] = S.Labelling(f["median"] != 0xFFFF, right, down, f["size"],
                                     build.spk_rows)
    return f["labelling"]


def spk_removal_changes(f, build, dead=None, cut=None):
    """Whether a dead pixel (y, x) or a cut join above pixel (y, x) changes the removal of
    a pixel other than that one."""
    S = M.speckle
    median = f["median"]
    valid = median != 0xFFFF
    right, down = S.joins(median, f["diff"])
    if dead is not None:
        valid = valid.copy()
        valid[dead] = False
        right = right & valid[:, :-1] & valid[:, 1:]
        down = down & valid[:-1] & valid[1:]
    if cut is not None:
        down = down.copy()
        down[cut[0] - 1, cut[1]] = False
    labels = S.regions_of(valid, right, down)
    names, area, top, bottom = S.region_table(labels)
    small = names[(area <= f["size"]) & (bottom - top + 1 <= build.spk_rows)]
    now = np.isin(labels, small)
    before = np.isin(f["labels"], f["names"][f["removed"]])
    if dead is not None:
        before = before.copy()
        before[dead] = False
    return not np.array_equal(now, before)


def spk_label_candidates(f, build, ram, kind):
    """Pixels (y, x) that fit a kind of labeller target, in the middle rows.

    The pixel is the owner of the word: the pixel read from the row line, the
    pixel below the row-above word, the pixel of the root-list entry, and the
    root for the parent and fields words.
    """
    S = M.speckle
    median, labels = f["median"], f["labels"]
    h, w = median.shape
    held = S.held_rows(build.spk_rows)
    removed = np.isin(labels, f["names"][f["removed"]])
    valid = median != 0xFFFF
    kept = valid & ~removed
    middle = np.zeros((h, w), bool)
    middle[h // 3:h - h // 3] = True
    lab = spk_labelling(f, build)
    _, down = S.joins(median, f["diff"])
    joined_up = np.zeros((h, w), bool)
    joined_up[1:] = down
    edge = np.zeros((h, w), bool)
    edge[[0, h - 1]] = True
    if kind == "edge":
        # the first and last rows, and for the root lists and records the regions
        # that the two rows after the last complete
        if ram == "lines":
            return list(zip(*np.nonzero(removed & edge)))
        if ram == "up":
            below = np.zeros((h, w), bool)
            below[[1, h - 1]] = True
            return list(zip(*np.nonzero(joined_up & below)))
        ends = [int(n) for n in f["names"][f["removed"]]
                if lab.completion(int(n))[0] >= h - 2]
        if ram == "list":
            return [lab.completion(n) for n in ends]
    if ram == "up" and kind == "last_write":
        return [(h - 1, x) for x in range(w)]
    if kind == "merge":
        # the pixel that joins two pieces of a removed region, whose join above or whose
        # own word is damaged
        return list(zip(*np.nonzero(lab.merge & removed & middle)))
    if ram == "lines":
        if kind == "split":
            return [(y, x) for y, x in zip(*np.nonzero(kept & middle))
                    if spk_removal_changes(f, build, dead=(y, x))]
        return list(zip(*np.nonzero((removed if kind == "removed" else kept) & middle)))
    if ram == "up":
        if kind == "split":
            return [(y, x) for y, x in zip(*np.nonzero(kept & joined_up & middle))
                    if spk_removal_changes(f, build, cut=(y, x))]
        if kind == "replay":
            replay = np.zeros((h, w), bool)
            replay[1:] = lab.merge[:-1]
            return list(zip(*np.nonzero(replay & joined_up & middle)))
        return list(zip(*np.nonzero((removed if kind == "removed" else kept) & joined_up
                                    & middle)))
    if ram == "list":
        if kind == "completion":
            return [lab.completion(int(n)) for n in f["names"][f["removed"]]
                    if middle[lab.completion(int(n))]]
        if kind == "empty":
            return list(zip(*np.nonzero((~valid | kept) & middle)))
        return list(zip(*np.nonzero(middle)))
    # a root in the first use of its bank, where its slot has no earlier writes
    out = []
    for name in f["names"][f["removed"]].tolist():
        root = lab.root(name)
        if root[0] >= held or (name not in ends if kind == "edge" else root[0] < 2):
            continue
        try:
            if ram == "parent":
                every, first = S.parent_reads(lab, name)
                fits = first >= 1 if kind == "root" else first >= 2 and every >= 4
            else:
                writes, reads = S.fields_reads(lab, name)
                fits = reads >= 1 if kind in ("root", "edge") else writes >= 3 and reads >= 2
                if kind == "late_entry":
                    fits = reads > spk_last_rows_entries(lab, name)
        except S.Undecided:
            continue
        if fits:
            out.append(root)
    return out


def spk_last_rows_entries(lab, name):
    """Root-list entries of a region's root in its last two rows."""
    y, _ = lab.completion(name)
    root = lab.root(name)
    entries = lab.run_root == root[0] * lab.shape[1] + root[1]
    return int(entries[max(y - 1, 0):y + 1].sum())


def spk_label_schedule(ram, kind, y, x, f, build):
    """(write count, reads of a single flip, reads of a double flip) of the word owned by
    pixel (x, y). Kind "last_write" names the row-above word that a pixel of the last row
    writes, which no row reads."""
    S = M.speckle
    if ram in ("lines", "list"):
        return y // S.LINE_ROWS + 1, 1, 1
    if ram == "up":
        return (y + 1, 0, 0) if kind == "last_write" else (y, 1, 1)
    lab = spk_labelling(f, build)
    name = int(f["labels"][y, x])
    if ram == "parent":
        every, first = S.parent_reads(lab, name)
        return 1, every, first
    writes, reads = S.fields_reads(lab, name)
    return writes, reads, 1


def spk_pool_word(f, build, ram, root, writes):
    """(entry, write count) of the writes-th write of a parent or fields word by the region
    of a root slot, counted from the take of its entry, in the run without flips."""
    schedule = spk_record_log(f, build)
    entry = schedule.taken[root]
    own = [a for a in schedule.log[(ram, entry)] if a.op == "write" and a.root == root]
    return entry, own[writes - 1].count


def spk_flags_of(f, build, flips):
    """Pixels that the model flags for labeller flips, with the number of flags each."""
    conf = np.zeros(f["median"].shape, np.uint8)
    res = M.speckle.speckle_errors(f["median"], conf, f["size"], f["diff"], build.spk_rows,
                                   list(flips), build.max_width)
    return dict(res["flags"])


# RECORDS OF MERGING REGIONS
# Targets in the parent and fields words of regions that merge, drawn from the
# model's schedule of the record words in a run without flips: every write of a
# word and the reads that meet it until the next write. A target is taken only
# where the model decides the flip (speckle.Undecided otherwise).
SPK_RECORD_KINDS = ("winner", "merged_twice", "loser", "loser_root", "two_hops",
                    "kept_merge", "walked", "repair_start", "repair_merge")


def spk_record_log(f, build):
    """The model's pool schedule of the plane without flips, with its log."""
    if "record_log" not in f:
        conf = np.zeros(f["median"].shape, np.uint8)
        f["record_log"] = M.speckle.speckle_errors(
            f["median"], conf, f["size"], f["diff"], build.spk_rows, [], build.max_width,
            log=True)["schedule"]
    return f["record_log"]


def spk_lifetimes(accesses):
    """(writes, cause, root slot, reads) of each write of a pool word, reads as (y, x, cause).

    The root slot is that of the region whose entry the word belonged to at the write.
    """
    out = []
    for access in accesses:
        if access.op == "write":
            out.append((access.count, access.cause, access.root, []))
        elif out and access.count == out[-1][0]:
            out[-1][3].append((access.y, access.x, access.cause))
    return out


def spk_record_candidates(f, build, ram, kind):
    """(y, x, entry, writes) of the record words of one kind: (x, y) is the root slot of the
    region that owns the entry at that write."""
    S = M.speckle
    schedule = spk_record_log(f, build)
    lab = spk_labelling(f, build)
    labels = f["labels"]
    held = S.held_rows(build.spk_rows)
    removable = set(f["names"][f["removed"]].tolist())
    rank = lab.rank
    w = labels.shape[1]
    merges = {}
    for y, x in zip(*np.nonzero(lab.merge)):
        merges.setdefault(int(labels[y, x]), []).append(int(rank[y, x]))
    out = []
    for (word, address), events in sorted(schedule.log.items(), key=lambda item: item[0]):
        if word != ram:
            continue
        lifetimes = spk_lifetimes(events)
        for writes, cause, root, reads in lifetimes:
            if root is None:
                continue
            y, x = root
            name = int(labels[y, x])
            if name < 0 or not reads:
                continue
            order = sorted(merges.get(name, []))
            last = max(r[0] * w + S.scan_position(r[0], r[1], w) for r in reads)
            fits = False
            if kind in ("winner", "merged_twice"):
                need = 1 if kind == "winner" else 2
                fits = (name in removable and lab.root(name) == (y, x)
                        and len(order) >= need and last >= order[need - 1])
            elif kind in ("loser", "repair_start", "repair_merge"):
                fits = name in removable and cause in ("loser", "merged")
            elif kind == "loser_root":
                fits = name in removable and cause in ("creation", "record") and any(
                    later[0] > writes and later[1] in ("loser", "merged") and later[2] == (y, x)
                    for later in lifetimes)
            elif kind == "two_hops":
                fits = name in removable and any(r[2] in ("hop 2", "lookup after hop 2")
                                                 for r in reads)
            elif kind == "kept_merge":
                met = schedule.meets.get((y, x))
                fits = (name not in removable and met is not None
                        and last > int(rank[met]) and y < held)
            elif kind == "walked":
                end = lab.completion(name) if name in removable else None
                fits = (ram == "fields" and end is not None and len(order) >= 1
                        and (end[0] + 2, end[1], "check") in reads)
            if fits:
                out.append((y, x, address, writes))
    return out


def spk_record_decide(f, build, ram, address, writes, bits):
    """(corr, uncorr, removal changed) of one record flip in the model, or None if undecided."""
    S = M.speckle
    flip = R.pool_flip(ram, address, writes, build)
    flip.mask = (1 << bits) - 1
    conf = np.zeros(f["median"].shape, np.uint8)
    try:
        res = S.speckle_errors(f["median"], conf, f["size"], f["diff"], build.spk_rows, [flip],
                               build.max_width)
    except S.Undecided:
        return None
    clean = np.isin(f["labels"], f["names"][f["removed"]])
    return res["corr"], res["uncorr"], not np.array_equal(res["removed_mask"], clean)


def spk_repair_runs(f, build, ram, address, writes):
    """How the run of the pixel whose root-list repair meets a double flip in the word takes
    the root found: 'start' (it starts under it) or 'merge' (its merge gives it)."""
    flip = R.pool_flip(ram, address, writes, build)
    flip.mask = 3
    conf = np.zeros(f["median"].shape, np.uint8)
    schedule = M.speckle.speckle_errors(f["median"], conf, f["size"], f["diff"],
                                        build.spk_rows, [flip], build.max_width)["schedule"]
    return [how for _, _, how in schedule.repair_runs]


def spk_record_pick(f, build, ram, kind, bits, regions, rng):
    """A decided record target (y, x, entry, writes, corr, uncorr) in a region not in regions,
    whose
    flip is read and, for a double flip in a region to be removed, keeps it; None if none.
    rng None takes the candidates in order."""
    found = spk_record_candidates(f, build, ram, kind)
    if rng is not None:
        found = [found[i] for i in rng.permutation(len(found))]
    tried = 0
    for y, x, address, writes in found:
        if int(f["labels"][y, x]) in regions:
            continue
        tried += 1
        if tried > 40:
            break
        decided = spk_record_decide(f, build, ram, address, writes, bits)
        if decided is None:
            continue
        corr, uncorr, changed = decided
        if (corr, uncorr)[bits - 1] == 0:
            continue
        if bits == 2 and kind != "kept_merge" and not changed:
            continue
        if kind.startswith("repair_") and kind[7:] not in spk_repair_runs(f, build, ram, address,
                                                                        writes):
            continue
        return y, x, address, writes, corr, uncorr
    return None


def spk_order(f):
    """Per pixel of a removed region: (index in labelling order, area, joined prefix)."""
    S = M.speckle
    median, labels = f["median"], f["labels"]
    h, w = median.shape
    rank = S.labelling_order(h, w)
    earlier = S.joined_earlier(median, f["diff"])
    order = {}
    for name in f["names"][f["removed"]].tolist():
        ys, xs = np.nonzero(labels == name)
        sequence = sorted(zip(rank[ys, xs].tolist(), ys.tolist(), xs.tolist()))
        prefix = len(sequence)
        for k, (_, y, x) in enumerate(sequence[1:], 1):
            if not earlier[y, x]:
                prefix = k
                break
        for k, (_, y, x) in enumerate(sequence):
            order[(y, x)] = (k, len(sequence), prefix)
    return order


def spk_link_writes(f):
    if "link_writes" not in f:
        f["link_writes"] = M.speckle.link_writes(f["median"], f["diff"], f["labels"],
                                                 f["names"][f["removed"]])
    return f["link_writes"]


def spk_candidates(f, build, kind, anywhere=False):
    """Pixels (y, x) that fit a kind of target, in the middle rows unless anywhere."""
    median, labels = f["median"], f["labels"]
    h, w = median.shape
    held = M.speckle.held_rows(build.spk_rows)
    removed = np.isin(labels, f["names"][f["removed"]])
    kept = (median != 0xFFFF) & ~removed
    middle = np.zeros((h, w), bool)
    middle[h // 3:h - h // 3] = True
    middle |= anywhere
    if kind in ("removed", "removed_input"):
        return list(zip(*np.nonzero(removed & middle)))
    if kind == "kept":
        return list(zip(*np.nonzero(kept & middle)))
    if kind == "kept_reuse":
        return [(y, x) for y, x in zip(*np.nonzero(kept)) if y >= held]
    writes = spk_link_writes(f)
    order = spk_order(f)
    out = []
    for y, x in zip(*np.nonzero(writes == 1)):
        if (writes[y % held:y:held, x] < 0).any():
            continue
        k, area, prefix = order[(y, x)]
        if kind == "root" and k == 0:
            out.append((y, x))
        elif kind == "mid_walk" and prefix == area >= 12 and area // 3 <= k <= 2 * area // 3:
            out.append((y, x))
        elif kind == "before_merge" and prefix < area and k >= 4:
            out.append((y, x))
        elif kind == "reuse" and y >= held:
            out.append((y, x))
        elif kind == "link":
            out.append((y, x))
    return out


def spk_writes(ram, y, x, f, build, kind, flagged=()):
    """Write count that lands a flip on the write of pixel (x, y) that the kind names."""
    held = M.speckle.held_rows(build.spk_rows)
    earlier = list(range(y % held, y, held))
    removed = np.isin(f["labels"], f["names"][f["removed"]])
    if ram == "store":
        return sum(1 + ((yy, x) in flagged) for yy in earlier) + 1
    if ram == "mark":
        walker = kind == "removed"
        return sum(1 + int(removed[yy, x]) for yy in earlier) + 1 + int(walker)
    writes = spk_link_writes(f)
    assert (writes[earlier, x] >= 0).all() and writes[y, x] == 1
    return int(writes[earlier, x].sum()) + 1


def spk_choose(found, f, build, ram, count, used, regions, rng, tries=40):
    """Targets of one pick, each in a bank not yet used in its RAM (a labeller RAM has
    one) and, for a link or a labeller word, in a region of its own; count "every"
    takes every bank left. used and regions are updated. Returns None when no draw
    fits (rng None: one pass in raster order)."""
    held = M.speckle.held_rows(build.spk_rows)
    own_region = ram == "link" or ram in SPK_LABELLER
    for _ in range(tries if rng is not None else 1):
        order = found if rng is None else [found[i] for i in rng.permutation(len(found))]
        chosen, banks, names = [], set(), set()
        for y, x in order:
            region = int(f["labels"][y, x])
            bank = (ram, None if ram in SPK_LABELLER else y % held)
            if bank in used | banks or (own_region and region >= 0
                                        and region in regions | names):
                continue
            chosen.append((y, x))
            banks.add(bank)
            names.add(region)
            if count != "every" and len(chosen) == count:
                break
        left = [b for b in range(held) if (ram, b) not in used | banks]
        if (count == "every" and not left) or len(chosen) == count:
            used |= banks
            if own_region:
                regions |= names - {-1}
            return chosen
    return None


def spk_targets(f, build, ram, kind, count):
    if ram in SPK_LABELLER:
        return spk_label_candidates(f, build, ram, kind)
    return spk_candidates(f, build, kind, count == "every")


def spk_picks_fit(picks, build):
    """require() of a scene: every pick finds targets, each in a bank of its own per RAM."""
    def check(f, p):
        used, regions = set(), set()
        for ram, kind, flips, count in picks:
            if kind in SPK_RECORD_KINDS:
                pick = spk_record_pick(f, build, ram, kind, flips, regions, None)
                if pick is None or (ram, None) in used:
                    return "no %s target in the %s words that the model decides" % (kind, ram)
                used.add((ram, None))
                regions.add(int(f["labels"][pick[0], pick[1]]))
                continue
            found = spk_targets(f, build, ram, kind, count)
            chosen = spk_choose(found, f, build, ram, count, used, regions, None)
            if chosen is None:
                return "too few %s targets for the %s in banks and regions of their own" % (
                    kind, ram)
        return None
    return check


def nth_draw(number):
    """require() of a scene that takes the number-th draw, whatever it holds."""
    draws = []

    def check(f, p):
        draws.append(1)
        return None if len(draws) == number else "draw %d of %d" % (len(draws), number)
    return check


def gen_speckle_secded(test, build, rng, picks, w=64, h=24, family="spiral", size=255,
                       diff=16, tries=SCENE_TRIES, pins=None, scene_try=None):
    """Flips armed before SUBMIT in the filter's RAMs; bit-exact with the model's outcome.

    picks: (RAM, kind of target, bits per flip, count or "every" bank left). Each
    flip sits in a bank of its own, a link or labeller flip in a region of its own.
    A pick of kind "flag_read" or "write_back" flips the store word of the pixel
    that the first pick flags, on its input write or on the flag's write-back.
    Every flip is checked to be read exactly once in the model (none for a mark's
    input write of a removed pixel, which the walker overwrites), or for a parent
    or fields word as often as its schedule gives, so that none can pass unread.
    A double flip in a labeller word that decides a removal must change the
    pixels removed.

    pins, one per pick, fix a target as (x, y, write) in the scene_try-th
    draw of the scene: the pixel and write of a row-line, row-above or
    root-list word, or for a parent or fields word the root slot of the region
    and the write of its record word, counted from the take of its entry. They
    keep the targets that these tests had when records sat in slots.
    """
    held = M.speckle.held_rows(build.spk_rows)
    fits = [pick for pick in picks if pick[1] not in ("flag_read", "write_back")]
    if scene_try:
        require = nth_draw(scene_try)
        tries = scene_try
    else:
        require = all_of(needs_removals(), spk_picks_fit(fits, build))
    job, f = speckle_scene_job(rng, build, w, h, 32, family, require, tries=tries,
                               spk_size=size, spk_diff=diff)
    pins = pins or [None] * len(picks)
    armed = []
    lines = []
    used = set()
    regions = set()
    expect = [0, 0]
    flagged = {}
    changes = False
    for (ram, kind, bits_set, count), pin in zip(picks, pins):
        record = None
        if pin is not None:
            x, y, writes = pin
            chosen = [(y, x)]
            regions.add(int(f["labels"][y, x]))
            if ram in R.POOL_RAMS:
                address, writes = spk_pool_word(f, build, ram, (y, x), writes)
                decided = spk_record_decide(f, build, ram, address, writes, bits_set)
                assert decided is not None, "the model leaves the pinned %s flip open" % ram
                record = (y, x, address, writes) + decided[:2]
        elif kind in ("flag_read", "write_back"):
            y, x = armed[0][3]
            chosen = [(y, x)]
        elif kind in SPK_RECORD_KINDS:
            record = spk_record_pick(f, build, ram, kind, bits_set, regions, rng)
            assert record is not None and (ram, None) not in used, \
                "no draw of %s targets for the %s" % (kind, ram)
            used.add((ram, None))
            regions.add(int(f["labels"][record[0], record[1]]))
            chosen = [record[:2]]
        else:
            found = spk_targets(f, build, ram, kind, count)
            chosen = spk_choose(found, f, build, ram, count, used, regions, rng)
            assert chosen is not None, "no draw of %s targets for the %s" % (kind, ram)
        for y, x in chosen:
            reads = 1 if kind != "removed_input" else 0
            flag_pixel = (y, x)
            if ram in SPK_LABELLER:
                if record is not None:
                    address, writes, single, double = record[2:]
                elif pin is not None and ram not in R.POOL_RAMS:
                    _, single, double = spk_label_schedule(ram, kind, y, x, f, build)
                else:
                    writes, single, double = spk_label_schedule(ram, kind, y, x, f, build)
                    if ram in R.POOL_RAMS:
                        address, writes = spk_pool_word(f, build, ram, (y, x), writes)
                reads = (single, double)[bits_set - 1]
                if ram in R.POOL_RAMS:
                    flip = R.pool_flip(ram, address, writes, build)
                else:
                    flip = R.labeller_flip(ram, x, y, writes, build)
                site, address = "spk_%s" % ram, flip.address
                assert reads or kind == "last_write", "the %s word of pixel (%d, %d) is never " \
                    "read" % (ram, x, y)
                if bits_set == 2 and reads:
                    if ram in R.POOL_RAMS:
                        # the pixel above a lookup or the entry's pixel, which the model names
                        flip.mask = 3
                        flags = spk_flags_of(f, build, [flip])
                        assert flags, "the %s flip of region (%d, %d) flags no pixel" % (ram, x,
                                                                                       y)
                        flagged.update(flags)
                        flag_pixel = min(flags)
                    else:
                        flagged[(y, x)] = reads
                    changes |= (ram, kind) in SPK_DECIDING or (
                        ram in ("parent", "fields") and kind != "kept_merge")
            else:
                if kind == "write_back":
                    writes = spk_writes("store", y, x, f, build, kind, flagged) + 1
                else:
                    writes = spk_writes(ram, y, x, f, build, kind, flagged)
                if ram == "link" and bits_set == 2:
                    flagged[(y, x)] = 1
                flip = R.speckle_flip(ram, x, y, writes, build)
                site, address = "spk_%s%d" % (ram, flip.instance[1]), x
            stored = secded_code_width(spk_data_bits(ram, build))
            bits = sorted(int(b) for b in rng.choice(stored, bits_set, replace=False))
            flip.mask = R.bit_mask(bits)
            armed.append((flip, (y, x), kind, flag_pixel))
            expect[bits_set - 1] += reads
            lines.append("flip %s %x %x %s" % (site, address, writes,
                                               " ".join("%x" % b for b in bits)))
            owner = "region of root" if ram in R.POOL_RAMS else "pixel"
            lines.insert(len(lines) - 1, "# %s %s word of %s (%d, %d), write %d, %d %s" %
                         (kind, ram, owner, x, y, writes, reads,
                          "read" if reads == 1 else "reads"))

    job.inject = R.inject([armed_flip[0] for armed_flip in armed], job.params, build)
    scratch = C.Case(test.test_id, build)
    C.add_job(scratch, job)
    damaged = M.run_job(job.params, scratch.mem.copy(), build, inject=job.inject, write=False)
    clean = M.run_job(job.params, scratch.mem.copy(), build, write=False)
    corr = damaged.stats["ecc_corr"][R.CLASS_SPECKLE]
    uncorr = damaged.stats["ecc_uncorr"][R.CLASS_SPECKLE]
    assert [corr, uncorr] == expect, ([corr, uncorr], expect)
    if expect[1] == 0:
        assert np.array_equal(damaged.disp, clean.disp)
        assert np.array_equal(damaged.conf, clean.conf)
    else:
        assert damaged.memerr_bit.sum() > clean.memerr_bit.sum(), "the flips leave no flag"
    if changes:
        assert not np.array_equal(damaged.removed, clean.removed), "the removal is unchanged"

    case = C.single_job_case(test.test_id, build, job, memory=RANDOM_LATENCY)
    at = case.lines.index("submit")
    case.lines[at:at] = [
        "# %s scene: %s" % (family, feature_summary(f)),
        "# class 6: corr %d uncorr %d, CNT_SPECKLE %d (%d without the flips), %d pixels changed"
        % (corr, uncorr, damaged.stats["speckle"], clean.stats["speckle"],
           int(((damaged.disp != clean.disp) | (damaged.conf != clean.conf)).sum()))] + lines
    return case


# FORCED PLANES
# The labeller labels a plane of the test's choice: both images are equal, so the
# median plane is 0 everywhere, and the testbench rewrites every row-line word
# with the plane's disparity (see gen_speckle.row_line_rewrites). The model runs
# the filter on that plane, and removed pixels are written 0xFFFF over the 0 of
# the median with its confidence byte.

def forced_job(rng, build, w, h, d=32, size=1, diff=0, **extra):
    job = C.make_job(rng, build, w, h, d, spk_size=size, spk_diff=diff, **extra)
    job.right = job.left.copy()
    return job


def forced_result(job, build, plane, flips=()):
    """The model's result of a job whose labeller sees the plane, with flips of class 6."""
    p = job.params
    scratch = C.Case("scratch", build)
    C.add_job(scratch, job)
    res = M.run_job(C.replace(p, spk_size=0), scratch.mem.copy(), build, write=False)
    assert (res.median == 0).all(), "the median plane of equal images is not 0 everywhere"
    assert all(f.instance[0] not in ("store", "mark") for f in flips), \
        "the delay store and the marks hold the median, not the plane"
    spk = M.speckle.speckle_errors(plane, res.conf, p.spk_size, p.spk_diff, build.spk_rows,
                                   list(flips), build.max_width)
    res.disp = np.where(spk["removed_mask"], 0xFFFF, res.median).astype(np.uint16)
    res.conf = spk["conf"]
    res.removed = spk["removed_mask"]
    res.memerr_bit = (res.conf & M.speckle.MEMERR) != 0
    corr = list(res.stats["ecc_corr"])
    uncorr = list(res.stats["ecc_uncorr"])
    corr[R.CLASS_SPECKLE] += spk["corr"]
    uncorr[R.CLASS_SPECKLE] += spk["uncorr"]
    res.stats = dict(res.stats, ecc_corr=corr, ecc_uncorr=uncorr, memerr=any(uncorr),
                     speckle=spk["removed"])
    return res


def forced_rewrites(case, job, plane, number=0):
    """The file of row-line rewrites that gives a job's labeller the plane; the script line
    that loads it is "flip spk_plane <number> 0 0"."""
    rewrites = speckle_module().row_line_rewrites(plane, job.result.median,
                                                  case.build.max_width)
    name = "spk_plane%s.txt" % (number or "")
    case.files[name] = "".join("%x %x %x\n" % r for r in rewrites)


def forced_case(test, build, job, plane, flips=(), flip_lines=(), memory=RANDOM_LATENCY,
                notes=()):
    """One job on a forced plane: record, counters, output and removed pixels exact."""
    case = C.Case(test.test_id, build)
    C.add_job(case, job)
    job.result = forced_result(job, build, plane, flips)
    p = job.params
    forced_rewrites(case, job, plane)
    engine = M.Engine(build)
    case.memory_file()
    case.expect_file("expect.txt", [job])
    case.reads_file("reads.txt", [job])
    for line in memory or []:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, p)
    ok, tag, bits = engine.submit(p)
    assert ok, bits
    f = region_features(plane, p.spk_size, p.spk_diff, build.spk_rows)
    for text in ["forced plane: %s" % feature_summary(f)] + list(notes):
        case.comment(text)
    case.cmd("flip", "spk_plane", 0, 0, 0)
    case.lines += list(flip_lines)
    case.cmd("submit")
    case.read(C.SUBMIT_TAG, 0x100 | tag)
    timeout = C.job_timeout(p, build)
    case.cmd("wait_irq", timeout)
    engine.ecc(job.result.stats["ecc_corr"], job.result.stats["ecc_uncorr"])
    engine.job_end(C.DONE, removed=job.result.stats["speckle"])
    case.cmd("record", engine.read_completion(), C.ALL, timeout)
    case.read(C.COMPLETION, 0)
    case.read(C.STATUS, engine.status)
    case.read(C.IRQ_STATUS, engine.irq_status)
    case.write(C.IRQ_STATUS, engine.irq_status)
    case.read(C.IRQ_STATUS, 0)
    C.check_counters(case, engine, C.ideal_cycles(p, build))
    case.cmd("check_output")
    C.check_removed(case, job)
    case.cmd("check_idle")
    return case


def gen_forced_abort(test, build, rng, size=(64, 96), rows_done=64):
    """Abort of a forced merge-row job once its entries come from the free list, then a
    forced checkerboard that takes more entries than the pool has, bit-exact.

    The first job takes an entry for every pixel of its checkerboard rows and
    keeps every merged region (SPK_SIZE 100), so its pending list is full of
    kept marks and losers when the abort comes. The second job must start
    from the counter and empty lists.
    """
    G = speckle_module()
    w, h = size
    first = forced_job(rng, build, w, h, size=100, diff=16, base=0x1000_0000)
    second = forced_job(rng, build, 64, 48, size=1, diff=0, base=0x3000_0000)
    planes = [G.checker_plane(w, h, 16, merge_rows=True), G.checker_plane(64, 48, 0)]
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    for number, (job, plane) in enumerate(zip((first, second), planes)):
        C.add_job(case, job)
        job.result = forced_result(job, build, plane)
        forced_rewrites(case, job, plane, number)
    pool = M.speckle_records.pool_size(build.max_width)
    # row r leaves once row r + SPK_ROWS + 1 is labelled, and every even row takes w entries
    taken = w * ((rows_done + build.spk_rows + 2) // 2)
    assert taken > pool, "the first job takes %d entries before the abort" % taken
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[first])
    case.reads_file("reads_aborted.txt", [], partial=[first])
    for line in SLOW_DRAIN:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, first.params)
    engine.submit(first.params)
    case.cmd("flip", "spk_plane", 0, 0, 0)
    case.cmd("submit")
    case.comment("abort once the output reaches row %d of %d, %d entries taken or more"
                 % (rows_done, h, taken))
    case.cmd("abort_at", "w", 3 * w * rows_done)
    engine.abort()
    abort_ends(case, engine)
    C.check_removed(case, first, complete=False)
    case.write(C.IRQ_STATUS, 0x1F)
    engine.fifo.clear()
    engine.irq_status = 0
    case.cmd(*SLOW_DRAIN[0])
    case.comment("a checkerboard of single pixels after the abort, bit-exact")
    case.cmd("wait", IDLE_GAP)
    case.cmd("flip", "spk_plane", 1, 0, 0)
    next_job(case, engine, build, second)
    return case


# REGION POOL SECDED
# Flips in the pool RAMs land on a write that the model's pool schedule names
# (speckle.speckle_errors with log): its log lists every access of each word as
# (op, write count, pixel, cause, entry, value, root slot, outcome). A flip is
# queued on its word and write (site spk_<ram>_seq), so one RAM can take many.

def pool_schedule(plane, size, diff, build, flips=()):
    """(result, schedule) of the model's filter on a forced plane with pool flips."""
    conf = np.full(plane.shape, 0x80, np.uint8)
    res = M.speckle.speckle_errors(plane, conf, size, diff, build.spk_rows, list(flips),
                                   build.max_width, log=True)
    return res, res["schedule"]


def pool_lifetimes(schedule, ram):
    """[(address, write count, writing access, reads of that write)] of one pool RAM."""
    out = []
    for (name, address), accesses in sorted(schedule.log.items()):
        if name != ram:
            continue
        writes = {}
        for access in accesses:
            if access.op == "write":
                writes[access.count] = (address, access.count, access, [])
                out.append(writes[access.count])
            elif access.count in writes:
                writes[access.count][3].append(access)
    return out


def pool_flip_line(ram, address, writes, bits_set, build, rng, queued=True):
    """(Flip, script line) of a flip of bits_set stored bits on one write of a pool word."""
    flip = R.pool_flip(ram, address, writes, build)
    stored = secded_code_width(R.labeller_data_bits(ram, build))
    bits = sorted(int(b) for b in rng.choice(stored, bits_set, replace=False))
    flip.mask = R.bit_mask(bits)
    line = "flip spk_%s%s %x %x %s" % (ram, "_seq" if queued else "", address, writes,
                                       " ".join("%x" % b for b in bits))
    return flip, line


def gen_pool_leak(test, build, rng, w, merge_rows, checker_rows, pend_flips, free_flips,
                  size=255, diff=16):
    """DR-18: pending-list and free-list double errors, armed again and again, leak entries
    until the low-pool rule keeps regions of the closing checkerboard.

    The merge rows push a loser for every pixel but the first, and every merged
    region is handed over, so both lists are busy. Pending flips go on pushes
    that leave the list, spread over the merge rows; free-list flips go on
    words taken after the counter is spent, each drawn after the ones before
    are applied, since a dropped word moves the takes that follow.
    """
    G = speckle_module()
    plane = G.leak_plane(w, merge_rows, checker_rows, diff)
    h = plane.shape[0]
    _, clean = pool_schedule(plane, size, diff, build)
    assert clean.min_free >= M.speckle_records.POOL_LOW and not clean.low_pool, \
        "the low-pool rule acts without errors"
    pushes = [(address, writes, access) for address, writes, access, reads in
              pool_lifetimes(clean, "pend")
              if access.y < merge_rows - 4 and any(r.cause == "leave" for r in reads)]
    pushes.sort(key=lambda p: (p[2].y, M.speckle.scan_position(p[2].y, p[2].x, w)))
    chosen = [pushes[int(k)] for k in np.linspace(0, len(pushes) - 1, pend_flips)]
    flips, lines = [], []
    for address, writes, access in chosen:
        flip, line = pool_flip_line("pend", address, writes, 2, build, rng)
        flips.append(flip)
        lines.append("# pending word of entry %d pushed at (%d, %d) by a %s"
                     % (access.entry, access.x, access.y, access.cause))
        lines.append(line)
    rows = np.linspace(2, merge_rows - 1, free_flips).astype(int)
    for row in rows.tolist():
        _, schedule = pool_schedule(plane, size, diff, build, flips)
        taken = [(address, writes, reads[0]) for address, writes, access, reads in
                 pool_lifetimes(schedule, "free")
                 if reads and reads[0].cause == "take" and reads[0].y >= row
                 and reads[0].kind is None and (address, writes) not in
                 {(f.address, f.writes) for f in flips if f.instance[0] == "free"}]
        assert taken, "no free-list word taken after row %d" % row
        address, writes, read = min(taken, key=lambda t: (t[2].y, M.speckle.scan_position(
            t[2].y, t[2].x, w)))
        flip, line = pool_flip_line("free", address, writes, 2, build, rng)
        flips.append(flip)
        lines.append("# free-list word of entry %d taken at (%d, %d)"
                     % (read.entry, read.x, read.y))
        lines.append(line)
    res, schedule = pool_schedule(plane, size, diff, build, flips)
    unread = [f for f in flips if not any(
        a.op == "read" and a.count == f.writes and a.kind == "uncorr"
        for a in schedule.log.get((f.instance[0], int(f.address)), []))]
    assert not unread and res["uncorr"] == len(flips), "flips not read: %r" % unread
    job = forced_job(rng, build, w, h, d=build.max_disp if build.max_disp < 32 else 32,
                     size=size, diff=diff)
    takes = {}
    for flip in flips:
        if flip.instance[0] == "free":
            for a in schedule.log[("free", int(flip.address))]:
                if a.op == "read" and a.count == flip.writes:
                    takes[(a.y, a.x)] = takes.get((a.y, a.x), 0) + 1
    both = sorted(pixel for pixel, reads in takes.items() if reads == 2)
    low = [pixel for pixel in schedule.low_pool if pixel not in both]
    assert low, "the low-pool rule never acts (FREE at least %d)" % schedule.min_free
    note = ("%d pending and %d free-list double errors over %d merge rows; FREE falls to %d, "
            "the low-pool rule keeps %d new regions from (%d, %d) on, and %d takes meet two "
            "damaged words" % (pend_flips, free_flips, merge_rows, schedule.min_free, len(low),
                               low[0][1], low[0][0], len(both)))
    return forced_case(test, build, job, plane, flips, lines, notes=[note])


def pool_plane(kind, w, h, size, diff, build, rng):
    """A forced plane: merge rows, a checkerboard, or a family of gen_speckle at pixel scale."""
    G = speckle_module()
    if kind == "merge":
        return G.checker_plane(w, h, diff, merge_rows=True)
    if kind == "checker":
        return G.checker_plane(w, h, diff)
    if kind == "dr17":
        return G.dr17_plane(w, h)
    return G.plane(kind, w, h, size, diff, build.spk_rows, rng)


def pool_targets(schedule, ram, kind, w):
    """(address, write, writing access, reads) of the pool words of one kind of target, in
    labelling order of the write, each read at least once.

    free "taken": a word taken from the free list. pend "merged" or "kept": a
    pushed loser or kept mark that leaves the list. parent "loser": a loser's
    word, naming the winner from the merge or from a replay, read by a later
    lookup. parent "hop2": a word read at hop 2. parent "repair": a word read on
    a repair's hops. parent "root": a root's own word read by a lookup. fields
    "merged": a merged-away mark read after the merge. fields "record": a
    run-end record read by a lookup while its region grows by merges. fields
    "hop2": a record read by a lookup after hop 2.
    """
    out = []
    for address, writes, access, reads in pool_lifetimes(schedule, ram):
        if not reads:
            continue
        causes = {r.cause for r in reads}
        if ram == "free":
            fits = kind == "taken" and causes == {"take"}
        elif ram == "pend":
            fits = access.cause == kind and "leave" in causes
        elif ram == "parent" and kind == "hop2":
            fits = "hop 2" in causes
        elif ram == "parent" and kind == "repair":
            fits = "repair" in causes
        elif ram == "parent":
            fits = access.cause in (("loser", "replay") if kind == "loser" else ("creation",))
        elif kind == "merged":
            fits = access.cause == "merged"
        elif kind == "hop2":
            fits = "lookup after hop 2" in causes
        else:
            fits = access.cause == "record" and bool(causes & {"lookup", "lookup after hop 2"})
        if fits:
            out.append((address, writes, access, reads))
    order = {}
    for target in out:
        first = target[3][0]
        order[id(target)] = (first.y, M.speckle.scan_position(first.y, first.x, w))
    return sorted(out, key=lambda target: order[id(target)])


def gen_pool_secded(test, build, rng, picks, w=64, h=40, plane="merge", size=255, diff=16):
    """Flips in the pool RAMs of a forced plane, bit-exact with the model's outcome.

    picks: (RAM, kind of target, bits, count). Targets are drawn from those read
    in the middle third of the rows, or anywhere when none is, one pick after
    another with the flips before applied.
    A free-list pick of count 2 damages the two words that one take reads, so
    the new region takes no entry. Every flip must be read, a list word
    exactly once (a damaged parent or fields word counts at every read until it
    is written again), and double flips must flag a pixel.
    """
    frame = pool_plane(plane, w, h, size, diff, build, rng)
    flips, lines = [], []
    for ram, kind, bits, count in picks:
        _, schedule = pool_schedule(frame, size, diff, build, flips)
        found = pool_targets(schedule, ram, kind, w)
        middle = [target for target in found if h // 3 <= target[3][0].y < h - h // 3]
        middle = middle or found
        assert middle, "no %s target in the %s words" % (kind, ram)
        used = {(f.instance[0], int(f.address), f.writes) for f in flips}
        start = int(rng.integers(0, len(middle)))
        picked = None
        for k in range(len(middle)):
            target = middle[(start + k) % len(middle)]
            if (ram, target[0], target[1]) in used:
                continue
            if count == 2:
                # the word after it in the list, which the take reads when the first is dropped
                def when(access):
                    return access.y, M.speckle.scan_position(access.y, access.x, w)
                after = [other for other in found
                         if other[0] == (target[0] + 1) % schedule.pool
                         and when(other[3][0]) > when(target[3][0])]
                if not after:
                    continue
                picked = [target, after[0]]
            else:
                picked = [target]
            break
        assert picked, "no %s target in the %s words left" % (kind, ram)
        for address, writes, access, reads in picked:
            flip, line = pool_flip_line(ram, address, writes, bits, build, rng)
            flips.append(flip)
            read = reads[0]
            lines.append("# %s %s word %d, write %d at (%d, %d) (%s, entry %s), read before "
                         "this flip at (%d, %d) (%s)%s"
                         % (kind, ram, address, writes, access.x, access.y, access.cause,
                            access.entry, read.x, read.y, read.cause,
                            ", %d reads" % len(reads) if len(reads) > 1 else ""))
            lines.append(line)
    res, schedule = pool_schedule(frame, size, diff, build, flips)
    clean, _ = pool_schedule(frame, size, diff, build)
    for flip in flips:
        bits = bin(flip.mask).count("1")
        met = [a for a in schedule.log.get((flip.instance[0], int(flip.address)), [])
               if a.op == "read" and a.count == flip.writes]
        assert met and met[0].kind == ("corr", "uncorr")[bits - 1], \
            "the flip of %s word %d after write %d is not read" % (flip.instance[0],
                                                                   flip.address, flip.writes)
        if bits == 2 and flip.instance[0] in ("free", "pend"):
            assert len(met) == 1, "a list word read %d times" % len(met)
    for (ram, kind, bits, count), flip in zip(picks, flips):
        if kind == "repair":
            met = [a for a in schedule.log[(ram, int(flip.address))]
                   if a.op == "read" and a.count == flip.writes and a.cause == "repair"]
            assert any(a.kind == ("corr", "uncorr")[bits - 1] for a in met), \
                "no repair meets the flip of %s word %d" % (ram, flip.address)
    for ram, kind, bits, count in picks:
        if count == 2:
            pair = [a for f in flips if f.instance[0] == ram
                    for a in schedule.log[(ram, int(f.address))]
                    if a.op == "read" and a.count == f.writes]
            assert len({(a.y, a.x) for a in pair}) == 1, "the two words are not read at one take"
    doubles = sum(bin(f.mask).count("1") == 2 for f in flips)
    if doubles:
        assert res["flags"], "the double flips flag no pixel"
    else:
        assert np.array_equal(res["disp"], clean["disp"]) and not res["flags"]
    job = forced_job(rng, build, w, h, size=size, diff=diff)
    changed = int((res["removed_mask"] != clean["removed_mask"]).sum())
    note = ("class 6: corr %d uncorr %d, %d pixels flagged, %d pixels removed (%d without the "
            "flips), %d pixels changed" % (res["corr"], res["uncorr"], len(res["flags"]),
                                           res["removed"], clean["removed"], changed))
    return forced_case(test, build, job, frame, flips, lines, notes=[note])


def gen_pool_secded_cut(test, build, rng, ram, kind, w=64, h=40, plane="u", size=255,
                        diff=16):
    """A double flip in a row-above word and one in a record word of the same region.

    The row-above word is that of a pixel of a removable region joined to the pixel
    above, drawn in the middle third of the rows. With that join cut, the record
    word is a pool target of the region's entry whose first read comes after the
    cut. The part of the region that holds the record's flagged pixel, with the join
    cut, must be kept whole, and the pixel below the cut flagged.
    """
    S = M.speckle
    frame = pool_plane(plane, w, h, size, diff, build, rng)
    f = region_features(frame, size, diff, build.spk_rows)
    valid = frame != 0xFFFF
    right, down = S.joins(frame, diff)
    small = f["names"][f["removed"]]
    cuts = [(y, x) for y in range(max(1, h // 3), h - h // 3) for x in range(w)
            if down[y - 1, x] and f["labels"][y, x] in small]
    assert cuts, "no removable region with a join above in the middle rows"
    start = int(rng.integers(0, len(cuts)))
    for k in range(len(cuts)):
        y, x = cuts[(start + k) % len(cuts)]
        up = R.labeller_flip("up", x, y, y, build)
        up.mask = 3
        _, schedule = pool_schedule(frame, size, diff, build, [up])
        after = (y, S.scan_position(y, x, w))
        entries = {entry for pixel, entry in schedule.taken.items()
                   if f["labels"][pixel] == f["labels"][y, x]}
        found = [target for target in pool_targets(schedule, ram, kind, w)
                 if target[2].entry in entries and
                 (target[3][0].y, S.scan_position(target[3][0].y, target[3][0].x, w)) > after]
        if found:
            break
    else:
        raise AssertionError("no %s %s target after a cut join" % (kind, ram))
    address, writes, access, reads = found[int(rng.integers(0, len(found)))]
    flip, line = pool_flip_line(ram, address, writes, 2, build, rng)
    stored = secded_code_width(R.labeller_data_bits("up", build))
    bits = sorted(int(b) for b in rng.choice(stored, 2, replace=False))
    up.mask = R.bit_mask(bits)
    lines = ["# row-above word of pixel (%d, %d), write %d: the join above is cut"
             % (x, y, y),
             "flip spk_up %x %x %s" % (up.address, y, " ".join("%x" % b for b in bits)),
             "# %s %s word %d, write %d at (%d, %d) (%s, entry %s), first read at (%d, %d) (%s)"
             % (kind, ram, address, writes, access.x, access.y, access.cause, access.entry,
                reads[0].x, reads[0].y, reads[0].cause),
             line]
    flips = [up, flip]
    res, schedule = pool_schedule(frame, size, diff, build, flips)
    met = [a for a in schedule.log[(ram, int(address))]
           if a.op == "read" and a.count == writes and a.kind == "uncorr"]
    assert met, "the record flip is not read"
    assert (y, x) in schedule.flags, "the pixel below the cut is not flagged"
    cut = down.copy()
    cut[y - 1, x] = False
    parts = S.regions_of(valid, right, cut)
    flagged = [pixel for pixel in schedule.flags if pixel != (y, x)]
    assert flagged, "the record flip flags no pixel"
    for pixel in flagged:
        part = parts == parts[pixel]
        assert not (res["removed_mask"] & part).any(), \
            "the region of flagged pixel %r is not kept whole" % (pixel,)
    clean, _ = pool_schedule(frame, size, diff, build)
    job = forced_job(rng, build, w, h, size=size, diff=diff)
    note = ("class 6: corr %d uncorr %d, %d pixels flagged, %d pixels removed (%d without the "
            "flips)" % (res["corr"], res["uncorr"], len(res["flags"]), res["removed"],
                        clean["removed"]))
    return forced_case(test, build, job, frame, flips, lines, notes=[note])


def gen_forced_check_repair(test, build, rng, w=64, h=8):
    """A root-list check that meets a damaged record while the run being labelled is
    already the region's.

    Rows 0 and 1 hold a bar at columns 2 to 12, row 2 a run at 2 to 4 and one at 6 to
    13. The second run of row 2 takes the region's record from the window, so the
    first read of the record that the end of the first run wrote (write 3 of entry 0)
    is the check of (12,2), whose repair finds the open run's own root: that run is
    kept, and with it the region.
    """
    plane = np.full((h, w), 0xFFFF, np.uint16)
    plane[0:2, 2:13] = 10
    plane[2, 2:5] = 10
    plane[2, 6:14] = 10
    flip, line = pool_flip_line("fields", 0, 3, 2, build, rng)
    res, schedule = pool_schedule(plane, 255, 16, build, [flip])
    reads = [a for a in schedule.log[("fields", 0)] if a.op == "read" and a.count == 3]
    assert [(a.y, a.x, a.cause, a.kind) for a in reads] == [(2, 12, "check", "uncorr")]
    assert schedule.repair_runs == [(2, 12, "merge")] and res["removed"] == 0
    job = forced_job(rng, build, w, h, size=255, diff=16)
    return forced_case(test, build, job, plane, [flip],
                       ["# the record of the run end (4,2), read by the check of (12,2)", line],
                       notes=["the region of 33 pixels is kept, and (12,0) is flagged"])


def gen_forced_winner_repair(test, build, rng, w=64, h=8):
    """A root-list check in the extra rows whose repair meets a damaged parent word of a
    merged-away winner, and goes on from that winner's merged-away mark.

    Rows 4 to 7 hold Q (column 1, from row 4), P (column 5, from row 5) and E (columns
    8 to 10 in row 6, column 10 in row 7), and a single pixel Z at (0,4) takes entry 0.
    Row 7 ends E's run at (10,7), then a second run from (8,7) to (1,7) takes E, merges
    it into P at (5,7) and P into Q at (1,7). E's merged-away mark and the parent word
    that P's loss writes are damaged. The check of (10,6) in the first extra row reads
    E's mark, and its repair reads E's parent word, P's damaged one, P's clean mark and
    Q's word, so Q is kept with its 17 pixels. No lookup reads P's word before that.
    """
    plane = np.full((h, w), 0xFFFF, np.uint16)
    plane[4, 0] = 200
    plane[4:8, 1] = 10
    plane[5:8, 5] = 10
    plane[6, 8:11] = 10
    plane[7, 10] = 10
    plane[7, 1:9] = 10
    _, clean = pool_schedule(plane, 255, 16, build)
    entry_e, entry_p = clean.taken[(6, 8)], clean.taken[(5, 5)]
    mark = [a.count for a in clean.log[("fields", entry_e)]
            if a.op == "write" and a.cause == "merged"]
    loss = [a.count for a in clean.log[("parent", entry_p)]
            if a.op == "write" and a.cause == "loser"]
    assert len(mark) == 1 and len(loss) == 1
    flip_mark, line_mark = pool_flip_line("fields", entry_e, mark[0], 2, build, rng)
    flip_loss, line_loss = pool_flip_line("parent", entry_p, loss[0], 2, build, rng)
    res, schedule = pool_schedule(plane, 255, 16, build, [flip_mark, flip_loss])
    repair = [(ram, address, a.kind) for (ram, address), events in schedule.log.items()
              for a in events if a.op == "read" and a.cause == "repair" and (a.y, a.x) == (8, 10)]
    assert sorted(repair) == sorted([("parent", entry_e, None), ("parent", entry_p, "uncorr"),
                                     ("fields", entry_p, None),
                                     ("parent", clean.taken[(4, 1)], None)]), repair
    assert res["removed"] == 1
    job = forced_job(rng, build, w, h, size=255, diff=16)
    return forced_case(test, build, job, plane, [flip_mark, flip_loss],
                       ["# E's merged-away mark, written at (5,7)", line_mark,
                        "# the parent word of P's loss, written at (1,7)", line_loss],
                       notes=["Q's region of 17 pixels is kept, and Z is removed"])


def gen_forced_limit_repair(test, build, rng, w=64, h=8):
    """A root-list repair in the first extra row whose search reaches its read limit.

    Rows 1 to 7 hold Y (column 1, from row 1), X (column 3, from row 2), Q (column 5,
    from row 3) and P (column 7, from row 4), and E (columns 10 to 12 in row 6, column
    12 in row 7). Row 7 ends E's run at (12,7), then a run from (10,7) to (1,7) takes
    E and merges it into P, P into Q, Q into X and X into Y, each into the older
    region. E's merged-away mark and the parent word of P's loss are damaged. The
    check of (12,6) reads E's mark, and its repair reads the parent words of E, P
    (damaged), Q and X, with P's clean mark between, and ends at X with its fourth
    read. X is not a root, so the kept mark keeps none of the region, which is
    removed with its record.
    """
    plane = np.full((h, w), 0xFFFF, np.uint16)
    for column, top in ((1, 1), (3, 2), (5, 3), (7, 4)):
        plane[top:8, column] = 10
    plane[6, 10:13] = 10
    plane[7, 12] = 10
    plane[7, 1:11] = 10
    _, clean = pool_schedule(plane, 255, 16, build)
    entry = {name: clean.taken[pixel] for name, pixel in
             (("Y", (1, 1)), ("X", (2, 3)), ("Q", (3, 5)), ("P", (4, 7)), ("E", (6, 10)))}
    mark = [a.count for a in clean.log[("fields", entry["E"])]
            if a.op == "write" and a.cause == "merged"]
    loss = [a.count for a in clean.log[("parent", entry["P"])]
            if a.op == "write" and a.cause == "loser"]
    assert len(mark) == 1 and len(loss) == 1
    flip_mark, line_mark = pool_flip_line("fields", entry["E"], mark[0], 2, build, rng)
    flip_loss, line_loss = pool_flip_line("parent", entry["P"], loss[0], 2, build, rng)
    res, schedule = pool_schedule(plane, 255, 16, build, [flip_mark, flip_loss])
    repair = [(ram, address, a.kind) for (ram, address), events in schedule.log.items()
              for a in events if a.op == "read" and a.cause == "repair" and (a.y, a.x) == (8, 12)]
    assert sorted(repair) == sorted([("parent", entry["E"], None),
                                     ("parent", entry["P"], "uncorr"),
                                     ("fields", entry["P"], None),
                                     ("parent", entry["Q"], None),
                                     ("parent", entry["X"], None)]), repair
    kept = [(a.y, a.x) for a in schedule.log[("fields", entry["X"])]
            if a.op == "write" and a.cause == "repair kept"]
    assert kept == [(8, 12), (9, 12)], kept
    assert res["removed"] == int((plane != 0xFFFF).sum()), res["removed"]
    job = forced_job(rng, build, w, h, size=255, diff=16)
    return forced_case(test, build, job, plane, [flip_mark, flip_loss],
                       ["# E's merged-away mark, written at (7,7)", line_mark,
                        "# the parent word of P's loss, written at (5,7)", line_loss],
                       notes=["the search ends at X, and the region of %d pixels is removed"
                              % res["removed"]])


def gen_forced_dr17(test, build, rng, size, w=64, h=8):
    """The frame of DR-17 (SPK_DIFF 50), one region of 24 pixels over three rows."""
    plane = speckle_module().dr17_plane(w, h)
    job = forced_job(rng, build, w, h, size=size, diff=50)
    f = region_features(plane, size, 50, build.spk_rows)
    assert len(f["names"]) == 1 and int(f["area"][0]) == 24
    assert bool(f["removed"][0]) == (size >= 24)
    _, schedule = pool_schedule(plane, size, 50, build)
    hops = {access.cause for accesses in schedule.log.values() for access in accesses
            if access.op == "read" and (access.y, access.x) == (2, 25)}
    assert {"hop 1", "hop 2"} <= hops, "the lookup at (25,2) makes reads %s" % sorted(hops)
    return forced_case(test, build, job, plane, notes=[
        "the lookup at (25,2) goes from L to R1 to R2 in two hops; the region is %s"
        % ("removed" if size >= 24 else "kept")])


def gen_forced_checker(test, build, rng, w, h, size=1, diff=0, merge_rows=False):
    """The worst frame of the pool bound: single pixels, or with rows that merge them."""
    plane = speckle_module().checker_plane(w, h, diff, merge_rows)
    job = forced_job(rng, build, w, h, size=size, diff=diff)
    f = region_features(plane, size, diff, build.spk_rows)
    if merge_rows:
        assert len(f["names"]) == h // 2 and (f["area"] == 2 * w).all()
    else:
        assert len(f["names"]) == w * h
    return forced_case(test, build, job, plane)


def gen_forced_family(test, build, rng, w, h, family, size=255, diff=16, require=None,
                      tries=SCENE_TRIES):
    """A plane of one family of gen_speckle at pixel scale, given to the labeller."""
    G = speckle_module()
    reason = None
    for _ in range(tries):
        plane = G.plane(family, w, h, size, diff, build.spk_rows, rng)
        f = region_features(plane, size, diff, build.spk_rows)
        reason = (require or needs_removals())(f, None)
        if reason is None:
            job = forced_job(rng, build, w, h, size=size, diff=diff)
            return forced_case(test, build, job, plane)
    raise AssertionError("no %s plane in %d tries: %s" % (family, tries, reason))


# FLOP-MAPPED RAMS

def gen_flop_arrays(test, build, rng):
    """An idle gap after reset, then a rectified and a bypass job, each followed by one.

    Meant for the synthesis path of the RAM wrappers, where the small arrays of
    the build are flops clocked word by word.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    w = build.max_width
    jobs = [C.make_job(rng, build, w, 10, build.max_disp, window=3, rectify=1, grid="radial",
                       base=0x1000_0000),
            C.make_job(rng, build, w, 12, build.max_disp, window=5, pix12=1, base=0x2000_0000)]
    for job in jobs:
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    for line in RANDOM_LATENCY:
        case.cmd(*line)
    case.comment("idle after reset")
    case.cmd("wait", IDLE_GAP)
    case.write(C.IRQ_ENABLE, 0x1F)
    for job in jobs:
        next_job(case, engine, build, job)
        case.comment("idle after the job")
        case.cmd("wait", IDLE_GAP)
    case.cmd("check_idle")
    return case


# THE LIST

def _bypass(test_id, w, h, d, reqs, build=DEFAULT, tags=(), seed=1, **args):
    return Test(test_id, list(reqs), gen_job, build, list(tags), seed,
                dict(w=w, h=h, d=d, **args))


TESTS = [
    Test("TOP-REG-01", ["REQ-REG-01", "REQ-RST-01"], gen_registers, tags=["regs"]),
    Test("TOP-REG-02", ["REQ-REG-01", "REQ-BLD-01"], gen_registers, "w256_d64_l8",
         ["regs", "sweep"], seed=2),
    Test("TOP-REG-03", ["REQ-REG-01", "REQ-BLD-01"], gen_registers, "w256_d128_l32",
         ["regs", "sweep"], seed=3),
    Test("TOP-REF-01", ["REQ-REG-02"], gen_refusals, tags=["regs", "negative"]),
    Test("TOP-REF-02", ["REQ-REG-02", "REQ-BLD-01"], gen_refusals, "w256_d64_l8",
         ["regs", "negative", "sweep"], seed=2),
    Test("TOP-REF-03", ["REQ-REG-02", "REQ-BLD-01"], gen_refusals, "w256_d128_l32",
         ["regs", "negative", "sweep"], seed=3),

    _bypass("TOP-BYP-01", 64, 16, 32, ["REQ-FUN-01", "REQ-FUN-02", "REQ-JOB-02"],
            tags=["bypass"], odd=False),
    _bypass("TOP-BYP-02", 65, 16, 32, ["REQ-FUN-01", "REQ-FUN-02", "REQ-MEM-01"],
            tags=["bypass"], seed=2),
    _bypass("TOP-BYP-03", 333, 12, 32, ["REQ-FUN-01", "REQ-FUN-02", "REQ-MEM-01"],
            tags=["bypass"], seed=3),
    _bypass("TOP-BYP-04", 1024, 8, 32, ["REQ-FUN-01", "REQ-FUN-02"], tags=["bypass"], seed=4),
    _bypass("TOP-BYP-05", 64, 16, 128, ["REQ-FUN-01", "REQ-FUN-02", "REQ-FUN-06"],
            tags=["bypass"], seed=5),
    _bypass("TOP-BYP-06", 333, 10, 128, ["REQ-FUN-01", "REQ-FUN-02", "REQ-FUN-06"],
            tags=["bypass"], seed=6),
    _bypass("TOP-BYP-07", 1024, 8, 128, ["REQ-FUN-01", "REQ-FUN-02", "REQ-FUN-06"],
            tags=["bypass"], seed=7),
    _bypass("TOP-BYP-08", 65, 12, 128, ["REQ-FUN-01", "REQ-FUN-02", "REQ-FUN-06"],
            tags=["bypass"], seed=8),
    _bypass("TOP-BYP-09", 100, 10, 32, ["REQ-FUN-06"], tags=["bypass"], seed=9),
    Test("TOP-BYP-10", ["REQ-MEM-05", "REQ-MEM-03"], gen_overlap, tags=["bypass", "address"],
         seed=171, args=dict(w=64, h=8, d=32, onto="disp", offset=4, odd=False)),
    Test("TOP-BYP-11", ["REQ-MEM-05", "REQ-MEM-03"], gen_overlap, tags=["bypass", "address"],
         seed=172, args=dict(w=67, h=9, d=32, onto="left", offset=3 * 67 + 5)),
    Test("TOP-BYP-12", ["REQ-MEM-05", "REQ-FUN-01"], gen_top_plane,
         tags=["bypass", "address"], seed=173, args=dict(w=67, h=9, d=32, plane="conf")),
    Test("TOP-BYP-13", ["REQ-MEM-05", "REQ-FUN-01"], gen_top_plane,
         tags=["bypass", "address"], seed=174, args=dict(w=67, h=9, d=32, plane="disp")),
    Test("TOP-BYP-14", ["REQ-MEM-05", "REQ-FUN-03"], gen_top_plane,
         tags=["bypass", "address"], seed=175, args=dict(w=67, h=9, d=32, plane="left", pix12=1)),
    Test("TOP-BYP-15", ["REQ-MEM-05", "REQ-FUN-01"], gen_top_plane,
         tags=["bypass", "address"], seed=176, args=dict(w=67, h=9, d=32, plane="right")),
    _bypass("TOP-PIX-01", 333, 10, 64, ["REQ-FUN-03", "REQ-MEM-01"], tags=["bypass"],
            seed=11, pix12=1),
    _bypass("TOP-PIX-02", 64, 16, 32, ["REQ-FUN-03"], tags=["bypass"], seed=12, pix12=1),
    _bypass("TOP-MEM-01", 200, 12, 64, ["REQ-MEM-02", "REQ-MEM-03", "REQ-MEM-04"],
            tags=["bypass", "memory"], seed=21, memory=STRESS),
    _bypass("TOP-MEM-02", 77, 20, 32, ["REQ-MEM-01", "REQ-MEM-03"], tags=["bypass", "memory"],
            seed=22, memory=STRESS),
    _bypass("TOP-MEM-03", 256, 8, 32, ["REQ-MEM-04"], tags=["bypass", "memory"], seed=23,
            memory=THROUGHPUT),
    _bypass("TOP-MEM-04", 130, 12, 64, ["REQ-MEM-04"], tags=["bypass", "memory"], seed=24,
            memory=[("latency", 1, 4), ("reorder", 0)]),

    _bypass("TOP-BLD-01", 256, 12, 64, ["REQ-BLD-01", "REQ-FUN-01"], "w256_d64_l8",
            ["bypass", "sweep"], seed=31),
    _bypass("TOP-BLD-02", 64, 10, 32, ["REQ-BLD-01", "REQ-FUN-01"], "w256_d64_l8",
            ["bypass", "sweep"], seed=32, pix12=1),
    _bypass("TOP-BLD-03", 256, 10, 128, ["REQ-BLD-01", "REQ-FUN-01"], "w256_d128_l32",
            ["bypass", "sweep"], seed=33),
    _bypass("TOP-BLD-04", 70, 12, 32, ["REQ-BLD-01", "REQ-FUN-06"], "w256_d128_l32",
            ["bypass", "sweep"], seed=34),

    _bypass("TOP-BLD-05", 16, 8, 8, ["REQ-BLD-01", "REQ-FUN-01"], "w16_d8_l4",
            ["bypass", "sweep"], seed=35),
    _bypass("TOP-BLD-06", 512, 8, 128, ["REQ-BLD-01", "REQ-FUN-01", "REQ-FUN-06"],
            "w512_d128_l32", ["bypass", "sweep"], seed=36),
    Test("TOP-RAM-01", ["REQ-PWR-03", "REQ-BLD-01", "REQ-FUN-05"], gen_flop_arrays,
         "w16_d8_l4", ["rectify", "sweep", "rams"], seed=37, synthesis_rams=True),

    Test("TOP-RST-01", ["REQ-RST-01", "REQ-RST-02"], gen_reset, tags=["reset"]),
    Test("TOP-RST-02", ["REQ-RST-02", "REQ-FUN-05"], gen_reset_rectify, tags=["reset", "rectify"],
         seed=26),
    Test("TOP-RST-03", ["REQ-RST-02", "REQ-JOB-03"], gen_reset_abort, tags=["reset", "abort"],
         seed=27),
    Test("TOP-RST-04", ["REQ-RST-02", "REQ-MEM-02"], gen_reset_writes, tags=["reset"], seed=28),
    Test("TOP-RST-05", ["REQ-RST-01", "REQ-RST-02"], gen_short_reset, tags=["reset"], seed=29,
         args=dict(phase="start")),
    Test("TOP-RST-06", ["REQ-RST-02", "REQ-MEM-04"], gen_short_reset, tags=["reset"], seed=30,
         args=dict(phase="reads")),
    Test("TOP-RST-07", ["REQ-RST-02", "REQ-MEM-04"], gen_short_reset, tags=["reset"], seed=31,
         args=dict(phase="writes")),
    Test("TOP-RST-08", ["REQ-RST-02", "REQ-MEM-02"], gen_reset_writes, tags=["reset"], seed=32,
         args=dict(hold=2, checks=True)),
    Test("TOP-RST-09", ["REQ-RST-02", "REQ-JOB-02"], gen_short_reset, tags=["reset"], seed=33,
         args=dict(phase="last_b")),
    Test("TOP-RST-10", ["REQ-RST-02", "REQ-FUN-05"], gen_short_reset, tags=["reset", "rectify"],
         seed=34, args=dict(phase="prefetch")),
    Test("TOP-RST-11", ["REQ-RST-02", "REQ-JOB-03"], gen_short_reset, tags=["reset", "abort"],
         seed=35, args=dict(phase="abort")),
    Test("TOP-RST-12", ["REQ-RST-02", "REQ-FUN-05"], gen_reset_rectify, tags=["reset", "rectify"],
         seed=36, args=dict(hold=2, checks=True)),
    Test("TOP-RST-13", ["REQ-RST-02", "REQ-JOB-01"], gen_short_reset, tags=["reset", "queue"],
         seed=37, args=dict(phase="queue")),

    _bypass("TOP-PRF-01", 640, 480, 128, ["REQ-PERF-01"], tags=["bypass", "perf", "long"],
            seed=41, memory=THROUGHPUT, perf=8.5, odd=False, scene="terrain_640_8"),
    _bypass("TOP-PRF-02", 640, 480, 32, ["REQ-PERF-02"], tags=["bypass", "perf", "long"],
            seed=42, memory=THROUGHPUT, perf=2.3, odd=False, scene="terrain_640_8"),
    _bypass("TOP-PRF-03", 640, 480, 32, ["REQ-PERF-02", "REQ-FUN-05"],
            tags=["rectify", "perf", "long"], seed=43, memory=THROUGHPUT, perf=2.3, odd=False,
            rectify=1, pix12=1, scene="terrain_640_12"),
    _bypass("TOP-PRF-04", 640, 480, 128, ["REQ-PERF-01", "REQ-FUN-05"],
            tags=["rectify", "perf", "long"], seed=44, memory=THROUGHPUT, perf=8.5, odd=False,
            rectify=1, scene="terrain_640_8_radial"),
    _bypass("TOP-PRF-05", 640, 480, 32, ["REQ-PERF-02", "REQ-FUN-05"],
            tags=["rectify", "perf", "long"], seed=45, memory=THROUGHPUT, perf=2.3, odd=False,
            rectify=1, scene="terrain_640_8"),
    _bypass("TOP-PRF-06", 640, 480, 32, ["REQ-PERF-02", "REQ-FUN-05"],
            tags=["rectify", "perf", "long"], seed=46, memory=THROUGHPUT, perf=2.3, odd=False,
            rectify=1, scene="terrain_640_8_radial"),
    _bypass("TOP-PRF-07", 640, 480, 128, ["REQ-PERF-01", "REQ-FUN-05", "REQ-FUN-03"],
            tags=["rectify", "perf", "long"], seed=47, memory=THROUGHPUT, perf=8.5, odd=False,
            rectify=1, pix12=1, scene="terrain_640_12"),
    # measured only: the requirements set no figure at width 1024
    _bypass("TOP-PRF-08", 1024, 480, 32, ["REQ-FUN-05"], tags=["rectify", "perf", "long"],
            seed=48, memory=THROUGHPUT, perf=0.0, odd=False, rectify=1, pix12=1,
            grid="radial"),

    # rectified throughput under 200-cycle latency, against the requirements' limit at
    # D = 32; a stall per band of grid rows would show at width 64
    _bypass("TOP-PRF-09", 64, 240, 32, ["REQ-FUN-05", "REQ-MEM-04"], tags=["rectify", "perf"],
            seed=49, memory=SLOW_THROUGHPUT, perf=2.3, odd=False, rectify=1, grid="radial"),
    _bypass("TOP-PRF-10", 1024, 48, 32, ["REQ-FUN-05", "REQ-MEM-04"], tags=["rectify", "perf"],
            seed=50, memory=SLOW_THROUGHPUT, perf=2.3, odd=False, rectify=1),

    _bypass("TOP-WIN-01", 97, 12, 32, ["REQ-FUN-04"], tags=["window"], seed=51, window=3),
    _bypass("TOP-WIN-02", 333, 10, 64, ["REQ-FUN-04"], tags=["window"], seed=52, window=5),
    _bypass("TOP-WIN-03", 64, 16, 128, ["REQ-FUN-04"], tags=["window"], seed=53, window=5,
            pix12=1),
    _bypass("TOP-RCT-01", 64, 16, 32, ["REQ-FUN-05"], tags=["rectify"], seed=61, rectify=1),
    _bypass("TOP-RCT-02", 333, 24, 64, ["REQ-FUN-05", "REQ-MEM-01"], tags=["rectify"],
            seed=62, rectify=1, grid="radial"),
    _bypass("TOP-RCT-03", 200, 20, 32, ["REQ-FUN-05", "REQ-FUN-03"], tags=["rectify"],
            seed=63, rectify=1, pix12=1, grid="radial", memory=STRESS),
    _bypass("TOP-RCT-04", 1024, 8, 32, ["REQ-FUN-05"], tags=["rectify"], seed=64, rectify=1),
    _bypass("TOP-RCT-05", 333, 24, 64, ["REQ-FUN-05", "REQ-MEM-03"], tags=["rectify"],
            seed=65, rectify=1, grid="outside", window=3),
    Test("TOP-RCT-06", ["REQ-FUN-05", "REQ-FUN-03", "REQ-MEM-04"], gen_thrash,
         tags=["rectify"], seed=66,
         args=dict(w=256, h=40, d=32, pix12=1, grid="zigzag", window=5)),
    Test("TOP-RCT-09", ["REQ-FUN-05", "REQ-MEM-01"], gen_odd_strides, tags=["rectify"],
         seed=69),
    Test("TOP-RCT-10", ["REQ-MEM-05", "REQ-FUN-05"], gen_top_plane, tags=["rectify", "address"],
         seed=177, args=dict(w=67, h=9, d=32, plane="left", rectify=1, grid="radial")),
    Test("TOP-RCT-11", ["REQ-MEM-05", "REQ-FUN-05", "REQ-FUN-03"], gen_top_plane,
         tags=["rectify", "address"], seed=178,
         args=dict(w=67, h=9, d=32, plane="right", rectify=1, pix12=1)),
    Test("TOP-RCT-12", ["REQ-MEM-05", "REQ-FUN-05"], gen_top_plane, tags=["rectify", "address"],
         seed=179, args=dict(w=67, h=20, d=32, plane="grid", rectify=1, grid="radial")),
    Test("TOP-RCT-07", ["REQ-FUN-05", "REQ-JOB-02", "REQ-MEM-04"], gen_late_prefetch,
         tags=["rectify"], seed=67),
    Test("TOP-RCT-08", ["REQ-FUN-05", "REQ-ERR-03"], gen_late_halt,
         tags=["rectify", "error", "negative"], seed=68),
    Test("TOP-QUE-01", ["REQ-JOB-01", "REQ-JOB-02"], gen_queue, tags=["queue"], seed=71),
    Test("TOP-QUE-02", ["REQ-JOB-01", "REQ-JOB-02", "REQ-JOB-03", "REQ-REG-02"],
         gen_full_abort, tags=["queue", "abort", "negative"], seed=72),
    Test("TOP-ABT-01", ["REQ-JOB-03", "REQ-JOB-02"], gen_abort, tags=["abort"], seed=81),
    Test("TOP-ABT-02", ["REQ-JOB-03", "REQ-JOB-01"], gen_abort, tags=["abort"], seed=82,
         args=dict(bursts=30, queued=3)),
    Test("TOP-ABT-03", ["REQ-JOB-03", "REQ-REG-02"], gen_abort_idle,
         tags=["abort", "negative"], seed=83),
    Test("TOP-ABT-04", ["REQ-JOB-03", "REQ-FUN-05"], gen_abort_fills,
         tags=["abort", "rectify", "negative"], seed=84),
    Test("TOP-ABT-06", ["REQ-JOB-03", "REQ-MEM-02"], gen_abort, tags=["abort"], seed=84,
         args=dict(stall=(20000, 4000, 3000), size=(1024, 32, 32), pix12=1)),
    Test("TOP-ABT-05", ["REQ-JOB-03"], gen_abort, tags=["abort"], seed=85,
         args=dict(bursts=400, size=(1024, 24, 64))),
    Test("TOP-ERR-01", ["REQ-ERR-01"], gen_bus_error, tags=["error", "negative"], seed=91,
         args=dict(channel="rd", resp=C.RESP_SLVERR)),
    Test("TOP-ERR-02", ["REQ-ERR-01"], gen_bus_error, tags=["error", "negative"], seed=92,
         args=dict(channel="wr", resp=C.RESP_DECERR)),
    Test("TOP-ERR-03", ["REQ-ERR-02"], gen_protocol_error, tags=["error", "negative"], seed=93,
         args=dict(fault="unknown_rid")),
    Test("TOP-ERR-04", ["REQ-ERR-02"], gen_protocol_error, tags=["error", "negative"], seed=94,
         args=dict(fault="early_rlast")),
    Test("TOP-ERR-05", ["REQ-ERR-02"], gen_protocol_error, tags=["error", "negative"], seed=95,
         args=dict(fault="missing_rlast")),
    Test("TOP-ERR-06", ["REQ-ERR-02"], gen_protocol_error, tags=["error", "negative"], seed=96,
         args=dict(fault="exokay_r")),
    Test("TOP-ERR-07", ["REQ-ERR-02"], gen_protocol_error, tags=["error", "negative"], seed=97,
         args=dict(fault="stray_b")),
    Test("TOP-ERR-08", ["REQ-ERR-02"], gen_protocol_error, tags=["error", "negative"], seed=98,
         args=dict(fault="exokay_b")),
    Test("TOP-ERR-11", ["REQ-ERR-01", "REQ-JOB-01"], gen_bus_error,
         tags=["error", "negative"], seed=101, args=dict(channel="rd", queued=True)),
    Test("TOP-ERR-12", ["REQ-ERR-02", "REQ-JOB-01"], gen_protocol_error,
         tags=["error", "negative"], seed=102, args=dict(fault="early_rlast", queued=True)),
    Test("TOP-ERR-13", ["REQ-ERR-01"], gen_bus_error, tags=["error", "negative"], seed=103,
         args=dict(channel="rd", resp=C.RESP_DECERR)),
    Test("TOP-ERR-14", ["REQ-ERR-01"], gen_bus_error, tags=["error", "negative"], seed=104,
         args=dict(channel="wr", resp=C.RESP_SLVERR)),
    Test("TOP-ERR-19", ["REQ-ERR-02"], gen_idle_strays, tags=["error", "negative"], seed=109,
         args=dict(strays=[("b", 6), ("b", 1), ("r", 0), ("r", 5)])),
    Test("TOP-ERR-20", ["REQ-ERR-02"], gen_idle_strays, tags=["error", "negative"], seed=110,
         args=dict(strays=[("b", 6), ("b", 1), ("r", 1)], gap=40)),
    Test("TOP-ERR-09", ["REQ-ERR-03"], gen_halt, tags=["error", "negative"], seed=99,
         args=dict(fault="lose_r")),
    Test("TOP-ERR-10", ["REQ-ERR-03"], gen_halt, tags=["error", "negative"], seed=100,
         args=dict(fault="lose_b")),
    Test("TOP-ABT-07", ["REQ-JOB-03", "REQ-JOB-02"], gen_abort_race, tags=["abort"], seed=86,
         args=dict(offsets=range(-6, 9))),
    Test("TOP-ABT-08", ["REQ-JOB-03", "REQ-ERR-01"], gen_abort_race,
         tags=["abort", "error", "negative"], seed=87,
         args=dict(offsets=range(-3, 4), anchor="err", latency=(40, 20),
                   fault=("slverr_first_beat", 8))),
    Test("TOP-ABT-09", ["REQ-JOB-03", "REQ-ERR-01"], gen_abort_race,
         tags=["abort", "error", "negative"], seed=88,
         args=dict(offsets=range(-3, 4), anchor="err", latency=(40, 20),
                   fault=("slverr_b", 8))),
    Test("TOP-ERR-15", ["REQ-ERR-02", "REQ-JOB-02"], gen_idle_strays,
         tags=["error", "negative"], seed=105, args=dict(strays=[("b", 0)])),
    Test("TOP-ERR-16", ["REQ-ERR-02", "REQ-JOB-02"], gen_idle_strays,
         tags=["error", "negative"], seed=106, args=dict(strays=[("r", 0)])),
    Test("TOP-ERR-17", ["REQ-ERR-02", "REQ-JOB-02"], gen_idle_strays,
         tags=["error", "negative"], seed=107, args=dict(strays=[("b", 6), ("b", 1)])),
    Test("TOP-ERR-18", ["REQ-ERR-02", "REQ-JOB-02"], gen_idle_strays,
         tags=["error", "negative"], seed=108,
         args=dict(strays=[("r", 2), ("b", 1)], together=True)),
] + [
    Test("TOP-ECC-%02d" % (2 * k + flips), ["REQ-ECC-0%d" % flips], gen_secded,
         tags=["secded", "negative"], seed=110 + 2 * k + flips,
         args=dict(ram=ram, flips=flips))
    for k, ram in enumerate(RAM_CLASSES) for flips in (1, 2)
] + [
    # double errors in right-camera words: every left pixel that could match the
    # damaged descriptors must be flagged
    Test("TOP-ECC-%02d" % (13 + k), ["REQ-ECC-02"], gen_secded, tags=["secded", "negative"],
         seed=131 + k, args=dict(ram=ram, flips=2, camera=1))
    for k, ram in enumerate(("cache", "pixline", "desc"))
] + [
    # cache data in cache mode: the word is read by every coordinate that uses it
    # until its line is refilled
    Test("TOP-ECC-16", ["REQ-ECC-01", "REQ-FUN-05"], gen_secded, tags=["secded", "rectify"],
         seed=136, args=dict(ram="cache", flips=1, rectify=1)),
    Test("TOP-ECC-17", ["REQ-ECC-02", "REQ-FUN-05"], gen_secded,
         tags=["secded", "rectify", "negative"], seed=137,
         args=dict(ram="cache", flips=2, rectify=1)),
    Test("TOP-ECC-18", ["REQ-ECC-02", "REQ-FUN-05", "REQ-FUN-03"], gen_secded,
         tags=["secded", "rectify", "negative"], seed=138,
         args=dict(ram="cache", flips=2, rectify=1, pix12=1, camera=1, grid="zigzag",
                   size=(256, 40), rewritten=True)),
    Test("TOP-ECC-19", ["REQ-ECC-01", "REQ-FUN-05"], gen_secded, tags=["secded", "rectify"],
         seed=139, args=dict(ram="cache", flips=1, rectify=1, pix12=1, grid="zigzag",
                             size=(256, 40), rewritten=True)),
] + [
    # one flip in every RAM of the classes that have more than one
    Test("TOP-ECC-%02d" % (20 + 2 * k + flips - 1), ["REQ-ECC-0%d" % flips], gen_secded_every,
         tags=["secded", "negative"], seed=150 + 2 * k + flips, args=dict(ram=ram, flips=flips))
    for k, ram in enumerate(("cache", "pixline", "desc", "path")) for flips in (1, 2)
] + [
    # port timing: back-to-back APB transfers, counters read at and around a job's end
    Test("TOP-APB-01", ["REQ-REG-01", "REQ-RST-02"], gen_apb_port, tags=["regs", "negative"],
         seed=161),
    Test("TOP-APB-02", ["REQ-JOB-02", "REQ-REG-01"], gen_apb_records, tags=["regs", "queue"],
         seed=162),
    Test("TOP-CNT-01", ["REQ-JOB-02", "REQ-FUN-05"], gen_cycles, tags=["counters", "rectify"],
         seed=163),
    Test("TOP-CNT-02", ["REQ-ECC-01", "REQ-ECC-02", "REQ-JOB-02"], gen_ecc_at_end,
         tags=["counters", "secded", "negative"], seed=164),
    Test("TOP-CNT-03", ["REQ-ERR-01", "REQ-JOB-02"], gen_bus_error_at_end,
         tags=["counters", "error", "negative"], seed=165),
] + [
    # the netlist run and the power cases, which also run on the RTL
    _bypass("TOP-GLS-01", 64, 8, 32, ["REQ-NET-01"], LAYOUT, ["netlist", "long"], seed=140),
    Test("TOP-GLS-02", ["REQ-NET-01", "REQ-SPK-01"], gen_speckle, LAYOUT, ["netlist", "long"],
         seed=240, args=dict(w=64, h=24, family="blobs", require=needs_removals(4))),
    Test("TOP-PWR-01", ["REQ-PWR-01"], gen_power_job, POWER, ["power", "long"], seed=141,
         args=dict(w=128, h=64, d=32)),
    Test("TOP-PWR-02", ["REQ-PWR-01"], gen_power_job, POWER, ["power", "long"], seed=142,
         args=dict(w=128, h=64, d=128)),
    Test("TOP-PWR-03", ["REQ-PWR-02"], gen_power_idle, POWER, ["power", "long"], seed=143),
    Test("TOP-PWR-04", ["REQ-PWR-01", "REQ-FUN-05"], gen_power_job, POWER,
         ["power", "rectify", "long"], seed=144, args=dict(w=128, h=64, d=32, rectify=1)),
    Test("TOP-PWR-05", ["REQ-PWR-01", "REQ-FUN-05"], gen_power_job, POWER,
         ["power", "rectify", "long"], seed=145, args=dict(w=128, h=64, d=128, rectify=1)),
    Test("TOP-PWR-06", ["REQ-PWR-01", "REQ-SPK-05"], gen_power_job, POWER,
         ["power", "speckle", "long"], seed=146,
         args=dict(w=128, h=64, d=32, spk_size=100, spk_diff=16)),
    Test("TOP-PWR-07", ["REQ-PWR-01", "REQ-SPK-05"], gen_power_job, POWER,
         ["power", "speckle", "long"], seed=147,
         args=dict(w=128, h=64, d=128, spk_size=100, spk_diff=16)),
] + [
    Test("TOP-ACC-01", ["REQ-ACC-01"], gen_accuracy, tags=["accuracy", "long"], seed=121,
         args=dict(scene="terrain_320_8", limits=dict(within=0.95, density=0.90))),
    Test("TOP-ACC-02", ["REQ-ACC-01", "REQ-FUN-03"], gen_accuracy, tags=["accuracy", "long"],
         seed=122, args=dict(scene="terrain_320_12", limits=dict(within=0.95, density=0.90))),
    Test("TOP-ACC-03", ["REQ-ACC-01", "REQ-FUN-05"], gen_accuracy, tags=["accuracy", "long"],
         seed=123,
         args=dict(scene="terrain_320_8_radial", limits=dict(within=0.95, density=0.90))),
    Test("TOP-ACC-04", ["REQ-ACC-02"], gen_accuracy, tags=["accuracy", "long"], seed=124,
         args=dict(scene="plane_320_8", limits=dict(rms=0.3))),
]

from stripe_fault_tests import STRIPE_FAULT_TESTS  # noqa: E402
TESTS += STRIPE_FAULT_TESTS

# SPECKLE FILTER TESTS
# Bit-exact jobs with the filter on at 64 wide and 16 to 40 rows, at widths 333
# and 1024 with few rows, and the job flow around the rows the filter holds.
SPK = ["REQ-SPK-01"]
TESTS += [
    Test("TOP-SPK-01", SPK + ["REQ-SPK-02"], gen_speckle, tags=["speckle"], seed=201,
         args=dict(w=64, h=24, family="blobs", require=needs_removals(4))),
    Test("TOP-SPK-02", SPK + ["REQ-FUN-02"], gen_speckle, tags=["speckle"], seed=202,
         args=dict(w=333, h=12, family="random", require=needs_removals(8))),
    Test("TOP-SPK-03", SPK + ["REQ-FUN-02", "REQ-SPK-04"], gen_speckle, tags=["speckle"],
         seed=203, args=dict(w=1024, h=8, family="comb", size=255,
                             require=all_of(needs_removals(8), needs_comb(3)))),
    Test("TOP-SPK-04", SPK + ["REQ-SPK-03"], gen_speckle, tags=["speckle"], seed=204,
         args=dict(w=64, h=24, family="checker", size=1, diff=0, require=needs_singles(0.2))),
    Test("TOP-SPK-05", SPK + ["REQ-SPK-03"], gen_speckle, tags=["speckle"], seed=205,
         args=dict(w=64, h=32, family="random", size=255, diff=255,
                   require=needs_removals(4))),
    Test("TOP-SPK-06", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=206,
         args=dict(w=64, h=32, family="comb", size=255, diff=16, require=needs_comb(2))),
    Test("TOP-SPK-07", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=207,
         args=dict(w=64, h=32, family="u", size=255, diff=16, require=needs_late_merge(1))),
    Test("TOP-SPK-08", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=208,
         args=dict(w=64, h=32, family="spiral", size=255, diff=16,
                   require=needs_late_merge(2))),
    Test("TOP-SPK-09", SPK + ["REQ-SPK-03"], gen_speckle, tags=["speckle"], seed=209,
         args=dict(w=64, h=40, family="sliver", size=255, diff=16, require=needs_heights(16))),
    Test("TOP-SPK-10", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=210,
         args=dict(w=64, h=24, family="border", require=needs_borders)),
    Test("TOP-SPK-11", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=211,
         args=dict(w=64, h=24, family="checker", size=8, diff=0, require=needs_singles(0.3))),
    Test("TOP-SPK-12", SPK + ["REQ-SPK-03"], gen_speckle_limits, tags=["speckle"], seed=212,
         args=dict(w=64, h=32, family="limits", limit="size")),
    Test("TOP-SPK-13", SPK + ["REQ-SPK-03"], gen_speckle_limits, tags=["speckle"], seed=213,
         args=dict(w=64, h=32, family="blobs", limit="diff")),
    Test("TOP-SPK-14", SPK + ["REQ-SPK-05"], gen_speckle, tags=["speckle"], seed=214,
         args=dict(w=64, h=32, family="dense", size=255, step=4,
                   require=needs_removals(6, 0.2))),
    Test("TOP-SPK-15", SPK + ["REQ-FUN-05"], gen_speckle, tags=["speckle", "rectify"],
         seed=215, args=dict(w=64, h=24, family="blobs", rectify=1, grid="radial")),
    Test("TOP-SPK-16", SPK + ["REQ-FUN-05", "REQ-FUN-03"], gen_speckle,
         tags=["speckle", "rectify"], seed=216,
         args=dict(w=96, h=20, family="random", rectify=1, pix12=1, window=3)),
    Test("TOP-SPK-17", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=217,
         args=dict(w=64, h=8, family="blobs", require=needs_borders)),
    Test("TOP-SPK-18", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=218,
         args=dict(w=64, h=15, family="border", require=needs_borders)),
    Test("TOP-SPK-19", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=219,
         args=dict(w=64, h=20, family="sliver", size=255, require=needs_removals(4))),
    Test("TOP-SPK-20", SPK + ["REQ-SPK-04"], gen_speckle, tags=["speckle"], seed=220,
         args=dict(w=64, h=21, family="border", require=needs_borders)),
    Test("TOP-SPK-21", ["REQ-REG-01", "REQ-BLD-01", "REQ-SPK-06"], gen_registers, SHORT_ROWS,
         ["regs", "speckle", "sweep"], seed=221),
    Test("TOP-SPK-22", SPK + ["REQ-BLD-01", "REQ-SPK-06"], gen_speckle, SHORT_ROWS,
         ["speckle", "sweep"], seed=222,
         args=dict(w=64, h=24, family="sliver", size=255, require=needs_heights(8))),
    Test("TOP-SPK-23", SPK + ["REQ-SPK-02", "REQ-JOB-01"], gen_speckle_sequence,
         tags=["speckle", "queue"], seed=223,
         args=dict(settings=[(100, 16), (0, 0), (255, 255), (0, 42), (1, 0)], queued=True)),
    Test("TOP-SPK-24", SPK + ["REQ-SPK-02", "REQ-JOB-02"], gen_speckle_sequence,
         tags=["speckle", "counters"], seed=224,
         args=dict(settings=[(100, 16), (0, 42), (255, 0), (0, 0)])),
    Test("TOP-SPK-25", SPK + ["REQ-JOB-03"], gen_speckle_abort, tags=["speckle", "abort"],
         seed=225, args=dict(rows_done=4, queued=0)),
    Test("TOP-SPK-26", SPK + ["REQ-JOB-03"], gen_speckle_abort, tags=["speckle", "abort"],
         seed=226, args=dict(rows_left=6, queued=1)),
    Test("TOP-SPK-27", SPK + ["REQ-RST-02"], gen_speckle_reset, tags=["speckle", "reset"],
         seed=227, args=dict(rows_done=4)),
    Test("TOP-SPK-28", SPK + ["REQ-RST-02"], gen_speckle_reset, tags=["speckle", "reset"],
         seed=228, args=dict(rows_left=6)),
    Test("TOP-SPK-29", SPK + ["REQ-MEM-04", "REQ-SPK-05"], gen_speckle,
         tags=["speckle", "memory"], seed=229,
         args=dict(w=64, h=32, family="dense", size=255, step=4, memory=STRESS,
                   require=needs_removals(6, 0.2))),
    # six and seven lane groups of the default build, where the cost checker's window
    # row sums overflowed
    Test("TOP-SPK-30", SPK + ["REQ-FUN-06"], gen_speckle, tags=["speckle"], seed=230,
         args=dict(w=88, h=12, d=96, family="blobs")),
    Test("TOP-SPK-31", SPK + ["REQ-FUN-06"], gen_speckle, tags=["speckle"], seed=231,
         args=dict(w=64, h=16, d=112, family="comb", size=255)),
    # jobs 5 and 6 of the random case of seed 2016 on the proof build: a job that
    # completes, then one on the same images aborted around output row 3, 24 times
    Test("TOP-SPK-32", SPK + ["REQ-JOB-03", "REQ-BLD-01"], gen_speckle_replay_sweep,
         "w16_d8_l4", ["speckle", "abort", "sweep"], seed=2016,
         args=dict(done=5, cut=6, stops=[("w", k) for k in range(120, 260, 6)],
                   memory=([("latency", 40, 56), ("reorder", 2), ("ready_low", 36),
                            ("gap", 23)],
                           [("latency", 40, 137), ("reorder", 1), ("ready_low", 0),
                            ("gap", 21)]))),
    Test("TOP-SPK-PRF-11", SPK + ["REQ-SPK-05"], gen_speckle, tags=["speckle", "perf"],
         seed=241, args=dict(w=64, h=240, family="dense", size=255, step=4, memory=THROUGHPUT,
                             perf=0.0, odd=False, require=needs_removals(40, 0.2))),
]

# FORCED PLANES
# The frame of DR-17, the worst frames of the region pool at widths 64 and 1024, and
# combs, U shapes and spirals at pixel scale at width 1024
TESTS += [
    Test("TOP-SPK-33", SPK + ["REQ-SPK-04"], gen_forced_dr17, tags=["speckle", "pool"],
         seed=233, args=dict(size=24)),
    Test("TOP-SPK-34", SPK + ["REQ-SPK-03", "REQ-SPK-04"], gen_forced_dr17,
         tags=["speckle", "pool"], seed=234, args=dict(size=23)),
    Test("TOP-SPK-35", SPK + ["REQ-SPK-04"], gen_forced_checker, tags=["speckle", "pool"],
         seed=235, args=dict(w=64, h=24, size=1, diff=0)),
    Test("TOP-SPK-36", SPK + ["REQ-SPK-04", "REQ-FUN-02"], gen_forced_checker,
         tags=["speckle", "pool"], seed=236, args=dict(w=1024, h=12, size=1, diff=0)),
    Test("TOP-SPK-37", SPK + ["REQ-SPK-04"], gen_forced_checker, tags=["speckle", "pool"],
         seed=237, args=dict(w=64, h=24, size=255, diff=16, merge_rows=True)),
    Test("TOP-SPK-38", SPK + ["REQ-SPK-04", "REQ-FUN-02"], gen_forced_checker,
         tags=["speckle", "pool"], seed=238,
         args=dict(w=1024, h=12, size=255, diff=16, merge_rows=True)),
    Test("TOP-SPK-39", SPK + ["REQ-SPK-04", "REQ-FUN-02"], gen_forced_family,
         tags=["speckle", "pool"], seed=239,
         args=dict(w=1024, h=40, family="comb", require=all_of(needs_removals(20),
                                                                needs_comb(63)))),
    Test("TOP-SPK-40", SPK + ["REQ-SPK-04", "REQ-FUN-02"], gen_forced_family,
         tags=["speckle", "pool"], seed=240,
         args=dict(w=1024, h=40, family="u", require=needs_late_merge(1))),
    Test("TOP-SPK-41", SPK + ["REQ-SPK-04", "REQ-FUN-02"], gen_forced_family,
         tags=["speckle", "pool"], seed=241,
         args=dict(w=1024, h=40, family="spiral", require=needs_late_merge(2))),
    Test("TOP-SPK-42", SPK + ["REQ-JOB-03"], gen_forced_abort,
         tags=["speckle", "pool", "abort"], seed=242),
]

# SECDED injection into the region pool on forced planes: pending-list and free-list
# double errors down to the low-pool rule (DR-18), then single and double flips in the
# free list, the pending list and the parent and fields words of the entries
POOL_ECC = SPK + ["REQ-SPK-07"]
DR17 = dict(plane="dr17", w=64, h=8, size=24, diff=50)
TESTS += [
    Test("TOP-SPK-ECC-71", POOL_ECC + ["REQ-ECC-02", "REQ-BLD-01"], gen_pool_leak, "w16_d8_l4",
         ["speckle", "secded", "negative", "pool", "sweep"], seed=371,
         args=dict(w=16, merge_rows=160, checker_rows=4, pend_flips=56, free_flips=10)),
    Test("TOP-SPK-ECC-72", POOL_ECC + ["REQ-ECC-02", "REQ-FUN-02"], gen_pool_leak,
         tags=["speckle", "secded", "negative", "pool"], seed=372,
         args=dict(w=1024, merge_rows=24, checker_rows=4, pend_flips=56, free_flips=10)),
] + [
    Test("TOP-SPK-ECC-%02d" % k,
         POOL_ECC + sorted({"REQ-ECC-0%d" % pick[2] for pick in picks}),
         gen_pool_secded, build,
         ["speckle", "secded", "pool"] + (["negative"] if any(p[2] == 2 for p in picks)
                                          else []),
         seed=390 if k in (87, 89) else 300 + k, args=dict(picks=picks, **extra))
    for k, build, picks, extra in (
        (73, LAYOUT, [("free", "taken", 1, 1)], {}),
        (74, LAYOUT, [("free", "taken", 2, 1)], {}),
        (75, LAYOUT, [("free", "taken", 2, 2)], {}),
        (76, LAYOUT, [("pend", "merged", 1, 1)], {}),
        (77, LAYOUT, [("pend", "merged", 2, 1)], {}),
        (78, LAYOUT, [("pend", "kept", 2, 1)], dict(size=100)),
        (79, DEFAULT, [("parent", "loser", 1, 1)], dict(plane="comb")),
        (80, DEFAULT, [("parent", "hop2", 2, 1)], DR17),
        (81, LAYOUT, [("fields", "merged", 1, 1)], {}),
        (82, DEFAULT, [("fields", "merged", 2, 1)], dict(plane="comb")),
        (83, LAYOUT, [("fields", "record", 2, 1)], {}),
        (84, LAYOUT, [("parent", "root", 2, 1)], {}),
        (85, DEFAULT, [("parent", "hop2", 1, 1), ("fields", "hop2", 2, 1)], DR17),
        (86, LAYOUT, [("free", "taken", 1, 1), ("pend", "merged", 1, 1),
                      ("parent", "root", 1, 1), ("fields", "merged", 1, 1)], {}),
        # the lookup at (25,2) of DR-17 meets a damaged loser word at hop 1, and the
        # repair's hops meet a second damaged parent word; both flag the pixel above
        (87, DEFAULT, [("parent", "loser", 2, 1), ("parent", "repair", 2, 1)], DR17),
        # the same, with the merged-away mark of the second word's entry damaged too: the
        # repair stops there, and the rest of the region is removed
        (89, DEFAULT, [("parent", "loser", 2, 1), ("parent", "repair", 2, 1),
                       ("fields", "merged", 2, 1)], DR17),
    )
] + [
    # a cut join and a damaged record, read by a lookup as the region grows, in one region
    Test("TOP-SPK-ECC-88", POOL_ECC + ["REQ-ECC-02"], gen_pool_secded_cut,
         tags=["speckle", "secded", "negative", "pool"], seed=388,
         args=dict(ram="fields", kind="record", plane="u")),
    Test("TOP-SPK-ECC-90", POOL_ECC + ["REQ-ECC-02"], gen_forced_check_repair, LAYOUT,
         tags=["speckle", "secded", "negative", "pool"], seed=390),
    Test("TOP-SPK-ECC-91", POOL_ECC + ["REQ-ECC-02"], gen_forced_winner_repair, LAYOUT,
         tags=["speckle", "secded", "negative", "pool"], seed=391),
    Test("TOP-SPK-ECC-92", POOL_ECC + ["REQ-ECC-02"], gen_forced_limit_repair, LAYOUT,
         tags=["speckle", "secded", "negative", "pool"], seed=392),
]

# The terrain accuracy runs and the 640x480 throughput runs with the filter on
TESTS += [
    Test("TOP-SPK-ACC-%02d" % k, SPK + ["REQ-ACC-01", "REQ-SPK-05"], gen_accuracy,
         tags=["speckle", "accuracy", "long"], seed=250 + k,
         args=dict(scene=scene, limits=dict(within=0.95, density=0.90), **FILTER_ON))
    for k, scene in ((1, "terrain_320_8"), (2, "terrain_320_12"), (3, "terrain_320_8_radial"))
] + [
    _bypass("TOP-SPK-PRF-%02d" % k, 640, 480, d, SPK + ["REQ-PERF-0%d" % (1 if d == 128 else 2),
                                                        "REQ-FUN-05", "REQ-SPK-05"],
            tags=["speckle", "rectify", "perf", "long"], seed=250 + k, memory=THROUGHPUT,
            perf=8.5 if d == 128 else 2.3, odd=False, rectify=1, pix12=pix12, scene=scene,
            **FILTER_ON)
    for k, d, pix12, scene in ((3, 32, 1, "terrain_640_12"), (4, 128, 0, "terrain_640_8_radial"),
                               (5, 32, 0, "terrain_640_8"), (6, 32, 0, "terrain_640_8_radial"),
                               (7, 128, 1, "terrain_640_12"))
] + [
    Test("TOP-SPK-PRF-12", SPK + ["REQ-PERF-02", "REQ-SPK-05"], gen_speckle,
         tags=["speckle", "perf", "long"], seed=242,
         args=dict(w=640, h=480, family="dense", size=255, step=4, memory=THROUGHPUT,
                   perf=2.3, odd=False, require=needs_removals(400, 0.2))),
]

TESTS += [
    speckle_random(seed, "TOP-SPK-RND-%02d" % (k + 1), profile=profile)
    for k, (seed, profile) in enumerate(SPK_RANDOM_SHORT)
] + [
    speckle_random(seed, "TOP-SPK-RND-%02d" % (k + 1 + len(SPK_RANDOM_SHORT)),
                   ("speckle", "random", "long"), profile=profile)
    for k, (seed, profile) in enumerate(SPK_RANDOM_LONG)
]

# SECDED injection into the filter's delay store, marks and links
SPK_ECC = SPK + ["REQ-SPK-07"]
TESTS += [
    Test("TOP-SPK-ECC-%02d" % k, SPK_ECC + ["REQ-ECC-0%d" % (1 if picks[0][2] == 1 else 2)],
         gen_speckle_secded, tags=["speckle", "secded"] + (["negative"] if picks[0][2] == 2
                                                           else []),
         seed=300 + k, args=dict(picks=picks, **extra))
    for k, picks, extra in (
        (1, [("store", "removed", 1, 1)], {}),
        (2, [("store", "removed", 2, 1)], {}),
        (3, [("store", "kept_reuse", 2, 1)], dict(h=32)),
        (4, [("mark", "removed", 1, 1)], {}),
        (5, [("mark", "removed", 2, 1)], {}),
        (6, [("mark", "kept", 2, 1)], {}),
        (7, [("mark", "removed_input", 2, 1)], {}),
        (8, [("link", "root", 1, 1)], {}),
        (9, [("link", "root", 2, 1)], {}),
        (10, [("link", "mid_walk", 2, 1)], {}),
        (11, [("link", "before_merge", 2, 1)], dict(family="limits", size=100)),
        (12, [("link", "link", 2, 1), ("store", "flag_read", 1, 1)], {}),
        (13, [("link", "link", 2, 1), ("store", "flag_read", 2, 1)], {}),
        (14, [("link", "link", 2, 1), ("store", "write_back", 2, 1)], {}),
        (15, [("store", "removed", 1, 4), ("store", "kept", 1, "every")], dict(h=32)),
        (16, [("store", "removed", 2, 4), ("store", "kept", 2, "every")], dict(h=32)),
        (17, [("mark", "removed", 1, 4), ("mark", "kept", 1, "every")], dict(h=32)),
        (18, [("mark", "removed", 2, 4), ("mark", "kept", 2, "every")], dict(h=32)),
        (19, [("link", "link", 1, 6)], {}),
        (20, [("link", "link", 2, 6)], {}),
    )
] + [
    # rows held 12: the second use of a bank, after a first use whose writes are known
    Test("TOP-SPK-ECC-21", SPK_ECC + ["REQ-ECC-02", "REQ-BLD-01"], gen_speckle_secded,
         SHORT_ROWS, ["speckle", "secded", "negative", "sweep"], seed=321,
         args=dict(picks=[("link", "reuse", 2, 1), ("store", "kept_reuse", 2, 1),
                          ("mark", "kept_reuse", 2, 1)], h=24)),
    Test("TOP-SPK-ECC-22", SPK_ECC + ["REQ-ECC-01", "REQ-FUN-02"], gen_speckle_secded,
         tags=["speckle", "secded"], seed=322,
         args=dict(picks=[("store", "removed", 1, 2), ("mark", "removed", 1, 2),
                          ("link", "link", 1, 2)], w=333, h=20, family="random", size=100)),
]

# Targets of the labeller tests from when records sat in slots: the draw of the
# scene, then per pick (x, y, write) of the word, a parent or fields word named by
# its region's root slot and counted from the take of its entry (None: drawn as
# before). The pool entry of that region takes the flip on the same write.
SPK_SLOT_TARGETS = {
    33: (1, [(54, 14, 1)]),
    34: (2, [(1, 9, 1)]),
    35: (1, [(19, 11, 3)]),
    36: (1, [(10, 13, 3)]),
    38: (1, [(34, 9, 1), None]),
    39: (1, [(46, 15, 6), (28, 19, 19), (26, 13, 5), (28, 16, 1), (17, 5, 1)]),
    42: (1, [(38, 8, 3), (35, 10, 4), (30, 6, 1)]),
    43: (32, [(25, 9, 7)]),
    44: (9, [(41, 9, 6)]),
    45: (26, [(48, 23, 8), (12, 1, 1), (35, 23, 8), (0, 19, 6)]),
    46: (2, [(50, 23, 8), (36, 23, 24), (41, 23, 8), (57, 18, 6)]),
    49: (2, [(24, 13, 1)]),
    50: (1, [(52, 0, 1)]),
    51: (1, [(53, 14, 2)]),
    52: (1, [(33, 0, 13)]),
    53: (1, [(18, 0, 14)]),
    54: (1, [(0, 14, 1)]),
    55: (1, [(21, 19, 2)]),
    56: (1, [(52, 19, 3)]),
    57: (1, [(18, 6, 1)]),
    58: (1, [(26, 17, 1)]),
    59: (2, [(16, 10, 1)]),
    60: (1, [(46, 19, 1)]),
    61: (1, [(33, 18, 1)]),
    62: (1, [(53, 17, 1)]),
    63: (1, [(28, 4, 3)]),
    64: (1, [(15, 12, 2)]),
    65: (1, [(309, 18, 1), (172, 9, 2)]),
    66: (1, [(36, 11, 2), None]),
    67: (1, [(0, 14, 5), (34, 10, 1)]),
    68: (2, [(28, 2, 2)]),
    69: (30, [(33, 5, 2)]),
}


def slot_targets(k):
    if k not in SPK_SLOT_TARGETS:
        return {}
    scene_try, pins = SPK_SLOT_TARGETS[k]
    return dict(scene_try=scene_try, pins=pins)


# SECDED injection into the labeller's row lines, row-above line, root lists and
# the parent and fields words of region roots
TESTS += [
    Test("TOP-SPK-ECC-%02d" % k,
         SPK_ECC + sorted({"REQ-ECC-0%d" % pick[2] for pick in picks}),
         gen_speckle_secded,
         tags=["speckle", "secded"] + (["negative"] if any(p[2] == 2 for p in picks) else []),
         seed=300 + k, args=dict(picks=picks, **extra, **slot_targets(k)))
    for k, picks, extra in (
        (23, [("lines", "removed", 1, 1)], {}),
        (24, [("lines", "removed", 2, 1)], {}),
        (25, [("lines", "split", 2, 1)], {}),
        (26, [("up", "removed", 1, 1)], {}),
        (27, [("up", "removed", 2, 1)], {}),
        (28, [("up", "split", 2, 1)], {}),
        (29, [("up", "replay", 2, 1)], {}),
        (30, [("list", "any", 1, 1)], {}),
        (31, [("list", "completion", 2, 1)], {}),
        (32, [("list", "empty", 2, 1)], {}),
        (33, [("parent", "lookups", 1, 1)], {}),
        (34, [("parent", "lookups", 2, 1)], {}),
        (35, [("fields", "rows", 1, 1)], {}),
        (36, [("fields", "rows", 2, 1)], {}),
        (37, [("lines", "removed", 2, 1), ("store", "flag_read", 2, 1)], {}),
        (38, [("parent", "lookups", 2, 1), ("store", "write_back", 2, 1)], {}),
        (39, [("lines", "removed", 1, 1), ("up", "removed", 1, 1), ("list", "any", 1, 1),
              ("parent", "root", 1, 1), ("fields", "root", 1, 1)], dict(h=32)),
        (40, [("lines", "split", 2, 1), ("up", "replay", 2, 1), ("list", "completion", 2, 1),
              ("link", "link", 2, 1)], dict(h=32)),
        (41, [("lines", "removed", 1, 1), ("up", "split", 2, 1), ("list", "completion", 2, 1)],
         dict(w=333, h=20, family="random", size=100)),
        # an entry of the row two above the last, checked after the last record write
        (43, [("fields", "late_entry", 1, 1)], dict(family="u", tries=40)),
        (44, [("fields", "late_entry", 2, 1)], dict(family="u", tries=40)),
        # the first and last rows, the checks of the two rows after the last, and the
        # last row's row-above write, which is never read
        (45, [("lines", "edge", 1, 1), ("up", "edge", 1, 1), ("list", "edge", 1, 1),
              ("fields", "edge", 1, 1)], dict(family="border", tries=40)),
        (46, [("lines", "edge", 2, 1), ("up", "last_write", 2, 1), ("list", "edge", 2, 1),
              ("fields", "edge", 2, 1)], dict(family="border", tries=40)),
        # the pixel of a merge, dead or cut from the pixel above
        (47, [("lines", "merge", 2, 1)], dict(family="u")),
        (48, [("up", "merge", 2, 1)], dict(family="u")),
    )
] + [
    # a flagged pixel that stays removed, whose store word is lost at the flag read
    Test("TOP-SPK-ECC-70", SPK_ECC + ["REQ-ECC-02"], gen_speckle_secded,
         tags=["speckle", "secded", "negative"], seed=349,
         args=dict(picks=[("up", "removed", 2, 1), ("store", "flag_read", 2, 1)])),
    # rows held 12: the root's record in the first use of a bank of the short build
    Test("TOP-SPK-ECC-42", SPK_ECC + ["REQ-ECC-02", "REQ-BLD-01"], gen_speckle_secded,
         SHORT_ROWS, ["speckle", "secded", "negative", "sweep"], seed=342,
         args=dict(picks=[("lines", "removed", 2, 1), ("list", "completion", 2, 1),
                          ("fields", "root", 2, 1)], h=24, **slot_targets(42))),
]

# SECDED injection into the records of regions that merge: the winner's root, a root
# merged more than once, a merged-away mark and a root that loses later, a word read at
# hop 2, a region kept later by meeting a kept one, and the record of the completion
# check that hands a region to the walker
TESTS += [
    Test("TOP-SPK-ECC-%02d" % k,
         SPK_ECC + sorted({"REQ-ECC-0%d" % pick[2] for pick in picks}),
         gen_speckle_secded,
         tags=["speckle", "secded"] + (["negative"] if any(p[2] == 2 for p in picks) else []),
         seed=300 + k, args=dict(picks=picks, **extra, **slot_targets(k)))
    for k, picks, extra in (
        (49, [("parent", "winner", 1, 1)], {}),
        (50, [("parent", "winner", 2, 1)], {}),
        (51, [("fields", "winner", 1, 1)], {}),
        (52, [("fields", "winner", 2, 1)], {}),
        (53, [("fields", "merged_twice", 1, 1)], dict(family="u")),
        (54, [("parent", "merged_twice", 2, 1)], dict(family="u")),
        (55, [("fields", "loser", 1, 1)], dict(family="comb")),
        (56, [("fields", "loser", 2, 1)], dict(family="comb")),
        (57, [("parent", "loser_root", 1, 1)], {}),
        (58, [("parent", "loser_root", 2, 1)], {}),
        (59, [("parent", "two_hops", 2, 1)], {}),
        (60, [("parent", "kept_merge", 1, 1)], {}),
        (61, [("parent", "kept_merge", 2, 1)], {}),
        (62, [("fields", "kept_merge", 2, 1)], {}),
        (63, [("fields", "walked", 1, 1)], {}),
        (64, [("fields", "walked", 2, 1)], {}),
        (65, [("parent", "winner", 1, 1), ("fields", "loser", 2, 1)],
         dict(w=333, h=20, family="random", size=100)),
        (66, [("fields", "loser", 2, 1), ("store", "write_back", 2, 1)], dict(family="comb")),
        # the root-list repair keeps the root of the run that the pixel starts or merges into
        (68, [("fields", "repair_start", 2, 1)], dict(family="u", tries=40)),
        (69, [("fields", "repair_merge", 2, 1)], dict(family="random", tries=40)),
    )
] + [
    # rows held 12: records in later uses of their banks
    Test("TOP-SPK-ECC-67", SPK_ECC + ["REQ-ECC-01", "REQ-ECC-02", "REQ-BLD-01"],
         gen_speckle_secded, SHORT_ROWS, ["speckle", "secded", "negative", "sweep"], seed=367,
         args=dict(picks=[("fields", "winner", 2, 1), ("parent", "kept_merge", 1, 1)], h=24,
                   **slot_targets(67))),
]

from stripe_tests import STRIPE_TESTS  # noqa: E402
TESTS += STRIPE_TESTS
