import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import asgmodel as M  # noqa: E402

# REGISTER OFFSETS
ID, VERSION, BUILD, BUILD_SPK, CMD = 0x000, 0x004, 0x008, 0x00C, 0x010
SUBMIT_TAG, STATUS, REFUSE, COMPLETION = 0x014, 0x018, 0x01C, 0x020
IRQ_STATUS, IRQ_ENABLE = 0x024, 0x028
SPECKLE = 0x07C
STRIPE = 0x080
CNT_DONE, CNT_ABORTED, CNT_BUS_ERR, CNT_PROT_ERR = 0x100, 0x104, 0x108, 0x10C
CNT_CYCLES, CNT_MISSES, CNT_SPECKLE = 0x110, 0x114, 0x118
ECC_CORR, ECC_UNCORR = 0x120, 0x140
ID_VALUE, VERSION_VALUE = 0x4153474D, 0x00010200
RAM_CLASSES = 7
FILTER_CLASS = 6        # the speckle filter's RAMs

DESCRIPTOR = [
    (0x040, "left_addr", 0, 32), (0x044, "right_addr", 0, 32), (0x048, "grid_addr", 0, 32),
    (0x04C, "disp_addr", 0, 32), (0x050, "conf_addr", 0, 32),
    (0x054, "left_stride", 0, 16), (0x058, "right_stride", 0, 16),
    (0x05C, "grid_stride", 0, 16), (0x060, "disp_stride", 0, 16),
    (0x064, "conf_stride", 0, 16),
    (0x068, "width", 0, 16), (0x068, "height", 16, 16),
    (0x06C, "ndisp", 0, 8),
    (0x070, "p1", 0, 8), (0x070, "p2", 8, 8), (0x070, "shift", 16, 4),
    (0x074, "window", 0, 3), (0x074, "thresh", 8, 12), (0x074, "ratio", 24, 8),
    (0x078, "pix12", 0, 1), (0x078, "rectify", 1, 1),
    (0x07C, "spk_size", 0, 8), (0x07C, "spk_diff", 8, 8),
    (0x080, "stripe_pass", 0, 8), (0x080, "stripe_margin", 8, 8),
]

# memory-model fault kinds, as numbered in tb_axi_mem
FAULTS = {"unknown_rid": 1, "early_rlast": 2, "missing_rlast": 3, "exokay_r": 4,
          "stray_b": 5, "exokay_b": 6, "lose_r": 7, "lose_b": 8, "slverr_first_beat": 9,
          "slverr_b": 10}

RESP_SLVERR, RESP_DECERR = 2, 3
DONE, ABORTED, BUS_ERROR, PROT_ERROR = 1, 2, 3, 4
ALL = 0xFFFFFFFF


def pack_registers(params):
    """{offset: value} of the descriptor registers, packed from the field table."""
    regs = {}
    for offset, name, lsb, width in DESCRIPTOR:
        value = int(getattr(params, name)) & ((1 << width) - 1)
        regs[offset] = regs.get(offset, 0) | (value << lsb)
    return regs


def record_value(tag, status, memerr=False):
    return (tag & 0xFF) | (status << 8) | (int(memerr) << 12) | (1 << 31)


@dataclass
class Job:
    """One job of a case: descriptor, inputs and model result."""

    params: M.Params
    left: np.ndarray
    right: np.ndarray
    grid: np.ndarray = None
    result: M.JobResult = None
    inject: M.Inject = None


