import numpy as np

from .secded import outcome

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
    h, w = disp.shape
    index = np.arange(h * w, dtype=np.int64).reshape(h, w)
    right, down = joins(disp, diff)
    first = np.concatenate([index[:, :-1][right], index[:-1, :][down]])
    second = np.concatenate([index[:, 1:][right], index[1:, :][down]])
    labels = _roots(h * w, first, second).reshape(h, w)
    return np.where(disp != INVALID, labels, -1)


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


class Undecided(ValueError):
    """A flip whose reads depend on an order that the specification leaves to the labeller."""


def held_rows(rows):
    """SPK_HELD, the rows held and the banks of each RAM of the filter."""
    return int(rows) + HELD_EXTRA


def labelling_order(h, w):
    """Rank of every pixel in the labeller's order: even rows left to right, odd rows right
    to left."""
    column = np.tile(np.arange(w), (h, 1))
    odd = (np.arange(h) % 2 == 1)[:, None]
    return np.arange(h)[:, None] * w + np.where(odd, w - 1 - column, column)


def joined_earlier(disp, diff):
    """Pixels joined to the pixel labelled just before them in their row or to the one above."""
    right, down = joins(disp, diff)
    h, w = right.shape[0], right.shape[1] + 1
    earlier = np.zeros((h, w), bool)
    earlier[0::2, 1:] |= right[0::2]
    earlier[1::2, :-1] |= right[1::2]
    earlier[1:] |= down
    return earlier


def link_writes(disp, diff, labels, walked):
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
    nor read. A slot of an invalid pixel has no link write.
    """
    h, w = labels.shape
    out = np.where(labels < 0, 0, -1).astype(np.int64)
    earlier = joined_earlier(disp, diff).ravel()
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


def speckle_errors(disp, conf, size, diff, rows, flips):
    """Speckle filter of a post-median plane with flips armed in its RAMs.

    flips are ram_map.Flip entries of class 6 with instance (RAM, bank), RAM
    one of 'store', 'mark' and 'link', address the column, and writes counted
    from the start of the job. A RAM holds one armed flip per bank. Returns a
    dict with disp, conf, removed (the CNT_SPECKLE value), removed_mask (the
    pixels written as removed), corr and uncorr (class 6 reads).

    Each slot use is the pixel of a row in that bank, and its accesses run
    in this order:

    - delay store: write at input, then one read and one write-back for each
      flag on the pixel, then the read at emission;
    - marks: write at input, a second write if the walker marks the pixel,
      then the read at emission;
    - links: the labeller's writes (see link_writes), then the walker's read
      of every slot of a removed region except the two list tails, until it
      meets an uncorrectable word.

    A flip lands on the given write and is met by the next read before the
    next write, if any. An uncorrectable read has these outcomes:

    - delay store: the pixel is written as 0xFFFF with confidence 0x40 and
      is not counted as removed; at a flag read the word is written back that
      way;
    - mark: the pixel is written as it came with MEMERR set;
    - link: the walk stops, the whole region is kept and the pixel that owns
      the word is flagged (a read and a write-back of its store word that set
      MEMERR).

    Restrictions, where the labeller's order decides rather than the
    specification: a link flip must land in a use whose link writes
    link_writes decides, after uses that it decides, and a region whose links
    take an uncorrectable flip holds no other link flip, because the walker's
    order between its two lists decides which damaged word it meets first.
    Such a flip raises Undecided. The labeller's own RAMs are not modelled.
    """
    disp = np.asarray(disp, np.uint16)
    conf = np.asarray(conf, np.uint8)
    h, w = disp.shape
    held = held_rows(rows)
    armed = set()
    for flip in flips:
        ram, bank = flip.instance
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
                  uncorr=0)
    if int(size) == 0 or not flips:
        return result

    labels = regions(disp, diff)
    names, area, top, bottom = region_table(labels)
    walked = names[(area <= int(size)) & (bottom - top + 1 <= int(rows))]

    def uses(flip):
        bank, column = flip.instance[1], int(flip.address)
        return [(y, column) for y in range(bank, h, held)] if column < w else []

    # LINKS
    corr = uncorr = 0
    writes = link_writes(disp, diff, labels, walked)
    met = {}
    for flip in [f for f in flips if f.instance[0] == LINK]:
        done = 0
        for y, x in uses(flip):
            if writes[y, x] < 0:
                raise Undecided('the link writes of pixel (%d, %d) are left to the labeller'
                                % (x, y))
            done += int(writes[y, x])
            if writes[y, x] and done == flip.writes:
                met.setdefault(int(labels[y, x]), []).append(((y, x), _bits(flip)))
                break
    kept = []
    flagged = {}
    for region, reads in met.items():
        damaged = [pixel for pixel, kind in reads if kind == 'uncorr']
        if damaged and len(reads) > 1:
            raise Undecided('the region of pixel index %d holds a damaged link and another '
                            'link flip' % region)
        corr += len(reads) - len(damaged)
        uncorr += len(damaged)
        if damaged:
            kept.append(region)
            flagged[damaged[0]] = flagged.get(damaged[0], 0) + 1
    marked = np.isin(labels, walked) & ~np.isin(labels, kept)

    # DELAY STORE
    store_lost = np.zeros((h, w), bool)
    for flip in [f for f in flips if f.instance[0] == STORE]:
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
    for flip in [f for f in flips if f.instance[0] == MARK]:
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
                  corr=corr, uncorr=uncorr)
    return result
