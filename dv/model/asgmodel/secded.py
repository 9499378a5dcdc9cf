from dataclasses import dataclass, field

CLASS_CACHE = 0
CLASS_PIXLINE = 1
CLASS_DESC = 2
CLASS_PATH = 3
CLASS_GRID = 4
CLASS_MEDIAN = 5
CLASS_SPECKLE = 6
CLASSES = 7

CAMERA_LEFT = 0
CAMERA_RIGHT = 1


def outcome(flips):
    """SECDED outcome of a word with ``flips`` stored bits inverted: None, 'corr' or 'uncorr'."""
    if flips == 0:
        return None
    if flips == 1:
        return 'corr'
    if flips == 2:
        return 'uncorr'
    raise ValueError('more than two flips in one word have no specified outcome')


@dataclass
class Inject:
    """Reads of one job that detected an error, by the items they damage.

    The mapping from a RAM word to these items follows each unit's RAM
    organisation and is left to the caller.

    Each list holds one entry per uncorrectable read, so its length is the
    ECC_UNCORR increment of its class. An entry is a list of items:

    cache:   (camera, x, y) source pixel poisoned in every lookup, or
             (camera, x, y, xo, yo) poisoned only in the lookup of output
             pixel (xo, yo). Poison passes through taps of nonzero weight.
    pixline: (camera, x, y) rectified pixel poisoned in every descriptor
             window, or (camera, x, y, yd) only in the descriptors of row yd.
    desc:    (camera, x, y) descriptor taken as zero in every use, or
             (camera, x, y, yout) only in the vertical sums of output row yout.
    path:    (path, x, y) path restart at pixel (x, y), path numbers as in
             sgm.PATH_LEFT .. PATH_UPRIGHT.
    grid:    (i, j) node taken as zero for every output pixel, or (i, j, y)
             only while output row y is interpolated. Ignored without rectify.
    median:  (x, y) E(x, y) read as 0xFFFF in every median window, or
             (x, y, yo) only in the windows of output row yo. The margin of
             pixel (x, y) reads as 0 when yo is y or absent.
    speckle: flips armed in the speckle filter's RAMs, as ram_map.Flip of
             class 6. Which reads meet them follows from the median plane,
             so run_job resolves them against the filter's schedule and
             counts them itself (speckle.speckle_errors).

    corr holds the corrected reads per class, which have no other effect.
    A poisoned pixel reads as 0 in interpolation. A left descriptor taken
    as zero carries zero gradients: through pixel poison, as an item of
    every use, or as a per-use item whose yout is its own row (the centre
    row, which carries the gradients).
    """

    cache: list = field(default_factory=list)
    pixline: list = field(default_factory=list)
    desc: list = field(default_factory=list)
    path: list = field(default_factory=list)
    grid: list = field(default_factory=list)
    median: list = field(default_factory=list)
    speckle: list = field(default_factory=list)
    corr: list = field(default_factory=lambda: [0] * CLASSES)

    def uncorr_counts(self):
        """ECC_UNCORR increments per class, without the speckle filter's, which run_job counts."""
        return [len(self.cache), len(self.pixline), len(self.desc),
                len(self.path), len(self.grid), len(self.median), 0]

    def items(self, name):
        """Every item of one class, flattened over its reads."""
        return [item for read in getattr(self, name) for item in read]
