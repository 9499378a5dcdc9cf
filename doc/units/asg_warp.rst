asg_warp
========

asg_warp turns the warp grid into one source coordinate per output pixel for
each camera. It fetches the grid rows from memory through its read client,
keeps three of them as a ring in a SECDED RAM, and interpolates the four 12.4
fields of every pixel in raster order, vertically once per grid column and
output row and horizontally once per pixel. The left fields go to the left
coordinate stream and the right fields to the right one, which feed the cache
mode of the two asg_rcache instances.

The unit is split into ``asg_warp`` (row requests, response landing, grid
ring, column reads and the vertical step) and ``asg_warp_interp`` (column
window, horizontal step and the two output queues).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - par_grid_addr, par_grid_stride, par_width, par_height
     - in
     - 32, 16, 16, 16
     - grid base and row stride, image size, stable from job_start
   * - m_req_valid, m_req_ready, m_req_addr, m_req_bytes
     - out, in, out, out
     - 1, 1, 32, 13
     - one request per grid row, 8 NX bytes
   * - s_rsp_valid, s_rsp_data, s_rsp_last
     - in
     - 1, 64, 1
     - packed response words, one node each, no ready
   * - m_rsp_credit
     - out
     - 1
     - one response word written to the ring
   * - m_coord_l_*
     - out
     - 16 + 16 + 3
     - left ``sx``, ``sy`` (signed 12.4), ``poison``, ``eol``, ``eof``, with ``ready`` in
   * - m_coord_r_*
     - out
     - 16 + 16 + 3
     - right fields, same format, own ``ready``
   * - ecc_corr_cnt, ecc_uncorr_cnt
     - out
     - 4, 4
     - ring reads with that SECDED outcome (0 or 1), registered one cycle after the decoder of the RAM wrapper

The grid stride and the last row number are copied at ``job_start``, so the
row address and read position adders start from registers. The address of
the next grid row is formed a cycle ahead, so the request ready only selects
it. The parameters
hold from ``job_start`` to the end of the job.

MAX_WIDTH (default 1024) sets the ring size through MAX_NX = ceil((MAX_WIDTH -
1) / 16) + 1, which is 65 in the default build and 2 in the proof build. The
unit runs only while its gated clock runs, so a job without rectify never
starts it.

Grid rows
---------

A grid row holds NX = ceil((W - 1) / 16) + 1 nodes, and the job has NY =
ceil((H - 1) / 16) + 1 rows. Row r is requested at ``par_grid_addr + r
par_grid_stride`` with 8 NX bytes (at most 520), in order from r = 0. Row r
lives in ring slot r mod 3, so it is requested as soon as the column reads
have left band r - 3, the last band that used the slot's previous row. The
three rows at job start go out back to back. After that, row b + 2 is fetched
while band b (output rows 16b to 16b + 15) is produced, so it has a whole band
to arrive before band b + 1 needs it.

Response words are registered and written to the ring in the next cycle, and
the credit is returned with the write. A write always wins the RAM port, so
no word ever waits and the credit pulse follows its word by one cycle. Reads
wait for the write, and the column queue hides these gaps. A row counts as
landed at the write of the word that carried ``rsp_last``.

Grid ring RAM
-------------

The ring is one ``asg_ram_1p`` of 3 MAX_NX words of 64 data bits and 8 check
bits, RAM class 4 (grid rows). In the default build it holds 195 words (14,040
stored bits), so it maps to an SRAM macro. At MAX_WIDTH 256 it holds 51 words
and is made of flops.

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - word layout
     - one node as in memory: [15:0] left x, [31:16] left y, [47:32] right x, [63:48] right y
   * - address
     - node (i, j) at (j mod 3) MAX_NX + i
   * - writes
     - every node of every row once, in arrival order, in the cycle after its response word
   * - reads
     - per output row y (j = y >> 4, fy = y & 15), columns i = 0 to NX - 1 in order, node (i, j) and then, when fy is not 0, node (i, j + 1)
   * - read condition
     - no write in the cycle, the rows used have landed, and the column queue has room

Each node is read once per output row in which it carries a nonzero weight,
and never otherwise. Node (i, j) is therefore read once for every output row
y < H with y >> 4 = j, and once for every row with y >> 4 = j - 1 and fy not
0. A node in row NY - 1 is never read as node (i, j + 1) of a row with fy = 0,
so nothing past the grid is read. The read of a word always follows its
write, because a row is read only once it has landed, and a slot is only
rewritten after its last read has been issued.

