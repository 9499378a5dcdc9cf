asg_wr
======

asg_wr is the AXI4 write manager. It takes one output pixel per transfer, in
raster order, and writes the 16-bit disparity to the disparity plane (AWID 0)
and the confidence byte to the confidence plane (AWID 1). Each plane has its
own packer, which assembles strobed 64-bit beats and closes bursts inside one
row. A burst is offered on AW only when all its beats are buffered, so W never
waits for the pixel stream, and up to eight writes are outstanding.

In a stripe job every pass is a job of its own for the unit, except that the
unit is not cleared between passes. It writes only the core columns of each
pass row, at the full planes' addresses, while the bursts of the pass before
drain.

The unit is built from ``asg_wr`` (pixel counters, AW arbitration, W channel,
B tracking, status) and two instances of ``asg_wr_pack``, with ``asg_fifo``
buffers.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - job_start, job_stop, job_clear
     - in
     - 1, 1, 1
     - load the plane geometry, stop issuing AW, return to idle
   * - par_disp_addr, par_conf_addr
     - in
     - 32, 32
     - plane base addresses, disparity base even
   * - par_disp_stride, par_conf_stride
     - in
     - 16, 16
     - row pitch in bytes, disparity pitch even
   * - par_width, par_height
     - in
     - 16, 16
     - size of the pass (of the image in a job that is not a stripe job)
   * - par_core_first, par_core_width
     - in
     - 11, 16
     - pixels dropped at the start of each row, pixels written per row
       (0 and par_width outside stripe mode)
   * - s_out_valid, s_out_ready
     - in, out
     - 1, 1
     - pixel handshake
   * - s_out_disp, s_out_conf, s_out_eol, s_out_eof
     - in
     - 16, 8, 1, 1
     - pixel and markers
   * - m_axi_aw*, m_axi_w*, m_axi_b*
     - out, out, in
     - AXI4
     - write channels, 64-bit data, 4-bit IDs
   * - wr_done
     - out
     - 1
     - every byte of both planes written and answered OKAY, until job_clear
       or the next job_start
   * - wr_pass_done
     - out
     - 1
     - every pixel of the pass accepted and no burst of an earlier pass
       waiting for AW, low from the cycle after job_start
   * - wr_idle
     - out
     - 1
     - no write outstanding and no W beat due
   * - wr_resp, wr_bus_err, wr_prot_err
     - out
     - 1, 1, 1
     - one cycle per accepted B response, and its class
   * - wr_removed
     - out
     - 1
     - one cycle per accepted core pixel with disparity 0xFFFF and VALID set

The unit counts x and y from par_width and par_height. The markers are not
used by the logic, and the bound checker compares them with its own count.
The plane addresses are those of the first core pixel of row 0, and the
strides are those of the full planes.

Packing
-------

At job_start each packer loads its row address with the plane base. A pixel
goes to the byte lane given by its address (2x bytes into the row for the
disparity, x for the confidence) and sets the strobes of its bytes. A beat is
complete when its last lane is filled or at the end of the row, so the first
and last beats of a row carry only the row's bytes. A burst is closed after
the beat that is:

- its 16th beat;
- the last beat of a 4 KiB page;
- the last beat of the row.

At the end of a row the packer adds the stride to its row address and starts
the next beat at the new address. When the stride equals the row length and
rows are not beat aligned, the next row starts inside the beat just written,
so two bursts can start at the same address with disjoint strobes. Byte
addresses still ascend, and every byte of a plane is written exactly once.

A complete beat goes to the plane's beat buffer (32 beats, two full bursts)
in the cycle it completes, and a closed burst's address and length go to the
plane's burst buffer (8 entries) in the same cycle. ``s_out_ready`` is high
while the job runs and no buffer is full, because one pixel can complete at
most one beat and one burst of each plane.

AW, W and B
-----------

When both planes have a closed burst waiting, AW alternates between them.
The AW register is loaded when it is empty or being accepted, fewer than 8
writes are outstanding and job_stop is low. The outstanding count runs from
that load to the B response. Each plane's bursts leave in address order,
because its burst buffer is a FIFO.

The AW handshake pushes the plane and length into an order FIFO (8 entries).
The W channel pops it in the next cycle, so no W beat precedes its AW, and
sends the burst's beats from the plane's beat buffer through the W output
register, with WLAST on the last. At the last beat the next burst is popped,
so bursts follow each other without a gap.

BREADY is ``rst_n``. The B channel is registered at the input and classified
in the next cycle. Each ID has a count of bursts whose AW was accepted and
whose B has not returned, raised in the cycle after the AW handshake. The
first rule that matches decides:

