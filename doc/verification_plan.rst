Top-level verification plan
===========================

The top level is verified at its ports only. A SystemVerilog testbench drives
``asg_top`` through an APB4 requester and answers its AXI4 manager with a
memory model, and every expected value comes from the Python reference model
in ``dv/model``, which is written from the interface specification and never
from the RTL. Each test is a case folder written by a Python generator: a
memory image, a command script and the expected output planes. The testbench
runs the script, compares the planes byte by byte and checks every record and
counter that the script names.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - tb_top
     - ``dv/tb/tb_top.sv``
     - clock (96 MHz), reset, the engine with MAX_WIDTH, MAX_DISP, LANES and
       SPK_ROWS set by ``-G``, the script interpreter and a cycle watchdog
   * - APB requester
     - ``dv/tb/tb_apb_host.sv``
     - read and write transfers with a PSLVERR check, random PPROT
   * - AXI4 memory
     - ``dv/tb/tb_axi_mem.sv``
     - sparse byte memory, fault injection, counts of the error responses it
       has had accepted
   * - scoreboard
     - ``dv/tb/tb_scoreboard.sv``
     - output bytes against the expected planes, pixels removed by the speckle
       filter, read and write address rules, the pass order of stripe jobs
   * - checkers
     - ``dv/sva/asg_top_sva.sv``
     - AXI4 and APB4 rules, bound to ``asg_top``
   * - idle checker
     - ``dv/sva/asg_idle_sva.sv``
     - RAM selects, unit clock enables and the word clock enables of the flop
       arrays while the engine is idle, bound to ``asg_top``, to every RAM
       wrapper and to every gated flop array
   * - generators
     - ``dv/tests/casegen.py``, ``dv/tests/top_tests.py``,
       ``dv/tests/stripe_fault_tests.py``
     - case folders and the test list, with the stripe fault tests in their
       own file
   * - runner
     - ``dv/run_tests.py``
     - one build per configuration, generation, runs, known issues

The memory model draws a latency of 40 to 200 cycles per burst, or a fixed
latency for throughput runs, and B responses can take a latency range of
their own. It returns bursts of different IDs out of order,
either burst by burst or with beats interleaved, and keeps the order within
an ID. AR, AW and W ready and R and B valid are dropped at random with set
probabilities. An address range can answer SLVERR or DECERR on reads, writes
or both. The responses a correct memory never sends can each be injected at
a chosen burst: an unknown RID, an unknown BID, RLAST early, RLAST missing,
EXOKAY on R or B, and a lost R or B burst. SLVERR on the first beat of one
read burst or on the B of one write burst is injected the same way. A stray
R beat or B on a chosen ID can also be sent at any time, with the engine
idle. Instead of a burst number, the
illegal response can take the first burst that touches an address range, so
that it lands in a chosen pass of a stripe job. A read that touches a hold
range is answered a set number of cycles after the B that leaves no write
outstanding, which keeps it in flight past the last B of a job while later
reads of its ID wait behind it. A hold range without a cycle count keeps its
reads until the script releases them, which holds a stripe job in the
changeover between two passes for as long as a test needs. The model is reset
with the engine.

The pipeline units take their reset from registers of asg_pwr, which hold no
known value before the first clock edge of a run from a random start state.
tb_top therefore turns the assertions in the engine off from a quarter
period after time 0 until that edge has passed, with ``rst_n`` low
throughout. The window opens after time 0 so that the checks which bound
checkers make of their parameters in initial blocks still run.

The scoreboard holds the expected bytes of each output plane row, keyed by
the plane's side (disparity or confidence) and address, and a burst writes
the side of its AWID. Both output planes of a job may so hold the same
address. A write outside the rows of its side, a second write of one byte of
a side, a burst spanning two rows and a burst below the previous one of its
plane are errors at once.

For a stripe job the scoreboard runs the pass procedure of the interface
specification itself, from the SIZE, STRIPE, DISP_ADDR and CONF_ADDR values
that tb_top has written before each SUBMIT, and gives a plane the core columns
of the job whose address equals its first row. A burst then belongs to the
pass whose core holds its first strobed byte. A burst whose bytes fall in two
cores is an error, the bursts of one pass must rise within each plane, and a
burst of an earlier pass after one of a later pass, on either plane of the job,
is an error. A beat at a seam can so be written by two passes, and the byte
check still requires disjoint strobes. A job with W at most MAX_WIDTH has one
pass and gets exactly the checks above. Reads are
checked beat by beat against the input plane rows. For a rectified job the
bursts of IDs 0 and 1 must also match the model's strip fills in order, split
as the read port splits a request, and every expected burst must have been
issued by the end of the job. A new AR or AW after
an abort, or after the first error response of a job, is an error once a
short grace period has passed. Rows of a job that is aborted or ends in error
may be written, but are not compared, except by ``check_partial`` in the tests
that abort or reset a job of the speckle filter.

The scoreboard also pairs each disparity plane with its confidence plane. A
pixel written as disparity 0xFFFF with VALID set is one that the speckle filter
removed, and it must be one that the expected planes remove too, in the planes
of jobs that are cut short as well. ``check_output`` counts every other such
pixel as a mismatch in every test, so with the filter off no job may write
the pair at all. ``check_removed`` compares the number written in a job with
CNT_SPECKLE.

Tests start from a random register state of the engine with a fixed seed per
test, in both simulators (``+verilator+rand+reset+2`` in Verilator). A test
passes only when its last line is
``PASS <test>`` and the simulator exits with 0. Any failed check, assertion
or watchdog stops it with a ``FAIL`` line that names the script line.
Whenever reset is released, tb_top also requires every AXI valid and ready
output, PREADY, PSLVERR and the interrupt to be known, which matters in the
tests that start from unknown values and in netlist runs.

Case folders
------------

A case folder holds ``mem.txt`` (memory preload, lines of a hexadecimal
address and the hexadecimal bytes from it), the expected output rows in the
same format after ``plane N`` lines (``plane N partial`` for the rows of a job
that may not finish), the input rows that may be read, and ``script.txt``.
Plane 2k is the disparity plane of the k-th job of the case and plane 2k + 1
its confidence plane. A partial plane holds the model's output where the
generator ran the model, and zeros otherwise. Numbers in the script are
hexadecimal.