@dataclass
class Case:
    """A case folder under construction."""

    test_id: str
    build: M.Build
    lines: list = field(default_factory=list)
    files: dict = field(default_factory=dict)
    mem: M.Memory = field(default_factory=M.Memory)
    jobs: list = field(default_factory=list)
    speckle_register: int = 0   # SPECKLE as the script has left it
    stripe_register: int = 0    # STRIPE as the script has left it

    # SCRIPT
    # Every number on a script line is hexadecimal without a prefix.
    def cmd(self, name, *args):
        if name in ("reset", "reset_at"):
            self.speckle_register = 0
            self.stripe_register = 0
        words = [name]
        for a in args:
            words.append(a if isinstance(a, str) else "%x" % (int(a) & 0xFFFFFFFFFFFFFFFF))
        self.lines.append(" ".join(words))

    def comment(self, text):
        self.lines.append("# " + text)

    def write(self, offset, value, strobe=None):
        if strobe is None:
            self.cmd("write", offset, value)
        else:
            self.cmd("write", offset, value, strobe)

    def read(self, offset, value, mask=ALL):
        self.cmd("read", offset, value, mask)

    # MEMORY
    def load_inputs(self, job):
        p = job.params
        self.mem.put_image(p.left_addr, p.left_stride, job.left, p.pix12)
        self.mem.put_image(p.right_addr, p.right_stride, job.right, p.pix12)
        if p.rectify:
            self.mem.put_grid(p.grid_addr, p.grid_stride, job.grid)

    def memory_file(self, name="mem.txt"):
        out = []
        for page in self.mem.written_pages():
            data = self.mem.pages[page]
            for pos in range(0, len(data), 64):
                chunk = bytes(data[pos:pos + 64])
                out.append("%08x %s" % (page * 4096 + pos, chunk.hex()))
        self.files[name] = "\n".join(out) + "\n"
        self.cmd("load", name)

    def expect_file(self, name, jobs, partial=()):
        """Expected planes of jobs that must complete, and writable planes of jobs that may not.

        Bytes whose contents an overlap of planes leaves undefined follow their plane as
        "undefined ADDR BYTES" runs, which must be written once and are not compared.
        """
        out = []
        for job in list(jobs) + list(partial):
            p, index = job.params, self.jobs.index(job)
            tail = "" if job in jobs else " partial"
            # a partial plane holds the model's output where the model ran, so that the
            # bytes written before an abort can be checked
            known = job in jobs or job.result is not None
            disp = job.result.disp if known else np.zeros((p.height, p.width), np.uint16)
            conf = job.result.conf if known else np.zeros((p.height, p.width), np.uint8)
            undefined = undefined_runs(p)
            out.append("plane %d%s" % (2 * index, tail))
            for y in range(p.height):
                out.append("%08x %s" % (p.disp_addr + y * p.disp_stride,
                                        disp[y].astype("<u2").tobytes().hex()))
            out += ["undefined %08x %x" % run for run in undefined["disp"]]
            out.append("plane %d%s" % (2 * index + 1, tail))
            for y in range(p.height):
                out.append("%08x %s" % (p.conf_addr + y * p.conf_stride,
                                        conf[y].astype(np.uint8).tobytes().hex()))
            out += ["undefined %08x %x" % run for run in undefined["conf"]]
        self.files[name] = "\n".join(out) + "\n"
        self.cmd("expect", name)

    def reads_file(self, name, jobs, partial=()):
        out = []
        for job in list(jobs) + list(partial):
            p = job.params
            row = p.width * (2 if p.pix12 else 1)
            for y in range(p.height):
                out.append("%08x %x" % (p.left_addr + y * p.left_stride, row))
                out.append("%08x %x" % (p.right_addr + y * p.right_stride, row))
            if p.rectify:
                for j in range(p.ny):
                    out.append("%08x %x" % (p.grid_addr + j * p.grid_stride, 8 * p.nx))
        self.files[name] = "\n".join(out) + "\n"
        self.cmd("reads", name)

    def ar_order_file(self, name, job):
        """Expected AR bursts of both cameras of a rectified job, in order within each ID,
        pass after pass in a stripe job."""
        out = []
        if job.result.passes is None:
            passes = M.rcache.job_runs(job.params, job.result.coords, self.build)
        else:
            # each pass with its own coordinates, which a damaged grid node moves
            passes = [(None, M.rcache.pass_runs(job.params, part.coords, end))
                      for _, end, _, _, part in job.result.passes]
        for camera in (0, 1):
            for _, runs in passes:
                for addr, nbytes in runs[camera].requests:
                    for start, beats in M.rcache.bursts(addr, nbytes):
                        out.append("%x %08x %x" % (camera, start, beats))
        self.files[name] = "\n".join(out) + "\n"
        self.cmd("ar_order", name)

    def save(self, folder):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        for name, text in self.files.items():
            (folder / name).write_text(text)
        (folder / "script.txt").write_text("\n".join(self.lines + ["end"]) + "\n")


# PLANE EXTENTS AND OVERLAPS

def plane_rows(params, plane):
    """(first byte, bytes) of every row of one plane of a job."""
    p = params
    bpp = 2 if p.pix12 else 1
    rows = {"left": (p.left_addr, p.left_stride, p.height, bpp * p.width),
            "right": (p.right_addr, p.right_stride, p.height, bpp * p.width),
            "grid": (p.grid_addr, p.grid_stride, p.ny, 8 * p.nx),
            "disp": (p.disp_addr, p.disp_stride, p.height, 2 * p.width),
            "conf": (p.conf_addr, p.conf_stride, p.height, p.width)}
    addr, stride, count, nbytes = rows[plane]
    return [(addr + y * stride, nbytes) for y in range(count)]