.. list-table::
   :header-rows: 1

   * - Response
     - Class
     - Effect
   * - BID above 1, or a count of zero for that ID
     - protocol error
     - dropped
   * - BRESP EXOKAY
     - protocol error
     - retires the oldest write of the ID
   * - BRESP SLVERR or DECERR
     - bus error
     - retires the oldest write of the ID
   * - OKAY
     - normal
     - retires the oldest write of the ID

The event pulses come one cycle after classification.

Done, stop, clear and reset
---------------------------

``wr_done`` is registered and rises when the last pixel has been accepted,
both burst buffers are empty, no AW or W beat is left, no write is
outstanding and no response of the job was an error. It stays high until
job_clear. An error response holds it low for the rest of the job, because
such a job ends with an error status and never as done.

While job_stop is high no AW is loaded, but an AW already valid stays valid
until accepted and the W beats of every accepted AW are sent. ``wr_idle``
then rises when the last B returns. job_clear empties the packers, buffers,
AW and W registers and counts, exactly as reset does. The B input register
and the event pulses are not cleared, so a response taken in the clear cycle
is classified, as stray, and counted. While rst_n is low, AWVALID, WVALID
and BREADY are low.

Passes
------

At job_start the unit loads the first and last core column of the pass into
registers. A pixel outside them is accepted as usual and dropped, so the
packers see a job of par_core_width pixels per row whose rows start at the
plane address plus a stride. The core test uses those registers and the
pixel counter only, which keeps the input valid one gate from the packers.

A packer closes its last beat and burst with the last core pixel of the pass,
and every buffered beat and burst holds its own data, strobes, address and
length. From then on nothing of the pass reads its parameters, so asg_regs
can load the next pass and start it while the bursts of the pass before are
still buffered, on AW or outstanding.

Both planes must keep pass order, but their bursts sit in separate FIFOs. Each
burst entry therefore carries the parity of its pass (``pass_tag_reg``, which
flips at every job_start but the first after a clear). AW takes only bursts
whose tag equals ``aw_tag_reg``, and once no head carries that tag while the
packers are in a later pass, ``aw_tag_reg`` follows the packers. This costs
one idle AW cycle per pass and never applies to a job that is not a stripe
job, whose tags stay zero. ``wr_pass_done`` rises two cycles after the last
pixel of the pass, or later if a burst of the pass before still waits for AW,
so at most two passes share the FIFOs and one tag bit tells them apart. With
at least eight rows per pass that wait never happens, because eight bursts of
a plane fill its burst FIFO.

The seam between two passes can fall inside a beat. The pass before writes
that beat with the strobes of its last core pixels and the next pass with
those of its first, in a later burst, so byte addresses still ascend within
each pass and every byte is written once.

``wr_done`` is not cleared by job_start, so it can be high between passes,
but it falls in the cycle after a job_start and is only meaningful after the
last pass. An error response in any pass holds it low for the rest of the
job. ``wr_removed`` is registered from the accepted core pixel, so removed
pixels of the margins are not counted.

Rates
-----

At two cycles per pixel the planes need 3 bytes every 2 cycles, 0.19 beats
per cycle, well below what W carries at 25% back-pressure. A 64-pixel row
takes 2 to 5 bursts per 128 cycles, and 8 writes in flight at about 120
cycles of round trip carry about 8 bursts per 128 cycles. The beat buffers
hold two bursts per plane, so a full burst can wait for AW while the next one
fills, and they absorb input at one pixel per cycle. We measured no input
stall in the unit testbench at two cycles per pixel, 100-cycle B latency and
25% AW and W back-pressure, at widths 64 and 640.

Timing
------

The AW and W outputs come from registers (the valids gated by rst_n), BREADY
is rst_n, and the B inputs are registered before any logic. ``wr_idle``,
``wr_done`` and the event pulses are registers, so nothing reaches asg_regs
through logic. ``wr_idle`` is loaded with the idle condition of the next
state and so equals that of the current state in every cycle, which the
bound checker and the proof assert. A flag one cycle late could read idle in
the first drain cycle after a last AW load and let the job clear with that
AW still valid.

The packer forms the next row address a cycle ahead, so the pixel path holds
no wide add. It takes the stride into a register at job_start, so that add
starts from registers of the unit and not from the parameter ports.

Synthesis of the unit alone (``make synth-unit UNIT=asg_wr``, slow corner,
40% of the cycle taken by the port delays) gives the figures below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 26,763, of them 5,917 registers, most in the two beat buffers
   * - setup slack, estimate
     - +0.068 ns, from ``job_clear`` to the row address of the confidence
       packer
   * - setup slack, plain netlist timing
     - +0.362 ns, from ``s_out_valid`` to a burst buffer entry

