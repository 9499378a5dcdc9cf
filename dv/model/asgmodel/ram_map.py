from dataclasses import dataclass

from .secded import (CLASS_CACHE, CLASS_DESC, CLASS_GRID, CLASS_MEDIAN,
                     CLASS_PATH, CLASS_PIXLINE, CLASSES, Inject, outcome)

CACHE_WORDS = 2048
CENSUS_LINES = 6
CENSUS_LANES = 4
COST_LINES = 4

# path numbers of the three RAM paths and the column offset of their previous pixel
PATH_OFFSET = {1: -1, 2: 0, 3: 1}   # upper left, up, upper right


@dataclass
class Flip:
    """One armed flip: RAM class, instance, word address, write count and stored-bit mask.

    instance per class: cache (camera), pixline (camera, line), desc (camera,
    line), path (path number, bank), median None. writes is the arm_flip
    argument, counted from an arm before job_start.
    """

    ram: int
    instance: object
    address: int
    writes: int
    mask: int


def reads(flip, params, build):
    """Every read of the damaged word in one job, as a list of per-read item lists."""
    p = params.masked()
    w, h = p.width, p.height
    kind = {CLASS_CACHE: _cache, CLASS_PIXLINE: _pixline, CLASS_DESC: _desc,
            CLASS_PATH: _path, CLASS_MEDIAN: _median}
    if flip.ram not in kind:
        raise NotImplementedError("RAM class %d has no word map" % flip.ram)
    if flip.writes < 1:
        raise ValueError("the flip must land on a write of the job")
    return kind[flip.ram](flip, p, build, w, h)


def inject(flips, params, build):
    """Inject of the model for a list of flips, with the counter increments per class."""
    inj = Inject()
    names = {CLASS_CACHE: "cache", CLASS_PIXLINE: "pixline", CLASS_DESC: "desc",
             CLASS_PATH: "path", CLASS_GRID: "grid", CLASS_MEDIAN: "median"}
    for flip in flips:
        kind = outcome(bin(flip.mask).count("1"))
        uses = reads(flip, params, build)
        if kind == "corr":
            inj.corr[flip.ram] += len(uses)
        elif kind == "uncorr":
            getattr(inj, names[flip.ram]).extend(uses)
    return inj


def counts(inj):
    """(ECC_CORR, ECC_UNCORR) increments of an Inject, six classes each."""
    return list(inj.corr[:CLASSES]), inj.uncorr_counts()


# CACHE DATA, STREAMING MODE

def _cache(flip, p, build, w, h):
    camera = flip.instance
    row_bytes = 2 * w if p.pix12 else w
    words = -(-row_bytes // 8)
    n = (flip.writes - 1) * CACHE_WORDS + flip.address
    if n >= words * h:
        return []
    y, word = divmod(n, words)
    per_word = 4 if p.pix12 else 8
    pixels = [x for x in range(per_word * word, per_word * (word + 1)) if x < w]
    return [[(camera, x, y) for x in pixels]]


# CENSUS PIXEL LINES

def _pixline(flip, p, build, w, h):
    camera, line = flip.instance
    row = (flip.writes - 1) * CENSUS_LINES + line
    if row >= h:
        return []
    pixels = [x for x in range(CENSUS_LANES * flip.address,
                               CENSUS_LANES * (flip.address + 1)) if x < w]
    if not pixels:
        return []
    # pass q reads the row for output row q - 3; passes below 3 emit nothing
    return [[(camera, x, row, q - 3) for x in pixels]
            for q in range(row + 1, min(row + 6, h + 2) + 1)]


# DESCRIPTOR LINES

def _desc(flip, p, build, w, h):
    camera, line = flip.instance
    row = (flip.writes - 1) * COST_LINES + line
    column = flip.address
    if row >= h or column >= w:
        return []
    r = (p.window - 1) // 2
    out = []
    for y in range(h):
        rows = {min(max(y + v, 0), h - 1) for v in range(-r, r + 1)}
        if row not in rows:
            continue
        # the input row y + 2 is taken live, never from its line
        if y + 2 <= h - 1 and row == y + 2:
            continue
        out.append([(camera, column, row, y)])
    return out


# PATH ROWS

def _path(flip, p, build, w, h):
    path, bank = flip.instance
    max_g = build.max_disp // build.lanes
    groups = p.ndisp // build.lanes
    column = 2 * (flip.address // max_g) + bank
    group = flip.address % max_g
    row = flip.writes
    pixel = column - PATH_OFFSET[path]
    if group >= groups or column >= w or not 1 <= row <= h - 1 or not 0 <= pixel < w:
        return []
    return [[(path, pixel, row)]]


# MEDIAN LINES

def _median(flip, p, build, w, h):
    column = flip.address
    row = flip.writes - 1
    if column >= w or row >= h:
        return []
    items = [(column, row, row)]
    if row >= 1:
        items.append((column, row - 1, row))
    if row + 1 <= h - 1:
        items.append((column, row, row + 1))
    return [items]


def bit_mask(bits):
    """Stored-word mask of a list of bit positions."""
    mask = 0
    for bit in bits:
        mask |= 1 << bit
    return mask