An error injected into a stored node is seen by all of these reads. For
example, a double error in node (4, 2) of a 65 x 40 job gives 23
uncorrectable reads (output rows 17 to 39). A flip armed with ``arm_flip`` for
node (i, j) targets address (j mod 3) MAX_NX + i and write j / 3 + 1 of that
address.

Interpolation
-------------

The column reader produces, for each grid column i of output row y, the
vertical sums of the four fields

.. code-block:: text

   V(i) = 16 N(i, j) + (N(i, j+1) - N(i, j)) fy

which equals N(i, j) (16 - fy) + N(i, j+1) fy and fits 20 signed bits.
With fy = 0, node (i, j + 1) is not read and its term is zero. The sum is
formed in three stages:

- when the lower node leaves the decoder, it is registered together with
  the held upper node (``vs_upper_reg``, ``vs_lower_reg``); with fy = 0 the
  single node read is registered as both;
- the next cycle forms the difference D = N(i, j+1) - N(i, j) and registers
  its products by the two halves of fy, D fy[1:0] (``sum_low_reg``) and
  D fy[3:2] (``sum_high_reg``);
- the cycle after adds 16 N(i, j) + 8, the low product and four times the
  high product, and writes the sum to the column queue.

The multiplier is split between the last two stages in this way, so the
fan-out of fy stays in the middle stage and the queue is written through a
sum of three operands.

The queue holds V(i) + 8 rather than V(i), because
16 (V(i) + 8) = 16 V(i) + 128 puts the rounding constant of the horizontal
step into the column at no cost.

The column queue has five entries: a head register that feeds the horizontal
stage and a four-entry FIFO behind it. A sum goes straight into the head
register when the FIFO is empty and the head is free or being taken, and
into the FIFO otherwise. The head is refilled from the FIFO in the cycle it
is taken, so the queue behaves as a five-entry queue whose head is visible
in the cycle after the push, and nothing is read from it twice. The
horizontal stage therefore starts from a flop and not from the read
multiplexer of the FIFO. A column takes its queue entry with its first read,
so the queue never overflows.

The third stage of the vertical step costs one cycle of read latency
wherever the queue runs empty. With four entries and the head taken from
the FIFO read multiplexer, TOP-RCT-06 took 226,217 cycles (225,699 before
the third stage). With the head register and five entries it takes 225,397
cycles.

The horizontal stage holds column i as the left column and column i + 1 as
the right one and forms, per pixel and field,

.. code-block:: text

   s = (16 V(i) + (V(i+1) - V(i)) fx + 128) >> 8

which is the formula of the specification. The step (V(i+1) - V(i)) fx is
not multiplied. A step register holds it for the pixel to be issued: 0 at
fx = 0, the difference at fx = 1, and one difference more at every pixel
after that. The difference is registered when the right column is loaded,
and a right column that arrives while the pixel at fx = 1 waits sets the
step itself. The output queues are written from the step register and the
left column through one adder. The value is the same integer as the product,
so the coordinates stay bit-exact.

The right column is needed only from fx = 1. At fx = 15 the right column
becomes the left one and the next column is loaded behind it. The last column
of a row never loads a right neighbour, so a row takes exactly NX columns
from the queue. At the end of a row the window is emptied and the next row's
first two columns load in the next two cycles, which are the cycles of pixels
0 and 1, so rows follow back to back.

The window decides on the last pixel of a row from a register. With every
issued pixel it compares x with W - 2, which is kept from ``job_start`` next
to W - 1, so the flag is set for the pixel that follows. This keeps the
11-bit compare off the load enables of the window and the step register.

A pixel is issued when both output queues (four coordinates each) have room.
Each stream pops its own queue, so the two streams can drift apart by up to
four coordinates. With both streams ready, one coordinate per stream leaves
per cycle.

Uncorrectable nodes
-------------------

A read with an uncorrectable error gives a node of zero, and the column it
belongs to carries poison. A pixel is poisoned when its left column is
poisoned, or when fx is not 0 and its right column is poisoned. These are
exactly the pixels interpolated from the node with a nonzero weight. Poison
goes to both streams, and the coordinates are computed with the zero node. A
corrected read only counts.

