from dataclasses import dataclass, fields

# REFUSE bits
REFUSE_INVALID = 0
REFUSE_QUEUE_FULL = 1
REFUSE_COMPL_FULL = 2
REFUSE_ABORTING = 3
REFUSE_HALTED = 4
REFUSE_WIDTH = 16
REFUSE_HEIGHT = 17
REFUSE_DISP = 18
REFUSE_PENALTY = 19
REFUSE_WINDOW = 20
REFUSE_ALIGN = 21
REFUSE_STRIDE = 22
REFUSE_STRIPE = 23

HEIGHT_MIN = 8
HEIGHT_MAX = 2033
WIDTH_MAX_BYPASS = 2048
WIDTH_MAX_RECTIFY = 2033
STRIPE_PASSES_MAX = 32
PEN_MAX = 127

# descriptor register offsets
REG_LEFT_ADDR = 0x040
REG_RIGHT_ADDR = 0x044
REG_GRID_ADDR = 0x048
REG_DISP_ADDR = 0x04C
REG_CONF_ADDR = 0x050
REG_LEFT_STRIDE = 0x054
REG_RIGHT_STRIDE = 0x058
REG_GRID_STRIDE = 0x05C
REG_DISP_STRIDE = 0x060
REG_CONF_STRIDE = 0x064
REG_SIZE = 0x068
REG_DISPARITY = 0x06C
REG_PENALTY = 0x070
REG_MATCH = 0x074
REG_MODE = 0x078
REG_SPECKLE = 0x07C
REG_STRIPE = 0x080


@dataclass(frozen=True)
class Build:
    """Build parameters MAX_WIDTH, MAX_DISP, LANES and SPK_ROWS of one elaborated engine."""

    max_width: int = 1024
    max_disp: int = 128
    lanes: int = 16
    spk_rows: int = 16

    @property
    def min_width(self):
        """MIN_WIDTH = min(64, MAX_WIDTH)."""
        return min(64, self.max_width)

    @property
    def min_disp(self):
        """MIN_DISP = min(32, MAX_DISP)."""
        return min(32, self.max_disp)

    def build_register(self):
        """Value of the BUILD register."""
        return ((self.max_width & 0xFFFF) | ((self.max_disp & 0xFF) << 16)
                | ((self.lanes & 0x3F) << 24))


