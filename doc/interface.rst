Ansbach-SGM interface specification
===================================

The engine reads a left and a right image from memory, optionally rectifies
them through a warp grid, and writes a disparity plane and a confidence plane
back to memory. Software programs a job descriptor through the APB port,
submits it into a four-entry queue and is told of its end by a completion
record and an interrupt. Everything the ports and registers show is specified
here, fully enough to build a reference model and tests from it. The unit
structure behind the ports is described in the architecture notes.

Names in capitals (MAX_WIDTH, LANES) are build parameters. Every field
constant named here is also defined in ``rtl/asg_defs.vh`` and in the
register header ``sw/asg_regs.h``.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - MAX_WIDTH
     - 1024
     - 16, 256 to 1024
     - largest image width in pixels
   * - MAX_DISP
     - 128
     - 8, 64 to 128
     - largest disparity range
   * - LANES
     - 16
     - 4, 8, 16, 32
     - disparities handled per cycle
   * - SPK_ROWS
     - 16
     - 4 to 32
     - tallest region the speckle filter can remove, in rows

MAX_DISP is a multiple of LANES. Two bounds follow from them:
MIN_WIDTH = min(64, MAX_WIDTH) and MIN_DISP = min(32, MAX_DISP). The sizes 16,
8 and 4 exist only for the formal proof build. SPK_ROWS sizes the RAMs of the
speckle filter, which hold SPK_HELD = SPK_ROWS + 4 rows.

Ports
-----

The block has one clock and one synchronous, active-low reset. Every port is
sampled on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - clock, 96 MHz target
   * - rst_n
     - in
     - 1
     - synchronous reset, active low
   * - s_apb_paddr
     - in
     - 12
     - APB4 byte address
   * - s_apb_psel, s_apb_penable, s_apb_pwrite
     - in
     - 1
     - APB4 control
   * - s_apb_pwdata
     - in
     - 32
     - write data
   * - s_apb_pstrb
     - in
     - 4
     - write byte strobes
   * - s_apb_pprot
     - in
     - 3
     - protection, ignored
   * - s_apb_prdata
     - out
     - 32
     - read data
   * - s_apb_pready
     - out
     - 1
     - transfer done
   * - s_apb_pslverr
     - out
     - 1
     - transfer error
   * - m_axi_awid, m_axi_arid
     - out
     - 4
     - write and read IDs
   * - m_axi_awaddr, m_axi_araddr
     - out
     - 32
     - byte addresses, 8-byte aligned
   * - m_axi_awlen, m_axi_arlen
     - out
     - 8
     - beats minus one, 0 to 15
   * - m_axi_awsize, m_axi_arsize
     - out
     - 3
     - always 3 (8 bytes)
   * - m_axi_awburst, m_axi_arburst
     - out
     - 2
     - always INCR (1)
   * - m_axi_awlock, m_axi_arlock
     - out
     - 1
     - always 0
   * - m_axi_awcache, m_axi_arcache
     - out
     - 4
     - always 4'b0011
   * - m_axi_awprot, m_axi_arprot
     - out
     - 3
     - always 3'b000
   * - m_axi_awqos, m_axi_arqos
     - out
     - 4
     - always 0
   * - m_axi_awvalid, m_axi_awready
     - out, in
     - 1
     - write address handshake
   * - m_axi_wdata
     - out
     - 64
     - write data
   * - m_axi_wstrb
     - out
     - 8
     - write byte strobes
   * - m_axi_wlast, m_axi_wvalid, m_axi_wready
     - out, out, in
     - 1
     - write data handshake
   * - m_axi_bid
     - in
     - 4
     - write response ID
   * - m_axi_bresp
     - in
     - 2
     - write response
   * - m_axi_bvalid, m_axi_bready
     - in, out
     - 1
     - write response handshake
   * - m_axi_arvalid, m_axi_arready
     - out, in
     - 1
     - read address handshake
   * - m_axi_rid
     - in
     - 4
     - read data ID
   * - m_axi_rdata
     - in
     - 64
     - read data
   * - m_axi_rresp
     - in
     - 2
     - read response
   * - m_axi_rlast, m_axi_rvalid, m_axi_rready
     - in, in, out
     - 1
     - read data handshake
   * - irq
     - out
     - 1
     - level interrupt, active high

Reset
-----

From the first rising edge of ``clk`` with ``rst_n`` low until the first edge
with ``rst_n`` high, ``s_apb_pready``, ``irq``, every AXI valid output and
every AXI ready output are low, so no port accepts a transfer. Reset clears all
control state: the queue, the completion FIFO, the counters, the interrupt
status and enable, the descriptor registers and the job tag counter. AXI
transactions outstanding when reset is asserted are abandoned. The memory
subsystem must be reset together with the block, because responses to them
would otherwise arrive as stray responses. ``rst_n`` must be low for at
least two rising edges of ``clk``, because the pipeline units take their reset
from registers one edge after the port.

The first clock edge with ``rst_n`` high is an ordinary cycle. An APB setup
phase in that cycle, followed by its access phase, completes normally with the
reset values, and a SUBMIT written then is handled like any other.

APB port
--------

Every access completes in its access phase with no wait state
(``s_apb_pready`` high in every access phase outside reset). ``s_apb_pslverr`` is
asserted for an address that is not in the register map (including one that is
not a multiple of 4) and for a write to a read-only register. Such writes have no effect, and such reads return 0.
Writes honour ``s_apb_pstrb`` byte by byte. Bits marked reserved read as 0 and
ignore writes.

