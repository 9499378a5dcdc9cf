Ansbach-SGM architecture
========================

The engine is one pipeline in raster order of the rectified left image, from
two source images in memory to a disparity plane and a confidence plane in
memory. It runs on one clock with one synchronous reset, so there is no clock
domain crossing. What the ports show is specified in the interface
specification. This note fixes the units, the streams between them, the RAMs
and the schedules. Each unit has a short note of its own under ``doc/units/``.

.. code-block:: text

   APB4 --> asg_regs --(active parameters, job_start, job_stop, job_clear)--> every unit
              ^  counters, ends of job
   AXI AR/R <--> asg_rd <--- grid rows ------ asg_warp --(coordinates L, R)--+
                   |    <--- strips / rows -- asg_rcache L --(pixels L)--+    |
                   |    <--- strips / rows -- asg_rcache R --(pixels R)--+ <--+
                                                                         v
      asg_census L, R --(descriptors, gradients)--> asg_cost --(LANES costs)-->
      asg_sgm --(LANES path sums)--> asg_select --(disparity, margin)-->
      asg_post --(disparity, confidence)--> asg_spk --> asg_wr --> AXI AW/W/B
   asg_pwr: unit clock enables through asg_clock_gate, SECDED event routing

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - RAM in the default build
   * - asg_regs
     - APB registers, validation, queue, active parameters, job sequencing,
       completion FIFO, interrupt, counters
     - flops
   * - asg_rd
     - AXI read manager for three clients, bursts of up to 16 beats, 8 in
       flight, realignment
     - flops
   * - asg_warp
     - three grid rows as a ring, 12.4 source coordinates per output pixel
     - 3 x 65 nodes x 64 bits
   * - asg_rcache (x2)
     - 16 KiB 4-way cache of 8x8 blocks in strip lines, bilinear
       interpolation, row streaming without rectify
     - 4 banks x 512 x 64 bits
   * - asg_census (x2)
     - 9x7 census, left path gradients
     - 6 pixel lines
   * - asg_cost
     - descriptor lines, right descriptor window, Hamming and box sums
     - 4 descriptor lines per camera
   * - asg_sgm
     - four path recurrences, adaptive P2, path sums
     - 3 x 1024 x 128 bytes of path rows
   * - asg_select
     - winner, second best, uniqueness, subpixel, right disparity, left-right
       check
     - flops
   * - asg_post
     - 3x3 median, confidence byte
     - 2 disparity lines, 1 flag line
   * - asg_spk
     - speckle filter, removes small regions of the median plane, passes the
       stream through with its clock off when SPK_SIZE is 0
     - SPK_ROWS + 4 rows of pixels, links and marks, a pool of
       2 x MAX_WIDTH + 64 region records
   * - asg_wr
     - AXI write manager for both planes, 8 writes in flight
     - flops
   * - asg_pwr
     - clock enables, clock gates, SECDED event counting
     - none

The top, ``asg_top``, holds instances and wires only.

Conventions
-----------

- Every stream is a valid/ready handshake. A transfer happens on a cycle with
  both high. The payload is stable and valid stays high until the transfer.
- Every stream carries ``eol`` (last pixel of a row) and ``eof`` (last pixel of
  the job) with its last item. Units count x and y themselves from W and H and
  check the markers with assertions.
- The group streams carry one group of LANES disparities per transfer, lane l
  of group g being disparity g LANES + l, packed from bit 0 upward. ``first``
  marks group 0 and ``last`` group G - 1 of a pixel.
- ``job_clear`` is a one-cycle pulse after every job end, done or not. Every
  unit returns all job state to idle on it, exactly as on reset. Units other
  than asg_regs, asg_rd and asg_wr take ``unit_clear`` on their
  ``job_clear`` port, which also pulses between the passes of a stripe job.
  ``unit_clear`` leaves asg_regs from a register.
- The pipeline units and their RAM wrappers take their ``rst_n`` from a
  register of asg_pwr, one per unit clock, loaded with ``rst_n`` and not
  ``unit_clear``. It is low in the cycle after each cycle with ``rst_n`` low
  or ``unit_clear`` high, and the unit clocks run in that cycle. asg_regs,
  asg_pwr, asg_rd and asg_wr take the port ``rst_n``.
- Register names end in ``_reg``, their next values in ``_next``. Reset is
  synchronous and active low on ``rst_n``.
