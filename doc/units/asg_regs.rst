asg_regs
========

asg_regs is the APB4 completer of the engine and its job controller. It holds
the descriptor registers, validates a descriptor at SUBMIT, keeps the
four-entry job queue and the active parameter set, sequences each job
through start, drain and clear, and keeps the completion FIFO, the interrupt
and the event counters. It runs on the free clock.

The unit is split into ``asg_regs`` (APB decode, registers, submit,
interrupt, counters), ``asg_regs_check`` (descriptor rules),
``asg_regs_queue`` (register FIFO used for the job queue and for the
completion records), ``asg_regs_count`` (next value of a 32-bit counter) and
``asg_regs_job`` (job sequencer, abort, drain timeout and halt).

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
registers, SPECKLE included, and the next tag are pushed into the queue,
SUBMIT_TAG shows the tag with bit 8 set from the next cycle, and the tag
counter advances. A refusal only clears SUBMIT_TAG[8].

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
     - until the end
     - ``job_start`` in the first cycle; waits for ``wr_done``, an error or
       an abort
   * - DRAIN
     - until idle
     - ``job_stop``; waits for ``rd_idle`` and ``wr_idle``, bounded by the
       drain timeout
   * - CLEAR
     - 1
     - ``job_clear``, the record is pushed, back to IDLE

.. list-table::
   :header-rows: 1

   * - Output
     - High
   * - job_start
     - first RUN cycle (registered pulse)
   * - job_active
     - from the job_start cycle to the job_clear cycle, both included
   * - job_stop
     - DRAIN and CLEAR
   * - job_clear
     - CLEAR (one cycle)
   * - halted
     - from the edge after the timeout until reset
   * - STATUS.RUNNING
     - LOAD to CLEAR

A job is done only when ``wr_done`` has been seen and ``rd_idle`` and
``wr_idle`` are both high. ``wr_done`` moves the job from RUN to DRAIN with
its status still open, so an error response or an abort arriving before the
reads are idle still decides the status. The first end decides it: an error
(protocol error if both classes arrive in one cycle, and an error wins over
an abort written in the same cycle), then an abort, then done. Later
responses are counted but keep the status.

The abort request sets STATUS.ABORTING from the write. A running job goes to
DRAIN, and after its CLEAR the sequencer, back in IDLE, pushes one aborted
record per queued job, one per cycle in queue order. In the first IDLE cycle
with the queue empty, ABORTING falls and IRQ_STATUS.ABORT_DONE is set, so an
abort with nothing to do is acknowledged in the cycle after the write.

The drain timer counts DRAIN cycles with no ``rd_resp`` or ``wr_resp`` while
either manager still has a burst outstanding, and restarts at every
response. When it reaches ``ASG_DRAIN_TIMEOUT`` (the 4,096th quiet cycle)
the job goes to CLEAR with its error status, or aborted if the status was
still open, ``halted`` and IRQ_STATUS.HALT are set, and IDLE then flushes
the queue as for an abort. A pending abort is acknowledged there. Every later
SUBMIT is refused until reset.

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
wins. ``irq`` is the registered OR of IRQ_STATUS and IRQ_ENABLE.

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
     - loaded in CLEAR with the RUN and DRAIN cycles of the job
   * - CNT_SPECKLE
     - loaded in CLEAR with the ``spk_removed`` pulses of the job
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

CNT_SPECKLE follows the same scheme. ``asg_regs_job`` counts the
``spk_removed`` pulses from LOAD to CLEAR in a second 1-bit count, cleared in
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
``job_start`` never comes while a job is active, that ``job_clear`` is a
one-cycle pulse inside ``job_stop``, that no job is loaded while aborting or
halted, and that the accepted jobs not yet recorded are exactly the queued and
the running ones, with records pushed in tag order. It also compares the
job cycle count loaded into CNT_CYCLES at ``job_clear`` with its own count of
``job_active`` cycles, and the count loaded into CNT_SPECKLE with its own count
of ``spk_removed`` pulses, which must only come while a job runs.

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
- the interrupt output against IRQ_ENABLE and write-one-to-clear.

Four hand-made faults in the RTL (the reservation limit, the timeout length,
the done transition and the aborted counter) were each caught by the
testbench or the checker.
