import numpy as np

from .secded import outcome
from .speckle_records import (FIELDS, FREE, PARENT, PEND, POOL_LOW, POOL_RAMS,  # noqa: F401
                              Undecided, column_bits, entry_bits, pool_size,
                              record_schedule, scan_position)

INVALID = 0xFFFF
SPK_ROWS_DEFAULT = 16
SPK_ROWS_MIN = 4
SPK_ROWS_MAX = 32


def joins(disp, diff):
    """Join masks of the 4-neighbours: (right, down).

    right[y, x] joins (x, y) and (x + 1, y), down[y, x] joins (x, y) and
    (x, y + 1). Both pixels must be valid and differ by at most diff.
    """
    disp = np.asarray(disp, np.uint16)
    value = disp.astype(np.int32)
    valid = disp != INVALID
    right = (valid[:, :-1] & valid[:, 1:]
             & (np.abs(value[:, 1:] - value[:, :-1]) <= int(diff)))
    down = (valid[:-1, :] & valid[1:, :]
            & (np.abs(value[1:, :] - value[:-1, :]) <= int(diff)))
    return right, down


def _roots(count, first, second):
    """Root of every node after joining the edge lists (first, second).

    Union by hooking the larger of two roots onto the smaller, with full path
    compression after each round, so every root is the smallest node of its
    component.
    """
    parent = np.arange(count, dtype=np.int64)
    first = np.asarray(first, np.int64)
    second = np.asarray(second, np.int64)
    while first.size:
        root_a = parent[first]
        root_b = parent[second]
        open_edges = root_a != root_b
        if not open_edges.any():
            break
        first, second = first[open_edges], second[open_edges]
        high = np.maximum(root_a[open_edges], root_b[open_edges])
        low = np.minimum(root_a[open_edges], root_b[open_edges])

        # one hook per root, onto its smallest partner
        order = np.lexsort((low, high))
        high, low = high[order], low[order]
        lead = np.ones(high.size, bool)
        lead[1:] = high[1:] != high[:-1]
        parent[high[lead]] = low[lead]

        # path compression
        while True:
            grand = parent[parent]
            if np.array_equal(grand, parent):
                break
            parent = grand
    return parent


def regions(disp, diff):
    """Region label of every pixel, -1 for an invalid one.

    A label is the raster index y * W + x of the first pixel of its region.
    """
    disp = np.asarray(disp, np.uint16)
    right, down = joins(disp, diff)
    return regions_of(disp != INVALID, right, down)


def regions_of(valid, right, down):
    """Region labels as regions() gives them, from validity and join masks."""
    h, w = valid.shape
    index = np.arange(h * w, dtype=np.int64).reshape(h, w)
    first = np.concatenate([index[:, :-1][right], index[:-1, :][down]])
    second = np.concatenate([index[:, 1:][right], index[1:, :][down]])
    labels = _roots(h * w, first, second).reshape(h, w)
    return np.where(valid, labels, -1)


def region_table(labels):
    """(label, area, first row, last row) arrays, one entry per region."""
    labels = np.asarray(labels)
    h, w = labels.shape
    flat = labels.ravel()
    keep = flat >= 0
    members = flat[keep]
    rows = np.nonzero(keep)[0] // w
    names, slot, area = np.unique(members, return_inverse=True, return_counts=True)
    last = np.zeros(names.size, np.int64)
    np.maximum.at(last, slot, rows)
    return names, area, names // w, last


def removed_mask(disp, size, diff, rows=SPK_ROWS_DEFAULT):
    """Pixels of the regions that are removed: area <= size and height <= rows.

    rows=None puts no limit on the height.
    """
    labels = regions(disp, diff)
    names, area, top, bottom = region_table(labels)
    small = area <= int(size)
    if rows is not None:
        small &= bottom - top + 1 <= int(rows)
    removed = np.zeros(labels.shape, bool)
    if small.any():
        removed = np.isin(labels, names[small])
    return removed