Where the planes of a job overlap, the interface specification leaves the
output contents undefined. The generator then lists ``undefined ADDR BYTES``
runs after the rows of each output plane. Such bytes must still be written
exactly once, but their values are not compared and they are never counted
as removed pixels. When an output plane overlaps an input plane, every byte
of both output planes is undefined, because the inputs can change under the
job. When only the two output planes overlap, just their shared bytes are. The
scoreboard accepts an undefined run only inside the plane it follows, and
each of its bytes only where it lies in the other output plane of the job or
where the job writes into a beat it may read.

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - ``load``, ``expect``, ``reads``
     - preload memory, set the expected output rows, set the readable rows
   * - ``latency``, ``ready_low``, ``gap``, ``reorder``
     - memory timing: latency range, percentage of ready drops and valid
       gaps, 0 in order, 1 bursts reordered across IDs, 2 beats interleaved
   * - ``b_latency``
     - B latency range, apart from the read latency
   * - ``err_range``, ``fault``, ``fault_next``, ``fault_range``
     - SLVERR or DECERR range on reads, writes or both, one illegal or
       SLVERR response at a chosen burst (counted from reset or from now)
       or at the first burst that touches a range
   * - ``stray``, ``strays_taken``
     - send an R beat or a B on a chosen ID with no burst outstanding,
       require every stray accepted within a limit (optionally all in one
       cycle)
   * - ``mark``
     - count the memory's accepted responses so far, for ``check_counter``
       with ``since``
   * - ``write``, ``write_err``, ``read``, ``read_err``, ``read_le``,
       ``read_ge``
     - APB transfer with the expected PSLVERR, and an expected value under a
       mask or a bound
   * - ``submit``, ``abort``, ``abort_at``, ``reset``, ``reset_at``,
       ``wait_reset``
     - CMD writes and resets, now, at a cycle, after a number of bursts, once
       a number of output bytes are written (counted from now or from the
       loading of the expected planes), or (abort only) once a number of
       reads are outstanding after a number of bursts, or once given numbers
       of reads and writes are outstanding
   * - ``ar_order``, ``check_ar_order``
     - set the expected read bursts per ID, require all of them issued
   * - ``hold_rd``, ``release_rd``, ``check_late``
     - hold reads of an address range until after the last B or until
       released, release them, require that the held read came back after
       the last B and that no read was outstanding at the interrupt
   * - ``wait_pass``, ``wait_bytes``, ``check_pass``, ``check_bytes``
     - wait for the first write burst of a stripe pass or for a number of
       output bytes, require that no burst of a later pass was written, or
       an exact number of output bytes
   * - ``wait``, ``wait_irq``, ``wait_status``, ``record``
     - wait for cycles, the interrupt, a STATUS value or a completion record,
       each with a cycle limit
   * - ``anchor``, ``abort_anchor``, ``check_anchor``
     - take the edge of a job's last B or first error response, counted from
       its SUBMIT, as the anchor; place the ABORT's access phase at a signed
       offset from it in a later run; require that the anchor came at the
       same edge and the ABORT at its offset (see Abort against a job's end)
   * - ``start_at``, ``show``
     - wait until a given cycle (fails if it has passed), print a register
   * - ``idle``, ``poll_record``
     - APB idle cycles with random address, data and strobes under PSEL low,
       COMPLETION polled with a set number of idle cycles between reads
   * - ``watch_job``, ``check_cycles``
     - SUBMIT with STATUS and CNT_CYCLES polled back to back until RUNNING
       falls (see Checked counters), CNT_CYCLES still at the watched value
   * - ``check_output``, ``check_counter``, ``check_idle``, ``stop_check``
     - compare the planes, compare an error counter with the memory side
       (``since`` adds every response after the mark to the protocol errors),
       require no burst outstanding, arm the no-new-burst check after an
       error
   * - ``check_removed``, ``check_partial``
     - removed pixels of one job (disparity 0xFFFF with VALID set) against
       CNT_SPECKLE, exactly or as a bound for a job cut short, and the bytes
       written to partial planes against the model
   * - ``perf``
     - cycles per pixel from CNT_CYCLES against a limit, or printed only
       with a limit of 0
   * - ``flip``, ``flip_pass``
     - arm a SECDED flip at a named RAM, now or at the ``job_start`` of a
       given pass of the next stripe job, so that its write count is that
       pass's own

When ``check_output`` fails, the written bytes are saved as ``seen.txt`` in
the case folder.

Requirements
------------

.. list-table::
   :header-rows: 1

   * - ID
     - Requirement
   * - REQ-FUN-01
     - Output planes are bit-exact against the reference model
   * - REQ-FUN-02
     - Widths 64, 65, 333 and 1024 (widths not a multiple of the burst)
   * - REQ-FUN-03
     - 8-bit and 12-bit pixels, with bits 15:12 of a 12-bit word ignored
   * - REQ-FUN-04
     - 1x1, 3x3 and 5x5 aggregation windows
   * - REQ-FUN-05
     - Rectification through the warp grid
   * - REQ-FUN-06
     - Disparity ranges from two lane groups to MAX_DISP
   * - REQ-MEM-01
     - Odd strides, unaligned plane bases, rows across 4 KiB
   * - REQ-MEM-02
     - AXI bursts INCR, 8-byte beats, at most 16 beats, aligned, inside 4 KiB,
       fixed IDs, at most 8 reads and 8 writes outstanding
   * - REQ-MEM-03
     - Reads only inside input rows, each output byte written once, bursts of a
       plane ascending
   * - REQ-MEM-04
     - Correct results under any latency, reordering across IDs and
       back-pressure
   * - REQ-MEM-05
     - A plane that ends at byte 0xFFFFFFFF is read or written exactly, and a
       job whose output plane overlaps the other output plane or an input
       plane ends done, with every byte of each output plane written once
   * - REQ-REG-01
     - Register reset values, access types, strobes and reserved bits
   * - REQ-REG-02
     - Every descriptor rule and refusal reason sets its REFUSE bit
   * - REQ-JOB-01
     - Four-entry queue with shadowed parameters and 8-bit tags
   * - REQ-JOB-02
     - One completion record per accepted job, interrupt and counters
   * - REQ-JOB-03
     - Abort with bursts in flight, no burst until the next job, next job exact
   * - REQ-ERR-01
     - SLVERR and DECERR end the job with bus error status
   * - REQ-ERR-02
     - Responses a correct memory never sends end the job with protocol error
   * - REQ-ERR-03
     - A lost response ends in the drain timeout and the halted state
   * - REQ-RST-01
     - Ports quiet in reset, reset values from any initial state
   * - REQ-RST-02
     - Reset in mid-traffic, in a rectified job and in an abort drain, then an
       APB access and a SUBMIT in the first cycle after reset
   * - REQ-ECC-01
     - A single flip in any RAM class is corrected and counted
   * - REQ-ECC-02
     - A double flip applies the class rule, is counted and flags pixels
   * - REQ-PERF-01
     - At most 8.5 cycles per pixel at 640x480, D = 128, 16 lanes
   * - REQ-PERF-02
     - At most 2.3 cycles per pixel at 640x480, D = 32, 16 lanes
   * - REQ-ACC-01
     - At least 95% of non-occluded valid pixels within 1.0 pixel, density
       at least 90%, on the 320x240 synthetic terrain pairs
   * - REQ-ACC-02
     - Subpixel RMS error at most 0.3 pixel on the slanted plane
   * - REQ-BLD-01
     - Correct results across the build parameters
   * - REQ-PWR-01
     - Energy a frame at D = 32 at most 35% of that at D = 128, 128x64 job,
       typical corner
   * - REQ-PWR-02
     - Power with the queue empty at most 5% of active power, typical corner
   * - REQ-NET-01
     - The synthesized netlist runs a bit-exact job and, started from X, has
       every control output known whenever reset is released
   * - REQ-PWR-03
     - No SRAM selected and no unit clock enabled while the engine is idle
   * - REQ-SPK-01
     - With SPK_SIZE above 0, the planes are bit-exact against the model's
       speckle filter, in bypass and rectified jobs, at widths 64, 333 and 1024
   * - REQ-SPK-02
     - A removed pixel is written as disparity 0xFFFF with its confidence byte,
       VALID set, no other pixel is written that way, CNT_SPECKLE counts the
       removed pixels of the job, and with SPK_SIZE 0 the planes are those of
       the engine without the filter
   * - REQ-SPK-03
     - SPK_SIZE 1 to 255 and SPK_DIFF 0 to 255 are accepted and applied, with
       regions just under and just over the area, height and difference limits
   * - REQ-SPK-04
     - Regions that merge late (combs, U shapes, spirals), regions on every
       border and on the last row, jobs of 8 rows and of fewer rows than
       SPK_ROWS, the most regions a plane can hold
   * - REQ-SPK-05
     - The throughput and accuracy targets hold with the filter on, and the
       rate of a scene dense in removals is measured
   * - REQ-SPK-06
     - SPK_ROWS is a build parameter, read back in BUILD_SPK
   * - REQ-SPK-07
     - A single or double flip in every RAM of the filter follows the
       interface specification's rule for that RAM, with exact counters
   * - REQ-STR-01
     - Stripe jobs are bit-exact against the model's passes at widths 1025,
       1500 and 2033 with rectification and 2048 in bypass, 8 and 12 bits,
       every window, D = 32 and 128, the filter on and off, the smallest
       margin and a wide one, passes narrower than MAX_WIDTH, and at
       MAX_WIDTH 256 with D = 64
   * - REQ-STR-02
     - In a stripe job every byte of both planes is written exactly once,
       with odd strides, unaligned bases and seams inside a beat
   * - REQ-STR-03
     - The pass procedure tiles [0, W) with cores on multiples of 16 in at
       most 32 passes, and its last step (a last pass narrower than
       MIN_WIDTH) never applies to an accepted descriptor
   * - REQ-STR-04
     - The costs of every core pixel of every pass equal those of a
       full-width run (the margin bound)
   * - REQ-STR-05
     - The STRIPE rules and W limits set REFUSE bit 23 or 16 as specified,
       for each build
   * - REQ-STR-06
     - CNT_MISSES follows the cache policy of each pass (empty cache, right
       prefetch up to CL, whole-image clamp), and CNT_SPECKLE counts the
       removed pixels that are written
   * - REQ-STR-07
     - The accuracy figures of REQ-ACC-01 hold on a 2032-wide terrain pair in
       stripe mode, bypass and rectified, over the frame and within 32
       columns of each seam
   * - REQ-STR-08
     - At most 8.5 cycles per processed pixel at D = 128 and 2.3 at D = 32,
       2032x480, 16 lanes, rectified, at the recommended pass widths, 8 and
       12 bits
   * - REQ-STR-10
     - Abort, bus and protocol errors, the drain timeout, reset and SECDED
       flips in a pass after the first and between two passes act as in any
       job: one record, no burst after the stop, exact counters, the next
       job exact, and a queue mixes stripe jobs with other jobs

The throughput figures hold with the memory at a fixed 100-cycle latency and
25% random back-pressure, which the throughput tests apply to AR, AW and W
ready and to R and B valid. Cycles per pixel are CNT_CYCLES divided by W H.
In a stripe job they are divided by the pixels of every pass, margins
included, and the cycles per written pixel (CNT_CYCLES over W H) are printed
beside them.

Builds
------

.. list-table::
   :header-rows: 1

   * - Name
     - MAX_WIDTH
     - MAX_DISP
     - LANES
     - SPK_ROWS
   * - w1024_d128_l16
     - 1024
     - 128
     - 16
     - 16
   * - w256_d64_l8
     - 256
     - 64
     - 8
     - 16
   * - w256_d128_l32
     - 256
     - 128
     - 32
     - 16
   * - w512_d128_l32
     - 512
     - 128
     - 32
     - 16
   * - w16_d8_l4
     - 16
     - 8
     - 4
     - 16
   * - w256_d64_l16
     - 256
     - 64
     - 16
     - 16
   * - w256_d128_l16
     - 256
     - 128
     - 16
     - 16
   * - w256_d64_l16_r8
     - 256
     - 64
     - 16
     - 8

The first four builds cover both ends of MAX_WIDTH and MAX_DISP, the middle
width of the lint sweep and every lane count while keeping the CI build time
short. The fifth is the formal proof build, where one job shows that the small
sizes still run jobs. Its small arrays are also the most that the RAM wrapper
maps to flops in any build, so TOP-RAM-01 runs there on the synthesis path of
the wrappers. The last two are the layout and power builds, whose
tests are tagged long and run mainly on synthesized netlists (``make
netlist-test``, ``make power``). The last build holds 8 rows in the speckle
filter in place of 16, for the filter's height limit and BUILD_SPK.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Requirements
   * - TOP-REG-01 to 03
     - every register after reset, unmapped addresses, writes to read-only
       registers, random values with random strobes, reserved bits, W1C, CMD
       reads 0; once per build
     - REQ-REG-01, REQ-RST-01, REQ-BLD-01
   * - TOP-REF-01 to 03
     - 31 or 32 descriptors, each breaking chosen rules (both sides of every
       limit),
       REFUSE value, SUBMIT_TAG[8] low, STATUS unchanged, bit-wise W1C; once
       per build
     - REQ-REG-02, REQ-BLD-01
   * - TOP-BYP-01 to 08
     - bypass, 1x1 window, widths 64, 65, 333 and 1024 at D = 32 and 128,
       random latency with reordering
     - REQ-FUN-01, 02, 06, REQ-MEM-01
   * - TOP-BYP-09
     - D = 32, two lane groups in the default build
     - REQ-FUN-06
   * - TOP-BYP-10
     - 64x8 job with CONF_ADDR = DISP_ADDR + 4, so the confidence plane lies
       inside the disparity plane. Done with its record and counters, every
       byte of both planes written once, the 512 disparity bytes outside the
       overlap compared with the model
     - REQ-MEM-05, 03
   * - TOP-BYP-11
     - 67x9 job whose confidence plane starts inside the left image. Done
       with its record and counters, every byte of both planes written once,
       no contents compared
     - REQ-MEM-05, 03
   * - TOP-BYP-12 to 15
     - 67x9 jobs whose confidence, disparity, left (12-bit) or right plane
       ends at 0xFFFFFFFF, bit-exact
     - REQ-MEM-05, REQ-FUN-01, 03
   * - TOP-PIX-01, 02
     - 12-bit pixels with junk in bits 15:12, odd strides
     - REQ-FUN-03, REQ-MEM-01
   * - TOP-MEM-01, 02
     - beat interleaving, 30% ready drop, 20% valid gaps, width 77
     - REQ-MEM-01 to 04
   * - TOP-MEM-03, 04
     - fixed 100-cycle latency with back-pressure, and a 1 to 4 cycle
       in-order memory
     - REQ-MEM-04
   * - TOP-BLD-01 to 04
     - bypass jobs on the two smaller builds, 8 and 12 bits, one lane group
       (LANES 32, D = 32)
     - REQ-BLD-01, REQ-FUN-01, 06
   * - TOP-BLD-05
     - a 16x8 job with D = 8 on the proof build
     - REQ-BLD-01, REQ-FUN-01
   * - TOP-BLD-06
     - a 512x8 job with D = 128 (four lane groups of 32) and odd strides on
       the 512-pixel build
     - REQ-BLD-01, REQ-FUN-01, 06
   * - TOP-RAM-01
     - the RAM wrappers as synthesis reads them (``ASG_BEHAVIOURAL_RAM``
       undefined), with the PDK's functional macro models, on the proof
       build, where 28 of the 36 RAMs are gated flop arrays: 200 idle cycles
       after reset, a rectified 16x10 job with a 3x3 window and a radial
       grid, 200 idle cycles, a 12-bit 16x12 job with a 5x5 window, 200 idle
       cycles
     - REQ-PWR-03, REQ-BLD-01, REQ-FUN-05
   * - TOP-RST-01
     - reset after 20 bursts of a job, read in the first cycle after it; reset
       again, SUBMIT in the first cycle (refused, zero descriptor); then a
       bit-exact job with tag 0
     - REQ-RST-01, REQ-RST-02
   * - TOP-RST-02
     - reset halfway through a rectified 333x24 job with strip fills and
       grid reads in flight, IRQ_ENABLE written in the first cycle after it,
       then a 12-bit rectified job exact with its fills, counters and tag 0
     - REQ-RST-02, REQ-FUN-05
   * - TOP-RST-03
     - ABORT once at least four reads are outstanding at 150 to 200 cycles
       of latency, SUBMIT refused with ABORTING during the drain, and reset
       before the acknowledge. STATUS is read in the first cycle after it, no
       record, ABORT_DONE or aborted count survives, and the next job is
       exact
     - REQ-RST-02, REQ-JOB-03
   * - TOP-RST-04
     - a 1024x32 12-bit job with the memory latency raised to 4,000 cycles
       while it writes, so that eight reads and eight writes are outstanding
       at the reset, STATUS read in the first cycle after it, and the next
       job exact
     - REQ-RST-02, REQ-MEM-02
   * - TOP-RST-05
     - resets of two edges, the shortest allowed, from 1 to 41 edges after the
       SUBMIT access phase of a 333x16 job, the first seven before its first
       read burst. After each one every register reads its reset value and
       no burst of the interrupted job follows, then a 96x8 job is exact with
       tag 0 (see Reset tests)
     - REQ-RST-01, REQ-RST-02
   * - TOP-RST-06
     - as TOP-RST-05, with the reset at the handshake of the first, fourth
       and eighth read burst, at 150 to 200 cycles of latency and AR ready
       low half the time
     - REQ-RST-02, REQ-MEM-04
   * - TOP-RST-07
     - as TOP-RST-05, with the reset at a W beat inside a burst after 2, 5
       and 9 output rows, W ready low half the time and B responses 300
       cycles after the last beat of a burst
     - REQ-RST-02, REQ-MEM-04
   * - TOP-RST-08
     - TOP-RST-04 with a reset of two edges and the checks of TOP-RST-05
     - REQ-RST-02, REQ-MEM-02
   * - TOP-RST-09
     - a 64x8 job at fixed latencies and in order, reset once in every cycle
       from its last W beat to 28 cycles later, which takes in its last B and
       its record. A first run reads RUNNING high at the last W beat and the
       record pushed at the end of the sweep, and its reset finds the record
       unread and the interrupt pending
     - REQ-RST-02, REQ-JOB-02
   * - TOP-RST-10
     - a rectified 333x24 job with its output complete and acknowledged,
       whose unused prefetches the memory holds until 1,500 cycles after the
       last B, reset 300 and 1,200 cycles after the last W beat, with
       RUNNING read high just before
     - REQ-RST-02, REQ-FUN-05
   * - TOP-RST-11
     - as TOP-RST-05, with the reset 1 to 6 edges after the access phase of
       an ABORT written after two output rows, at 300 to 500 cycles of read
       latency and 100 to 200 of B latency
     - REQ-RST-02, REQ-JOB-03
   * - TOP-RST-12
     - TOP-RST-02 with a reset of two edges and the checks of TOP-RST-05
     - REQ-RST-02, REQ-FUN-05
   * - TOP-RST-13
     - a done job's record unread with its interrupt pending, one job
       running and three queued, then a reset of two edges. No queued job
       starts after it, and the next job's record is the only one
     - REQ-RST-02, REQ-JOB-01
   * - TOP-PRF-01, 02
     - 640x480 terrain pair, bypass, D = 128 and 32, limits 8.5 and 2.3
     - REQ-PERF-01, 02
   * - TOP-PRF-03 to 07
     - 640x480 terrain pairs with rectification: 12-bit identity at D = 32,
       8-bit radial at D = 128, 8-bit identity and 8-bit radial at D = 32,
       12-bit identity at D = 128, limits 2.3 and 8.5
     - REQ-PERF-01, 02, REQ-FUN-03, 05
   * - TOP-PRF-08
     - 1024x480, 12-bit, radial grid, D = 32, cycles per pixel printed with
       no limit (the requirements set none at this width)
     - REQ-FUN-05
   * - TOP-PRF-09, 10
     - rectified 64x240 (radial grid) and 1024x48 (identity grid) jobs at
       D = 32 under a fixed 200-cycle latency with 25% back-pressure, with
       a limit of 2.3 cycles per pixel (the grid-row stall of design review
       DR-05), in the default set
     - REQ-FUN-05, REQ-MEM-04
   * - TOP-WIN-01 to 03
     - 3x3 and 5x5 windows at D = 32, 64 and 128
     - REQ-FUN-04
   * - TOP-RCT-01 to 04
     - identity and radial grids, 8 and 12 bits, width 1024, back-pressure
     - REQ-FUN-05
   * - TOP-RCT-05
     - grids zoomed out by 1.5 and shifted apart, so both cameras look up
       far past every border of the source image, 3x3 window
     - REQ-FUN-05, REQ-MEM-03
   * - TOP-RCT-06
     - 12-bit zigzag grid whose rows cross more strips than the cache holds,
       at least four fills per strip of the image (the generator checks the
       ratio), 5x5 window, beat interleaving and back-pressure
     - REQ-FUN-05, 03, REQ-MEM-04
   * - TOP-RCT-07
     - grid lifted by two rows, so the last prefetches below are never used.
       One of them is held until 1,500 cycles after the last B, the job must
       wait for it, and a second rectified job is exact
     - REQ-FUN-05, REQ-JOB-02, REQ-MEM-04
   * - TOP-RCT-08
     - the same unused prefetches held 6,000 cycles past the last B: the wait
       is a drain and times out, the record is aborted, the engine halts,
       the planes are still exact, every late beat counts in CNT_PROT_ERR
     - REQ-FUN-05, REQ-ERR-03
   * - TOP-RCT-09
     - 320x24 radial grid with input strides 333 and 336 at unaligned bases.
       The generator requires strip rows of 17 beats and strip rows across
       4 KiB in both cameras (design review DR-06).
     - REQ-FUN-05, REQ-MEM-01
   * - TOP-RCT-10 to 12
     - rectified 67-wide jobs whose left plane (radial grid), right plane
       (12-bit) or grid ends at 0xFFFFFFFF, bit-exact with their fills. The
       generator requires a strip fill that reads the camera's last byte.
     - REQ-MEM-05, REQ-FUN-05, 03
   * - TOP-QUE-01
     - 200 idle cycles after reset, five jobs submitted back to back, sixth
       refused QUEUE_FULL, descriptor rewritten while jobs wait, five records
       in order, five planes exact
     - REQ-JOB-01, 02, REQ-PWR-03
   * - TOP-QUE-02
     - three records left unread, one running and four queued jobs, SUBMIT
       refused with QUEUE_FULL and COMPL_FULL, ABORT, eight records in
       acceptance order
     - REQ-JOB-01 to 03, REQ-REG-02
   * - TOP-ABT-01, 02
     - abort after 12 or 30 bursts, with none or three queued jobs, records,
       ABORT_DONE, no AR or AW afterwards, 200 idle cycles, next job
       bit-exact
     - REQ-JOB-01 to 03, REQ-PWR-03
   * - TOP-ABT-03
     - abort with nothing running, SUBMIT and ABORT in one write
     - REQ-JOB-03, REQ-REG-02
   * - TOP-ABT-04
     - rectified job aborted once eight reads are outstanding during strip
       fills, no AR or AW after the acknowledge, CNT_MISSES between 1 and the
       job's full count, then counters cleared and a 12-bit rectified job
       exact with its fills
     - REQ-JOB-03, REQ-FUN-05
   * - TOP-ABT-05
     - abort after 400 bursts of a 1024x24 job, with reads and writes in
       flight, then as TOP-ABT-01
     - REQ-JOB-03
   * - TOP-ABT-06
     - a 1024x32 job of 12-bit pixels, larger than the input buffers; memory
       latency raised to 4000 cycles while it writes, so that 8 reads and 8
       writes are outstanding, then ABORT; record, no AR or AW afterwards,
       next job bit-exact
     - REQ-JOB-03, REQ-MEM-02
   * - TOP-ABT-07
     - a 64x8 job at D = 32 with a 5x5 window, fixed read latency 30 and B
       latency 12, no read outstanding at its last B, run again from reset
       with the ABORT's access phase at every offset from 6 cycles before to
       8 after that B: aborted before it, done at it and after, with record,
       CNT_DONE, CNT_ABORTED, IRQ_STATUS and bit-exact planes of every done run
     - REQ-JOB-03, REQ-JOB-02
   * - TOP-ABT-08, 09
     - the same job at read latency 40 and B latency 20, with SLVERR on the
       first beat of the eighth read burst (08) or on the B of the eighth
       write burst (09), run again with the ABORT at every offset from 3
       cycles before to 3 after that response: aborted before it, bus error
       with IRQ_STATUS.ERROR at it and after, CNT_BUS_ERR 1 in every run
     - REQ-JOB-03, REQ-ERR-01
   * - TOP-ERR-01, 02, 11, 13, 14
     - SLVERR on reads, DECERR on writes, SLVERR with a queued job, DECERR
       on reads, SLVERR on writes
     - REQ-ERR-01, REQ-JOB-01
   * - TOP-ERR-03 to 08, 12
     - unknown RID, early RLAST, missing RLAST, EXOKAY on R, unknown BID,
       EXOKAY on B, early RLAST with a queued job
     - REQ-ERR-02, REQ-JOB-01
   * - TOP-ERR-09, 10
     - lost R burst and lost B, then ABORT, drain timeout, HALTED, SUBMIT
       refused, reset
     - REQ-ERR-03
   * - TOP-ERR-15 to 18
     - before any job, stray responses with the queue empty: one B on ID 0,
       one R beat on ID 0, two B on IDs 6 and 1, an R beat and a B in the
       same cycle. CNT_PROT_ERR read 100 and 200 cycles later, one count per
       stray, IRQ_STATUS 0, then a 64x8 job exact with a clean record
     - REQ-ERR-02, REQ-JOB-02
   * - TOP-ERR-19, 20
     - stray responses with the engine idle before the first job: two B and
       two R beats back to back, and three strays 40 cycles apart.
       CNT_PROT_ERR counts each once and holds over 200 cycles, no
       interrupt, then a 64x8 job done and exact
     - REQ-ERR-02
   * - TOP-ECC-01 to 12
     - one single and one double flip per RAM class, mid-frame (grid rows
       with rectification)
     - REQ-ECC-01, 02
   * - TOP-ECC-13 to 15
     - double flips in right-camera words of the streaming cache data, the
       census pixel lines and the descriptor lines
     - REQ-ECC-02
   * - TOP-ECC-16 to 19
     - single and double flips in cache-mode data words, radial grid and a
       thrashing 12-bit grid with a word that is written again later
     - REQ-ECC-01, 02, REQ-FUN-03, 05
   * - TOP-ECC-20 to 27
     - one single (even IDs) or one double (odd IDs) flip in a word of every
       RAM of the cache data, census pixel lines, descriptor lines and path
       rows, in one job
     - REQ-ECC-01, 02
   * - TOP-APB-01
     - 400 random transfers, mostly back to back and with the address
       alternating, against the register-level model: writes read back at
       once with random strobes, unmapped and misaligned addresses, writes to
       read-only registers between them, CMD writes followed at once by a read
       of a register they change, idle cycles with random lines under PSEL
       low. Then seven resets, each followed by an access in its first cycle
       (errors, descriptor write, ABORT, COMPLETION read) and reads of the
       registers it touches
     - REQ-REG-01, REQ-RST-02
   * - TOP-APB-02
     - seven small jobs whose records are polled with 0, 1 or 2 idle cycles
       between COMPLETION reads, one job at a time and four queued, so that
       records arrive in setup and in access phases. Each record once and in
       order, every other read 0. A write to COMPLETION with a record waiting
       removes nothing
     - REQ-JOB-02, REQ-REG-01
   * - TOP-CNT-01
     - eight jobs from 1,800 to 345,000 cycles (bypass, rectified with unused
       prefetches at the end under a 1 to 4 cycle memory, rectified radial),
       each run by ``watch_job`` with 0, 1 or 2 idle cycles between polls. CLEAR_COUNTERS between jobs, four cycles
       into a rectified job (CNT_MISSES still whole, because no fill can be
       allocated before the first grid row returns) and in the middle of a
       job. Every counter read right after each record
     - REQ-JOB-02, REQ-FUN-05
   * - TOP-CNT-02
     - a double and then a single flip in the median line word of the last
       row, one job each, with a 1 to 4 cycle memory. MEMERR in the record,
       the ECC counters and IRQ_STATUS read right after it
     - REQ-ECC-01, 02, REQ-JOB-02
   * - TOP-CNT-03
     - SLVERR on every write of the last row of both planes, with a 1 to 4
       cycle memory, record polled back to back, CNT_BUS_ERR read right after
       it against the memory side, then a job that is exact
     - REQ-ERR-01, REQ-JOB-02
   * - TOP-ACC-01 to 04
     - 320x240 terrain pairs (8 bits, 12 bits, radial) and slanted plane,
       bit-exact, and the model's output measured against ground truth
     - REQ-ACC-01, 02
   * - TOP-GLS-01
     - a 64x8 job at D = 32 on the layout build, run on its netlist from
       unknown values
     - REQ-NET-01
   * - TOP-GLS-02
     - a 64x24 job with the speckle filter on (SPK_SIZE 100, SPK_DIFF 16) and
       at least four regions removed, on the same netlist from unknown values
     - REQ-NET-01, REQ-SPK-01
   * - TOP-STR-GLS-01
     - a 300x8 stripe job at D = 64 in passes of 256 with a margin of 80
       (two passes), on the same netlist from unknown values
     - REQ-NET-01, REQ-STR-01
   * - TOP-PWR-01, 02
     - 128x64 jobs at D = 32 and 128 under the throughput memory settings,
       submitted at a fixed cycle that opens the activity window
     - REQ-PWR-01
   * - TOP-PWR-03
     - 4,096 cycles with the queue empty after reset
     - REQ-PWR-02
   * - TOP-PWR-04, 05
     - TOP-PWR-01 and 02 with rectification (identity grid)
     - REQ-PWR-01, REQ-FUN-05
   * - TOP-SPK-01
     - 64x24, blobs, SPK_SIZE 100, SPK_DIFF 16, at least four regions removed
     - REQ-SPK-01, 02
   * - TOP-SPK-02, 03
     - widths 333 (12 rows) and 1024 (8 rows, SPK_SIZE 255, a removed region
       joining at least four pieces in one row)
     - REQ-SPK-01, 04, REQ-FUN-02
   * - TOP-SPK-04, 05
     - SPK_SIZE 1 with SPK_DIFF 0 on a checkerboard scene (at least 20% of the
       valid pixels are single-pixel regions), and SPK_SIZE 255 with SPK_DIFF
       255
     - REQ-SPK-01, 03
   * - TOP-SPK-06 to 08
     - combs (removed regions joining at least three pieces in one even and
       one odd row), U shapes (pieces of a removed region meeting in its last
       row) and spirals (a removed region merging in two rows), 64x32
     - REQ-SPK-01, 04
   * - TOP-SPK-09
     - 64x40 slivers: regions of at most SPK_SIZE pixels exactly SPK_ROWS
       (removed) and SPK_ROWS + 1 (kept) tall
     - REQ-SPK-01, 03
   * - TOP-SPK-10, 11
     - removed regions on all four borders and the last row, and a
       checkerboard scene at SPK_DIFF 0 in which at least 30% of the valid
       pixels are single-pixel regions
     - REQ-SPK-01, 04
   * - TOP-SPK-12, 13
     - SPK_SIZE set to an area that one short region has and another exceeds
       by one, SPK_DIFF set to a difference that both joins at it and one
       above it decide a removal
     - REQ-SPK-01, 03
   * - TOP-SPK-14
     - dense tiles up to SPK_ROWS tall ending in the same rows, SPK_SIZE 255,
       at least 20% of the pixels removed
     - REQ-SPK-01, 05
   * - TOP-SPK-15, 16
     - rectified: radial grid at 8 bits, and identity grid at 12 bits with a
       3x3 window
     - REQ-SPK-01, REQ-FUN-03, 05
   * - TOP-SPK-17 to 20
     - heights 8, 15 and 21 with removed regions on all four borders, and 20,
       the rows the filter holds
     - REQ-SPK-01, 04
   * - TOP-SPK-21, 22
     - the SPK_ROWS 8 build: register reset values with BUILD_SPK 8, and
       slivers of 8 (removed) and 9 rows (kept)
     - REQ-SPK-01, 06, REQ-REG-01, REQ-BLD-01
   * - TOP-SPK-23
     - five jobs queued back to back with the filter on, off, on (SPK_SIZE and
       SPK_DIFF 255), off (SPK_DIFF 42) and on (SPK_SIZE 1), SPECKLE written
       with every bit set while they wait, reserved bits read 0
     - REQ-SPK-01 to 03, REQ-JOB-01
   * - TOP-SPK-24
     - jobs with the filter on, off, on and off one at a time, CNT_SPECKLE and
       every counter after each record, 0 after a job with the filter off
     - REQ-SPK-01, 02, REQ-JOB-02
   * - TOP-SPK-25, 26
     - 200x40 job aborted once the output reaches row 4 (rows held, input
       still read), and once 6 rows are left (held rows draining, a queued job
       aborted too). ABORTING seen, records, no AR or AW after the abort, bytes
       written before it as the model, CNT_SPECKLE bounded, next job exact
     - REQ-SPK-01, 02, REQ-JOB-03
   * - TOP-SPK-27, 28
     - reset at the same two points, STATUS, SPECKLE and CNT_SPECKLE read in
       the first cycle after it, next job exact with tag 0
     - REQ-SPK-01, REQ-RST-02
   * - TOP-SPK-29
     - TOP-SPK-14 under beat interleaving, 30% ready drops and 20% valid gaps
     - REQ-SPK-01, 05, REQ-MEM-04
   * - TOP-SPK-30, 31
     - 88x12 at D = 96 and 64x16 at D = 112, six and seven lane groups of the
       default build, blobs and combs with the filter on
     - REQ-SPK-01, REQ-FUN-06
   * - TOP-SPK-32
     - on the proof build, a 16x32 job at D = 8 that completes and one on
       the same images aborted after 120 to 258 output bytes, 24 times in
       turn (jobs 5 and 6 of random seed 2016), which found a sampling race
       in the labeller's checker (see Random speckle cases)
     - REQ-SPK-01, REQ-JOB-03, REQ-BLD-01
   * - TOP-SPK-33, 34
     - the frame of DR-17 on a forced plane (SPK_DIFF 50, 64x8): one region
       of 24 pixels over three rows whose lookup at (25,2) takes two hops,
       removed at SPK_SIZE 24 and kept at 23
     - REQ-SPK-01, 03, 04
   * - TOP-SPK-35, 36
     - the worst frame of the region pool on a forced plane, at widths 64
       (24 rows) and 1024 (12 rows): a checkerboard of single pixels at
       SPK_DIFF 0, every pixel removed at SPK_SIZE 1
     - REQ-SPK-01, 04, REQ-FUN-02
   * - TOP-SPK-37, 38
     - as TOP-SPK-35 and 36 at SPK_DIFF 16 and SPK_SIZE 255, with every odd
       row one run that merges all regions of the row above: removed at width
       64, kept at 1024
     - REQ-SPK-01, 04, REQ-FUN-02
   * - TOP-SPK-39 to 41
     - 1024x40 forced planes of the generator's combs (2 to 64 prongs, a
       removed region joining 64 pieces in an even and in an odd row), U
       shapes and spirals, SPK_SIZE 255, SPK_DIFF 16
     - REQ-SPK-01, 04, REQ-FUN-02
   * - TOP-SPK-42
     - a 64x96 forced plane of merge rows (SPK_SIZE 100, every merged region
       kept) aborted at output row 64, with the counter spent and the free
       and pending lists in use, then a 64x48 checkerboard that takes more
       entries than the pool holds, bit-exact
     - REQ-SPK-01, REQ-JOB-03
   * - TOP-SPK-RND-01 to 06
     - random speckle cases of six fixed seeds (see Random speckle cases),
       with aborts, resets, queued jobs, refused descriptors and writes while
       a job runs, on the default, SPK_ROWS 8 and proof builds
     - REQ-SPK-01 to 04, REQ-MEM-04, REQ-JOB-01, 03, REQ-RST-02, REQ-BLD-01
   * - TOP-SPK-RND-07 to 48
     - 42 more fixed seeds, 10 of them of the dense profile and one of the
       wide profile, on every build the generator draws, under
       ``make test-long``
     - REQ-SPK-01 to 04, REQ-MEM-04, REQ-JOB-01, 03, REQ-RST-02, REQ-BLD-01
   * - TOP-SPK-ECC-01 to 07
     - single and double flips, mid-frame, in the store word of a removed
       pixel and of a kept pixel in the second use of its bank, in the
       walker's mark write of a removed pixel, in a kept pixel's mark, and
       in the input write of a removed pixel's mark, which the walker
       overwrites before any read
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-08 to 11
     - single and double flips in link words that the walker reads: the
       first slot of a removed region, a slot in the middle of the walk of a
       region of 12 pixels or more whose whole labelling order is fixed, and
       a slot read before pieces of its region that join it later
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-12 to 14
     - a damaged link with a single or a double flip in the flagged pixel's
       store word, met by the flag's read, and a double flip on the flag's
       write-back, met at emission
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-15 to 18
     - a single (odd IDs) or double (even IDs) flip in every bank of the
       delay store and of the marks, in one 64x32 job each
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-19, 20
     - six single or six double link flips, each in a bank and a region of
       its own
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-21
     - the SPK_ROWS 8 build: double flips in the second use of a link, a
       store and a mark bank
     - REQ-SPK-01, 07, REQ-ECC-02, REQ-BLD-01
   * - TOP-SPK-ECC-22
     - width 333: two single flips each in the delay store, the marks and
       the links
     - REQ-SPK-01, 07, REQ-ECC-01, REQ-FUN-02
   * - TOP-SPK-ECC-23 to 25
     - single and double flips in the row-line word of a pixel of a removed
       region, and a double flip in that of a kept pixel whose loss splits
       its region into parts that are removed
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-26 to 29
     - single and double flips in the row-above word over a join of a
       removed region, a double flip over a join whose loss splits a kept
       region into removed parts, and one over a pixel that merged, whose
       replay is lost
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-30 to 32
     - a single flip in a root-list entry, and double flips in the completion
       entry of a removed region and in an empty entry
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-33, 34
     - single and double flips in the parent word of the root of a removed
       region that never merges, met by four or more lookups (single) and by
       the two or more lookups of the row below the root (double)
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-35, 36
     - single and double flips in the last record write of a root with three
       or more writes, met by the root-list checks of the last two rows
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-37, 38
     - a damaged row-line word with a double flip in the flagged pixel's
       store word, met by the flag's read, and a damaged root parent word
       with a double flip on the first of its flag write-backs
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-39, 40
     - a single flip in each of the five labeller RAMs in one 64x32 job, and
       double flips in the row lines, the row-above line, the root lists and
       a link in another
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-41
     - width 333: a single row-line flip and double flips in the row-above
       line and a completion entry
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-42
     - the SPK_ROWS 8 build: double flips in the row lines, a completion
       entry and a root record
     - REQ-SPK-01, 07, REQ-ECC-02, REQ-BLD-01
   * - TOP-SPK-ECC-43, 44
     - single and double flips in a root record that the check of an entry
       two rows above the last reads, seven or more slots after the last
       write
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-45, 46
     - single and double flips in rows 0 and H - 1: row-line words, row-above
       words read by row 1 or H - 1, completion entries and records of regions
       that the two extra rows complete, and the row-above word that the last
       row writes and no row reads
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-47, 48
     - double flips in the row-line word and the row-above word of the pixel
       that merges two pieces of a removed region
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-49 to 52
     - single and double flips in the parent and fields words of the root of
       a removed region that merges, read after its first merge
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-53, 54
     - a single flip in the fields word and a double flip in the parent word
       of a root merged twice or more, read after its second merge
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-55, 56
     - single and double flips in the merged-away mark of a loser, read by
       the root-list checks of its entries
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-57, 58
     - single and double flips in the parent word of a root that loses a
       merge later, read while it is a root
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-59
     - a double flip in the parent word of a root that labels reach through
       two hops, which keeps the region at its first read
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-60 to 62
     - single and double flips in the parent word and a double flip in the
       fields word of a root whose region is kept later by meeting a kept
       region, so the double flips only flag the root
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-63, 64
     - single and double flips in the record of a merging region that its
       completion check reads and hands to the walker: walked and removed,
       or kept
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-65
     - width 333: a single flip in a winner's parent word and a double flip
       in a merged-away mark, in two regions
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-66
     - a double flip in a merged-away mark and a double flip on the flag's
       write-back of the flagged pixel's store word
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-67
     - the SPK_ROWS 8 build: a double flip in a winner's fields word in the
       second use of its bank, and a single flip in the parent word of a
       root whose region is kept later
     - REQ-SPK-01, 07, REQ-ECC-01, 02, REQ-BLD-01
   * - TOP-SPK-ECC-68, 69
     - a double flip in a merged-away mark met by the root-list check of a
       pixel that starts a run under the root that the repair finds, or whose
       own merge gives its run that root
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-70
     - a double flip in the row-above word over a join of a removed region,
       with a double flip in the flagged pixel's store word, met by the
       flag's read, so that a pixel of a removed region leaves as lost and
       is not counted in CNT_SPECKLE
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-71, 72
     - DR-18 on forced planes: merge rows with double flips queued on 56
       pending words and 10 free-list words, until FREE falls below 8, then a
       checkerboard whose new regions the low-pool rule keeps. 16x164 on the
       proof build and 1024x28 on the default build
     - REQ-SPK-01, 07, REQ-ECC-02, REQ-BLD-01, REQ-FUN-02
   * - TOP-SPK-ECC-73 to 75
     - the layout build, 64x40 merge rows: a single and a double flip in a
       free-list word taken mid-frame, and double flips in both words that
       one take reads, so the new region is kept
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-76 to 78
     - single and double flips in a pending word of a merge's loser, and a
       double flip in a pending kept mark (SPK_SIZE 100)
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-79, 80
     - a single flip in a loser's parent word, written again by a replay and
       read by later lookups (comb plane), and a double flip in the parent word of R1 of DR-17 after it
       loses, read at hop 2 by (25,2)
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-81 to 84
     - single and double flips in merged-away marks read by root-list
       checks, a double flip in the record of a region that a merge row's
       lookup reads as it merges, and one in a root's parent word read at
       hop 1
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-85, 86
     - the frame of DR-17 with a single flip in R1's parent word and a
       double flip in R2's record, both read by the lookup at (25,2) after
       hop 2, and single flips in all four pool RAMs in one job
     - REQ-SPK-01, 07, REQ-ECC-01, 02
   * - TOP-SPK-ECC-87
     - the frame of DR-17 with double flips in the loser's parent word that
       the lookup at (25,2) reads at hop 1 and in the parent word that its
       repair then reads: one flag on (25,1), and the repair goes on from the
       merged-away mark of the second word's entry, so all 24 pixels are kept
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-88
     - U plane, a double flip in the row-above word of a pixel of a removable
       region joined to the pixel above, and one in a record of that region's
       entry that a lookup reads after the cut: both pixels flagged, the part
       of the region that holds the record kept whole, counters exact
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-89
     - the flips of TOP-SPK-ECC-87 with a double flip in the merged-away mark
       of the second word's entry as well: the repair stops at that entry,
       (25,2) is kept under its mark and the other 23 pixels are removed, as
       the interface specification states for an entry with both words
       damaged
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-90
     - a bar over rows 0 and 1 and two runs in row 2, the second taking the
       region's record from the window, with a double flip in the record
       that the first run's end writes: the first read is the root-list check
       of (12,2), whose repair finds the open run's own root, so the run and
       the region of 33 pixels are kept and (12,0) is flagged
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-91
     - a last row that ends E's run, then merges E into P and P into Q in one
       run, with double flips in E's merged-away mark and in the parent word
       of P's loss: the check of E's entry in the first extra row searches
       past P's damaged word through P's clean mark, so Q's region of 17
       pixels is kept and the single pixel Z removed
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-ECC-92
     - a last row whose run merges E into P, P into Q, Q into X and X into Y,
       with double flips in E's merged-away mark and in the parent word of
       P's loss: the repair of E's check in the first extra row reads the
       parent words of E, P, Q and X, ends at X with its fourth read, and the
       kept mark lands on X, so the region of 32 pixels is removed
     - REQ-SPK-01, 07, REQ-ECC-02
   * - TOP-SPK-PRF-11
     - 64x240 dense scene at D = 32 and SPK_SIZE 255 under the throughput
       memory, cycles per pixel printed with no limit
     - REQ-SPK-01, 05
   * - TOP-SPK-ACC-01 to 03
     - TOP-ACC-01 to 03 with SPK_SIZE 100 and SPK_DIFF 16, same limits
     - REQ-SPK-01, 05, REQ-ACC-01
   * - TOP-SPK-PRF-03 to 07
     - TOP-PRF-03 to 07 with SPK_SIZE 100 and SPK_DIFF 16, same limits
     - REQ-SPK-01, 05, REQ-PERF-01, 02
   * - TOP-SPK-PRF-12
     - 640x480 dense scene at D = 32, SPK_SIZE 255, limit 2.3
     - REQ-SPK-01, 05, REQ-PERF-02
   * - TOP-STR-01, 02
     - W = 1025: rectified radial 8-bit at D = 128, 5x5 window, margin 160;
       bypass 12-bit at D = 32, 3x3, the smallest margin (48)
     - REQ-STR-01, 06, REQ-FUN-03, 05, 06
   * - TOP-STR-03, 04
     - W = 1500: rectified radial 12-bit at D = 32 in passes of 640; bypass
       at D = 128 with the smallest margin (144) and the filter on
     - REQ-STR-01, 06, REQ-FUN-03, 05, 06, REQ-SPK-01
   * - TOP-STR-05, 06
     - W = 2033 rectified: zigzag grid at D = 128 with a margin of 320 (four
       passes); 12-bit at D = 32 in passes of 640 with the filter on
     - REQ-STR-01, 06, REQ-FUN-03, 05, 06, REQ-SPK-01
   * - TOP-STR-07, 08
     - W = 2048 bypass: 12-bit at D = 128, 1x1 window; D = 32 in seven passes
       of 384 with the filter on
     - REQ-STR-01, 06, REQ-FUN-03, 06, REQ-SPK-01
   * - TOP-STR-09, 10
     - odd strides and unaligned bases drawn until a seam falls inside a
       beat of both planes: W = 1500 bypass and W = 2033 rectified 12-bit
     - REQ-STR-01, 02, REQ-MEM-01, REQ-FUN-05
   * - TOP-STR-11, 12
     - grids that leave the source image: near the seam only (both cameras
       past the left, right, top and bottom borders), and the zoomed-out
       grid over all four passes of a 1500-wide 12-bit job at D = 128
     - REQ-STR-01, 06, REQ-FUN-05
   * - TOP-STR-13 to 15
     - MAX_WIDTH 256, D = 64, passes of 256: W = 300 and 2048 (21 passes) in
       bypass, W = 600 rectified 12-bit
     - REQ-STR-01, 06, REQ-BLD-01, REQ-FUN-05
   * - TOP-STR-16, 17
     - an output plane that ends at 0xFFFFFFFF in a stripe job: the
       disparity plane of a 2048x8 bypass job in three passes, and the
       confidence plane of a 2033x8 rectified job
     - REQ-STR-01, REQ-MEM-05, REQ-FUN-05, 06
   * - TOP-STR-ACC-01, 02
     - 2032x240 terrain pairs, bypass and radial, D = 64, passes of 1024 with
       a margin of 96, figures over the frame and within 32 columns of each
       seam
     - REQ-STR-07, REQ-ACC-01
   * - TOP-STR-PRF-01 to 04
     - 2032x480 radial terrain pairs, D = 128 and 32, 8-bit in passes of
       1024 and 12-bit in passes of 640, margin D + 32, limits 8.5 and 2.3 per
       processed pixel, cycles per written pixel printed
     - REQ-STR-08, REQ-PERF-01, 02, REQ-FUN-03, 05
   * - TOP-STR-PRF-05, 06
     - TOP-STR-PRF-04 and 03 on the identity grid, as TOP-PRF-03 and 07 run
       12-bit jobs
     - REQ-STR-08, REQ-PERF-01, 02, REQ-FUN-03, 05
   * - TOP-STR-REF-01, 02
     - every stripe refusal (W 2049 in bypass and 2034 with rectify at the
       default build, STRIPE left at 0, 16 PASS one step above MAX_WIDTH,
       16 MARGIN one step below D + 16, an inner core of 48 columns, and the
       margin rule checked with a D that fails its own rule), each with the
       REFUSE bits that the rules give, which the model must also give;
       then the descriptors at each limit run bit-exact: 16 MARGIN = D + 16
       and an inner core of exactly 64 columns (15 passes) at the default
       build, and at MAX_WIDTH 256 (w256_d128_l32) D = 128 refused and D = 64
       with 16 MARGIN = D + 16 accepted
     - REQ-STR-05, REQ-REG-02, REQ-BLD-01
   * - TOP-STR-REF-03
     - STRIPE at 0xFFFF with W = MAX_WIDTH and at values a stripe job would
       refuse with W = 333: accepted and bit-exact
     - REQ-STR-05, REQ-REG-02
   * - TOP-STR-ABT-01
     - 1500x16 12-bit stripe job, memory latency raised to 4,000 cycles once
       the second pass writes, abort with 8 reads and 8 writes outstanding; no
       AR or AW after the abort, one aborted record, next stripe job exact
     - REQ-STR-10, REQ-JOB-03
   * - TOP-STR-ABT-02, 03
     - rectified 1100x16 stripe job whose unused prefetches at the end of the
       first pass are held, latency 3,000 cycles for the last row of the
       pass, abort at its last byte, so in the changeover with 8 reads and 8
       writes outstanding; no second pass, CNT_MISSES the fills of the first
       pass, next stripe job exact; the same at the end of the second of
       three passes of a 2033x16 job in ABT-03
     - REQ-STR-10, REQ-JOB-03
   * - TOP-STR-ERR-01 to 04
     - 2048x12 stripe job (three passes) with SLVERR on a write and on a read
       that only the second pass makes, RLAST early on such a read and EXOKAY
       on such a write; status 3 or 4, no burst after the error and none of
       the third pass, counters, next stripe job exact
     - REQ-STR-10, REQ-ERR-01, 02
   * - TOP-STR-ERR-05
     - the unused prefetches at the end of the first pass never answered:
       the changeover times out, aborted record, HALTED, every byte of the
       first pass and none of the second written, late beats as protocol
       errors
     - REQ-STR-10, REQ-ERR-03
   * - TOP-STR-RST-01, 02
     - reset 200 cycles into the writes of the second pass, and in RST-02 in
       the changeover of a rectified job held by its unused prefetches,
       register reads from the first cycle after it, then a stripe job exact
       with tag 0
     - REQ-STR-10, REQ-RST-02
   * - TOP-STR-RST-03
     - TOP-STR-RST-02 with a reset of two edges and the checks of TOP-RST-05
     - REQ-STR-10, REQ-RST-02
   * - TOP-STR-ECC-01 to 16
     - a single and a double flip in a word that the second pass writes, in
       every RAM class (cache data of a bypass job, census pixel lines,
       descriptor lines, path rows, grid rows, median lines, the filter's
       delay store, and cache data of a rectified job in ECC-15 and 16, a
       word of a fill of that pass read in its core), armed at the start of
       that pass after a chosen write of it, inside the core columns;
       planes, ECC counters and record exact, and a double flip must change
       the planes
     - REQ-STR-10, REQ-ECC-01, 02
   * - TOP-STR-QUE-01
     - one running and four queued jobs: stripe 1100 wide, 200 wide, stripe
       1500 wide 12-bit at D = 64, 97 wide, stripe 1300 wide rectified; each
       exact, records in order, CNT_MISSES over all
     - REQ-STR-10, REQ-JOB-01, 02