- Every count and flag that enters asg_regs or asg_pwr from another unit
  leaves that unit from a register. The unit layouts time each unit alone
  with port delays, so no path that crosses into the counters or the job
  sequence is left to the whole-engine timing.

Job control signals
-------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - job_start
     - regs
     - one-cycle pulse at the start of every pass (once in a job that is not
       a stripe job), the active parameters are stable from this cycle
   * - job_active
     - regs
     - high from job_start to job_clear
   * - job_stop
     - regs
     - high from the end of a job to job_clear, asg_rd and asg_wr issue no new
       burst
   * - job_clear
     - regs
     - one-cycle pulse, all job state returns to idle
   * - unit_clear
     - regs
     - one-cycle pulse with job_clear and after every pass but the last,
       taken as job_clear by every unit except asg_regs, asg_rd and asg_wr
   * - par_*
     - regs
     - active parameter set of the pass, stable from job_start to the next
       unit_clear
   * - wr_done
     - wr
     - every pixel of the pass written and every write answered OKAY
   * - wr_pass_done
     - wr
     - every pixel of the pass accepted, and nothing held of the pass needs
       its parameters any more; low from job_start
   * - rd_idle, wr_idle
     - rd, wr
     - no burst outstanding (and, for rd, no zero word owed to a client),
       registered from the next state so that it is exact in every cycle
   * - rd_empty
     - rd
     - rd_idle, no request or burst held in asg_rd, and every client's
       credit back at its full count, so no word is on its way to a client or
       held in one; registered from the next state
   * - rd_resp, wr_resp
     - rd, wr
     - an R beat or B was accepted this cycle
   * - rd_bus_err, rd_prot_err, wr_bus_err, wr_prot_err
     - rd, wr
     - a response of that class was accepted this cycle
   * - cache_miss_l, cache_miss_r
     - rcache
     - a strip was allocated in the cycle before
   * - wr_removed
     - wr
     - a pixel of the core columns with disparity 0xFFFF and VALID set was
       accepted, counted in CNT_SPECKLE
   * - ecc_corr_inc, ecc_uncorr_inc
     - pwr
     - per RAM class, number of reads with that outcome, one cycle after the
       read for rcache, sgm and warp and two cycles after it for census, cost,
       post and spk

The active parameter ports are ``par_left_addr``, ``par_right_addr``,
``par_grid_addr``, ``par_disp_addr``, ``par_conf_addr``, the five
``par_*_stride``, ``par_width``, ``par_height``, ``par_ndisp``, ``par_p1``,
``par_p2``, ``par_shift``, ``par_window``, ``par_thresh``, ``par_ratio``,
``par_pix12``, ``par_rectify``, ``par_spk_size`` and ``par_spk_diff``, with the
widths of the register fields, and the pass ports below.

Job sequence in asg_regs: IDLE, then LOAD (head of the queue to the active
set), RUN (job_start, then wait for wr_done, an error or an abort), DRAIN
(job_stop, wait for rd_idle and wr_idle, bounded by the drain timeout), CLEAR
(job_clear, records pushed), and back to IDLE.

Stripe passes
~~~~~~~~~~~~~

asg_regs runs a stripe job (W > MAX_WIDTH) as passes, following the pass
procedure of the interface specification, and hands every unit each pass as
a job of its own. The geometry of the next pass is computed in flops of
asg_regs while a pass runs. In the RUN state of a pass that is not the last,
``wr_pass_done`` leads to a changeover: asg_regs waits for ``rd_empty`` (unused
prefetches of the caches, bounded by the drain timeout), pulses
``unit_clear``, loads the next pass into the active set and pulses
``job_start``. ``rd_idle`` is not enough here, because a word of the last
burst can still be in the realignment registers of asg_rd, or its credit not
yet returned, when the count of outstanding bursts reaches zero; a word that
landed after ``unit_clear`` would be taken as the first word of the next
pass's first fill. In the start cycle of a later pass asg_regs ignores
``wr_done`` and ``wr_pass_done``, which may still show the pass before, and an
error or abort from the changeover on goes to DRAIN, since write bursts of the
pass before can be outstanding. asg_wr and asg_rd are not cleared, so the write bursts of the
pass before drain under the next pass. An error or an abort in a changeover
goes to DRAIN as in a pass. A job that is not a stripe job has one pass with
the values below, so its ports carry the values they had before stripe mode
and it runs in the same cycles.