A register read returns the value the register holds in the setup phase of
the transfer, so a change at the edge that starts the access phase is not yet
seen. A COMPLETION read removes exactly the record it returns. A record that
arrives in the setup phase of a read of an empty FIFO is returned by the next
read.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4153474D
     - identification
   * - 0x004
     - VERSION
     - RO
     - 0x00010200
     - register map version
   * - 0x008
     - BUILD
     - RO
     - build
     - [15:0] MAX_WIDTH, [23:16] MAX_DISP, [29:24] LANES
   * - 0x00C
     - BUILD_SPK
     - RO
     - build
     - [5:0] SPK_ROWS
   * - 0x010
     - CMD
     - WO
     - 0
     - [0] SUBMIT, [1] ABORT, [2] CLEAR_COUNTERS, write 1 to act, reads 0
   * - 0x014
     - SUBMIT_TAG
     - RO
     - 0
     - [7:0] tag of the last accepted job, [8] last SUBMIT accepted
   * - 0x018
     - STATUS
     - RO
     - 0
     - [0] RUNNING, [1] ABORTING, [2] HALTED, [6:4] queued jobs, [11:8] unread records
   * - 0x01C
     - REFUSE
     - RW1C
     - 0
     - sticky refusal reasons, see below
   * - 0x020
     - COMPLETION
     - RO, pops
     - 0
     - [7:0] tag, [11:8] status, [12] MEMERR, [31] VALID
   * - 0x024
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] COMPLETE, [1] ABORT_DONE, [2] ERROR, [3] ECC, [4] HALT
   * - 0x028
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x040
     - LEFT_ADDR
     - RW
     - 0
     - left image base address
   * - 0x044
     - RIGHT_ADDR
     - RW
     - 0
     - right image base address
   * - 0x048
     - GRID_ADDR
     - RW
     - 0
     - warp grid base address
   * - 0x04C
     - DISP_ADDR
     - RW
     - 0
     - disparity plane base address
   * - 0x050
     - CONF_ADDR
     - RW
     - 0
     - confidence plane base address
   * - 0x054
     - LEFT_STRIDE
     - RW
     - 0
     - [15:0] bytes from one row to the next
   * - 0x058
     - RIGHT_STRIDE
     - RW
     - 0
     - [15:0]
   * - 0x05C
     - GRID_STRIDE
     - RW
     - 0
     - [15:0]
   * - 0x060
     - DISP_STRIDE
     - RW
     - 0
     - [15:0]
   * - 0x064
     - CONF_STRIDE
     - RW
     - 0
     - [15:0]
   * - 0x068
     - SIZE
     - RW
     - 0
     - [15:0] width W, [31:16] height H
   * - 0x06C
     - DISPARITY
     - RW
     - 0
     - [7:0] number of disparities D
   * - 0x070
     - PENALTY
     - RW
     - 0
     - [7:0] P1, [15:8] P2, [19:16] gradient shift
   * - 0x074
     - MATCH
     - RW
     - 0
     - [2:0] window, [19:8] census threshold, [31:24] uniqueness ratio
   * - 0x078
     - MODE
     - RW
     - 0
     - [0] 12-bit pixels, [1] rectify
   * - 0x07C
     - SPECKLE
     - RW
     - 0
     - [7:0] SPK_SIZE, [15:8] SPK_DIFF, see Speckle filter
   * - 0x080
     - STRIPE
     - RW
     - 0
     - [7:0] PASS, [15:8] MARGIN, both in units of 16 pixels, see Stripe mode
   * - 0x100
     - CNT_DONE
     - RO
     - 0
     - jobs ended with status done
   * - 0x104
     - CNT_ABORTED
     - RO
     - 0
     - jobs ended with status aborted
   * - 0x108
     - CNT_BUS_ERR
     - RO
     - 0
     - R beats and B responses with SLVERR or DECERR
   * - 0x10C
     - CNT_PROT_ERR
     - RO
     - 0
     - responses a correct memory never sends
   * - 0x110
     - CNT_CYCLES
     - RO
     - 0
     - cycles of the last job that ended, from its start to its end
   * - 0x114
     - CNT_MISSES
     - RO
     - 0
     - strip fills of both cameras' caches (rectify only), see Rectification cache
   * - 0x118
     - CNT_SPECKLE
     - RO
     - 0
     - pixels removed by the speckle filter in the last job that ended
   * - 0x120 + 4k
     - ECC_CORR[k]
     - RO
     - 0
     - corrected reads of RAM class k, k = 0 to 6
   * - 0x140 + 4k
     - ECC_UNCORR[k]
     - RO
     - 0
     - uncorrectable reads of RAM class k, k = 0 to 6

Counters are 32 bits wide and wrap. CMD.CLEAR_COUNTERS clears every counter
from 0x100 to 0x158. An increment in the same cycle as the clear is lost.
CNT_CYCLES and CNT_SPECKLE are loaded when a job ends, with the figures of
that job, aborted and failed jobs included. A queued job that an abort or a
halt ends has never started, and its record leaves both unchanged. In a stripe
job they and CNT_MISSES cover every pass (see Stripe mode).

The RAM classes are 0 cache data, 1 census pixel lines, 2 descriptor lines,
3 path rows, 4 grid rows, 5 median lines and 6 speckle filter.

Descriptor registers can be written at any time. SUBMIT copies them into the
queue, so writes after a SUBMIT never change a queued or running job.

Completion status codes are 1 done, 2 aborted, 3 bus error and 4 protocol
error. MEMERR is set when at least one uncorrectable SECDED error was counted
during the job. Counts reach the counters one or two cycles after the read
(the speckle filter's record reads count at the decision of their pixel, see
SECDED and memory errors), so in a job that ends by an abort, an error or the
drain timeout a read in the last two cycles before the job is cleared is
counted but need not set MEMERR.
A done job always has MEMERR for every counted uncorrectable read.

A read of COMPLETION with the FIFO not empty returns the oldest record with
VALID set and removes it. A read of an empty FIFO returns 0 and changes
nothing. ``irq`` is the OR over the bits of IRQ_STATUS AND IRQ_ENABLE,
registered, so it follows either register one cycle later.

