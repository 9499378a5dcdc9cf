from dataclasses import dataclass

from . import rcache as rcache_mod
from . import speckle as speckle_mod
from . import warp as warp_mod
from .secded import (CLASS_CACHE, CLASS_DESC, CLASS_GRID, CLASS_MEDIAN,
                     CLASS_PATH, CLASS_PIXLINE, CLASS_SPECKLE, CLASSES, Inject, outcome)

CACHE_WORDS = 2048
CACHE_BANKS = 4
CACHE_BANK_WORDS = 512
CENSUS_LINES = 6
CENSUS_LANES = 4
COST_LINES = 4

# path numbers of the three RAM paths and the column offset of their previous pixel
PATH_OFFSET = {1: -1, 2: 0, 3: 1}   # upper left, up, upper right


@dataclass
class Flip:
    """One armed flip: RAM class, instance, word address, write count and stored-bit mask.

    instance per class: cache (camera, bank), pixline (camera, line), desc
    (camera, line), path (path number, bank), grid None, median None, speckle
    (RAM name, bank). writes is the arm_flip argument, counted from an arm
    before job_start.
    """

    ram: int
    instance: object
    address: int
    writes: int
    mask: int


def reads(flip, params, build, mem=None, coords=None):
    """Every read of the damaged word in one job, as a list of per-read item lists.

    A rectified job needs its coordinate stream for the cache data: coords
    (H x W x 4, as the lookups see them) or mem, from which they are
    interpolated.
    """
    p = params.masked()
    w, h = p.width, p.height
    kind = {CLASS_CACHE: _cache, CLASS_PIXLINE: _pixline, CLASS_DESC: _desc,
            CLASS_PATH: _path, CLASS_GRID: _grid, CLASS_MEDIAN: _median}
    if flip.ram == CLASS_SPECKLE:
        raise ValueError("the reads of a speckle RAM word follow from the median plane: "
                         "pass the flip to inject and run_job")
    if flip.ram not in kind:
        raise NotImplementedError("RAM class %d has no word map" % flip.ram)
    if flip.writes < 1:
        raise ValueError("the flip must land on a write of the job")
    if flip.ram == CLASS_CACHE and p.rectify:
        if coords is None:
            coords = job_coords(p, mem)
        return _cache_lines(flip, p, coords)
    return kind[flip.ram](flip, p, build, w, h)


def job_coords(p, mem, grid_items=()):
    """Coordinates of a rectified job as the lookups see them, zeroed nodes included."""
    if mem is None:
        raise ValueError("cache mode needs the memory holding the grid")
    nodes = mem.get_grid(p.grid_addr, p.grid_stride, p.nx, p.ny)
    coords, _ = warp_mod.interpolate_with_faults(nodes, p.width, p.height, grid_items)
    return coords


def inject(flips, params, build, mem=None):
    """Inject of the model for a list of flips, with the counter increments per class.

    Grid flips are mapped first, because the coordinates that the cache sees
    are computed with their zeroed nodes. Flips in the speckle filter's RAMs
    are passed on as they are, for run_job to resolve and count.
    """
    inj = Inject()
    names = {CLASS_CACHE: "cache", CLASS_PIXLINE: "pixline", CLASS_DESC: "desc",
             CLASS_PATH: "path", CLASS_GRID: "grid", CLASS_MEDIAN: "median"}
    p = params.masked()
    coords = None
    order = sorted(flips, key=lambda flip: flip.ram != CLASS_GRID)
    for flip in order:
        if flip.ram == CLASS_SPECKLE:
            inj.speckle.append(flip)
            continue
        kind = outcome(bin(flip.mask).count("1"))
        if flip.ram == CLASS_CACHE and p.rectify and coords is None:
            coords = job_coords(p, mem, inj.items("grid"))
        uses = reads(flip, params, build, mem, coords)
        if kind == "corr":
            inj.corr[flip.ram] += len(uses)
        elif kind == "uncorr":
            getattr(inj, names[flip.ram]).extend(uses)
    return inj


def counts(inj):
    """(ECC_CORR, ECC_UNCORR) increments of an Inject, one per class.

    Class 6 holds only what was set by hand: the speckle filter's flips are
    counted by run_job, in its stats.
    """
    return list(inj.corr[:CLASSES]), inj.uncorr_counts()


# CACHE DATA, STREAMING MODE

