Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported only faults they
could show. A second reading of the plan and the requirements added the cases
marked R2. Each row gives the failing case, its severity, the fix or the
reason for none, and the test or run that covers it. Test IDs are those of the
verification plan, a unit testbench is named by its top module, a proof by
its harness and task as ``make formal`` lists it, and a bound assertion by its
checker and label.

The "Covered by" column was checked against the tree as it stands. We ran
every top-level test of the default set (94 tests, of which TOP-PRF-09 fails
and is listed as a known issue), every unit testbench on both seeds, the
model tests, ``make elab``, ``make formal``, ``make coverage`` and ``make
test-mutants`` in CI, and ``make test-long``, ``make netlist-test``,
``make synth``, ``make pnr`` and ``make power`` on the final RTL. Their results
are in the verification plan (Status) and in the synthesis and layout notes.

.. list-table::
   :header-rows: 1
   :widths: 8 36 8 26 32

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Reset with the queue empty. If the unit enables drop at the first reset
       edge, gated units never see rst_n and their AXI valids stay unknown.
     - high
     - Every unit enable is forced on while rst_n is low and in the job_clear
       cycle.
     - asg_pwr_sva a_on_in_reset and a_on_in_clear. TOP-RST-01 (reset in
       mid-traffic, APB read and SUBMIT in
       the first cycle after reset), TOP-RST-02 (reset in a rectified job,
       IRQ_ENABLE write in the first cycle), TOP-RST-03 (reset in an abort
       drain, STATUS read in the first cycle), TOP-RST-04 (reset with eight
       reads and eight writes outstanding), and the known-control-output
       check of tb_top in every test. TOP-GLS-01 under ``make netlist-test``
       (netlist started from unknown values, passed by the synthesis notes,
       Netlist runs).
   * - DR-02
     - Seven unread records, a running job and four queued jobs, then an
       abort that needs five records with one free entry.
     - high
     - A completion entry is reserved at acceptance, and SUBMIT is refused
       while records, running and queued jobs fill eight entries or an abort
       is in progress.
     - TOP-QUE-02 (COMPL_FULL, then ABORT, eight records in order),
       TOP-RST-03 (SUBMIT refused with ABORTING during the drain),
       tb_asg_regs (seven records and an abort, SUBMIT while aborting), the
       model's Engine tests, and the proofs regs_jobs:prove and
       regs_jobs:order (rerun, passed)
   * - DR-03
     - Proof build of width 16, 8 disparities and 4 lanes refuses every job,
       so ordering proofs pass vacuously.
     - high
     - MIN_WIDTH = min(64, MAX_WIDTH) and MIN_DISP = min(32, MAX_DISP).
     - TOP-BLD-05 (a 16x8 job at D = 8 on the proof build), regs_jobs:cover
       (a job completes and its record is read, reached in step 23 when
       rerun), and the proof build in ``make elab``
   * - DR-04
     - Path-row banks by pixel parity collide at odd widths when the row turns
       and the parity shifts by W.
     - high
     - Reads run two or three pixels ahead so that a path's read and write
       fall in opposite banks, and a row of odd width ends with an empty
       pixel slot.
     - TOP-BYP-02, 03, 06 and 08 (widths 65 and 333 at D = 32 and 128),
       TOP-PIX-01 and TOP-WIN-02 (333 at D = 64), with
       asg_sgm_rpath_sva a_bank0_one and a_bank1_one (no read and write of one
       parity bank in a cycle) bound in every top-level and tb_asg_sgm run.
       The cover group cg_path_banks shows the cycles in which a path reads
       one bank and writes the other.
   * - DR-05
     - Two grid rows leave the next row nowhere to land, and the front end
       stalls every 16 rows.
     - medium
     - Three grid rows as a ring, the next fetched while a band is produced.
     - tb_asg_warp (no coordinate bubble at 200-cycle latency, widths 64 and
       1024). TOP-PRF-09 and 10 (rectified, D = 32, fixed 200-cycle latency
       with 25% back-pressure, limit 2.3 cycles per pixel): width 1024 passes
       at 2.194, width 64 fails at 2.627 and is a known issue (see below).
       TOP-PRF-03 to 07 under ``make test-long``.
   * - DR-06
     - A strip row at stride 333 spans 17 beats, and at stride 336 it crosses
       4 KiB.
     - medium
     - A request is split at 16 beats and at 4 KiB, and clients count words.
     - TOP-RCT-09 (strides 333 and 336, the generator requires strip rows of
       17 beats and across 4 KiB in both cameras), tb_asg_rd (unaligned
       requests across 4 KiB). TOP-RCT-02, 05, TOP-ABT-04 and TOP-ECC-17 also
       have odd strides with strip rows across 4 KiB. Every rectified job that
       completes has its strip-fill bursts checked against the model.
   * - DR-07
     - At 640x480, 12-bit, D = 32, all strips of a band are first touched in
       one output row and the job needs about 2.4 cycles per pixel.
     - high
     - Staggered strip bands and prefetch of the strip below, reproduced by
       the model.
     - TOP-PRF-03 to 07 under ``make test-long``: 2.018 to 2.025
       cycles per pixel at D = 32 and 8.023 to 8.025 at D = 128
   * - DR-08
     - At 1024 pixels and 12 bits one band fills the whole cache and a radial
       warp thrashes.
     - medium
     - No change, the cache size is fixed by the requirements. The figure is
       measured and listed as a known limit.
     - TOP-PRF-08 under ``make test-long`` (1024x480, D = 32):
       7.818 cycles per pixel, each strip filled about 11 times
   * - DR-09
     - Macro clock-to-output plus SECDED decode does not fit one cycle at the
       slow corner.
     - medium
     - The wrapper registers the macro output and decodes in the next cycle,
       so every read takes two cycles.
     - tb_asg_ram (latency and hold), asg_ram_1p_sva a_rvalid_after_read.
       ``make synth`` and ``make pnr`` at the slow corner. The wrapper stops
       at 1024-word macros, whose output comes 7.3 to 7.5 ns after the clock,
       because the 2048-word macro (9.0 to 9.2 ns) left -0.029 ns by the
       estimate on its row multiplexer. The default build meets the
       estimate and every layout run meets setup and hold.
   * - DR-10
     - The horizontal path at G = 2 needs about 12.5 ns for one group in one
       cycle.
     - medium
     - The Q reduction runs one group ahead of the Lr update and every
       reduction tree is pipelined.
     - tb_asg_sgm (two groups and the deferred boundary lane), TOP-PRF-10
       (D = 32). ``make synth-unit UNIT=asg_sgm`` and TOP-PRF-02, 05 under
       ``make test-long``
   * - DR-11
     - The layout build's asg_cost is about 58,000 cells, over the size for a
       single layout run.
     - medium
     - No change to the sizes. The layout config states how the block is
       split.
     - ``make pnr``: asg_cost is laid out whole at 8 disparities
       and 2 lanes, and its window, sum and line parts alone, with the cell
       counts of every run in the layout notes (Split)
   * - R2-1
     - A prefetch read still outstanding when the last B returns is answered
       after the next job starts, on the same ARID.
     - high
     - A job ends only once no read burst is outstanding, through the same
       drain as an abort, and every job end pulses job_clear.
     - TOP-RCT-07 (a prefetch held 1,500 cycles past the last B, then a
       second job exact), TOP-QUE-01, tb_asg_regs
   * - R2-2
     - A stray BID or a short read burst makes the drain wait for a response
       that never comes, so the job never ends.
     - high
     - The drain is bounded by 4096 cycles without a response, after which
       the engine records every job, acknowledges the abort and halts until
       reset.
     - TOP-ERR-09, 10, TOP-RCT-08 (drain timeout after the last B),
       tb_asg_regs
   * - R2-3
     - A double error in a right-camera word damages the descriptors that
       other left pixels match against, and those pixels go unflagged.
     - high
     - Every left pixel whose costs read a damaged right descriptor for an
       in-range candidate is flagged.
     - TOP-ECC-13 to 15 (double flips in right-camera cache, census line and
       descriptor line words), TOP-ECC-18 (right camera, cache mode),
       TOP-ECC-21, 23 and 25 (double flips in every RAM of these classes,
       both cameras), tb_asg_cost
   * - R2-4
     - The confidence valid bit is taken before the median and can contradict
       the disparity written.
     - medium
     - The valid bit is formed from the median output.
     - tb_asg_post, and the confidence plane compared byte for byte in every
       job test
   * - R2-5
     - At G = 2 the Q reduction of group 0 needs a lane of group 1 of the
       previous pixel that is still being computed.
     - high
     - The boundary lane enters the reduction one cycle later, together with
       group 1 (see the asg_sgm note).
     - tb_asg_sgm at D = 2 LANES, TOP-BYP-01 to 04 (D = 32), sgm_bound left0
       to left6 in ``make formal``
   * - R2-6
     - A grid for H = 2048 needs a node at y = 2048, which signed 12.4 cannot
       hold.
     - medium
     - Heights above 2033 are refused.
     - TOP-REF-01 to 03 (H = 2034 refused), the model validation tests (2033
       accepted)

