import numpy as np

OFFSETS = [(dy, dx) for dy in range(-3, 4) for dx in range(-4, 5) if (dy, dx) != (0, 0)]
"""(dy, dx) of descriptor bit k, k counting from 0."""

CENSUS_BITS = 62


def shifted(img, dy, dx):
    """img(clamp(x + dx), clamp(y + dy)) for every (x, y)."""
    h, w = img.shape
    ys = np.clip(np.arange(h) + dy, 0, h - 1)
    xs = np.clip(np.arange(w) + dx, 0, w - 1)
    return img[ys][:, xs]


def census(img, thresh):
    """H x W uint64 descriptors, bit k set when neighbour k > centre + T."""
    img = np.asarray(img, np.int64)
    centre = img + int(thresh)
    desc = np.zeros(img.shape, np.uint64)
    for k, (dy, dx) in enumerate(OFFSETS):
        bit = shifted(img, dy, dx) > centre
        desc |= bit.astype(np.uint64) << np.uint64(k)
    return desc


def window_poison(poison):
    """Descriptors whose clamped 9x7 window holds a poisoned pixel."""
    out = poison.copy()
    for dy, dx in OFFSETS:
        out |= shifted(poison, dy, dx)
    return out


def descriptor_poison(poison, uses, w, h):
    """Descriptor poison from pixel poison and per-row pixel uses.

    poison: H x W bool of rectified pixels poisoned in every window.
    uses: iterable of (x, y, yd), pixel (x, y) poisoned only in the
    descriptors of row yd whose window holds it.
    """
    out = window_poison(poison)
    for x, y, yd in uses:
        if not 0 <= yd < h:
            continue
        ys = np.clip(np.arange(yd - 3, yd + 4), 0, h - 1)
        if y not in ys:
            continue
        xs = np.arange(w)
        hit = np.zeros(w, bool)
        for dx in range(-4, 5):
            hit |= np.clip(xs + dx, 0, w - 1) == x
        out[yd] |= hit
    return out


def gradients(img):
    """H x W x 4 int32 gradients g_left, g_upleft, g_up, g_upright."""
    img = np.asarray(img, np.int32)
    out = np.zeros(img.shape + (4,), np.int32)
    out[..., 0] = np.abs(img - shifted(img, 0, -1))
    out[..., 1] = np.abs(img - shifted(img, -1, -1))
    out[..., 2] = np.abs(img - shifted(img, -1, 0))
    out[..., 3] = np.abs(img - shifted(img, -1, 1))
    return out