def top_address(params, plane):
    """Address at which the plane's last byte is 0xFFFFFFFF."""
    first, _ = plane_rows(params, plane)[0]
    last, nbytes = plane_rows(params, plane)[-1]
    return (1 << 32) - (last + nbytes - first)


def undefined_runs(params):
    """Runs (addr, bytes) of each output plane whose contents are undefined.

    When an output plane overlaps an input plane, both output planes are
    undefined as a whole, since the inputs may change under the job. Where only
    the two output planes overlap, their shared bytes are.
    """
    inputs = ["left", "right"] + (["grid"] if params.rectify else [])
    spans = {name: [(a, a + n) for a, n in plane_rows(params, name)]
             for name in inputs + ["disp", "conf"]}

    def extent(name):
        return min(a for a, _ in spans[name]), max(e for _, e in spans[name])

    def meet(one, other):
        lo, hi = extent(one)
        lo2, hi2 = extent(other)
        if hi <= lo2 or hi2 <= lo:
            return []
        runs = []
        for a, e in spans[one]:
            for a2, e2 in spans[other]:
                if max(a, a2) < min(e, e2):
                    runs.append((max(a, a2), min(e, e2)))
        return runs

    inputs_hit = any(meet(name, source) for name in ("disp", "conf") for source in inputs)
    runs = {}
    for name, other in (("disp", "conf"), ("conf", "disp")):
        shared = spans[name] if inputs_hit else meet(name, other)
        runs[name] = [(a, e - a) for a, e in sorted(shared)]
    return runs


# INPUT SCENES