Speckle filter
--------------

The plan's section on the speckle filter got the same review before its
design work, by a reviewer who had no part in it, and the plan was changed
for every finding. The tests named below pass on the RTL with the filter.

.. list-table::
   :header-rows: 1
   :widths: 8 36 8 26 32

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-12
     - A comb of three one-pixel prongs joined by a bar in rows 8 and 9,
       labelled in raster order: row 8 merges A into B and then B into C, so
       row 9 finds a record that was merged away. The region merges with
       itself, counts its area twice and is kept, and its list joins itself,
       so the walker loops.
     - high
     - Labelling runs one row behind the input in zig-zag order, odd rows
       right to left, so the next row meets a row's merges in the reverse
       order. No chain is followed and no end-of-row pass stalls the input.
     - TOP-SPK-03 and 06 (removed regions joining at least four and three
       pieces in one even and one odd row, at widths 1024 and 64), TOP-SPK-07
       (pieces of a removed region meeting in its last row), TOP-SPK-08 (a
       removed region merging in two rows). The asg_spk_label and asg_spk
       unit testbenches run random combs of staggered prongs rising and
       falling, the comb of this row and the two-hop counter-examples, and the labeller's bound checker asserts
       in every test that no lookup takes a merged-away record.
       ``make formal`` checks the same on every frame of 4 x 3 and of 3 x 4
       pixels (``spk_label``, bounded to 80 and 100 steps). No unbounded
       proof of it is done.
   * - DR-13
     - A region on the last row never sees a row without its pixels and never
       completes, so a small region there, or any small region of an 8-row
       job, is written as it came.
     - high
     - After the last row one virtual row with no valid pixel is labelled,
       then the held rows drain.
     - TOP-SPK-03 and 17 (8 rows, at widths 1024 and 64), TOP-SPK-18 (15
       rows), TOP-SPK-10, 17, 18 and 20 (removed regions on the last row
       required by the generator)
   * - DR-14
     - The confidence byte has no spare code, so a removed pixel cannot be
       told from one that failed uniqueness, the left-right check or the
       median.
     - medium
     - A removed pixel keeps its confidence byte, VALID included, and is
       written as disparity 0xFFFF, which marks it as removed.
     - The scoreboard in every test: a pixel written as 0xFFFF with VALID set
       must be one the model removes, in the planes of aborted jobs too.
       ``check_removed`` in every job with the filter on: CNT_SPECKLE equals
       the number written (bounded after an abort, TOP-SPK-25, 26).
   * - DR-15
     - A double error in a link of a U-shaped speckle while the walker has
       marked part of it: the part depends on how the arms were joined, so
       neither "nothing removed" nor an independent model holds. A flip in a
       root record may be read or overwritten depending on the labeller's
       caching, and join tests that read the delay store again change joins
       before emission.
     - high
     - The walker reads a region's whole list into an address FIFO and marks
       only after a clean walk, so a damaged word keeps its whole region.
       Every read and write of each new RAM per pixel is specified, and the
       model follows that schedule for errors. The row above has a line of
       its own, so the delay store is read once, at emission.
     - TOP-SPK-ECC-01 to 22: single and double flips in the delay store, the
       marks and the links, bit-exact with exact class 6 counters, MEMERR
       and CNT_SPECKLE. TOP-SPK-ECC-10 damages a link in the middle of the
       walk of a region of 12 pixels or more, and TOP-SPK-ECC-11 one read
       before pieces of its region that join it later. TOP-SPK-ECC-23 to 48
       do the same for the row lines, the row-above line and the root lists,
       and for the parent and fields words of roots whose reads the
       specification fixes, including a root record read by the root-list
       checks after its last write. TOP-SPK-ECC-49 to 69 flip the records of
       regions that merge: the winner's root, a loser, a root merged twice, a
       word read at hop 2, a region kept through a kept one, the record
       handed to the walker and a later use of a bank. Record flips whose
       reads depend on a point of the unit note that the model does not
       follow, such as a frozen slot in the window, are not covered.
   * - DR-16
     - The walker follows links with a two-cycle read, so one list advances
       every second cycle. At width 1024 eight speckles of 255 pixels and 16
       rows ending in one row need about 4,080 cycles against a spare row of
       2,048, and at width 64 one needs 510 against 128.
     - medium
     - Two sublists per region, appended alternately and walked interleaved
       at one slot a cycle, marking pipelined with the next walk, and links
       and marks in banks of their own. A burst beyond the slack stalls the
       input, and the README gives the worst case.
     - TOP-SPK-PRF-11 (64x240 dense scene, rate printed, default set),
       TOP-SPK-PRF-12 (640x480 dense scene at SPK_SIZE 255, 30% of the pixels
       removed, limit 2.3 at D = 32) and TOP-SPK-PRF-03 to 07 (the 640x480
       targets at SPK_SIZE 100) under ``make test-long``, TOP-SPK-14 and 29
       (dense scenes, the second under back-pressure)