@dataclass
class Params:
    """One job descriptor, fields named after the descriptor registers.

    Values are the register field values. ``registers()`` truncates each to
    its field width, and validation and processing see the truncated values
    (``masked()``), as the engine would.
    """

    left_addr: int = 0
    right_addr: int = 0
    grid_addr: int = 0
    disp_addr: int = 0
    conf_addr: int = 0
    left_stride: int = 0
    right_stride: int = 0
    grid_stride: int = 0
    disp_stride: int = 0
    conf_stride: int = 0
    width: int = 0
    height: int = 0
    ndisp: int = 0
    p1: int = 0
    p2: int = 0
    shift: int = 0
    window: int = 0
    thresh: int = 0
    ratio: int = 0
    pix12: int = 0
    rectify: int = 0
    spk_size: int = 0
    spk_diff: int = 0
    stripe_pass: int = 0
    stripe_margin: int = 0

    _WIDTHS = {
        'left_addr': 32, 'right_addr': 32, 'grid_addr': 32, 'disp_addr': 32,
        'conf_addr': 32, 'left_stride': 16, 'right_stride': 16,
        'grid_stride': 16, 'disp_stride': 16, 'conf_stride': 16,
        'width': 16, 'height': 16, 'ndisp': 8, 'p1': 8, 'p2': 8, 'shift': 4,
        'window': 3, 'thresh': 12, 'ratio': 8, 'pix12': 1, 'rectify': 1,
        'spk_size': 8, 'spk_diff': 8, 'stripe_pass': 8, 'stripe_margin': 8,
    }

    def masked(self):
        """Copy with every field truncated to its register field width."""
        values = {f.name: int(getattr(self, f.name)) & ((1 << self._WIDTHS[f.name]) - 1)
                  for f in fields(self)}
        return Params(**values)

    @property
    def nx(self):
        """Grid columns NX = ceil((W - 1) / 16) + 1."""
        return -((1 - self.width) // 16) + 1

    @property
    def ny(self):
        """Grid rows NY = ceil((H - 1) / 16) + 1."""
        return -((1 - self.height) // 16) + 1

    def registers(self):
        """[(offset, value)] of the descriptor registers 0x040 to 0x080."""
        p = self.masked()
        return [
            (REG_LEFT_ADDR, p.left_addr),
            (REG_RIGHT_ADDR, p.right_addr),
            (REG_GRID_ADDR, p.grid_addr),
            (REG_DISP_ADDR, p.disp_addr),
            (REG_CONF_ADDR, p.conf_addr),
            (REG_LEFT_STRIDE, p.left_stride),
            (REG_RIGHT_STRIDE, p.right_stride),
            (REG_GRID_STRIDE, p.grid_stride),
            (REG_DISP_STRIDE, p.disp_stride),
            (REG_CONF_STRIDE, p.conf_stride),
            (REG_SIZE, p.width | (p.height << 16)),
            (REG_DISPARITY, p.ndisp),
            (REG_PENALTY, p.p1 | (p.p2 << 8) | (p.shift << 16)),
            (REG_MATCH, p.window | (p.thresh << 8) | (p.ratio << 24)),
            (REG_MODE, p.pix12 | (p.rectify << 1)),
            (REG_SPECKLE, p.spk_size | (p.spk_diff << 8)),
            (REG_STRIPE, p.stripe_pass | (p.stripe_margin << 8)),
        ]

    @classmethod
    def from_registers(cls, regs):
        """Descriptor from {offset: value} of the descriptor registers."""
        r = {o: regs.get(o, 0) & 0xFFFFFFFF for o in range(REG_LEFT_ADDR, REG_STRIPE + 4, 4)}
        return cls(
            left_addr=r[REG_LEFT_ADDR], right_addr=r[REG_RIGHT_ADDR],
            grid_addr=r[REG_GRID_ADDR], disp_addr=r[REG_DISP_ADDR],
            conf_addr=r[REG_CONF_ADDR],
            left_stride=r[REG_LEFT_STRIDE] & 0xFFFF,
            right_stride=r[REG_RIGHT_STRIDE] & 0xFFFF,
            grid_stride=r[REG_GRID_STRIDE] & 0xFFFF,
            disp_stride=r[REG_DISP_STRIDE] & 0xFFFF,
            conf_stride=r[REG_CONF_STRIDE] & 0xFFFF,
            width=r[REG_SIZE] & 0xFFFF, height=r[REG_SIZE] >> 16,
            ndisp=r[REG_DISPARITY] & 0xFF,
            p1=r[REG_PENALTY] & 0xFF, p2=(r[REG_PENALTY] >> 8) & 0xFF,
            shift=(r[REG_PENALTY] >> 16) & 0xF,
            window=r[REG_MATCH] & 0x7, thresh=(r[REG_MATCH] >> 8) & 0xFFF,
            ratio=(r[REG_MATCH] >> 24) & 0xFF,
            pix12=r[REG_MODE] & 1, rectify=(r[REG_MODE] >> 1) & 1,
            spk_size=r[REG_SPECKLE] & 0xFF, spk_diff=(r[REG_SPECKLE] >> 8) & 0xFF,
            stripe_pass=r[REG_STRIPE] & 0xFF, stripe_margin=(r[REG_STRIPE] >> 8) & 0xFF,
        )


def validate(params, build):
    """Set of REFUSE bit numbers the descriptor rules raise (empty when valid).

    INVALID (bit 0) is included whenever a rule fails. Queue, completion,
    abort and halt refusals are the Engine's business.
    """
    p = params.masked()
    bits = set()
    w, h, d = p.width, p.height, p.ndisp
    top = WIDTH_MAX_RECTIFY if p.rectify else WIDTH_MAX_BYPASS
    if not build.min_width <= w <= max(build.max_width, top):
        bits.add(REFUSE_WIDTH)
    if not HEIGHT_MIN <= h <= HEIGHT_MAX:
        bits.add(REFUSE_HEIGHT)
    if not (build.min_disp <= d <= build.max_disp and d % build.lanes == 0):
        bits.add(REFUSE_DISP)
    if p.p1 > PEN_MAX or p.p2 > PEN_MAX:
        bits.add(REFUSE_PENALTY)
    if p.window not in (1, 3, 5):
        bits.add(REFUSE_WINDOW)

    align = p.disp_addr % 2 != 0
    if p.pix12 and (p.left_addr % 2 or p.right_addr % 2):
        align = True
    if p.rectify and p.grid_addr % 8:
        align = True
    if align:
        bits.add(REFUSE_ALIGN)

    stride = False
    if p.pix12:
        for s in (p.left_stride, p.right_stride):
            if s < 2 * w or s % 2:
                stride = True
    else:
        for s in (p.left_stride, p.right_stride):
            if s < w:
                stride = True
    if p.disp_stride < 2 * w or p.disp_stride % 2:
        stride = True
    if p.conf_stride < w:
        stride = True
    if p.rectify and (p.grid_stride < 8 * p.nx or p.grid_stride % 8):
        stride = True
    if stride:
        bits.add(REFUSE_STRIDE)

    # the STRIPE rules take the descriptor's D even where D itself fails
    if w > build.max_width:
        width, margin = 16 * p.stripe_pass, 16 * p.stripe_margin
        if width > build.max_width or margin < d + 16 or width - 2 * margin < 64:
            bits.add(REFUSE_STRIPE)

    if bits:
        bits.add(REFUSE_INVALID)
    return bits


def is_stripe(params, build):
    """True for a job wider than MAX_WIDTH, which runs as passes."""
    return params.masked().width > build.max_width


def stripe_passes(width, pass_width, margin, min_width, moved=None):
    """Passes (a, e, c, c_next) of the pass procedure, in pixels.

    Input columns [a, e), core columns [c, c_next). moved, a list, gets True
    appended each time the last step (a last pass narrower than min_width
    moved to the left) applies.
    """
    out = []
    start, core = 0, 0
    while True:
        end = min(width, start + pass_width)
        if end == width:
            out.append((start, end, core, width))
            return out
        if end - margin <= core:
            raise ValueError('pass procedure does not advance')
        out.append((start, end, core, end - margin))
        core = end - margin
        start = core - margin
        if start + pass_width >= width and width - start < min_width:
            start = 16 * ((width - min_width) >> 4)
            if moved is not None:
                moved.append(True)


def job_passes(params, build):
    """Passes of a job: one pass over the whole image unless it is a stripe job."""
    p = params.masked()
    if p.width <= build.max_width:
        return [(0, p.width, 0, p.width)]
    return stripe_passes(p.width, 16 * p.stripe_pass, 16 * p.stripe_margin, build.min_width)


def refuse_mask(bits):
    """REFUSE register value of a set of bit numbers."""
    value = 0
    for b in bits:
        value |= 1 << b
    return value
