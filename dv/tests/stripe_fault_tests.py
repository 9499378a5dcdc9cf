import numpy as np

import casegen as C
import top_tests as T
from casegen import M
from asgmodel import ram_map as R

W256_D128 = "w256_d128_l32"   # the sweep build with MAX_WIDTH 256 and MAX_DISP 128
SECOND = 1              # the second pass, by index


# STRIPE JOBS

def stripe_job(rng, build, w, h, d, pass_units=None, margin_units=None, **extra):
    """A job with STRIPE set: PASS = MAX_WIDTH / 16 and 16 MARGIN = D + 32 unless given."""
    return C.make_job(rng, build, w, h, d,
                      stripe_pass=build.max_width // 16 if pass_units is None else pass_units,
                      stripe_margin=(d + 32) // 16 if margin_units is None else margin_units,
                      **extra)


def passes(job, build):
    return M.job_passes(job.params, build)


def pass_params(params, stripe):
    """The descriptor of one pass run as a job of its own, for the RAM word maps."""
    start, end = stripe[0], stripe[1]
    bpp = 2 if params.pix12 else 1
    if params.rectify:
        return C.replace(params, width=end - start, grid_addr=params.grid_addr + start // 2,
                         stripe_pass=0, stripe_margin=0)
    return C.replace(params, width=end - start, left_addr=params.left_addr + start * bpp,
                     right_addr=params.right_addr + start * bpp, stripe_pass=0,
                     stripe_margin=0)


def core_bytes(params, stripe):
    """Bytes of both planes in the core columns of one pass."""
    return 3 * (stripe[3] - stripe[2]) * params.height


def run_next(case, engine, build, job):
    """One more job, exact in planes, record and counters, with the stripe time limit."""
    case.expect_file("expect_%d.txt" % case.jobs.index(job), [job])
    case.reads_file("reads_%d.txt" % case.jobs.index(job), [job])
    C.program(case, job.params)
    ok, tag, bits = engine.submit(job.params)
    assert ok, bits
    case.cmd("submit")
    case.read(C.SUBMIT_TAG, 0x100 | tag)
    timeout = C.job_timeout(job.params, build, job.result.stats["misses"])
    case.cmd("wait_irq", timeout)
    engine.ecc(job.result.stats["ecc_corr"], job.result.stats["ecc_uncorr"])
    engine.cache_fills(job.result.stats["misses"])
    engine.job_end(C.DONE, removed=job.result.stats["speckle"])
    case.cmd("record", engine.read_completion(), C.ALL, timeout)
    case.read(C.COMPLETION, 0)
    C.check_counters(case, engine)
    case.cmd("check_output")
    C.check_removed(case, job)
    case.cmd("check_idle")
    case.write(C.IRQ_STATUS, 0x1F)
    engine.irq_status = 0


# REFUSALS

