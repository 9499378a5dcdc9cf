import numpy as np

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
