asg_pwr
=======

asg_pwr runs on the free clock and drives one gated clock per unit through
``asg_clock_gate``. It gives every pipeline unit its reset from a register of
its own, and sums the SECDED events of the units into one increment per RAM
class for the ECC counters in asg_regs.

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
   * - warp_rst_n, rcache_l_rst_n, rcache_r_rst_n, census_l_rst_n,
       census_r_rst_n, cost_rst_n, sgm_rst_n, select_rst_n, post_rst_n,
       spk_rst_n
     - out
     - 1
     - reset of each pipeline unit instance and its RAM wrappers, from a
       register
   * - <unit>_corr_cnt, <unit>_uncorr_cnt
     - in
     - 4
     - reads of the unit's RAMs with that outcome, decoded in the previous
       cycle (registered in the unit)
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
     - ``!rst_n | unit_clear | in_reset | job_active``
   * - warp
     - ``!rst_n | unit_clear | in_reset | (job_active & par_rectify)``
   * - spk
     - ``!rst_n | unit_clear | in_reset | (job_active & (par_spk_size != 0))``
   * - rd
     - ``!rst_n | unit_clear | job_active | reset_tail_reg | halted``, or
       ``m_axi_rvalid`` in this cycle or one of the two before
   * - wr
     - the same with ``m_axi_bvalid``

``in_reset`` is high while the unit's reset register is low (for rcache and
census, while either instance's register is low), and ``reset_tail_reg``
marks the first cycle after reset.

Every enable is on while ``rst_n`` is low and in the ``unit_clear`` cycle,
so each gated unit sees its synchronous reset and clear. ``unit_clear``
pulses with every ``job_clear`` and between the passes of a stripe job, so
asg_rd and asg_wr see their ``job_clear`` too. A pipeline unit also runs in
the cycle after, when its reset register is low. ``job_active`` covers the
job from its first ``job_start`` to ``job_clear``, including the drain and
every changeover between passes, so asg_rd and asg_wr keep running until
every burst has been answered.

Outside a job asg_rd runs only in cycles with an R beat on the bus and in
the two cycles after, and asg_wr likewise with a B response. A manager takes
the response on the edge after the handshake, loads its event registers
(``rd_resp``, ``rd_bus_err``, ``rd_prot_err`` and their asg_wr peers) on the
next and clears them on the third, so every stray response is counted once
and no event register is left set on a stopped clock. Both managers also run
in the first cycle after reset, to raise their registered ready outputs, and
all the time while the engine is halted. asg_spk runs only in jobs with the
speckle filter on, and in a job with SPK_SIZE = 0 its clock stays off while
the stream passes through it. With the queue empty and no response on the
bus, every unit clock is off, except in the cycle after reset or a clear.

The enables are combinational from ``rst_n``, the job control registers of
asg_regs, the two AXI valids and registers of this unit, and the latch holds
them through the high phase. ``m_axi_rvalid`` and ``m_axi_bvalid`` each
reach only the OR of their enable and their tail register. An enable must
settle before the rising edge that closes the latch. One that arrives after
the falling edge, as the port inputs with their 40% input delay can, borrows
from the low phase, and timing reports such a path with zero slack.

Every unit runs on a gated clock while asg_regs runs on the free one, so
flops on both sides of one edge exchange data. We checked in Verilator 5.052,
with asg_pwr driving the gates from random enables, that a flop on a gated
clock samples a free-clock flop's value from before the edge, that the
reverse holds as well, and that a gated flop never moves while its enable is
low.

Unit resets
-----------

Each pipeline unit instance (warp, rcache L and R, census L and R, cost,
sgm, select, post, spk) takes its ``rst_n`` from its own register here,
loaded with ``rst_n && !unit_clear`` and reset by ``rst_n``. Its RAM wrappers
take the same reset. The register is low in the cycle after every cycle with
``rst_n`` low or ``unit_clear`` high, and the unit clock runs in that cycle,
so the unit sees a reset edge one cycle after the edge at which its
``job_clear`` port took ``unit_clear``. asg_regs, asg_rd and asg_wr, and the
registers here, take the port ``rst_n``.

No path from the ``rst_n`` port or the ``unit_clear`` decode reaches into a
pipeline unit. Each unit's reset tree starts from a flop at its boundary, and
the unit's layout times the tree from its ``rst_n`` port with the usual input
delay.

The unit reset never meets a ``job_start``. A job starts at least two cycles
after ``unit_clear`` (CLEAR, IDLE, LOAD, then the RUN cycle with
``job_start``), and a stripe pass three cycles after its SEAM_CLEAR (the
reset is low in SEAM_LOAD, and ``job_start`` comes with the first RUN cycle).
Reset clears the descriptor registers, so no job can start until they have
been written, long after the unit reset cycle.

The job state of a unit is already idle after its ``job_clear`` edge, so the
reset edge finds it idle. Only the RAM wrappers still move: a read issued in
the cycle before ``unit_clear`` is decoded in the reset cycle. Its word
reaches a unit in reset and is dropped at the reset edge, and its SECDED
outcome is counted by no class (ECC event sums below), as for a read issued
in the ``unit_clear`` cycle, which the reset edge cuts. A read decoded in the
``unit_clear`` cycle is counted once, in every class.