The layout build (``make pnr-unit UNIT=asg_wr``, MAX_WIDTH 256) gives:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 26,741
   * - open nets, router DRC violations
     - 0, 0
   * - worst setup slack, slow and fast corner
     - +2.042 ns, +4.403 ns
   * - worst hold slack, slow and fast corner
     - +0.821 ns, +0.397 ns
   * - routed netlist against the RTL
     - equal

Verification
------------

The bound checker (``asg_wr_sva``) asserts AW and W stability until ready,
the fixed AW fields, AWLEN at most 15, aligned addresses, no 4 KiB crossing,
no new AW under job_stop, at most 8 writes outstanding, WLAST exactly on beat
AWLEN + 1 of the burst at the head of the AW order, one contiguous strobe run
per beat starting at the next byte due in its plane, bursts cut short only at
a row or page end, non-decreasing AW addresses per plane, all rows written at
wr_done, the input markers against its own count, and at most one error class
per response. Over the passes of a job it keeps the geometry of every pass
started since the clear and follows each plane with two cursors, one moved by
AW and one by W, so every AW must start at the beat of the next byte due and
stay in its row (``a_aw_order``), every W beat must continue the bytes due
(``a_beat_order``), and a burst of a pass must not go out while the other
plane still has a burst of the pass before (``a_aw_pass_order``). The bytes
due are kept per plane, because the two output planes may share addresses,
and row and burst ends are formed in 33 bits, because a plane may end at
0xFFFFFFFF. The n-th W beat of a plane must carry the strobes and bytes of
the n-th beat its packer pushed, with WLAST on the last beat of its burst
(``a_fifo_beat``), each AW the plane's next pushed burst (``a_fifo_aw``), and
the W loader must never take a beat from an empty buffer
(``a_no_empty_pop``).
``wr_pass_done`` must be low after job_start, high two cycles after the last
pixel of a pass unless a burst of the pass before still waits, and held until
the next job_start or job_clear. ``wr_removed`` must follow every accepted
core pixel with disparity 0xFFFF and VALID set, and no other.

The same order is proved at the proof build, for one pass by the ``share``
runs and over passes with free geometry by ``pass_pack``, ``pass_order`` and
``pass_bus`` (``make formal``, see Formal proofs, Passes of asg_wr).

The unit testbench (``dv/unit/asg_wr``) has a byte memory that counts writes
per byte, latency of 40 to 200 cycles, reordering across IDs, random AWREADY,
WREADY and B gaps, and injection of SLVERR, DECERR, EXOKAY, stray B on unknown
and idle IDs and late B after a clear. Jobs use random widths (64 to 1024),
strides with and without slack, and bases at any alignment and just below a
4 KiB boundary, with pixels every two cycles, every cycle or at random gaps.
After every complete job each plane byte must have been written once with its
value and no other byte written.

Stripe jobs cut a plane of 100 to 2048 pixels into two to six passes, at
random columns or at multiples of 16, with random margins of up to 40 pixels
on either side and passes of at most 1024 pixels. Strides are odd or equal to
the row and bases at any alignment, so seams fall inside beats. The
parameters change to random values after ``wr_pass_done`` and the next pass
starts 2 to 41 cycles later, often after 2, while bursts of the pass before
are buffered or outstanding (with slow responses of 300 to 400 cycles in
some jobs). Besides the byte check, the testbench checks that the bytes of
each plane were written in W beats of non-decreasing number in pass order and
raster order within a pass, that ``wr_pass_done`` comes only with every pixel
of the pass sent and no burst of an older pass buffered, and that the count of
``wr_removed`` pulses equals the removed pixels sent in the cores (10% of the
pixels in stripe jobs, and 5% 0xFFFF with random confidence in all jobs). ``wr_done`` must rise only after the last B,
stay high until job_clear and stay low in stopped and failed jobs. Event
counts are compared with the memory's classification after every job. Jobs
also cover job_stop with closed bursts still buffered, job_clear with
responses outstanding, reset in mid-traffic, and job_start in the first cycle
after reset.

Write errors over passes are covered by two-pass stripe jobs. The responses
of the first pass are held after its ``wr_pass_done``, and one of them is sent
as SLVERR, DECERR or EXOKAY at a set distance from the start of the second
pass, from 52 cycles before it to 4 cycles after it. The sweep includes the
response that is classified in the cycle of the second ``job_start``.
``wr_done`` must stay low from the first pass's end until job_clear, with
every write answered for 50 cycles before the clear.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - seeds 1 to 20
     - pass, under six seconds each
   * - stripe cases over seeds 1 to 20
     - 909 seams inside a beat, 365 passes started with bursts of the pass
       before buffered, 940 with writes outstanding
   * - line coverage of asg_wr, asg_wr_pack (seed 1)
     - every line hit
   * - input stall at two cycles per pixel, 100-cycle latency
     - 0 cycles at widths 64 and 640
   * - most writes outstanding
     - 8