Requirement coverage
--------------------

.. list-table::
   :header-rows: 1

   * - Requirement
     - Tests
   * - REQ-FUN-01
     - TOP-BYP-01 to 08, TOP-BLD-01 to 03, every test that checks output
   * - REQ-FUN-02
     - TOP-BYP-01 to 08
   * - REQ-FUN-03
     - TOP-PIX-01, 02, TOP-BLD-02, TOP-RCT-03, 06, TOP-RST-02, TOP-ECC-18,
       19; TOP-PRF-03, 07 and TOP-ACC-02 under ``make test-long``
   * - REQ-FUN-04
     - TOP-WIN-01 to 03
   * - REQ-FUN-05
     - TOP-RCT-01 to 12, TOP-ABT-04, TOP-RST-02, 10, 12, TOP-ECC-09, 10, 16 to 19,
       TOP-PRF-09, 10, TOP-RAM-01; TOP-PRF-03 to 08 and TOP-ACC-03 under
       ``make test-long``
   * - REQ-FUN-06
     - TOP-BYP-05 to 09, TOP-BLD-04, 06, TOP-SPK-30, 31
   * - REQ-MEM-01
     - TOP-BYP-02, 03, TOP-PIX-01, TOP-MEM-02, TOP-RCT-02, 09
   * - REQ-MEM-02
     - checkers in every test, TOP-MEM-01, TOP-ABT-06
   * - REQ-MEM-03
     - scoreboard in every test, TOP-MEM-01, 02, TOP-RCT-05, TOP-BYP-10, 11
   * - REQ-MEM-04
     - TOP-MEM-01 to 04, TOP-RCT-06, 07, TOP-PRF-09, 10, random latency in
       every job test
   * - REQ-MEM-05
     - TOP-BYP-10 to 15, TOP-RCT-10 to 12, TOP-STR-16, 17
   * - REQ-REG-01
     - TOP-REG-01 to 03, TOP-APB-01, 02
   * - REQ-REG-02
     - TOP-REF-01 to 03, TOP-QUE-01, 02, TOP-ABT-03, TOP-ERR-09, 10
   * - REQ-JOB-01
     - TOP-QUE-01, 02, TOP-ABT-02, TOP-ERR-11, 12, TOP-RST-13
   * - REQ-JOB-02
     - every job test (record, interrupt, counters), TOP-QUE-02, TOP-RCT-07,
       TOP-APB-02, TOP-CNT-01 to 03, TOP-ABT-07, TOP-ERR-15 to 18
   * - REQ-JOB-03
     - TOP-ABT-01 to 09, TOP-QUE-02, TOP-RST-03, 11
   * - REQ-ERR-01
     - TOP-ERR-01, 02, 11, 13, 14, TOP-CNT-03, TOP-ABT-08, 09
   * - REQ-ERR-02
     - TOP-ERR-03 to 08, 12, 15 to 18
   * - REQ-ERR-03
     - TOP-ERR-09, 10, TOP-RCT-08
   * - REQ-RST-01
     - reset checkers in every test, TOP-REG-01, TOP-RST-01, 05
   * - REQ-RST-02
     - TOP-RST-01 to 13, TOP-STR-RST-01 to 03, TOP-APB-01
   * - REQ-ECC-01, 02
     - TOP-ECC-01 to 27, TOP-CNT-02, TOP-SPK-ECC-01 to 69
   * - REQ-PERF-01, 02
     - TOP-PRF-01 to 07 under ``make test-long``
   * - REQ-ACC-01, 02
     - TOP-ACC-01 to 04 under ``make test-long``
   * - REQ-BLD-01
     - TOP-REG-02, 03, TOP-REF-02, 03, TOP-BLD-01 to 06, TOP-RAM-01,
       TOP-SPK-21, 22, TOP-SPK-ECC-21, 42, 67
   * - REQ-PWR-01
     - TOP-PWR-01, 02 (TOP-PWR-04, 05 with rectification) under ``make power``
   * - REQ-PWR-02
     - TOP-PWR-03 against TOP-PWR-01, 02 under ``make power``
   * - REQ-NET-01
     - TOP-GLS-01, 02 and TOP-STR-GLS-01 under ``make netlist-test``, control
       output check in every test
   * - REQ-PWR-03
     - idle checker in every test, TOP-QUE-01, TOP-ABT-01, 02, TOP-RAM-01
       (word clocks of the flop arrays)
   * - REQ-SPK-01
     - TOP-SPK-01 to 42, TOP-SPK-RND-01 to 06, TOP-SPK-ECC-01 to 91, TOP-SPK-PRF-11;
       TOP-SPK-RND-07 to 48, TOP-SPK-ACC-01 to 03, TOP-SPK-PRF-03 to 07 and 12
       under ``make test-long``
   * - REQ-SPK-02
     - scoreboard in every test, TOP-SPK-01, 23 to 26, TOP-SPK-RND-01 to 06
   * - REQ-SPK-03
     - TOP-SPK-04, 05, 09, 12, 13, 22, 23, 34, TOP-SPK-RND-01 to 06
   * - REQ-SPK-04
     - TOP-SPK-03, 06 to 08, 10, 11, 17 to 20, 33 to 41, TOP-SPK-RND-01 to 06
   * - REQ-SPK-05
     - TOP-SPK-14, 29, PRF-11; TOP-SPK-ACC-01 to 03, TOP-SPK-PRF-03 to 07 and
       12 under ``make test-long``
   * - REQ-SPK-06
     - TOP-SPK-21, 22
   * - REQ-SPK-07
     - TOP-SPK-ECC-01 to 22 for the delay store, the marks and the links,
       TOP-SPK-ECC-23 to 70 for the labeller's RAMs, within the model's
       restrictions (see Speckle filter), TOP-SPK-ECC-71 to 91 for the
       region pool
   * - REQ-STR-01
     - TOP-STR-01 to 17
   * - REQ-STR-02
     - scoreboard in TOP-STR-01 to 17, TOP-STR-09, 10
   * - REQ-STR-03
     - model tests ``test_pass_procedure_over_every_width_and_stripe`` and
       ``test_last_pass_step_applies_to_refused_stripes`` (see Stripe mode
       model)
   * - REQ-STR-04
     - model tests ``test_margin_bound_core_costs_equal_full_width`` and
       ``test_small_build_stripe_costs``
   * - REQ-STR-05
     - TOP-STR-REF-01 to 03, model test ``test_stripe_refusals``
   * - REQ-STR-06
     - TOP-STR-01, 03 to 06, 08, 11, 12, 14 (CNT_MISSES and CNT_SPECKLE
       exact), model tests of the cache per pass
   * - REQ-STR-07
     - TOP-STR-ACC-01, 02 under ``make test-long``
   * - REQ-STR-08
     - TOP-STR-PRF-01 to 06 under ``make test-long``
   * - REQ-STR-10
     - TOP-STR-ABT-01 to 03, TOP-STR-ERR-01 to 05, TOP-STR-RST-01 to 03,
       TOP-STR-ECC-01 to 16, TOP-STR-QUE-01

