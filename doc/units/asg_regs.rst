asg_regs
========

asg_regs is the APB4 completer of the engine and its job controller. It holds
the descriptor registers, validates a descriptor at SUBMIT, keeps the
four-entry job queue and the active parameter set, sequences each job
through start, drain and clear (a stripe job through its passes), and keeps
the completion FIFO, the interrupt and the event counters. It runs on the
free clock.

The unit is split into ``asg_regs`` (APB decode, registers, submit,
interrupt, counters), ``asg_regs_check`` (descriptor rules),
``asg_regs_queue`` (register FIFO used for the job queue and for the
completion records), ``asg_regs_count`` (next value of a 32-bit counter),
``asg_regs_job`` (job sequencer, pass changeover, abort, drain timeout and
halt) and ``asg_regs_pass`` (pass ports of the running pass and the geometry
of the next one).

APB access
----------

Every access completes in its access phase. ``s_apb_pready`` is a register
that is low after a reset edge and high from the first edge with ``rst_n``
high, so an access whose setup phase is sampled at that first edge completes
normally.

The address is decoded in the setup phase into registers, and the access
phase starts from them:

.. list-table::
   :header-rows: 1

   * - Register
     - Taken in the setup phase
   * - ``view_reg``
     - the addressed register as it stands in the setup phase, 0 outside the map
   * - ``select_reg``
     - one-hot write target, 0 for reads, read-only and unmapped addresses
   * - ``read_reg``
     - a read, cleared by the access phase
   * - ``error_reg``
     - pslverr of the transfer, cleared by the access phase
   * - ``pop_reg``
     - a COMPLETION read with the FIFO not empty

``s_apb_prdata`` is ``view_reg`` gated by ``read_reg`` and ``s_apb_pslverr``
is ``error_reg`` gated by ``s_apb_pready``, so both outputs come from
registers and are zero outside read accesses and outside error accesses.
``s_apb_pslverr`` is high in the access phase of an access to an address
outside the map (including addresses that are not word aligned) and of a
write to a read-only register. CMD is write-only and reads 0 without an
error. In the access phase only ``psel``, ``penable``, ``pwdata`` and
``pstrb`` come from the port.

Writes merge ``s_apb_pwdata`` into ``view_reg`` byte by byte under
``s_apb_pstrb``. The view still holds the written register in the access
phase, because only APB writes change the registers that take a merged value
and the access phase directly follows its setup phase. A CMD write acts only
when byte 0 is strobed. Back-to-back transfers need no care: an access phase
writes at its closing edge, which is the edge that opens the next setup
phase, so the next view already shows the write.

Reset leaves ``error_reg`` set. A transfer whose setup phase falls in reset
therefore waits one cycle for pready and then ends with pslverr and no
effect, and any transfer sampled after reset reloads the flag.

Submit
------

A SUBMIT is accepted when no REFUSE reason applies in that cycle:

- any descriptor rule fails (INVALID with the rule bits);
- the queue holds four jobs (QUEUE_FULL);
- unread records plus the running job plus queued jobs reach eight
  (COMPL_FULL);
- an abort is in progress, or is written in the same CMD write (ABORTING);
- the engine is halted (HALTED).

Every applicable bit is ORed into REFUSE. The SPECKLE fields (SPK_SIZE and
SPK_DIFF) have no rule and take every value. On acceptance the descriptor
registers, SPECKLE and STRIPE included, and the next tag are pushed into the
queue,
SUBMIT_TAG shows the tag with bit 8 set from the next cycle, and the tag
counter advances. A refusal only clears SUBMIT_TAG[8].

``asg_regs_check`` takes W up to 2048 without rectify and 2033 with it. For
W above MAX_WIDTH it also checks STRIPE with the descriptor's D, valid or
not, in units of 16 pixels: PASS at most MAX_WIDTH / 16, 16 MARGIN at least
D + 16, and PASS at least 2 MARGIN + 4, which is the inner-core rule
16 PASS - 32 MARGIN >= 64 without a signed difference. The stride rules take
the full W. A failed STRIPE rule sets REFUSE bit 23 alone, so a stripe job
with W over its limit shows both WIDTH and STRIPE when STRIPE is bad too.

