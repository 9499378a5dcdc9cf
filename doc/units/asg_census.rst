asg_census
==========

asg_census turns the pixel stream of one camera into the stream of 62-bit
census descriptors, one per pixel in raster order. The instance with LEFT = 1
also emits the four path gradients of each pixel, the other one emits zero
gradients. The unit keeps six pixel lines in one-port SECDED RAMs and takes
the seventh row of the window from the input stream, so it forms one window
column per cycle and emits one descriptor per cycle while the input and the
output keep up.

The unit is split into ``asg_census`` (column former, pass sequencing, output
queue), ``asg_census_lines`` (line RAMs and their read-ahead queues) and
``asg_census_window`` (column shift register, edge replication, census bits and
gradients).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - par_width, par_height, par_thresh
     - in
     - 16, 16, 12
     - job size and census threshold T, stable from job_start
   * - s_pix_*
     - in
     - 12 + 3
     - pixels in raster order with poison, eol and eof
   * - m_desc_*
     - out
     - 62 + 48 + 3
     - descriptor, gradients (LEFT only), poison, eol, eof
   * - ecc_corr_cnt, ecc_uncorr_cnt
     - out
     - 4, 4
     - line reads that completed in the previous cycle with that SECDED outcome,
       registered

The input markers are not used by the logic, which counts columns and rows
from the job size. The bound checker compares them with its own count.

Passes
------

The unit works in passes of W column steps. Pass p forms, for each column c,
the column of the seven rows clamp(p - 6 + k, 0, H - 1), k = 0 to 6, and
shifts it into a nine-column window register. The window then holds the
output row y = p - 3, and the step of column c emits output pixel x = c - 4
of that row. The steps of columns 0 to 3 emit the last four pixels of the
previous pass instead, so rows flow back to back with no bubble.

.. list-table::
   :header-rows: 1

   * - Pass
     - Input
     - Rows from the lines
     - Emits
   * - 0 to 2
     - row p
     - rows 0 to p - 1
     - nothing
   * - 3 to H - 1
     - row p
     - rows max(0, p - 6) to p - 1
     - output row p - 3
   * - H to H + 2
     - none
     - rows p - 6 to H - 1
     - output row p - 3
   * - H + 3, four steps
     - none
     - none
     - pixels W - 4 to W - 1 of row H - 1

Rows above the image are taken from row 0, and rows below it from row H - 1.
Pass 0 takes every row from the input. The three flush passes run as soon as
the last input row is in, without waiting for more input.

The width, the height and the threshold are copied at ``job_start``, with
W - 1, the prefetch column and H + 3, and the running job uses only the
copies, so no path of a job starts at the parameter ports. The copies are
used from the cycle after ``job_start``, before any column step can end a
pass.

The next pass number, the flag of the last pass (H + 3) and the row sources
of the pass after next are registered from the pass number during the pass,
so the step that ends a pass only selects them. They lag a new pass by one
cycle, in which the column count is 0 and cannot end the pass. The sources
of pass p + 2 are formed from two counters that step with the pass number:
p + 2 itself and the distance H + 3 - p, which stops at 0. Every rule of the
table above is then a compare of one of them with a constant of at most 6.
The bound checker holds that the pass number, its line and H have not
changed since the previous cycle whenever a column other than the first is
formed, that the copies equal the parameters, and that both counters follow
the pass number while the unit runs.

The flag of an input pass (p < H) is a register, loaded at job_start and at
the step that ends a pass from the next pass number, so ``s_pix_ready`` and
the line addresses do not depend on a compare with H. The bound checker
holds it equal to the compare while the unit runs.

Columns left and right of the image are replicated in the window stage. The
output pixel carries its distances to the left and right edges, saturated at
4, and every window column past an edge is replaced by the edge column, which
is still in the shift register. The window register therefore holds the
clamped window of the interface specification for every pixel, and the edges
cost no cycle.

A frame takes W (H + 3) + 4 column steps. At full rate the testbench measures
W (H + 3) + 8 cycles from ``job_start`` to the last descriptor.

