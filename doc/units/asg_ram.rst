asg_ram
=======

Every RAM of the engine is an ``asg_ram_1p`` (one port) or ``asg_ram_2p`` (one
write port, one read port). Both wrappers add a SECDED code to each word,
register the array output and decode in the following cycle, so every read
has a latency of two cycles. Below the wrapper sits either a flop array
with a clock gate per word (``asg_ram_flops``) or a tiling of IHP SG13G2 SRAM
macros (``asg_ram_macro_1p``, ``asg_ram_macro_2p``, with one macro type per
``asg_ram_macro_*_cell``). Simulation replaces both with the behavioural array
``asg_ram_array``, which carries the fault injection.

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
     - the unit's gated clock and synchronous reset
   * - en, we (1p)
     - in
     - 1
     - access this cycle, write when ``we`` is high
   * - addr (1p)
     - in
     - clog2(DEPTH)
     - word address
   * - wen, waddr (2p)
     - in
     - 1, clog2(DEPTH)
     - write request
   * - ren, raddr (2p)
     - in
     - 1, clog2(DEPTH)
     - read request
   * - wdata
     - in
     - WIDTH
     - data word, always written whole
   * - rdata
     - out
     - WIDTH
     - corrected read data, held until the next read completes
   * - rvalid
     - out
     - 1
     - one-cycle pulse, two cycles after the read request
   * - corr, uncorr
     - out
     - 1
     - SECDED outcome of the read, only high together with ``rvalid``

Read timing
-----------

A read requested at rising edge t is captured by the array (or macro) at t.
The wrapper registers the array output at t + 1 and decodes it
combinationally, so ``rdata``, ``rvalid``, ``corr`` and ``uncorr`` are valid
in the cycle after t + 1 and the consumer samples them at t + 2. Reads can be
issued every cycle. The output register loads only when a read completes, so
``rdata`` keeps the last read word while ``rvalid`` is low. Both wrappers
share this output stage, ``asg_ram_read``.

``corr`` and ``uncorr`` are gated with ``rvalid``, so a unit counts SECDED
events as ``rvalid & corr`` without further qualification.

The memory is selected only in a cycle with ``en`` (or ``wen``, ``ren``).
Each macro tile of a depth-tiled array is selected only when the address
falls into its rows.

Both flop arrays load zero for a read address at or above DEPTH, so a depth
that is not a power of two never gives an unknown word. ``asg_ram_array``
compares the address with DEPTH, and the read multiplexer of
``asg_ram_flops`` has an input for every address, with those from DEPTH up
tied to zero. The wrapper checkers assert that every selected address is in
range, so the zero word is never used.

Flop arrays
-----------

``asg_ram_flops`` clocks each word through its own ``asg_clock_gate``. The
gate's enable is the write decoded for that word (``en & we``, or ``wen``,
with the address equal to the word's), formed combinationally from the
request of the same cycle. The latch of the gate is open while the clock is
low and holds the enable through the high phase, so the word flops see one
edge in the cycle of their write and none otherwise, and they have no hold
multiplexer. The read register has a gate of its own, enabled by the read.
The write lands at the same edge as in ``asg_ram_array``, and a read of the
word written at that edge returns the old word in both.

The wrapper's clock is already the gated unit clock, so the word gates are a
second level of gating, as in the descriptor window of asg_cost. The decode
from the unit's registers to the latch has the whole cycle, like any flop
input. The clock gates are the only latches of the array.

At most one word is written per cycle, so even an array written in every
cycle clocks one word in place of DEPTH. Every flop-mapped array therefore
uses the gated form, and none keeps a plain flop array with hold
multiplexers. The form would only lose where every word is written in the
same cycle, which the wrappers never do. The gate of the read register saves
nothing on an array read in every cycle, but costs only one gate.

.. list-table::
   :header-rows: 1

   * - Array
     - Stored shape
     - Builds where it is flops
   * - census pixel lines, 6 per camera
     - 64 x 59
     - MAX_WIDTH 256
   * - warp grid ring
     - 51 x 72
     - MAX_WIDTH 256
   * - census pixel lines, 6 per camera
     - 4 x 59
     - proof build
   * - descriptor lines, left and right, 4 each
     - 16 x 119, 16 x 71
     - proof build
   * - path rows, 2 banks per path
     - 16 x 39
     - proof build
   * - median lines (two-port)
     - 16 x 47
     - proof build
   * - warp grid ring
     - 6 x 72
     - proof build