The running job holds the engine from LOAD to CLEAR, and its completion entry
is reserved from acceptance, so an abort always finds room for every record
it must push.

In both FIFOs the free entry at the write pointer takes the push data in
every cycle that the FIFO is not full, and a push only moves the pointer. The
SUBMIT write therefore reaches the queue pointers but not the enables of the
stored descriptors. Neither FIFO is ever pushed while full, which the
checker and the proof both assert.

Job sequence
------------

.. list-table::
   :header-rows: 1

   * - State
     - Cycles
     - Action
   * - IDLE
     - any
     - loads the queue head when the queue is not empty, no abort is
       pending or written and the engine is not halted; otherwise flushes
       queued jobs during an abort or after a halt
   * - LOAD
     - 1
     - the head entry is in the active set (``par_*``); an abort written in
       this cycle goes to CLEAR without a start
   * - RUN
     - until the end of the pass
     - ``job_start`` in the first cycle; waits for ``wr_done`` in the last
       pass, ``wr_pass_done`` in any other, an error or an abort
   * - SEAM
     - until the reads are empty
     - waits for ``rd_empty`` and the next pass's geometry, bounded by the
       drain timeout
   * - SEAM_CLEAR
     - 1
     - ``unit_clear``, then the next pass is loaded into the pass ports
   * - SEAM_LOAD
     - 1
     - the next pass is on the pass ports, RUN follows with ``job_start``
   * - DRAIN
     - until idle
     - ``job_stop``; waits for ``rd_idle`` and ``wr_idle`` and for the end
       status, which an abort decides in its third cycle, bounded by the
       drain timeout
   * - CLEAR
     - 1
     - ``job_clear``, the record is pushed, back to IDLE

.. list-table::
   :header-rows: 1

   * - Output
     - High
   * - job_start
     - first RUN cycle of every pass (registered pulse)
   * - job_active
     - from the first job_start cycle to the job_clear cycle, both included
   * - job_stop
     - DRAIN and CLEAR (register)
   * - job_clear
     - CLEAR, one cycle (register)
   * - unit_clear
     - CLEAR and SEAM_CLEAR (register)
   * - halted
     - from the edge after the timeout until reset
   * - STATUS.RUNNING
     - LOAD to CLEAR

``job_stop``, ``job_clear`` and ``unit_clear`` are registers loaded from the
next state, so each equals the decode of the state in the table, cycle for
cycle, and the paths into asg_pwr and the units start at a flop.

A job is done only when ``wr_done`` has been seen and ``rd_idle`` and
``wr_idle`` are both high. ``wr_done`` moves the job from RUN to DRAIN with
its status still open, so an error response or an abort arriving before the
reads are idle still decides the status. The first end decides it: an error
(protocol error if both classes arrive in one cycle), then done. Later
responses are counted but keep the status.

An abort stops the job at once: RUN, SEAM, SEAM_CLEAR and SEAM_LOAD go to
DRAIN in the cycle after the access phase, so ``job_stop`` rises as before.
Its status follows the order in which the events met the AXI ports, with the
access phase of the ABORT (cycle A) taken after every response handshaken in
that cycle. asg_rd and asg_wr take each response into an input register and
classify it in the next cycle, so an error pulse and the rise of ``rd_idle``
reach asg_regs two cycles after the handshake, and ``wr_done``, behind asg_wr's
outstanding count and done register, three cycles after the last B response.
``abort_age_reg`` counts the cycles after A while the status is open, and
DRAIN decides:

- an error pulse in cycles A to A + 2 (a response at A or before) decides the
  error status and raises IRQ_STATUS.ERROR, in the same cycles as any first
  error; in RUN and the SEAM states an error pulse in A itself wins as before;
- the job is done in A + 1 or A + 2 when ``wr_done`` of the last pass and
  ``rd_idle`` are high, and in A + 3 when ``wr_done`` is high and ``rd_idle``
  was high in A + 2 (``reads_idle_reg``): its last B response and its last R
  beat met the ports in A or before. In DRAIN of a job already left by
  ``wr_done``, an abort in the cycle that finds both units idle is too late
  to change done;