def stereo_pair(rng, w, h, pix12, shift_max):
    """Textured left image and a right image shifted by a smooth disparity field."""
    top = 4095 if pix12 else 255
    base = rng.integers(0, top + 1, (h, w + shift_max + 1))
    smooth = (base + np.roll(base, 1, axis=1) + np.roll(base, 1, axis=0)) // 3
    left = smooth[:, shift_max:shift_max + w].copy()
    disp = (np.arange(h)[:, None] * 0 + (np.arange(w)[None, :] * shift_max) // (2 * w)) + 2
    cols = np.clip(np.arange(w)[None, :] - disp + shift_max, 0, w + shift_max)
    right = np.take_along_axis(smooth, cols.astype(np.int64), axis=1)
    noise = rng.integers(-2, 3, (h, w))
    right = np.clip(right + noise, 0, top)
    if pix12:
        # bits 15:12 carry junk that the engine must ignore
        left = left | (rng.integers(0, 16, (h, w)) << 12)
        right = right | (rng.integers(0, 16, (h, w)) << 12)
    return left.astype(np.int64), right.astype(np.int64)


def identity_grid(w, h, nx, ny, left_dx=0, right_dx=0):
    """Grid whose nodes map output (16i, 16j) to the same source pixel, plus an x offset."""
    nodes = np.zeros((ny, nx, 4), np.int64)
    for j in range(ny):
        for i in range(nx):
            nodes[j, i] = (16 * (16 * i + left_dx), 16 * 16 * j,
                           16 * (16 * i + right_dx), 16 * 16 * j)
    return nodes


def radial_grid(w, h, nx, ny, k1=-0.08):
    """Barrel-distortion grid in 12.4 for both cameras."""
    nodes = np.zeros((ny, nx, 4), np.int64)
    cx, cy, norm = (w - 1) / 2, (h - 1) / 2, max(w, h) / 2
    for j in range(ny):
        for i in range(nx):
            x, y = 16 * i, 16 * j
            rr = ((x - cx) ** 2 + (y - cy) ** 2) / norm ** 2
            scale = 1 + k1 * rr
            sx = cx + (x - cx) * scale
            sy = cy + (y - cy) * scale
            nodes[j, i] = (round(16 * sx), round(16 * sy), round(16 * sx), round(16 * sy))
    return np.clip(nodes, -32768, 32767)


def mapped_grid(nx, ny, left, right):
    """Grid from two maps of output (x, y) to source (x, y) in pixels."""
    nodes = np.zeros((ny, nx, 4), np.int64)
    for j in range(ny):
        for i in range(nx):
            x, y = 16 * i, 16 * j
            nodes[j, i] = [round(16 * v) for v in left(x, y) + right(x, y)]
    return np.clip(nodes, -32768, 32767)


def outside_grid(w, h, nx, ny):
    """Zoomed out by 1.5 and shifted apart, so both cameras read far past every border."""
    cx, cy = (w - 1) / 2, (h - 1) / 2
    return mapped_grid(nx, ny,
                       lambda x, y: (cx + 1.5 * (x - cx) - 30, cy + 1.5 * (y - cy) + 10),
                       lambda x, y: (cx + 1.5 * (x - cx) + 45, cy + 1.5 * (y - cy) - 12))


def zigzag_grid(w, h, nx, ny, swing=48):
    """Every other node column moved down by swing rows, so each output row crosses many bands."""
    return mapped_grid(nx, ny,
                       lambda x, y: (x, y - 8 + swing * ((x // 16) % 2)),
                       lambda x, y: (x - 3, y - 8 + swing * ((x // 16 + 1) % 2)))


def zoom_grid(w, h, nx, ny, scale=0.5):
    """Magnified centre: the warp reads only the middle of each image."""
    cx, cy = (w - 1) / 2, (h - 1) / 2
    return mapped_grid(nx, ny,
                       lambda x, y: (cx + scale * (x - cx), cy + scale * (y - cy)),
                       lambda x, y: (cx + scale * (x - cx) - 2, cy + scale * (y - cy)))


def lifted_grid(w, h, nx, ny, rows=2):
    """Identity moved up by a few rows, so the last image rows are never used."""
    return mapped_grid(nx, ny, lambda x, y: (x, y - rows), lambda x, y: (x - 1, y - rows))


GRIDS = {"identity": lambda w, h, nx, ny: identity_grid(w, h, nx, ny),
         "lifted": lifted_grid,
         "radial": radial_grid, "outside": outside_grid, "zigzag": zigzag_grid,
         "zoom": zoom_grid}


# DESCRIPTORS

def layout(rng, w, h, pix12=0, rectify=0, odd=True, base=0x1000_0000):
    """Addresses and strides of one job's planes; odd bases and strides where the rules allow."""
    bpp = 2 if pix12 else 1

    def pad(n):
        return int(rng.integers(0, 40)) if odd else 0

    left_stride = bpp * w + (2 * pad(0) if pix12 else pad(0))
    right_stride = bpp * w + (2 * pad(0) if pix12 else pad(0))
    disp_stride = 2 * w + 2 * pad(0)
    conf_stride = w + pad(0)
    nx, ny = -((1 - w) // 16) + 1, -((1 - h) // 16) + 1
    grid_stride = 8 * nx + 8 * (pad(0) % 3)
    addr = base

    def place(size, align):
        nonlocal addr
        start = addr + (int(rng.integers(0, 64)) if odd else 0)
        start -= start % align
        addr = (start + size + 0x1000) & ~0xFFF
        addr += int(rng.integers(0, 4)) * 0x1000 + 0x0F00  # put some rows across 4 KiB
        return start

    left_addr = place(left_stride * h, 2 if pix12 else 1)
    right_addr = place(right_stride * h, 2 if pix12 else 1)
    grid_addr = place(grid_stride * ny, 8)
    disp_addr = place(disp_stride * h, 2)
    conf_addr = place(conf_stride * h, 1)
    return dict(left_addr=left_addr, right_addr=right_addr, grid_addr=grid_addr,
                disp_addr=disp_addr, conf_addr=conf_addr, left_stride=left_stride,
                right_stride=right_stride, grid_stride=grid_stride, disp_stride=disp_stride,
                conf_stride=conf_stride)


def make_job(rng, build, w, h, d, window=1, pix12=0, rectify=0, odd=True, base=0x1000_0000,
             grid="identity", p1=8, p2=96, shift=2, thresh=2, ratio=10, inject=None,
             spk_size=0, spk_diff=0, stripe_pass=0, stripe_margin=0):
    lay = layout(rng, w, h, pix12, rectify, odd, base)
    params = M.Params(width=w, height=h, ndisp=d, p1=p1, p2=p2, shift=shift, window=window,
                      thresh=thresh, ratio=ratio, pix12=pix12, rectify=rectify,
                      spk_size=spk_size, spk_diff=spk_diff, stripe_pass=stripe_pass,
                      stripe_margin=stripe_margin, **lay)
    left, right = stereo_pair(rng, w, h, pix12, min(d - 1, w // 4))
    nodes = None
    if rectify:
        nodes = GRIDS[grid](w, h, params.nx, params.ny)
    return Job(params, left, right, nodes, inject=inject)


# JOB FLOW PIECES

def program(case, params):
    """Descriptor writes. SPECKLE and STRIPE are written only when their values
    change, so a case whose jobs all have the filter off and no stripes never
    writes them."""
    regs = pack_registers(params)
    model_regs = dict(params.registers())
    if regs != model_regs:
        raise AssertionError("register packing differs from the model: %r %r" %
                             (regs, model_regs))
    for offset in sorted(regs):
        if offset == SPECKLE:
            if regs[offset] == case.speckle_register:
                continue
            case.speckle_register = regs[offset]
        if offset == STRIPE:
            if regs[offset] == case.stripe_register:
                continue
            case.stripe_register = regs[offset]
        case.write(offset, regs[offset])


def processed_pixels(params, build):
    """Pixels of every pass of a job, margins included (W H for a job that is not a stripe job)."""
    return sum(end - start for start, end, _, _ in M.job_passes(params, build)) * params.height


def job_timeout(params, build, fills=0):
    """Cycle limit of one job; a rectified job that thrashes gets time for every strip fill."""
    groups = max(1, params.ndisp // build.lanes)
    passes = len(M.job_passes(params, build))
    return (4 * processed_pixels(params, build) * groups + 60_000 * passes + 500 * fills)


def compute(case, job):
    """Run the model on a copy of the case memory, so the preload holds only inputs."""
    scratch = case.mem.copy()
    job.result = M.run_job(job.params, scratch, case.build, inject=job.inject)
    return job.result


def add_job(case, job):
    case.jobs.append(job)
    case.load_inputs(job)


def check_counters(case, engine, cycles_floor=None):
    """Counters against the register-level model, bus counters against the memory side.

    """
    case.read(CNT_DONE, engine.cnt_done)
    case.read(CNT_ABORTED, engine.cnt_aborted)
    case.cmd("check_counter", CNT_BUS_ERR, "bus")
    case.cmd("check_counter", CNT_PROT_ERR, "prot")
    for k in range(RAM_CLASSES):
        case.read(ECC_CORR + 4 * k, engine.ecc_corr[k])
        case.read(ECC_UNCORR + 4 * k, engine.ecc_uncorr[k])
    case.read(CNT_MISSES, engine.cnt_misses)
    case.read(CNT_SPECKLE, engine.cnt_speckle)
    if cycles_floor is not None:
        case.cmd("read_ge", CNT_CYCLES, cycles_floor)


def check_removed(case, job, complete=True):
    """Pixels written as disparity 0xFFFF with VALID set against the model and CNT_SPECKLE.

    For a job that completes, their number must equal CNT_SPECKLE. For one that
    is cut short, it may fall short of CNT_SPECKLE, which cannot exceed the
    model's count for the whole frame.
    """
    plane = 2 * case.jobs.index(job)
    if complete:
        case.cmd("check_removed", plane)
    else:
        case.cmd("check_removed", plane, "bound", job.result.stats["speckle"])


def ideal_cycles(params, build):
    return params.width * params.height * max(1, params.ndisp // build.lanes)


def single_job_case(test_id, build, job, memory=None, perf_limit=None, read_back=True):
    """Program, submit, wait, check the record, counters and output of one job."""
    case = Case(test_id, build)
    add_job(case, job)
    compute(case, job)
    engine = M.Engine(build)
    p = job.params
    case.memory_file()
    case.expect_file("expect.txt", [job])
    case.reads_file("reads.txt", [job])
    if p.rectify:
        case.ar_order_file("ar_order.txt", job)
    for line in memory or []:
        case.cmd(*line)
    case.write(IRQ_ENABLE, 0x1F)
    program(case, p)
    ok, tag, bits = engine.submit(p)
    assert ok, bits
    case.cmd("submit")
    case.read(SUBMIT_TAG, 0x100 | tag)
    timeout = job_timeout(p, build, job.result.stats["misses"])
    case.cmd("wait_irq", timeout)
    engine.ecc(job.result.stats["ecc_corr"], job.result.stats["ecc_uncorr"])
    engine.cache_fills(job.result.stats["misses"])
    engine.job_end(DONE, removed=job.result.stats["speckle"])
    rec = engine.read_completion()
    # an ECC interrupt can come long before the record
    case.cmd("record", rec, ALL, timeout)
    case.read(COMPLETION, 0)
    case.read(STATUS, engine.status)
    case.read(IRQ_STATUS, engine.irq_status)
    case.write(IRQ_STATUS, engine.irq_status)
    case.read(IRQ_STATUS, 0)
    check_counters(case, engine, ideal_cycles(p, build))
    if perf_limit is not None:
        case.cmd("perf", processed_pixels(p, build), int(round(perf_limit * 1000)))
        if M.is_stripe(p, build):
            # cycles per written pixel, measured only
            case.cmd("perf", p.width * p.height, 0)
    case.cmd("check_output")
    check_removed(case, job)
    case.cmd("check_idle")
    return case