.. list-table::
   :header-rows: 1

   * - Port
     - Value in pass k, input columns [a, e), core [c0, c1)
     - Value in a job that is not a stripe job
   * - par_width
     - e - a
     - W
   * - par_src_width
     - W, for the clamp and the strip columns of the caches
     - W
   * - par_strip_last
     - ((e - 1) bpp) >> 7, last strip column of the caches' right prefetch
       (5 bits)
     - ((W - 1) bpp) >> 7
   * - par_left_addr, par_right_addr
     - LEFT_ADDR + a bpp without rectify, LEFT_ADDR with rectify
     - LEFT_ADDR
   * - par_grid_addr
     - GRID_ADDR + a / 2 (node a / 16)
     - GRID_ADDR
   * - par_disp_addr, par_conf_addr
     - DISP_ADDR + 2 c0, CONF_ADDR + c0
     - DISP_ADDR, CONF_ADDR
   * - par_core_first
     - c0 - a, pixels that asg_wr drops at the start of each row (11 bits)
     - 0
   * - par_core_width
     - c1 - c0, pixels of each row that asg_wr writes
     - W

Every other unit sees a job of width e - a. A source column (0 to 2047), a
strip column (0 to 31) and a row byte offset (0 to 4095) are held in fields
sized for W = 2048 at every build; a pass column, a node index of the pass and
every RAM address stay sized by MAX_WIDTH. The stripe geometry adds no RAM.

Streams
-------

.. list-table::
   :header-rows: 1

   * - Stream
     - Fields
   * - read request, client to rd
     - ``req_addr`` [31:0] byte address, ``req_bytes`` [12:0] 1 to 4096
   * - read response, rd to client
     - ``rsp_data`` [63:0], ``rsp_last``, no ready
   * - read credit, client to rd
     - ``rsp_credit`` pulse, one response word freed
   * - coordinates, warp to rcache
     - ``sx``, ``sy`` signed 12.4, ``poison``, ``eol``, ``eof``
   * - pixels, rcache to census
     - ``pix`` [11:0], ``poison``, ``eol``, ``eof``
   * - descriptors, census to cost
     - ``desc`` [61:0], ``grads`` [47:0] (left only), ``poison``, ``eol``,
       ``eof``
   * - costs, cost to sgm
     - ``cost`` [7 LANES - 1:0], ``grads`` [47:0], ``flag``, ``first``,
       ``last``, ``eol``, ``eof``
   * - sums, sgm to select
     - ``sum`` [10 LANES - 1:0], ``flag``, ``first``, ``last``, ``eol``,
       ``eof``
   * - selected pixels, select to post
     - ``disp`` [15:0] (12.4 or 0xFFFF), ``margin`` [5:0], ``flag``, ``eol``,
       ``eof``
   * - output pixels, post to wr
     - ``disp`` [15:0], ``conf`` [7:0], ``eol``, ``eof``

The read client interface packs bytes. The first byte of a request lands in
bits 7:0 of its first response word, and the last word of a request, marked by
``rsp_last``, holds ((bytes - 1) mod 8) + 1 valid bytes from bit 0. asg_rd
starts each client with the credit given by its ``CLIENT_WORDS`` parameter
after reset and job_clear, and issues a burst only when the client's credit
covers every word the burst can produce. asg_rd splits a request into bursts
at 16 beats and at 4 KiB boundaries. A request always returns its full number
of words: beats that a burst loses to an early RLAST are delivered as zero
words, so the client's framing holds while the job ends with a protocol
error. After its first early RLAST in a job a client is issued no new burst,
and a burst of that client whose first beat arrives while zero words are still
owed is delivered whole as zeros, because RREADY is never held low and there is
no room to hold its data. The clients use ARID 0 (left), 1 (right)
and 2 (grid).

The gradients bus holds g_left, g_upleft, g_up and g_upright, in that order
from bit 0, 12 bits each. ``flag`` is the pre-median memory-error flag of the
interface specification, and ``poison`` marks a pixel or descriptor damaged by
an uncorrectable error.

Rates and the group schedule
----------------------------