- otherwise the job is aborted in A + 3, and an error pulse from A + 3 on
  (a response after A) is counted but raises no ERROR.

``wr_done`` counts for this only after a RUN cycle of the last pass
(``last_run_reg``), since in SEAM_LOAD and in the first RUN cycle of a pass it
may still be the flag of the pass before. A read is outstanding from the
cycle its AR is loaded, so an AR loaded in cycle A (ARVALID from A + 1) keeps
the job from being done. asg_rd pads bursts only after an early RLAST, which
is a protocol error, so a job that can end done has no padding and its last
R beat raises ``rd_idle`` exactly two cycles later. DRAIN goes to CLEAR only
with the status decided, so a job aborted with its units already idle is
recorded in A + 4 rather than A + 2, and its acknowledge comes two cycles
later; in every other job the cycles are unchanged. An abort in LOAD goes to
CLEAR as aborted at once, and a second abort changes nothing.

The abort request sets STATUS.ABORTING from the write. A running job goes to
DRAIN, and after its CLEAR the sequencer, back in IDLE, pushes one aborted
record per queued job, one per cycle in queue order. In the first IDLE cycle
with the queue empty, ABORTING falls and IRQ_STATUS.ABORT_DONE is set, so an
abort with nothing to do is acknowledged in the cycle after the write.

The drain timer counts DRAIN cycles with no ``rd_resp`` or ``wr_resp`` while
either manager still has a burst outstanding, and SEAM cycles with no
response while ``rd_empty`` is low, and restarts at every response. When it
reaches ``ASG_DRAIN_TIMEOUT`` (the 4,096th quiet cycle) the job goes to CLEAR
with its error status, or aborted if the status was still open (an abort
waiting for its decision included; an end decided in the timeout cycle itself
is kept), ``halted`` and IRQ_STATUS.HALT are set, and IDLE then flushes
the queue as for an abort. A pending abort is acknowledged there. Every later
SUBMIT is refused until reset.

Stripe passes
-------------

A job with W above MAX_WIDTH runs its passes from RUN through SEAM,
SEAM_CLEAR and SEAM_LOAD back to RUN, and only the last pass goes on to
DRAIN. A job that is not a stripe job has one pass that is also the last, so
it never enters SEAM and keeps the cycles it had before stripe mode.

- ``wr_pass_done`` of a pass that is not the last moves RUN to SEAM. The
  caches and the warp unit are cleared between passes and asg_rd is not, so
  SEAM waits for ``rd_empty`` (no burst outstanding and every client's credit
  back) rather than ``rd_idle``. Write bursts of the pass before go on under
  the next pass, and asg_wr is not cleared either.
- ``wr_done`` of a pass that is not the last is ignored. In the start cycle
  of a later pass both done flags are ignored, because asg_wr may still show
  the flags of the pass before in that cycle.
- An error or an abort in SEAM, SEAM_CLEAR or SEAM_LOAD goes to DRAIN, as in
  RUN. Write bursts of the pass before may still be outstanding there, so
  none of these states goes straight to CLEAR. No pass starts once
  ``job_stop`` is high.
- ``job_active`` stays high over the changeovers, so the clock enables stay
  on and ``unit_clear`` reaches every unit.

``asg_regs_pass`` holds the ports of the running pass in registers. At LOAD it
takes the first pass from the queue head, in the same edge as the active set.
For a job that is not a stripe job that is W on ``par_width``,
``par_src_width`` and ``par_core_width``, 0 on ``par_core_first``, ((W - 1)
bpp) >> 7 on ``par_strip_last`` and the descriptor's addresses, so every port
shows the value it had before stripe mode. For a stripe job the first pass is
[0, 16 PASS) with core [0, 16 PASS - 16 MARGIN).

The next pass is computed from the running one in five register stages,
with additions and compares only, and is ready five cycles after a pass is
loaded, long before the pass can end. SEAM also waits for that flag. From
the running core end c1:

- stage 1: core start c1, input start c1 - M, reach c1 - M + P (P and M in
  pixels);
- stage 2: the last pass when the reach is at least W, input end and core
  end W in the last pass, the reach and the reach - M otherwise;
- stage 3: the port values other than the addresses, pass width e - a, core
  columns and the strip column of e - 1, and the address offsets, a bpp for
  LEFT_ADDR and RIGHT_ADDR (0 with rectify), a / 2 for GRID_ADDR, 2 c0 for
  DISP_ADDR and c0 for CONF_ADDR;
- stage 4: the low 13 bits of each address plus its offset, with the carry;
- stage 5: the upper 19 bits of each address plus that carry.

A 32-bit sum behind the select of the offset took about 14 ns in synthesis,
against a clock of 10.4 ns, so the addresses take the two extra stages. The
edge after SEAM_CLEAR loads stages 3 and 5 into the pass ports. Columns are
12 bits wide, enough for 2048. A job has at most 32 passes. The last-pass
step of the interface's procedure, which moves the input start of a last pass
narrower than MIN_WIDTH, never applies to a descriptor that passes the STRIPE
rules and is not built.

The stripe logic is kept only in builds where some margin passes the STRIPE
rules, 16 MARGIN <= (MAX_WIDTH - 64) / 2 with D = min(MAX_DISP, 32). The
proof build (MAX_WIDTH 16) accepts no stripe job, and there the pass ports
are the single-pass values and SEAM is never entered.

Records and interrupt
---------------------

Records are 13 bits (tag, status, MEMERR) in an 8-entry FIFO. A COMPLETION
read with the FIFO not empty returns the head with bit 31 set and pops it.
MEMERR is set when an uncorrectable increment arrives from asg_pwr between
LOAD and CLEAR. asg_pwr registers every increment, so a read reaches
asg_regs one cycle after it completes in rcache, sgm and warp and two cycles
after in census, cost and post, whose counts are registered in the unit as
well. A done job still marks every read: each read feeds a pixel that must be
written, and CLEAR comes at least two cycles after the last B response
(``wr_done``, then DRAIN). A job that ends by an abort, an error or the
timeout can have reads in its last cycles that are counted but do not mark
its record.

IRQ_STATUS bits are set by a record push (COMPLETE), the abort acknowledge
(ABORT_DONE), the first error of a job (ERROR), any uncorrectable increment
(ECC) and the timeout (HALT). A set in the same cycle as a write-one-to-clear
wins. ``irq`` is registered from the OR over the bits of IRQ_STATUS AND IRQ_ENABLE.

Counters
--------

.. list-table::
   :header-rows: 1

   * - Counter
     - Increment per cycle
   * - CNT_DONE, CNT_ABORTED
     - record pushed with that status
   * - CNT_BUS_ERR, CNT_PROT_ERR
     - rd and wr pulses of that class, 0 to 2
   * - CNT_CYCLES
     - loaded in CLEAR with the RUN, SEAM and DRAIN cycles of the job
   * - CNT_SPECKLE
     - loaded in CLEAR with the ``wr_removed`` pulses of the job
   * - CNT_MISSES
     - ``cache_miss_l + cache_miss_r``
   * - ECC_CORR[k], ECC_UNCORR[k]
     - 5-bit increment of class k from asg_pwr

CNT_CYCLES therefore counts from the ``job_start`` cycle to the cycle before
``job_clear``, and a job aborted in LOAD records 0. The job count behind it
is held in ``asg_regs_job`` and cleared in IDLE. It uses the same
``asg_regs_count`` next-value logic as the event counters, with a 1-bit
increment, so it also has no carry chain past the low byte. CNT_CYCLES
changes only by the load in CLEAR, so every read returns the exact count of
the last job. CLEAR_COUNTERS zeroes
every counter, and an increment or load in the same cycle is lost.

In a stripe job CNT_CYCLES counts every pass and every changeover, and
CNT_MISSES takes the misses of every pass, as it counts in every cycle.