def speckle(disp, conf, size, diff, rows=SPK_ROWS_DEFAULT):
    """Speckle filter of a post-median plane: (disparity, confidence, removed count).

    size is SPK_SIZE (0 leaves the planes as they are), diff SPK_DIFF and
    rows SPK_ROWS. A removed pixel is written as 0xFFFF and keeps its
    confidence byte.
    """
    disp = np.asarray(disp, np.uint16)
    conf = np.asarray(conf, np.uint8)
    if not (0 <= int(size) <= 0xFF and 0 <= int(diff) <= 0xFF):
        raise ValueError('SPK_SIZE and SPK_DIFF are 8-bit fields')
    if rows is not None and int(rows) < 1:
        raise ValueError('SPK_ROWS must be at least 1')
    removed = removed_mask(disp, size, diff, rows)
    out = np.where(removed, np.uint16(INVALID), disp).astype(np.uint16)
    return out, conf.copy(), int(removed.sum())


# RAM ERRORS
# The delay store, the marks and the links are split into SPK_HELD banks, one per
# held row, each addressed by the column, so pixel (x, y) owns word x of bank
# y mod SPK_HELD in each of them.

HELD_EXTRA = 4
STORE = 'store'
MARK = 'mark'
LINK = 'link'
RAMS = (STORE, MARK, LINK)
MEMERR = 0x40

# The labeller's RAMs are single instances: the row lines and root lists at
# {row mod 3, column}, the row-above line at the column, the parent and fields
# words at the entry, the free and pending lists at the list position modulo
# SPK_POOL.
LINES = 'lines'
UP = 'up'
LIST = 'list'
LABELLER_RAMS = (LINES, UP, LIST) + POOL_RAMS
LINE_ROWS = 3
WINDOW_SLOTS = 6


class NoClosedForm(Undecided):
    """A region whose record reads parent_reads or fields_reads cannot give in closed form."""


def held_rows(rows):
    """SPK_HELD, the rows held and the banks of each RAM of the filter."""
    return int(rows) + HELD_EXTRA


def labelling_order(h, w):
    """Rank of every pixel in the labeller's order: even rows left to right, odd rows right
    to left."""
    column = np.tile(np.arange(w), (h, 1))
    odd = (np.arange(h) % 2 == 1)[:, None]
    return np.arange(h)[:, None] * w + np.where(odd, w - 1 - column, column)


def joined_earlier(disp, diff, masks=None):
    """Pixels joined to the pixel labelled just before them in their row or to the one above.

    masks, a pair (right, down) as joins() gives it, replaces the joins of disp.
    """
    right, down = joins(disp, diff) if masks is None else masks
    h, w = right.shape[0], right.shape[1] + 1
    earlier = np.zeros((h, w), bool)
    earlier[0::2, 1:] |= right[0::2]
    earlier[1::2, :-1] |= right[1::2]
    earlier[1:] |= down
    return earlier


def link_writes(disp, diff, labels, walked, masks=None):
    """Link writes of each pixel's slot use: 1, 0, or -1 where the labeller's order decides.

    walked holds the regions handed to the walker (to be removed). A pixel
    labelled before every other pixel of its region starts its record and
    list A, the next one starts list B, and the others are appended to A and
    B in turn, each append writing the link of the list's tail. Where the first
    k + 2 pixels of a region in labelling order each join a pixel labelled
    before them, they are appended to that one record, so the link of the k-th
    is written once, when the (k + 2)-th is appended, stays written through
    any later merge and is read by the walker. Where every pixel of the region
    does so, its last two pixels are the tails, whose links are neither written
    nor read. A slot of an invalid pixel has no link write. masks replaces the
    joins of disp, as in joined_earlier.
    """
    h, w = labels.shape
    out = np.where(labels < 0, 0, -1).astype(np.int64)
    earlier = joined_earlier(disp, diff, masks).ravel()
    rank = labelling_order(h, w).ravel()
    flat = labels.ravel()
    members = np.nonzero(np.isin(flat, walked))[0]
    members = members[np.lexsort((rank[members], flat[members]))]
    values = out.ravel()
    start = 0
    while start < members.size:
        stop = start
        while stop < members.size and flat[members[stop]] == flat[members[start]]:
            stop += 1
        pixels = members[start:stop]
        area = pixels.size
        broken = np.nonzero(~earlier[pixels[1:]])[0]
        prefix = int(broken[0]) + 1 if broken.size else area
        for k, pixel in enumerate(pixels):
            if k + 2 < prefix:
                values[pixel] = 1
            elif prefix == area and k >= area - 2:
                values[pixel] = 0
        start = stop
    return values.reshape(h, w)