A job with D disparities has G = D / LANES groups, and asg_cost, asg_sgm and
asg_select advance one group per cycle, so the ideal pixel period is G cycles.
asg_rcache and asg_census can deliver one pixel per cycle per camera and run
ahead under back-pressure, so the back end is never starved at two or more
groups per pixel. asg_post, asg_spk and asg_wr handle one pixel per transfer.

The rectification cache holds 256 blocks of 8x8 8-bit pixels (128 of 12-bit
pixels) as 16 lines of one strip each, 8 rows by 128 bytes, in 4 sets of 4
ways. A line is the fill unit, so one tag and one age entry cover the 16 (or
8) blocks of a strip, and a fill never has to search for blocks already held.
Strip columns stagger their bands by c mod 8 rows and a strip maps to set
(c + 2b) mod 4. We chose these by replaying the 640x480 identity grids at 8
and 12 bits and the radial grid at 8 bits through the policy. Sets by column
alone thrashed at 12 bits, where a band of the image is 10 KiB, because
columns 8 apart share both their set and their stagger. With the chosen map
each case fills within 1% of the image's own strip count for the identity
grids, and about 1.4 times it for the radial grid.

Rows flow back to back through every unit. A unit that replicates a border
does so without stalling the group stream. A stall of the group stream
freezes every stage together, except that an output register holding a valid
item still completes its transfer. An SRAM read is never repeated because of a
stall: a unit that reads ahead buffers the read data.

The path-row reads of asg_sgm run ahead of their use by three pixels for the
vertical path, or by five when G is 2 or less, and by two for the diagonals,
or by four when G is 3 or less. At that distance a word is back before stage 2
of its group selects it, the previous minimum is back before group 0 of its
pixel, and a path's read and write in one cycle always fall in opposite parity
banks. Flags are carried per pixel on every group of it.

RAMs
----

Every RAM is an instance of ``asg_ram_1p`` (one port) or, only where one port
cannot carry the traffic, ``asg_ram_2p`` (one write and one read port). Both
add SECDED and have a read latency of two cycles.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - en (1p), wen and ren (2p)
     - access this cycle, the only condition under which the memory is
       selected
   * - we (1p)
     - write when en is high
   * - addr, waddr, raddr
     - word address
   * - wdata
     - data word, WIDTH bits, always written whole
   * - rdata, rvalid
     - read data and a one-cycle valid, two cycles after the request
   * - corr, uncorr
     - SECDED outcome of that read, valid with rvalid

A read requested at rising edge t (en high, we low) has rdata and rvalid
during the cycle after edge t + 1, for the consumer to sample at edge t + 2.
rdata then holds until the next read. Arrays over 4,096 stored bits map to the
IHP SG13G2 one-port or two-port SRAM macros, tiled in width and depth, with
the macro output registered and decoded in the second cycle, A_DLY tied to 1
and the BIST pins tied off. Smaller arrays are flops, and each word is
clocked through its own clock gate, enabled only by the write of that word.

The behavioural array under both wrappers, used in simulation, has a testbench
task ``arm_flip(addr, writes, mask)``: after ``writes`` further writes to
``addr`` (0 means now), the stored word is XORed with ``mask``, which covers
data and check bits. A bound assertion checks that a one-port RAM never gets
two accesses in a cycle and that a two-port RAM never reads and writes one
address in the same cycle.

Each unit's note lists its RAMs with class, word layout, address map and the
schedule of reads, so the effect of an injection can be reproduced.

Power
-----

asg_pwr drives one gated clock per unit through ``asg_clock_gate`` (a latch
open while the clock is low, and an AND), the only intended latch. asg_regs
and asg_pwr run on the free clock. A unit's enable is high while rst_n is low,
in the unit_clear cycle, in the cycle after it or after reset (the unit reset
register is low then), and while the running job needs the unit (asg_warp only
with rectify, asg_spk only with SPK_SIZE not 0). asg_rd's enable is also high
while ``m_axi_rvalid`` is high, in the two cycles after, and while halted, and
asg_wr's likewise with ``m_axi_bvalid``. A response is classified two edges
after its handshake, so every response is classified and counted once, and no
event register of a manager is left set on a stopped clock. With the queue
empty every unit clock and every RAM select is off, apart from the unit clocks
in the cycle after reset or a clear, which bound assertions check outside
reset.

Inside a unit, pipeline registers load only with valid data, and lanes, rows
and window entries outside the job's range hold their inputs, so energy per
frame follows the number of group cycles.