Negative tests
--------------

.. list-table::
   :header-rows: 1

   * - Injected fault or illegal request
     - Expected reaction
     - Test
   * - descriptor breaking each rule
     - REFUSE bits, nothing queued
     - TOP-REF-01 to 03
   * - SUBMIT with the queue full
     - QUEUE_FULL, tag unchanged
     - TOP-QUE-01
   * - SUBMIT with eight completion entries reserved, then ABORT
     - COMPL_FULL, one record per accepted job
     - TOP-QUE-02
   * - SUBMIT during an abort, SUBMIT when halted
     - ABORTING, HALTED
     - TOP-ABT-03, TOP-RST-03, TOP-ERR-09, 10
   * - unmapped address, write to a read-only register
     - PSLVERR, no effect, read 0
     - TOP-REG-01 to 03
   * - misaligned or unmapped address and read-only writes between
       back-to-back transfers
     - PSLVERR on that transfer alone, no effect on the next one, no record
       removed by a write to COMPLETION
     - TOP-APB-01, 02
   * - SLVERR on the last writes of a job
     - status 3, CNT_BUS_ERR whole when the record is seen
     - TOP-CNT-03
   * - uncorrectable read in the last row
     - MEMERR in that job's record, counted when the record is seen
     - TOP-CNT-02
   * - SLVERR, DECERR
     - status 3, IRQ ERROR, CNT_BUS_ERR
     - TOP-ERR-01, 02, 11, 13, 14
   * - unknown RID or BID, RLAST early or missing, EXOKAY
     - status 4, IRQ ERROR, CNT_PROT_ERR
     - TOP-ERR-03 to 08, 12
   * - ABORT from 6 cycles before to 8 after the last B of a job
     - aborted before the B, done at it and after, planes exact when done
     - TOP-ABT-07
   * - ABORT from 3 cycles before to 3 after a SLVERR R beat or B
     - aborted before the response, status 3 and IRQ ERROR at it and after
     - TOP-ABT-08, 09
   * - R beat or B on an ID with no burst outstanding, engine idle
     - one CNT_PROT_ERR count each, no interrupt, next job done and exact
     - TOP-ERR-15 to 20
   * - lost response
     - drain timeout, HALTED, IRQ HALT, records pushed
     - TOP-ERR-09, 10
   * - reset in mid-traffic, in a rectified job, in an abort drain
     - outstanding bursts abandoned, reset values, no record of the
       interrupted job, next job exact
     - TOP-RST-01 to 04
   * - reset of two edges at the start of a job, with reads, writes or W
       beats outstanding, around the last B, in a done job's wait for reads,
       just after an ABORT, with jobs queued and a record unread
     - every register at its reset value, no burst of an interrupted or
       queued job, next job exact with tag 0
     - TOP-RST-05 to 13
   * - reset while halted
     - HALTED cleared, STATUS 0 in the first cycle
     - TOP-ERR-09, 10, TOP-RCT-08
   * - single and double SECDED flips
     - class rule, counts, MEMERR
     - TOP-ECC-01 to 27
   * - double flips in the filter's store, mark and link words
     - pixel written as 0xFFFF with 0x40, pixel written as it came with
       MEMERR, region kept with the owner of the link flagged; counts,
       MEMERR in the record, CNT_SPECKLE
     - TOP-SPK-ECC-02, 03, 05, 06, 09 to 14, 16, 18, 20, 21
   * - flip on a mark word that the walker writes again
     - never read, nothing counted, output exact
     - TOP-SPK-ECC-07
   * - double flips in the labeller's row lines, row-above line, root lists
       and root parent and fields words
     - pixel invalid for the region search, vertical join broken or region
       kept, removal recomputed, owner flagged, counts, MEMERR in the
       record, CNT_SPECKLE
     - TOP-SPK-ECC-24, 25, 27 to 29, 31, 32, 34, 36 to 38, 40 to 42, 44, 46
       to 48, 70
   * - double flips in the records of regions that merge
     - region of the word's slot kept, slot flagged at every damaged read,
       repairs, counts, MEMERR in the record, CNT_SPECKLE
     - TOP-SPK-ECC-50, 52, 54, 56, 58, 59, 61, 62, 64 to 69
   * - flip on the row-above word that the last row writes
     - never read, nothing counted
     - TOP-SPK-ECC-46
   * - double flips in free-list and pending-list words of the region pool
     - entry dropped for the job, taking pixel or the pixel decided as the
       word leaves flagged, region decided as without the error; both words
       of one take damaged keeps the new region; counts, MEMERR, CNT_SPECKLE
     - TOP-SPK-ECC-74, 75, 77, 78
   * - double flips in parent and fields words of pool entries, the frame of
       DR-17 included
     - region of the root found kept, pixel above the lookup or the entry's
       pixel flagged, counts, MEMERR, CNT_SPECKLE
     - TOP-SPK-ECC-80, 82 to 85, 87 (a second damaged parent word on a
       repair's hops), 88 (with a cut join in the region), 89 (an entry with
       both words damaged, the stated exception), 90 (a check's repair that
       finds the open run's root), 91 (a check's repair past a damaged
       parent word of a merged-away winner)
   * - pending-list and free-list double errors in every few rows until FREE
       falls below 8 (DR-18)
     - low-pool rule keeps new regions, frame completes, output, counters
       and CNT_SPECKLE as the model
     - TOP-SPK-ECC-71, 72; over 2048 rows at widths 16, 64 and 256 in the
       model only (``test_list_errors_in_every_row_of_a_long_job``, under
       ``make test-long``)
   * - abort with pool entries taken and pending
     - aborted record, next job from the counter with empty lists, exact
     - TOP-SPK-42
   * - uncorrectable grid node
     - node taken as zero, lookups moved, pixels of both cameras poisoned
     - TOP-ECC-10
   * - abort with eight reads outstanding during strip fills
     - aborted record, no AR or AW after the acknowledge, next job exact
     - TOP-ABT-04
   * - unused prefetch answered 1,500 cycles after the last B
     - record only after the read is back, next job exact
     - TOP-RCT-07
   * - unused prefetch answered 6,000 cycles after the last B
     - drain timeout, aborted record, HALTED, late beats as protocol errors
     - TOP-RCT-08
   * - output planes that overlap each other or an input plane
     - the job ends done, every byte of each output plane written once,
       contents left undefined by the overlap not compared
     - TOP-BYP-10, 11
   * - SPK_SIZE and SPK_DIFF at 0 and 255, SPK_SIZE 0 with SPK_DIFF not 0
     - accepted (no refusal applies), filter off at SPK_SIZE 0
     - TOP-SPK-04, 05, 23, 24
   * - SPECKLE written with every bit set while jobs are queued
     - reserved bits read 0, the queued jobs keep their own values
     - TOP-SPK-23
   * - a pixel written as disparity 0xFFFF with VALID set that the model keeps
     - mismatch in ``check_output``, in the planes of aborted jobs too
     - every test
   * - abort and reset with rows held in the filter, and while they drain
     - aborted records, no AR or AW after the abort, written bytes as the
       model, next job exact
     - TOP-SPK-25 to 28
   * - descriptors with the filter on and a height of 1 to 7 or a width
       outside MIN_WIDTH to MAX_WIDTH
     - REFUSE bits, SUBMIT_TAG[8] low, STATUS unchanged
     - TOP-SPK-RND-02, 05
   * - stripe descriptors breaking the W limits and each STRIPE rule, at the
       default build and at MAX_WIDTH 256 with D = 128
     - REFUSE bits 16 or 23 with INVALID (18 too where D fails), nothing
       queued; the descriptors at each limit accepted and exact
     - TOP-STR-REF-01, 02
   * - abort in the second pass with 8 reads and 8 writes outstanding, and in
       the changeover with held reads
     - aborted record, no AR or AW after the abort, no later pass, next job
       exact
     - TOP-STR-ABT-01 to 03
   * - SLVERR on a read and a write of the second pass, RLAST early and EXOKAY
       there
     - status 3 or 4, no burst of a later pass, next job exact
     - TOP-STR-ERR-01 to 04
   * - read responses lost in the changeover
     - drain timeout, aborted record, HALTED, late beats as protocol errors
     - TOP-STR-ERR-05
   * - reset in the second pass and in a changeover
     - reset values, no record, next stripe job exact with tag 0
     - TOP-STR-RST-01 to 03
   * - single and double flips in every RAM class in the second pass
     - class rule in that pass only, counts, MEMERR
     - TOP-STR-ECC-01 to 16

