asg_pwr
=======

asg_pwr runs on the free clock and drives one gated clock per unit through
``asg_clock_gate``. It also sums the SECDED events of the units into one
increment per RAM class for the ECC counters in asg_regs.

``asg_clock_gate`` is a latch that is transparent while ``clk`` is low,
followed by an AND with ``clk``. It is the only intended latch of the design,
and its Verilator LATCH warning is waived in that file alone. The same gate
also clocks the window and vertical-sum registers of asg_cost and each word
of the flop arrays in the RAM wrappers (asg_ram), below the unit clocks.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk, rst_n
     - in
     - 1
     - free clock and synchronous reset
   * - job_active, unit_clear, halted
     - in
     - 1
     - job control from asg_regs
   * - par_rectify
     - in
     - 1
     - active rectify bit, enables asg_warp
   * - par_spk_size
     - in
     - 8
     - active SPK_SIZE, enables asg_spk when not 0
   * - m_axi_rvalid, m_axi_bvalid
     - in
     - 1
     - AXI response valids from the top ports
   * - gclk_rd, gclk_warp, gclk_rcache_l, gclk_rcache_r, gclk_census,
       gclk_cost, gclk_sgm, gclk_select, gclk_post, gclk_spk, gclk_wr
     - out
     - 1
     - unit clocks (gclk_census drives both census instances)
   * - <unit>_corr_cnt, <unit>_uncorr_cnt
     - in
     - 4
     - reads of the unit's RAMs with that outcome, completing this cycle
       (rcache, sgm, warp) or in the previous one (census, cost, post, spk)
   * - ecc_corr_inc, ecc_uncorr_inc
     - out
     - 7 x 5
     - increments per RAM class, class k in bits 5k+4..5k

Clock enables
-------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Enable
   * - rcache L and R, census, cost, sgm, select, post
     - ``!rst_n | unit_clear | job_active``
   * - warp
     - ``!rst_n | unit_clear | (job_active & par_rectify)``
   * - spk
     - ``!rst_n | unit_clear | (job_active & (par_spk_size != 0))``
   * - rd
     - as the first row, or ``halted``, or ``m_axi_rvalid`` in this cycle or
       one of the two before
   * - wr
     - the same with ``m_axi_bvalid``

Every enable is on while ``rst_n`` is low and in the ``unit_clear`` cycle,
so each gated unit sees its synchronous reset and clear. ``unit_clear``
pulses with every ``job_clear`` and between the passes of a stripe job, so
asg_rd and asg_wr see their ``job_clear`` too. ``job_active`` covers the job
from its first ``job_start`` to ``job_clear``, including the drain and every
changeover between passes, so asg_rd and asg_wr keep running until every
burst has been answered.

Outside a job asg_rd runs only in cycles with an R beat on the bus and in the
two cycles after, and asg_wr likewise with a B response. A manager takes the
response on the edge after the handshake, loads its event registers
(``rd_resp``, ``rd_bus_err``, ``rd_prot_err`` and their asg_wr peers) on the
next and clears them on the third, so every stray response is counted once and
no event register is left set on a stopped clock. Both run all the time while
the engine is halted. asg_spk runs only in jobs with the speckle filter on,
and in a job with SPK_SIZE = 0 its clock stays off while the stream passes
through it. With the queue empty and no response on the bus, every unit clock
is off.

The enables are combinational from ``rst_n``, the job control registers of
asg_regs, the two AXI valids and their tail registers, and the latch holds
them through the high phase. ``m_axi_rvalid`` and ``m_axi_bvalid`` each reach
only the OR of their enable and their tail register. An enable must settle
before the rising edge that closes the latch. One that arrives after the
falling edge, as the port inputs with their 40% input delay can, borrows from
the low phase, and timing reports such a path with zero slack.

Every unit runs on a gated clock while asg_regs runs on the free one, so
flops on both sides of one edge exchange data. We checked in Verilator 5.052,
with asg_pwr driving the gates from random enables, that a flop on a gated
clock samples a free-clock flop's value from before the edge, that the
reverse holds as well, and that a gated flop never moves while its enable is
low.

ECC event sums
--------------

.. list-table::
   :header-rows: 1

   * - Class
     - Units
   * - 0 cache data
     - rcache L + rcache R
   * - 1 pixel lines
     - census L + census R
   * - 2 descriptor lines
     - cost
   * - 3 path rows
     - sgm
   * - 4 grid rows
     - warp
   * - 5 median lines
     - post
   * - 6 speckle filter
     - spk

A unit's count is taken only in a cycle whose edge reaches the unit (its
enable is high). A stopped unit keeps its RAM outputs, and its ``rvalid``
would otherwise be counted every cycle. Every class sum is registered here
before it leaves for asg_regs, so no unit count reaches the 32-bit counter
adds in the cycle it leaves its unit. The ECC counters and the MEMERR flag
therefore follow a read of rcache, sgm or warp by one cycle.

Census, cost, post and spk register their counts themselves, on their own
clock, and load them on every edge, the ``job_clear`` cycle included. Their
counts are gated by a copy of the unit enable from the previous cycle
(``loaded_census_reg``, ``loaded_cost_reg``, ``loaded_post_reg``,
``loaded_spk_reg``), which is high exactly when the unit registers were
loaded by the last edge, and then registered like the other classes. They
reach the counters two cycles after the read, and a read that completes in the
``job_clear`` cycle is counted once. The copies reset to 0, so unit registers
without a reset are never taken in the first cycle after reset.
``dv/sva/asg_ecc_sva.sv`` checks the census, cost and post increments against
the decoded events two cycles before. asg_spk must follow the same rule: its
count outputs come from registers loaded on every edge of its clock. The
``unit_clear`` cycle between two passes is counted the same way.

Assertions
----------

``dv/sva/asg_pwr_sva.sv`` checks that every enable is on in reset and in the
``unit_clear`` cycle, that the rd and wr enables stay on for two cycles after
each ``m_axi_rvalid`` and ``m_axi_bvalid``, and that outside reset and clear
with ``job_active`` low every unit enable is off, except the rd enable while
``m_axi_rvalid`` is high, in the two cycles after or while the engine is
halted, and the wr enable likewise with ``m_axi_bvalid``. The spk enable is
checked to be off outside the clear cycle whenever SPK_SIZE is 0, and on in
every job cycle otherwise.

``dv/sva/asg_idle_sva.sv`` checks the same enables at the level of the
engine. Whenever the queue is empty, no job runs and ``job_clear`` is low, it
asserts that the enables are off, with the same exceptions for asg_rd and
asg_wr and for the first cycle after reset, and that every RAM wrapper has
its select low. The RAM select summary of asg_spk (``ram_busy``) is checked
there as well. The top-level verification plan describes it under Idle
checker.