Job descriptor
--------------

.. list-table::
   :header-rows: 1

   * - Field
     - Rule checked at SUBMIT
     - REFUSE bit
   * - W
     - MIN_WIDTH <= W <= MAX_WIDTH, or MAX_WIDTH < W <= 2048 without rectify
       and MAX_WIDTH < W <= 2033 with rectify (a stripe job)
     - 16 WIDTH
   * - H
     - 8 <= H <= 2033
     - 17 HEIGHT
   * - D
     - MIN_DISP <= D <= MAX_DISP and D a multiple of LANES
     - 18 DISP
   * - P1, P2
     - both at most 127
     - 19 PENALTY
   * - window
     - 1, 3 or 5
     - 20 WINDOW
   * - addresses
     - LEFT_ADDR and RIGHT_ADDR even for 12-bit pixels, DISP_ADDR even, GRID_ADDR a multiple of 8 with rectify
     - 21 ALIGN
   * - strides
     - LEFT_STRIDE and RIGHT_STRIDE at least W bytes (8-bit) or 2W bytes and even (12-bit), DISP_STRIDE at least 2W and even, CONF_STRIDE at least W, GRID_STRIDE at least 8 NX and a multiple of 8 with rectify
     - 22 STRIDE
   * - STRIPE, only for W > MAX_WIDTH
     - 16 PASS <= MAX_WIDTH, 16 MARGIN >= D + 16 and 16 PASS - 32 MARGIN >= 64
     - 23 STRIPE

NX = ceil((W - 1) / 16) + 1 and NY = ceil((H - 1) / 16) + 1 are the grid
dimensions. The height limit keeps the last grid row, at y = 16 (NY - 1), inside
the signed 12.4 range, which ends at 2047.9375, and the width limit of 2033
with rectify does the same for the last grid column. The STRIPE rules are
checked with the descriptor's D, whether or not D itself passes, and the
STRIPE register is ignored for W <= MAX_WIDTH. The gradient shift, census
threshold, uniqueness ratio, SPK_SIZE and SPK_DIFF take every value of their
fields. The grid
fields are not checked without rectify.

The planes must lie inside the 32-bit address space. The engine does not check
this, nor whether planes overlap. When an output plane overlaps an input plane
or the other output plane, the contents written are undefined, but the job
ends normally and every other rule of this document holds.

Job flow
--------

A SUBMIT is accepted when every one of these holds:

- the descriptor passes every rule above;
- fewer than four jobs are queued (the running job is not counted);
- unread records plus the running job plus queued jobs number fewer than eight;
- no abort is in progress (STATUS.ABORTING low);
- the engine is not halted.

Otherwise it is refused, every applicable REFUSE bit is set (bit 0 INVALID
together with the bits of the failing descriptor rules, bit 1 QUEUE_FULL,
bit 2 COMPL_FULL, bit 3 ABORTING, bit 4 HALTED), SUBMIT_TAG[8] is cleared and
nothing else changes. An accepted job takes the next value of an 8-bit tag
counter (0 for the first job after reset, wrapping), which SUBMIT_TAG shows
with bit 8 set from the cycle after the write.

A job starts when the engine is idle and the queue is not empty. The oldest
queued descriptor becomes the active parameter set, which stays unchanged until
the job ends. STATUS.RUNNING is high from the start to the end of the job,
for CNT_CYCLES + 2 cycles: one cycle in which the active parameter set is
loaded, the cycles that CNT_CYCLES counts, and one cycle in which the job is
cleared and its record pushed.

A job ends in one of four ways:

- done, when every byte of both output planes has been written and acknowledged
  by an OKAY B response, and no read is outstanding;
- bus error, at the first R beat or B response with SLVERR or DECERR;
- protocol error, at the first response a correct memory never sends;
- aborted, by CMD.ABORT.

On an error or an abort the engine issues no further AR or AW, completes the W
beats of every AW it has issued, and waits until no read burst and no write
burst is outstanding, keeping RREADY and BREADY high. Responses in this drain
are checked and counted like any other. Only then are the units cleared, the
record pushed and the next job started. A done job ends the same way, so no
response of one job can reach the next one.

Every accepted job produces exactly one completion record, in acceptance
order, which raises IRQ_STATUS.COMPLETE. The first bus or protocol error of a
running job decides its status, unless an abort already has (see below), and
sets IRQ_STATUS.ERROR in the third cycle after its handshake, long before the
record is pushed after the drain. When both kinds of error arrive in the same
cycle, the status is protocol error. Queued jobs are not affected by an error
of the running job.

A response can decide the status of a job only when its handshake comes
between the cycle in which STATUS.RUNNING rises and the third cycle before the
job's record is pushed, both included. A response while no job is running is
counted in CNT_PROT_ERR, since no burst is outstanding, and sets no IRQ_STATUS
bit.

CMD.ABORT ends the running job and every queued job. STATUS.ABORTING is high
from the write until the acknowledge. The running job's record is aborted,
unless its end (done or error) was already reached, in which case it keeps that
status. The order is taken at the ports: a response counts as reached before
the abort when its handshake comes in the cycle of the ABORT access phase or
earlier. A job whose last B response (or, when reads were still outstanding,
last R beat) comes in the access phase of the ABORT or before it is therefore
done, and an error response in that cycle or before it decides the status.
An ABORT whose access phase is the first cycle of a job (the cycle in which
STATUS.RUNNING rises) is an exception, and ends it aborted whatever responses
came in that cycle or the one before. Each queued job then gets an aborted
record, in acceptance order. After the last record is pushed, ABORTING falls
and IRQ_STATUS.ABORT_DONE is set.
An abort with no running or queued job is acknowledged at once:
IRQ_STATUS.ABORT_DONE is set from the next cycle and ABORTING does not rise. A
write of SUBMIT and ABORT together is an abort followed by a refused SUBMIT,
which sets REFUSE.ABORTING (and any other bit that applies), also when nothing
is running and ABORTING does not rise.
No AR or AW valid is newly raised later than two cycles after the access
phase of the ABORT write, nor later than six cycles after the first error
response of a job, until the next job starts. A valid already raised is held
until its handshake, as AXI requires.