Because the pipeline units see the reset one edge after the port, ``rst_n``
must be low for at least two rising edges of ``clk`` while a job runs. With
one, the units run one more ordinary edge while asg_regs, asg_rd and asg_wr
are reset, and their requests, credits and events reach those units in the
first cycle after reset. TOP-RST-05 to 13 and TOP-STR-RST-03 hold ``rst_n``
low for exactly two edges at points of a running job, and the other tests
that reset in mid-traffic for three to six. TOP-APB-01 also resets for a
single cycle, with the engine idle.

Synthesis may join the ten registers, which are equal from reset on (see
``syn/README.rst``, Timing sign-off).

Signals from gated units
------------------------

asg_regs and asg_pwr run on the free clock and read registers of units whose
clock can stop. Each such signal is safe for the reason given here.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Why a stopped clock cannot leave it set or stale where it is read
   * - rd_resp, rd_bus_err, rd_prot_err
     - asg_rd
     - one-cycle pulses, and the clock runs two cycles past every R valid,
       so they are low again before it stops
   * - wr_resp, wr_bus_err, wr_prot_err
     - asg_wr
     - the same with every B valid
   * - rd_idle, rd_empty
     - asg_rd
     - set by reset and ``job_clear`` and left set by a stray beat. asg_regs
       reads them only in DRAIN and SEAM, when ``job_active`` runs the clock
   * - wr_idle
     - asg_wr
     - set by reset and ``job_clear``, read only in DRAIN
   * - wr_done, wr_pass_done
     - asg_wr
     - cleared by ``job_clear``, and rise only after a ``job_start``, inside
       ``job_active``
   * - wr_removed
     - asg_wr
     - cleared by ``job_clear``, and rises only for a pixel taken in a pass
   * - cache_miss_l, cache_miss_r
     - rcache
     - cleared by ``job_clear``, and the clock stops only after the unit
       reset edge
   * - rcache, sgm and warp counts
     - their units
     - registered with a reset and taken while the enable is high. The last
       edge before a stop is a unit reset edge, so they read 0 while stopped
   * - census, cost and post counts
     - their units
     - registered without a reset, taken only when the last edge loaded them
       outside the unit reset (``loaded_*_reg``)
   * - spk counts
     - asg_spk
     - registered with a reset, taken as census, cost and post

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

Every unit registers its counts on its own clock. rcache, sgm and warp reset
those registers with the unit, and their counts are taken while the unit
enable is high. Census, cost, post and spk load theirs on every edge, the
``job_clear`` edge included, census, cost and post without a reset. Their
counts are taken when a copy of the enable from the previous cycle
(``loaded_census_reg``, ``loaded_cost_reg``, ``loaded_post_reg``,
``loaded_spk_reg``) shows that the last edge loaded them outside the unit
reset. The copies reset to 0, so unit registers without a reset are never
taken in the first cycle after reset.

A read decoded in the ``unit_clear`` cycle is counted once, in the cycle
after for rcache, sgm and warp and two cycles after for the others. A read
decoded in the unit reset cycle that follows is counted by no class: the
registers of rcache, sgm, warp and spk are reset at that edge, and
``loaded_*_reg`` drops the others. The same holds between two passes.

Every class sum is registered here before it leaves for asg_regs, so no unit
count reaches the 32-bit counter adds in the cycle it leaves its unit.
``dv/sva/asg_ecc_sva.sv`` checks the census, cost and post increments
against the decoded events two cycles before. asg_spk must follow the same
rule: its count outputs come from registers loaded on every edge of its
clock.

Assertions
----------

``dv/sva/asg_pwr_sva.sv`` checks that every enable is on in reset, in the
``unit_clear`` cycle and in the unit reset cycle after it, that the rd and wr
enables stay on for two cycles after each ``m_axi_rvalid`` and
``m_axi_bvalid``, and that outside these cycles with ``job_active`` low every
unit enable is off, except the rd and wr enables in the first cycle after
reset or while halted. The spk enable is checked to be off outside the clear
and reset cycles whenever SPK_SIZE is 0, and on in every job cycle
otherwise. A second checker in the same file, bound to asg_top, checks at the
reset pin of each pipeline unit that it equals ``rst_n && !unit_clear`` of
the cycle before, that the unit's clock enable is on while it is low, and
that it is high in every ``job_start`` cycle.

``dv/sva/asg_idle_sva.sv`` checks the same enables at the level of the
engine. Whenever the queue is empty, no job runs and ``job_clear`` is low, it
asserts that the enables are off, with the same exceptions for asg_rd and
asg_wr, for the first cycle after reset and for the cycle after
``job_clear``, and that every RAM wrapper has its select low, that cycle
included. The RAM select summary of asg_spk (``ram_busy``) is checked there as
well. The top-level verification plan describes it under Idle checker.

Testbench
---------

The unit testbench (``dv/unit/asg_pwr``) drives the job control inputs the
way asg_regs does: jobs of one to three passes with ``unit_clear`` between
the passes and in the ``job_clear`` cycle, a clear with ``job_active`` low
(an abort in LOAD), halts, and resets of two to four cycles in and between
jobs. R and B valids arrive in and outside jobs, and every unit offers a
random SECDED count in every cycle. A model written from the tables above
gives, cycle by cycle, the ten unit resets, the enable of every gated clock
(compared in the clock's high phase) and both increment outputs. The run
fails unless it held census, cost, post or spk counts in at least 50 unit
reset cycles, where no class may take them. Each seed runs about 17,000
cycles in under a second.
