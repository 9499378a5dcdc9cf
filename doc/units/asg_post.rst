asg_post
========

asg_post applies the 3x3 median with replicated edges to the encoded
disparity plane from asg_select and builds the confidence byte. Values are
compared as unsigned 16-bit numbers, so 0xFFFF is simply the largest value.
Output row y is produced while input row y + 1 arrives. The previous two
rows live in one line RAM (class 5), and the last row is flushed at the frame
end from that RAM alone.

The unit is split into ``asg_post`` (input count, line RAM, column formation
and sort, column queue) and ``asg_post_median`` (window, median network,
output queue).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - par_width, par_height
     - in
     - 16, 16
     - job size, stable for the job
   * - s_sel_*
     - in
     - 16 + 6 + 3
     - disparity, margin, flag, eol, eof
   * - m_out_*
     - out
     - 16 + 8 + 2
     - median disparity, confidence byte, eol, eof
   * - ecc_corr_cnt, ecc_uncorr_cnt
     - out
     - 4, 4
     - line RAM reads that completed in the previous cycle with that outcome
       (0 or 1), registered

job_start and job_clear return the unit to idle. The input markers are only
checked by the bound checker.

Line RAM
--------

The line RAM is one ``asg_ram_2p`` of MAX_WIDTH words of 40 data bits, one
word per column x. A two-port RAM is needed because every pixel of rows 1 to
H - 1 reads and writes its column word, at up to one pixel per cycle.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - E(x, y - 1), the upper disparity
   * - 31:16
     - E(x, y), the centre disparity
   * - 32
     - flag of (x, y - 1)
   * - 33
     - flag of (x, y)
   * - 39:34
     - margin of (x, y)

The schedule of one job is:

- input row 0 writes {m, f, f, E, E} to every column and reads nothing, so
  row 0 stands in for the row above it;
- input row y (1 to H - 1) reads column x when pixel (x, y) is accepted, forms
  the column of output row y - 1 from the word and the pixel, and writes the
  word {m(y), f(y), f(y - 1), E(y), E(y - 1)} two cycles later;
- after the last pixel, a flush reads columns 0 to W - 1 once more and forms
  the columns of output row H - 1 with the centre disparity repeated below.

Every word written is therefore read exactly once, W H reads per frame. A
read and a write of one address never fall in the same cycle, because the
write trails its read by two cycles and W is at least 16.

An uncorrectable read makes both disparities of the word 0xFFFF, sets both
flags and reads the margin as 0. The damaged centre value is written back
as it was read, so pixel (x, y - 1) of that word stays 0xFFFF and flagged for
output row y - 1 as well. For a fault in the word of column x written in
row r, the median windows of output row r see (x, r - 1) and (x, r) as
0xFFFF and flagged, the windows of output row r + 1 see (x, r) that way, and
pixel (x, r) gets margin 0. A corrected read changes nothing.

Columns and window
------------------

Each accepted pixel (or flush step) issues its RAM read at once and moves
through two delay stages that line up with the read data. The column stage
forms the three values, the OR of their flags and the centre margin, and a
three-step compare-exchange network sorts the column over two cycles into an
eight-entry column queue. An input pixel is accepted only while the queue
entries plus the columns in flight are fewer than eight, so the path from the
RAM read to the queue never stalls and no read is repeated.

The window stage keeps the centre column and the pairwise results of the left
and centre columns (highest low, lower and higher mid, lowest high, flag OR).
A row takes one priming step that loads column 0 as both left and centre,
W - 1 steps that take the next column as the right one, and a last step that
reuses the centre column as the right one, so the edges are replicated with
one extra cycle per row.

With each column sorted, the median of nine is the median of the highest low,
the middle mid and the lowest high. This takes two more stages. The VALID bit
of the confidence byte is high unless two of these three candidates are
0xFFFF, which is exactly when the median is 0xFFFF. MEMERR is the flag OR
over the nine pixels and MARGIN the centre column's margin. The window and
median stages advance while the four-entry output queue is not full.

Verification
------------

The unit testbench (``dv/unit/asg_post``) feeds random planes with 10 to 70
percent 0xFFFF, values near 0xFFFF and near 0, random margins and flags, at
widths 64 and 65 (and MAX_WIDTH), heights 8 to 12, with random input gaps and
output back-pressure. Every output is compared with a behavioural model that
sorts the clamped nine-pixel window. Jobs inject a single or a double bit
flip into a chosen word and write of the line RAM and check the output and
the SECDED counts, and two jobs are cut short by job_clear and by reset.

.. list-table::
   :header-rows: 1

   * - MAX_WIDTH
     - Result
   * - 1024
     - pass, seeds 1 to 3
   * - 256
     - pass, seeds 1 and 2
   * - 16 (widths 15 and 16)
     - pass, seeds 1 and 2

At width 1024 and height 8 with a free output, the unit takes 1.127 cycles
per pixel, the flush of the last row included. We synthesized the unit at
width 64 at the slow corner with a 10.4 ns clock, before layout, with the line
RAM as flops, and it met timing. The column sort and the median each take two
stages because three 16-bit compare-exchange steps did not fit one cycle.
