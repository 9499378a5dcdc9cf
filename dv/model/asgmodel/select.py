import numpy as np

DISP_INVALID = 0xFFFF
MARGIN_MAX = 63


def winner(sums):
    """d* (lowest d of the minimum), best and second (outside d* +- 1)."""
    s = sums.astype(np.int32)
    nd = s.shape[2]
    dstar = np.argmin(s, axis=2)
    best = np.take_along_axis(s, dstar[..., None], axis=2)[..., 0]
    d = np.arange(nd)
    near = np.abs(d[None, None, :] - dstar[..., None]) <= 1
    second = np.where(near, np.iinfo(np.int32).max, s).min(axis=2)
    return dstar, best, second


def uniqueness(best, second, ratio):
    """not (100 second < (100 + ratio) best)."""
    return ~(100 * second.astype(np.int64) < (100 + int(ratio)) * best.astype(np.int64))


def subpixel(sums, dstar):
    """Offset in 1/16: sign(num) (32 |num| + den) / (2 den), 0 at the ends and den = 0."""
    s = sums.astype(np.int64)
    nd = s.shape[2]
    inner = (dstar > 0) & (dstar < nd - 1)
    lo = np.clip(dstar - 1, 0, nd - 1)
    hi = np.clip(dstar + 1, 0, nd - 1)
    sm = np.take_along_axis(s, lo[..., None], axis=2)[..., 0]
    sp = np.take_along_axis(s, hi[..., None], axis=2)[..., 0]
    s0 = np.take_along_axis(s, dstar[..., None], axis=2)[..., 0]
    num = sm - sp
    den = 2 * (sm + sp - 2 * s0)
    ok = inner & (den != 0)
    safe = np.where(ok, den, 1)
    q = (32 * np.abs(num) + safe) // (2 * safe)
    return np.where(ok, np.sign(num) * q, 0).astype(np.int32)


def right_disparity(sums):
    """dR (H, W): lowest d in 0 .. min(D - 1, W - 1 - xr) minimizing S(xr + d, d)."""
    h, w, nd = sums.shape
    big = np.iinfo(np.int32).max
    diag = np.full((h, w, nd), big, np.int32)
    for d in range(min(nd, w)):
        diag[:, :w - d, d] = sums[:, d:, d]
    return np.argmin(diag, axis=2)


def left_right(dstar, dright, unique):
    """Valid mask: x - d* >= 0, |d* - dR(x - d*)| <= 1 and unique."""
    h, w = dstar.shape
    xr = np.arange(w)[None, :] - dstar
    inside = xr >= 0
    partner = np.take_along_axis(dright, np.clip(xr, 0, w - 1), axis=1)
    return inside & (np.abs(dstar - partner) <= 1) & unique


def select(sums, ratio):
    """Every selection result as a dict of (H, W) arrays, E included."""
    dstar, best, second = winner(sums)
    unique = uniqueness(best, second, ratio)
    offset = subpixel(sums, dstar)
    dright = right_disparity(sums)
    valid = left_right(dstar, dright, unique)
    left = 16 * dstar + offset
    epl = np.where(valid, left, DISP_INVALID).astype(np.uint16)
    margin = np.minimum(MARGIN_MAX, (second - best) >> 2).astype(np.uint8)
    return dict(dstar=dstar, best=best, second=second, unique=unique,
                offset=offset, dleft=left, dright=dright, valid=valid,
                E=epl, margin=margin)