def labeller_address(ram, x, y, max_width, rows=None):
    """Word of pixel (x, y) in the row lines, the row-above line or the root lists.

    The pool RAMs are addressed by entry or list position, which the schedule
    gives (PoolSchedule.log), not by pixel.
    """
    bits = column_bits(max_width)
    if ram in (LINES, LIST):
        return ((y % LINE_ROWS) << bits) | x
    if ram == UP:
        return x
    if ram in POOL_RAMS:
        raise ValueError('the %s words are addressed by entry or list position, not by pixel'
                         % ram)
    raise ValueError('no labeller RAM %r' % (ram,))


class Labelling:
    """Regions of a plane as the labeller meets them, from the joins that it sees.

    Pixels are taken in labelling order (zig-zag). At every pixel the regions
    of the pixels taken so far are the connected parts of the joins among them,
    and each is named by its oldest pixel, the first of its first row in that
    row's order, which is the root that the specification gives the labeller.
    The walk records what follows from that alone:

    - merge: pixels that join the pixel before them in their row and the pixel
      above while the two lie in different regions;
    - run_root: at the last pixel of a run (pixels of a row joined one to the
      next), the raster index of the root of its region at that point, else -1.
    """

    def __init__(self, valid, right, down, size, rows):
        self.valid, self.right, self.down = valid, right, down
        h, w = valid.shape
        self.shape = (h, w)
        self.labels = regions_of(valid, right, down)
        names, area, top, bottom = region_table(self.labels)
        self.names = names
        self.removable = set(names[(area <= int(size))
                                   & (bottom - top + 1 <= int(rows))].tolist())
        self.rank = labelling_order(h, w)
        self.merge = np.zeros((h, w), bool)
        self.run_root = np.full((h, w), -1, np.int64)
        parent = {}

        def find(a):
            while parent[a] != a:
                parent[a] = parent[parent[a]]
                a = parent[a]
            return a

        def join(a, b):
            a, b = find(a), find(b)
            if a != b:
                older, younger = (a, b) if self.rank.flat[a] < self.rank.flat[b] else (b, a)
                parent[younger] = older

        def joined_row(y, a, b):
            return bool(right[y, min(a, b)])

        for y in range(h):
            order = range(w) if y % 2 == 0 else range(w - 1, -1, -1)
            previous = None
            for x in order:
                if valid[y, x]:
                    here = y * w + x
                    parent[here] = here
                    left = previous is not None and joined_row(y, previous, x)
                    up = y > 0 and bool(down[y - 1, x])
                    if left and up and find(y * w + previous) != find(here - w):
                        self.merge[y, x] = True
                    if left:
                        join(here, y * w + previous)
                    if up:
                        join(here, here - w)
                    following = x + 1 if y % 2 == 0 else x - 1
                    if not (0 <= following < w and joined_row(y, x, following)):
                        self.run_root[y, x] = find(here)
                previous = x

    def pixels(self, name):
        return list(zip(*np.nonzero(self.labels == name)))

    def root(self, name):
        """The root of a region: its first pixel in labelling order."""
        ys, xs = np.nonzero(self.labels == name)
        k = int(np.argmin(self.rank[ys, xs]))
        return int(ys[k]), int(xs[k])

    def completion(self, name):
        """The last pixel of a region in labelling order, whose root-list entry completes it."""
        ys, xs = np.nonzero(self.labels == name)
        k = int(np.argmax(self.rank[ys, xs]))
        return int(ys[k]), int(xs[k])


