from dataclasses import dataclass, field

import numpy as np

from .params import job_passes

SETS = 4
WAYS = 4
LINES = SETS * WAYS
STRIP_ROWS = 8
STRIP_BYTES = 128
WORD_BYTES = 8
BANKS = 4
BANK_WORDS = 512


@dataclass
class CacheRun:
    """Lookups, fills and RAM traffic of one camera's cache in one job.

    fills: (c, b, line) in allocation order, line = 4 set + way.
    requests: (addr, nbytes) row requests in order.
    writes: (bank, bank_addr) of every word of every fill, in write order.
    reads: per coordinate, the distinct (bank, bank_addr) words read.
    write_fill: fill index of each write.
    request_fill: fill index of each request.
    fill_coord: coordinate index whose lookup allocated each fill.
    taps: per coordinate, (tx, ty, bank, bank_addr) of each used tap, with detail.
    pixels: rectified pixels read through the banks, with mem.
    """

    fills: list = field(default_factory=list)
    requests: list = field(default_factory=list)
    misses: int = 0
    writes: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    write_fill: list = field(default_factory=list)
    request_fill: list = field(default_factory=list)
    fill_coord: list = field(default_factory=list)
    taps: list = None
    pixels: np.ndarray = None


def geometry(w, h, pix12):
    """(bpp, RB, NC) of an image."""
    bpp = 2 if pix12 else 1
    row_bytes = w * bpp
    return bpp, row_bytes, -(-row_bytes // STRIP_BYTES)


def stagger(c):
    """Row offset o(c) of the bands of strip column c."""
    return c % 8


def bands(c, h):
    """NB(c), the number of bands of column c."""
    return ((h - 1 + stagger(c)) >> 3) + 1


def strip_of(x, y, bpp):
    """(c, b, r, w) of source pixel (x, y): strip key, strip row and strip word."""
    c = (x * bpp) >> 7
    shifted = y + stagger(c)
    return c, shifted >> 3, shifted & 7, ((x * bpp) >> 3) & 15


def set_of(c, b):
    return (c + 2 * b) % SETS


def word_address(line, r, w):
    """(bank, bank_addr) of word w of strip row r in a line."""
    return 2 * (r % 2) + (w % 2), 32 * line + 8 * (r >> 1) + (w >> 1)


def strip_rows(c, b, h):
    """(r, y) of the strip rows of (c, b) that lie in the image, ascending."""
    top = 8 * b - stagger(c)
    return [(y - top, y) for y in range(max(0, top), min(h - 1, top + 7) + 1)]


def strip_row_bytes(c, row_bytes):
    return min(STRIP_BYTES, row_bytes - STRIP_BYTES * c)


def used_taps(sx, sy, w, h):
    """Flat tap positions and use flags, four per coordinate in tap order."""
    sx = np.asarray(sx, np.int64).ravel()
    sy = np.asarray(sy, np.int64).ravel()
    ix, fx = sx >> 4, sx & 15
    iy, fy = sy >> 4, sy & 15
    tx = np.stack([np.clip(ix + u, 0, w - 1) for v in (0, 1) for u in (0, 1)], 1)
    ty = np.stack([np.clip(iy + v, 0, h - 1) for v in (0, 1) for u in (0, 1)], 1)
    used = np.stack([np.ones_like(fx, bool), fx != 0, fy != 0, (fx != 0) & (fy != 0)], 1)
    weight = np.stack([(16 - fx) * (16 - fy), fx * (16 - fy), (16 - fx) * fy, fx * fy], 1)
    return tx, ty, used, weight


def simulate(sx, sy, w, h, pix12, addr, stride, mem=None, detail=False, last_column=None):
    """Replay the cache policy of one camera over its coordinate stream.

    sx, sy: signed 12.4 coordinates, H x W arrays or flat sequences in stream
    order, w and h the size of the whole source image. With mem (a Memory
    holding the image) the banks are filled with the image bytes and every
    pixel is interpolated from the words read. detail keeps the used taps and
    their words per coordinate. last_column is CL, the last strip column the
    right prefetch may reach (NC - 1 when None).
    """
    bpp, row_bytes, columns = geometry(w, h, pix12)
    if last_column is None:
        last_column = columns - 1
    tx, ty, used, weight = used_taps(sx, sy, w, h)
    count = tx.shape[0]
    run = CacheRun()
    if detail:
        run.taps = []
    banks = None
    if mem is not None:
        banks = [[bytes(WORD_BYTES)] * BANK_WORDS for _ in range(BANKS)]
        pixels = np.zeros(count, np.int64)

    holder = {}                      # strip key to line
    content = [None] * LINES         # strip key of each line
    age = [list(range(WAYS)) for _ in range(SETS)]   # oldest first

    def touch(line):
        order = age[line // WAYS]
        order.remove(line % WAYS)
        order.append(line % WAYS)

    def allocate(c, b, coord):
        s = set_of(c, b)
        way = age[s].pop(0)
        age[s].append(way)
        line = WAYS * s + way
        if content[line] is not None:
            del holder[content[line]]
        content[line] = (c, b)
        holder[(c, b)] = line
        fill = len(run.fills)
        run.fills.append((c, b, line))
        run.fill_coord.append(coord)
        run.misses += 1
        nbytes = strip_row_bytes(c, row_bytes)
        for r, y in strip_rows(c, b, h):
            start = addr + y * stride + STRIP_BYTES * c
            run.requests.append((start, nbytes))
            run.request_fill.append(fill)
            data = mem.read(start, nbytes) if banks is not None else None
            for word in range(-(-nbytes // WORD_BYTES)):
                bank, bank_addr = word_address(line, r, word)
                run.writes.append((bank, bank_addr))
                run.write_fill.append(fill)
                if banks is not None:
                    chunk = data[WORD_BYTES * word:WORD_BYTES * (word + 1)]
                    banks[bank][bank_addr] = chunk.ljust(WORD_BYTES, b'\0')

    def tap_pixel(word_bytes, x):
        if pix12:
            lane = 2 * (x % 4)
            return (word_bytes[lane] | word_bytes[lane + 1] << 8) & 0xFFF
        return word_bytes[(x * bpp) % WORD_BYTES]

    txl, tyl, usedl, weightl = tx.tolist(), ty.tolist(), used.tolist(), weight.tolist()
    previous = None
    for k in range(count):
        taps = [(txl[k][t], tyl[k][t], t) for t in range(4) if usedl[k][t]]
        located = [(x, y, t) + strip_of(x, y, bpp) for x, y, t in taps]

        # DEMAND
        seen = []
        for item in located:
            key = item[3:5]
            if key in seen:
                continue
            seen.append(key)
            line = holder.get(key)
            if line is None:
                allocate(key[0], key[1], k)
            else:
                touch(line)

        # RIGHT PREFETCH
        x0, y0, _, c0, b0, r0, _ = located[0]
        if (previous is None or previous != (c0, b0)) and c0 + 1 <= last_column:
            right = (c0 + 1, (y0 + stagger(c0 + 1)) >> 3)
            if right not in holder:
                allocate(right[0], right[1], k)
        previous = (c0, b0)

        # PREFETCH BELOW
        if r0 >= 6 and b0 + 1 < bands(c0, h):
            if (c0, b0 + 1) not in holder:
                allocate(c0, b0 + 1, k)

        # READS
        words = []
        tap_words = []
        total = 128
        for x, y, t, c, b, r, word in located:
            place = word_address(holder[(c, b)], r, word)
            if place not in words:
                words.append(place)
            tap_words.append((x, y) + place)
            if banks is not None:
                total += weightl[k][t] * tap_pixel(banks[place[0]][place[1]], x)
        run.reads.append(words)
        if detail:
            run.taps.append(tap_words)
        if banks is not None:
            pixels[k] = total >> 8

    if banks is not None:
        run.pixels = pixels.reshape(np.shape(sx)) if np.ndim(sx) == 2 else pixels
    return run


def fills_used(run):
    """Per fill, whether a coordinate reads its line before the line is given away."""
    used = [False] * len(run.fills)
    current = {}
    fill = 0
    for k, words in enumerate(run.reads):
        while fill < len(run.fills) and run.fill_coord[fill] == k:
            current[run.fills[fill][2]] = fill
            fill += 1
        for _, bank_addr in words:
            used[current[bank_addr // 32]] = True
    return used


def last_column(end, pix12):
    """CL, the strip column of the last input column end - 1 of a pass."""
    return ((end - 1) * (2 if pix12 else 1)) >> 7


def camera_runs(params, coords, mem=None, detail=False, columns=None):
    """CacheRun of the left and the right camera of a rectified job.

    columns (a, e) limits the run to one pass of a stripe job: the coordinates
    of its input columns, with the cache empty at its start and the right
    prefetch limited to its CL. coords always covers the whole job.
    """
    p = params.masked()
    start, end = (0, p.width) if columns is None else columns
    return pass_runs(p, coords[:, start:end], end, mem, detail)


def pass_runs(params, coords, end, mem=None, detail=False):
    """CacheRun of both cameras over the coordinates of one pass, whose input
    columns end at end."""
    p = params.masked()
    runs = []
    for cam, (addr, stride) in enumerate(((p.left_addr, p.left_stride),
                                          (p.right_addr, p.right_stride))):
        runs.append(simulate(coords[..., 2 * cam], coords[..., 2 * cam + 1],
                             p.width, p.height, p.pix12, addr, stride, mem, detail,
                             last_column(end, p.pix12)))
    return runs


def job_runs(params, coords, build, mem=None, detail=False):
    """[(pass, [left run, right run])] over the passes of a job, in pass order."""
    return [(stripe, camera_runs(params, coords, mem, detail, stripe[:2]))
            for stripe in job_passes(params, build)]


def bursts(addr, nbytes):
    """Split one row request into (addr, beats) bursts as the read port does."""
    out = []
    beat = addr - addr % WORD_BYTES
    last = (addr + nbytes - 1) - (addr + nbytes - 1) % WORD_BYTES
    while beat <= last:
        page_end = beat - beat % 4096 + 4096 - WORD_BYTES
        end = min(beat + 15 * WORD_BYTES, page_end, last)
        out.append((beat, (end - beat) // WORD_BYTES + 1))
        beat = end + WORD_BYTES
    return out
