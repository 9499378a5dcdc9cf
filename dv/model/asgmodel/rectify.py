import numpy as np


def taps(sx, sy, w, h):
    """Tap coordinates and weights of 12.4 source coordinates.

    Returns a list of four (tx, ty, weight) arrays in the order P00, P10,
    P01, P11 (u then v).
    """
    sx = np.asarray(sx, np.int64)
    sy = np.asarray(sy, np.int64)
    ix, fx = sx >> 4, sx & 15
    iy, fy = sy >> 4, sy & 15
    out = []
    for v in (0, 1):
        for u in (0, 1):
            tx = np.clip(ix + u, 0, w - 1)
            ty = np.clip(iy + v, 0, h - 1)
            wx = fx if u else 16 - fx
            wy = fy if v else 16 - fy
            out.append((tx, ty, wx * wy))
    return out


def rectify(src, sx, sy, poison_src=None, poison_uses=None):
    """Rectified image I and its poison mask.

    src: H x W source pixels. sx, sy: output-sized 12.4 source coordinates.
    poison_src: optional H x W bool of source pixels poisoned for every
    lookup. poison_uses: optional iterable of (x, y, xo, yo), source pixel
    (x, y) poisoned only in the lookup of output pixel (xo, yo). A tap of
    zero weight is not looked up, so it never passes poison on. A poisoned
    tap reads as 0 in the sum.
    """
    src = np.asarray(src, np.int64)
    h, w = src.shape
    acc = np.zeros(np.shape(sx), np.int64)
    poison = np.zeros(np.shape(sx), bool)
    for tx, ty, weight in taps(sx, sy, w, h):
        bad = np.zeros(np.shape(sx), bool)
        if poison_src is not None:
            bad |= (weight != 0) & poison_src[ty, tx]
        for x, y, xo, yo in poison_uses or ():
            if weight[yo, xo] and tx[yo, xo] == x and ty[yo, xo] == y:
                bad[yo, xo] = True
        acc += weight * np.where(bad, 0, src[ty, tx])
        poison |= bad
    return ((acc + 128) >> 8).astype(np.int32), poison


def bypass(src, poison_src=None, poison_uses=None):
    """Rectified image without rectify: the source pixel, or 0 where poisoned."""
    src = np.asarray(src, np.int32)
    poison = np.zeros(src.shape, bool) if poison_src is None else poison_src.copy()
    if poison_uses:
        for x, y, xo, yo in poison_uses:
            if (x, y) == (xo, yo):
                poison[yo, xo] = True
    return np.where(poison, 0, src).astype(np.int32), poison
