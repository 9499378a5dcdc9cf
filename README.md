# Ansbach-SGM

Ansbach-SGM is a memory-to-memory stereo depth engine for rover navigation
cameras. It reads a left and a right image (8 or 12 bits, up to 1024 pixels
wide), runs a 9x7 census, Hamming costs with a 1x1, 3x3 or 5x5 box, four-path
semi-global matching over up to 128 disparities, winner selection with
uniqueness, parabola subpixel and a left-right check, a 3x3 median and a
speckle filter. It writes a 12.4 disparity plane and a confidence plane over a
64-bit AXI4 manager. An APB4 port holds the registers and a four-entry job queue. Every
RAM carries SECDED and every unit has its own clock enable. The target is IHP
SG13G2 at 96 MHz.

```
 APB4 --> asg_regs --(active job, start, stop, clear)--> every unit
             ^ counters, job ends
 AXI AR/R <--> asg_rd <-- grid rows ----- asg_warp --(coordinates L, R)--+
                 |    <-- strips, rows -- asg_rcache L --(pixels L)--+    |
                 |    <-- strips, rows -- asg_rcache R --(pixels R)--+ <--+
                                                                     v
    asg_census L, R --(descriptors, gradients)--> asg_cost --(LANES costs)-->
    asg_sgm --(LANES path sums)--> asg_select --(disparity, margin)-->
    asg_post --(disparity, confidence)--> asg_spk --> asg_wr --> AXI AW/W/B
 asg_pwr: unit clock enables through asg_clock_gate, SECDED event counts
```

## Features

- Job descriptor with addresses and byte strides of five planes, width 64 to
  1024 (2048 in stripe mode), height 8 to 2033, 32 to 128 disparities in steps of the lane count,
  P1, P2 and the gradient shift of the adaptive P2, window, census threshold
  and uniqueness ratio.
- Four queued jobs besides the running one, with shadowed parameters, an
  eight-entry completion FIFO, abort with bursts in flight, bus and protocol
  error endings and a bounded drain.
- Rectification through a warp grid with a node every 16 pixels and, per
  camera, a 16 KiB 4-way cache of 8-row strips with bilinear interpolation,
  border replication, prefetch and hits under four outstanding fills. A
  bypass mode streams raster rows instead.
- AXI4 reads and writes in bursts of up to 16 beats, eight in flight each
  way, never across 4 KiB, with unaligned rows and strides.
- Speckle filter: regions of the median plane whose 4-neighbours differ by at
  most SPK_DIFF (12.4) are removed when they hold at most SPK_SIZE pixels
  (1 to 255, 0 turns the filter off) and span at most SPK_ROWS rows (a build
  parameter, 16 by default). A removed pixel is written as 0xFFFF and keeps
  its confidence byte, VALID included. The filter holds SPK_ROWS + 4 rows,
  labels them one row behind the input in alternating directions, and marks a
  small region through its linked slot lists once it is complete. Region
  records live in a pool of 2 x MAX_WIDTH + 64 entries that are recycled
  through a free list. It takes a pixel every two cycles, so at one group a
  pixel (LANES = D) it sets the rate of the engine to two cycles a pixel. Its
  RAMs hold 1.69 Mbit with check bits at the default build (delay store,
  marks and links 1.17 Mbit, the labeller's lines, root lists, record pool
  and its lists 0.52 Mbit).