A drain that sees no response for DRAIN_TIMEOUT (4096) consecutive cycles while
a burst is still outstanding means the memory has lost a response. The wait of a
job whose output is complete for its last read responses (an unused prefetch
of the cache, for example) is a drain too, so the timeout applies to it, and
the job's record is then aborted. The wait for the last B responses is not a
drain. Until every B response has returned the job runs without a timeout, so a
lost B response keeps it running until an ABORT, whose drain then times out.

On a timeout the engine halts. STATUS.HALTED and IRQ_STATUS.HALT are set in
the cycle in which the running job's record is pushed, with its error status
or aborted. The aborted records of the queued jobs follow, one a cycle, and a
pending abort is acknowledged after the last of them. Every later SUBMIT is
refused until reset. RREADY and BREADY stay high while halted, and every
response that arrives is counted as a protocol error.

The quiet cycles are counted from the later of the first cycle of the wait and
the third cycle after the last response (R beat or B). When an abort turns a
done job's wait or a pass changeover into a drain, the count runs on.
STATUS.HALTED and IRQ_STATUS.HALT are therefore set at least 4099 cycles after
the last response, and each kind of wait adds a bound:

- A drain that an ABORT starts halts 4097 cycles after the ABORT access phase
  or 4099 cycles after the last response, whichever is later.
- A done job's wait for read responses starts four cycles after its last B
  response, so it halts 4100 cycles after that B response at the earliest.
- A pass changeover (see Stripe mode) starts its wait inside the engine, once
  the last pixel of the pass has reached the write engine. No port shows that
  cycle, so the ports bound its halt only from below, by the last response.

Stripe mode
-----------

A job wider than MAX_WIDTH is a stripe job. The row stores of the engine are
MAX_WIDTH wide, so such a job runs as a sequence of passes over vertical
stripes of the image. Each pass is at most 16 PASS pixels wide and writes only
the core columns of its stripe. The cores of the passes tile the columns
[0, W) of both output planes exactly, so every pixel is written once per job.
A job with W <= MAX_WIDTH is not a stripe job and runs as one pass over the
whole image, exactly as without this mode.

Passes
~~~~~~

All pass boundaries are multiples of 16 except W. With P = 16 PASS and
M = 16 MARGIN, pass k reads the input columns [a(k), e(k)) and writes the core
columns [c(k), c(k+1)). Software can compute them as follows:

.. code-block:: text

   a = 0, c = 0
   loop
       e = min(W, a + P)
       if e = W:  pass (a, e, c, W), last pass, stop
       pass (a, e, c, e - M)
       c = e - M
       a = c - M
       if a + P >= W and W - a < MIN_WIDTH:  a = 16 ((W - MIN_WIDTH) >> 4)

The input of a pass after the first starts M columns before its first core
column. The last step keeps a last pass at least MIN_WIDTH wide. For a
descriptor that passes the STRIPE rules it never applies, because the last
pass is then wider than 2M >= 2 (D + 16) columns, and the engine does not
implement it. A job has at most 32 passes.

The STRIPE rules give the D that a build accepts in stripe jobs: 16 MARGIN can
be at most (MAX_WIDTH - 64) / 2, rounded down to a multiple of 16.

.. list-table::
   :header-rows: 1

   * - MAX_WIDTH
     - Largest MARGIN
     - D accepted in stripe jobs
   * - 1024
     - 30
     - every D of the build
   * - 512, 640
     - 14, 18
     - every D of the build
   * - 256
     - 6
     - D <= 80
   * - 16 (proof build)
     - 0
     - none, no stripe job is accepted

The margin bound D + 16 covers every column that the costs of a core pixel
reach: D - 1 columns of the right image to the left, three for the census and
two for the box on either side, one for the median, and D - 1 columns to the
right for the right disparity of the left-right check. The rest of the margin
lets the horizontal and diagonal paths, which restart at a stripe edge as at
the image border, settle before the core. We recommend 16 MARGIN = D + 32. We
recommend PASS = 40 (640 pixels) for 12-bit jobs with rectify, because a
1024-pixel 12-bit pass fills every line of the cache with one band of strips,
and PASS = MAX_WIDTH / 16 otherwise. Where the grid bends the rows strongly, a
12-bit band spans more strips than the cache holds, and PASS = 32 (512
pixels) keeps the rate at D = 32.

Passes of the default build at PASS = 64 and MARGIN = (D + 32) / 16, given as
input columns and core columns:

.. list-table::
   :header-rows: 1

   * - W
     - D
     - Pass 0
     - Pass 1
     - Pass 2
   * - 1025
     - 128
     - [0, 1024), core [0, 864)
     - [704, 1025), core [864, 1025)
     -
   * - 1025
     - 32
     - [0, 1024), core [0, 960)
     - [896, 1025), core [960, 1025)
     -
   * - 1500
     - 128
     - [0, 1024), core [0, 864)
     - [704, 1500), core [864, 1500)
     -
   * - 1500
     - 32
     - [0, 1024), core [0, 960)
     - [896, 1500), core [960, 1500)
     -
   * - 2048
     - 128
     - [0, 1024), core [0, 864)
     - [704, 1728), core [864, 1568)
     - [1408, 2048), core [1568, 2048)
   * - 2048
     - 32
     - [0, 1024), core [0, 960)
     - [896, 1920), core [960, 1856)
     - [1792, 2048), core [1856, 2048)

What a pass computes
~~~~~~~~~~~~~~~~~~~~