Checked counters
----------------

Every job test reads CNT_DONE and CNT_ABORTED against the register-level
model, CNT_BUS_ERR and CNT_PROT_ERR against the responses the memory model
had accepted, all twelve ECC counters against the model, and CNT_CYCLES
against the ideal W H D / LANES as a lower bound. The throughput tests
compare CNT_CYCLES with the limits, TOP-PRF-09 and 10 in the default set and
TOP-PRF-01 to 07 under ``make test-long``. After a reset, TOP-RST-01 reads
CNT_DONE and TOP-RST-03 CNT_ABORTED as 0, TOP-RST-05 to 13 and TOP-STR-RST-03
read every counter as 0, and the job that follows checks every counter
from 0. TOP-REG tests check every counter's
reset value and CMD.CLEAR_COUNTERS. CNT_MISSES is checked exactly in every
job test that completes normally: 0 without rectify, and the strip fills of
both cameras that the model's cache replay allocates with it. After an abort
it is only bounded, because the fills allocated before the stop depend on
timing.

The cases in which a job turns the speckle filter on also read CNT_SPECKLE
and the class 6 ECC counters after each job, against the model: the removed
pixels of the job, 0 after a job with the filter off. ``check_removed`` then
requires CNT_SPECKLE to equal the removed pixels written. After an abort the
count of a job depends on where it stopped, so the written removed pixels
must not exceed CNT_SPECKLE, which must not exceed the model's count of the
whole frame. With a queued job aborted as well, only the upper bound is
checked, because the specification does not say whether the records of
queued jobs load CNT_SPECKLE. The other cases leave these five registers
alone (see Open points).

The specification has STATUS.RUNNING high for CNT_CYCLES + 2 cycles of every
job, so TOP-CNT-01 measures CNT_CYCLES against RUNNING. ``watch_job`` polls
STATUS back to back and reads CNT_CYCLES on every fourth transfer. Until
RUNNING falls, CNT_CYCLES must hold the value of the job before. The STATUS
samples bound the cycles that RUNNING is high to three or four values, and
the first read after the fall plus 2 must lie within those bounds. The
difference between RUNNING's cycles and CNT_CYCLES must also be the same for
every job of the test, from 1,800 to 345,000 cycles, which a lost, doubled or
late carry between the counter's halves would break. Jobs polled at periods
of two, three and four cycles narrow that difference, which must still
include 2 at the end. TOP-CNT-01 to 03 read
the counters in the transfer right after the one that returns the record,
because an event counted late at its source must still be in its job's
totals once the record can be seen. The median lines are the last RAM that a
job reads, and the last row's writes carry its last responses.

The SECDED injection holds one armed flip per RAM, and a second flip armed
in the same RAM replaces the first, so TOP-CNT-02 puts its two flips in two
jobs.

Abort against a job's end
-------------------------

The interface specification orders an ABORT against a job's last B, or
against an error response, by the cycle of each at the ports, so these tests
need an ABORT whose access phase lands on an exact edge. The memory answers
at fixed latencies, in order and without back-pressure, so a job repeats its
responses edge for edge after every reset. TOP-ABT-07 to 09 run the job once
from reset without an ABORT and take the anchor: the edge of the last B
(whose last R beat must come before it) or of the SLVERR response, counted
from the SUBMIT's access phase. Each offset is then a new run from reset,
with the same writes before the SUBMIT. ``abort_anchor`` starts the ABORT
write two edges before its target, and ``check_anchor`` fails the run if the
access phase missed the target or the anchor moved, and for the last B also
if the number of B responses differs from the first run.

The expected record, counters and IRQ_STATUS of each run come from the
register-level model, with the abort and the job's end applied in the order
that the offset gives. A done run loads the expected planes, which must be
written whole and exact. An aborted run loads them as partial planes, whose
written bytes must match the model.

Reset tests
-----------

The engine has one clock and one synchronous reset, so every reset test
applies ``rst_n`` alone. The memory model is reset with the engine, as the
interface specification requires (Reset), because responses to abandoned
bursts would otherwise arrive as stray responses. tb_top changes ``rst_n`` on
a falling edge and starts the next APB setup phase on the edge where it
rises, so that access falls in the first cycle after reset. The length given
to ``reset`` and ``reset_at`` is the number of rising edges with ``rst_n``
low, which a copy of tb_top with a counter on ``rst_n`` confirmed for lengths
of 1 and 2. In every test
asg_top_sva requires PREADY, the interrupt and every AXI valid and ready
output to be low from the second edge of reset, and tb_top requires the
control outputs to be known whenever reset is released.

.. list-table::
   :header-rows: 1

   * - Test
     - Reset during
     - Access in the first cycle after reset
   * - every test
     - power-up from random register state
     - none (the script starts one cycle later)
   * - TOP-RST-01
     - a bypass job after 20 bursts, and again after 35
     - ID read, then SUBMIT (refused, zero descriptor)
   * - TOP-RST-02
     - a rectified job halfway, strip fills and grid reads in flight
     - IRQ_ENABLE write
   * - TOP-RST-03
     - an abort drain with reads outstanding
     - STATUS read
   * - TOP-RST-04
     - a bypass job with eight reads and eight writes outstanding
     - STATUS read
   * - TOP-ERR-09, 10, TOP-RCT-08
     - the halted state after a drain timeout
     - STATUS read
   * - TOP-APB-01
     - seven short resets with the engine idle
     - write to ID, misaligned read, SIZE write, ABORT, COMPLETION read and
       write, IRQ_ENABLE write
   * - TOP-RST-05
     - the first 41 cycles of a job
     - ID read
   * - TOP-RST-06
     - a bypass job with one, five and eight reads outstanding
     - ID read
   * - TOP-RST-07
     - a bypass job inside a write burst, five bursts waiting for their B
     - ID read
   * - TOP-RST-08
     - as TOP-RST-04
     - ID read
   * - TOP-RST-09
     - a bypass job from 11 cycles before its last B to 17 after it, and
       with its record unread
     - ID read
   * - TOP-RST-10
     - a rectified job's wait after its last B, with four read bursts of
       unused prefetches held back
     - ID read
   * - TOP-RST-11
     - an abort of a bypass job with eight reads and four or five writes
       outstanding, 1 to 6 edges after the ABORT
     - ID read
   * - TOP-RST-12
     - as TOP-RST-02
     - ID read
   * - TOP-RST-13
     - a bypass job with eight reads outstanding, three jobs queued, a record
       unread and the interrupt pending
     - ID read
   * - TOP-STR-RST-03
     - as TOP-STR-RST-02
     - ID read

TOP-RST-05 to 13 and TOP-STR-RST-03 hold ``rst_n`` low for two edges, the
minimum of the interface specification. At the reset the script loads the
expected planes and read regions of the next job in place of the interrupted
one's, so a burst of an interrupted or queued job after the reset fails the
scoreboard. Every register of the map then reads its reset value, and after
200 idle cycles no burst may be outstanding. The next job must be exact with
a done record of tag 0, and COMPLETION must read 0 after it. With the reset
line of TOP-RST-13 removed from its script, the run failed on the register
values and on reads of the queued jobs outside the next job's planes. The
bursts outstanding at each reset in the table were seen through a copy of
tb_top with a monitor on ``rst_n``. These tests and TOP-RST-01 to 04 and
TOP-STR-RST-01, 02 were run with ``python3 dv/run_tests.py`` on their IDs in
the simulator, and all pass.

Not tested: a reset in the middle of an APB transfer, a reset of a single
cycle while a job runs (the interface specification requires two, because
the unit resets are registered, see the asg_pwr notes), and a reset with
writes outstanding in a rectified job (TOP-RST-02 and 12 reset with reads
only outstanding, and writes are outstanding at reset only in TOP-RST-04,
07, 08, 11 and TOP-ERR-10).

Idle checker
------------

The engine is idle when ``rst_n`` is high, the queue is empty, the sequencer
is in IDLE and ``job_clear`` is low. In every idle cycle the checker asserts
that every RAM wrapper has its select low (``en`` of a one-port RAM, ``wen``
and ``ren`` of a two-port RAM) and that the clock enables of asg_warp,
asg_rcache, asg_census, asg_cost, asg_sgm, asg_select and asg_post are off.
The pipeline unit enables may be on only in the first cycle after reset and
in the cycle after ``job_clear``, when the unit resets are low. The asg_rd
and asg_wr enables must be off as well, except in the first cycle after
reset, in a cycle in which the bus offers an R beat or a B response and the
two cycles after it, and while the engine is halted, as the asg_pwr page
describes under Clock enables. The RAM selects are checked in every idle
cycle, those included.

The RAM wrappers run on gated clocks that stop while the engine is idle, so
their checkers sample on the free clock, which the part bound into
``asg_top`` publishes in the package ``asg_idle_pkg`` together with the idle
state. A RAM wrapper added anywhere in the design is checked without further
work. In a unit testbench nothing drives the package and the RAM checkers
stay silent.

On the synthesis path of the wrappers, the small arrays are ``asg_ram_flops``,
which clocks each word through its own clock gate. A checker bound to that
module asserts in every idle cycle that every word clock enable and the read
clock enable are low. Only TOP-RAM-01 builds this path, since every other
test uses the behavioural array, so the other runs report no flop arrays.

Every top-level run prints one line with the idle cycles, the RAM selects
checked, the word and read clock enables checked in the flop arrays and the
idle gaps of 16 cycles or more that end in a SUBMIT, counted after reset and
after a job. The cover points ``c_idle``,
``c_gap_after_reset`` and ``c_gap_between_jobs`` count the same events for
``make coverage``. TOP-QUE-01 waits 200 cycles after reset, and TOP-ABT-01
and 02 wait 200 cycles between the aborted and the next job. In the
simulator of ``make test-top`` these runs gave:

.. list-table::
   :header-rows: 1

   * - Test
     - Idle cycles
     - RAM selects checked
     - Gaps after reset
     - Gaps between jobs
   * - TOP-REG-01
     - 410
     - 14,760
     - 0
     - 0
   * - TOP-QUE-01
     - 269
     - 9,684
     - 1
     - 0
   * - TOP-ABT-01
     - 300
     - 10,800
     - 1
     - 1
   * - TOP-ABT-02
     - 306
     - 11,016
     - 1
     - 1
   * - TOP-RAM-01
     - 749
     - 26,964
     - 1
     - 1

All 36 RAM wrappers are checked in every idle cycle, in every build of the
default set. In TOP-RAM-01 the checker also saw 241,178 word and read clock
enables low in the 28 flop arrays (the DEPTH word enables and the read enable
of each array, in each idle cycle). Over the 100 tests of ``make test-top``
on this RTL the checker saw 97 idle gaps after reset and 32 between jobs, and
it fired in none of the runs. The deliberate test bugs D01 to D04 of
``dv/mutants/directed.tsv`` show that the checker fires on a RAM select, a
unit enable and a word clock enable left on while idle. D04 leaves word 0 of
every flop array enabled and is caught by TOP-RAM-01.

Rectification cache model
-------------------------

The cache policy of the interface specification is replayed per camera by
``dv/model/asgmodel/rcache.py`` over the coordinate stream of a job. It
gives the strip fills in allocation order with their lines, the row requests,
the miss count, every RAM write of the fills and, per coordinate, the RAM
words read. The generators take CNT_MISSES, the expected read bursts and the
cache-mode flip sites from it. Its own tests in ``dv/model/test_model.py``
check it against properties that do not reuse its code:

- every used tap's strip is held in the line whose words are read, at the
  lookup that reads it, and a strip only ever sits in set (c + 2b) mod 4;
- each victim is the least recently used way of its set, counting demand
  lookups and allocations but not prefetch hits;
- fills request only rows and bytes of the image, and each strip row goes
  out as one or two bursts under the read port's split rule;
- the identity grid at 640x480, 8 bits, fills each of the 304 strips of the
  image exactly once and requests each image byte once;
- pixels read through the four banks equal SciPy's ``map_coordinates``
  (order 1, mode nearest) within the rounding of 0.5;
- hand-worked streams for the age order, both prefetches and a short last
  column.

Replayed on the 640x480 scenes, the identity grids fill exactly the image's
strips at 8 and 12 bits (304 and 608 per camera) and the radial terrain grid
fills 299. The 1024x480 12-bit radial grid of TOP-PRF-08 fills 10,860 strips
per camera, 11 times its 974 strips.

Stripe mode model
-----------------

The model runs a stripe job as the interface specification defines it: each
pass is a job on the sub-image of its input columns, with the bypass images
cut to those columns and, with rectification, the grid cut to the pass's
nodes while the taps clamp to the whole W x H image. The cache is replayed
per pass from empty, with the right prefetch stopped at the pass's last
strip column CL. The cores of the passes are stitched into the planes, and
CNT_SPECKLE counts the removed pixels inside the cores. The model never
compares a stripe result with a full-width one, because the paths restart
at every stripe edge. Its tests in ``dv/model/test_stripe.py`` check:

- the passes of the specification's table, and over every W from MAX_WIDTH
  + 1 to 2048 and every PASS and MARGIN that some D accepts, at MAX_WIDTH
  1024 and 256: cores that tile [0, W), boundaries on multiples of 16,
  margins of exactly 16 MARGIN, at most 32 passes;
- the margin bound: for six settings of W, D, window, pixel size and
  rectification, the costs and rectified pixels of every core pixel equal
  those of a full-width run of the model, and a margin of D pixels gives
  other costs;
- the STRIPE rules per build, whose largest accepted D matches the
  specification's table;
- the cache per pass: with the identity grid each pass fills exactly the
  strips of its input columns, where the prefetch of the whole row would
  fetch the next column, and the pixels read through the banks equal the
  pass's rectified pixels.

The last step of the pass procedure moves a last pass narrower than
MIN_WIDTH to the left. It can apply only when 2 x 16 MARGIN is below
MIN_WIDTH, which the margin rule excludes, so no accepted descriptor reaches
it and no top-level test can construct it. The model test over every width
and stripe shows that it never applies, and a second test shows that it
does apply to refused STRIPE values (passes of 128 with a margin of 16).

The 2048-pixel throughput target of the stripe feature is measured at 2032
pixels, because a rectified job is at most 2033 pixels wide.

SECDED injection
----------------

A flip is armed by the script line ``flip SITE ADDR WRITES BIT [BIT]``. The
testbench include ``dv/tb/tb_flip_sites.svh`` (compiled with
``+define+ASG_TB_FLIP_SITES``) defines ``tb_flip``, which passes the word
address, the write count and a mask of the named stored bits to the
``arm_flip`` task of one behavioural RAM array. Site names give the class, the
camera or path and the line or bank: ``cache_l2``, ``pix_r3``, ``desc_l0``,
``path_upleft1``, ``grid``, ``median``, and for the speckle filter the RAM and
the bank of a held row: ``spk_store5``, ``spk_mark5``, ``spk_link5``, or the
labeller's RAM alone, addressed by word: ``spk_lines``, ``spk_up``,
``spk_list``, ``spk_parent``, ``spk_fields``. An unknown site fails the test.

Each test arms its flip before SUBMIT with a write count that makes it land
on the write of the word in row H/2, so the damage appears mid-frame and at a
point that the model can name exactly. One stored bit, data or check, gives a
correctable error and two give an uncorrectable one. The bits are drawn over
the whole stored word. ``dv/model/asgmodel/ram_map.py`` turns the site,
address, write count and mask into the model's damaged items, one entry per
read of the word, following the RAM organisation of each unit note. The
generator then checks that a single flip leaves the model output unchanged
and that a double flip flags at least one pixel, so no test can pass
vacuously.

