asg_cost
========

asg_cost turns the left and right census descriptor streams into the group
stream of matching costs. It takes one left and one right descriptor of the
same column together, keeps four descriptor lines per camera in SECDED RAMs,
and always works five rows deep. The costs of output row y are formed while
input row y + 2 arrives, and output pixel x is emitted two columns after input
column x, for every window size. The row latency therefore never depends on
the window, and the bottom rows are replicated by two flush rows at the end of
the frame.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - par_width, par_height, par_ndisp, par_window
     - in
     - 16, 16, 8, 3
     - job size, D and window, sampled on job_start
   * - s_dl_*
     - in
     - 62 + 48 + 3
     - left descriptors with gradients, poison, eol, eof
   * - s_dr_*
     - in
     - 62 + 3
     - right descriptors with poison, eol, eof
   * - m_cost_*
     - out
     - 7 LANES + 48 + 5
     - costs of one group, gradients, flag, first, last, eol, eof
   * - ecc_corr_cnt, ecc_uncorr_cnt
     - out
     - 4, 4
     - line reads that completed in the previous cycle with that SECDED outcome,
       registered

``s_dl_ready`` and ``s_dr_ready`` are each qualified by the other stream's
valid, so a left and a right descriptor always transfer in the same cycle.
The input markers are not used by the logic, because the unit counts columns
and rows from the job size. The bound checker compares them with the count.
On the cost stream, ``eol`` and ``eof`` are set on the last group of the last
pixel of a row or of the frame. The gradients and the flag are repeated on
every group of a pixel.

Slots
-----

The unit is organised around slots. A slot is one column of the input
raster, of the two flush rows or of the two tail columns that end the frame.
Slot (yin, c) forms the vertical sums of output row yin - 2 at column c and
emits output pixel c - 2 of that row. In its first two columns it emits the
last two pixels of the previous output row instead.

.. list-table::
   :header-rows: 1

   * - Slot
     - Consumes input
     - Vertical sums
     - Emits
   * - rows 0 and 1
     - yes
     - no
     - nothing
   * - row 2, columns 0 and 1
     - yes
     - row 0
     - nothing
   * - rows 2 to H - 1, other columns
     - yes
     - row yin - 2
     - yes
   * - flush rows H and H + 1
     - no
     - rows H - 2 and H - 1
     - yes
   * - two tail slots
     - no
     - no
     - pixels W - 2 and W - 1 of row H - 1

The slot sequencer issues a slot when the input pair is there (for slots that
consume input) and when the slot FIFO has room for it, counting the slots whose
line reads are still in flight. Slots with no output skip the FIFO and run at
one per cycle. Every other slot becomes a FIFO entry two cycles after its line
reads, and the group pipeline takes G cycles per entry. The sequencer itself
only forms the emitted pixel number of a slot. Its tap indices and right flag
range are formed from that number in the next cycle, while the line reads are
in flight, and join the entry with it.

The row flags of the sequencer (whether the slot consumes input, and which
window rows lie past the last row) are registers loaded from the next row
count, so the ready outputs depend on ``height_m1`` only through a register.
The read decode takes its window rows from ``radius`` a cycle late. No slot of
the first two rows of a job reads a line, so the delay never reaches a read.

Descriptor lines
----------------

Each camera has four line RAMs of class 2 (descriptor lines), one per line,
with MAX_WIDTH words. Line k holds the row r with r mod 4 = k, at the word
address of the column.

.. list-table::
   :header-rows: 1

   * - RAM
     - Word
     - Layout
   * - left line k
     - 111 bits
     - [61:0] descriptor, [62] poison, [110:63] gradients
   * - right line k
     - 63 bits
     - [61:0] descriptor, [62] poison

The five window rows of output row y are clamp(y + v, 0, H - 1) for v = -2 to
2. In a row that consumes input, the row y + 2 is the live descriptor, and the
other rows are read from the line of their row number. A slot reads each line
that holds at least one row inside the job's window exactly once, in the cycle
it is issued, and never reads a line for a row outside the window. The window
1 reads one line per camera and slot, the window 3 two or three, the window 5
up to four. Flush rows take all rows from the lines.