The builds with MAX_WIDTH 512 and 1024 keep every array in macros.

SECDED code
-----------

We use an extended Hamming code over the WIDTH data bits. The stored word is
``{check, data}``: data in bits WIDTH-1..0, then r Hamming bits and one
overall parity bit at the top. Data bit i takes the (i + 1)-th position of
1, 2, 3 ... that is not a power of two, and Hamming bit j covers every
position with bit j set. The decoder forms the syndrome and the overall
parity:

- parity odd, syndrome inside the code: one flip, corrected, ``corr``;
- parity even, syndrome non-zero: two flips, ``uncorr``, data passed as read;
- parity odd, syndrome past the last position: at least three flips, ``uncorr``.

.. list-table::
   :header-rows: 1

   * - Data bits
     - Check bits
   * - 12 to 26
     - 6
   * - 27 to 57
     - 7
   * - 58 to 120
     - 8
   * - 121 to 247
     - 9
   * - 248 to 502
     - 10

The check width comes from ``ASG_SECDED_CHECK_W`` in ``rtl/asg_secded.vh``.

Macro mapping
-------------

An array is built from flops (``asg_ram_flops``) when its stored size,
DEPTH times (WIDTH plus check bits), is at most 4,096 bits. Larger arrays go
to macros, unless ``ASG_BEHAVIOURAL_RAM`` is defined, in which case the
behavioural array with its injection hook is used for every size.

One-port arrays are tiled as follows:

- the stored word is cut into full 64-bit columns and one remainder column;
- 64-bit columns use ``RM_IHPSG13_1P_<D>x64`` with D the smallest of 256,
  512 and 1024 that holds DEPTH, or 1024 if none does;
- the remainder column uses the narrowest of 8, 16, 32 and 64 bits that
  holds it, at the same depth;
- both column kinds are stacked in depth until they cover DEPTH, and the
  upper address bits select the row of tiles.

The 2048-word one-port macro is not used. Its output comes 9.0 to 9.2 ns
after the clock at the slow corner (Liberty of the kit), against 7.3 to
7.5 ns for the 1024-word macro, and the row multiplexer and the setup of the
output register must fit in the rest of the 10.417 ns period. Two 1024-word
macros take 7% more area than one 2048-word macro.

Two-port arrays use ``RM_IHPSG13_2P`` macros with 32-bit full columns and a
remainder of 8 or 16 bits (16 at 1024 words, where the kit has no 8-bit
two-port macro), at depths of 256, 512 or 1024.

The shapes named by the units map as follows (one-port):

.. list-table::
   :header-rows: 1

   * - Data shape
     - Stored bits
     - Macros
   * - 2048 x 64 (cache data)
     - 72
     - 2 x 1024x64, 2 x 1024x8
   * - 1024 x 48 (pixel line)
     - 55
     - 1 x 1024x64
   * - 4096 x 64 (pixel lines)
     - 72
     - 4 x 1024x64, 4 x 1024x8
   * - 1024 x 124 (descriptor lines)
     - 133
     - 2 x 1024x64, 1 x 1024x8
   * - 4096 x 128 (path rows)
     - 137
     - 8 x 1024x64, 4 x 1024x16
   * - 4096 x 256 (path rows)
     - 266
     - 16 x 1024x64, 4 x 1024x16
   * - 512 x 32 (median lines)
     - 39
     - 1 x 512x64
   * - 195 x 64 (grid ring)
     - 72
     - 1 x 256x64, 1 x 256x8

Every macro has A_DLY tied to 1, its BIST port tied off (A_BIST_EN low) and
its bit mask all ones. The macro output is held by the macro between reads,
and the row of the last read is registered so that the tile multiplexer
selects the right held output. Macro outputs arrive late in the cycle (7 to
9.5 ns at the slow corner), which is why the wrapper registers them before
the decoder.

Note that the remainder column wastes bits when it falls just above a macro
width (39 stored bits take a 64-bit macro). We accepted this to keep the rule
to one remainder column.

Use from a unit
---------------

- A one-port RAM takes one read or one write per cycle. A unit that shares
  the port between requesters must arbitrate before the wrapper.
- A two-port RAM must never read and write the same address in one cycle.
  The read result for that case is not defined.