.. list-table::
   :header-rows: 1

   * - Class
     - Word of row r
     - Reads of the word
     - Damage of an uncorrectable read
   * - 0 cache data, streaming
     - job word n = r R + w in bank n mod 4 at (n >> 2) mod 512, write
       n / 2048 + 1
     - 1
     - the 8 (or 4) pixels of the word poisoned
   * - 0 cache data, cache mode
     - a word of a fill in the middle half of the camera's writes, write
       count found by replaying the fills through the word map
     - each coordinate that reads the word until a later fill writes it
     - the taps read from the word count as 0 and the pixel is poisoned
   * - 1 census pixel lines
     - line r mod 6, word of 4 columns, write r / 6 + 1
     - passes r + 1 to min(r + 6, H + 2)
     - the 4 pixels poisoned in the descriptors of row pass - 3
   * - 2 descriptor lines
     - line r mod 4, address of the column, write r / 4 + 1
     - each output row whose window holds r, except the one that takes r live
     - descriptor zero (left: with zero gradients in its centre-row use)
   * - 3 path rows
     - bank x mod 2, address (x / 2) MAX_G + g, write r
     - 1, in row r by the next pixel of the path
     - path restart at that pixel
   * - 4 grid rows
     - node (i, j) at (j mod 3) MAX_NX + i, write j / 3 + 1
     - once per output row in which the node has a nonzero weight
     - node taken as zero in that row, pixels of both cameras poisoned, and
       the lookups use the coordinates computed with it
   * - 5 median lines
     - address of the column, write r + 1
     - 1, in row r + 1 or the flush
     - (x, r - 1) and (x, r) as 0xFFFF in output row r, (x, r) in row r + 1,
       margin of (x, r) zero
   * - 6 delay store, marks, links
     - bank r mod SPK_HELD, address of the column, write counted over the
       earlier uses of the bank (see Speckle filter)
     - 1 (store: at a flag or at emission; marks: at emission, none when the
       walker writes again; links: by the walker), or 0
     - store: pixel written as 0xFFFF with 0x40 and not removed; mark: pixel
       written as it came with MEMERR; link: region kept, owner flagged

Every TOP-ECC test runs one job of width 64 to 100, height 12 to 16 and D = 32 with
window 1 (TOP-ECC-18 and 19 run 256x40 to make lines refill), random memory
latency and a random start state, and checks the output planes byte for
byte, all twelve ECC counters, CNT_MISSES, the record with its MEMERR bit and
IRQ_STATUS.ECC.

.. list-table::
   :header-rows: 1

   * - Class
     - RAMs
     - Single flip
     - Double flip
     - Every RAM of the class
   * - 0 cache data
     - 8 (4 banks a camera)
     - TOP-ECC-01
     - TOP-ECC-02
     - TOP-ECC-20, 21
   * - 1 census pixel lines
     - 12 (6 lines a camera)
     - TOP-ECC-03
     - TOP-ECC-04
     - TOP-ECC-22, 23
   * - 2 descriptor lines
     - 8 (4 lines a camera)
     - TOP-ECC-05
     - TOP-ECC-06
     - TOP-ECC-24, 25
   * - 3 path rows
     - 6 (2 banks a path)
     - TOP-ECC-07
     - TOP-ECC-08
     - TOP-ECC-26, 27
   * - 4 grid rows
     - 1
     - TOP-ECC-09
     - TOP-ECC-10
     -
   * - 5 median lines
     - 1
     - TOP-ECC-11
     - TOP-ECC-12
     -
   * - 6 delay store
     - SPK_HELD banks
     - TOP-SPK-ECC-01
     - TOP-SPK-ECC-02, 03
     - TOP-SPK-ECC-15, 16
   * - 6 marks
     - SPK_HELD banks
     - TOP-SPK-ECC-04
     - TOP-SPK-ECC-05 to 07
     - TOP-SPK-ECC-17, 18
   * - 6 links
     - SPK_HELD banks
     - TOP-SPK-ECC-08
     - TOP-SPK-ECC-09 to 14
     - six banks in TOP-SPK-ECC-19, 20
   * - 6 row lines
     - 1
     - TOP-SPK-ECC-23
     - TOP-SPK-ECC-24, 25, 47
     - TOP-SPK-ECC-39, 45, 46
   * - 6 row-above line
     - 1
     - TOP-SPK-ECC-26
     - TOP-SPK-ECC-27 to 29, 48
     - TOP-SPK-ECC-39, 45
   * - 6 root lists
     - 1
     - TOP-SPK-ECC-30
     - TOP-SPK-ECC-31, 32
     - TOP-SPK-ECC-39, 45, 46
   * - 6 parent words
     - 1
     - TOP-SPK-ECC-33, 49, 57, 60
     - TOP-SPK-ECC-34, 38, 50, 54, 58, 59, 61
     - TOP-SPK-ECC-39, 65, 67
   * - 6 fields words
     - 1
     - TOP-SPK-ECC-35, 43, 51, 53, 55, 63
     - TOP-SPK-ECC-36, 44, 52, 56, 62, 64, 66, 68, 69
     - TOP-SPK-ECC-39, 45, 46, 65, 67

TOP-ECC-20 to 27 arm one flip, single or double, in a word of every RAM of a
class before SUBMIT, in the rows around H/2 that reach each line, so all 36
RAMs of the default build take an injection in ``make test``. The generator
requires each flip to be read at least once in the model, and the counters
are checked as the sum over the RAMs. The camera of TOP-ECC-01 to 12 is drawn
at random. TOP-ECC-13, 14 and 15
put a double flip into a right-camera word of the cache data, the census
pixel lines and the descriptor lines, where the damaged descriptors are
matched by other left pixels, all of which must be flagged.

TOP-ECC-09 and 10 run a rectified job with a radial grid and flip a node
drawn over the whole grid. TOP-ECC-16 and 17 flip a cache-mode word of a
radial grid job, and TOP-ECC-18 and 19 a word of a thrashing 12-bit job that
a later fill writes again, so the reads stop at the rewrite.

Beyond the listed tests, a sweep of 80 runs placed the single and the double
flip of each reachable class in rows 0, 1, H/2, H - 2 and H - 1 (row 1 for
the path rows in place of 0), the descriptor lines also with windows 3 and 5,
and the cache also with 12-bit pixels. Every run matched the model. To show that the
tests can fail, we moved each double flip to the next word and each single
flip past the last write of the job. Every double-flip test then failed on
its output or record, and every single-flip test failed on its ECC_CORR count.

Speckle filter
--------------

The filter's tests use the stereo pairs of the model's speckle scene
generator (``dv/tests/cases/gen_speckle.py``), whose true disparity holds the
shapes of one family: blobs, combs, U shapes, spirals, slivers, border
shapes, a checkerboard, limit pairs, dense tiles or noise. The census window,
the aggregation and the median blur those shapes, so a generator cannot
assume them. Each one runs the model, measures the regions of the median
plane with the filter's own rule and requires the feature that the test is
for, drawing a new pair up to 12 times until the plane has it. The measured
regions are printed at the top of ``script.txt``. A labeller that sees one
row at a time meets a merge wherever pieces of a region that are separate in
the rows above join in a row, so the comb, U and spiral tests count those
merges per region and row.

A prong needs about three pixels to survive the matcher, so the combs at the
top have fewer prongs than the generator's planes, which reach 64 and go to
the filter's unit testbench directly. The regions of TOP-SPK-03, removed and
kept, join up to 8 pieces in one row. The area and difference limits are chosen after the median plane
is known, because the plane does not depend on SPK_SIZE or SPK_DIFF: SPK_SIZE
is set to the area of a region that another short region exceeds by one, and
SPK_DIFF to a difference at which both the joins at it and those one above it
decide a removal.

Removed pixels count as invalid in the accuracy figures of TOP-SPK-ACC-01 to
03, as the specification makes them invalid, so density is that of the
filtered plane. The model's figures with SPK_SIZE 100 and SPK_DIFF 16 are:

.. list-table::
   :header-rows: 1

   * - Test
     - Within 1 pixel
     - Density
     - Pixels removed
   * - TOP-SPK-ACC-01, terrain, 8 bits
     - 99.65%
     - 99.07%
     - 253
   * - TOP-SPK-ACC-02, terrain, 12 bits
     - 99.79%
     - 97.73%
     - 221
   * - TOP-SPK-ACC-03, terrain, 8 bits, radial grid
     - 99.59%
     - 99.22%
     - 111

The dense scene packs tiles up to SPK_ROWS tall that end in the same rows, so
regions complete in bursts. At 640x480 it removes 93,682 pixels (30%), so
its run measures the walker against the 2.3 cycles per pixel of the
requirements at D = 32. At width 64 the spare row is shortest, and
TOP-SPK-PRF-11 prints its rate in the default set with no limit.

SECDED injection into the filter's RAMs (REQ-SPK-07) follows the per-pixel
schedule of the unit note. Pixel (x, y) owns word x of bank y mod SPK_HELD
in the delay store, the marks and the links, and each use of a bank is one
row. The model (``speckle.speckle_errors``) counts the writes of every earlier
use of the bank to find the write that a flip lands on, and the next read of
that word before its next write meets it:

- delay store: one write at input, one read and one write-back for a flag on
  the pixel, then the read at emission;
- marks: one write at input, a second by the walker when the region is
  removed, then the read at emission, so a flip on the input write of a
  removed pixel is never read;
- links: one write when the slot stops being a list tail, and one read by
  the walker for each slot of a removed region that is not a tail.

Which slots are tails, and whether a slot of a kept region writes its link,
depend on the labeller's order, which the specification does not fix. The
model decides a link only from the rules that it does fix: a region's first
labelled pixel starts its record and list A, the second starts list B, and
the others are appended to A and B in turn. Where the first k + 2 pixels of a
region in labelling order (zig-zag) each join a pixel labelled before them,
the link of the k-th is written once and read once, whatever merges come
later. Where every pixel of the region does so, its last two pixels are the
tails. Every other link flip raises ``Undecided``, and so does a region with
a damaged link and another link flip, because the walker's order between its
two lists decides which word it meets first. The generators only draw link
targets that the model decides, in slots whose earlier uses it decides too.
A region whose top row has one piece of fewer than three pixels is not
enough: its third pixel in labelling order can start a record of its own.

The tests run jobs of 64x24 or 64x32 (333x20 for TOP-SPK-ECC-22) on the
spiral, limit and random scenes at D = 32, with the flips armed before
SUBMIT, mostly in the middle third of the rows. Each checks the planes, the
class 6 counters, MEMERR in the record, IRQ_STATUS.ECC and CNT_SPECKLE with
``check_removed``. The generator requires every flip to be read exactly once
in the model (none for TOP-SPK-ECC-07), so a flip that misses its word fails
generation. To show that the tests can fail, we moved each double flip to the
next column, each single flip four writes later and the flip of
TOP-SPK-ECC-07 onto the walker's write. Every test then failed on its
output, its counters or its record.

The labeller's RAMs are single instances, and the model walks the plane in
labelling order to apply the labeller's per-pixel schedule of the unit note.
A flip is met by every read of its word before the next write:

- row lines: word {y mod 3, x} is written by pixel (x, y) and read once at
  its first slot;
- row-above line: word x is written by every row and read by the next, so
  its n-th write is met by pixel (x, n) and the last row's write is never
  read;
- root lists: word {y mod 3, x} is written after the decision of pixel
  (x, y) and read once in row y + 2, the two extra rows included;
- parent and fields words of a slot: written at the creation of a region, at
  merges, replays, run ends and repairs, and read by lookups, root-list
  checks and repairs, as the method of the unit note gives them (see below).

A double error in a row line takes the pixel as invalid for the region
search, and one in the row-above line drops the join into the pixel below.
The model forms the regions from the joins that are left, so a dead pixel or
a broken join can split a kept region into parts that are removed
(TOP-SPK-ECC-25, 28). A damaged completion entry or record word keeps its
region. The pixel that owns the damaged word is flagged, a record word at
every damaged read, and each flag reads and writes back the store word as for
a link.

Row-line, row-above and root-list words are decided everywhere, since each
is read once. For the parent and fields words the model
(``speckle_records.RecordSchedule``) runs the labeller's method of the unit
note pixel by pixel in labelling order:

- creations, and lookups of one or two parent hops with the fields read of
  the root, unless the root is that of the run or the window holds it;
- merges won by the older root, with the loser's parent word and
  merged-away mark, and the replays that the row-above words carry;
- run-end records, root-list entries, the checks two rows later and the
  hand-overs;
- the window of six slots, which decides only whether a read is made, since
  every value read is the current one;
- the repairs, after which the labeller goes on with the region kept.

It counts the writes of each word over the job, so a flip lands on its write
in any use of a bank, and every read between that write and the next meets
it. After an uncorrectable read later pieces meet the region as a kept
region, and a parent word that stays damaged counts at each later read.
Without flips the schedule hands over exactly the regions that the rule
removes, each at its completion entry and named by its root, and no lookup
needs a third hop, on 300 random frames in the model's tests. Where a region
never merges it gives the reads of the closed forms ``parent_reads`` and
``fields_reads``, and the cases of TOP-SPK-ECC-01 to 48 are generated as
before.

The unit note leaves four points open. The model takes each of them in
every way listed and refuses a flip (``Undecided``) whose reads, flags or
kept regions differ, and the generators draw no such target:

- Whether a frozen slot counts as one of the six slots of the window. A slot
  may freeze after a pixel with three links, a flag, a repair, a hand-over
  or a region turning kept, and at any pixel once four regions have been
  handed over, since the queue may then be full.
- Whether hop 2 follows a hop 1 taken from the window. The note says that
  the slot named there is a root, but in its own 3 x 4 example the label of
  row 1, column 3 is replayed to the root of row 0, column 1, which loses to
  that of column 0 one pixel before row 2 reads the label. Hop 2 is made
  there under either reading.
- Which slot a run names that starts joined above only to a kept label, or
  to a region whose record is kept: the root found, a region of its own (a
  creation write) or none. Its run end writes the kept mark there.
- Whether a kept run skips the fields read of a lookup that finds its own
  root, as a run that is not kept does.

Two more points are read one way, because the interface rule that a damaged
record keeps its region decides them. A root-list repair in the two rows
after the last writes its kept mark, although the note says those rows write
nothing, or the root of a merged-away record would stay live. And where the
pixel whose check repairs a record starts a run under the root found, or
merges its run into that root, that run is the run being labelled and is
kept.

A double flip in a root-list entry of a region to be removed other than its
completion entry is refused too, because the interface specification gives
no rule for the root lists. Record flips do not go with a damaged row-above
word, whose lost replay can add repair reads.

