import numpy as np

COST_MAX = 127
H_OUTSIDE = 62
SHIFTS = {1: 0, 3: 2, 5: 3}


def row_stacks(desc, window):
    """Descriptor rows used by each output row: (2r + 1, H, W), v = -r..r."""
    h = desc.shape[0]
    r = (window - 1) // 2
    ys = np.arange(h)
    return np.stack([desc[np.clip(ys + v, 0, h - 1)] for v in range(-r, r + 1)])


def costs_from_stacks(left, right, ndisp, window):
    """C (H, W, D) uint8 from stacked left and right descriptor rows.

    left, right: (2r + 1, H, W) uint64 as given by ``row_stacks``; entry
    [v, y, x] is the descriptor that the vertical sum of output row y reads
    at row offset v and column x.
    """
    _, h, w = left.shape
    r = (window - 1) // 2
    shift = SHIFTS[window]
    cols = np.clip(np.arange(w)[:, None] + np.arange(-r, r + 1)[None, :], 0, w - 1)
    out = np.empty((h, w, ndisp), np.uint8)
    xs = np.arange(w)
    for d in range(ndisp):
        vsum = np.full((h, w), H_OUTSIDE * left.shape[0], np.int32)
        if d < w:
            hd = np.bitwise_count(left[:, :, d:] ^ right[:, :, :w - d]).astype(np.int32)
            vsum[:, d:] = hd.sum(axis=0)
        box = vsum[:, cols].sum(axis=2)
        c = np.minimum(COST_MAX, box >> shift)
        c[:, xs < d] = COST_MAX
        out[:, :, d] = c
    return out


def costs(desc_left, desc_right, ndisp, window):
    """C (H, W, D) uint8 of the matching-cost section."""
    return costs_from_stacks(row_stacks(desc_left, window),
                             row_stacks(desc_right, window), ndisp, window)


def left_use_flags(zero_stack, window):
    """Left pixels whose costs read a zeroed left descriptor.

    zero_stack: (2r + 1, H, W) bool, True where the stacked left descriptor
    was zeroed. The box of pixel x reads columns clamp(x + u).
    """
    _, h, w = zero_stack.shape
    r = (window - 1) // 2
    col = zero_stack.any(axis=0)
    out = np.zeros((h, w), bool)
    for u in range(-r, r + 1):
        out |= col[:, np.clip(np.arange(w) + u, 0, w - 1)]
    return out


def right_use_flags(zero_stack, ndisp, window):
    """Left pixels whose costs read a zeroed right descriptor.

    Left pixel x reads right column c - d for every box column
    c = clamp(x + u) and candidate d <= min(x, D - 1) with c >= d, which is
    the range max(0, clamp(x - r) - min(x, D - 1)) .. clamp(x + r).
    """
    _, h, w = zero_stack.shape
    r = (window - 1) // 2
    col = zero_stack.any(axis=0).astype(np.int32)
    prefix = np.concatenate([np.zeros((h, 1), np.int32), np.cumsum(col, axis=1)], axis=1)
    x = np.arange(w)
    hi = np.clip(x + r, 0, w - 1)
    lo = np.maximum(0, np.clip(x - r, 0, w - 1) - np.minimum(x, ndisp - 1))
    return (prefix[:, hi + 1] - prefix[:, lo]) > 0