Job control
-----------

``job_start`` latches NX and NY and starts the requests. ``job_clear``
returns all control state to its reset value, and the read tags carry their own
valid bit so that a ring read still in flight at the clear lands nowhere. The
clear comes only after asg_rd has drained, so no response arrives after it.

Stripe passes
-------------

A pass of a stripe job is a job of its own for the unit, started by
``job_start`` after a ``job_clear`` (the engine's unit_clear). ``par_width``
is the pass width e - a, and ``par_grid_addr`` is GRID_ADDR + a / 2, the
address of node a / 16 of grid row 0, with the job's grid stride. Each grid
row request therefore reads the NX(e - a) nodes of the pass, and node i of
the pass is node a / 16 + i of the job. Since a is a multiple of 16, the
fraction fx of pass pixel x is that of job pixel a + x. The nodes hold
absolute source coordinates, which the unit passes on unchanged.

Nothing in the unit changes for stripe mode. Node indices, the ring and the
pixel position count the pass only and stay sized by MAX_WIDTH. No field
holds a source column or a byte offset within a row: the coordinates are the
16-bit fields of the nodes, the vertical sums 20 bits and the horizontal
sums 24 bits, which cover the whole signed 12.4 range, and row addresses are
32 bits. A grid row of a pass can cross a 4 KiB boundary, which asg_rd
splits like any other.

Verification
------------

The unit testbench (``dv/unit/asg_warp``) drives asg_warp with a behavioural
read client. It splits each request into bursts at 16 words and 4 KiB, issues
a burst only when the credit covers it, returns words after a set latency
with random gaps, and checks every request address and length and the credit
count. Every coordinate on both streams is compared with a behavioural model
of the formula in the testbench, including poison, ``eol`` and ``eof``. The
model stops the test if it ever needs a node outside the grid.

.. list-table::
   :header-rows: 1

   * - Run
     - Settings
     - Checks
   * - random grid
     - W 64, 65, 333, 1024 by H 8, 17, 40, latency 1 to 24, 30 % response gaps, 70 % request ready, random ready per stream
     - every coordinate, request count, credit returned, no SECDED event
   * - skewed streams
     - identity grid with the right stream 20 % ready, smooth grid with the left stream 15 % ready
     - every coordinate
   * - throughput
     - both streams always ready, no gaps, latency 100 (64 x 40, 1024 x 40, 333 x 40, 65 x 100), 200 (64 x 100, 1024 x 40) and 1 (1024 x 40, 64 x 40, rows landing back to back)
     - no cycle without a coordinate from output row 2 on, total cycles at most W H plus the landing time of grid row 0
   * - SECDED
     - single flip in node (7, 1) of 333 x 40, double flip in node (4, 2) of 65 x 40 and in node (10, 3) of 1024 x 40 (after the ring wraps)
     - corrected or uncorrectable count equal to the reads of the node, poison exactly on the pixels that use it
   * - job_clear
     - clear in the middle of 1024 x 40 and 64 x 17 jobs after the reads drain, then a full job
     - no output or request after the clear, next job exact
   * - stripe passes
     - passes [704, 1728), [1408, 2033) and [896, 1536) of a 2033-pixel job's grid (identity and random nodes, a double flip in the last), started at GRID_ADDR + a / 2
     - every coordinate and request as above

Built with MAX_WIDTH below 1024 (``-GMAX_WIDTH``, run at 16 and 256), the
testbench runs the random, throughput, SECDED and clear jobs at its smallest
width (16 or 64) and at MAX_WIDTH, with heights 8, 17 and 40, and from 256
on the last pass [1792, 2033) of a 2033-pixel job.

In the throughput runs the first coordinate left 125 cycles after job_start
at width 64 and 564 cycles at width 1024 with 100-cycle latency, which is the
time to land grid row 0. From then on the runs took W H cycles, plus 33
cycles at 1024 x 40 with 200-cycle latency and 1 cycle at 1024 x 40 with
latency 1, both before output row 2 while grid row 1 was still landing. That gives 1.014 cycles per pixel at
1024 x 40 and 1.049 at 64 x 40. With a two-row ring (rows requested one band
later) the 64 x 100 run at 200-cycle latency loses 534 cycles at the band
changes, which the throughput check reports.

The bound checker ``asg_warp_sva`` covers the request, response and both
coordinate handshakes, the request length, the credit bound of 16 words, the
``rsp_last`` position, one RAM access per cycle, the column queue bound, the
three-row ring bound, the order of the queue head (the head register is
never empty while the FIFO holds a sum), the ``eol`` and ``eof`` markers of
both streams and their drift. A checker bound to ``asg_warp_interp``
compares the step register of every issued pixel with (V(i+1) - V(i)) fx,
and the last pixel flag with the compare of x and W - 1 in every cycle.

A unit synthesis of the default build at the slow corner (1.08 V, 125 C,
``make synth-unit UNIT=asg_warp``), with the project constraints and the two
SRAM macros of the ring, gave 11,375 cells including 1,599 flops. It met
the 96 MHz clock by the synthesis estimate with 0.131 ns to spare. With ideal
clocks the worst path was the weighted upper node of the vertical step
(-0.150 ns), and the coordinate queues had 4.3 ns of slack.

With the last pixel of a row registered, the same run gives 11,456 cells
including 1,610 flops, 0.196 ns by the estimate and 0.483 ns with ideal
clocks, on the grid row count of the read side. The step and difference
registers of the horizontal step have 0.536 ns and 0.657 ns (0.423 ns and
0.319 ns before), and the weighted upper node 0.754 ns. That path was not
changed and moved with the mapping of the rest of the unit. Before the cuts
the estimate was 0.113 ns, and the ideal clock figures were -1.293 ns for
the read position (from the height input), -1.242 ns for the coordinate
queues and -1.053 ns for the row address.

With the vertical step in three stages, the same run gives 11,022 cells
including 1,725 flops and 0.108 ns by the estimate. The upper node
(``vs_upper_reg``) now has 4.64 ns of slack with ideal clocks, from the
decoder of the ring, against 0.754 ns through the weighted product before.
The difference stage has 4.40 ns, and the product into the column queue
0.903 ns (0.963 ns before). The worst ideal clock path is now the output
row count (``rd_y_reg``, -0.445 ns), where synthesis folds ``job_start``,
with its input delay, into the carry chain of the incrementer. The same
register had 0.483 ns in the run before from its own low bits, and its
logic was not changed.

In one whole-engine run at the default build (``make synth``, whose ideal
clock figures vary by about 1 ns between runs), the horizontal step reached
-1.40 ns for the difference and -1.06 ns for the step register, against
-1.92 ns and -1.90 ns from x in the run before, and now start at the column
queue. The weighted upper node gave -1.13 ns.

With the three-stage vertical step the horizontal step became the worst
warp group of ``make synth`` (-1.535 ns for the step register and -1.445 ns
for the difference, both from the read pointer of the column queue), so the
queue got its head register. The unit run then gives 11,435 cells including
1,806 flops and 0.011 ns by the estimate, on the response landing column
from ``rst_n``, whose logic was not changed. With ideal clocks the step and
difference registers have 1.664 ns and 1.858 ns (-0.045 ns and 0.088 ns
before), now on the room of the coordinate queues, and the worst path of the
unit has 0.166 ns. The product into the column queue has 0.620 ns, the same
into the FIFO and into the head register. In the whole-engine run the
difference register has 1.177 ns and the step register -0.518 ns (from the
difference register through the step adder). The worst warp path there is
now the product into the column queue, at -1.035 ns. No layout of the unit
was run.

The product by fy was then moved out of the stage that writes the queue, as
the two half products above. The unit run gives 11,652 cells including
1,900 flops and 0.513 ns by the estimate, on ``rst_n`` into the width
register of the horizontal step. With ideal clocks the worst path of the
unit has 0.174 ns, also from ``rst_n``. The vertical step has 2.87 ns into
the half products, 3.31 ns into the head register and 3.47 ns into the FIFO
(0.620 ns and 0.619 ns before). The worst path into the column queue is now
its pop, from the pixel position of the horizontal step through the write
enables of the FIFO, at 1.16 ns (1.39 ns before). In the same change the
row increment (``rd_y_plus_reg``) is registered apart from the read enable.
Without it, synthesis folded the enable into the carry chain of the
incrementer, and the read position reached -0.827 ns with this vertical
step. It now has 1.87 ns. The cycle count of TOP-RCT-06 is unchanged at
226,355. No whole-engine run or layout was made with this change.