CNT_SPECKLE follows the same scheme. ``asg_regs_job`` counts the
``wr_removed`` pulses (removed pixels of the core columns accepted by
asg_wr) from LOAD to CLEAR in a second 1-bit count, cleared in
IDLE, and CLEAR loads the count with the pulse of that cycle added, so a
removed pixel that asg_wr takes in the CLEAR cycle of an aborted job still
counts. A done job has all its pulses before CLEAR, because asg_wr takes the
last pixel before its last write burst is issued, and the job ends only after
that burst's B response and the drain. Aborted and failed jobs
load the pulses they had. CLEAR_COUNTERS during a job zeroes the register but
not the job's count.

BUILD_SPK reads the ``SPK_ROWS`` parameter, which asg_regs only reports.

A counter shows every increment from the next cycle, as a plain adder would.
To keep the 32-bit carry chain off the clock, only the low byte adds the
increment. Each upper byte keeps its own value plus one and its all-ones flag
in registers, taken from the count one cycle earlier, and a carry out of the
low byte only selects them. A stale copy is never selected, because an
increment narrower than a byte cannot make the low byte carry in two cycles
in a row. The formal harness ``dv/formal/regs_count.sv`` proves the counter
equal to a plain 32-bit adder for each increment width used (1, 2 and 5
bits), across resets and clears. The 1-bit run covers the job cycle count,
whose clear is the IDLE state.

Assertions
----------

``dv/sva/asg_regs_sva.sv`` checks the APB handshake (pready low after a reset
edge and high otherwise, setup before access, stable address, pslverr only in
an access, prdata zero outside reads), that the queue and the completion FIFO
never overflow or underflow, that reserved entries never exceed eight, that
``job_clear`` is a one-cycle pulse inside ``job_stop`` with ``unit_clear``,
that no job is loaded while aborting or halted, and that the accepted jobs not
yet recorded are exactly the queued and the running ones, with records pushed
in tag order. It checks that every record pushed at ``job_clear`` has a
status, that an aborted record never follows an end that reached the ports
no later than the abort (an error pulse up to two cycles after the access
phase, or ``wr_done`` of the last pass with ``rd_idle`` under ``job_stop`` up
to two cycles after it, or ``wr_done`` three cycles after it with ``rd_idle``
one cycle earlier), and that a job with no such end, whose abort came more
than three cycles before its CLEAR, is aborted. Abort progress allows 10
cycles from idle units to the acknowledge. It also compares the job cycle count loaded into CNT_CYCLES at
``job_clear`` with its own count of ``job_active`` cycles, and the count
loaded into CNT_SPECKLE with its own count of ``wr_removed`` pulses, which
must only come while a job runs.

For passes it checks that every ``par_*`` port is stable from ``job_start``
to the next ``unit_clear``, that a pass after the first starts two cycles
after a ``unit_clear``, that no pass starts after ``job_stop``, that a
``unit_clear`` between passes finds ``rd_empty`` high in its cycle and the
next, and, at every
``job_start``, the pass against the pass procedure recomputed from W, PASS
and MARGIN: the first pass, each later pass starting its core where the pass
before ended it, the addresses, ``par_strip_last`` and ``par_src_width`` of
the pass, at most 32 passes, and a done job whose last core ends at W.

Verification
------------

``dv/unit/asg_regs`` drives the APB port and the unit reports directly, and
checks against expectations written in the testbench:

- accesses in the first cycle after reset (an ID read and a SUBMIT), a
  valid job right after reset, and a write begun in reset;
- back-to-back transfers: a read right after a write to the same register,
  strobed writes merged across consecutive accesses, errors between good
  transfers, two SUBMITs and a SUBMIT_TAG read, COMPLETION reads that pop
  in turn and an IRQ_STATUS clear between two reads;
- reset values of every register (BUILD_SPK at an SPK_ROWS of 20), pslverr
  and zero data for 16 unmapped or unaligned addresses, pslverr and no effect
  for writes to every read-only register, field masks of every read-write
  register, byte strobes and write-one-to-clear strobes;
- every refusal reason alone and combined, the boundaries that must pass,
  12-bit, rectify and grid stride rules;