Pixel lines
-----------

Each of the six lines is an ``asg_ram_1p`` of ceil(MAX_WIDTH / 4) words of 52
bits, RAM class 1 (census pixel lines). Line k holds the image row r with
r mod 6 = k.

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - word layout
     - lane i (i = 0 to 3) at bits 13i + 12 to 13i, pixel in bits 13i + 11 to 13i, source poison in bit 13i + 12
   * - column c
     - word c / 4, lane c mod 4
   * - write
     - in pass r (r < H), line r mod 6, word w at the step of column 4w + 3, or of column W - 1 for the last word
   * - read ahead
     - word w + 1 at the step of column 4w + 1, when column 4w + 4 is in the row
   * - read of word 0
     - for the next pass, at the step of column W - 3, or W - 4 when W mod 4 = 2

The lanes of a short last word past column W - 1 repeat the last pixel. A pass
reads a line only when the line holds one of its rows other than the input
row, and then reads each word of that line exactly once. Read columns never
fall on a write column, so no line gets a read and a write in one cycle. The
read of a word always comes before the write that replaces it, because the
row r - 6 it holds is read one word ahead of the row r that overwrites it.

Returned words go into a four-entry queue per line, which never holds more
than three words. The column former uses the head word and pops it after the
last column of the word, so data returns at least one step before it is used
and a stall never repeats a read.

A word of image row r is read once in each pass from r + 1 to
min(r + 6, H + 2). An injection with ``arm_flip(w, r / 6 + 1, mask)`` into
line r mod 6, armed before ``job_start``, therefore stores the flip in word w
of row r, and it adds that many counts to the SECDED counters of the unit.

Memory errors
-------------

A pixel is poisoned when its source marks it (``s_pix_poison``) or when the
line word it was read from had an uncorrectable error. An input row pixel
that is stored with an error is clean in the pass that brings it from the
input and poisoned in every pass that reads it from its line. Every descriptor
whose 9x7 window holds a poisoned pixel is output as all zero with all-zero
gradients and ``m_desc_poison`` set. A corrected read has no other effect.

Output
------

The window pipeline is two registers deep (shift register, then the clamped
window), and the census bits and gradients are formed from the window register
into a four-entry output queue. A column step is taken only while the queue
entries plus the pipeline items number fewer than four, so back-pressure on
``m_desc_ready`` stops the column former and never reaches a RAM access or
loses an item. The threshold comparison is I > c + T on 13-bit values.

Verification
------------

The unit testbench (``dv/unit/asg_census``) runs a left and a right instance
in the default build and a left instance at MAX_WIDTH = 16. Each is fed random
8-bit and 12-bit images (ramps with noise, so both census outcomes are common)
at widths 64, 65, 66, 67 and 333, heights 8 to 14, random thresholds including
0 and 4095, random input gaps and random output back-pressure. Its behavioural
model computes every descriptor and gradient from the formulas of the
interface specification, including clamped coordinates and the poison rule.
The runs cover poisoned source pixels, single and double errors in line words
of rows 0, 4, 7 and H - 1 (the counts are checked too), full-rate frames with
a cycle bound of W (H + 3) + 12, and frames cut by ``job_clear`` and by reset,
each followed by a checked frame. One run takes under a second.

The bound checkers (``dv/sva/asg_census_sva.sv``) check the descriptor
handshake, the input and output markers against their own counts, that a
poisoned descriptor is zero, the output space bound, that the flush passes
step without input, and that no line RAM gets a read and a write, or two
reads, in one cycle.

Synthesis
---------

A unit synthesis of the default build at the slow corner (``make synth-unit
UNIT=asg_census``) gives 21,703 cells including 4,056 flops, 0.100 ns by the
estimate and 0.521 ns with ideal clocks, on the input handshake into the
column shift register. The sources of the pass after next (``src_ahead_reg``)
have 3.94 ns with ideal clocks. Before the parameter copies the same run gave
21,547 cells, 0.002 ns by the estimate and -1.067 ns with ideal clocks on
``src_ahead_reg``, from the height input through the pass compares.