- Stripe mode: a job wider than MAX_WIDTH, up to 2048 pixels without
  rectification and 2033 with it, runs as passes over vertical stripes of at
  most 16 x STRIPE.PASS pixels, each starting 16 x STRIPE.MARGIN columns
  before its core, and each pass writes only its core columns. A pass is a
  job on the sub-image of its input columns (with rectification the grid is
  cut to the pass's nodes and the source coordinates stay absolute), so the
  result is not that of a full-width run: the paths restart at every stripe
  edge. One tag, one record and one interrupt per job. A margin of at least
  D + 16 columns makes every core pixel's costs those of a full-width run;
  D + 32 is recommended, with passes of 640 pixels for 12-bit rectified jobs
  and MAX_WIDTH otherwise. At MAX_WIDTH 256 stripe jobs take D up to 80.
  The pass geometry lives in flops of asg_regs, and no RAM is added.
- SECDED on every RAM with per-class counters and fixed double-error rules.
- One clock-gate wrapper per unit clock. With the queue empty every unit clock
  and every RAM select is off.

The interface specification (`doc/interface.rst`) defines the ports,
registers, memory formats and the exact arithmetic of every stage. The
architecture notes (`doc/architecture.rst`, `doc/units/`) describe the units,
the streams between them and their RAMs. Software uses `sw/asg_regs.h`.

## Builds

| Build | MAX_WIDTH | MAX_DISP | LANES | SPK_ROWS |
|---|---|---|---|---|
| default | 1024 | 128 | 16 | 16 |
| CI sweep | 256 to 1024, 640 in lint | 64 to 128 | 8, 16, 32 | 8, 16, 32 in lint, 8 and 16 in elaboration |
| layout | 256 | 64 | 16 | 16 |
| power | 256 | 128 | 16 | 16 |
| formal proofs | 16 | 8 | 4 | 4 |

## Using the repository

```
make lint          # Verilator -Wall and slang on every build
make elab          # synthesis read of the whole design: no latch, loop or bad net
make test          # model checks, unit testbenches, top-level tests and mutants
make test-long     # 640x480 throughput and accuracy runs, with and without rectification, more random speckle cases
make coverage      # line, branch and cover point coverage in Verilator
make formal        # SymbiYosys proofs at the proof build
make synth         # synthesis and timing at the slow corner (synth-unit UNIT=...)
make pnr           # layout of every unit at the layout build (pnr-unit UNIT=...)
make power         # gate-level power at the typical corner, power build
make netlist-test  # a bit-exact job on the synthesized netlist, started from X
make ci            # what CI runs: the proofs beside lint, elab, tests and coverage, then the mutants
```

The tools behind these targets, their versions and options are listed in
`tools/README.rst`. Lint runs its Verilator and slang reads of every build
side by side, one per core (`JOBS`), and leaves a log for each in `build/lint`.
`.ci/run` installs what the checks need and runs `make ci`: the formal proofs
beside lint, elab, the tests and coverage, then the mutants, with a log and a
verdict for each stage. On a clean clone `.ci/run` took 36 minutes on an
8-core machine: lint 2, the tests 14, coverage 13, the proofs 23 beside them
and the mutants 8. It was not timed on a 2-core machine, which will take several
times as long. Layout, power and the
netlist run are release gates outside CI.

## Measured results

Each figure names the make target that measured it. Throughput runs use the
memory model at a fixed 100-cycle read latency with 25% random back-pressure,
and accuracy runs use 40 to 200 cycles. Throughput with rectification is the
requirement. The bypass figures are given for comparison only.

| Figure | Requirement | Result | Make target |
|---|---|---|---|
| outputs bit-exact against the model: widths 64, 65, 333, 512, 1024, D = 32 and 128, 8 and 12 bits, windows 1, 3, 5, identity, radial, out-of-image and thrashing grids | exact | exact (TOP-BYP, PIX, WIN, BLD, RCT) | `make test` |
| cycles per pixel, 640x480, 16 lanes, rectified, D = 128: radial 8-bit, identity 12-bit | at most 8.5 | 8.025, 8.023 (TOP-PRF-04, 07) | `make test-long` |
| cycles per pixel, 640x480, 16 lanes, rectified, D = 32: identity 8-bit, identity 12-bit, radial 8-bit | at most 2.3 | 2.018, 2.023, 2.025 (TOP-PRF-05, 03, 06) | `make test-long` |
| cycles per pixel, 640x480, 16 lanes, bypass, D = 128 and 32 (comparison) | none | 8.014, 2.014 (TOP-PRF-01, 02) | `make test-long` |
| cycles per pixel, 1024x480, 12-bit, radial, D = 32 (cache thrash, design review DR-08) | none | 7.816 (TOP-PRF-08) | `make test-long` |
| terrain 320x240, 8 bits, 5x5: within 1 px, density | 95%, 90% | 99.57%, 99.31% (TOP-ACC-01) | `make test-long` |
| terrain 320x240, 12 bits, 5x5: within 1 px, density | 95%, 90% | 99.71%, 97.90% (TOP-ACC-02) | `make test-long` |
| radially distorted terrain 320x240, 8 bits, 5x5, rectified: within 1 px, density | 95%, 90% | 99.55%, 99.29% (TOP-ACC-03) | `make test-long` |
| slanted plane 320x240, 5x5: subpixel RMS | at most 0.3 px | 0.111 px (TOP-ACC-04) | `make test-long` |
| energy per frame, 128x64, D = 32 against D = 128, typical corner, bypass and rectified, on the current RTL (filter off) | at most 35% | 27.9%, 28.5% | `make power`, `make power POWER_RECTIFY=1` |
| power with the queue empty against active power, typical corner, bypass and rectified, same RTL | at most 5% | 4.2%, 4.1% (22.47 mW queue empty, 22.04 mW of it asg_regs on the free clock) | `make power`, `make power POWER_RECTIFY=1` |
| active power, 128x64, D = 32 and 128, bypass and rectified (flop arrays clocked word by word), same RTL | none | 574, 539, 589, 553 mW (566, 533, 581, 546 mW on release 1.0, 31 to 34% below it as first built) | `make power`, `make power POWER_RECTIFY=1` |
| with the speckle filter on (SPK_SIZE 100, SPK_DIFF 16), same RTL: energy per frame D = 32 against D = 128, queue empty against active power | at most 35%, at most 5% | 29.4%, 3.7% (636.3 and 607.8 mW; asg_spk 98.1 and 87.5 mW, its labeller 34.0 and 26.9 mW) | `make power POWER_SPECKLE=1` |
| SECDED single and double flips in every RAM class and every RAM of the classes with several, mid-frame | bit-exact, exact counters, frame completes | all pass (TOP-ECC-01 to 27) | `make test` |
| abort with reads and writes outstanding, SLVERR, DECERR and illegal responses, full queue and completion FIFO | no write after the abort acknowledge, next job bit-exact, one record per accepted job | all pass (TOP-ABT-01 to 06, TOP-ERR-01 to 14, TOP-QUE-01, 02) | `make test` |
| stray R beats and B responses with the engine idle before the first job | each counted once in CNT_PROT_ERR, no interrupt, next job done and bit-exact | all pass (TOP-ERR-15 to 20) | `make test` |
| ABORT at every cycle from 6 before to 8 after a job's last B, and from 3 before to 3 after a SLVERR R beat or B | status by the order at the ports: aborted before the response, done or bus error at it and after | all pass (TOP-ABT-07 to 09) | `make test` |
| output planes overlapping each other or an input plane, and every plane ending at 0xFFFFFFFF, bypass, rectified and stripe jobs | job ends normally, every byte written once, bit-exact where the contents are defined | all pass (TOP-BYP-10 to 15, TOP-RCT-10 to 12, TOP-STR-16, 17) | `make test` |
| reset alone, in mid-traffic and with 8 reads and 8 writes outstanding, then an access in the first cycle; `rst_n` low for exactly two edges after a SUBMIT, with reads or writes outstanding, at every cycle around a job's last B, after an ABORT, with three jobs queued, in a rectified job and at a stripe changeover | outputs low in reset, registers at their reset values, no burst of the cut job after it, next job bit-exact with tag 0 | all pass (TOP-RST-01 to 13, TOP-STR-RST-03, TOP-APB-01) | `make test` |
| APB transfers back to back, refused descriptors, counters read right after each record | as specified | all pass (TOP-APB-01, 02, TOP-REF-01 to 03, TOP-CNT-01 to 03) | `make test` |
| cycles per pixel, rectified 64x240 and 1024x480, D = 32, fixed 200-cycle latency (design review DR-05) | none (the test uses 2.3) | 2.627 (TOP-PRF-09, known issue), 2.194 (TOP-PRF-10) | `make test` |
| line and branch coverage of the current RTL (Verilator points) | 90% | 100.0% lines (877/877), 99.9% branches (1708/1710) | `make coverage` |
| cover points of the verification plan, the four of stripe mode included (a seam inside a beat, an abort between passes, a job of three or more passes, a changeover waiting for reads) | all hit | 193 of 193 | `make coverage` |
| mutants (deliberate test bugs on copies), 69 rows: 26 of the first draw of 30 (four lines are gone), 4 on the cache mode, 3 on the rewritten asg_sgm path units, 6 on the speckle filter (two lines are gone), 10 on the labeller's record pool, 10 on the labeller's valid-bit resets and repair search, 10 on stripe mode | killed or proved, at most 2 waived | 54 killed, 13 proved equivalent, 2 waived (M21, M23) | `make test-mutants` |
| idle checker: deliberate RAM select, clock enable and flop-array word enable left on | fires | 4 of 4 caught | `make test-mutants` |
| formal proofs at 16/8/4 | unbounded | all unbounded: SGM horizontal and row path bound and minimum, left-right sums, job records and counters, write order and pixel bytes of asg_wr, cache set invariant, speckle order and walker (73 runs with those below) | `make formal` |
| synthesis, default build, slow corner (1.08 V, 125 C), 96 MHz | no negative slack by the synthesis estimate (the sign-off basis of `syn/README.rst`) | +0.027 ns (487,496 cells, 120 SRAM macros, 29.9 mm2); plain netlist timing, not the sign-off, -2.335 ns | `make synth` |
| layout, layout build, 14 runs, slow and fast corners, 96 MHz | routed, no DRC, no negative slack, proved equal | 14 of 14 on release 1.0 with the word-gated flop arrays: routed with no DRC violation, worst setup 0.000 ns (a clock-gate enable latch borrowing) and +0.022 ns elsewhere, hold +0.154 ns, every routed netlist proved equal to its RTL (asg_select module by module); asg_regs and asg_pwr laid out again with the filter, both pass | `make pnr`, `make pnr-unit` |
| synthesized netlist: bit-exact jobs from X, control outputs known after reset | pass | pass (TOP-GLS-01, and TOP-GLS-02 with the speckle filter on) | `make netlist-test` |

Speckle filter, measured on the RTL with the filter:

| Figure | Requirement | Result | Make target |
|---|---|---|---|
| bit-exact jobs with the filter on: widths 64, 333, 1024, D = 32, 96 and 112, SPK_SIZE 1, 100, 255, SPK_DIFF 0, 16, 255, heights 8 to 21, rectified and bypassed, combs, U shapes, spirals, slivers, borders, checkerboard, limits, dense scenes, SPK_ROWS 8 build; on planes given to the labeller, the frame of design review DR-17, the worst frames of the record pool at widths 64 and 1024, combs, U shapes and spirals at 1024, an abort with entries taken and pending | exact, CNT_SPECKLE exact, no 0xFFFF with VALID but removed pixels | all pass (TOP-SPK-01 to 42) | `make test` |
| random speckle cases: seeded job sequences over four builds with the filter's fields, geometry, scene and memory timing drawn, queued jobs, aborts, resets and refused descriptors | exact, CNT_SPECKLE exact (bounded after an abort) | TOP-SPK-RND-01 to 06 and 07 to 48 (long) pass; 1,936 seeds of three profiles run, 713 of them on the RTL with the record pool, no failure from the RTL; one wide seed stopped on the testbench's bus-silence limit, which the generator now sets per case (verification plan, Random speckle cases) | `make test`, `make test-long` |
| SECDED single and double flips in every RAM of the filter, mid-frame, the record pool's free and pending lists included, and repeated list errors until fewer than 8 entries are free (design review DR-18) | bit-exact, exact counters, frame completes | all pass (TOP-SPK-ECC-01 to 91), records of merging regions, a cut join and a damaged record in one region, and two damaged words on one repair included | `make test` |
| cycles per pixel, 640x480, 16 lanes, rectified, filter on (SPK_SIZE 100, SPK_DIFF 16), D = 128: radial 8-bit, identity 12-bit | at most 8.5 | 8.235, 8.234 (TOP-SPK-PRF-04, 07) | `make test-long` |
| cycles per pixel, 640x480, 16 lanes, rectified, filter on, D = 32: identity 8-bit, identity 12-bit, radial 8-bit | at most 2.3 | 2.096, 2.093, 2.103 (TOP-SPK-PRF-05, 03, 06) | `make test-long` |
| cycles per pixel, scene dense in removals, D = 32: 64x240 and 640x480 (SPK_SIZE 255) | none | 2.521, 2.221 (TOP-SPK-PRF-11, 12) | `make test`, `make test-long` |
| terrain 320x240 with the filter on, 8 bits, 12 bits, radial 8-bit rectified: within 1 px, density | 95%, 90% | 99.65%, 99.07%; 99.79%, 97.73%; 99.59%, 99.22% (TOP-SPK-ACC-01 to 03) | `make test-long` |
| mutants on the filter, M39, M41 to M45 and M47 to M66 | killed or proved | 25 killed, 1 proved equivalent (M65) | `make test-mutants` |
| synthesis, default build with the filter and its record pool, slow corner, 96 MHz | no negative slack by the estimate | +0.213 ns (552,901 cells, 205 macros, 43.5 mm2; with per-slot records 552,468 cells, 267 macros, 57.6 mm2); plain -2.535 ns on the lookup loop of the caches, -1.669 ns at worst in the filter (-21.4 ns with per-slot records) | `make synth` |
| synthesis of the filter alone and of its labeller, default build | none | asg_spk 65,825 cells, 85 macros, 13.5 mm2; asg_spk_label 29,311 cells, 25 macros, 6.3 mm2 (20.5 mm2 with per-slot records) | `make synth-unit UNIT=asg_spk`, `make synth-unit UNIT=asg_spk_label` |
| formal at the proof build (SPK_ROWS 4): each pixel leaves once and in raster order behind an abstract labeller, the walker marks only its own region's slots, a removal is reached, labelling never takes a merged-away record, and no lookup, write or decision uses a freed pool entry, no entry is held by two regions, at most 2W + 3 entries are live, a new region takes an entry exactly when FREE is at least the threshold | proved | order and walker unbounded (k-induction), cover reached in step 25; labeller and pool invariants bounded, on every frame of 4 x 3 and 3 x 4 pixels (80 and 100 steps), with a proof pool of 9 entries and a threshold of 5: the 3 x 4 frame takes an entry back from the free list at its last pixel, both frames reach the low-pool rule (covers `cover` and `cover3x4`) | `make formal` |
| layout of asg_spk in three parts: asg_spk_label (with its record pool) and asg_spk_walk at the layout build, asg_spk_rows at SPK_ROWS 8 | routed, no DRC, no negative slack at slow and fast, proved equal | all pass: 26,166, 15,979 and 26,631 cells, worst setup +0.001, +0.029 and 0.000 ns (a clock-gate latch borrowing), hold +0.264, +0.401 and +0.275 ns (the rows block on the RTL with stripe mode); the labeller without a setup margin since its token stages reset only their valid bits | `make pnr-unit UNIT=<run>` |
| layout of the whole asg_spk at MAX_WIDTH 1024 and SPK_ROWS 4, run `asg_spk_1024_s4` of `make pnr` (51,779 cells, the one run over the 40,000 of one layout, since no legal size is smaller), so that the paths between its parts are timed | routed, no DRC, no negative slack at slow and fast, proved equal | pass with a 0.2 ns setup repair margin for this run alone: setup +0.080 ns, hold +0.243 ns; without the margin setup missed by 0.240 ns (par_width into the labeller's front list); paths between the parts at least +0.68 ns setup and +0.23 ns hold in an earlier run | `make pnr-unit UNIT=asg_spk_1024_s4` |

Stripe mode, measured on the RTL with stripe mode. Throughput is given per
processed pixel (every pixel of every pass, margins and changeovers
included), which carries the requirement, and per written pixel (W x H)
beside it. Rectified stripe jobs are at most 2033 wide, so the 2048-wide
throughput figure of the plan is measured at 2032.

| Figure | Requirement | Result | Make target |
|---|---|---|---|
| bit-exact stripe jobs: W = 1025, 1200, 1500, 2033 rectified and 2048 bypass, D = 32, 64 and 128, 8 and 12 bits, windows 1, 3, 5, filter on and off, the smallest margin (D + 16) and wide ones, passes of 256 to 1024, odd strides and unaligned bases with seams inside a beat of both planes, grids that leave the source image across a seam; MAX_WIDTH 256: W = 300, 600 and 2048 (21 passes) at D = 64 | exact, every byte of both planes written once, counters exact | all pass (TOP-STR-01 to 15) | `make test` |
| refusals (W 2049 bypass, 2034 rectified, 16 PASS above MAX_WIDTH, 16 MARGIN below D + 16, inner core below 64, D = 128 at MAX_WIDTH 256) and the descriptors at each limit | refused with the specified bits, limits exact | all pass (TOP-STR-REF-01 to 03) | `make test` |
| abort in a pass and in the changeover with 8 reads and 8 writes outstanding, SLVERR and illegal responses in the second pass, the changeover's drain timeout, reset in a pass with an APB access in the first cycle after it, SECDED single and double flips in the second pass in every RAM class, a queue mixing stripe and other jobs | as for any job: one record per job, no write after the abort, next job exact, counters exact | all pass (TOP-STR-ABT, ERR, RST, ECC, QUE) | `make test` |
| cycles per processed pixel, 2032x480, 16 lanes, rectified, D = 128: 8-bit radial in passes of 1024, 12-bit radial and 12-bit identity in passes of 640 | at most 8.5 | 8.021, 8.113, 8.022 (10.548, 14.501 and 14.339 per written pixel; 2,812, 11,006 and 6,940 strip fills, as the model gives) (TOP-STR-PRF-01, 03, 06) | `make test-long` |
| cycles per processed pixel, 2032x480, 16 lanes, rectified, D = 32: 8-bit radial in passes of 1024, 12-bit identity in passes of 640 | at most 2.3 | 2.023, 2.022 (2.278 and 2.405 per written pixel; 2,302 and 4,622 fills) (TOP-STR-PRF-02, 05) | `make test-long` |
| cycles per processed pixel, 2032x480, rectified, D = 32, 12-bit radial in passes of 640 (not a case of the requirements, which take 12-bit jobs on the identity grid) | 2.3 set by the test | 2.453 (2.916 per written pixel, 7,614 fills), known issue (TOP-STR-PRF-04) | `make test-long` |
| terrain 2032x240, 8 bits, D = 64, bypass and radial, over the frame and within 32 columns of each seam: within 1 px, density | 95%, 90% | frame 99.90%, 99.76% and 99.89%, 99.77%; near the seams 100%, 100% (TOP-STR-ACC-01, 02) | `make test-long` |
| formal at the proof build, asg_wr with the pass geometry as free inputs: each plane's packer pushes exactly the core bytes of every row in order pass after pass, AW keeps pass order across both planes, the n-th W beat of a plane is its n-th pushed beat | proved | unbounded (k-induction): `wr_once:pass_pack`, `pass_order`, `pass_bus`, cover `pass_cover` (two seams inside a beat, a burst of the third pass) | `make formal` |
| mutants on the lines stripe mode changed (M67 to M76) | killed or proved | 5 killed (M67, M73 to M76), 5 proved equivalent (M68 to M72) | `make test-mutants` |
| layout of the units stripe mode changed: asg_regs, asg_pwr, asg_wr, asg_rcache, asg_rd | routed, no DRC, no negative slack at slow and fast, proved equal | all pass: 18,280, 237, 26,741, 26,166 and 10,914 cells, worst setup +0.684, 0.000 (a clock-gate latch borrowing), +2.042, +0.281 and +0.637 ns, hold +0.385, +0.395, +0.397, +0.306 and +0.399 ns | `make pnr-unit UNIT=<run>` |
| synthesized netlist with a two-pass stripe job (300x8, D = 64, layout build) from X | pass | pass (TOP-STR-GLS-01 beside TOP-GLS-01, 02) | `make netlist-test` |
| synthesis, default build with stripe mode and the labeller changes, slow corner, 96 MHz | no negative slack by the estimate | +0.008 ns (556,000 cells, 205 macros, 43.5 mm2), from `rst_n` into a register of the upper-left path; plain -2.482 ns from `rst_n` into a path-row macro address, both measured before the pipeline unit resets came from registers of asg_pwr (the next pass's address sums in asg_regs, at -4.287 ns before they were split over two stages, are no longer among the worst 20,000 endpoints) | `make synth` |

Unit resets from registers of asg_pwr, manager clocks kept on for two cycles
after each response, and the end status decided by the order of events at
the ports, measured on the RTL with all three:

| Figure | Requirement | Result | Make target |
|---|---|---|---|
| synthesis, default build, slow corner, 96 MHz | no negative slack by the estimate | +0.320 ns (557,716 cells, 205 macros, 43.5 mm2), from a link bank read register of the speckle filter into a link macro select; plain -2.503 ns on the lookup loop of the left cache. Paths from `rst_n` end only in asg_pwr, asg_regs, asg_rd and asg_wr (plain: 0.000 ns into the clock-gate latches of asg_pwr, which borrow, +0.297 ns into the SECDED counters of asg_regs, +1.049 and +1.356 ns into asg_rd and asg_wr); the ten unit reset registers, joined into one by synthesis, have +1.643 ns at worst, into the path-row macro addresses, where `rst_n` had -2.482 ns before they were registered | `make synth` |
| layout of the changed units: asg_regs, asg_pwr, asg_rd | routed, no DRC, no negative slack at slow and fast, proved equal | all pass: 18,309, 269 and 10,891 cells, worst setup +0.701, +0.091 and +1.351 ns, hold +0.387, +0.416 and +0.393 ns | `make pnr-unit UNIT=<run>` |
| synthesized netlist, layout build, from X: TOP-GLS-01, 02 and TOP-STR-GLS-01 | pass | pass (578,510 cells); no path from `rst_n` into a unit other than those four | `make netlist-test` |

The accuracy figures are those of the model's output, which the engine
matched bit for bit in the same runs. The accuracy runs use the 5x5 window.
With a 1x1 window the slanted plane gives 0.326 px. The power figures come
from zero-delay gate-level activity on the synthesized netlist without a clock
tree or wires, so they must be taken again on a routed netlist. Power is
almost the same per cycle at both disparity ranges, so the energy ratio is met
because a D = 32 frame is shorter. Every word of a flop-mapped RAM has its
own clock gate, which took the census line stores from about a third of
active power to a tenth (`syn/README.rst`, Power).

## Status and known issues

This is release 1.0 with the speckle filter and stripe mode added. Every
unit of the first release is built and runs at the top level, and every gate
of the requirements passed on the RTL of release 1.0. With the filter off the
planes are those of release 1.0, and every test of release 1.0 passes. A job
no wider than MAX_WIDTH runs in the same cycles with the same planes as
before stripe mode (its tests pass unchanged, and the cycle counts of
TOP-BYP-01, 02, TOP-RCT-01, TOP-SPK-02, TOP-ABT-01 and TOP-CNT-01 were
compared with those before stripe mode and are equal).

The last change to laid-out RTL gives each pipeline unit its reset from a
register of asg_pwr, takes the request ready of the read splitters of asg_rd
from a register of `rst_n`, keeps the clocks of asg_rd and asg_wr on for two
cycles after each RVALID and BVALID, and decides a job's end status in the
order in which the events met the ports. Every path from the `rst_n` port
now ends in asg_pwr, asg_regs, asg_rd or asg_wr, whose own layouts time it
(`syn/README.rst`, Timing sign-off). The change has been through the CI
stages, `make synth`, `make netlist-test`, `make power` in its three modes
and the layouts of the three units it changed (asg_regs, asg_pwr and
asg_rd). No mutant line was drawn on the
changed lines, and the rows on them (M13, M18, M30) are still killed.

Stripe mode has been through the CI stages (lint, elab, the tests, coverage,
the proofs and its mutants), the long throughput and accuracy runs, the
layout of every unit it changed and `make netlist-test`. These points of it
stay open:

- Throughput. A 12-bit stripe job on the radial grid at D = 32 in passes of
  640 takes 2.453 cycles per processed pixel (TOP-STR-PRF-04, known issue),
  measured twice. The requirements measure 12-bit jobs on the identity grid,
  where the same job takes 2.022, and the 8-bit job on the radial grid meets
  the figure in passes of 1024 (2.023). The radial grid refills strips about
  1.6 times per pass at 12 bits, and the read side does not hide that at
  D = 32. The same limit shows without stripe mode: a 640x480 12-bit job on
  that grid took 2.557 on the RTL before stripe mode, and the stripe job in
  passes of 512 took 2.183 (both single runs on scratch copies of the tests,
  not part of `make test-long`), so the interface specification recommends
  passes of 512 for 12-bit jobs on such grids. At D = 128 a margin of D + 32 leaves a 12-bit pass of 640 only 320
  core columns, so such a job processes 1.79 pixels for each one it writes
  (14.5 cycles per written pixel).
- Formal. The write-order proofs over passes run on asg_wr alone, with the
  pass geometry as free inputs, since the proof build accepts no stripe job.
  They keep job_stop and job_clear low and allow reset only in the first
  cycle; stop and clear over passes are covered by the single-pass proofs
  and by simulation. The pass sequencing of asg_regs is checked by its unit
  bench and bound checker, not by a proof.
- Mutants. Of M67 to M76, five are killed by the unit testbenches and M68 to
  M72 are proved equivalent. M76, which loses a write error that lands in
  the cycle a later pass starts, is killed by the asg_wr testbench, which
  times an error response to a pass start. M68 and M69 reset the next pass's
  offsets, which are reloaded in every cycle. Their proofs pass since the job
  controller drives its unit control outputs from registers, and did not
  before (`doc/mutants.rst`, Equivalence proofs). While
  setting up these proofs, the bounded SAT strategy of the equivalence tool
  (depth 5) passed a control pair that is not equivalent, so M70 to M72 use
  PDR alone. The rows proved earlier with the SAT strategy first (M04, M17,
  M26, M35, M65) have not been run again with PDR alone.
- The last step of the pass procedure (a last pass narrower than MIN_WIDTH)
  never applies to a descriptor that passes the STRIPE rules, as the
  interface specification shows, so it is not built and no test reaches it;
  a model test shows it over every W and every valid STRIPE at the default
  and 256 builds.

The speckle filter (asg_spk) runs at the top level in every job, with its
region records in a recycled pool, and has been through the gates that the
requirements set for it: the CI stages (lint and
elab at SPK_ROWS 8 and 16, the tests, coverage and its mutants), the long
throughput and accuracy runs with the filter on, `make formal` (each pixel
leaves once and in raster order, the walker marks only slots of its own
region, a cover reaches a removal, and the labeller's lookup invariant on
every frame of 4 x 3 and 3 x 4 pixels), full-size synthesis by the estimate,
the layout of its three parts and `make netlist-test` with the filter on.
These points of it stay open:

- Formal. The labeller's invariants (labelling never takes a record that
  was merged away, no read, write or decision uses a freed pool entry, no
  entry is held by two regions, the low-pool rule) are bounded checks over
  every frame of 4 x 3 and 3 x 4 pixels at the proof build, not unbounded
  proofs (`dv/formal/README.rst`, Speckle labeller). These runs give the
  pool 9 entries and a threshold of 5, the smallest at which the read-ahead
  of the free list keeps up. The 3 x 4 frame then takes an entry back from
  the free list, but only at its last pixel, so what follows a reuse, the
  order of the free list and dropped words are checked in simulation only,
  by the pool checker and the tests. No proof frame reaches a second parent hop that changes the
  root; the unit bench catches a labeller that stops after one hop. The
  order proof of asg_spk holds behind an abstract labeller whose contract is
  assumed, and it tracks positions, not the words that leave.
- Layout. asg_spk is laid out as its three parts (`syn/pnr/README.rst`,
  Split): the labeller and the walker at the layout build, and the rows block
  at SPK_ROWS 8, since at SPK_ROWS 16 it has 43,577 cells. The whole unit is
  laid out by the run `asg_spk_1024_s4` of `make pnr`, at MAX_WIDTH 1024 and
  SPK_ROWS 4, its smallest legal size, at about 51,700 cells, the one run over
  the 40,000 cells of one layout. The labeller's token stages, front token,
  write events and run record now reset only their valid bits, so the
  labeller's run no longer repairs setup with 0.2 ns in hand. The whole
  unit still needs that margin: on the RTL as it stands it missed setup by
  0.240 ns without it, from `par_width` into the labeller's front list, and
  passed with it (+0.080 ns); runs of nearly the same RTL gave -0.082 and
  +0.153 ns without it (`syn/pnr/README.rst`, Whole speckle filter). The
  labeller met setup by
  0.001 ns at the slow corner, on a path between two token stages that
  carries two hold delay cells (0.168 ns before the repairs below were
  extended). The walker met setup by 0.029 ns, and the bypass multiplexer
  runs from port to port.
- Area. The region records moved from every slot of the held rows into a
  pool of 2 x MAX_WIDTH + 64 entries: the labeller's RAMs fell from 2.24 to
  0.52 Mbit, the labeller from 20.5 to 6.3 mm2 and the engine from 57.6 to
  43.5 mm2 at the default build (`make synth`), against 29.9 mm2 without
  the filter. The rest of the filter's 13.5 mm2 is the rows block: the delay
  store, marks and links in 60 one-port macros.
- Timing. The estimate meets the clock at the default build (+0.213 ns).
  Plain netlist timing gives -2.535 ns on the lookup loop of the caches,
  against -2.335 ns without the filter, so the plan's budget (no worse than
  without the filter) is missed by 0.2 ns in one run. That loop is outside
  the filter, and its plain figure moved between -1.7 and -2.7 ns between
  runs of unchanged RTL (`syn/README.rst`). The filter's worst plain path,
  from the labeller's link write into the rows block's link macros, is
  -1.669 ns.
- Power. Both ratios are met with the filter off and on (`make power`,
  `make power POWER_SPECKLE=1`), measured on the current RTL. The filter
  draws 98 mW at D = 32 with the filter on (the labeller 34 mW), mostly
  registers: the marks of the held rows, kept as word-gated flop arrays at
  the power build, and the walker's address FIFO. With the filter off it
  draws 1.2 mW at D = 32 in the held rows' macros, whose write data follows
  the stream. The rectified run (`make power POWER_RECTIFY=1`) meets both
  too (28.5%, 4.1%).
- SECDED. The tests inject into every RAM of the filter, the pool's free and
  pending lists and the records of regions that merge included, and all
  pass. The model now follows every point of the labeller's schedule and
  refuses no record flip. A damaged record word flags the pixel above the
  lookup or the pixel of the root-list entry, which belongs to the region,
  and keeps the whole region however many of its record words are damaged:
  a repair that meets a damaged parent word reads that entry's fields word
  and goes on from the winner that a merged-away mark names, and a damaged
  root record starts a search of its own (TOP-SPK-ECC-87 keeps all 24
  pixels of the DR-17 region, TOP-SPK-ECC-88 adds a cut join in the
  region). The one exception is a merged-away entry whose parent and
  fields words are both damaged, since no other word names its winner. The
  kept mark then lands on that entry and the rest of the region can be
  removed (TOP-SPK-ECC-89, 23 of 24 pixels), as the interface specification
  now states.
  Every damaged pool word that names no region drops its entry for the job,
  and with fewer than 8 entries free a new region is kept, so a long job
  with many errors keeps small regions it would otherwise remove.
- Mutants. Of the ten drawn on the labeller's valid-bit resets and repair
  search (M57 to M66), nine are killed and M65 is proved equivalent. M58,
  which changes only what a search does after three parent reads without a
  root, is killed by TOP-SPK-ECC-92 now that the interface specification
  gives that outcome (`doc/mutants.rst`, Results).
- Repair read limit. A repair's search for a region's root reads at most
  three or four parent words (the unit notes give the limit of each repair)
  and ends at the entry it read last. When that entry lost a merge, the
  kept mark lands on it, as for an entry with both record words damaged, and
  a check in the extra rows then keeps none of the region (TOP-SPK-ECC-92,
  the region of 32 pixels is removed).
- Rate. The labeller spends 14 cycles at the end of each row, so a row of
  width W takes 2 + 14/W cycles a pixel at the input (2.2 at width 64, 2.02
  at 640). The throughput figures are met with it, and the dense scene at
  width 64 gives 2.521 cycles a pixel with the pool as before (TOP-SPK-PRF-11).

`dv/known_issues.txt` lists every test that fails today, with its reason, and
CI passes with it. None of the known issues is a gate of release 1.0. The open
points of release 1.0 are:

- Timing sign-off basis (`syn/README.rst`, Timing sign-off). Full-size timing
  is signed off on the synthesis estimate of the default build together with
  the unit layouts. Plain netlist timing, which charges every net with the
  wire load of the whole 30 mm2 engine, is reported beside them as a
  pessimistic figure and is not the sign-off: -2.335 ns at the default build,
  led by the lookup loop of the caches, which meets both the estimate and
  its layout. No layout of the whole engine has been run.
- Throughput at a latency beyond the requirement (TOP-PRF-09). A rectified
  64x240 job at D = 32 under a fixed 200-cycle latency takes 2.627 cycles per
  pixel, against 2.208 at 100 cycles, because the cache stalls once the
  latency nears an output row of 128 cycles. The requirement's figures are at
  100 cycles and are met.
- Layout (`make pnr`, `syn/pnr/README.rst`). asg_census, asg_cost and
  asg_sgm are laid out at reduced sizes or in parts, because the engine and
  those units exceed the 40,000-cell size of one run. The layout and power
  builds have no array deeper than 1024 words, so the macros of the default
  build's path rows are timed by synthesis only. The asg_pwr proof runs
  without the glitch check on gated clocks. The KLayout DRC and LVS decks and
  a gate-level run of a routed netlist were not run.
- Formal (`make formal`, `dv/formal/README.rst`). The proofs hold at the
  proof build. The row-path proof takes the slot sequence from the
  horizontal-path runs and the decoders from two lemma runs, and does not
  cover the restart on an uncorrectable word, which simulation checks.
- Power (`make power`) is measured on the synthesized netlist without wires or
  clock tree. The cache address and lookup queue registers load in every
  cycle of a job and add about 35 mW in bypass jobs. The register banks of
  asg_sgm, asg_select and asg_wr, on unit clocks that run in every cycle of a
  job, are now the largest part of active power. With the queue empty,
  asg_regs on the free clock draws 22 mW (the four queue entries with their
  stripe fields 7.5 mW, the pass registers of stripe mode 3.0 mW), which
  puts the queue-empty ratio at 4.2% against the 5% limit. No clock gate
  stops those registers while the queue is empty.
- The 1024-pixel 12-bit radial case of the design review (DR-08) needs 7.816
  cycles per pixel at D = 32, because the 16 KiB cache then refills each
  strip about 11 times. The requirements set no figure at this width.
- With a 1x1 window the slanted-plane subpixel RMS is 0.326 px, above the
  0.3 px of the 5x5 runs.
- STATUS.RUNNING stays high for two cycles more than CNT_CYCLES counts (the
  load and clear cycles of a job), as the interface specification now states.
  TOP-CNT-01 bounds the difference to 1 or 2 cycles by polling and checks that
  it holds for jobs from 1,800 to 345,000 cycles, not that it is exactly 2.
- The pipeline units take their reset from registers of asg_pwr, one edge
  after the `rst_n` port, so `rst_n` must be low for at least two clock edges,
  as the interface specification states. TOP-RST-05 to 13 and TOP-STR-RST-03
  reset a running job for exactly two edges. No test resets a running job
  for a single edge, which the specification does not allow.
- A response whose handshake comes in the first or second cycle after a done
  job's last B response still decides that job's status (protocol error for a
  stray), as the interface specification's window allows, although the job's
  end was reached at the ports before it.
- The synthesis read warns that blocks on gated unit clocks read registers of
  the free clock on the same edge. The clock gate is a latch and an AND, so
  simulation orders these as the hardware does, and the layout's clock tree
  is built through the gates, but no layout of the whole engine has checked
  the skew between the gated clocks.
