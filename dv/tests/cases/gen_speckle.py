#!/usr/bin/env python3

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from asgmodel import speckle as speckle_mod  # noqa: E402

INVALID = 0xFFFF
HOLE = -1
BACKGROUND = 0
BASE = 0x100            # background disparity of the planes, 16.0 pixels
FIXED_COLOUR = 8        # level of the objects whose values a layout fixes


# LAYOUTS
# A layout is a map of cells: HOLE (no valid disparity), BACKGROUND or an
# object number. Touching objects are given levels far enough apart that
# they never join, so every 4-connected object is one region.

class Layout:
    """Cell map under construction, with shelf packing of shapes."""

    def __init__(self, h, w):
        self.cells = np.zeros((h, w), np.int32)
        self.fixed = {}         # object -> None for the fixed level, k for diff + k above it
        self.next = 1
        self.shelf_y = 0
        self.shelf_x = 0
        self.shelf_h = 0

    def put(self, shape, y, x):
        """Object of a bool shape at (y, x); None where it does not fit or overlaps."""
        shape = np.asarray(shape, bool)
        sh, sw = shape.shape
        h, w = self.cells.shape
        if y < 0 or x < 0 or y + sh > h or x + sw > w:
            return None
        window = self.cells[y:y + sh, x:x + sw]
        if (window[shape] != BACKGROUND).any():
            return None
        number = self.next
        self.next += 1
        window[shape] = number
        return number

    def pack(self, shape, gap=1):
        """Next free place in reading order, shelves of the tallest shape; None when full."""
        shape = np.asarray(shape, bool)
        sh, sw = shape.shape
        h, w = self.cells.shape
        if self.shelf_x + sw > w:
            self.shelf_y += self.shelf_h + gap
            self.shelf_x = 0
            self.shelf_h = 0
        if sw > w or self.shelf_y + sh > h:
            return None
        number = self.put(shape, self.shelf_y, self.shelf_x)
        self.shelf_x += sw + gap
        self.shelf_h = max(self.shelf_h, sh)
        return number

    def pack_all(self, shapes, gap=1):
        """Pack shapes in turn, skipping the ones that do not fit; the number packed."""
        packed = 0
        for shape in shapes:
            saved = (self.shelf_y, self.shelf_x, self.shelf_h)
            if self.pack(shape, gap) is None:
                self.shelf_y, self.shelf_x, self.shelf_h = saved
            else:
                packed += 1
        return packed


def blob(rng, area, max_h, max_w=64):
    """4-connected random blob of exactly area cells, at most max_h x max_w."""
    area = max(1, int(area))
    max_h = max(1, int(max_h))
    max_w = max(1, int(max_w))
    area = min(area, max_h * max_w)
    grid = np.zeros((max_h, max_w), bool)
    y, x = int(rng.integers(0, max_h)), int(rng.integers(0, max_w))
    grid[y, x] = True
    border = {(y, x)}
    count = 1
    while count < area:
        cy, cx = list(border)[int(rng.integers(0, len(border)))]
        free = [(cy + dy, cx + dx) for dy, dx in ((0, 1), (1, 0), (0, -1), (-1, 0))
                if 0 <= cy + dy < max_h and 0 <= cx + dx < max_w and not grid[cy + dy, cx + dx]]
        if not free:
            border.discard((cy, cx))
            continue
        ny, nx = free[int(rng.integers(0, len(free)))]
        grid[ny, nx] = True
        border.add((ny, nx))
        count += 1
    rows = np.nonzero(grid.any(axis=1))[0]
    cols = np.nonzero(grid.any(axis=0))[0]
    return grid[rows[0]:rows[-1] + 1, cols[0]:cols[-1] + 1]