- a full queue, the active set (SPK_SIZE and SPK_DIFF included) taken from
  the queue and not from later writes;
- the design-review case of seven unread records, a running job, a refused
  SUBMIT and an abort, and a second case of three records, a running job and
  four queued jobs aborted together, with every record read back in order;
- aborts when idle, while draining, after an error, with SUBMIT in the same
  write, and after ``wr_done`` with reads outstanding;
- the order of an abort against the end of the job: the unit reports are
  placed as a response at port cycle h would give them (an error pulse and
  ``rd_idle`` or ``wr_idle`` at h + 2, ``wr_done`` held from h + 3) and the
  ABORT access phase is swept from before to after h. Jobs ended by the last
  B response with no read outstanding, by a last R beat five cycles and one
  cycle after it and by a last B response three cycles after the last R beat
  are done from offset 0 and aborted before, with CNT_DONE and CNT_ABORTED;
  each error class on each manager decides the status, with IRQ_STATUS.ERROR
  in the third cycle, from offset 0 and is dropped before;
- bus and protocol errors, both in one cycle, errors after ``wr_done``;
- the drain timeout at exactly 4,096 quiet cycles, restarted by responses,
  the halt records and refusals, and a timeout after ``wr_done``;
- CNT_CYCLES against the testbench's own count, CNT_MISSES, all ECC
  counters and MEMERR with random increments, a read in the cycle of an
  increment and CLEAR_COUNTERS losing a same-cycle increment;
- CNT_SPECKLE after a done, an aborted and a failed job, with a pulse in the
  CLEAR cycle, after a job without pulses, across a CLEAR_COUNTERS in the job
  and with its load lost to a CLEAR_COUNTERS in the CLEAR cycle, and MEMERR
  and IRQ_STATUS.ECC from class 6 alone;
- the interrupt output against IRQ_ENABLE and write-one-to-clear;
- every STRIPE rule at its boundary (the smallest margin at the largest D,
  PASS one strip over MAX_WIDTH, an inner core of 64 and of 48 columns),
  STRIPE 0, STRIPE ignored at W = MAX_WIDTH, the rules taken with an invalid
  D, W of 2048 and 2049 in bypass and of 2033, 2034 and 2048 with rectify,
  the stride rules at the full W, and REFUSE bit 23 write-one-to-clear;
- the ports of every pass against the testbench's own run of the interface's
  pass procedure, for W = 1025, 1500 and 2048 at D = 128 and 32 (8-bit,
  12-bit and rectified, smallest and recommended margins), narrower passes,
  a job of 30 passes and jobs that are not stripe jobs, and addresses whose
  pass offsets carry out of bit 12 and on through the upper bits; the
  bench's procedure is itself checked against the passes tabled in the
  interface specification;
- a changeover whose reads end late (no ``unit_clear`` before ``rd_empty``,
  ``job_start`` two cycles after it), CNT_CYCLES over the passes;
- an abort, a bus error and a protocol error in each of SEAM, SEAM_CLEAR and
  SEAM_LOAD, an abort in the second pass, a bus error pulse in the first RUN
  cycle of the second pass (a response in SEAM_CLEAR, which ends the job),
  and a job queued behind a stripe job;
- an abort in each of SEAM, SEAM_CLEAR and SEAM_LOAD with an error pulse 0
  to 3 cycles after it (an error for 0 to 2, aborted for 3), and an abort in
  SEAM_LOAD of the last pass with ``wr_done`` of the pass before still high,
  which is aborted;
- the drain timeout in a changeover, at exactly 4,096 quiet cycles;
- CNT_MISSES and CNT_SPECKLE over three passes, with removed pixels in the
  changeovers;
- passes that end in the first cycle that takes their end, so that every
  changeover waits for the next pass to settle.

``dv/unit/asg_regs_w256`` runs the same testbench at MAX_WIDTH 256 and
MAX_DISP 64, where the passes are W = 300, 600 and 2048 at D = 64 and
D = 128 is refused.

Four hand-made faults in the RTL (the reservation limit, the timeout length,
the done transition and the aborted counter) were each caught by the
testbench or the checker.
