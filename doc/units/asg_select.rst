asg_select
==========

asg_select turns the group stream of path sums S into one checked disparity
per pixel. For each left pixel it finds the winner d*, the second best sum
outside d* +- 1, the uniqueness test, the margin and the subpixel offset. In
parallel it keeps the right disparity dR of the last D right pixels as running
diagonal minima, updated by every group as it passes, so the left-right check
uses exactly the sums of the left map. A left result waits in a queue until
its right partner is final, and leaves in raster order. All storage is flops.

The unit is split into ``asg_select`` (input count, uniqueness and offset
operands, output queue), ``asg_select_wta`` (both passes over the group
ring), ``asg_select_div`` (restoring divider), ``asg_select_right`` (running
minima, final right disparities, left queue and check) and ``asg_select_min``
(lane minimum tree with an optional register).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - par_width, par_height, par_ndisp, par_ratio
     - in
     - 16, 16, 8, 8
     - job size, D and the uniqueness ratio, stable for the job
   * - s_sum_*
     - in
     - 10 LANES + 5
     - sums, flag, first, last, eol, eof
   * - m_sel_*
     - out
     - 16 + 6 + 3
     - disparity (12.4 or 0xFFFF), margin, flag, eol, eof

job_start and job_clear both return the unit to idle. The input markers are
not used by the logic, which counts groups, columns and rows itself. The bound
checker compares them with that count. The output flag is the OR of the flags
of the pixel's groups.

Flow control
------------

Every stage, from the input register to the output queue, advances together
on one signal, ``advance``, which is high while the four-entry output queue
is not full. ``s_sum_ready`` is ``advance``, held low during reset. Because the queue is full
only when four results wait, a push never meets a full queue, and the stall
reaches the input from a register, not from ``m_sel_ready``. Stages between
inputs carry invalid slots, so the frame end drains without further input.

Winner and second best
----------------------

Pass one takes each group from the input register. A lane minimum tree with
a register in the middle gives the group minimum and its lowest lane, and a
running minimum over the groups replaces the winner only on a strictly lower
sum, which keeps the lowest d. The group is also written to the group ring.

Pass two reads the pixel's groups back from the ring once the winner is
known, one per cycle, while the next pixel arrives. Lanes within one of d*
are forced to an 11-bit code above every sum, a second tree and running
minimum give the second best, and S(d*-1) and S(d*+1) are picked from their
lanes. The lane mask and the neighbour lanes are decided one stage ahead of
the ring data, from the sequencer state.

The ring holds MAX_G + 5 groups (MAX_G = MAX_DISP / LANES), which is what a
pixel's groups need to survive until pass two has read them at one group per
cycle. A double buffer of two pixels would not be enough at G = 1 and G = 2,
because pass one takes four cycles after the last group.

Uniqueness, margin and offset
-----------------------------

The uniqueness test 100 second < (100 + ratio) best is evaluated as
100 (second - best) < ratio best, with the product split into the two ratio
nibbles to keep the multiplier short. The margin is min(63, (second - best)
>> 2).

The offset uses q = (32 |num| + den) / (2 den) from a restoring divider with
one quotient bit per stage. Since best is the minimum, den >= 2 |num|, so
q <= 8 and four stages suffice. The bound checker asserts this range. The
offset is forced to 0 at d* = 0, d* = D - 1 and den = 0.

Right disparity
---------------

Entry k of a shift register of MAX_DISP entries (value and d) holds the
running minimum of right pixel x - k while left pixel x passes. Group 0 of a
pixel shifts every entry by one and updates slice 0 in the same cycle, and
group g updates entries g LANES to g LANES + LANES - 1 with its lanes, through
one comparator per lane. Each entry sees d in rising order, so a strict
compare keeps the lowest d. Entry 0 is loaded with d = 0 unconditionally.
Entries at or beyond D hold their state.

When the last group of pixel x updates entry D - 1, that entry is final for
right pixel x - D + 1. Its d goes into the history array (2^(log2 MAX_DISP + 1)
entries indexed by the low bits of xr). At the row end, entries 0 to D - 2
are final as well, and the cycle after the last update copies their d into
the flush array.

Left-right check
----------------

Left results (d*, offset, uniqueness, margin, flag) enter the left queue
(MAX_DISP + 8 entries) in raster order. A credit counter allows one pop per
final right pixel during the row (left pixel x is released when right pixel x
is final, which is after left pixel x + D - 1) and min(W, D - 1) pops at the
row end. A popped pixel computes xr = x - d*. Partners with xr <= W - D are
read from the history array, the others from the flush array at index
W - 1 - xr. The pixel is valid when xr >= 0, |d* - dR(xr)| <= 1 and it is
unique, and then carries 16 d* + offset.

The row-end flush drains while the next row arrives, because the next row's
first pixel is only released after D - 1 more pixels. The bound checker
asserts that a flush has ended before the next flush copy, that every
history read finds the right pixel it expects, and that the value entering
a running minimum for (xr, d) is the sum just received for left pixel
xr + d, lane d.

Verification
------------

We check the unit with its own testbench (``dv/unit/asg_select``). It drives random sum rows built
around a piecewise constant true disparity, mixed with random, flat, tied,
near-saturation (up to 1016) and shallow pixels, and winners forced to 0 and
D - 1. It compares every output with a behavioural model of the
specification, under random input gaps and output back-pressure, at widths 64
and 65, D = 32 and MAX_DISP and random D in between, with random ratios. It
also cuts a job short with job_clear and with reset and checks the next job.

.. list-table::
   :header-rows: 1

   * - Build (MAX_WIDTH, MAX_DISP, LANES)
     - Result
   * - 1024, 128, 16
     - pass, seeds 1 to 6
   * - 1024, 128, 8 and 1024, 128, 32
     - pass, seeds 1 to 3
   * - 256, 64, 16 and 333, 96, 16
     - pass
   * - 16, 8, 4 (proof build, widths 15 and 16)
     - pass

Measured throughput on 640-pixel rows, four rows, no gaps and no
back-pressure, from the first input to the last output:

.. list-table::
   :header-rows: 1

   * - D, LANES
     - Cycles per pixel
   * - 32, 32 (G = 1)
     - 1.015
   * - 32, 16 (G = 2)
     - 2.015
   * - 64, 32 (G = 2)
     - 2.027
   * - 128, 16 (G = 8)
     - 8.052

We synthesized the unit at the slow corner with a 10.4 ns clock and 2 ns of
input and output delay, before layout. The pnr build (256, 64, 16) met timing
with 0.89 ns of slack and the default build with 0.21 ns. In both the worst
path starts at a ``par_*`` port, which is static during a job. The lane trees
carry a register in the middle because a 16-lane tree with the running
minimum did not fit one cycle.