The live descriptor pair is written to line yin mod 4 at address c in the
cycle after its slot is issued. That line holds row yin - 4, which the window
5 reads in the slot itself, so the read always comes first. With one-port
RAMs, a slot that must read the line being written waits one cycle, which
limits the window 5 to one slot per two cycles. That rate equals the group
rate at G = 2, so it costs nothing while the input keeps up. Builds in which
G can be 1 (LANES = MIN_DISP, for example 32 lanes) use two-port RAMs, where
the read of slot c + 1 and the write of slot c go to different addresses.

A read with an uncorrectable error gives an all-zero descriptor with its
poison bit set, and all-zero gradients. Its flag then follows the poison rule
below. The RAM word is left as it is, so every later read of it counts again.
Each line read is counted in ``ecc_corr_cnt`` or ``ecc_uncorr_cnt`` one
cycle after its data returns. The count registers load on every edge of the
unit clock, the ``job_clear`` cycle included, so a read that completes as the
job is cleared is still counted. They have no reset, and asg_pwr takes them
only in a cycle whose previous edge reached the unit.

Right-descriptor window
-----------------------

The group g of column c needs the right descriptors of columns c - g LANES -
l, l = 0 to LANES - 1, in every row of the window, so the window holds the
last D columns. Column c is stored in bank c mod LANES at bank row
(c / LANES) mod G, and it is written when its slot enters the group stage, in
the same edge that retires the last group of the previous slot, which was the
last reader of column c - D. Lane l always reads bank (c - l) mod LANES.
Banks up to c mod LANES take bank row (c / LANES - g) mod G and the others the
bank row before it, so each bank selects between two bank rows, and the
rotation from banks to lanes is applied to the 9-bit vertical sums instead of
to the descriptors. The two bank rows of the next group are formed as it
loads: c / LANES mod G and the row before it for the first group of a slot,
and for each later group the lower row of the previous group and the row
before that, modulo G. Only the lower row is kept in a register, so no
subtraction is needed. The window decodes the choice of every bank into a
one-hot select of LANES x G bits in the same edge, and copies the row enables
per bank beside it, so the read multiplexer and the row isolation start from
registers. The select and the stepped row load only with a valid group. The
bound checker compares the select and the stepped row with the subtraction in
every cycle with a group in the stage.

Every entry row (62 bits of one column in one window row) has its own
``asg_clock_gate``, enabled only for the write of that column in a row of the
job's window. Per pixel, one column is clocked, in one, three or five rows.
Bank rows from G up and rows outside the window get no clock edge at all, and
rows outside the window are forced to zero before the XOR, so their popcount
trees do not switch. The switching per pixel therefore follows D and the
window height. The vertical sums kept for the horizontal sums are gated in the
same way, per group and history depth.

The window is built from flops: MAX_DISP x 5 x 62 bits (19,840 at 64
disparities and 39,680 at 128) behind MAX_DISP x 5 clock gates. A RAM cannot
serve it. Every group cycle reads LANES different columns in five rows, so a
RAM would need LANES banks read in every cycle, each only MAX_DISP / LANES
words deep (8 words of 310 bits in the default build). Such arrays are far
below the 4,096-bit macro threshold and would become flops inside the RAM
wrapper anyway. Serving the window from the line RAMs instead would read every
stored descriptor D times per row, at a higher energy per bit than a flop
read.

Group pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - group counter, window read through the registered select, XOR, 62-bit popcount per bank and row
   * - vertical
     - sum of the five rows, rotation from banks to lanes, 62 per window row where c < d, one-hot group select
   * - taps
     - group history read, tap selection over the last five columns, sums of the tap pairs at distances 1 and 2
   * - box
     - centre plus the pairs inside the window, shift, saturation to 127, 127 where d > x
   * - output
     - registered group stream

The horizontal sums use the vertical sums of the last four columns of every
group, kept per group and shifted only when that group passes. Tap u of output
pixel x reads column clamp(x + u, 0, W - 1), which is held (x + 2) -
clamp(x + u, 0, W - 1) slots back, so the edge replication costs no cycle.
The history of the current group is read through a one-hot group select,
copied per lane, which the vertical stage decodes. Only groups of emitted
pixels enter the box stage. Its pair registers load only while the pair lies
inside the window and otherwise hold their value, and a pair outside the
window adds zero. Shifts are 0, 2 and 3 for the windows 1, 3 and 5.

