asg_sgm
=======

asg_sgm runs the four path recurrences of semi-global matching (left to
right, top to bottom, upper left and upper right) on the group stream of
costs, and emits the group stream of path sums S, one group of LANES
disparities per cycle. The horizontal path keeps the previous pixel in flops.
The vertical and the two diagonal paths keep the previous row in a path-row
RAM (class 3) built from one-port SRAM macros banked by pixel parity, and read
each word a few pixels before it is used.

The unit is split into ``asg_sgm`` (slot sequence, pipeline registers, cost
minimum, sums, output register), ``asg_sgm_hpath`` (horizontal path and its
minimum), ``asg_sgm_rpath`` (one RAM path, three instances), ``asg_sgm_p2``
(adaptive P2, four instances), ``asg_sgm_lr`` (the lane update shared by all
paths), ``asg_sgm_min`` (a minimum tree of a given number of levels) and
``asg_sgm_pick`` (the smallest of a few values by one level of all-pairs
compares, the first of equal ones winning).

Every all-pairs minimum of the unit is an ``asg_sgm_pick``: the four-way steps
of the trees, the last Q level of the horizontal path and the pixel minimum of
each RAM path. A minimum tree takes two levels at once as a minimum of four
values, which is about half as deep as two levels of compare and select. The lane update is split over two stages. Stage 3 takes the smallest
of the three neighbour terms A (Lr', Lr'(d-1) + P1, Lr'(d+1) + P1) by three
compares side by side, adds C to every term beside them, and registers A and
C + A. Because C + min(A, M' + P2') - M' is C + P2' wherever M' + P2' wins,
stage 4 forms both C + A - M' and C + P2' beside the compare of A with
M' + P2', which only selects between them. Where such a choice picks one of
several sums, the sums are combined by AND-OR under one-hot selects rather
than by a multiplexer. Synthesis otherwise shares one adder behind the
multiplexer, which puts the adder after the compare.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - par_width, par_height, par_ndisp
     - in
     - 16, 16, 8
     - job size and D, sampled on job_start
   * - par_p1, par_p2, par_shift
     - in
     - 8, 8, 4
     - penalties and gradient shift, sampled on job_start
   * - s_cost_*
     - in
     - 7 LANES + 48 + 5
     - costs, gradients, flag, first, last, eol, eof
   * - m_sum_*
     - out
     - 10 LANES + 5
     - path sums, flag, first, last, eol, eof
   * - ecc_corr_cnt, ecc_uncorr_cnt
     - out
     - 4, 4
     - path-row reads completed in the previous cycle with that SECDED outcome
       (0 to 3), registered

The input markers are not used by the logic, which counts groups, columns and
rows from the job parameters. The bound checker compares them with its count.
The output flag of every group of a pixel is the input flag ORed with an
uncorrectable path-row read at that pixel.

Slot schedule
-------------

The unit advances in slots. A pixel takes P = max(G, 2) slots, where
G = D / LANES: one per group, and at G = 1 one bubble that takes no input. A
row takes W' = W + (W mod 2) pixel positions, so a row of odd width ends with
one empty pixel (P slots, no input, no RAM access). Bubbles and empty pixels
travel down the pipeline like groups, so the column parity seen by the RAM
stage never changes from row to row.

The pipeline has five stages and an output register. A stall freezes the
five stages together, while the output register can still hand over the group
it holds, so ``m_sum_valid`` never falls before its transfer. ``advance`` is high when the output register is empty or
taken this cycle, and the slot at the entry either takes no input or finds
``s_cost_valid`` high. ``s_cost_ready`` is high for a slot that takes input
while the output register can move, so it does not depend on
``s_cost_valid``. After the last slot of the frame the entry issues empty
slots until job_clear, which drains the pipeline.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work on the group held in that stage's registers
   * - 1
     - gradient shift and reciprocal lookup (four paths), cost minimum
       levels 1 and 2
   * - 2
     - P2 times reciprocal, rest of the cost minimum, previous-pixel word of
       the horizontal path and Lr' + P1 of its lanes, previous-row word and
       upper neighbour lane from the read-ahead buffer of each RAM path
   * - 3
     - P2' = max(P1, quotient), Q terms, two tree levels and the neighbour
       terms A of the horizontal path, C + P1 of its lanes, A of every lane
       of each RAM path
   * - 4
     - Lr of the four paths from A, rest of the Q tree, running Q and Cmin,
       M(x) at the last group
   * - 4 to 5
     - bank, address and enable of the path-row write and read of the next
       slot, registered
   * - 5
     - four-path sum into the output register, path-row write, path-row read
       ahead

Without stalls, the sums of a group are presented on ``m_sum`` five cycles
after the cycle in which the group was accepted.

Adaptive P2
-----------

P2' = max(P1, P2 / (1 + (g >> shift))) comes from a constant table of
R(t) = ceil(2^14 / (t + 1)) for t = 0 to 127 and one 7 x 15 bit multiply,
P2 / (1 + t) = (P2 R(t)) >> 14. The shifted gradient is clamped to t = 127
first, where the quotient is already 0 because P2 is at most 127. The product
is exact for every P2 up to 127 and every divisor up to 128 (checked
exhaustively when the table was chosen). A gradient of zero gives P2' =
max(P1, P2).

Horizontal path
---------------

The previous pixel's Lr is held as G words of LANES bytes. Its minimum M is
carried without a pass over the groups:

.. code-block:: text

   A(x, d) = min(Lr(x-1, d), Lr(x-1, d-1) + P1, Lr(x-1, d+1) + P1)
   Q(x)    = min over d of C(x, d) + A(x, d)
   M(x)    = min(Q(x) - M(x-1), min over d of C(x, d) + P2'(x))

M(0) is the minimum cost of pixel 0, where the path restarts.

Stage 2 reads the word of group g of the previous pixel into a register,
together with Lr' + P1 of every lane, so that stage 3 compares and adds sums
that are already formed. At P = 2 that word is the one stage 4 writes in the
same cycle, so it is taken from the update instead. For this the update forms
Lr + P1 of every lane beside Lr, from C + P1 (registered in stage 3),
C + A + P1 - M' and C + P1 + P2', so that the bypass adds no adder to the
loop. Stage 3 forms the Q terms of group g from registers
in the cycle in which stage 4 updates group g - 1, together with A of every
lane, and stage 4 finishes the tree in the cycle of the update of group g. The top lane of group g needs lane 0 of group g + 1 of the previous
pixel. At G = 2 that lane of group 1 is written by stage 4 only at the end of
the cycle in which stage 3 handles group 0, so lane LANES - 1 of every group
below the last is deferred and enters the Q terms of the next group, together
with that group's own lanes 0 to LANES - 2 (LANES + 1 terms). The last group
also takes its own top lane, which has no upper neighbour. For the same
reason A of the top lane is registered without its upper neighbour. Stage 4
takes U + P1 from the stage 3 sums register, where U is lane 0 of the next
group, and compares it with A and with M' + P2'. At two groups U is the
update of the cycle before, so this compare and select is the one-cycle loop
of the path. At the last group
stage 4 forms M(x) from the running Q, the running cost minimum and P2'(x),
in time for group 0 of pixel x + 1. With the deferral, the horizontal loop
closes at one group per cycle for every G of 2 or more, and with the bubble
at G = 1.

At G = 2 this stage 4 work is the loop of the unit, so it is laid out flat:

- the tree entries of the group and the running Q (from group 1 up) meet in
  one level of all-pairs compares;
- Cmin + P2' is formed from registers for both cost minimum candidates
  before the compare of the cost minima has settled;
- Q - M' of every candidate is compared with Cmin + P2', so that M' passes
  one subtraction and one compare on its way to M(x).

The compare also requires Q to be at least M', so a wrapped difference
Q - M' never wins.

Path-row RAM
------------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - class
     - 3, path rows
   * - instances
     - six ``asg_ram_1p``: paths up, upper left and upper right, banks 0 and 1
   * - depth, width
     - MAX_WIDTH / 2 x MAX_G words (4,096), 8 LANES data bits (128) plus
       SECDED
   * - word
     - Lr of one path, one group and one pixel, lane l in bits 8l + 7 to 8l
   * - bank, address
     - bank x mod 2, address (x >> 1) MAX_G + g, x the column of the pixel
       whose Lr the word holds

Stage 5 writes the Lr of every group of rows 0 to H - 2 (the last row is
never read). In the same cycle, each RAM path reads the word of group g of
column a for the pixel k pixel positions ahead of the pixel being written,
counted in positions of W' per row, where a is that pixel's previous column
on the path (x for up, x - 1 for upper left, x + 1 for upper right). The
read is made only when that pixel exists and its previous pixel lies inside
the image. Read and write of one cycle then fall in opposite banks, because
k plus the column offset is odd. Both accesses are worked out from the stage 4
slot and registered, so stage 5 only gates them with ``advance``.

.. list-table::
   :header-rows: 1

   * - Path
     - k, G of 4 or more
     - k, G of 3 or less
   * - up
     - 3 (G of 3 or more)
     - 5 (G of 2 or less)
   * - upper left, upper right
     - 2
     - 4

The last word of pixel x is requested at stage 5 of slot (x - k, G - 1). It
returns two cycles later, its lane minimum is taken in the next cycle and the
pixel minimum M' is in the head register one cycle after that, while stage 4
of group 0 of pixel x needs it. That gives the condition k P >= G + 4. The
word window is selected in stage 2 and registered, stage 3 forms A of every
lane from it and registers A, and stage 4 finishes the update from A, M' and
P2'. A word and its upper neighbour must then be back by stage 2, which needs
k P >= 7. Two pixels ahead fail this for G = 2 and 3, and three for G = 1 and
2, so the diagonals read four and the vertical path five pixels ahead there. The read of a
word always comes before the write of the same address in the row, because
the written pixel lies behind the read one.

Every word returns into the path's read-ahead buffer whatever the stalls, so
no read is repeated. The buffer holds at most (k + 1) P - 3 words, and its
size is max(4 MAX_G, 12) for up and max(3 MAX_G, 16) for the diagonals,
rounded up to a power of two so that the window index is always in range. A stall cannot overrun the buffer because reads are issued only on
advancing cycles. A small queue of eight entries holds M' and the error bit
of each pixel. The lanes of each returned word are reduced to four, which
meet the running minimum of the pixel in one level of all-pairs compares.
A read still in flight at job_clear is dropped by its tag.

SECDED
------

Each word written in row y is read exactly once, in row y + 1, by the pixel
whose previous pixel it holds, except the words of column W - 1 for the upper
left path and column 0 for the upper right path, which are never read. Every
read is counted once in ``ecc_corr_cnt`` or ``ecc_uncorr_cnt``. An
uncorrectable word restarts that path at that pixel (Lr = C for all groups,
and that pixel's flag is set), whatever the group of the failing word. A flip
armed on column a, group g, to land after n writes is therefore seen by row n
and restarts the path at pixel (a - offset, n).

Verification
------------

The unit testbench (``dv/unit/asg_sgm``) drives random costs and gradients
(a quarter of the gradients zero) with random input gaps and output
back-pressure, and compares every sum, flag and marker against a model in the
testbench that runs the four recurrences straight from the specification,
per pixel and for all d at once. The jobs cover widths 64, 65 and 333, D of 2, 3,
4 and MAX_DISP / LANES groups, one group with its bubble, P2 below P1, the
largest penalties, a directed case at D = 2 LANES whose minima lie at the
boundary between groups 0 and 1, a job clear in mid-frame followed by a
clean job, and SECDED injection into all six banks with the counts checked.
Three jobs measure the rate with no gap and no back-pressure and fail above
G cycles per pixel (two at G = 1) plus the pipeline fill. A job larger than
the build is cut to MAX_WIDTH, keeping the parity of the width.

The bound checkers hold the output handshake, the input markers, Lr at most
254 on every path, the horizontal M against the minimum of the Lr written,
each RAM path's M' against the minimum of the previous row's Lr, one access
per bank and cycle, reads only on advancing cycles, and the read-ahead
buffers neither overrunning nor being read before the data has returned,
with the window index of each read inside the words held. The head register
of each minimum queue must equal the oldest queued minimum and error bit
whenever the queue holds one. It is loaded from the read pointer of the
cycle before, so in the first cycle after a job clear, with the queue empty,
it still holds the old job's head. No update reads it then.

.. list-table::
   :header-rows: 1

   * - Build
     - Result
   * - default build, seeds 1 to 3 (``dv/run_units.py asg_sgm``)
     - pass
   * - LANES 8 and 32 at MAX_DISP 128, MAX_DISP 96, MAX_WIDTH 256 with
       MAX_DISP 64, proof size (MAX_DISP 8, LANES 4) at MAX_WIDTH 16 and 64,
       one seed each
     - pass
   * - rate at G = 2, 8 and 1 (64 x 4 pixels, first input to last output)
     - 2.02, 8.02 and 2.02 cycles per pixel

Synthesis
---------

The unit alone (default build: MAX_WIDTH 1024, MAX_DISP 128, LANES 16) was
synthesized with ``make synth-unit UNIT=asg_sgm`` at the slow corner (1.08 V,
125 C) at 96 MHz (10.417 ns), with the SRAM macros' slow models and 40% of
the period at every port. The penalties, the shift and the last column and
row of the job are registered on job_start, so no port reaches the update
logic in the same cycle.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 114,568, of them 18,688 registers and 48 SRAM macros
   * - area
     - 15.52 mm2, of it 13.71 mm2 of macros
   * - setup slack, estimate
     - +0.032 ns, met, from ``rst_n`` to a path-row RAM read register
   * - setup slack, plain netlist timing
     - -2.543 ns, from P2 through the multiply of the adaptive P2 of the
       horizontal path to ``quotient_reg``

The two slacks are explained in the synthesis notes. In plain netlist timing
the four P2 multiplies (``quotient_reg``, -2.54 to -1.55 ns) are the only
groups below zero. The update and minimum logic of the paths is above zero:
M(x) of the horizontal path (``path_min_reg``, +0.08 ns), C + A of the
diagonal paths (``near_cost_reg``, +0.16 ns) and the stage 3 Q terms of the
horizontal path (``q1_reg``, +0.20 ns). The synthesis trades spare time for
area, so the estimate stays close to zero whenever the clock is met, and a
path with time to spare by the estimate can be built slower than it needs.
The multiplies show this most. Their logic is the same as in earlier runs in
which they stood at -0.8 ns, and in the whole engine (``make synth``) they
are at +0.32 ns or above. Small changes elsewhere in the unit move these
figures by up to two nanoseconds. About 12,000 of the registers are the three
read-ahead buffers, and 1,024 hold the horizontal path's previous pixel.

In the whole engine (``make synth``, same build and corner) the worst group
of the unit is M(x) of the horizontal path at -0.77 ns, and the Q terms are at
-0.08 ns. Every other group of the unit is above +0.3 ns, among them the
per-pixel loop of the horizontal path from M' to the stored word (+1.80 ns).
