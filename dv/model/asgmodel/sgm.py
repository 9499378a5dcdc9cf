import numpy as np

PATH_LEFT = 0       # previous pixel (x - 1, y), g_left
PATH_UPLEFT = 1     # (x - 1, y - 1), g_upleft
PATH_UP = 2         # (x, y - 1), g_up
PATH_UPRIGHT = 3    # (x + 1, y - 1), g_upright
PATHS = 4
LR_MAX = 254
SUM_MAX = 1016


def adaptive_p2(g, p1, p2, shift):
    """P2' = max(P1, P2 / (1 + (g >> shift))), integer quotient."""
    g = np.asarray(g, np.int32)
    return np.maximum(p1, p2 // (1 + (g >> shift)))


def step(c, prev, p2p, p1):
    """Lr of a batch of pixels from C (n, D), previous Lr (n, D) and P2' (n,)."""
    m = prev.min(axis=1)
    t = prev.copy()
    np.minimum(t[:, 1:], prev[:, :-1] + p1, out=t[:, 1:])
    np.minimum(t[:, :-1], prev[:, 1:] + p1, out=t[:, :-1])
    np.minimum(t, (m + p2p)[:, None], out=t)
    return c + t - m[:, None]


def restart_masks(restarts, w, h):
    """(4, H, W) bool of path restarts from an iterable of (path, x, y)."""
    mask = np.zeros((PATHS, h, w), bool)
    for path, x, y in restarts or ():
        if 0 <= path < PATHS and 0 <= x < w and 0 <= y < h:
            mask[path, y, x] = True
    return mask


def sgm(cost, grads, p1, p2, shift, restarts=None, keep_paths=False):
    """Path sums S (H, W, D) uint16, and Lr (4, H, W, D) uint8 if asked.

    cost: (H, W, D) C values. grads: (H, W, 4) gradients in path order.
    restarts: iterable of (path, x, y) at which the path takes the first
    branch (Lr = C) after an uncorrectable path-row read.
    """
    h, w, nd = cost.shape
    c_all = cost.astype(np.int32)
    mask = restart_masks(restarts, w, h)
    p2p = adaptive_p2(grads, p1, p2, shift)
    total = np.zeros((h, w, nd), np.int32)
    paths = np.zeros((PATHS, h, w, nd), np.uint8) if keep_paths else None

    # HORIZONTAL, vectors over (y, d)
    prev = None
    for x in range(w):
        c = c_all[:, x, :]
        if x == 0:
            lr = c.copy()
        else:
            lr = step(c, prev, p2p[:, x, PATH_LEFT], p1)
            lr = np.where(mask[PATH_LEFT, :, x][:, None], c, lr)
        total[:, x, :] += lr
        if keep_paths:
            paths[PATH_LEFT, :, x, :] = lr
        prev = lr

    # VERTICAL AND DIAGONALS, vectors over (x, d)
    for path, dx in ((PATH_UPLEFT, -1), (PATH_UP, 0), (PATH_UPRIGHT, 1)):
        prev = None
        for y in range(h):
            c = c_all[y]
            if y == 0:
                lr = c.copy()
            else:
                src = np.clip(np.arange(w) + dx, 0, w - 1)
                lr = step(c, prev[src], p2p[y, :, path], p1)
                outside = (np.arange(w) + dx < 0) | (np.arange(w) + dx > w - 1)
                lr = np.where((outside | mask[path, y])[:, None], c, lr)
            total[y] += lr
            if keep_paths:
                paths[path, y] = lr
            prev = lr

    return total.astype(np.uint16), paths