A pass is exactly a job of width e - a on the sub-image of its input columns,
with the job's H, D, penalties, window, thresholds, pixel size and speckle
fields, and every rule of Processing applied to that sub-image. Column x of
the pass is column a + x of the job.

- Without rectify, the pass images are the columns [a, e) of the source
  images, so the census and the box replicate the pass's edge columns.
- With rectify, the pass grid is made of the nodes a / 16 to
  a / 16 + NX(e - a) - 1 of every grid row, so output pixel x of the pass
  takes the source coordinates of output pixel a + x of the job. Source
  coordinates stay absolute: the taps are clamped to the whole W x H source
  image, and the cache addresses the whole image rows (see Rectification
  cache).
- The speckle filter runs over the whole pass, so a region that crosses a
  seam is judged with the margin pixels that the pass holds.

Pixel (x, y) of the pass is written at pixel (a + x, y) of the output planes,
with the plane's address and stride, when c(k) <= a + x < c(k+1). Other pixels
of the pass are not written. The result of a stripe job is therefore not the
result of a full-width run of the same images, because the paths restart at
every stripe edge.

Order, ends and events
~~~~~~~~~~~~~~~~~~~~~~

The passes run one after another. A pass starts once every pixel of the pass
before has been handed to the write engine and no read burst is outstanding.
Write bursts of the pass before may still be outstanding. No RAM word is read
in a pass before that pass wrote it. The wait for read responses at the end of
a pass is bounded by DRAIN_TIMEOUT like a drain, with the same outcome.

Within a pass the bursts of each plane are issued with non-decreasing AWADDR,
as for any job. Every burst of a pass is issued after every burst of the pass
before. At a seam, the last core pixel of a row and the first core pixel of
the next pass can lie in one beat, which two bursts then write with disjoint
strobes.

A stripe job has one tag, one completion record and one interrupt. It ends
done after the last B response of its last pass. CNT_CYCLES counts the cycles
of the whole job, from the start of its first pass to its end, and STATUS.RUNNING
is high for CNT_CYCLES + 2 cycles as for any job. CNT_MISSES counts the strip
fills of every pass. CNT_SPECKLE counts the pixels written with disparity
0xFFFF and VALID set, so a removed pixel outside the cores is not counted.
SECDED counts follow from the reads of each pass as given for a job, and
double errors flag and change only pixels of the pass that reads the word.

Abort, bus and protocol errors, the drain timeout and reset act on a stripe
job at any point of any pass, and between passes, exactly as on any job: no
further pass starts, and the job gets its one record.

Memory formats
--------------

.. list-table::
   :header-rows: 1

   * - Plane
     - Address of element (x, y)
     - Content
   * - left, right image
     - ADDR + y STRIDE + x (8-bit) or + 2x (12-bit)
     - one byte, or a 16-bit little-endian word whose bits 11:0 are the pixel
   * - warp grid
     - GRID_ADDR + j GRID_STRIDE + 8i, node (i, j), 0 <= i < NX, 0 <= j < NY
     - 64-bit little-endian, [15:0] left x, [31:16] left y, [47:32] right x, [63:48] right y, each signed 12.4
   * - disparity
     - DISP_ADDR + y DISP_STRIDE + 2x
     - 16-bit little-endian unsigned 12.4, 0xFFFF invalid
   * - confidence
     - CONF_ADDR + y CONF_STRIDE + x
     - confidence byte

Images are W x H pixels in both modes. Without rectify, the grid is not read.

AXI usage
---------

.. list-table::
   :header-rows: 1

   * - ID
     - Channel
     - Traffic
   * - 0
     - AR
     - left image
   * - 1
     - AR
     - right image
   * - 2
     - AR
     - warp grid
   * - 0
     - AW
     - disparity plane
   * - 1
     - AW
     - confidence plane

Every burst is INCR with 8-byte beats, 1 to 16 beats long, starts at an 8-byte
aligned address and never crosses a 4 KiB boundary. At most 8 read bursts and
8 write bursts are outstanding. A read burst covers only beats that hold at
least one byte of a job's input plane row. Each write burst lies inside one row
of an output plane, and its strobes mark exactly the bytes of that row (of its
core columns, in a stripe job), so every byte of an output plane is written
exactly once per job and no other byte is written. Within a pass the bursts of
each plane are issued with non-decreasing AWADDR and ascending bytes. Where a
row starts inside the last beat of the row before, two bursts share that beat
address with disjoint strobes, and so do two passes at a seam (see Stripe
mode).
Bursts of the two planes interleave in any order. AW is issued only when every
W beat of the burst is ready, and W beats follow the order of AW. The W beats
of a burst start after its AW handshake, and WVALID stays high from the first
beat of the burst to its last.

The engine accepts R and B responses in any order across IDs and expects them
in issue order within one ID. RREADY and BREADY are never held low by a full
buffer, because a read burst is issued only when room for all its beats is
reserved.

Every response is classified as follows. A response breaking two rules takes
the class of the first row it matches and counts once.

.. list-table::
   :header-rows: 1

   * - Response
     - Class
   * - R beat or B whose ID has no burst outstanding
     - protocol error, dropped
   * - RRESP or BRESP of EXOKAY
     - protocol error
   * - RLAST on a beat before the last beat of the burst
     - protocol error, the burst is retired at that beat
   * - RLAST low on the last beat of the burst
     - protocol error, the burst is retired at that beat
   * - RRESP or BRESP of SLVERR or DECERR
     - bus error
   * - anything else
     - normal

An R beat on an outstanding ID counts toward the oldest burst of that ID in
every class. CNT_BUS_ERR counts bus-error responses and CNT_PROT_ERR protocol
errors, each R beat and each B once.

Processing
----------

All arithmetic is on integers. ``>>`` is an arithmetic shift to the right
(floor), ``clamp(v, lo, hi)`` limits v to the range, ``|v|`` is the absolute
value and ``popcount`` counts set bits.

