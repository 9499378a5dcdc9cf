import numpy as np


def interpolate(nodes, w, h, rows=None):
    """Source coordinates of every output pixel.

    nodes: NY x NX x 4 signed 12.4 fields. Returns H x W x 4 int64 signed
    12.4 (left x, left y, right x, right y). ``rows`` limits the work to the
    listed output rows (the others are left 0).
    """
    nodes = np.asarray(nodes, np.int64)
    ny, nx = nodes.shape[:2]
    pad = np.zeros((ny + 1, nx + 1, 4), np.int64)
    pad[:ny, :nx] = nodes
    x = np.arange(w)
    i, fx = x >> 4, (x & 15)[:, None]
    out = np.zeros((h, w, 4), np.int64)
    for y in (range(h) if rows is None else rows):
        j, fy = y >> 4, y & 15
        # a node of zero weight is never read, so the padding never matters
        row0 = pad[j]
        row1 = pad[j + 1] if fy else np.zeros_like(pad[j])
        col = row0 * (16 - fy) + row1 * fy
        a = col[i]
        b = col[i + 1] * (fx != 0)
        out[y] = (a * (16 - fx) + b * fx + 128) >> 8
    return out


def node_users(i, j, w, h):
    """Boolean H x W mask of the output pixels that give node (i, j) a nonzero weight."""
    x = np.arange(w)
    y = np.arange(h)
    ux = ((x >> 4) == i) | (((x >> 4) == i - 1) & ((x & 15) != 0))
    uy = ((y >> 4) == j) | (((y >> 4) == j - 1) & ((y & 15) != 0))
    return uy[:, None] & ux[None, :]


def interpolate_with_faults(nodes, w, h, zero_nodes):
    """Coordinates and poison with grid nodes taken as zero.

    zero_nodes: iterable of (i, j), zero for every output pixel, or
    (i, j, y), zero only while output row y is interpolated. Returns
    (coords H x W x 4, poison H x W bool). A pixel is poisoned when a
    zeroed node carries a nonzero weight for it. Both cameras share the
    node word, so the poison applies to both.
    """
    nodes = np.array(nodes, np.int64)
    ny, nx = nodes.shape[:2]
    poison = np.zeros((h, w), bool)
    per_row = {}
    for item in zero_nodes:
        if len(item) == 2:
            i, j = item
            if 0 <= i < nx and 0 <= j < ny:
                nodes[j, i] = 0
            poison |= node_users(i, j, w, h)
        else:
            i, j, y = item
            per_row.setdefault(y, set()).add((i, j))
    coords = interpolate(nodes, w, h)
    for y, items in per_row.items():
        if not 0 <= y < h:
            continue
        local = nodes.copy()
        for i, j in items:
            if 0 <= i < nx and 0 <= j < ny:
                local[j, i] = 0
            poison[y] |= node_users(i, j, w, h)[y]
        coords[y] = interpolate(local, w, h, rows=[y])[y]
    return coords, poison
