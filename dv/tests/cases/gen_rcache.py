#!/usr/bin/env python3
"""Write the cache-mode cases of the asg_rcache unit testbench from the model.

Each case file holds one job or stripe pass: the image geometry, the salt of
the memory pattern, the armed SECDED flips, every row request in order,
CNT_MISSES, the SECDED counts, the source width and the last strip column of
the right prefetch, and per coordinate the stream input with the expected pixel
and poison bit. Memory byte i of a case is pattern(i, salt), which the
testbench computes the same way.

A stripe case is one pass [a, e) of a job W pixels wide. Its coordinates are
those of the job's output columns a to e - 1, taps clamp to the whole source
image, and the requests and fills come from replay(), which follows the cache
rules of the interface specification with the prefetch limit of the pass. The
jobs that are not stripe passes are checked against replay() as well.
"""
import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from asgmodel import rcache, rectify  # noqa: E402
from asgmodel.memory import Memory  # noqa: E402

MEM_BYTES = 1 << 18
OUT = pathlib.Path(__file__).resolve().parent / "rcache"


def pattern(salt):
    i = np.arange(MEM_BYTES, dtype=np.uint64)
    return ((((i + np.uint64(salt)) * np.uint64(2654435761)) & np.uint64(0xFFFFFFFF))
            >> np.uint64(16)).astype(np.uint8)


def source(data, w, h, pix12, addr, stride):
    rows = []
    for y in range(h):
        start = addr + y * stride
        if pix12:
            row = data[np.arange(start, start + 2 * w) % MEM_BYTES].astype(np.int64)
            rows.append((row[0::2] | (row[1::2] << 8)) & 0xFFF)
        else:
            rows.append(data[np.arange(start, start + w) % MEM_BYTES].astype(np.int64))
    return np.array(rows)


# COORDINATE STREAMS

def identity(w, h, rng):
    y, x = np.mgrid[0:h, 0:w]
    return 16 * x, 16 * y


def affine(w, h, rng, angle=2.0, scale=0.97, shift=(3.3, 1.7)):
    y, x = np.mgrid[0:h, 0:w].astype(np.float64)
    a = math.radians(angle)
    cx, cy = w / 2, h / 2
    u = scale * (math.cos(a) * (x - cx) - math.sin(a) * (y - cy)) + cx + shift[0]
    v = scale * (math.sin(a) * (x - cx) + math.cos(a) * (y - cy)) + cy + shift[1]
    return np.round(16 * u).astype(np.int64), np.round(16 * v).astype(np.int64)


def rotate(w, h, rng):
    return affine(w, h, rng, angle=25.0, scale=1.3, shift=(0.4, -0.6))


def radial(w, h, rng, k=0.12):
    y, x = np.mgrid[0:h, 0:w].astype(np.float64)
    cx, cy = w / 2, h * 3
    nx, ny = (x - cx) / w, (y - cy) / w
    r2 = nx * nx + ny * ny
    u = cx + w * nx * (1 + k * r2)
    v = cy + w * ny * (1 + k * r2) - h * 0.4
    return np.round(16 * u).astype(np.int64), np.round(16 * v).astype(np.int64)


def scatter(w, h, rng, margin=40):
    sx = rng.integers(-16 * margin, 16 * (w + margin), (h, w))
    sy = rng.integers(-16 * margin, 16 * (h + margin), (h, w))
    return sx, sy


def set_thrash(w, h, rng):
    # bands 0, 2, 4, 6 and 8 of column 0 all map to set 0
    count = w * h
    bands = rng.choice([0, 2, 4, 6, 8], count)
    sx = rng.integers(0, 16 * w, count)
    sy = 16 * (8 * bands) + rng.integers(0, 16 * 8, count)
    return sx.reshape(h, w), sy.reshape(h, w)