Grid interpolation
~~~~~~~~~~~~~~~~~~

For output pixel (x, y) let i = x >> 4, fx = x & 15, j = y >> 4,
fy = y & 15, and N(i, j) one signed 12.4 field of a node. Then

.. code-block:: text

   a = N(i, j)   (16 - fy) + N(i, j+1)   fy
   b = N(i+1, j) (16 - fy) + N(i+1, j+1) fy
   s = (a (16 - fx) + b fx + 128) >> 8

gives the source coordinate s in signed 12.4, for each of the four fields. A
node whose weight is zero is not used, so nodes beyond the grid are never read.

Rectification
~~~~~~~~~~~~~

A source coordinate (sx, sy) in 12.4 gives ix = sx >> 4, fx = sx & 15,
iy = sy >> 4 and fy = sy & 15. The four taps are the source pixels at
(clamp(ix + u, 0, W - 1), clamp(iy + v, 0, H - 1)) for u, v in {0, 1}, and
the rectified pixel is

.. code-block:: text

   I = ( (16-fx)(16-fy) P00 + fx (16-fy) P10 + (16-fx) fy P01 + fx fy P11 + 128 ) >> 8

A tap whose weight is zero is not looked up. Without rectify, I(x, y) is the
source pixel (x, y). Left pixels use the left fields and the left image, right
pixels the right ones.

Rectification cache
~~~~~~~~~~~~~~~~~~~

With rectify, each camera reads its image through a cache of 16 lines, each
holding one strip of 8 rows by 128 bytes. The cache is transparent to the
pixel values, but its policy decides the read addresses, their order within
the camera's ID, CNT_MISSES and which RAM word holds a pixel, so it is fixed
here. bpp is 1 for 8-bit and 2 for 12-bit pixels, RB = W bpp is the row
length in bytes and NC = ceil(RB / 128) is the number of strip columns, both
of the whole source image, also in a pass of a stripe job. CL = ((e - 1) bpp)
>> 7 is the strip column of the last input column e - 1 of the pass (e = W
for a job that is not a stripe job, so CL = NC - 1). Every rule below applies
to each pass of a stripe job as to a job.

Strip column c holds the row bytes 128c to 128c + 127. Its bands are
staggered by o(c) = c mod 8 rows, so band b of column c covers the rows
8b - o(c) to 8b - o(c) + 7 and column c has NB(c) = ((H - 1 + o(c)) >> 3) + 1
bands. Source pixel (x, y) therefore lies in strip (c, b) with

.. code-block:: text

   c = (x bpp) >> 7            b = (y + o(c)) >> 3
   r = (y + o(c)) & 7          strip row
   w = ((x bpp) >> 3) & 15     strip word

Strip (c, b) may only be held in set (c + 2b) mod 4, which has four ways.
Each set keeps its ways in an age order. At pass start every line is empty and
the order of each set is way 0 (oldest) to way 3, so empty ways are taken
first without a rule of their own. To allocate a strip, the oldest way of its
set is the victim. The line takes the strip and becomes the newest of its
set, a fill of the strip is queued and CNT_MISSES counts one.

Coordinates are looked up one at a time in stream order. For a coordinate,
the used taps are those of nonzero weight (see Rectification), taken in the
order P00, P10, P01, P11, and tap 0 (P00) is always used. The lookup takes
three steps in this order:

1. Demand. For each distinct strip of the used taps, in tap order, a strip
   already held becomes the newest of its set, and a strip not held is
   allocated.
2. Right prefetch. When the strip of tap 0 differs from the strip of tap 0 of
   the previous coordinate of the pass, or the coordinate is the first of the
   pass, and c + 1 <= CL for the column c of tap 0, the strip of column c + 1
   that holds the row of tap 0 is allocated if it is not held.
3. Prefetch below. When tap 0 lies in strip row 6 or 7 of its strip (c, b)
   and b + 1 < NB(c), strip (c, b + 1) is allocated if it is not held.

A prefetch of a strip that is already held changes nothing, not even the age
order. The four strips of one coordinate always fall in four different sets,
so a victim is never a strip that the same coordinate uses. The tag state is
thus a function of the coordinate stream alone. Timing only delays it: an
allocation waits while its victim's fill is still outstanding, while an
earlier coordinate that uses the victim has not yet read its pixels, or while
four fills of the camera are outstanding.

A fill of strip (c, b) requests, for each row y of the band inside the image
(from max(0, 8b - o(c)) to min(H - 1, 8b - o(c) + 7), in ascending order),
the bytes 128c to min(128c + 128, RB) - 1 of row y, at ADDR + y STRIDE +
128c. Fills are requested in allocation order, and a fill is outstanding from
its allocation until its last word has been stored. With bursts split as in
AXI usage, a strip row is one burst, or two when it needs more than 16 beats
(a full strip row whose start is not 8-byte aligned) or crosses a 4 KiB
boundary.

A done job newly raises no AR valid later than four cycles after its last B
response, where its drain starts, so the requests of a fill that are still
waiting then are never issued. Such a fill is a prefetch that no pixel uses.
Which of its requests a done job issues therefore depends on timing, and
CNT_MISSES still counts the fill.

For every used tap the pixel is read from the line that holds its strip. The
taps of one coordinate lie in at most four RAM words, one per data bank, and
each such word is read once for the coordinate, however many taps it holds.
Each of these reads counts in ECC_CORR or ECC_UNCORR of class 0 when it
detects an error. A tap read from an uncorrectable word counts as 0 in the
sum, and the rectified pixel is poisoned. The RAM word map is given in the
architecture notes for asg_rcache.

Without rectify, the cache is not used and CNT_MISSES does not change. Every
image byte a job reads lies in one of its strips (rectify) or rows (bypass),
and the number of strips read, CNT_MISSES, follows from the coordinate stream.
After an abort or an error, CNT_MISSES holds the fills allocated before the
stop, which depends on timing.