- The read pipeline is cleared by ``rst_n`` only. The wrappers of a
  pipeline unit take the unit's reset from asg_pwr, which is low, with the
  unit clock running, in the cycle after each ``job_clear``. A read issued in
  the ``job_clear`` cycle or the one before is therefore dropped at that
  edge, and no ``rvalid`` is left pending while the clock is off. asg_pwr
  counts no SECDED event that a wrapper decodes in its unit's reset cycle.

Fault injection
---------------

With ``ASG_BEHAVIOURAL_RAM`` the array has the simulation task
``arm_flip(addr, writes, mask)``, and each wrapper forwards it under the same
name. After ``writes`` further writes to ``addr`` the stored word is XORed
with ``mask``; 0 applies the mask at once. The mask covers the stored word, so
bits from WIDTH upward flip check bits. Only one flip can be armed per array,
and a new call replaces it.

A testbench calls it by path, for example
``tb.u_dut.u_sgm.u_rows.arm_flip(addr, 0, mask)``. Verilator 5.052 accepts
these calls, including through generate blocks, but it stopped with an
internal fault when the call sat in a task declared inside a generate block,
so testbenches call ``arm_flip`` directly. Without the define neither the
task nor its state exists, and the wrappers use ``asg_ram_flops`` or the
macros, which have no injection hook.

Assertions
----------

``dv/sva/asg_ram_1p_sva.sv`` binds a checker to each wrapper. It checks that
the request is known whenever the memory is selected, that addresses lie
inside DEPTH, that the two-port RAM never reads and writes one address in a
cycle, that ``rvalid`` follows every read by exactly two cycles and never
comes otherwise, that ``corr`` and ``uncorr`` come only with ``rvalid`` and
never together, and that ``rdata`` holds while ``rvalid`` is low.

``dv/sva/asg_idle_sva.sv`` binds a second checker to each wrapper, which
asserts that the select (``en``, or ``wen`` and ``ren``) is low whenever the
engine is idle. It samples on the free clock of ``asg_top``, because the
wrapper's own clock is stopped while the engine is idle. A third checker,
bound to each ``asg_ram_flops``, asserts in the same way that every word
clock enable and the read clock enable are low while idle.

Verification
------------

``dv/unit/asg_ram`` runs both wrappers at a flop size (64 x 32 one-port,
32 x 48 two-port) and at a macro size (2048 x 64 one-port, 512 x 124
two-port), with ``ASG_BEHAVIOURAL_RAM``. Each instance gets random traffic
checked against a reference array at the exact two-cycle latency, a check
that ``rdata`` holds between reads, a single flip of every stored bit of one
word, double flips on a grid of bit pairs (every fifth bit with every seventh
bit above it, 28 to 272 pairs depending on the width, covering data pairs,
data with check bits and check pairs) plus the parity bit with the lowest
check bit, and armed flips after the first and second following
write. The total counts of ``corr`` and ``uncorr`` pulses are compared with
the injected faults.

The same testbench also ran without the define against the PDK's functional
macro models (``FUNCTIONAL``), at 2048 x 64 and 512 x 124 and again at
4096 x 128 one-port and 3000 x 40 two-port, without the injection part. That
run is not part of the unit target, because it needs the PDK models.

The unit testbench also runs ``asg_ram_flops`` directly, beside an
``asg_ram_array`` on the same inputs, at four shapes: 64 x 59 and 51 x 72
used as one port (read or write in a cycle, one address), and 16 x 47 and
6 x 72 used as two ports. Each gets a fill and read-back, 4,000 cycles of
random traffic (for the two-port use, one cycle in five reads the address it
writes), six back-to-back writes to one word, a write and read of one word in
alternate cycles, the first and last word, reads of the addresses past DEPTH,
and idle cycles with the address and data buses moving. The two-port use
adds six cycles in a row that write and read one word, then single ones at
random addresses. The bench checks:

- ``rdata`` of both arrays against a model in every cycle after a read, the
  old word for a read of the word being written;
- every written word of ``asg_ram_flops`` against the model after each edge;
- the edges of each word clock against the writes of that word, and of the
  read clock against the reads.

TOP-RAM-01 runs a rectified and a bypass job on the proof build without
``ASG_BEHAVIOURAL_RAM``, with the PDK's functional macro models for the cache
banks, so that 28 of its 36 RAMs are gated flop arrays.