def outside(w, h, rng):
    sx, sy = affine(w, h, rng, angle=-4.0, scale=1.1, shift=(-9.5, -6.25))
    sx[:, w // 2:] += 16 * (w // 2 + 7)
    sy[h // 2:, :] += 16 * 11
    return sx, sy


def shifted(w, h, rng):
    y, x = np.mgrid[0:h, 0:w]
    return 16 * x + 16 * 24 + 5, 16 * y + 10


STREAMS = {"identity": identity, "shifted": shifted, "affine": affine, "rotate": rotate, "radial": radial, "scatter": scatter,
           "thrash": set_thrash, "outside": outside}

# name, stream, W, H, pix12, addr, stride, coordinate poison per mille, flips (write index
# fraction, bits)
CASES = [
    ("identity8", "identity", 333, 12, 0, 0x1003, 347, 0, []),
    ("identity12", "identity", 200, 11, 1, 0x0402, 402, 0, []),
    ("affine8", "affine", 256, 16, 0, 0x2105, 4099, 0, [(0.3, 1), (0.6, 2)]),
    ("affine12", "affine", 150, 14, 1, 0x0E66, 333 * 2 + 6, 20, [(0.5, 2)]),
    ("rotate12", "rotate", 160, 40, 1, 0x1001, 333, 0, [(0.4, 2), (0.75, 1)]),
    ("radial8", "radial", 320, 10, 0, 0x0011, 321, 0, []),
    ("scatter8", "scatter", 256, 16, 0, 0x3007, 259, 10, [(0.2, 2)]),
    ("scatter12", "scatter", 72, 72, 1, 0x0C01 * 2, 150, 0, [(0.7, 1), (0.3, 2)]),
    ("thrash8", "thrash", 32, 80, 0, 0x0009, 65, 0, []),
    ("outside8", "outside", 128, 24, 0, 0x5FF1, 135, 0, []),
    ("wide12", "affine", 1024, 9, 1, 0x0006, 2054, 0, []),
    # rows of one strip on both sides of 512 KiB and ADDR + 128 c past a 2 KiB
    # line, so the fill addresses carry into their upper bits
    ("cross8", "affine", 200, 24, 0, 0x7D7C3, 1031, 0, []),
]


# name, stream, W, H, pix12, addr, stride, first and end input column of the pass
STRIPE_CASES = [
    # a middle pass: the right prefetch stops at strip column 23 of 32
    ("mid12", "affine", 2048, 10, 1, 0x0002, 4096 + 10, 896, 1536),
    ("mid8", "affine", 2048, 10, 0, 0x1001, 2048 + 5, 704, 1728),
    # the last pass, taps past the right edge of the whole image
    ("edge12", "shifted", 2048, 12, 1, 0x0006, 4096 + 2, 1408, 2048),
    ("edge8", "near", 2033, 12, 0, 0x3005, 2033 + 11, 1408, 2033),
    # passes of a MAX_WIDTH 256 build, taps on both sides of the pass's end
    ("narrow12", "near", 2048, 16, 1, 0x0800, 4096 + 6, 1024, 1280),
    ("narrow8", "identity", 2048, 12, 0, 0x0013, 2048 + 1, 1792, 2048),
]


def replay(sx, sy, src_w, h, pix12, addr, stride, strip_last):
    """Requests and fill count of the cache rules over a coordinate stream.

    Written from the interface specification alone: strips of 8 rows by
    128 bytes staggered by c mod 8 rows, set (c + 2 b) mod 4 of four ways in
    age order, and per coordinate the demand step, the right prefetch up to
    strip column strip_last and the prefetch below.
    """
    bpp = 2 if pix12 else 1
    row_bytes = src_w * bpp
    lines = {}
    content = [None] * 16
    age = [[0, 1, 2, 3] for _ in range(4)]
    requests = []
    fills = 0

    def strip(x, y):
        c = (x * bpp) >> 7
        return c, (y + c % 8) >> 3

    def newest(line):
        age[line // 4].remove(line % 4)
        age[line // 4].append(line % 4)

    def allocate(c, b):
        nonlocal fills
        s = (c + 2 * b) % 4
        line = 4 * s + age[s][0]
        if content[line] is not None:
            del lines[content[line]]
        content[line] = (c, b)
        lines[(c, b)] = line
        newest(line)
        fills += 1
        top = 8 * b - c % 8
        for y in range(max(0, top), min(h - 1, top + 7) + 1):
            requests.append((addr + y * stride + 128 * c, min(128, row_bytes - 128 * c)))

    previous = None
    for x16, y16 in zip(np.ravel(sx).tolist(), np.ravel(sy).tolist()):
        ix, fx, iy, fy = x16 >> 4, x16 & 15, y16 >> 4, y16 & 15
        used = [True, fx != 0, fy != 0, fx != 0 and fy != 0]
        taps = []
        for t in range(4):
            if used[t]:
                taps.append((min(max(ix + t % 2, 0), src_w - 1), min(max(iy + t // 2, 0), h - 1)))
        keys = []
        for x, y in taps:
            key = strip(x, y)
            if key in keys:
                continue
            keys.append(key)
            if key in lines:
                newest(lines[key])
            else:
                allocate(*key)
        x0, y0 = taps[0]
        c0, b0 = strip(x0, y0)
        if (previous is None or previous != (c0, b0)) and c0 + 1 <= strip_last:
            right = (c0 + 1, (y0 + (c0 + 1) % 8) >> 3)
            if right not in lines:
                allocate(*right)
        previous = (c0, b0)
        if (y0 + c0 % 8) % 8 >= 6 and b0 + 1 < ((h - 1 + c0 % 8) >> 3) + 1:
            if (c0, b0 + 1) not in lines:
                allocate(c0, b0 + 1)
    return requests, fills


def case_lines(name, w, h, pix12, addr, stride, salt, sx, sy, pix, poison, coord_poison,
               requests, misses, corr, uncorr, armed, src_w, strip_last):
    count = sx.size
    lines = ["job %d %d %d %d %d %d %d %d %d %d %d %d %d %d"
             % (w, h, pix12, addr, stride, salt, count, len(requests), misses, corr,
                uncorr, len(armed), src_w, strip_last)]
    lines += ["flip %d %d %d %d" % f for f in armed]
    lines += ["req %d %d" % r for r in requests]
    for k in range(count):
        x, y = k % w, k // w
        flags = (int(coord_poison[y, x]) | (x == w - 1) << 1
                 | (x == w - 1 and y == h - 1) << 2 | int(poison[y, x]) << 3)
        lines.append("pix %d %d %d %d" % (sx[y, x], sy[y, x], flags, pix[y, x]))
    OUT.mkdir(exist_ok=True)
    (OUT / (name + ".txt")).write_text("\n".join(lines) + "\n")


def write_stripe_case(name, stream, src_w, h, pix12, addr, stride, first, end, rng):
    salt = int(rng.integers(1, 1 << 16))
    data = pattern(salt)
    if (h - 1) * stride + 2 * src_w + addr > MEM_BYTES:
        raise SystemExit("%s: image larger than the testbench memory" % name)
    bpp = 2 if pix12 else 1
    w = end - first
    if stream == "near":
        # random taps within 48 columns of the pass's end, either side
        sx = rng.integers(16 * (end - 48), 16 * (end + 48), (h, w))
        sy = rng.integers(-16 * 4, 16 * (h + 4), (h, w))
    else:
        sx, sy = STREAMS[stream](src_w, h, rng)
        sx, sy = sx[:, first:end], sy[:, first:end]
    sx = np.clip(sx, -32768, 32767)
    sy = np.clip(sy, -32768, 32767)
    strip_last = ((end - 1) * bpp) >> 7
    requests, misses = replay(sx, sy, src_w, h, pix12, addr, stride, strip_last)
    src = source(data, src_w, h, pix12, addr, stride)
    pix, poison = rectify.rectify(src, sx, sy)
    # The last pass of a job prefetches up to the last strip column, as the
    # model's replay of a whole job does.
    if end == src_w:
        run = rcache.simulate(sx, sy, src_w, h, pix12, addr, stride)
        if run.requests != requests or run.misses != misses:
            raise SystemExit("%s: replay() and the model disagree" % name)
    # A pass that ends inside the image must meet its prefetch limit.
    if end < src_w:
        columns = -(-src_w * bpp // 128)
        if replay(sx, sy, src_w, h, pix12, addr, stride, columns - 1)[1] <= misses:
            raise SystemExit("%s: the prefetch limit of the pass is never reached" % name)
    no_poison = np.zeros(sx.shape, bool)
    case_lines(name, w, h, pix12, addr, stride, salt, sx, sy, pix, poison, no_poison, requests,
               misses, 0, 0, [], src_w, strip_last)
    print("%-11s %5d coordinates, %4d fills, %5d requests, pass [%d, %d) of %d, CL %d"
          % (name, sx.size, misses, len(requests), first, end, src_w, strip_last))


def write_case(name, stream, w, h, pix12, addr, stride, poison_pm, flips, rng):
    salt = int(rng.integers(1, 1 << 16))
    data = pattern(salt)
    # The testbench memory repeats every MEM_BYTES, so the model gets a copy
    # of it under every part of the image.
    mem = Memory()
    top = addr + (h - 1) * stride + 2 * w
    for base in range(0, top, MEM_BYTES):
        mem.write(base, data.tobytes())
    sx, sy = STREAMS[stream](w, h, rng)
    sx = np.clip(sx, -32768, 32767)
    sy = np.clip(sy, -32768, 32767)
    run = rcache.simulate(sx, sy, w, h, pix12, addr, stride, mem=mem, detail=True)
    strip_last = rcache.geometry(w, h, pix12)[2] - 1
    if replay(sx, sy, w, h, pix12, addr, stride, strip_last) != (run.requests, run.misses):
        raise SystemExit("%s: replay() and the model disagree" % name)
    src = source(data, w, h, pix12, addr, stride)
    plain, _ = rectify.rectify(src, sx, sy)
    if not np.array_equal(plain, run.pixels):
        raise SystemExit("%s: rectify() and the cache replay disagree" % name)
    if (h - 1) * stride + 2 * w > MEM_BYTES:
        raise SystemExit("%s: image larger than the testbench memory" % name)

    # SECDED flips: the m-th write of a bank word, and the coordinates that
    # read the word while it holds that write
    count = w * h
    fill_of_line = {}
    for index, (_, _, line) in enumerate(run.fills):
        fill_of_line.setdefault(line, []).append(index)
    armed = []
    uses = []
    corr = uncorr = 0
    for fraction, bits in flips:
        # the first write from the chosen point on whose word is read while
        # it holds that write, in a bank not armed yet (a bank holds one flip)
        taken = {b for b, _, _, _ in armed}
        j = int(fraction * (len(run.writes) - 1))
        while True:
            bank, bank_addr = run.writes[j]
            fill = run.write_fill[j]
            line = run.fills[fill][2]
            later = [f for f in fill_of_line[line] if f > fill]
            first = run.fill_coord[fill]
            last = run.fill_coord[later[0]] if later else count
            readers = [k for k in range(first, last) if (bank, bank_addr) in run.reads[k]]
            if readers and bank not in taken:
                break
            j = (j + 1) % len(run.writes)
        nth = sum(1 for b, a in run.writes[:j + 1] if (b, a) == (bank, bank_addr))
        reads = len(readers)
        if bits == 2:
            for k in readers:
                for x, y, tb, ta in run.taps[k]:
                    if (tb, ta) == (bank, bank_addr):
                        uses.append((x, y, k % w, k // w))
        if bits == 1:
            corr += reads
        else:
            uncorr += reads
        armed.append((bank, bank_addr, nth, bits))

    pix, poison = rectify.rectify(src, sx, sy, poison_uses=uses)
    coord_poison = rng.integers(0, 1000, (h, w)) < poison_pm
    poison = poison | coord_poison

    case_lines(name, w, h, pix12, addr, stride, salt, sx, sy, pix, poison, coord_poison,
               run.requests, run.misses, corr, uncorr, armed, w, strip_last)
    print("%-11s %5d coordinates, %4d fills, %5d requests, corr %d, uncorr %d"
          % (name, count, run.misses, len(run.requests), corr, uncorr))


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--seed", type=int, default=7)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    for case in CASES:
        write_case(*case, rng)
    for case in STRIPE_CASES:
        write_stripe_case(*case, rng)


if __name__ == "__main__":
    main()