Speckle labeller records in a pool
----------------------------------

The plan's rework of the labeller's records got the same review before its
design work, by a reviewer who had no part in it, with the requirements, the
whole plan and the filter's notes and specification as built. The plan was
changed for every finding.

.. list-table::
   :header-rows: 1
   :widths: 8 36 8 26 32

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - Records kept at the region's last run end, with a parent word per slot
       naming where the record is. SPK_DIFF 50, row 0 (10,0) = 100 and
       (15,0) = 0, row 1 (10,1) = 100 and (15..25,1) = 20, row 2
       (10..15,2) = 80, (16..18,2) = 60 and (25,2) = 20. The lookup at (25,2)
       needs a third parent read in its slot, which a two-port RAM cannot
       give, and the per-slot parent words stay.
     - medium
     - That layout is dropped. Records go into a recycled pool, and labels
       and parent words name entries. The labeller's notes give every read
       and write of each pool RAM in a slot.
     - TOP-SPK-33 and 34 (this frame removed and kept; the case generator
       checks that the lookup at (25,2) reads two parent words and one
       record), the DR-17 model test, the table of reads and writes in the
       labeller's notes (RAMs of the labeller)
   * - DR-18
     - Pool with a fixed margin. A double error in a pending-list word names
       no region, so its entry is never freed. Re-armed in every row of a
       long job it leaks more entries than any margin, and a checkerboard
       then finds no entry, so the labeller hangs or gives one entry to two
       regions.
     - high
     - A damaged free-list or pending-list word drops its entry for the job
       and flags the pixel the notes name. While fewer than 8 entries are
       free, a new region takes no entry and is kept. Kept marks that a
       damaged word causes free nothing, so no entry is freed twice.
     - TOP-SPK-ECC-71 (proof build, 16 x 164) and 72 (default build,
       1024 x 28): repeated pending-list and free-list double errors until the
       low-pool rule acts, then a checkerboard, bit-exact with exact
       counters. TOP-SPK-35 to 38 (worst frames without errors at widths 64
       and 1024, bit-exact, so the rule never acts), the pool checker's bound
       of 2W + 3 live entries
   * - DR-19
     - Every labeller RAM address registered in front of its macros, to
       mend the fan-out into 60 macros: each chained hop takes a cycle more,
       the lookup of (25,2) above three more, and a row starts after 18
       cycles instead of 14.
     - medium
     - Only addresses that do not come from a read are registered (the write
       addresses of the parent and fields words). The pool's RAMs are 25
       macros in all, so a hop address drives the 3 macros of the parent
       words.
     - ``make synth`` at the default build (see the synthesis notes),
       TOP-SPK-PRF-11 (rate of a dense scene at width 64, unchanged with the
       pool); the labeller keeps its seven empty slots, 14 cycles a row