Census
~~~~~~

For pixel (x, y) of a rectified image I with centre c = I(x, y) and threshold
T, bit k of the 62-bit descriptor is

.. code-block:: text

   bit k = I(clamp(x + dx, 0, W-1), clamp(y + dy, 0, H-1)) > c + T

where (dy, dx) runs over dy = -3 to 3 (outer loop) and dx = -4 to 4 (inner
loop), skipping (0, 0), and k counts from 0.

Path gradients
~~~~~~~~~~~~~~

For left pixel (x, y), with coordinates clamped into the image:

.. code-block:: text

   g_left    = |I(x,y) - I(x-1, y)|
   g_upleft  = |I(x,y) - I(x-1, y-1)|
   g_up      = |I(x,y) - I(x,   y-1)|
   g_upright = |I(x,y) - I(x+1, y-1)|

Matching cost
~~~~~~~~~~~~~

With CL and CR the left and right descriptors and r = (window - 1) / 2:

.. code-block:: text

   h(x, y, d)   = popcount(CL(x, y) ^ CR(x - d, y))   if x >= d, else 62
   V(x, y, d)   = sum over v = -r..r of h(x, clamp(y + v, 0, H-1), d)
   B(x, y, d)   = sum over u = -r..r of V(clamp(x + u, 0, W-1), y, d)
   C(x, y, d)   = 127                           if d > x
                = min(127, B(x, y, d) >> s)     otherwise

with s = 0, 2 and 3 for the windows 1, 3 and 5.

Semi-global matching
~~~~~~~~~~~~~~~~~~~~

Four paths r run left to right (previous pixel (x-1, y), gradient g_left),
top to bottom (x, y-1, g_up), from the upper left (x-1, y-1, g_upleft) and
from the upper right (x+1, y-1, g_upright). For pixel p with previous pixel p'
on path r:

.. code-block:: text

   P2'  = max(P1, P2 / (1 + (g >> shift)))            integer quotient
   M'   = min over d of Lr(p', d)
   Lr(p, d) = C(p, d)                                 if p' lies outside the image
            = C(p, d) + min( Lr(p', d),
                             Lr(p', d-1) + P1,        if d >= 1
                             Lr(p', d+1) + P1,        if d <= D-2
                             M' + P2' ) - M'          otherwise
   S(p, d)  = sum over the four paths of Lr(p, d)

Lr never exceeds 254 and S never exceeds 1016. A path restart after an
uncorrectable error (see SECDED) takes the first branch.

Winner, uniqueness and subpixel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For left pixel (x, y):

.. code-block:: text

   d*     = the lowest d with S(d) = min S
   best   = S(d*)
   second = min S(d) over |d - d*| >= 2
   unique = not (100 second < (100 + ratio) best)

For 0 < d* < D - 1, with num = S(d*-1) - S(d*+1) and
den = 2 (S(d*-1) + S(d*+1) - 2 S(d*)):

.. code-block:: text

   q   = (32 |num| + den) / (2 den)                   integer quotient
   off = sign(num) q

and off = 0 at d* = 0, at d* = D - 1 and for den = 0. The left disparity in
12.4 is 16 d* + off.

Left-right check
~~~~~~~~~~~~~~~~

For right pixel xr of the same row, dR(xr) is the lowest d in
0 .. min(D - 1, W - 1 - xr) that minimizes S(xr + d, d), using the same sums
S as the left map. Left pixel x is valid when x - d* >= 0,
|d* - dR(x - d*)| <= 1 and unique. The pre-median value E(x, y) is
16 d* + off for a valid pixel and 0xFFFF otherwise.

Median and confidence
~~~~~~~~~~~~~~~~~~~~~

The disparity written at (x, y) is the median (fifth smallest) of the nine
values E(clamp(x + u, 0, W-1), clamp(y + v, 0, H-1)), u, v in {-1, 0, 1},
compared as unsigned 16-bit numbers.

.. list-table::
   :header-rows: 1

   * - Confidence bit
     - Meaning
   * - 7 VALID
     - the median at (x, y) is not 0xFFFF
   * - 6 MEMERR
     - a pixel of the same nine-pixel window carries the memory-error flag
   * - 5:0 MARGIN
     - min(63, (second - best) >> 2) of pixel (x, y)

Without the speckle filter the median is the disparity written, so VALID is
set exactly when the written disparity is not 0xFFFF. The filter below may
write 0xFFFF for a pixel with VALID set.

Speckle filter
~~~~~~~~~~~~~~

The filter runs on the plane of medians M(x, y) and is off when SPK_SIZE is 0.
Two 4-neighbours are joined when both are valid (M not 0xFFFF) and
|M(p) - M(q)| <= SPK_DIFF, both taken as unsigned 16-bit numbers. A region
is a maximal set of pixels connected by joins. Its area is the number of its
pixels and its height is last row - first row + 1. A region is removed when
its area is at most SPK_SIZE and its height is at most SPK_ROWS. Invalid
pixels belong to no region.

Every pixel of a removed region is written with disparity 0xFFFF and its
confidence byte unchanged, VALID included. Every other pixel is written with
M(x, y) and its confidence byte. A removed pixel is therefore the only pair of
disparity 0xFFFF with VALID set. CNT_SPECKLE counts the pixels written that
way in the job, so a removed pixel that a memory error writes otherwise (see
below) is not counted. With SPK_SIZE = 0 the planes written are exactly those of the rules
above.

The filter holds SPK_HELD rows, so the last pixels of a job are written about
SPK_HELD rows later than without it. Pixels are still written in raster order,
each exactly once.

SECDED and memory errors
------------------------

Every RAM word carries a single-error-correcting, double-error-detecting code
over its data. A flip of any one stored bit, data or check, is corrected. A flip
of any two stored bits of one word is detected as uncorrectable. Each read that
detects an error adds one to ECC_CORR or ECC_UNCORR of its RAM class, and an
uncorrectable count also sets IRQ_STATUS.ECC. Every word that a unit reads is
read exactly once per use, so the counts follow from the injection point and
the RAM organisation given in the architecture notes. The region records of
the speckle filter are the exception: a record word is read at every lookup
and every root-list check that names it, as the notes of the filter give.
Such a read, outside a repair, counts only when the pixel that made it is
decided and uses it, so a record read of a pixel that an abort or a job clear
drops before its decision is never counted.

A corrected read has no other effect. An uncorrectable read applies the rule
of its class and sets the memory-error flag of the pixels named here:

.. list-table::
   :header-rows: 1

   * - Class
     - Rule
     - Pixels flagged
   * - path rows
     - the path restarts at the pixel that reads the word, as at the image
       border
     - that pixel
   * - descriptor lines
     - the descriptor is taken as all zero
     - every left pixel whose costs use that descriptor
   * - census pixel lines, cache data
     - each pixel of the word is poisoned, and every descriptor whose window
       holds a poisoned pixel is all zero
     - every left pixel whose costs use such a descriptor
   * - grid rows
     - the node is taken as zero, and the pixels interpolated from it are
       poisoned
     - as for cache data
   * - median lines
     - each value of the word is taken as 0xFFFF and its margin as 0
     - the pixels whose median window holds such a value
   * - speckle filter
     - as given for each RAM of the filter below
     - the one pixel named there

A left pixel's costs use a left descriptor when it lies in the pixel's
aggregation window, and the right descriptor CR(x' - d, y') whenever h(x', y',
d) is formed from it for the pixel, that is, for (x', y') in the pixel's
aggregation window (clamped) and a candidate d <= x with x' >= d. Damage to
the right image therefore flags every left pixel that could match it. The
pre-median flag of a pixel is the OR of these causes, and the MEMERR bit of
the confidence byte is the OR over the median window. A flag never changes the
disparity written. Every job completes.

A poisoned pixel reads as 0 in interpolation. A descriptor that is taken as
all zero, whether through a poisoned pixel in its window or through an
uncorrectable descriptor-line read, also carries zero path gradients. A census
line word stored with a double error is read clean in the pass that writes it,
where the pixels come from the input stream, and counts once in each later pass
that reads it from the line. An uncorrectable path-row word restarts the path for every d of
that pixel. An uncorrectable grid node poisons the pixels of both cameras
interpolated from it. Every aborted record counts in CNT_ABORTED.

The speckle filter's RAMs and the reads and writes that each pixel makes in
them are fixed in the architecture notes of the filter (asg_spk), so that the
read that meets an injected flip follows from the injection point. A double
error never stops the frame and never removes a pixel that the rule keeps
without it, except through the joins that the rule for that RAM breaks and
in the one case of region records given below:

- a delay-store word: the pixel is written with disparity 0xFFFF and
  confidence byte 0x40 (MEMERR alone), and it takes part in the region search
  as it came;
- a row-line word (the row being labelled): the pixel is taken as invalid for
  the region search, so it joins nothing and is written as it came, with
  MEMERR set;
- a row-above word: the pixel below it is not joined to it, and the pixel
  below has MEMERR set;
- a link word: the whole region that holds the pixel owning the word is kept,
  and that pixel has MEMERR set;
- a region record (a parent or fields word of a pool entry): the whole region
  that owns the record is kept, however many of its record words are
  damaged, except as given below. MEMERR is set on the pixel above the pixel
  whose lookup read the word, or on the pixel whose root-list entry led to the
  read, as the notes of the filter give, and that pixel belongs to the region;
- a free-list word: its entry is not used again in the job, the pixel that
  takes an entry at that read has MEMERR set, and the next free entry is taken
  instead, so no region changes unless the next word is damaged too (the
  region is then kept);
- a pending-list word: its entry is not used again in the job, the pixel
  decided when the word is taken off the list has MEMERR set, and no region
  changes;
- a root-list entry: the pixel owning the entry has MEMERR set, and when the
  entry is the one that completes a region (the last pixel, in the order of
  labelling, of the region's last row) that region is kept;
- a mark word: the pixel is written as it came, with MEMERR set.

The exception is an entry of the region that lost a merge and whose parent
word and fields word are both damaged when a repair reads them. No word but
those two names the region that the entry merged into, so the repair takes
that entry as the region's root and the kept mark lands on it. Only the
pixels whose lookups reach that entry from then on are kept under the mark
(when a lookup started the repair, its pixel and the rest of that pixel's
run), together with every region that such a kept run meets later. The rest
of the region keeps its record without those pixels, and is removed when
that record is within SPK_SIZE and SPK_ROWS, so it can be removed although
the whole region is larger than SPK_SIZE. The notes of the filter give each
read of the repair, and MEMERR is set as for any other record word.

The same outcome follows when a repair's search for the root reaches its
limit of parent reads, which the notes of the filter give for each repair,
on an entry that lost a merge. The search ends at the entry whose parent
word it read last, whatever that word holds, and takes it as the region's
root, so the kept mark lands on it as above. A repair that a root-list entry
starts in the two rows after the last image row is followed by no lookup, so
its mark keeps no pixel, and the region is kept or removed by its record
alone. Every read of the search counts, and MEMERR is set as for any other
record word.

A region of the filter that is not kept holds an entry of a pool of
2 x MAX_WIDTH + 64 records, which are reused during the job. Entries that
the rules above drop are lost for the rest of the job. While fewer than 8
entries are free, a region that starts takes no entry and is kept, so its
pixels are written as they came. Without memory errors at most
2W + 3 entries are in use in a job of width W, so this never happens.

A pixel whose MEMERR is set by the filter keeps its other confidence bits.
