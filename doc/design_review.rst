Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported only faults they
could show. A second reading of the plan and the requirements added the cases
marked R2. Each row gives the failing case, its severity, the fix or the
reason for none, and the test or run that covers it. Test IDs are those of the
verification plan, and a unit testbench is named by its top module.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 24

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
     - asg_pwr_sva, TOP-RST-01. The netlist run from X is planned with make
       pnr and has not been run.
   * - DR-02
     - Seven unread records, a running job and four queued jobs, then an
       abort that needs five records with one free entry.
     - high
     - A completion entry is reserved at acceptance, and SUBMIT is refused
       while records, running and queued jobs fill eight entries or an abort
       is in progress.
     - tb_asg_regs, the model's Engine tests, TOP-ABT-02
   * - DR-03
     - Proof build of width 16, 8 disparities and 4 lanes refuses every job,
       so ordering proofs pass vacuously.
     - high
     - MIN_WIDTH = min(64, MAX_WIDTH) and MIN_DISP = min(32, MAX_DISP).
     - make lint and make elab at the proof build, the formal job cover in
       dv/formal
   * - DR-04
     - Path-row banks by pixel parity collide at odd widths when the row turns
       and the parity shifts by W.
     - high
     - Reads run two or three pixels ahead so that a path's read and write
       fall in opposite banks, and a row of odd width ends with an empty
       pixel slot.
     - TOP-BYP-02, TOP-BYP-03, TOP-BYP-06, TOP-BYP-08 (widths 65 and 333),
       the bank assertion in asg_sgm_sva and asg_ram_1p_sva
   * - DR-05
     - Two grid rows leave the next row nowhere to land, and the front end
       stalls every 16 rows.
     - medium
     - Three grid rows as a ring, the next fetched while a band is produced.
     - tb_asg_warp throughput check at 100 and 200-cycle latency. The top
       level rectified runs wait for the cache mode.
   * - DR-06
     - A strip row at stride 333 spans 17 beats, and at stride 336 it crosses
       4 KiB.
     - medium
     - A request is split at 16 beats and at 4 KiB, and clients count words.
     - tb_asg_rd (unaligned requests across 4 KiB). TOP-RCT-02 to 07,
       TOP-ABT-04 and TOP-ECC-17 to 19 check every strip-fill burst against
       the model, with unaligned strip rows and rows across 4 KiB.
   * - DR-07
     - At 640x480, 12-bit, D = 32, all strips of a band are first touched in
       one output row and the job needs about 2.4 cycles per pixel.
     - high
     - Staggered strip bands and prefetch of the strip below, reproduced by
       the model.
     - TOP-PRF-03 to 07: 2.018 to 2.025 cycles per pixel at D = 32 and
       8.023 to 8.025 at D = 128
   * - DR-08
     - At 1024 pixels and 12 bits one band fills the whole cache and a radial
       warp thrashes.
     - medium
     - No change, the cache size is fixed by the requirements. The figure is
       to be measured and listed as a known limit.
     - TOP-PRF-08 (1024x480, D = 32): 7.818 cycles per pixel, each strip
       filled about 11 times
   * - DR-09
     - Macro clock-to-output plus SECDED decode does not fit one cycle at the
       slow corner.
     - medium
     - The wrapper registers the macro output and decodes in the next cycle,
       so every read takes two cycles.
     - tb_asg_ram (latency and hold), unit synthesis runs at the slow corner
   * - DR-10
     - The horizontal path at G = 2 needs about 12.5 ns for one group in one
       cycle.
     - medium
     - The Q reduction runs one group ahead of the Lr update and every
       reduction tree is pipelined.
     - Synthesis of asg_sgm at the slow corner (make synth-unit), tb_asg_sgm
       throughput at G = 2
   * - DR-11
     - The layout build's asg_cost is about 58,000 cells, over the size for a
       single layout run.
     - medium
     - No change to the sizes. The layout config states how the block is
       split.
     - make pnr, not run yet
   * - R2-1
     - A prefetch read still outstanding when the last B returns is answered
       after the next job starts, on the same ARID.
     - high
     - A job ends only once no read burst is outstanding, through the same
       drain as an abort, and every job end pulses job_clear.
     - TOP-QUE-01 and the bypass tests (no stray beat is allowed), asg_regs
       FSM in tb_asg_regs
   * - R2-2
     - A stray BID or a short read burst makes the drain wait for a response
       that never comes, so the job never ends.
     - high
     - The drain is bounded by 4096 cycles without a response, after which
       the engine records every job, acknowledges the abort and halts until
       reset.
     - tb_asg_regs, TOP-ERR-09 and TOP-ERR-10
   * - R2-3
     - A double error in a right-camera word damages the descriptors that
       other left pixels match against, and those pixels go unflagged.
     - high
     - Every left pixel whose costs read a damaged right descriptor for an
       in-range candidate is flagged.
     - TOP-ECC-13 to 15 (double flips in right-camera cache, census line and
       descriptor line words), tb_asg_cost
   * - R2-4
     - The confidence valid bit is taken before the median and can contradict
       the disparity written.
     - medium
     - The valid bit is formed from the median output.
     - tb_asg_post, the bypass tests (confidence plane bit-exact)
   * - R2-5
     - At G = 2 the Q reduction of group 0 needs a lane of group 1 of the
       previous pixel that is still being computed.
     - high
     - The boundary lane enters the reduction one cycle later, together with
       group 1 (see the asg_sgm note).
     - tb_asg_sgm at D = 2 LANES, TOP-BYP-01 to TOP-BYP-04 (D = 32)
   * - R2-6
     - A grid for H = 2048 needs a node at y = 2048, which signed 12.4 cannot
       hold.
     - medium
     - Heights above 2033 are refused.
     - TOP-REF-01 (H = 2034 refused), the model validation tests (2033 accepted)