Stripe mode
-----------

The plan's stripe mode got the same review before its design work, by a
reviewer who had no part in it, with the requirements, the whole plan and
the interface and architecture notes as built. The reviewer worked the pass
geometry for every W from 1025 to 2048 and every valid margin: the cores
tile [0, W) exactly, every pass starts on a multiple of 16, and the
changeover costs about 0.06 cycles per processed pixel with the filter on at
H = 480. The plan was changed for every finding.

.. list-table::
   :header-rows: 1
   :widths: 8 36 8 26 32

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-20
     - W = 2048, H = 480, 12-bit, identity grid, D = 32, passes of 1024: a
       pass row is 16 strip columns, the whole cache, so every prefetch
       evicts a strip in use. Replaying the cache policy gives 6,840 and
       7,258 fills per camera in the first two passes against 974 ideal, at
       least 3.3 cycles per processed pixel on the read channel against 2.3.
       The right prefetch, taken from the full W, also reaches past the
       pass.
     - high
     - The pass width is the software's (STRIPE.PASS), and the interface
       specification recommends passes of 640 for 12-bit rectified jobs. The
       right prefetch stops at the strip column CL of the pass's last input
       column.
     - TOP-STR-PRF-01 to 06 under ``make test-long`` (2032 x 480, rectified,
       8 and 12 bits, D = 128 and 32, at the recommended pass widths, with
       CNT_MISSES checked against the model); the cache unit bench's stripe
       cases (prefetch limit, clamp to the whole image)
   * - DR-21
     - W = 2048 with rectification: the last grid node lies at x = 2048,
       outside signed 12.4. Written as is it wraps to -2048 and pixel 2047
       samples column 0; saturated, the identity grid cannot be expressed.
     - medium
     - W is at most 2033 with rectify and 2048 without, as H is limited.
     - TOP-STR-REF-01 (W = 2034 with rectify refused, 2049 without),
       TOP-STR-05, 06 and 10 (W = 2033 rectified), TOP-STR-07 and 08
       (W = 2048 bypass)
   * - DR-22
     - Proof build, MAX_WIDTH 16: every margin fails the inner-core rule,
       so no stripe job is accepted and a write-order proof of the whole
       engine never sees a second pass. At MAX_WIDTH 256 every stripe job
       with D of 96 or more is refused.
     - medium
     - The write-order proof runs on asg_wr with the pass geometry as free
       inputs. The interface specification gives the D that each build
       accepts in stripe jobs.
     - ``make formal`` runs ``wr_once:pass_pack``, ``pass_order``,
       ``pass_bus`` and ``pass_cover``; TOP-STR-REF-02 (D = 128 refused and
       D = 64 accepted at MAX_WIDTH 256), TOP-STR-13 to 15
   * - DR-23
     - The interface specification required rising AWADDR per plane.
       W = 1500, D = 128, M = 10: pass 1 ends with row 479 at DISP_ADDR +
       479 stride + 1696, and pass 2 begins at DISP_ADDR + 1728, so the rule
       fails at every seam. A seam can also fall inside a beat.
     - medium
     - Addresses rise within a pass, every burst of a pass follows every
       burst of the pass before, and at a seam one beat can be written by
       two passes with disjoint strobes.
     - the scoreboard's per-pass order check and its byte-by-byte check of
       every written byte in every stripe test; TOP-STR-09 and 10 (odd
       strides and unaligned bases with seams inside a beat of both planes)