def stream_flip(camera, n):
    """Flip of job word n in streaming mode: bank n mod 4, address (n >> 2) mod 512."""
    return Flip(CLASS_CACHE, (camera, n % CACHE_BANKS), (n >> 2) % CACHE_BANK_WORDS,
                n // CACHE_WORDS + 1, 0)


def _cache(flip, p, build, w, h):
    camera, bank = flip.instance
    row_bytes = 2 * w if p.pix12 else w
    words = -(-row_bytes // 8)
    n = (flip.writes - 1) * CACHE_WORDS + CACHE_BANKS * flip.address + bank
    if n >= words * h:
        return []
    y, word = divmod(n, words)
    per_word = 4 if p.pix12 else 8
    pixels = [x for x in range(per_word * word, per_word * (word + 1)) if x < w]
    return [[(camera, x, y) for x in pixels]]


# CACHE DATA, CACHE MODE

def _cache_lines(flip, p, coords):
    camera, bank = flip.instance
    run = rcache_mod.simulate(coords[..., 2 * camera], coords[..., 2 * camera + 1], p.width,
                              p.height, p.pix12, 0, 0, detail=True)
    return cache_word_reads(run, camera, bank, flip.address, flip.writes, p.width)


def cache_word_reads(run, camera, bank, address, writes, w):
    """Reads of (bank, address) from its given write until the next, in cache mode.

    Each read is the list of (camera, x, y, xo, yo) of the taps that the
    coordinate of output pixel (xo, yo) takes from the word.
    """
    place = (bank, address)
    hits = [i for i, item in enumerate(run.writes) if item == place]
    if len(hits) < writes:
        return []
    first = run.fill_coord[run.write_fill[hits[writes - 1]]]
    last = (run.fill_coord[run.write_fill[hits[writes]]] if len(hits) > writes
            else len(run.reads))
    out = []
    for k in range(first, last):
        if place not in run.reads[k]:
            continue
        yo, xo = divmod(k, w)
        out.append([(camera, x, y, xo, yo) for x, y, b, a in run.taps[k] if (b, a) == place])
    return out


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


# GRID ROWS

def max_nx(build):
    return -(-(build.max_width - 1) // 16) + 1


def grid_flip(i, j, build):
    """Flip of node (i, j): address (j mod 3) MAX_NX + i, write j / 3 + 1."""
    return Flip(CLASS_GRID, None, (j % 3) * max_nx(build) + i, j // 3 + 1, 0)


def _grid(flip, p, build, w, h):
    slot, i = divmod(flip.address, max_nx(build))
    j = 3 * (flip.writes - 1) + slot
    if slot >= 3 or i >= p.nx or j >= p.ny:
        return []
    out = []
    for y in range(h):
        if y >> 4 == j or (y >> 4 == j - 1 and y & 15):
            out.append([(i, j, y)])
    return out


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


# SPECKLE FILTER

def speckle_flip(ram, x, y, writes, build):
    """Flip of the word of pixel (x, y) in a filter RAM ('store', 'mark' or 'link'):
    bank y mod SPK_HELD, address x, after the given write of that word in the job."""
    return Flip(CLASS_SPECKLE, (ram, y % speckle_mod.held_rows(build.spk_rows)), x, writes, 0)


def labeller_flip(ram, x, y, writes, build):
    """Flip of the word of pixel (x, y) in a labeller RAM addressed by pixel ('lines', 'up' or
    'list'), after the given write of that word in the job."""
    address = speckle_mod.labeller_address(ram, x, y, build.max_width, build.spk_rows)
    return Flip(CLASS_SPECKLE, (ram, None), address, writes, 0)


# LABELLER POOL
# The parent and fields words are addressed by entry, the free list (u_free) and
# the pending list (u_pend) by list position modulo SPK_POOL. Every pool RAM
# holds SPK_POOL words. The model's schedule (speckle_records.PoolSchedule.log)
# names the address and write count of each word that a region writes.

POOL_RAMS = speckle_mod.POOL_RAMS
LABELLER_INSTANCES = dict(lines="u_lines", up="u_up", list="u_list", parent="u_parent",
                          fields="u_fields", free="u_pool.u_free", pend="u_pool.u_pend")


def pool_words(build):
    """SPK_POOL = 2 MAX_WIDTH + 64, the words of each pool RAM."""
    return speckle_mod.pool_size(build.max_width)


def labeller_words(ram, build):
    """Depth of a labeller RAM."""
    if ram in POOL_RAMS:
        return pool_words(build)
    column = 1 << speckle_mod.column_bits(build.max_width)
    return dict(lines=3 * column, up=build.max_width, list=3 * column)[ram]


def labeller_data_bits(ram, build):
    """Data bits of a labeller RAM word, check bits not included."""
    column = speckle_mod.column_bits(build.max_width)
    entry = speckle_mod.entry_bits(build.max_width)
    held = speckle_mod.held_rows(build.spk_rows)
    slot = int(held - 1).bit_length() + column
    return dict(lines=16, up=16 + 2 + 2 * entry, list=entry + 1, parent=entry,
                fields=16 + column + 4 * slot, free=entry, pend=entry + column + 3)[ram]


def pool_flip(ram, address, writes, build):
    """Flip of a pool RAM word ('parent', 'fields', 'free' or 'pend') at an entry or list
    position modulo SPK_POOL, after the given write of that word in the job."""
    if ram not in POOL_RAMS:
        raise ValueError("no pool RAM %r" % (ram,))
    if not 0 <= address < pool_words(build):
        raise ValueError("address %d outside the %d words of the pool" % (address,
                                                                        pool_words(build)))
    return Flip(CLASS_SPECKLE, (ram, None), address, writes, 0)


def bit_mask(bits):
    """Stored-word mask of a list of bit positions."""
    mask = 0
    for bit in bits:
        mask |= 1 << bit
    return mask


