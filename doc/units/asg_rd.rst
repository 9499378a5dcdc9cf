asg_rd
======

asg_rd is the AXI4 read manager of the engine. It serves three clients, the
left image (ARID 0), the right image (ARID 1) and the warp grid (ARID 2). A
client asks for a byte range and gets back the bytes packed into 64-bit words
from bit 0, in request order. Requests of different clients, and the bursts of
one request, overlap freely: a client's next request is split while its
earlier bursts are in flight, and up to eight bursts are outstanding at a
time.

The unit is built from these modules:

- ``asg_rd_split`` (one per client) holds the client's current request and
  prepares its next burst in a candidate register.
- ``asg_rd`` arbitrates between the candidates, keeps the credits, drives AR,
  keeps one tracker FIFO of outstanding bursts per ID (``asg_fifo``) and
  classifies every R beat.
- ``asg_rd_align`` (one per client) turns the routed R beats into packed
  response words.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - job_stop, job_clear
     - in
     - 1, 1
     - stop issuing, return to idle
   * - m_axi_ar*, m_axi_r*
     - out, in
     - AXI4
     - read address and data channels, 64-bit data, 4-bit IDs
   * - s_req_c_valid, s_req_c_ready
     - in, out
     - 1, 1
     - request handshake of client c (l, r, g)
   * - s_req_c_addr, s_req_c_bytes
     - in
     - 32, 13
     - first byte and length (1 to 4096) of the request
   * - m_rsp_c_valid, m_rsp_c_data, m_rsp_c_last
     - out
     - 1, 64, 1
     - response word, no ready
   * - s_rsp_c_credit
     - in
     - 1
     - the client has freed one response word
   * - rd_idle
     - out
     - 1
     - no burst outstanding, no AR waiting and no pad beat owed
   * - rd_empty
     - out
     - 1
     - rd_idle, no request or burst held by a splitter, and every client's
       credit back at its buffer size, so no word is on its way to a client
       or held by one
   * - rd_resp, rd_bus_err, rd_prot_err
     - out
     - 1, 1, 1
     - one cycle per accepted R beat, and its class

The parameters L_WORDS, R_WORDS and G_WORDS give each client's response
buffer in words. Each must be at least 16.

Bursts
------

A request is split into INCR bursts of 8-byte beats. The first burst starts
at the beat that holds the first byte, and every burst ends at the first of
these points:

- 16 beats;
- the last beat of a 4 KiB page;
- the beat that holds the last byte of the request.

Bursts therefore cover exactly the beats that hold requested bytes, in
ascending order, and a request of 4096 bytes can take up to 257 beats in 18
bursts. The splitter needs one cycle to accept a request and then loads one
candidate per cycle, so a client with single-burst requests can issue a burst
every second cycle.

Credits and response words
--------------------------

Each client has a credit counter, set to its WORDS parameter after reset and
after job_clear, raised by one for every ``s_rsp_c_credit`` pulse and lowered
when a burst is loaded into the AR register. A burst is loaded only when the
credit covers every word it will produce, so the client buffer never
overflows and RREADY never waits for a client.

The credit a burst takes is exact. With o the byte offset of the request
start in its beat, the words produced by a burst of n beats are:

- n, for an aligned request (o = 0);
- n - 1 for the first burst of an unaligned request, because its first beat
  only fills the carry register;
- one more for the last burst when the last requested byte lies at or above
  offset o in its beat, because the last beat then completes two words.

Both corrections apply to a request with one burst. When the last burst has
16 beats and needs 17 words, and the client buffer is smaller than 17 words,
the splitter issues 15 beats and then the last beat as a burst of its own.
This happens only for the grid client (16 words), whose requests are aligned
in normal use.

Arbitration and AR
------------------