def stripe_refusals(build, base):
    """(label, params, REFUSE bits from the specification) of the stripe rules.

    The bits are written here from the rules, and the model must agree.
    """
    out = []
    d = base.ndisp
    lanes = build.lanes

    def v(label, bits, **changes):
        out.append((label, C.replace(base, **changes), set(bits)))

    wide = dict(width=build.max_width + 1)
    v("W 2049 in bypass", {0, 16}, width=2049, left_stride=2049, right_stride=2049,
      disp_stride=2 * 2049, conf_stride=2049)
    v("W 2034 with rectify", {0, 16}, width=2034, rectify=1, left_stride=2034,
      right_stride=2034, disp_stride=2 * 2034, conf_stride=2034,
      grid_stride=8 * C.replace(base, width=2034).nx)
    if build.max_width == 256 and build.max_disp == 128:
        v("D = 128 at the largest margin", {0, 23}, ndisp=128, stripe_pass=16,
          stripe_margin=6, **wide)
        v("D = 128 at 16 MARGIN = D + 16", {0, 23}, ndisp=128, stripe_pass=16,
          stripe_margin=9, **wide)
    v("STRIPE left at 0", {0, 23}, stripe_pass=0, stripe_margin=0, **wide)
    v("16 PASS above MAX_WIDTH", {0, 23}, stripe_pass=build.max_width // 16 + 1, **wide)
    v("16 MARGIN one step below D + 16", {0, 23}, stripe_margin=(d + 16) // 16 - 1, **wide)
    v("inner core of 48 columns", {0, 23}, stripe_margin=(d + 16) // 16,
      stripe_pass=(48 + 2 * (d + 16)) // 16, **wide)
    v("D not a multiple of LANES, margin checked with it", {0, 18, 23}, ndisp=d + 1,
      stripe_margin=(d + 16) // 16, **wide)
    v("D above MAX_DISP, margin checked with it", {0, 18, 23}, ndisp=build.max_disp + lanes,
      stripe_margin=(build.max_disp + 16) // 16, **wide)
    return out


def gen_stripe_refusals(test, build, rng, accepted=()):
    """Every stripe refusal, then the descriptors at each limit run bit-exact.

    accepted holds (label, width, D, PASS, MARGIN) of the jobs that must pass.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    d = max(build.min_disp, 64 if build.max_width < 1024 else 32)
    base = stripe_job(rng, build, build.max_width + 100, 8, d).params
    jobs = []
    for k, (label, width, ndisp, pass_units, margin_units) in enumerate(accepted):
        job = stripe_job(rng, build, width, 8, ndisp, pass_units, margin_units,
                         base=0x2000_0000 + 0x0100_0000 * k)
        jobs.append((label, job))
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.write(C.IRQ_ENABLE, 0x1F)
    for label, params, bits in stripe_refusals(build, base):
        model = M.validate(params, build)
        if model != bits:
            raise AssertionError("%s: the model refuses with %s, the specification with %s"
                                 % (label, sorted(model), sorted(bits)))
        case.comment(label)
        C.program(case, params)
        case.cmd("submit")
        case.read(C.REFUSE, M.refuse_mask(bits))
        case.read(C.SUBMIT_TAG, 0)
        case.read(C.STATUS, 0)
        case.read(C.IRQ_STATUS, 0)
        case.write(C.REFUSE, 1 << 23)
        case.read(C.REFUSE, M.refuse_mask(bits - {23}))
        case.write(C.REFUSE, 0xFFFFFFFF)
        case.read(C.REFUSE, 0)
    case.read(C.CNT_DONE, 0)
    case.read(C.COMPLETION, 0)
    case.cmd("check_idle")
    for label, job in jobs:
        stripes = passes(job, build)
        case.comment("%s: %d passes, accepted and exact" % (label, len(stripes)))
        if M.validate(job.params, build):
            raise AssertionError("%s: the model refuses the job" % label)
        run_next(case, engine, build, job)
        case.read(C.REFUSE, 0)
    return case


def gen_stripe_ignored(test, build, rng):
    """STRIPE is ignored at W <= MAX_WIDTH: values that a stripe job would refuse."""
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    full = C.make_job(rng, build, build.max_width, 8, 32, base=0x1000_0000)
    full.params = C.replace(full.params, stripe_pass=0xFF, stripe_margin=0xFF)
    narrow = C.make_job(rng, build, 333, 8, 32, base=0x2000_0000)
    narrow.params = C.replace(narrow.params, stripe_pass=1, stripe_margin=0)
    for job in (full, narrow):
        C.add_job(case, job)
        C.compute(case, job)
        if M.validate(job.params, build):
            raise AssertionError("the model refuses a job of W %d" % job.params.width)
    case.memory_file()
    case.write(C.IRQ_ENABLE, 0x1F)
    for job in (full, narrow):
        run_next(case, engine, build, job)
        case.read(C.REFUSE, 0)
    return case


# ABORT

def gen_stripe_abort_mid(test, build, rng, size=(1500, 16, 32), pix12=1):
    """Abort in the second pass with 8 reads and 8 writes outstanding.

    Once a burst of the second pass is written the memory latency goes to
    4,000 cycles, so that both kinds of burst fill up, and the abort is written
    when both reach 8. No AR or AW may follow, and the next job is exact.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    running = stripe_job(rng, build, *size, pix12=pix12, base=0x1000_0000)
    after = stripe_job(rng, build, 1025, 8, 32, base=0x3000_0000)
    for job in (running, after):
        C.add_job(case, job)
    C.compute(case, after)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[running])
    case.reads_file("reads_aborted.txt", [], partial=[running])
    for line in T.RANDOM_LATENCY:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, running.params)
    engine.submit(running.params)
    case.cmd("submit")
    case.cmd("wait_pass", SECOND, C.job_timeout(running.params, build))
    case.cmd("latency", 4000, 4000)
    case.cmd("abort_at", "o", 8, 8)
    engine.abort()
    case.cmd("wait_status", 0x73, 0x00, 2_000_000)
    for record in list(engine.fifo):
        case.cmd("record", record.value, C.ALL, 0x1000)
    case.read(C.COMPLETION, 0)
    case.read(C.IRQ_STATUS, engine.irq_status, 0x3)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("check_idle")
    case.write(C.IRQ_STATUS, 0x1F)
    engine.fifo.clear()
    engine.irq_status = 0
    case.cmd(*T.RANDOM_LATENCY[0])

    case.comment("the next job is bit-exact")
    case.cmd("wait", T.IDLE_GAP)
    run_next(case, engine, build, after)
    return case


def trailing_requests(job, build, index):
    """(address, bytes) of the strip rows of the fills of one pass that no lookup uses."""
    start, end = passes(job, build)[index][:2]
    out = []
    for run in M.rcache.camera_runs(job.params, job.result.coords, columns=(start, end)):
        fills = T.trailing_fills(run)
        out += [request for request, fill in zip(run.requests, run.request_fill)
                if fill in fills]
    return out


def hold_requests(case, requests):
    """Hold the interior of each strip row until release, since its first and last beat can
    belong to a neighbouring strip."""
    for addr, nbytes in requests:
        if nbytes > 16:
            case.cmd("hold_rd", addr + 8, addr + nbytes - 9, 0)


def start_held(case, build, job, index, reads_name, engine=None):
    """Submit a job whose unused prefetches at the end of pass index are held until
    released, so that the changeover after that pass waits for them."""
    held = trailing_requests(job, build, index)
    if not held:
        raise AssertionError("pass %d leaves no unused prefetch" % index)
    case.comment("%d strip rows of unused prefetches held" % len(held))
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[job])
    case.reads_file(reads_name, [], partial=[job])
    for line in [("latency", 40, 80), ("reorder", 1)]:
        case.cmd(*line)
    hold_requests(case, held)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, job.params)
    if engine is not None:
        engine.submit(job.params)
    case.cmd("submit")


def pass_misses(job, index):
    return job.result.passes[index][4].stats["misses"]


def gen_stripe_abort_changeover(test, build, rng, size=(1100, 16, 32), index=0):
    """Abort between a pass (the first unless index is given) and the next.

    The unused prefetches at the end of the pass are held until released, so
    the changeover waits for them. The memory latency goes to 3,000 cycles for
    the last row of the pass, so that its writes are still outstanding, and the
    abort is written when the last byte of the pass is written. The next pass
    never starts, so CNT_MISSES holds exactly the fills of the passes so far.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    running = stripe_job(rng, build, *size, rectify=1, grid="lifted", base=0x1000_0000)
    after = stripe_job(rng, build, 1025, 8, 32, base=0x3000_0000)
    for job in (running, after):
        C.add_job(case, job)
        C.compute(case, job)
    stripes = passes(running, build)
    if index + 1 >= len(stripes):
        raise AssertionError("the job has no pass after pass %d" % index)
    start_held(case, build, running, index, "reads_aborted.txt", engine)
    total = sum(core_bytes(running.params, stripe) for stripe in stripes[:index + 1])
    last_row = 3 * (stripes[index][3] - stripes[index][2])
    case.cmd("abort_at", "t", total)
    case.cmd("wait_bytes", total - last_row, C.job_timeout(running.params, build))
    case.cmd("latency", 3000, 3000)
    case.cmd("wait_status", 0x2, 0x2, 20_000)
    case.cmd("check_bytes", total)
    case.cmd("wait", 200)
    case.cmd("release_rd", 100)
    engine.abort()
    case.cmd("wait_status", 0x73, 0x00, 2_000_000)
    case.cmd("check_pass", index)
    for record in list(engine.fifo):
        case.cmd("record", record.value, C.ALL, 0x1000)
    case.read(C.COMPLETION, 0)
    case.read(C.IRQ_STATUS, engine.irq_status, 0x3)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.read(C.CNT_MISSES, sum(pass_misses(running, k) for k in range(index + 1)))
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("check_partial")
    case.cmd("check_idle")
    case.write(C.IRQ_STATUS, 0x1F)
    case.write(C.CMD, 0x4)
    engine.fifo.clear()
    engine.irq_status = 0
    engine.clear_counters()
    case.cmd("latency", 40, 200)

    case.comment("the next job is bit-exact")
    run_next(case, engine, build, after)
    return case


# BUS AND PROTOCOL ERRORS

def stripe_error_case(test, build, rng, setup, status):
    """A stripe job ended by a response in its second pass, then an exact stripe job."""
    case = C.Case(test.test_id, build)
    faulty = stripe_job(rng, build, 2048, 12, 32, base=0x1000_0000)
    second = stripe_job(rng, build, 1025, 8, 32, base=0x2000_0000)
    for job in (faulty, second):
        C.add_job(case, job)
    C.compute(case, second)
    case.memory_file()
    case.expect_file("expect.txt", [second], partial=[faulty])
    case.reads_file("reads.txt", [second], partial=[faulty])
    for line in T.RANDOM_LATENCY:
        case.cmd(*line)
    setup(case, faulty.params, passes(faulty, build))
    case.write(C.IRQ_ENABLE, 0x1F)
    case.cmd("stop_check", 6)
    C.program(case, faulty.params)
    case.cmd("submit")
    case.cmd("wait_irq", C.job_timeout(faulty.params, build))
    case.cmd("record", C.record_value(0, status), C.ALL, 0x1000)
    case.read(C.COMPLETION, 0)
    case.cmd("check_pass", SECOND)
    case.read(C.IRQ_STATUS, 0x5, 0x5)
    case.read(C.CNT_DONE, 0)
    case.read(C.CNT_ABORTED, 0)
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("check_idle")
    case.cmd("stop_check", 0)
    case.write(C.IRQ_STATUS, 0x1F)
    C.program(case, second.params)
    case.cmd("submit")
    case.cmd("wait_irq", C.job_timeout(second.params, build))
    case.cmd("record", C.record_value(1, C.DONE), C.ALL, 0x1000)
    case.read(C.COMPLETION, 0)
    case.read(C.CNT_DONE, 1)
    case.cmd("check_counter", C.CNT_BUS_ERR, "bus")
    case.cmd("check_counter", C.CNT_PROT_ERR, "prot")
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


def second_pass_write(p, stripes, row=3):
    """16 disparity bytes of one row in the core of the second pass, clear of its seams."""
    lo = p.disp_addr + row * p.disp_stride + 2 * (stripes[SECOND][2] + 16)
    return lo, lo + 15


def second_pass_read(p, stripes, row=6, camera=1):
    """16 bytes of one image row that only the second pass reads."""
    bpp = 2 if p.pix12 else 1
    addr, stride = (p.left_addr, p.left_stride) if camera == 0 else (p.right_addr, p.right_stride)
    lo = addr + row * stride + bpp * stripes[0][1] + 16
    return lo, lo + 15


def gen_stripe_bus_error(test, build, rng, channel="wr", resp=C.RESP_SLVERR):
    def setup(case, p, stripes):
        lo, hi = (second_pass_write if channel == "wr" else second_pass_read)(p, stripes)
        case.cmd("err_range", channel, lo, hi, resp)
    return stripe_error_case(test, build, rng, setup, C.BUS_ERROR)


def gen_stripe_protocol_error(test, build, rng, fault="early_rlast"):
    def setup(case, p, stripes):
        read = fault in ("early_rlast", "missing_rlast", "exokay_r", "lose_r")
        lo, hi = (second_pass_read if read else second_pass_write)(p, stripes)
        case.cmd("fault_range", C.FAULTS[fault], lo, hi)
    return stripe_error_case(test, build, rng, setup, C.PROT_ERROR)


def gen_stripe_changeover_halt(test, build, rng, size=(1100, 16, 32)):
    """The unused prefetches of the first pass are held past DRAIN_TIMEOUT.

    The changeover waits for them, times out and halts: the record is aborted,
    HALTED and IRQ HALT are set, the second pass never starts, every byte of the
    first pass is written, and the beats released later count as protocol errors.
    """
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    job = stripe_job(rng, build, *size, rectify=1, grid="lifted", base=0x1000_0000)
    C.add_job(case, job)
    C.compute(case, job)
    first = passes(job, build)[0]
    start_held(case, build, job, 0, "reads.txt", engine)
    case.cmd("wait_status", 0x5, 0x4, C.job_timeout(job.params, build))
    case.cmd("mark")
    engine.cache_fills(pass_misses(job, 0))
    engine.halt()
    case.cmd("record", engine.read_completion(), C.ALL, 0x1000)
    case.read(C.COMPLETION, 0)
    case.read(C.STATUS, engine.status)
    case.read(C.IRQ_STATUS, engine.irq_status)
    case.read(C.CNT_DONE, engine.cnt_done)
    case.read(C.CNT_ABORTED, engine.cnt_aborted)
    case.read(C.CNT_MISSES, engine.cnt_misses)
    case.cmd("check_pass", 0)
    case.cmd("check_bytes", core_bytes(job.params, first))
    case.cmd("check_partial")
    case.cmd("submit")
    case.read(C.REFUSE, 1 << 4, 1 << 4)
    case.comment("the held reads come back while halted")
    case.cmd("release_rd", 10)
    case.cmd("wait", 2000)
    case.cmd("check_counter", C.CNT_PROT_ERR, "since")
    case.cmd("read_ge", C.CNT_PROT_ERR, 1)
    case.cmd("check_idle")
    case.cmd("reset", 4)
    case.read(C.STATUS, 0)
    return case


# RESET

def gen_stripe_reset(test, build, rng):
    """Reset in the second pass, a read in the first cycle after it, then an exact job."""
    case = C.Case(test.test_id, build)
    first = stripe_job(rng, build, 1100, 16, 32, base=0x1000_0000)
    second = stripe_job(rng, build, 1025, 8, 32, base=0x2000_0000)
    for job in (first, second):
        C.add_job(case, job)
    C.compute(case, second)
    case.memory_file()
    case.expect_file("partial.txt", [], partial=[first])
    case.reads_file("reads_first.txt", [], partial=[first])
    for line in T.RANDOM_LATENCY + [("ready_low", 20)]:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    C.program(case, first.params)
    case.cmd("submit")
    case.cmd("wait_pass", SECOND, C.job_timeout(first.params, build))
    case.comment("reset 200 cycles into the writes of the second pass")
    case.cmd("reset_at", "c", 200, 5)
    case.cmd("wait_reset", 2_000_000)
    case.read(C.ID, C.ID_VALUE)
    case.read(C.STATUS, 0)
    case.read(C.SUBMIT_TAG, 0)
    case.read(0x080, 0)
    case.read(C.CNT_ABORTED, 0)
    case.read(C.COMPLETION, 0)
    case.cmd("check_idle")

    case.comment("the next stripe job is exact and gets tag 0")
    case.write(C.IRQ_ENABLE, 0x1F)
    engine = M.Engine(build)
    run_next(case, engine, build, second)
    return case


def gen_stripe_reset_changeover(test, build, rng, size=(1100, 16, 32), hold=5, checks=False):
    """Reset in the changeover after the first pass, held there by its unused prefetches,
    a read in the first cycle after it (with checks the reads of after_reset), then an
    exact job."""
    case = C.Case(test.test_id, build)
    first = stripe_job(rng, build, *size, rectify=1, grid="lifted", base=0x1000_0000)
    second = stripe_job(rng, build, 1025, 8, 32, base=0x3000_0000)
    for job in (first, second):
        C.add_job(case, job)
        C.compute(case, job)
    start_held(case, build, first, 0, "reads_first.txt")
    case.cmd("wait_bytes", core_bytes(first.params, passes(first, build)[0]),
             C.job_timeout(first.params, build))
    case.cmd("wait", 500)
    case.cmd("check_pass", 0)
    case.cmd("check_partial")
    case.cmd("reset", hold)
    if checks:
        T.after_reset(case, build, second)
    else:
        case.read(C.ID, C.ID_VALUE)
        case.read(C.STATUS, 0)
        case.read(C.IRQ_STATUS, 0)
        case.read(C.COMPLETION, 0)
        case.read(C.CNT_ABORTED, 0)
        case.read(C.CNT_MISSES, 0)
        case.cmd("check_idle")

    case.comment("the next stripe job is exact and gets tag 0")
    case.write(C.IRQ_ENABLE, 0x1F)
    engine = M.Engine(build)
    run_next(case, engine, build, second)
    return case


# SECDED IN THE SECOND PASS

STRIPE_RAMS = ["cache", "pixline", "desc", "path", "grid", "median", "speckle", "cache_rect"]


def cache_line_flip(job, build, stripe, rng, core, bits):
    """(site, flip, Inject) of a cache word that a fill of the pass writes in the middle half of
    its writes and a lookup of the core reads before the next fill overwrites it.

    The run is the pass's own, from an empty cache, with source pixels absolute and
    output pixels in pass columns, as the model takes them.
    """
    start, end = stripe[:2]
    width = end - start
    camera = int(rng.integers(0, 2))
    run = M.rcache.camera_runs(job.params, job.result.coords, detail=True,
                               columns=(start, end))[camera]
    count = len(run.writes)
    first = int(rng.integers(count // 4, 3 * count // 4))
    for index in list(range(first, count)) + list(range(first)):
        bank, address = run.writes[index]
        writes = run.writes[:index + 1].count((bank, address))
        uses = R.cache_word_reads(run, camera, bank, address, writes, width)
        if not any(core[0] <= item[3] < core[1] for use in uses for item in use):
            continue
        inject = M.Inject()
        if len(bits) == 1:
            inject.corr[R.CLASS_CACHE] += len(uses)
        else:
            inject.cache.extend(uses)
        flip = R.Flip(R.CLASS_CACHE, (camera, bank), address, writes, R.bit_mask(bits))
        return "cache_%s%d" % ("lr"[camera], bank), flip, inject
    raise AssertionError("no cache word of the pass is read in its core")


def pass_site(ram, build, pp, rng, core):
    """(site, flip, data bits) of one word that the pass writes in its middle row, inside
    its core columns (pass columns lo to hi - 1), so that a double error reaches the planes."""
    w, h = pp.width, pp.height
    lo, hi = core
    row = h // 2
    camera = int(rng.integers(0, 2))
    side = "lr"[camera]
    if ram == "cache":
        bpp = 2 if pp.pix12 else 1
        words = -(-(w * bpp) // 8)
        n = row * words + int(rng.integers(lo * bpp // 8, (hi * bpp - 1) // 8 + 1))
        return "cache_%s%d" % (side, n % R.CACHE_BANKS), R.stream_flip(camera, n), 64
    if ram == "grid":
        i = int(rng.integers(lo // 16, min(pp.nx, hi // 16 + 1)))
        j = int(rng.integers(0, pp.ny))
        return "grid", R.grid_flip(i, j, build), 64
    if ram == "pixline":
        word = int(rng.integers(lo // R.CENSUS_LANES, (hi - 1) // R.CENSUS_LANES + 1))
        line = row % R.CENSUS_LINES
        flip = R.Flip(R.CLASS_PIXLINE, (camera, line), word, row // R.CENSUS_LINES + 1, 0)
        return "pix_%s%d" % (side, line), flip, 4 * 13
    if ram == "desc":
        line = row % R.COST_LINES
        flip = R.Flip(R.CLASS_DESC, (camera, line), int(rng.integers(lo, hi)),
                      row // R.COST_LINES + 1, 0)
        return "desc_%s%d" % (side, line), flip, 111 if camera == 0 else 63
    if ram == "path":
        names = {1: "upleft", 2: "up", 3: "upright"}
        path = int(rng.integers(1, 4))
        column = int(rng.integers(max(lo, 1), min(hi, w - 1)))
        group = int(rng.integers(0, pp.ndisp // build.lanes))
        max_g = build.max_disp // build.lanes
        bank = column % 2
        flip = R.Flip(R.CLASS_PATH, (path, bank), (column >> 1) * max_g + group, row, 0)
        return "path_%s%d" % (names[path], bank), flip, 8 * build.lanes
    if ram == "median":
        flip = R.Flip(R.CLASS_MEDIAN, None, int(rng.integers(lo, hi)), row + 1, 0)
        return "median", flip, 40
    if ram == "speckle":
        # the delay store is written once per pixel, so write 1 is the row's own
        x = int(rng.integers(lo, hi))
        flip = R.speckle_flip("store", x, row, 1, build)
        return "spk_store%d" % flip.instance[1], flip, T.spk_data_bits("store", build)
    raise NotImplementedError(ram)


def gen_stripe_secded(test, build, rng, ram="path", flips=1, size=(1100, 12, 32)):
    """One flip in a RAM word that the second pass writes, armed at the start of that pass.

    The write count is the pass's own, so the model takes the flip as in a job
    of the pass's width and applies it to that pass. Single flips leave the
    planes as without them, double flips change or flag pixels of its core.
    """
    w, h, d = size
    extra = dict(rectify=1, grid="radial") if ram in ("grid", "cache_rect") else {}
    if ram == "speckle":
        extra.update(spk_size=100, spk_diff=16)
    job = stripe_job(rng, build, w, h, d, base=0x1000_0000, **extra)
    stripes = passes(job, build)
    start, end, core, core_end = stripes[SECOND]
    pp = pass_params(job.params, stripes[SECOND])
    scratch = C.Case(test.test_id, build)
    C.add_job(scratch, job)
    if ram == "cache_rect":
        job.result = M.run_job(job.params, scratch.mem.copy(), build, write=False)
        bits = sorted(int(b) for b in rng.choice(T.secded_code_width(64), flips, replace=False))
        site, flip, inject = cache_line_flip(job, build, stripes[SECOND], rng,
                                             (core - start, core_end - start), bits)
        job.result = None
    else:
        site, flip, data_bits = pass_site(ram, build, pp, rng, (core - start, core_end - start))
        bits = sorted(int(b) for b in rng.choice(T.secded_code_width(data_bits), flips,
                                                 replace=False))
        flip.mask = R.bit_mask(bits)
        if ram == "speckle":
            inject = M.Inject()
            inject.speckle.append(flip)
        else:
            inject = R.inject([flip], pp, build, scratch.mem)
    job.inject = {SECOND: inject}

    clean = M.run_job(job.params, scratch.mem.copy(), build, write=False)
    damaged = M.run_job(job.params, scratch.mem.copy(), build, inject=job.inject, write=False)
    corr, uncorr = damaged.stats["ecc_corr"], damaged.stats["ecc_uncorr"]
    if flips == 1:
        assert sum(corr) >= 1 and not any(uncorr), (corr, uncorr)
        assert np.array_equal(damaged.disp, clean.disp)
        assert np.array_equal(damaged.conf, clean.conf)
    else:
        assert sum(uncorr) >= 1 and not any(corr), (corr, uncorr)
        changed = (damaged.disp != clean.disp) | (damaged.conf != clean.conf)
        assert changed.any(), "the flip changes no pixel of the cores"

    case = C.single_job_case(test.test_id, build, job, memory=T.RANDOM_LATENCY)
    at = case.lines.index("submit")
    case.lines[at:at] = [
        "# pass %d, input [%d, %d), core [%d, %d): %s word %x after %d writes of the pass, "
        "bits %s: corr %s uncorr %s" % (SECOND, start, end, core, core_end, site, flip.address,
                                        flip.writes, bits, corr, uncorr),
        "flip_pass %x %s %x %x %s" % (SECOND, site, flip.address, flip.writes,
                                      " ".join("%x" % b for b in bits))]
    return case


# MIXED QUEUE

def gen_stripe_queue(test, build, rng):
    """Stripe and normal jobs, one running and four queued: each exact, records in order."""
    case = C.Case(test.test_id, build)
    engine = M.Engine(build)
    sizes = [(1100, 8, 32, {}), (200, 8, 32, {}), (1500, 8, 64, dict(pix12=1)),
             (97, 8, 32, {}), (1300, 8, 32, dict(rectify=1, grid="radial"))]
    jobs = []
    for k, (w, h, d, extra) in enumerate(sizes):
        base = 0x1000_0000 + 0x0100_0000 * k
        if w > build.max_width:
            job = stripe_job(rng, build, w, h, d, base=base, **extra)
        else:
            job = C.make_job(rng, build, w, h, d, base=base, **extra)
        jobs.append(job)
        C.add_job(case, job)
        C.compute(case, job)
    case.memory_file()
    case.expect_file("expect.txt", jobs)
    case.reads_file("reads.txt", jobs)
    for line in T.RANDOM_LATENCY:
        case.cmd(*line)
    case.write(C.IRQ_ENABLE, 0x1F)
    for job in jobs:
        C.program(case, job.params)
        ok, tag, bits = engine.submit(job.params)
        assert ok, bits
        case.cmd("submit")
        case.read(C.SUBMIT_TAG, 0x100 | tag)
    case.read(C.STATUS, 0x41, 0x71)
    misses = 0
    for job in jobs:
        engine.ecc(job.result.stats["ecc_corr"], job.result.stats["ecc_uncorr"])
        engine.job_end(C.DONE, removed=job.result.stats["speckle"])
        misses += job.result.stats["misses"]
    engine.cache_fills(misses)
    timeout = sum(C.job_timeout(j.params, build, j.result.stats["misses"]) for j in jobs)
    case.cmd("wait_status", 0x71, 0x00, timeout)
    for record in list(engine.fifo):
        case.cmd("record", record.value, C.ALL, 0x1000)
    case.read(C.COMPLETION, 0)
    case.read(C.CNT_DONE, len(jobs))
    case.read(C.CNT_MISSES, engine.cnt_misses)
    case.cmd("check_output")
    case.cmd("check_idle")
    return case


# TEST LIST

def _test(test_id, reqs, gen, build=T.DEFAULT, tags=(), seed=1, **args):
    return T.Test(test_id, list(reqs), gen, build, ["stripe"] + list(tags), seed, args)


STRIPE_FAULT_TESTS = [
    _test("TOP-STR-REF-01", ["REQ-STR-05", "REQ-REG-02"], gen_stripe_refusals,
          tags=["regs", "negative"], seed=501,
          accepted=[("16 MARGIN = D + 16", 1100, 32, 64, 3),
                    ("inner core of exactly 64 columns", 1025, 32, 12, 4)]),
    _test("TOP-STR-REF-02", ["REQ-STR-05", "REQ-REG-02", "REQ-BLD-01"], gen_stripe_refusals,
          W256_D128, ["regs", "negative", "sweep"], seed=502,
          accepted=[("D = 64 at 16 MARGIN = D + 16", 300, 64, 16, 5)]),
    _test("TOP-STR-REF-03", ["REQ-STR-05", "REQ-REG-02"], gen_stripe_ignored,
          tags=["regs"], seed=503),
    _test("TOP-STR-ABT-01", ["REQ-STR-10", "REQ-JOB-03"], gen_stripe_abort_mid,
          tags=["abort", "negative"], seed=511),
    _test("TOP-STR-ABT-02", ["REQ-STR-10", "REQ-JOB-03"], gen_stripe_abort_changeover,
          tags=["abort", "rectify", "negative"], seed=512),
    _test("TOP-STR-ABT-03", ["REQ-STR-10", "REQ-JOB-03"], gen_stripe_abort_changeover,
          tags=["abort", "rectify", "negative"], seed=513, size=(2033, 16, 32), index=1),
    _test("TOP-STR-ERR-01", ["REQ-STR-10", "REQ-ERR-01"], gen_stripe_bus_error,
          tags=["error", "negative"], seed=521, channel="wr"),
    _test("TOP-STR-ERR-02", ["REQ-STR-10", "REQ-ERR-01"], gen_stripe_bus_error,
          tags=["error", "negative"], seed=522, channel="rd"),
    _test("TOP-STR-ERR-03", ["REQ-STR-10", "REQ-ERR-02"], gen_stripe_protocol_error,
          tags=["error", "negative"], seed=523, fault="early_rlast"),
    _test("TOP-STR-ERR-04", ["REQ-STR-10", "REQ-ERR-02"], gen_stripe_protocol_error,
          tags=["error", "negative"], seed=524, fault="exokay_b"),
    _test("TOP-STR-ERR-05", ["REQ-STR-10", "REQ-ERR-03"], gen_stripe_changeover_halt,
          tags=["error", "rectify", "negative"], seed=525),
    _test("TOP-STR-RST-01", ["REQ-STR-10", "REQ-RST-02"], gen_stripe_reset,
          tags=["reset"], seed=531),
    _test("TOP-STR-RST-02", ["REQ-STR-10", "REQ-RST-02"], gen_stripe_reset_changeover,
          tags=["reset", "rectify"], seed=532),
    _test("TOP-STR-RST-03", ["REQ-STR-10", "REQ-RST-02"], gen_stripe_reset_changeover,
          tags=["reset", "rectify"], seed=533, hold=2, checks=True),
    _test("TOP-STR-QUE-01", ["REQ-STR-10", "REQ-JOB-01", "REQ-JOB-02"], gen_stripe_queue,
          tags=["queue"], seed=541),
] + [
    _test("TOP-STR-ECC-%02d" % (2 * k + flips), ["REQ-STR-10", "REQ-ECC-01", "REQ-ECC-02"],
          gen_stripe_secded, tags=["secded"] + (["negative"] if flips == 2 else []),
          seed=550 + 2 * k + flips, ram=ram, flips=flips)
    for k, ram in enumerate(STRIPE_RAMS) for flips in (1, 2)
]