The unit synthesized alone at the default build (``make synth-unit
UNIT=asg_cost``, slow corner) gives the figures below. The estimate counts
placed wires. The plain figure takes wire loads from the area and is the more
pessimistic of the two. Its worst path runs from the ``par_height`` input,
with its input delay, into the job constant ``height_m1_reg``.

.. list-table::
   :header-rows: 1

   * - Cells
     - Registers
     - Setup slack, estimate
     - Setup slack, plain
     - Plain, into ``ham_reg``
     - Plain, into ``m_cost_data``
   * - 155,813
     - 51,184
     - 0.137 ns
     - -0.152 ns
     - 1.908 ns
     - 2.124 ns

Every stage after the slot FIFO advances on one enable, which is low only
while an output group waits for ``m_cost_ready``, so a stall freezes the group
pipeline as a whole. The line reads are never repeated, because a slot is
issued only with room for its FIFO entry.

Memory-error flag
-----------------

The flag of output pixel (x, y) is the OR of two parts.

- Left: the poison of the left descriptors in the window, where the poison of
  a column is the OR over the window rows. It is kept for the last five
  columns and read through the same taps as the sums.
- Right: the poison of the right descriptors used by the candidates d <= x,
  which are the columns from max(0, max(0, x - r) - min(x, D - 1)) to
  min(x + r, W - 1). The unit keeps, for each column of the current row, the
  last column with a poisoned right descriptor in the window rows, and
  compares it with the lower bound.

Poison includes the uncorrectable line reads. The gradients of pixel (x, y)
come from the left line word of the centre row, read in slot x and delayed by
two slots.

Verification
------------

The unit testbench (``dv/unit/asg_cost``) drives random left and right
descriptor frames with gradients and poison bits. Valid gaps on both inputs
and ready back-pressure are random. Its model computes every cost and flag
from the formulas of the interface specification and compares every lane, the
gradients, the flag and the four markers of every group. Expected SECDED
counts come from the model as well.

One run contains these jobs, in this order:

- seven jobs at widths 64 and 65 and heights 8 to 10, with D = 32, 2 LANES
  and MAX_DISP, each window 1, 3 and 5 at least twice, and gaps and stalls
  from none to 60 percent;
- five jobs with one double and one single flip per camera, armed through the
  behavioural RAM's ``arm_flip`` for the write of a random row, in windows 1,
  3 and 5 at D = 32 and MAX_DISP, the last at width 200 so that the window's
  bank rows also wrap at D = MAX_DISP;
- a job broken off by ``job_clear`` and one broken off by ``rst_n`` at a
  random cycle, each followed by an exact job.

The model of the flips takes the corrupted descriptor as zero and poisoned in
every output row that reads it from its line, and as intact in the one output
row that takes it live. The bound checker (``dv/sva/asg_cost_sva.sv``) checks
the handshakes, that both inputs transfer together, every input and output
marker against its own count, and that the gradients and the flag are equal
over the groups of a pixel.

.. list-table::
   :header-rows: 1

   * - Build (MAX_WIDTH 1024, MAX_DISP 128)
     - Seeds
     - Result in both simulators
     - Run time (Verilator)
   * - LANES 16
     - 1, 2, 3
     - pass
     - 5 s
   * - LANES 8
     - 1, 2, 3
     - pass
     - 9 s
   * - LANES 32 (two-port lines, G = 1 at D = 32)
     - 1, 2, 3
     - pass
     - 4 s

Both the Verilator build of the unit test (run with random initial register
values) and the four-state simulator were used. Ten one-line faults were
planted by hand in a copy of the RTL (window bank row, bank split, flag range,
flag row start, line-port conflict, uncorrectable zeroing, shift, saturation,
FIFO credit and the eol marker), and the testbench or a bound checker failed on
each one.

With no gaps and no back-pressure, a 65 x 10 frame at D = 32 and window 5
takes 1,443 cycles for 1,300 groups at 16 lanes (one-port lines) and 790
cycles for 650 groups at 32 lanes. The difference is the two input rows that
produce no output, plus the pipeline depth.