A client is eligible when its candidate is valid, its credit covers the
candidate and it has seen no early RLAST in the job. The arbiter grants round robin, starting after the client granted
last, and loads the AR register when it is empty or being accepted, fewer than
8 bursts are outstanding and job_stop is low. The outstanding count runs from
the load to the beat that retires the burst, so the AR register itself counts.
The AR payload is fixed apart from ID, address and length (SIZE 3, INCR,
CACHE 4'b0011, PROT 0, QOS 0, LOCK 0).

At the handshake, the burst's length, offset and its first, last and extra
flags are written to the tracker FIFO of its ID, one cycle later. A tracker is
8 entries deep, the outstanding limit.

Responses
---------

RREADY is a register loaded with ``rst_n``, so it rises at the first edge
with ``rst_n`` high and stays high. The R channel is registered at the input,
and the beat is classified in the next cycle against the head of its ID's
tracker. The first rule that matches decides, so a beat counts once:

.. list-table::
   :header-rows: 1

   * - Beat
     - Class
     - Effect
   * - RID above 2, or no burst of that ID in the tracker
     - protocol error
     - dropped, not counted toward any burst
   * - RRESP EXOKAY
     - protocol error
     - counted toward the oldest burst of the ID
   * - RLAST before the last beat
     - protocol error
     - retires the burst at that beat
   * - RLAST low on the last beat
     - protocol error
     - retires the burst at that beat
   * - RRESP SLVERR or DECERR
     - bus error
     - counted toward the burst
   * - anything else
     - normal
     - counted toward the burst

A beat that is not stray is delivered to its client whatever its class. The
event pulses come one cycle after classification, so ``rd_idle`` and the
pulse of the beat that retires the last burst rise together. The tracker
entry is written in the cycle after the AR handshake, so a beat taken at the
handshake edge, or a beat of a burst still waiting in the AR register, is
stray.

Padding
-------

A burst retired by an early RLAST still owes its client the beats it lost.
They are delivered as zero beats through the aligner, with the burst's own
flags, so the client gets every word it was credited for and ``rsp_last``
where it belongs. The credit accounting does not change.

Each client has a pad FIFO of tracker entries and a pad register that replays
the head entry as one zero beat per cycle. The entries are:

- the rest of the burst, pushed by the beat that carries the early RLAST;
- a whole burst of the same client whose first beat arrives while the client
  still owes pad beats, pushed by the beat that retires it.

The second kind exists because RREADY is never held low and there is no
buffer for real beats behind the padding. Such a burst is delivered as zero
words even where its beats were whole. Its beats are still classified and
counted as usual. A pad beat and a routed beat therefore never reach one
aligner in the same cycle.

After its first early RLAST a client gets no further burst in the job. Every
pad entry then belongs to a burst that was outstanding at that point, so a
pad FIFO of 8 entries cannot overflow. The request being split at that point
is left unfinished, as it would be by job_stop. ``rd_idle`` stays low until
every owed beat has been delivered, which takes at most one cycle per beat.

Realignment
-----------

The aligner keeps the upper seven bytes of the client's previous beat. For a
request at offset o, the word of beat k is bytes o to 7 of beat k - 1
followed by bytes 0 to o - 1 of beat k, and the extra word of the last beat
is bytes o to 7 of that beat alone. The beat flags come from the tracker head:
the first beat of the request produces no word when o is not 0, and the last
beat of the request sets ``rsp_last`` on its last word.

Words leave one per cycle from an output register. A beat that completes two
words is always followed by the first beat of a new request, which produces at
most one word, so a single pending register is enough. The bound checker
asserts that a third word is never due.

A beat accepted at edge t is classified in the cycle after t, its event
pulse and aligner input are registered at edge t + 1, and its word is on
``m_rsp_c_data`` from edge t + 2.

Timing
------

The AR outputs and RREADY come from registers, and the R inputs are
registered before any logic. ``rd_idle`` and the event pulses are registers as
well, so nothing reaches asg_regs through logic.
``rd_idle`` is loaded with the idle condition of the next state, so it
equals the idle condition of the current state in every cycle, as the bound
checker asserts. A flag that lagged by one cycle could read idle in the first
drain cycle after a last AR load, and the job would clear with that AR still
valid.

Each request ready is the AND of two registers of its splitter, a copy of
``rst_n`` from the edge before and the inverted busy flag. The ready must not
be gated by the ``rst_n`` port, because the port would then reach the fill
registers of both caches through logic of this unit. The unit layouts time
each unit on its own, so such a path between units would be timed by none.

The splitter keeps the beats left in the request and the beats left in the
page as counts. A burst takes one of four sizes (to the end of the page, the
15 beats of a trimmed burst, to the end of the request, or 16 beats), chosen
by compares on those counts alone. The next counts and the next address are
formed for each of the four sizes from the registers, and the chosen size only
selects among them. The address adds the size to the beat index inside the
page, and the page number takes its increment, formed beside it, when that
sum reaches the page end. No adder then waits for the size.

Synthesis of the unit alone (``make synth-unit UNIT=asg_rd``, slow corner, 40%
of the cycle taken by the port delays) gives the figures below. Both slacks
are explained in the synthesis notes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 10,891, of them 1,688 registers
   * - setup slack, estimate
     - +0.039 ns, from ``m_axi_arready`` to the empty flag (``empty_reg``)
   * - setup slack, plain netlist timing
     - +0.180 ns, from ``m_axi_arready`` to the empty flag

The splitter's own paths are no longer among the worst of the unit. The pad
FIFOs and pad registers account for about 2,400 cells and 300 flops.

Stripe passes
-------------

The unit is not cleared between the passes of a stripe job, while its
clients are. The write bursts of the pass before drain under the next pass,
and the read side has nothing outstanding at a changeover. The unit needs no
change for the addresses of a pass: a streamed row starts at any byte
(LEFT_ADDR + a bpp + y STRIDE), a fill row at ADDR + y STRIDE + 128c with
128c up to 3968, and a grid row at GRID_ADDR + a / 2 + j STRIDE. Requests
keep their length limits (a pass row is at most 2 MAX_WIDTH bytes, a strip
row 128 and a grid row 8 NX), and the splitter and the aligner take any
32-bit address with any offset and split at every 4 KiB boundary, as for any
job.

``rd_idle`` rises two cycles after the last R beat, while that beat is still
in the routed-beat register and the aligner, one or two cycles before it
reaches its client. A client cleared at ``rd_idle`` would drop the word, and
asg_rd, which keeps its credit count, would lose the credit for good, or the
word would land after the clear in the next pass's empty buffers. The
changeover therefore waits for ``rd_empty``, which adds two terms to the
condition of ``rd_idle``: no splitter holds a request or a burst candidate,
and every client's credit is back at its buffer size. Since a credit is
returned only after a word has left the client's landing buffer, no word of
the pass is then anywhere between the R channel and a client's RAM, and no
request of the pass can still be issued in the next one. ``rd_empty`` is
loaded from the next state like ``rd_idle``, with each splitter giving its
own next state. The drain at the end of a job still uses ``rd_idle``, so
jobs run in the same cycles as before.

A client may still raise a request after the flag rises only if it had one
waiting that asg_rd has not seen. The clients do not: the streamer and
asg_warp request their last row before they give their last pixel or
coordinate, a cache fill requests its rows back to back, and the next fill
needs three cycles after the last row of the one before, while asg_rd is
busy with that row for at least its latency and credit return. Every fill of
a pass is allocated at a lookup, before the pass's last pixel leaves the
cache, and a changeover comes only after that pixel has been accepted by
asg_wr, many rows of the pipeline later.

Stop, clear and reset
---------------------

While job_stop is high no burst is loaded. A burst already in the AR register
stays valid until it is accepted. job_clear empties the splitters, candidates,
trackers, pad FIFOs, aligners and the AR register and restores the credits, exactly as
reset does. The R input register and the event pulses are not cleared, so a
beat taken in the clear cycle is still classified, as stray, and counted.
ARVALID, RREADY and the request readies are low from the first edge with
``rst_n`` low. RREADY and the request readies are loaded from ``rst_n`` and
rise at the first edge with ``rst_n`` high, so a request offered in the first
cycle after reset is refused at that edge and taken at the next. The clients
take their reset from registers of asg_pwr, which release them at that same
edge, so in the engine no request waits for the ready.

Verification
------------

The bound checker (``asg_rd_sva``) asserts AR stability until ARREADY, the
fixed AR fields, ARLEN at most 15, aligned addresses, no 4 KiB crossing, no
new AR under job_stop, request readies low in the cycle after every reset
cycle, at most 8 bursts outstanding, that a granted burst is
covered by its client's credit, that no client holds more words than its
buffer, the request rules (1 to 4096 bytes, stable until ready), at most
one error class per beat, that a pad beat never meets a routed beat of its
client, that a client gets no burst after its first early RLAST, and that
``rd_empty`` implies ``rd_idle`` with every credit full and holds only while
no word is routed to, delivered to or held by a client.

The unit testbench (``dv/unit/asg_rd``) has a memory model with latency of 40
to 200 cycles, reordering and beat interleaving across IDs, random ARREADY
and R gaps, and injection of SLVERR, DECERR, EXOKAY, early and missing RLAST,
stray beats on unknown and idle IDs and late beats after a clear. Three
client models issue random requests (1 to 4096 bytes, any alignment, often
across a 4 KiB boundary) and directed corner requests, check every byte and
``rsp_last`` against the memory function, check each AR against their own
split of the requests, and return credits at random rates. The testbench
counts each class of the memory's beats and compares the counts with the
event pulses after every job. After every complete job, once the clients have
consumed every word, each credit must be back at its buffer size, so no burst
reserved a word it did not deliver, and ``rd_empty`` must be high. In every
cycle with ``rd_empty`` high no response word may reach a client, no client
may hold one and no splitter may hold a request or a burst, and the run must
see cycles with ``rd_idle`` high and ``rd_empty`` still low. A client stopped
by an early RLAST keeps its request, so those jobs do not end empty. Two runs
of five passes each clear only the client models between passes, once they
are done and ``rd_empty`` is high, and start the next pass at once. With the
wait on ``rd_idle`` instead, the second pass stalls on the credits that the
clear lost. Jobs cover clean traffic with fast and slow
credit, heavy back-pressure, errors, job_stop and job_clear in mid-traffic,
and reset in mid-traffic. After both resets every client offers a request in
the first cycle, and the testbench requires each request to be refused and
held at the first edge and taken at the second.

Two jobs inject early RLASTs, rarely and on 40% of the bursts with no R gaps.
The memory records every beat it did not send, and the clients expect zero
bytes there. Bytes of a client after its first early RLAST may also be zero,
for a burst padded whole. ``rsp_last`` is checked on every word. Once the unit
is idle, every request whose bursts were all issued must have returned all
its words, and each credit must be back at its buffer size. A job with missing
RLASTs only checks that those bursts are delivered whole. The testbench
requires that both kinds of pad entry occur.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - seeds 1 to 30 (Verilator)
     - pass, under one second each
   * - seeds 1 to 3 (four-state simulator)
     - pass
   * - line coverage of asg_rd, asg_rd_split, asg_rd_align (seed 1)
     - every line hit
   * - pad entries per run (seeds 1 to 30)
     - at least 16 burst tails and 10 whole bursts
   * - most bursts outstanding
     - 8