def rectangle(area, height):
    """Full columns of height rows but the last, area cells in all."""
    height = max(1, min(int(height), int(area)))
    width = -(-int(area) // height)
    shape = np.zeros((width, height), bool)
    shape.ravel()[:area] = True
    return shape.T


def comb(prongs, length, stagger=1, bar_below=True, rising=True):
    """Prongs one cell wide on every second column, joined by a bar.

    Prong i is length - stagger * i cells long (never below 1), counted from
    the left when rising, else from the right. With bar_below the prongs
    meet only at the bar, in its row.
    """
    width = 2 * prongs - 1
    height = length + 1
    shape = np.zeros((height, width), bool)
    for i in range(prongs):
        column = 2 * i if rising else width - 1 - 2 * i
        size = max(1, length - stagger * i)
        if bar_below:
            shape[length - size:length, column] = True
        else:
            shape[1:1 + size, column] = True
    shape[length if bar_below else 0, :] = True
    return shape


def u_shape(height, width, thickness=1, upright=True, arms=2):
    """U with arms of the given height, or an inverted U; arms 3 makes a W."""
    shape = np.zeros((height, width), bool)
    for k in range(arms):
        column = round(k * (width - thickness) / (arms - 1))
        shape[:, column:column + thickness] = True
    if upright:
        shape[height - thickness:, :] = True
    else:
        shape[:thickness, :] = True
    return shape


def spiral(size):
    """Square spiral path one cell wide with one-cell gaps, size x size cells.

    It starts at the top left corner and turns inward clockwise, so its
    inner arms first appear in reading order as pieces of their own that
    meet the rest only through the left arm, near the bottom.
    """
    shape = np.zeros((size, size), bool)
    y, x = 0, 0
    shape[0, 0] = True
    lengths = [size - 1] * 3
    length = size - 3
    while length > 0:
        lengths += [length, length]
        length -= 2
    moves = ((0, 1), (1, 0), (0, -1), (-1, 0))
    for turn, steps in enumerate(lengths):
        dy, dx = moves[turn % 4]
        for _ in range(steps):
            y, x = y + dy, x + dx
            shape[y, x] = True
    return shape


def staircase(height, step=1):
    """4-connected diagonal sliver: one cell a row with the corner cells between."""
    width = (height - 1) * step + 1
    shape = np.zeros((height, width), bool)
    for row in range(height):
        shape[row, row * step:row * step + step + (1 if row < height - 1 else 0)] = True
    return shape[:, :width]


def by_area(rng, shapes):
    """Shapes in random order, then smallest first, so small frames get the small ones."""
    shapes = [shapes[i] for i in rng.permutation(len(shapes))]
    return sorted(shapes, key=lambda shape: int(shape.sum()))


def layout_blobs(rng, h, w, size, rows):
    """Random blobs around the area limit, and a few large ones."""
    lay = Layout(h, w)
    misses = 0
    while misses < 4:
        if rng.random() < 0.1:
            area = int(rng.integers(size + 1, 3 * size + 3))
        else:
            area = int(rng.integers(1, size + 3))
        shape = blob(rng, area, int(rng.integers(1, rows + 3)), min(w, 24))
        misses = 0 if lay.pack_all([shape]) else misses + 1
    return lay


def layout_comb(rng, h, w, size, rows):
    """Combs of 2 to 64 prongs, merging at the bar below or splitting from one above."""
    lay = Layout(h, w)
    shapes = []
    for prongs in (2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64):
        if 2 * prongs - 1 > w:
            break
        fit = max(1, (size - (2 * prongs - 1)) // prongs)
        for length in sorted({min(fit, rows - 1), min(h - 1, rows - 1), 2, fit + 1}):
            if length < 1 or length + 1 > h:
                continue
            stagger = int(rng.integers(0, 2))
            shapes.append(comb(prongs, length, stagger, True, bool(rng.integers(0, 2))))
        shapes.append(comb(prongs, max(1, min(rows - 1, h - 1)), 1, False, True))
    lay.pack_all(by_area(rng, shapes))
    return lay


def layout_u(rng, h, w, size, rows):
    """U and W shapes, upright and inverted, some inside others."""
    lay = Layout(h, w)
    shapes = []
    for height in (2, 3, rows - 1, rows, rows + 1):
        if not 2 <= height <= h:
            continue
        for width in (3, 5, 9, 17):
            if width > w:
                continue
            shapes.append(u_shape(height, width, 1, True))
            shapes.append(u_shape(height, width, 1, False))
            if width >= 5:
                shapes.append(u_shape(height, width, 1, True, arms=3))
    # nested U shapes with one cell between them
    for outer in (7, 11):
        if outer <= min(h, w):
            nest = np.zeros((outer, outer), bool)
            for k in range(0, outer // 2, 2):
                nest[k:outer - k, k:outer - k] |= u_shape(outer - 2 * k, outer - 2 * k)
            shapes.append(nest)
    lay.pack_all(by_area(rng, shapes))
    return lay


def layout_spiral(rng, h, w, size, rows):
    """Square spirals of many sizes, both ways up."""
    lay = Layout(h, w)
    shapes = []
    for side in range(3, min(h, w, max(rows + 3, 8)) + 1):
        shape = spiral(side)
        shapes += [shape, shape[::-1], shape[:, ::-1], shape[::-1, ::-1]]
    lay.pack_all(by_area(rng, shapes))
    return lay


def layout_sliver(rng, h, w, size, rows):
    """Thin columns and staircases about SPK_ROWS tall, one and two cells wide."""
    lay = Layout(h, w)
    shapes = []
    for height in (rows - 1, rows, rows + 1, rows + 2, 2 * rows):
        if not 1 <= height <= h:
            continue
        shapes.append(np.ones((height, 1), bool))
        shapes.append(np.ones((height, 2), bool))
        shapes.append(staircase(height))
    lay.pack_all(shapes)
    return lay


def layout_border(rng, h, w, size, rows):
    """Blobs on every border and corner, columns and segments on the last row."""
    lay = Layout(h, w)
    for k, height in enumerate((rows, rows + 1)):
        if height <= h and 2 * k + 3 <= w:
            lay.put(np.ones((height, 1), bool), h - height, w // 2 + 2 * k)
    for x in range(0, w, 5):
        lay.put(np.ones((1, 1 + x % 3), bool), h - 1, x)
    for k in range(24):
        shape = blob(rng, int(rng.integers(1, size + 3)), min(rows, h), min(w, 12))
        sh, sw = shape.shape
        side = k % 8
        y = [0, 0, h - sh, h - sh, int(rng.integers(0, h - sh + 1)),
             int(rng.integers(0, h - sh + 1)), 0, h - sh][side]
        x = [0, w - sw, 0, w - sw, 0, w - sw, int(rng.integers(0, w - sw + 1)),
             int(rng.integers(0, w - sw + 1))][side]
        lay.put(shape, y, x)
    return lay


def layout_checker(rng, h, w, size, rows):
    """Single cells of alternating level, single cells between holes, and 2x2 blocks."""
    lay = Layout(h, w)
    yy, xx = np.mgrid[0:h, 0:w]
    third = w // 3
    lay.cells[:, :third] = 1 + (yy[:, :third] * w + xx[:, :third])
    holes = (yy + xx) % 2 == 1
    middle = np.zeros((h, w), bool)
    middle[:, third:2 * third] = True
    lay.cells[middle & holes] = HOLE
    lay.cells[middle & ~holes] = 1 + (yy * w + xx)[middle & ~holes]
    blocks = (yy // 2) * w + (xx // 2)
    lay.cells[:, 2 * third:] = 1 + h * w + blocks[:, 2 * third:]
    return lay


def layout_limits(rng, h, w, size, rows):
    """Regions just under and just over the area, height and difference limits.

    The difference pairs are two equal halves that each fit the area limit
    and together do not, so the outcome shows whether they joined.
    """
    lay = Layout(h, w)
    shapes = []
    for area in (size, size + 1):
        if area >= 1:
            shapes.append(rectangle(area, min(rows, h, max(1, area))))
    for height in (rows, rows + 1):
        if height <= h:
            shapes.append(np.ones((height, 1), bool))
    lay.pack_all(shapes, gap=2)
    half = size // 2 + 1
    piece = rectangle(half, min(rows, h, 4))
    for offset in (0, 1):
        pair = np.zeros((piece.shape[0], 2 * piece.shape[1]), bool)
        pair[:, :piece.shape[1]] = piece
        pair[:, piece.shape[1]:] = piece
        first = lay.pack(pair, gap=2)
        if first is None:
            break
        # the right half becomes an object of its own
        cells = lay.cells
        ys, xs = np.nonzero(cells == first)
        right = xs >= xs.min() + piece.shape[1]
        number = lay.next
        lay.next += 1
        cells[ys[right], xs[right]] = number
        lay.fixed[first] = None
        lay.fixed[number] = offset
    return lay


def layout_dense(rng, h, w, size, rows):
    """Touching tiles up to SPK_ROWS tall, all ending on the same rows, that fit the area limit."""
    lay = Layout(h, w)
    tile_h = max(1, min(rows, h, size))
    tile_w = max(1, max(size, 1) // tile_h)
    yy, xx = np.mgrid[0:h, 0:w]
    lay.cells[:] = 1 + (yy // tile_h) * (w // tile_w + 1) + xx // tile_w
    return lay


def layout_random(rng, h, w, size, rows):
    """Noise as a matcher leaves it: small clusters and holes on a background."""
    lay = Layout(h, w)
    for _ in range(h * w // 12):
        shape = blob(rng, int(rng.geometric(0.25)), min(rows, h), min(w, 8))
        y = int(rng.integers(0, h - shape.shape[0] + 1))
        x = int(rng.integers(0, w - shape.shape[1] + 1))
        lay.put(shape, y, x)
    holes = rng.random((h, w)) < 0.08
    lay.cells[holes] = HOLE
    return lay


FAMILIES = {
    "blobs": layout_blobs,
    "comb": layout_comb,
    "u": layout_u,
    "spiral": layout_spiral,
    "sliver": layout_sliver,
    "border": layout_border,
    "checker": layout_checker,
    "limits": layout_limits,
    "dense": layout_dense,
    "random": layout_random,
}


def layout(family, width, height, size, rows, rng):
    """Layout of one family at the size of the frame in cells."""
    if family not in FAMILIES:
        raise KeyError("unknown family %r, known: %s" % (family, ", ".join(FAMILIES)))
    return FAMILIES[family](rng, int(height), int(width), int(size), int(rows))


def levels(cells):
    """Level of every object: 0 for the background, touching objects apart.

    Greedy colouring of the objects in number order over the 4-neighbour
    contacts, background first.
    """
    a = np.concatenate([cells[:, :-1].ravel(), cells[:-1, :].ravel()])
    b = np.concatenate([cells[:, 1:].ravel(), cells[1:, :].ravel()])
    contact = (a != b) & (a >= 0) & (b >= 0)
    a, b = a[contact], b[contact]
    pairs = np.unique(np.stack([np.concatenate([a, b]), np.concatenate([b, a])], axis=1), axis=0)
    numbers = np.unique(cells[cells > 0])
    level = {BACKGROUND: 0}
    starts = np.searchsorted(pairs[:, 0], numbers)
    ends = np.searchsorted(pairs[:, 0], numbers, side="right")
    for number, start, end in zip(numbers.tolist(), starts.tolist(), ends.tolist()):
        taken = {level.get(other) for other in pairs[start:end, 1].tolist()}
        colour = 1
        while colour in taken:
            colour += 1
        level[number] = colour
    return level


def level_map(cells, level):
    """Level of every cell, holes at the background level."""
    keys = np.array(sorted(level), np.int64)
    values = np.array([level[k] for k in keys], np.int64)
    return values[np.searchsorted(keys, np.maximum(cells, 0))]


# DISPARITY PLANES

def plane(family, width, height, size, diff, rows, rng):
    """Post-median disparity plane (uint16, 12.4) with the shapes of one family.

    Values inside a region vary by at most diff and levels are 2 (diff + 1)
    apart, so the regions are exactly the 4-connected objects of the layout
    and the background.
    """
    lay = layout(family, width, height, size, rows, rng)
    cells = lay.cells
    level = levels(cells)
    spacing = 2 * (diff + 1)
    out = BASE + spacing * level_map(cells, level) + rng.integers(0, diff + 1, cells.shape)
    for number, offset in lay.fixed.items():
        value = BASE + spacing * FIXED_COLOUR
        out[cells == number] = value if offset is None else value + diff + offset
    out[cells == HOLE] = INVALID
    if (out[cells != HOLE] > 0x7FFF).any():
        raise ValueError("levels exceed the 12.4 range")
    return out.astype(np.uint16)


def confidence(disp, rng):
    """Confidence bytes: VALID where the disparity is valid, random MEMERR and MARGIN."""
    conf = rng.integers(0, 64, disp.shape)
    conf |= (rng.random(disp.shape) < 0.05).astype(np.int64) << 6
    conf |= (disp != INVALID).astype(np.int64) << 7
    return conf.astype(np.uint8)


# STEREO PAIRS

def texture(rng, h, w, top):
    """Fine random texture that the census matches well."""
    noise = rng.integers(0, top + 1, (h + 1, w + 1)).astype(np.float64)
    smooth = (2 * noise[1:, 1:] + noise[:-1, 1:] + noise[1:, :-1]) / 4
    return np.clip(np.rint(smooth), 0, top)


def pair(family, width, height, ndisp, rng, unit=3, bits=8, size=64, rows=16, noise=2,
         step=None):
    """Left and right images whose true disparity holds the shapes of one family.

    Each layout cell is unit x unit pixels. The background is a fronto-parallel
    plane and every object a flat patch nearer than it, step pixels of
    disparity per level (by default as much as the range allows, at most
    12). A step must exceed SPK_DIFF / 16 for the levels to stay apart.
    Returns dict(left, right, truth, cells): images as uint16, the true left
    disparity in pixels, and the layout per pixel.
    """
    cells_h, cells_w = -(-height // unit), -(-width // unit)
    cell_size = max(1, size // (unit * unit))
    cell_rows = max(1, rows // unit)
    lay = layout(family, cells_w, cells_h, cell_size, cell_rows, rng)
    cells = np.kron(lay.cells, np.ones((unit, unit), np.int32))[:height, :width]
    level = levels(lay.cells)
    colour = level_map(cells, level)
    top_level = max(level.values()) if level else 0
    background = max(2, ndisp // 8)
    if step is None:
        step = max(1, min(12, (ndisp - 3 - background) // max(top_level, 1)))
    if background + step * top_level > ndisp - 2:
        raise ValueError("%d levels %d pixels apart do not fit %d disparities"
                         % (top_level + 1, step, ndisp))
    truth = background + step * colour

    full = (1 << bits) - 1
    margin = ndisp + 4
    canvases = [texture(rng, height, width + margin, full) for _ in range(top_level + 1)]
    left = np.zeros((height, width))
    for c in range(top_level + 1):
        mask = colour == c
        left[mask] = canvases[c][:, :width][mask]
    columns = np.arange(width)
    right = canvases[0][:, np.clip(columns + background, 0, width + margin - 1)]
    for c in range(1, top_level + 1):
        d = background + step * c
        ys, xs = np.nonzero(colour == c)
        seen = xs - d >= 0
        right[ys[seen], xs[seen] - d] = canvases[c][ys[seen], xs[seen]]
    right = np.clip(right + rng.integers(-noise, noise + 1, right.shape), 0, full)
    return dict(left=left.astype(np.uint16), right=right.astype(np.uint16),
                truth=truth.astype(np.int64), cells=cells)


# UNIT TESTBENCH FILES

def stream_lines(disp, conf):
    """One line a pixel in raster order: disparity, then confidence, in hex."""
    return ["%04x %02x" % (d, c) for d, c in zip(disp.ravel().tolist(), conf.ravel().tolist())]


def write_unit_case(folder, disp, conf, size, diff, rows):
    """Write input.txt and expect.txt of one frame for the asg_spk testbench.

    Both files start with the line 'W H SPK_SIZE SPK_DIFF SPK_ROWS REMOVED'
    in hex, then one pixel a line. Returns the number of removed pixels.
    """
    disp = np.asarray(disp, np.uint16)
    conf = np.asarray(conf, np.uint8)
    out_disp, out_conf, removed = speckle_mod.speckle(disp, conf, size, diff, rows)
    h, w = disp.shape
    header = "%x %x %x %x %x %x" % (w, h, size, diff, rows, removed)
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "input.txt").write_text("\n".join([header] + stream_lines(disp, conf)) + "\n")
    (folder / "expect.txt").write_text(
        "\n".join([header] + stream_lines(out_disp, out_conf)) + "\n")
    return removed


# FORCED PLANES
# A top-level job whose two images are equal has a median plane of 0, valid
# everywhere. The testbench rewrites each row-line word of the labeller just
# after its write (see tb_flip_sites.svh), so the labeller labels a chosen plane
# while the delay store keeps the 0 of the median. Removed pixels are then written
# 0xFFFF with the median's confidence byte, and every other pixel as 0.

def hamming_bits(data_bits):
    bits = 1
    while (1 << bits) < data_bits + bits + 1:
        bits += 1
    return bits


def secded_word(data, data_bits):
    """Stored word {parity, Hamming bits, data} of the RAM wrappers' extended Hamming code.

    Data bit i sits at the (i + 1)-th position of 1, 2, 3 ... that is not a power
    of two, Hamming bit j covers the positions with bit j set, and the parity
    makes the whole word even. The code is linear, so the word of a XOR is the
    XOR of the words.
    """
    check = hamming_bits(data_bits)
    position = 0
    hamming = 0
    for i in range(data_bits):
        position += 1
        while position & (position - 1) == 0:
            position += 1
        if (data >> i) & 1:
            hamming ^= position
    word = data | (hamming << data_bits)
    parity = bin(word).count("1") & 1
    return word | (parity << (data_bits + check))


def row_line_rewrites(plane, median, max_width):
    """(address, write, mask) of each row-line word whose disparity the plane changes.

    Word {y mod 3, x} holds pixel (x, y), and its write of row y is the
    (y / 3 + 1)-th of the job.
    """
    column = int(max_width - 1).bit_length()
    plane = np.asarray(plane, np.int64)
    changed = np.asarray(median, np.int64) ^ plane
    out = []
    for y, x in zip(*np.nonzero(changed)):
        out.append((((int(y) % 3) << column) | int(x), int(y) // 3 + 1,
                    secded_word(int(changed[y, x]), 16)))
    return out


def dr17_plane(w, h, x0=0, y0=0):
    """The frame of DR-17 at (x0, y0): 12.4 values for SPK_DIFF 50, the rest invalid.

    Row 0 has R2 at column 10 and R1 at 15. Row 1, labelled right to left,
    starts run L at column 25, which loses to R1 at column 15. Row 2 joins R2
    (column 10) and R1 (column 16), so R1 loses to R2, and the lookup at
    column 25 goes from L to R1 to R2.
    """
    out = np.full((h, w), INVALID, np.uint16)
    rows = [[(10, 10, 100), (15, 15, 0)],
            [(10, 10, 100), (15, 25, 20)],
            [(10, 15, 80), (16, 18, 60), (25, 25, 20)]]
    for dy, runs in enumerate(rows):
        for first, last, value in runs:
            out[y0 + dy, x0 + first:x0 + last + 1] = value
    return out


def checker_plane(w, h, diff, merge_rows=False, base=BASE):
    """Every pixel valid and its own region: 4-neighbours differ by diff + 1.

    With merge_rows, every second row (odd rows) is one run of a value that
    joins both values of the checkerboard row above, so it merges every region
    of that row into one, and the checkerboard row below it lies far enough
    away to join nothing. Two sets of levels alternate.
    """
    step = int(diff) + 1
    yy, xx = np.mgrid[0:h, 0:w]
    if not merge_rows:
        return (base + step * ((xx + yy) % 2)).astype(np.uint16)
    pair = yy // 2
    low = base + 4 * step * (pair % 2)
    out = low + step * ((xx + pair) % 2)
    middle = low + step // 2
    out = np.where(yy % 2 == 1, middle, out)
    return out.astype(np.uint16)


def leak_plane(w, merge_rows, checker_rows, diff, base=BASE):
    """Merge rows (see checker_plane) over merge_rows rows, then a checkerboard of single
    pixels on levels that join nothing above."""
    top = checker_plane(w, merge_rows, diff, merge_rows=True, base=base)
    tail = checker_plane(w, checker_rows, diff, base=base + 8 * (int(diff) + 1))
    return np.concatenate([top, tail]).astype(np.uint16)


def main():
    parser = argparse.ArgumentParser(
        description="Write a speckle filter frame and its expected output for the unit testbench.")
    parser.add_argument("--list", action="store_true", help="print the families and exit")
    parser.add_argument("--out", help="folder for input.txt and expect.txt")
    parser.add_argument("--family", default="blobs")
    parser.add_argument("--width", type=int, default=64)
    parser.add_argument("--height", type=int, default=24)
    parser.add_argument("--size", type=int, default=100, help="SPK_SIZE")
    parser.add_argument("--diff", type=int, default=16, help="SPK_DIFF")
    parser.add_argument("--rows", type=int, default=16, help="SPK_ROWS")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.list:
        for name, function in FAMILIES.items():
            print("%-8s %s" % (name, function.__doc__.splitlines()[0]))
        return 0
    if not args.out:
        parser.error("--out is required")
    rng = np.random.default_rng(args.seed)
    disp = plane(args.family, args.width, args.height, args.size, args.diff, args.rows, rng)
    conf = confidence(disp, rng)
    removed = write_unit_case(args.out, disp, conf, args.size, args.diff, args.rows)
    print("%s %dx%d removed %d of %d" % (args.family, args.width, args.height, removed,
                                         args.width * args.height))
    return 0


if __name__ == "__main__":
    sys.exit(main())