Open findings
-------------

TOP-PRF-09 fails. A rectified 64x240 job at D = 32 with the radial grid,
under a fixed 200-cycle read latency and 25% back-pressure, takes 2.627
cycles per pixel against the limit of 2.3 (ideal 2). We ran the same job
shape to locate the loss:

.. list-table::
   :header-rows: 1

   * - 64x240, D = 32
     - Memory
     - Cycles per pixel
   * - bypass
     - 200 cycles, 25% back-pressure
     - 2.060
   * - rectified, identity grid
     - 200 cycles, 25% back-pressure
     - 2.537
   * - rectified, radial grid
     - 200 cycles, 25% back-pressure
     - 2.627
   * - rectified, radial grid
     - 200 cycles, no back-pressure
     - 2.584
   * - rectified, radial grid
     - 100 cycles, 25% back-pressure
     - 2.208
   * - rectified, identity grid
     - 100 cycles, no back-pressure
     - 2.070

A 64x48 job under the same memory takes 3.007, so the loss is about 34
cycles per output row in steady state rather than a start-up cost. The warp
unit alone shows no bubble at 200 cycles (tb_asg_warp), so we expect the
strip fills of asg_rcache to be issued too late when an output row lasts
only 128 cycles. The requirements set no figure at this size and latency,
so the 2.3 limit is taken from their figure at D = 32. Width 1024 under the
same memory passes (TOP-PRF-10, 2.194).