def parent_reads(lab, name):
    """Reads of the parent word of a region's root after its creation: (all, first row).

    The root's slot names itself from the creation on. Where every other pixel
    of the region joins a pixel labelled before it, the region never merges, so
    every label that its pixels leave is the root and no other parent word
    names it. Every pixel that joins the pixel above then looks the root up with
    one parent read, and nothing in the same row writes the word. all counts
    those lookups, first those of the row below the root, after which a damaged
    word has kept the region and the labels above carry the kept mark.
    Anything else raises NoClosedForm. The word is that of the region's entry.
    """
    h, w = lab.shape
    region = lab.labels == name
    earlier = joined_earlier(None, None, (lab.right, lab.down))
    root = lab.root(name)
    region_earlier = earlier & region
    region_earlier[root] = True
    if not region_earlier[region].all():
        raise NoClosedForm('region of pixel index %d merges pieces, so the lookups of its '
                           'root follow its merges' % name)
    vertical = lab.down & region[:-1] & region[1:]
    first = int(vertical[root[0]].sum()) if root[0] < h - 1 else 0
    return int(vertical.sum()), first


def fields_reads(lab, name):
    """(writes, reads) of the fields word of a region's entry, from its last write on.

    Every run end of a region writes its record there, and no merge writes it,
    because the region is older than every piece that it meets. writes counts
    the writes from the take of the entry on. The last write is at the region's
    last pixel (row y). The root-list checks then read it for each entry of the
    region in row y - 2 checked more than six pixels after that one (closer
    ones take it from the window), in row y - 1 and in row y. A merge in rows
    y - 1 or y would add replay lookups after the last write, so it raises
    NoClosedForm.
    """
    h, w = lab.shape
    region = lab.labels == name
    y, x = lab.completion(name)
    root_y, root_x = lab.root(name)
    root = root_y * w + root_x
    if (lab.merge & region)[max(y - 1, 0):y + 1].any():
        raise NoClosedForm('region of pixel index %d merges in its last two rows, so replay '
                           'lookups may read its record' % name)
    entries = lab.run_root == root
    writes = int(entries.sum())
    reads = int(entries[y].sum()) + (int(entries[y - 1].sum()) if y >= 1 else 0)
    if y >= 2:
        last = scan_position(y, x, w)
        for column in np.nonzero(entries[y - 2])[0].tolist():
            if scan_position(y, column, w) - last > WINDOW_SLOTS:
                reads += 1
    return writes, reads


def pool_log(disp, size, diff, rows, max_width=1024, flips=()):
    """The labeller's pool schedule of a median plane, with the log of every pool RAM word.

    flips are those of speckle_errors (a clean frame without them). The result
    is a speckle_records.PoolSchedule: log[(ram, address)] lists every write
    and counted read of the word as speckle_records.Access, writes_at(x, y)
    the writes after a pixel's decision, reads_of(ram, address, count) the
    reads that a flip on a write meets, taken[(y, x)] the entry that a pixel
    starting a region takes, pixel_entry[(y, x)] the entry of the region of a
    pixel at its decision (None for a kept or invalid pixel).
    """
    conf = np.zeros(np.shape(disp), np.uint8)
    return speckle_errors(disp, conf, size, diff, rows, flips, max_width, log=True)['schedule']


def pool_usage(disp, size, diff, rows, max_width=1024, flips=()):
    """Peak live entries and least FREE at a decision over a frame, as a dict.

    peak_live counts entries taken and not freed (a take included before the
    frees of its slot), min_free is FREE at the decisions, low_pool lists the
    pixels (y, x) whose new region took no entry, lost the entries dropped
    from the free or pending list, leaked those never freed otherwise.
    """
    schedule = pool_log(disp, size, diff, rows, max_width, flips)
    return dict(pool=schedule.pool, peak_live=schedule.peak_live, min_free=schedule.min_free,
                low_pool=list(schedule.low_pool), lost=set(schedule.lost),
                leaked=set(schedule.leaked))


def _bits(flip):
    return outcome(bin(int(flip.mask)).count('1'))


