import numpy as np

from .census import shifted

CONF_VALID = 7
CONF_MEMERR = 6


def median3(plane, forced=None):
    """Fifth smallest of the nine clamped neighbours, unsigned 16-bit.

    forced: optional iterable of (x, y) or (x, y, yo); E(x, y) is read as
    0xFFFF in every window, or only in the windows of output row yo.
    Returns (median, hit) where hit marks the outputs whose window held a
    forced value.
    """
    plane = np.asarray(plane, np.uint16)
    h, w = plane.shape
    everywhere = np.zeros((h, w), bool)
    per_row = {}
    for item in forced or ():
        if len(item) == 2:
            x, y = item
            if 0 <= x < w and 0 <= y < h:
                everywhere[y, x] = True
        else:
            x, y, yo = item
            if 0 <= x < w and 0 <= y < h:
                per_row.setdefault(yo, set()).add((x, y))
    stack = []
    hits = []
    for dy in (-1, 0, 1):
        for dx in (-1, 0, 1):
            value = shifted(plane, dy, dx)
            hit = shifted(everywhere, dy, dx)
            for yo, items in per_row.items():
                if not 0 <= yo < h:
                    continue
                ys = min(max(yo + dy, 0), h - 1)
                xs = np.clip(np.arange(w) + dx, 0, w - 1)
                for x, y in items:
                    if y == ys:
                        hit[yo] |= xs == x
            stack.append(np.where(hit, np.uint16(0xFFFF), value))
            hits.append(hit)
    median = np.sort(np.stack(stack), axis=0)[4]
    return median, np.any(np.stack(hits), axis=0)


def window_or(flag):
    """OR of a bool plane over the clamped 3x3 window."""
    out = np.zeros(flag.shape, bool)
    for dy in (-1, 0, 1):
        for dx in (-1, 0, 1):
            out |= shifted(flag, dy, dx)
    return out


def confidence(disp, flag, margin, median_hit=None):
    """Confidence byte: VALID, MEMERR (flag over the window) and MARGIN."""
    memerr = window_or(flag)
    if median_hit is not None:
        memerr |= median_hit
    conf = (margin.astype(np.uint8) & 0x3F)
    conf = conf | (memerr.astype(np.uint8) << CONF_MEMERR)
    conf = conf | ((disp != 0xFFFF).astype(np.uint8) << CONF_VALID)
    return conf.astype(np.uint8), memerr