TOP-SPK-ECC-23 to 48 draw their targets from the model's walk: a pixel of a
removed or a kept region, a pixel or join whose loss changes the removal, a
pixel that merges, a word carrying a replay, completion and empty entries,
roots with several lookups or record writes, and the first and last rows.
The generator requires every flip to be read as often as the schedule gives
(never, for the last row's row-above write in TOP-SPK-ECC-46), and a double
flip that decides a removal to change the pixels removed. To show that the
tests can fail, we edited a copy of each case script, one flip at a time:
each double flip moved to the next word, each single flip past the last
write of the job, and the row-above flip of TOP-SPK-ECC-46 one write
earlier. All 43 edited copies failed on the output, a counter, CNT_SPECKLE
or the record. Beyond the listed tests we ran 80 jobs of one flip over every
kind of target and seven scene families, and 60 jobs of two or three flips
at widths 64, 128 and 333 and in the SPK_ROWS 8 build. All 127 jobs that
could be generated matched the model. The other 13 found no scene with their
targets within 30 draws, or asked for a root-list double that the model
refuses.

TOP-SPK-ECC-49 to 69 take their targets from the model's schedule without
flips: the winner's root, a root merged twice, a merged-away mark, a root
that loses later, a word read at hop 2, a root whose region meets a kept
one, the record that the completion check hands to the walker, and records
met by a repair in the slot where the pixel's run takes the root found. A
target is drawn only where the model decides the flip, and the generator
requires it to be read, and a double flip in a region to be removed to
change the removal. In every scene we drew, a parent word read at hop 2 is
read before by a hop 1 lookup, because a hop 2 read from the RAM needs a
region whose joins are not transitive, as in the note's example. The double
flip of TOP-SPK-ECC-59 therefore keeps the region at its first read, and no
two-hop read follows. To show that the tests can fail, we edited a copy of
the case script of each of the 14 that pass, moving each double flip to the
next word and each single flip past the last write of the job. All 14 copies
failed on a counter or the record.

Seven of the new tests failed on the RTL as first written, and pass since
the labeller was corrected:

- TOP-SPK-ECC-52, 62, 64 and 67: an uncorrectable fields read at a lookup
  kept the region and flagged the root as specified, but ECC_UNCORR of class
  6, IRQ_STATUS.ECC and MEMERR in the record did not count it, because the
  repair replaced the record read. The planes were exact.
- TOP-SPK-ECC-65, 68 and 69: a root-list repair in the slot where the pixel
  starts a run under the root found, or merges its run into it, did not
  keep the region, whose pixels were written as removed.

Beyond the listed tests we ran 104 jobs of one record flip, single and
double, for every kind of target on the spiral, U, comb and random scenes.
92 could be generated (the other 12 found no decided target in 20 scenes).
69 matched the model, 18 failed as TOP-SPK-ECC-52 and 5 as TOP-SPK-ECC-65.
Two earlier runs found two more mismatches, which led to the reading of
kept runs above, and both flips are now refused. A single flip in the kept
mark that a kept run writes to the root that its lookup found was not read
by the RTL, where the model read it twice. Under the reading that such a
run names its own slot or none, the model gives 0 reads too. A single flip
in the record of a kept root read by a kept run's lookups was counted 15
times where the model gave 10, and the other readings give 13 or 19 or
leave the read to a frozen slot.

The address FIFO of the walker is flops without a code.

Forced planes and the region pool
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame whose regions are single pixels, or whose values are fixed to the
code, cannot come from a stereo pair, because a valid median output needs
five valid values in its window. The forced-plane tests give the labeller a
plane of their own instead. Both images of the job are equal, so every
pixel matches at disparity 0 and the median plane is 0 and valid
everywhere. The testbench then rewrites each row-line word of the labeller
1 ns after its write, by an XOR with the code word of the difference (the
SECDED code is linear, so the word stays clean and nothing is counted). The
labeller labels the forced plane, the delay store keeps the 0 of the median,
and a removed pixel is written 0xFFFF with the median's confidence byte,
VALID set. The model runs the filter on the forced plane and writes the
pixels that it removes over the 0 plane, so ``check_output``,
``check_removed`` and the counters stay exact. The rewrites are listed in
``spk_plane.txt`` of the case as address, write count and mask, and come
from ``gen_speckle.row_line_rewrites``. With the line that loads them taken
out of the script, TOP-SPK-33 fails on CNT_SPECKLE and the output.

The pool tests use forced planes too, since only they exhaust the counter
and fill the lists at a chosen row. Their flips are placed from the log of
the model's pool schedule (``speckle_errors`` with ``log``), which names the
entry or list position and the write of every access. A RAM arms one flip at
a time, so the testbench queues them (sites ``spk_free_seq``,
``spk_pend_seq``, ``spk_parent_seq``, ``spk_fields_seq``): it counts the
writes of each word at the wrapper's write port and applies the mask 1 ns
after the chosen write. The generators require every flip to be read, a
list word exactly once, and the leak tests require the low-pool rule to act
in the model, which without flips keeps FREE at 63 or more on the same
frames. The worst frames of TOP-SPK-35 to 38 hold 2W + 1 live entries in the
model, so FREE falls to 64 at width 1024 and never near 8.

The model's own pool tests in ``dv/model/test_speckle.py`` hold three long
cases (``test_list_errors_in_every_row_of_a_long_job``), which repeat DR-18
over a 2048-row job of merge rows at widths 16, 64 and 256. A double flip
lands on every pending word written before row 1,900 (every second word at
64, every fourth at 256) and on every third free-list word (every sixth,
every twelfth), and a checkerboard of single pixels fills the rows after.
Each checks the counts and flags, the entries lost, and that FREE falls
below 8 and the low-pool rule keeps exactly the new regions. They took 55 s
together on a machine at a load average of 14 (43 s of it at width 256), and
202 s at a load average near 70. They are skipped unless ``ASG_LONG`` is set, and ``make test-long``
runs them before the long top-level tests, because ``make ci`` already takes
its half hour.

The first pending flip of TOP-SPK-ECC-71 and 72 is pushed into the empty
list, so it reaches the head at once and leaves at the third labelled pixel
after its push, which the unit notes require. Both failed on that one flag
while the model took the word off at the next pixel. To show that the other
pool tests can fail, we moved each double flip of TOP-SPK-ECC-73 to 86 to the
next word and each single flip past the last write of the job in a copy of
its script. All 14 copies failed on a counter, the record or the output.

TOP-SPK-ECC-33 to 36, 38, 39, 42 to 46 and 49 to 69 kept their scene draws
and targets when the records moved into the pool. A parent or fields target
is now the entry of the same region on the same write of its record word,
counted from the take of the entry (``SPK_SLOT_TARGETS`` in the test list),
and the model gives every one of them the counts, CNT_SPECKLE and pixels
changed that it gave for the slot. The flags now fall on the pixel above the
lookup or on the entry's pixel, so a store flip that follows a flag
(TOP-SPK-ECC-38, 66) moves with it.

Random speckle cases
--------------------

``dv/tests/cases/gen_spkrand.py`` turns a seed into a case of one to four
steps and, when the last one is not a job that completes, one more single job.
Each step has its own expected planes and memory timing:

- single: one job to its interrupt. In some, SPECKLE and SIZE are written
  while it runs, or CLEAR_COUNTERS (bypass jobs only), after which
  CNT_SPECKLE must still hold the whole job's count;
- queue: two to four jobs submitted back to back, SPECKLE written while they
  wait in half of them, records polled with 0 to 2 idle cycles between reads;
- abort: a job and up to two queued jobs, aborted once the output reaches a
  drawn row (at least two rows before the end), after a drawn number of
  bursts below the input rows, or a drawn number of cycles below half the
  ideal;
- reset: the same points, 1 to 8 cycles of reset, and a drawn access in the
  first cycle after it (STATUS read, SPECKLE or IRQ_ENABLE write, or a SUBMIT
  refused for the zero descriptor);
- refused: a descriptor with the filter on and a height of 1 to 7 or a width
  outside MIN_WIDTH to MAX_WIDTH, which the descriptor rules refuse, so these
  sizes are drawn only here;
- clear: CLEAR_COUNTERS between jobs.

The build follows from the seed alone: the default build 40%, the SPK_ROWS 8
build 30%, the layout build 25% and the proof build 5%, the only one that
takes width 16. Each job draws its width (near MIN_WIDTH, uniform, or one of
MIN_WIDTH, MIN_WIDTH + 1, 65, 127, 129, 333, MAX_WIDTH / 2 + 1, MAX_WIDTH - 1
and MAX_WIDTH), its height (8 to SPK_ROWS, SPK_ROWS - 2 to SPK_HELD + 4, or 8
to 48), D (MIN_DISP in 70%, else any multiple of LANES), SPK_SIZE (0, 1 to 8,
9 to 64, 65 to 254 and 255 in 10, 25, 15, 20 and 30%), SPK_DIFF (0, 1, 16 and
255 in 20, 15, 20 and 15%, else uniform), the window, 12-bit pixels (20%),
rectification with one of five grids (15%), P1, P2 and odd strides. Its scene
is one family of the speckle scene generator, bands of two or three families
in rows or columns, or the plain textured pair. In 35% of the jobs after the
first, a job keeps the images and geometry of the one before with new filter
fields, often turning the filter off or on. The memory draws latencies of 1
to 310 cycles, reordering, up to 40% ready drops and up to 30% valid gaps.
The jobs of a case share 120,000 ideal cycles. The dense profile keeps to
widths up to MIN_WIDTH + 32, the dense, checkerboard, noise, comb and spiral
families, SPK_SIZE mostly 255, and 20 to 45% ready drops. The wide profile
keeps to widths of MAX_WIDTH - 40 to MAX_WIDTH and cuts rows rather than
columns to fit the budget.

A completed job is checked as in the directed tests: both planes, its record,
every counter and ``check_removed``. An aborted job is checked with
``check_partial``, the 0xFFFF-with-VALID pairs of its planes and a bounded
CNT_SPECKLE, and the counters are then cleared, because its fills and cycles
depend on timing. After a reset the registers that the step touches are read
at their reset values; the bytes written before it are not compared, because
the testbench forgets the writes at reset. The script begins with one comment
line per job, giving its fields, its scene and the pixels the model removes.
``python3 dv/run_tests.py --seeds FIRST:COUNT[:PROFILE]`` runs any range of
seeds, in the mixed (default), dense or wide profile.

.. list-table::
   :header-rows: 1

   * - Seeds
     - Generator
     - Outcome
   * - 1000 to 1060
     - first version, mixed
     - 56 passed; 5 stopped on a_window_rows of the cost checker at D = 96 and
       112, whose row sums overflowed (checker fixed, TOP-SPK-30 and 31
       added; the same jobs are bit-exact without the checker)
   * - 2000 to 2299
     - mixed, no writes during jobs
     - 300 passed
   * - 3000 to 3199
     - dense, no writes during jobs
     - 200 passed
   * - 4000 to 4199
     - mixed, with writes during jobs
     - 199 passed; 4169 failed on CNT_SPECKLE after a reset, because the
       generator kept the SPECKLE value written before the reset and skipped
       the next job's write, so the engine rightly ran it with the filter off
       (generator fixed, the seed added to the long set)
   * - 5000 to 5099
     - dense, with writes during jobs
     - 100 passed
   * - 6000 to 6061
     - wide, 240,000 ideal cycles a case
     - 62 passed
   * - 7000 to 7149
     - mixed, as committed
     - 150 passed
   * - 8000 to 8149
     - mixed, as committed, on the RTL with the labeller's record fixes
     - 150 passed
   * - 10000 to 10427
     - mixed, on the RTL with the region pool
     - 428 passed
   * - 11000 to 11213
     - dense, on the RTL with the region pool
     - 214 passed
   * - 12000 to 12070
     - wide, on the RTL with the region pool
     - 70 passed; 12055 stopped on the bus watchdog of the testbench (see
       below), and passes as TOP-SPK-RND-48 with the limit the generator
       now sets

The runs up to seed 8149 were made in Verilator, three at a time, and no
failure came from the RTL. Over the 300 cases of the second run, 1,137 jobs
were drawn: 204 with the filter off, 143 rectified, and 101 aborts and 75
resets, with 410,813 pixels removed in all. To show that the cases can fail,
we applied each of the eight mutants then drawn on the filter (M39 to M46) to
a copy and ran TOP-SPK-RND-01 to 06 on it. Six were killed, on the planes,
CNT_SPECKLE or a bound checker. Of the other two, M43 was killed by
TOP-SPK-RND-26 of the long set and M41 by none of the 47 cases. The unit
testbenches kill both. M46 has since left the mutant table, because its line
went with the region pool, and the ten mutants drawn on the pool (M47 to M56)
were not run on the random cases. Their unit testbenches kill all ten.

TOP-SPK-RND-01 to 06 took 37 to 44 s together and TOP-SPK-RND-07 to 47 391 s,
one test at a time in the simulator of ``make test`` on three cores.

The runs above were made on the RTL before the labeller's record fixes. On
the RTL with them, 150 more mixed seeds (8000 to 8149) passed in Verilator,
and so did every fixed seed. In the simulator of ``make test``, TOP-SPK-RND-01
stops on a_link_slots of the labeller's checker in its abort step, while
TOP-SPK-30, 31 and the other 46 random cases pass. The report falls in the
cycle in which job_clear resets the labeller after an abort, on a link write
(row 3, column 1 of the held rows), with the checker's job width, taken at
job_start and cleared by that reset, read as 0. The planes and counters stay
exact, Verilator does not report it on the same cases, and the earlier
version of the checker, which compares with the live width, does not fire on
the same RTL and case, so it looks like a race of the checker at that edge
rather than a bad link write. Replayed alone, the abort fires it only at some
cycle alignments, so TOP-SPK-32 repeats jobs 5 and 6 of that case with 24
abort points, which fired it nine times. The checker was at fault: its range
check read the job width inside a function, which takes the value after the
clock edge's updates, while the slot was the sampled value. The width is now
an argument, so both are sampled, and TOP-SPK-32 and TOP-SPK-RND-01 pass in
both simulators.

On the RTL with the region pool, TOP-SPK-RND-01 to 47 pass in the simulator
of ``make test``, one test at a time (49 s for 01 to 06 and 422 s for 07 to
47, with a load average of 10 to 30 on the machine). We then ran 713 new
seeds in Verilator in 50 minutes with its builds, two to four at a time, six
mixed, three dense and one wide in every ten (the last three rows of the
table). They drew 2,667 jobs over 252 cases of the default build, 247 of
the SPK_ROWS 8 build, 172 of the layout build and 42 of the proof build: 149
refused, 380 with the filter off and 351 rectified, with 211 aborts and 166
resets and 900,574 pixels removed in all. Every case but one passed.

Seed 12055 of the wide profile stops in its wait for the interrupt on the
bus watchdog of tb_top, which ends a wait after 100,000 cycles without an
AXI handshake. Its second job (1024x14 at D = 128, window 3, SPK_SIZE 34,
SPK_DIFF 140, the blob scene) is shorter than SPK_HELD, so the filter holds
the whole plane until its last row, and the bus stays silent for between
115,000 and 130,000 cycles. With the limit raised to 130,000 cycles
(``+idle_limit``) the job is bit-exact, CNT_SPECKLE included. It stops in
the same way in both simulators, from another random start state, with the
memory at a fixed latency of one cycle, at SPK_SIZE 255, at SPK_DIFF 16 and
on the labeller before the region pool, and it completes with the filter
off, so it is not a fault of the pool. The budget of 120,000 ideal cycles a
case allows so long a held frame only near full width at D = 128, and it
was the only one of the 713 cases. The next longest, 1009x8 at D = 112
(seed 12045), passed. The fault was the testbench's: the generator now sets
the silence limit of each case (``idle_limit`` in the case script) to twice
the group cycles of the tallest frame the filter can hold whole, width times
the smaller of the height and SPK_ROWS + 4 times the groups, when that is
above 100,000 cycles. The seed is now TOP-SPK-RND-48 of the long set and
passes bit-exact.

Formal proofs
-------------

The units whose invariants decide the output are also proved with
SymbiYosys at the proof build (w16_d8_l4), where a job has width 16 and
8 disparities. ``make formal`` runs every proof, as many at a time as the
machine has cores and the longest first, and prints one PASS or FAIL line per
run with its seconds. A failed, undecided or timed-out run fails the target.
CI (``make ci``) runs it beside the other stages, because its solver runs are
single-threaded and the other stages leave cores idle in their serial parts. The harnesses, the input rules
and the results are described in the formal proof notes (Formal proofs), and
every property is also a concurrent assertion in the unit's bound checker in
``dv/sva``.

- Unbounded: the Lr range, the absence of wrap and the true minimum M' of the
  horizontal path (asg_sgm), the right disparity of the left-right check
  (asg_select), the job queue and completion records of asg_regs (one
  record per accepted job, in acceptance order, read back in that order),
  the event counters against a plain adder, and the write order, pixel bytes
  and AXI rules of asg_wr, with every row of both planes written at
  ``wr_done``, the same Lr and M' properties on the three row paths of
  asg_sgm against the true minimum of the row above, and the set invariant
  of the cache lookup stage.
- Covers: a job of the proof build completes and its record is read back
  (regs_jobs cover), so validation at the proof build accepts jobs and the
  ordering proofs are not vacuous; asg_wr reaches ``wr_done``; each row path
  takes an update from the row above.

Running
-------

``python3 dv/run_tests.py`` builds each configuration once into
``build/top/<build>/`` and runs every test not tagged ``long``, in parallel.
Tests are selected by ID (wildcards allowed) or tag. ``--long`` runs the
tests tagged long (the throughput and accuracy tests, and the netlist and
power cases on the RTL), ``--all`` runs everything and ``--list`` prints the
selection. A test listed in ``dv/known_issues.txt``
that fails is reported as known and does not fail the run. One that passes
is reported as an unexpected pass and fails the run, so the list is kept
true. The last line reads ``N passed, N failed``.

Coverage
--------

Line and branch coverage is measured in Verilator, because the simulator of
the regular runs counts none. ``make coverage`` (``dv/coverage.py``) builds
every unit testbench and ``tb_top`` with ``--coverage-line --coverage-user``
into ``build/coverage/``, runs both seeds of each unit test and the default
top-level set with one data file per run, and merges the data of the passing
runs with ``verilator_coverage``. Runs of tests listed in
``dv/known_issues.txt`` are not counted. The figures are those of
``verilator_coverage`` for the files of ``rtl/`` only, with a point counted
once over all instances and parameter sets of its module. A line point is a
block of procedural statements and a branch point is one arm of an ``if``,
``case`` or conditional operator, so a continuous assignment without a
conditional operator carries no point. The annotated sources are written to
``build/coverage/annotated/`` and the report to ``build/coverage/report.txt``.

The run fails when line or branch coverage is below 90%, when a test fails,
when a cover point is never hit and is not a listed known miss, when a listed
known miss is hit, when an RTL file with procedural code has no point and no
exclusion, or when an exclusion matches no point. Its last line reads
``coverage: N passed, N failed``, counting the cover points and the two
figures. Exclusions are listed in ``dv/coverage_waivers.txt``, one a line
with the file, a source line, a line range (``first-last``) or ``all``, and
the reason. An exclusion removes every point with a line in it. The annotated
sources carry one extra line at the top, so their line numbers are one
higher. The only exclusions are the four SRAM macro mapping files
(``asg_ram_macro_1p``, ``asg_ram_macro_2p`` and their cell tilings), which
simulation replaces with the behavioural array. TOP-RAM-01 alone runs them,
for the one-port cache banks of the proof build only. No line of
``asg_rcache`` is excluded, its cache mode included.

To keep the CI time down, the unit testbenches and the sweep builds of
``tb_top`` are compiled without C++ optimisation, which takes about a third
of the time of an optimised compile. Their runs are short, so they lose less
than that. The default build, which runs most tests, keeps the optimised
compile. Every test of the default set runs, on the same fixed seeds as in
the regular runs.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/tb/tb_cover.sv``, which binds
``tb_cover`` into ``asg_top``. Only the coverage builds compile the file.
Most groups watch the ports: a register read samples the value that software
sees, and the AXI handshakes give the bursts, responses and outstanding
counts. Where an event cannot be seen at the ports, the group reads a wire of
``asg_top``: the active descriptor at ``job_start`` (``par_spk_size`` and
``par_spk_diff`` for the filter's groups), the path gradients on the cost
stream and the warped source coordinates. The filter's groups are compiled
when the register header defines ``ASG_REG_SPECKLE``. cg_path_banks reads the bank
ports of the three row paths inside ``asg_sgm`` by hierarchical name.
Verilator's ``get_coverage()`` returns 0, so the script reads every bin from
the coverage database and lists it as hit, missed or known, named
``group.point.bin``. A bin counts
once over all builds. The cover properties of the bound checkers are listed
the same way, named by checker and label.

.. list-table::
   :header-rows: 1

   * - Group
     - Sampled at
     - Bins
     - Requirements
   * - cg_job
     - ``job_start``
     - row of whole or partial 8-byte beats, of whole or partial 128-byte
       bursts, width at the minimum and at MAX_WIDTH, even or odd input
       stride, aligned or unaligned left base, windows 1, 3 and 5, 8 and
       12 bits, bypass or rectified, one, two and all lane groups, pixel
       size by mode
     - REQ-FUN-02 to 06, REQ-MEM-01
   * - cg_gradient
     - each pixel on the cost stream
     - per path gradient: zero, non-zero but shifted to zero, reduced, and
       clamped to the last reciprocal step; the left path gradient crossed
       with P2 above P1 (adaptive P2)
     - REQ-FUN-01
   * - cg_read_burst, cg_write_burst
     - AR, AW
     - client (left, right, grid) or plane, 1, 2 to 15 and 16 beats, a burst
       that ends on a 4 KiB boundary, 1 to 7 and 8 outstanding
     - REQ-MEM-02
   * - cg_write_beat
     - W
     - full and partial strobes
     - REQ-FUN-02, REQ-MEM-01
   * - cg_response
     - R beat, B
     - channel by OKAY, EXOKAY, SLVERR and DECERR, a read burst returned
       ahead of an older one of another ID, interleaved read beats
     - REQ-MEM-04, REQ-ERR-01, 02
   * - cg_command
     - CMD write
     - SUBMIT, ABORT, both in one write, CLEAR_COUNTERS
     - REQ-JOB-03, REQ-REG-01
   * - cg_abort
     - CMD.ABORT write
     - reads by writes outstanding, each none, 1 to 7 or 8, and the engine
       idle or running
     - REQ-JOB-03
   * - cg_reset
     - ``rst_n`` asserted
     - reads, writes outstanding (none, some), job idle or running
     - REQ-RST-02
   * - cg_reset_state
     - ``rst_n`` asserted
     - a rectified job running, an abort of a running job not yet
       acknowledged, eight reads and eight writes outstanding
     - REQ-RST-02
   * - cg_status
     - STATUS read
     - queued jobs 0, 1 to 3 and 4 (full), unread records 0, 1 to 7 and 8
       (completion FIFO full), RUNNING, ABORTING, HALTED
     - REQ-JOB-01
   * - cg_refusal
     - REFUSE read
     - each of the twelve bits
     - REQ-REG-02
   * - cg_completion
     - COMPLETION read with VALID
     - every status, MEMERR clear and set
     - REQ-JOB-02, REQ-ERR-01 to 03
   * - cg_interrupt
     - IRQ_STATUS read
     - each of the five bits
     - REQ-JOB-02
   * - cg_secded
     - non-zero ECC counter read
     - RAM class by single and double error
     - REQ-ECC-01, 02
   * - cg_path_banks
     - every cycle
     - for each row path, a read of one parity bank and a write of the other
       in the same cycle (both orders), the cycles in which the bank
       assertions of the row-path checker can fail
     - REQ-FUN-02
   * - cg_rectify
     - warped coordinate, AR of an input plane
     - left or right coordinate outside the source image, one input burst
       requested twice in a rectified job (a block fetched again after
       eviction)
     - REQ-FUN-05
   * - cg_speckle_job
     - ``job_start``
     - filter on and off, on after off, off after on, on after on; with the
       filter on, SPK_SIZE 1, 2 to 254 and 255, SPK_DIFF 0, 1 to 254 and 255,
       8 rows, fewer rows than SPK_ROWS, SPK_ROWS to SPK_ROWS + 4 and more
     - REQ-SPK-02 to 04
   * - cg_speckle_event
     - CNT_SPECKLE read, AW and W, CMD.ABORT write, ``rst_n`` asserted
     - a removal counted, AW or W back-pressure while the held rows drain
       (the disparity writes of a filter job in its last SPK_ROWS rows, when
       every input row has been read), abort of a filter job with rows held
       and while they drain, reset of a filter job
     - REQ-SPK-02, REQ-JOB-03, REQ-RST-02
   * - cg_stripe
     - ``job_start``, W beats, CMD.ABORT write, each cycle of a changeover
     - a beat at a seam written by two passes with disjoint strobes (the
       first beat of a burst where a burst of the pass before ended), an
       abort in a changeover, a job of three or more passes, a changeover
       waiting for read responses
     - REQ-STR-02, 10

A bin that cannot be hit is listed in ``dv/known_issues.txt`` as
``COVER-<bin>``, and a listed bin that is hit fails the run, so the list is
kept true. No bin is listed today.

cg_stripe reads ``wr_pass_done``, ``par_core_width`` and ``par_src_width``
of ``asg_top``. A changeover is the time from ``wr_pass_done`` of a pass
whose cores do not yet reach W to the next ``job_start``. The last step of the
pass procedure, which moves a last pass narrower than MIN_WIDTH to the left,
has no cover point: the interface specification shows that it never applies to
a descriptor that passes the STRIPE rules, the engine does not implement it,
and the model test of the pass procedure shows it over every W and STRIPE
value that the builds accept. A bin for it could never be hit.

Results
~~~~~~~

CI runs ``make coverage`` after the unit and top-level tests. The figures below were
measured by ``make coverage`` in a CI run on the current RTL, 359 runs
merged, with the known issues not counted. The run took 13 minutes on 8
cores beside the proofs.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
     - Target
   * - lines of ``rtl/``
     - 877/877 (100.0%)
     - 90%
   * - branches of ``rtl/``
     - 1708/1710 (99.9%)
     - 90%
   * - cover points
     - 193 of 193 hit
     - every point

The per-file figures are printed by the run and kept in
``build/coverage/report.txt``. The figures of release 1.0 were 632/632
lines, 1055/1056 branches and 168 of 168 cover points over 115 runs.

Status
------

The testbench, checkers, generators and runner exist. Their mechanics were
first shown on a throwaway stand-in engine that copied the left plane to the
disparity plane: the scoreboard caught a wrong output byte and a write
outside the planes, and the checkers caught a burst across 4 KiB and a
missing WLAST.

On the current RTL, one ``.ci/run`` on a clean clone passed every stage:
lint (28 reads), elab, the model tests (195, and 3 long cases left to
``make test-long``), 44 unit testbench runs, 316 top-level tests of which
315 pass and TOP-PRF-09 fails as listed, coverage as above, 73 proof runs
and 71 mutant rows and directed bugs (2 waived). The rest of this section
records how the verification came to this point.

On release 1.0, the default set of ``make test-top`` had 94
tests, of which 93 passed and TOP-PRF-09 failed, which is listed in
``dv/known_issues.txt`` and described under Open points. The unit
testbenches passed on both seeds (22 runs), and so did the model tests (76
tests). The default set also ran in Verilator under ``make coverage`` with
the same results: 100% of lines (690), 99.9% of branches (1121 of 1122) and
169 of 169 cover points over 115 runs. ``make formal`` passed its 52 runs and
``make test-mutants`` the 33 rows and 3 directed bugs that its tables then
held (24 killed, 7 proved equivalent, 2 waived). These ran in one
``.ci/run``. The mutant table now holds 50 rows, M01 to M56 less the six that
left it (M08, M09, M12, M15, M27 and M46), and the directed table holds D01
to D04. Of the 50 rows, 41 are killed, 7 proved equivalent and 2 waived, as
listed in the results of the mutation check. ``make test-long`` was run on
the final RTL, and every throughput and accuracy test passed with the figures
below.

The speckle filter's tests were generated and run against the RTL without
the filter (``python3 dv/run_tests.py "TOP-SPK-*" TOP-REG-01 TOP-APB-01``),
where all 41 fail at their first write of SPECKLE or their first read of a
new register, as listed. With those writes and reads removed and the filter
off, TOP-SPK-25 to 28 passed, which exercises the abort and reset triggers on
bytes written and ``check_partial``, and ``check_partial`` failed once one
expected byte of the aborted job was changed. A small harness around the
scoreboard showed that a kept pixel written as removed, and an invalid pixel
written with VALID set, are both counted as mismatches, in partial planes
too. Of the 99 tests that the default set held before the filter, 94 passed
with the testbench changes at SPK_SIZE 0, TOP-PRF-09 failed as listed, and
the four register tests that now expect the new register map failed.

To show that the checks can fail, we edited single expectations of passing
cases: CNT_MISSES one too high, one expected read burst moved by a beat,
TOP-RCT-07 without its held read, the REFUSE value of the SUBMIT during the
abort drain in TOP-RST-03, and the write count of one path-row flip in
TOP-ECC-26, so that it landed after the job. Each run then failed on that
check.

The stripe fault tests (TOP-STR-REF, ABT, ERR, RST, ECC and QUE, 30 tests)
were run against the integrated stripe RTL with
``python3 dv/run_tests.py "TOP-STR-REF-*" "TOP-STR-ABT-*" "TOP-STR-ERR-*"
"TOP-STR-RST-*" "TOP-STR-ECC-*" "TOP-STR-QUE-*"``, and all pass.
TOP-STR-ECC-10 first failed on the expected read order of its damaged grid,
which the model took from the undamaged coordinates while the planes, counters
and record were exact, and passes since each pass of the model takes its fill
order from its own coordinates. TOP-STR-ABT-01 aborts with 8
reads and 8 writes outstanding, and TOP-STR-ABT-02 and 03 with 8 and 8 in
a changeover. A Verilator coverage run of TOP-STR-REF-01, ABT-02, ERR-01 and
ERR-05 hit the four bins of cg_stripe. To show that the stripe checks can
fail, we ran the scoreboard with cores forced onto a 64-pixel job, which
reported bursts across two cores and, with the confidence plane put in a later
pass, bursts of an earlier pass after it, and we armed the double path-row
flip of TOP-STR-ECC-08 at the first pass instead of the second, which changed
44 output bytes. With the stripe checks in the testbench, the 88 register,
refusal, bypass, queue, abort, error, reset, SECDED, rectification, counter,
APB and build tests of the default set (``TOP-REG-*`` to ``TOP-BLD-*``) passed
on the same RTL.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
     - Target
   * - TOP-PRF-01, 640x480, D = 128, bypass
     - 8.01 cycles per pixel
     - 8.5
   * - TOP-PRF-02, 640x480, D = 32, bypass
     - 2.01 cycles per pixel
     - 2.3
   * - TOP-PRF-03, 640x480, D = 32, 12-bit identity grid
     - 2.023 cycles per pixel
     - 2.3
   * - TOP-PRF-04, 640x480, D = 128, 8-bit radial grid
     - 8.025 cycles per pixel
     - 8.5
   * - TOP-PRF-05, 640x480, D = 32, 8-bit identity grid
     - 2.018 cycles per pixel
     - 2.3
   * - TOP-PRF-06, 640x480, D = 32, 8-bit radial grid
     - 2.025 cycles per pixel
     - 2.3
   * - TOP-PRF-07, 640x480, D = 128, 12-bit identity grid
     - 8.023 cycles per pixel
     - 8.5
   * - TOP-PRF-08, 1024x480, D = 32, 12-bit radial grid
     - 7.818 cycles per pixel (21,720 strip fills)
     - none
   * - TOP-PRF-09, 64x240, D = 32, radial grid, 200-cycle latency
     - 2.627 cycles per pixel (fails, known issue)
     - 2.3
   * - TOP-PRF-10, 1024x48, D = 32, identity grid, 200-cycle latency
     - 2.194 cycles per pixel
     - 2.3
   * - TOP-ACC-01, terrain, 8 bits, 5x5
     - 99.6% within 1 pixel, density 99.3%
     - 95%, 90%
   * - TOP-ACC-02, terrain, 12 bits, 5x5
     - 99.7% within 1 pixel, density 97.9%
     - 95%, 90%
   * - TOP-ACC-03, terrain, 8 bits, radial grid, 5x5
     - 99.55% within 1 pixel, density 99.3%
     - 95%, 90%
   * - TOP-ACC-04, slanted plane, 8 bits, 5x5
     - subpixel RMS 0.11 pixel
     - 0.3

TOP-PRF-09 and 10 were measured by ``make test-top`` and the other rows by
``make test-long``. The accuracy figures are those of the reference model's
output, which the engine matched bit for bit in the same tests. The
throughput runs use the memory at a fixed 100-cycle latency with 25%
back-pressure, and TOP-PRF-09 and 10 at 200 cycles. TOP-PRF-08 shows the
limit of the 16 KiB cache at width 1024 and 12 bits: the radial grid fills
each strip of the image about 11 times and the job takes almost four times
the ideal 2 cycles per pixel. The requirements set no figure there.

The stripe figures below were measured by ``make test-long`` with the
simulator set to Verilator (``TOP_SIM=verilator``). Cycles per processed
pixel count the pixels of every pass, margins included, and carry the
limit. Cycles per written pixel are CNT_CYCLES over W H. CNT_MISSES matched
the model in every run. TOP-STR-PRF-04 misses its limit and is listed in
``dv/known_issues.txt``: the same job on the identity grid (TOP-STR-PRF-05)
and the 8-bit job on the radial grid (TOP-STR-PRF-02) meet it.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
     - Target
   * - TOP-STR-PRF-01, 2032x480, D = 128, 8-bit radial, passes of 1024
     - 8.021 per processed pixel, 10.548 per written pixel, 2,812 fills
     - 8.5
   * - TOP-STR-PRF-02, 2032x480, D = 32, 8-bit radial, passes of 1024
     - 2.023 per processed pixel, 2.278 per written pixel, 2,302 fills
     - 2.3
   * - TOP-STR-PRF-03, 2032x480, D = 128, 12-bit radial, passes of 640
     - 8.113 per processed pixel, 14.501 per written pixel, 11,006 fills
     - 8.5
   * - TOP-STR-PRF-04, 2032x480, D = 32, 12-bit radial, passes of 640
     - 2.453 per processed pixel (fails, known issue), 2.916 per written
       pixel, 7,614 fills
     - 2.3
   * - TOP-STR-PRF-05, 2032x480, D = 32, 12-bit identity, passes of 640
     - 2.022 per processed pixel, 2.405 per written pixel, 4,622 fills
     - 2.3
   * - TOP-STR-PRF-06, 2032x480, D = 128, 12-bit identity, passes of 640
     - 8.022 per processed pixel, 14.339 per written pixel, 6,940 fills
     - 8.5
   * - TOP-STR-ACC-01, 2032x240 terrain, 8 bits, bypass, D = 64
     - frame 99.90% within 1 pixel, density 99.76%; within 32 columns of
       the seams at 928 and 1760, 100% and 100%
     - 95%, 90%
   * - TOP-STR-ACC-02, 2032x240 terrain, 8 bits, radial grid, D = 64
     - frame 99.89% within 1 pixel, density 99.77%; within 32 columns of
       the seams at 928 and 1760, 100% and 100%
     - 95%, 90%

At D = 128 a margin of D + 32 leaves a 12-bit pass of 640 only 320 core
columns, so TOP-STR-PRF-03 processes 1.79 pixels for each pixel it writes
and takes 14.5 cycles per written pixel, although it meets the limit per
processed pixel.

Open points
-----------

- The speckle filter's tests pass on the RTL with the filter, and every job
  test reads CNT_SPECKLE and the class 6 ECC counters.
- SECDED injection into the labeller's region records covers the words that
  the model decides (see Speckle filter). Two points remain:

  - The interface specification gives no rule for a root-list word, and its
    rule for a region record, read for an entry, would keep a region that the
    unit note leaves alone.
  - The unit note now fixes the points that the model left open: a frozen
    slot is not one of the window's six, a full hand-over queue freezes
    every slot, a slot named from the window is followed through the later
    writes of the window without a hop 2 read, a run that starts under a
    kept label or kept record names no slot, a kept run takes the record of
    its own root from the pipeline, and a root-list repair writes its kept
    mark in the rows after the last, unless the pixel's run takes the root
    found. The model does not follow these yet, so it still refuses a
    record flip whose reads depend on them.

- TOP-PRF-09 fails. A rectified 64x240 job at D = 32 under a fixed 200-cycle
  latency takes 2.627 cycles per pixel against 2.3. The same job takes 2.060
  in bypass and 2.208 rectified at 100 cycles, so the rectified front end
  loses about 34 cycles an output row once the latency nears the 128 cycles
  of a row. The design review (DR-05) gives the runs.
- The row-path proof does not cover the restart on an uncorrectable path-row
  word, which the ECC tests check in simulation.
- Not tested: a reset in the middle of an APB transfer, and a reset with
  writes outstanding in a rectified job.
- Not tested: a setup phase longer than one cycle (PSEL high with PENABLE
  low for several cycles while the address changes). APB4 does not allow it
  and the interface specification defines no outcome for it.
- ``make test-long``, ``make netlist-test``, ``make synth``, ``make pnr`` and
  ``make power`` run outside CI. ``make netlist-test``, ``make synth`` and
  ``make power`` were run on the current RTL, ``make pnr-unit`` on each unit
  that the last changes touched, and ``make test-long`` on the RTL with
  stripe mode (the README gives each).
- Faults planted by hand on the lines of the last change (ABORT decision,
  response tails, unit resets and the splitter ready) showed these limits.
  The ``regs_jobs`` proofs say nothing of the status in a record, so only
  the asg_regs testbench and asg_regs_sva pin the abort decision, and no
  top-level test reaches several of its terms (the LOAD-cycle abort, the
  clear of the abort age, the read and write ends taken at the abort).
  Three faults survived every run. A wrap of the abort age after it is due
  was proved equal by eqy. Two are taken as equivalent by reasoning, not
  proof: the drain timeout testing the status register (an error pulse
  always comes with its response pulse, which restarts the quiet count) and
  ``rcache_in_reset`` read from the left reset register alone (the ten
  registers are always equal). The rule that an end decided in the timeout cycle
  is kept is not reached by the engine, which gives no error without a
  response.
- ``a_bypass_stream`` of asg_spk_sva samples at the top level only in reset
  and clear cycles of a bypass job, because the filter's clock is off then.
  The asg_spk testbench checks it, and the scoreboard checks the bypassed
  planes at the top.
- No formal proof of the speckle filter is in ``make formal``. Its order,
  walker and labelling properties are checked by the bound checkers in
  simulation.