def _landing(counts, writes):
    """(use, write within the use) of the writes-th write over the uses, or None."""
    done = 0
    for use, count in enumerate(counts):
        if done + count >= writes:
            return use, writes - done
        done += count
    return None


def speckle_errors(disp, conf, size, diff, rows, flips, max_width=1024, log=False):
    """Speckle filter of a post-median plane with flips armed in its RAMs.

    flips are ram_map.Flip entries of class 6 with instance (RAM, bank) and
    writes counted from the start of the job. For the delay store, the marks
    and the links ('store', 'mark', 'link') the bank is the held row and the
    address the column, and a RAM holds one armed flip per bank. The labeller's
    RAMs have bank None: the row lines, row-above line and root lists ('lines',
    'up', 'list') at the word address of labeller_address, the parent and
    fields words ('parent', 'fields') at an entry, the free and pending lists
    ('free', 'pend') at a list position modulo SPK_POOL, all for a build of
    max_width. A labeller RAM may hold several flips, each on its own
    (address, write), as when a flip is armed again after the last one landed.
    Returns a dict with disp, conf, removed (the CNT_SPECKLE value),
    removed_mask (the pixels written as removed), corr and uncorr (class 6
    reads), flags (pixel (y, x): flags raised on it) and, when a labeller RAM
    holds a flip or log is set, schedule (the speckle_records.PoolSchedule of
    the frame, with its log if log is set).

    Each slot use is the pixel of a row in that bank, and its accesses run
    in this order:

    - delay store: write at input, then one read and one write-back for each
      flag on the pixel, then the read at emission;
    - marks: write at input, a second write if the walker marks the pixel,
      then the read at emission;
    - links: the labeller's writes (see link_writes), then the walker's read
      of every slot of a removed region except the two list tails, until it
      meets an uncorrectable word.

    The labeller's words follow its per-pixel schedule:

    - row lines: word {y mod 3, x} is written by pixel (x, y) and read once
      at its first slot;
    - row-above line: word x is written by every row and read by the next,
      so its n-th write (row n - 1) is met at pixel (x, n);
    - root lists: word {y mod 3, x} is written after the decision of pixel
      (x, y) and read once in row y + 2;
    - pool RAMs: every write and read of the unit notes' schedule, as
      speckle_records.PoolSchedule runs it: takes, frees and pushes, lookups
      with their hops and window, root-list checks, merges, replays and repairs.

    A flip lands on the given write and is met by the next read before the
    next write, if any; a word that is read several times before it is
    written again counts at each read. An uncorrectable read has these
    outcomes, and every flag sets MEMERR through a read and a write-back of the
    flagged pixel's store word:

    - delay store: the pixel is written as 0xFFFF with confidence 0x40 and
      is not counted as removed; at a flag read the word is written back that
      way;
    - mark: the pixel is written as it came with MEMERR set;
    - link: the walk stops, the whole region is kept and the pixel that owns
      the word is flagged;
    - row line: the pixel is invalid for the region search and joins nothing,
      and is flagged;
    - row-above word: the pixel below is not joined to the pixel above, a
      replay that the word carried is lost, and the pixel below is flagged;
    - root-list entry: the entry is dropped and its pixel flagged; a region
      whose completion entry it was (its last pixel in labelling order) is
      never handed over, so it is kept and its entry is never freed;
    - parent or fields word: the region that owns the word is kept (repairs 1
      to 4) and the pixel above the looking-up pixel, or the root-list
      entry's pixel, is flagged;
    - free-list word: its entry is dropped, the next word is taken, and the
      taking pixel is flagged; a second damaged word keeps the new region;
    - pending-list word: it leaves at the first labelled pixel's decision at
      which it is the head and three or more labelled pixels have been decided
      since its push; its entry is dropped, and the pixel decided then is
      flagged.

    The labeller flags a pixel once per decision, whatever the number of
    causes. The regions are those of the joins left by the row lines and the
    row-above line, so a dead pixel or a broken vertical join can split a
    region. The pixels removed are those in the lists of the regions that the
    schedule hands over. A repair stops short of the region's root only at an
    entry whose parent and fields words are both damaged. The run that it
    keeps then names no entry, so its pixels stay out of the lists of the
    region it joins, which can still be handed over without them.

    Restrictions, where the labeller's order decides rather than the
    specification: a link flip must land in a use whose link writes
    link_writes decides, after uses that it decides, and a region whose links
    take an uncorrectable flip holds no other link flip, because the walker's
    order between its two lists decides which damaged word it meets first.
    The pool schedule raises Undecided where the specification leaves a read
    open (see speckle_records). Each such flip raises Undecided.
    """
    disp = np.asarray(disp, np.uint16)
    conf = np.asarray(conf, np.uint8)
    h, w = disp.shape
    held = held_rows(rows)
    pool = pool_size(max_width)
    armed = set()
    for flip in flips:
        ram, bank = flip.instance
        if ram in LABELLER_RAMS:
            if bank is not None or flip.writes < 1:
                raise ValueError('labeller flip with a bank or before the first write: %r'
                                 % (flip,))
            if ram in POOL_RAMS and not 0 <= int(flip.address) < pool:
                raise ValueError('no word %d in the %s RAM of %d words' % (flip.address, ram,
                                                                           pool))
            if (ram, int(flip.address), flip.writes) in armed:
                raise ValueError('two flips on one write of one word: %r' % (flip,))
            armed.add((ram, int(flip.address), flip.writes))
            continue
        if ram not in RAMS:
            raise ValueError('no error schedule for the speckle RAM %r' % (ram,))
        if not 0 <= bank < held or flip.writes < 1:
            raise ValueError('flip outside the banks or before the first write: %r' % (flip,))
        if (ram, bank) in armed:
            raise ValueError('one armed flip per bank: %s %d' % (ram, bank))
        armed.add((ram, bank))

    out, conf_out, count = speckle(disp, conf, size, diff, rows)
    removed = out != disp
    result = dict(disp=out, conf=conf_out, removed=count, removed_mask=removed, corr=0,
                  uncorr=0, flags={})
    if int(size) == 0 or not (flips or log):
        return result

    def of(ram):
        return [f for f in flips if f.instance[0] == ram]

    def uses(flip):
        bank, column = flip.instance[1], int(flip.address)
        return [(y, column) for y in range(bank, h, held)] if column < w else []

    corr = uncorr = 0
    flagged = {}

    def flag(pixel, times=1):
        flagged[pixel] = flagged.get(pixel, 0) + times

    bits = column_bits(max_width)
    column_mask = (1 << bits) - 1

    # ROW LINES
    dead = np.zeros((h, w), bool)
    for flip in of(LINES):
        line, x = int(flip.address) >> bits, int(flip.address) & column_mask
        y = line + LINE_ROWS * (flip.writes - 1)
        if line >= LINE_ROWS or x >= w or y >= h:
            continue
        if _bits(flip) == 'corr':
            corr += 1
        else:
            uncorr += 1
            dead[y, x] = True

    # ROW-ABOVE LINE
    cut = np.zeros((h, w), bool)
    for flip in of(UP):
        x, y = int(flip.address), flip.writes
        if x >= w or y >= h:
            continue
        if _bits(flip) == 'corr':
            corr += 1
        else:
            uncorr += 1
            cut[y, x] = True

    valid = (disp != INVALID) & ~dead
    right, down = joins(disp, diff)
    right = right & valid[:, :-1] & valid[:, 1:]
    down = down & valid[:-1] & valid[1:] & ~cut[1:]
    lab = Labelling(valid, right, down, size, rows)
    labels = lab.labels

    # ROOT LISTS
    dropped = set()
    for flip in of(LIST):
        line, x = int(flip.address) >> bits, int(flip.address) & column_mask
        y = line + LINE_ROWS * (flip.writes - 1)
        if line >= LINE_ROWS or x >= w or y >= h:
            continue
        if _bits(flip) == 'corr':
            corr += 1
        else:
            uncorr += 1
            dropped.add((y, x))

    # POOL AND LABELLER FLAGS
    walked = np.array(sorted(lab.removable), np.int64)
    listed = np.isin(labels, walked)
    if log or any(f.instance[0] in LABELLER_RAMS for f in flips):
        schedule = record_schedule(
            valid, right, down, size, rows, max_width,
            [(f.instance[0], int(f.address), f.writes, _bits(f)) for f in flips
             if f.instance[0] in POOL_RAMS],
            set(zip(*np.nonzero(dead))), set(zip(*np.nonzero(cut))), dropped, log)
        if schedule.stale:
            y, x, entry = schedule.stale[0]
            raise Undecided('pixel (%d, %d) reaches entry %d, which is not live' % (x, y, entry))
        corr += schedule.corr
        uncorr += schedule.uncorr
        for pixel, times in schedule.flags.items():
            flag(pixel, times)
        handed = {int(labels[root]) for _, root in schedule.handed}
        walked = np.array(sorted(handed), np.int64)
        listed = np.zeros((h, w), bool)
        for pixel in schedule.listed:
            listed[pixel] = True
        whole = {name for name in handed
                 if np.array_equal(labels == name, listed & (labels == name))}
        if not whole <= lab.removable:
            raise RuntimeError('the pool schedule hands over a region that the rule keeps')
        if of(LINK) and not np.array_equal(listed, np.isin(labels, walked)):
            raise Undecided('a region is handed over without the pixels of a run that a '
                            'damaged lookup kept, and link_writes takes whole regions')
        result['schedule'] = schedule

    # LINKS
    writes = link_writes(disp, diff, labels, walked, (right, down))
    met = {}
    for flip in of(LINK):
        done = 0
        for y, x in uses(flip):
            if writes[y, x] < 0:
                raise Undecided('the link writes of pixel (%d, %d) are left to the labeller'
                                % (x, y))
            done += int(writes[y, x])
            if writes[y, x] and done == flip.writes:
                met.setdefault(int(labels[y, x]), []).append(((y, x), _bits(flip)))
                break
    walk_damaged = []
    for region, reads in met.items():
        damaged = [pixel for pixel, kind in reads if kind == 'uncorr']
        if damaged and len(reads) > 1:
            raise Undecided('the region of pixel index %d holds a damaged link and another '
                            'link flip' % region)
        corr += len(reads) - len(damaged)
        uncorr += len(damaged)
        if damaged:
            walk_damaged.append(region)
            flag(damaged[0])
    marked = listed & ~np.isin(labels, walk_damaged)

    # DELAY STORE
    store_lost = np.zeros((h, w), bool)
    for flip in of(STORE):
        slots = uses(flip)
        landing = _landing([1 + flagged.get(slot, 0) for slot in slots], flip.writes)
        if landing is None:
            continue
        slot = slots[landing[0]]
        if _bits(flip) == 'corr':
            corr += 1
        else:
            uncorr += 1
            store_lost[slot] = True

    # MARKS
    mark_lost = np.zeros((h, w), bool)
    for flip in of(MARK):
        slots = uses(flip)
        counts = [1 + int(marked[slot]) for slot in slots]
        landing = _landing(counts, flip.writes)
        if landing is None or landing[1] < counts[landing[0]]:
            continue
        slot = slots[landing[0]]
        if _bits(flip) == 'corr':
            corr += 1
        else:
            uncorr += 1
            mark_lost[slot] = True

    # OUTPUT
    written = marked & ~mark_lost & ~store_lost
    out = np.where(written, np.uint16(INVALID), disp).astype(np.uint16)
    conf_out = conf.copy()
    for slot in flagged:
        conf_out[slot] |= MEMERR
    conf_out[mark_lost] |= MEMERR
    out[store_lost] = INVALID
    conf_out[store_lost] = MEMERR
    result.update(disp=out, conf=conf_out, removed=int(written.sum()), removed_mask=written,
                  corr=corr, uncorr=uncorr, flags=flagged)
    return result
