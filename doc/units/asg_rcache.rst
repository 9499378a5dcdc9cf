asg_rcache
==========

asg_rcache is the source pixel unit of one camera. It has two modes, chosen
by MODE.rectify for the whole job.

- Row streaming (rectify low) requests each raster row of the image from
  asg_rd, lands the packed response words in the data RAM, which it uses as a
  ring of rows, and reads them back to deliver one pixel per cycle in raster
  order. The coordinate input is held off.
- Cache mode (rectify high) takes one 12.4 source coordinate per output pixel
  from asg_warp, looks up the strips of its taps in a 16-line, 4-way cache,
  fills missing strips from memory, reads the 2x2 quad of taps in one cycle
  from four data banks and interpolates the pixel bilinearly. The policy that
  decides lookups, fills and CNT_MISSES is part of the interface specification
  (Rectification cache), so the model reproduces it exactly.

Both modes share the request and response plumbing and the four data banks.
The unit is built from these modules:

- ``asg_rcache`` picks the request and pixel outputs of the mode.
- ``asg_rcache_stream`` is the row streamer.
- ``asg_rcache_tap``, ``asg_rcache_tag``, ``asg_rcache_fill`` and
  ``asg_rcache_quad`` are the tap, lookup, fill and data stages of the cache
  mode.
- ``asg_rcache_data`` holds the landing buffer, the four banks and their
  arbitration, and the read word queue of the streamer.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - par_addr, par_stride, par_width, par_height, par_pix12, par_rectify
     - in
     - 32, 16, 16, 16, 1, 1
     - image base, stride, output row length and height, pixel format and
       mode, stable from job_start
   * - par_src_width
     - in
     - 16
     - width W of the whole source image, for the tap clamp and the strip
       geometry RB and NC of the cache mode
   * - par_strip_last
     - in
     - 5
     - CL, the last strip column that the right prefetch may allocate
   * - s_coord_*
     - in
     - 16 + 16 + 3
     - signed 12.4 source coordinates with poison, eol and eof, in stream order,
       cache mode only
   * - m_req_*
     - out
     - 32 + 13
     - one request per image row (streaming) or strip row (cache mode),
       address and byte count
   * - s_rsp_valid, s_rsp_data, s_rsp_last
     - in
     - 1, 64, 1
     - packed response words, no ready
   * - m_rsp_credit
     - out
     - 1
     - one response word freed
   * - m_pix_*
     - out
     - 12 + 3
     - pixels in raster order with poison, eol and eof (in cache mode, eol and
       eof are those of the coordinate)
   * - cache_miss
     - out
     - 1
     - one strip allocated in the cycle before (registered), low in streaming
       mode
   * - ecc_corr_cnt, ecc_uncorr_cnt
     - out
     - 4, 4
     - data RAM reads with that SECDED outcome, registered one cycle after the decoders of the banks

Row requests
------------

A job starts on ``job_start`` with ``par_rectify`` low. Row y is requested at
``par_addr + y par_stride`` with B bytes, where B is W for 8-bit pixels and 2W
for 12-bit pixels, and it takes R = ceil(B / 8) words of the ring. The stride
is copied at ``job_start``, and the address of the next row is formed a cycle
ahead of its use, so the ready input only selects it. A request is accepted
no earlier than two cycles after the address last changed, so the address
formed ahead is always current. The streamer requests a row only when R ring words are free, so every response
word has its place before its request leaves. A word becomes free when it has
been read out of the RAM. At the default build the ring holds 16 rows of 1024
8-bit pixels or 8 rows of 1024 12-bit pixels, and asg_rd keeps up to 64 words
of the unit in flight (its credit), which covers 100 cycles of read latency at
the full pixel rate.

The credit is returned one word at a time, from a register, in the cycle
after the word leaves the landing buffer for the RAM. The register keeps the
path from the bank arbitration into the credit count of asg_rd inside the
unit, and a clear drops a credit still in it, because asg_rd restarts the
count full. The ring reservation, not the credit, bounds
the data held by the unit. The last marker of the response is not used,
because words are placed by count. The bound checker compares it with the
request length.

Data RAM
--------

The 16 KiB of data are four banks, ``u_bank0`` to ``u_bank3`` in
``asg_rcache_data``, each one ``asg_ram_1p`` of 512 words of 64 data bits,
RAM class 0 (cache data). Four banks let the cache mode read a 2x2 quad in one
cycle, and let the streaming mode write one word while it reads another.

.. list-table::
   :header-rows: 1

   * - Item
     - Streaming mode
     - Cache mode
   * - word
     - job word n = y R + w (row y, word w of the row)
     - word w of strip row r of the strip held in line l = 4 set + way
   * - bank
     - n mod 4
     - 2 (r mod 2) + (w mod 2)
   * - address in the bank
     - (n >> 2) mod 512
     - 32 l + 8 (r >> 1) + (w >> 1)
   * - byte i of the word (bits 8i + 7 to 8i)
     - byte 8w + i of row y
     - byte 128c + 8w + i of the strip's row
   * - writes
     - each job word once, in order, from the landing buffer
     - every word of every fill, in request order
   * - reads
     - each job word once, in order, when the read word queue has room
     - each word that holds a used tap, once per coordinate

An 8-bit pixel sits in byte (x bpp) mod 8 of its word and a 12-bit pixel in
bits 11:0 of halfword (x mod 4). The bytes past the row end in the last word
of a row or strip row are not used. A strip row of B = min(128, RB - 128c)
bytes is ceil(B / 8) words, and strip rows outside the image are neither
requested nor written. A line's words are written only by the fills of the
strips it is given, so no word is read in a job before that job has written
it.

Port schedule
-------------

Response words arrive at up to one per cycle into a four-word landing buffer,
and every bank takes one access per cycle. In streaming mode the banks are
used as one port, so the streaming schedule is the one of a single RAM:

- a read goes when one is pending, the read word queue has room for it, and
  fewer than two words wait in the landing buffer;
- otherwise the oldest landed word is written, if there is one.

In cache mode a quad read and the landing write share a cycle when they use
different banks. The write waits only when the quad read uses its bank and
fewer than two words wait. From two waiting words on, the write takes its bank
and a quad read that needs the bank waits a cycle.

At most two words ever wait, so the landing buffer never overflows and RREADY
is never held low. Reads have priority while the landing buffer is nearly
empty, because an output pixel waits on them. Since a row takes R writes and R
reads, and the output takes 8 or 4 cycles per word, the streaming port is busy
at most half of the time at one pixel per cycle.

A read is issued only while the words already in the read word queue plus the
reads in flight number fewer than four, so the two-cycle read latency never
forces a read to be repeated after a stall. Each word is read exactly once.
The pixel stage takes the pixels of the head word one per cycle into its
output register and pops the word after its last pixel (lane 7 or 3, or the
last pixel of the row).

SECDED
------

A corrected read has no other effect. A read with an uncorrectable error sets
``m_pix_poison`` on every pixel of the word, and the pixel data of that word
is undefined. Both counts are taken from the RAM outputs in the cycle that the
read completes.

In streaming mode an injection is reproduced from the job word number n.
With ``arm_flip((n >> 2) mod 512, n / 2048 + 1, mask)`` armed on bank n mod 4
before ``job_start``, the word n is stored with the flip, it is read once, and
it adds exactly one count. With an uncorrectable mask, the pixels 8w to 8w + 7
(8-bit) or 4w to 4w + 3 (12-bit) of row y = n / R, w = n mod R, that lie in
the row are poisoned.

In cache mode, ``arm_flip(a, m, mask)`` on bank k hits the m-th write of
address a in the job, which the model finds by replaying the fills in
allocation order through the word map above. The flipped word then counts
once for every coordinate that reads it until the address is written again,
and with an uncorrectable mask every such coordinate's pixel is poisoned and
the taps read from the word count as 0.

Cache mode
----------

The cache mode is a pipeline of four stages. Hits flow at one coordinate per
cycle, and up to four strip fills are outstanding under them.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Cycles
     - Work
   * - tap
     - ``asg_rcache_tap``
     - 2
     - two-entry coordinate FIFO, then the clamped taps (first register), then
       the strip key (c, b), set, strip row, word and byte lane of each tap,
       the used taps and both prefetch targets (second register)
   * - lookup
     - ``asg_rcache_tag``
     - 1 + allocations
     - tag compare of six operations, allocation, age order, push into the
       lookup queue
   * - fill
     - ``asg_rcache_fill``
     - 3 per fill, then 1 per row
     - strip row requests in allocation order, landing places of the words
   * - data
     - ``asg_rcache_quad``
     - 4 from the read
     - quad read of the head of the lookup queue, tap select, bilinear sum,
       output queue

Tap stage
~~~~~~~~~

The coordinate FIFO keeps ``s_coord_ready`` off the lookup logic. It is
cleared by ``job_start`` and ``s_coord_ready`` is low in that cycle. The first
register holds the clamped tap columns and rows and the fractions, the second
the strip data of the four taps and of the two prefetch targets. A tap is
marked as demand when it is used and its strip differs from the strips of the
used taps before it, so each strip is looked up once. A prefetch target that
is the strip of a used tap is dropped, because the demand step holds it
already. The right prefetch compares the strip of tap 0 with the one of the
previous coordinate, which the stage keeps.

Lookup stage
~~~~~~~~~~~~

The stage keeps in flops, for each of the 16 lines, the valid bit, the strip
key, the fill-outstanding flag, the age within its set (2 bits, 0 oldest) and
the count of queued coordinates that use the line. It looks up six operations
at once: the four demand taps and the right and lower prefetch, in that
order. The strips of one coordinate lie in four different sets, so the
operations never compete for a set, and their order only matters for the
allocation order.

- A demand hit makes its way the newest of the set. This is done in every
  cycle that the coordinate spends in the stage, which changes nothing after
  the first.
- The first operation that misses allocates the oldest way of its set, makes
  it the newest, marks it outstanding and hands (line, c, b) to the fill
  stage. ``cache_miss`` is high in the next cycle.
- The coordinate is pushed into the lookup queue in the cycle with no miss, or
  in the cycle of its last allocation. A hit therefore takes one cycle and a
  coordinate with k allocations takes k cycles.

The allocation stalls while the victim is outstanding, while the victim is
used by a queued coordinate (count not zero), or while four fills are
outstanding. The lines of a push are counted one cycle late, to keep the
counters off the lookup path, and a line counts as used meanwhile. The count
falls when the coordinate's quad read is issued.

A queue entry is 67 bits: line, strip row, word and byte lane of each tap,
the two fractions, and the poison, eol and eof bits of the coordinate.

.. list-table::
   :header-rows: 1

   * - Line state (16 lines)
     - Bits
     - Set by
     - Cleared by
   * - valid
     - 1
     - allocation
     - job start, job_clear, reset
   * - strip key (c, b)
     - 5 + 9
     - allocation
     - not cleared
   * - fill outstanding
     - 1
     - allocation
     - last word of its fill stored
   * - age in the set
     - 2
     - allocation or demand hit (newest)
     - reset to the way number at job start
   * - queued coordinates using the line
     - 6
     - push (one cycle late)
     - quad read of the coordinate

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries x bits
     - Storage
   * - coordinate FIFO
     - 2 x 35
     - flops
   * - lookup queue
     - 32 x 67
     - flops (2,144 bits, under the 4,096 bits from which arrays go to SRAM
       macros)
   * - fill queue
     - 4 x 28
     - flops
   * - landing buffer
     - 4 x 64
     - flops, at most 2 used
   * - output queue
     - 8 x 15
     - flops

With one pixel per two cycles the lookup queue covers 64 cycles of a fill
that was not prefetched.

Fill stage
~~~~~~~~~~

The fill queue holds the four outstanding fills with an allocation, a request
and a landing pointer. The request side takes one fill at a time:

1. It computes the first and last row of the band inside the image, the strip
   row bytes min(128, RB - 128c) and the first strip row, which is o(c) for a
   band that starts above the image and 0 otherwise. In the same cycle it
   forms ADDR + 128c and the products b STRIDE[7:0], b STRIDE[15:8] and o(c)
   STRIDE, taken from the key with no arithmetic in front of the
   multipliers. The first row is y = 8b - o(c), except for a band that
   starts above the image, which has b = 0 and y = 0. A flag for b = 0 is
   registered beside the products.
2. It adds ADDR + 128c + 8b STRIDE[7:0] and 2048b STRIDE[15:8] - o(c) STRIDE,
   where o(c) STRIDE is taken as 0 when the flag is set.
3. It adds the two sums into the first row address, which has a register of
   its own.
4. It issues one request per row. Row k of the fill goes out at the first row
   address plus k STRIDE, where k STRIDE and (k + 1) STRIDE are counted up at
   each accepted request. The low 19 bits of the first row address plus each
   of them, with the carry, are registered in every cycle. The upper address
   bits take only that carry, so they are picked from the first row address
   and its registered increment. ADDR + 128c of step 1 is formed the same
   way.

In the cycle after an accepted request the sum of k STRIDE still holds the
row before, so the request address takes the sum of (k + 1) STRIDE, which was
formed one cycle earlier. Otherwise it takes the sum of k STRIDE. The request
port therefore sees only multiplexers behind registers, and the second row
can go out in the cycle after the first.

The stages of steps 1 to 3 load in every cycle from the fill at the request
pointer, whose key holds until its last row is accepted. Loading them without
an enable also keeps synthesis from sharing one adder between them and the
row step, which put a multiplexer in front of a slow adder. Every register of
the sequence is loaded through one adder or one multiplier, and the sequence
takes as many cycles as before it was split, so fills are requested in the
same cycles. ADDR and STRIDE are copied at ``job_start``.

The bound checkers compare the first row address of every fill with ADDR + y
STRIDE + 128c and each later row with the one before plus STRIDE, and the
streaming rows likewise.

The fill's geometry is stored with it in step 1, before any of its words can
arrive. The landing side walks the fill at the landing pointer strip row by
strip row and word by word and gives the bank and address of the next word
from the word map. The outstanding flag of the line clears with the write of
its last word, and the next quad read can use the line from the following
cycle on.

Data stage
~~~~~~~~~~

The head of the lookup queue is read when none of its lines is outstanding
and the output queue (8 entries) has room for the result counted with the
reads in flight. Each used tap enables the bank of its word, so a word that
holds several taps is read once. Two cycles after the read the tap values are
selected from the bank outputs, a tap of zero weight or from an uncorrectable
word taken as 0, and the poison bit is formed. The next cycle forms the two
row sums (16 - fx) P0 + fx P1, and the one after the vertical sum with the
rounding constant, which enters the output queue.

Timing
~~~~~~

The lookup stage is a loop of one cycle: tag compare, first miss, victim and
its stall flags, then the tags, ages and counts. The victim of each set,
whether it may be given away and the pairwise age comparisons are formed from
the state alone, next to the compare, and the hit of each way selects among
them one-hot. The fill address products have a cycle of their own, the tap
selects of the data stage are registered one-hot, and the bilinear sum is
split over two cycles.

The allocation also leaves the unit as ``cache_miss``, which goes to the
event counter of asg_regs. It is taken from a register, so the loop ends at
the unit border and the counter add starts from a flop. A miss is counted one
cycle late, which keeps it within its job, because a job ends only at its last
B response. The register is cleared by ``job_clear``, since the unit clock may
stop after it, so an allocation in the clear cycle itself is not counted. Its
fill is never requested either.

The push that ends this loop reaches only the pointer and the count of the
lookup queue. The free entry at the write pointer takes the lookup result in
every cycle, whether it is pushed or not, so the 32 entries are loaded with
no enable from the tag compare. An entry is never written while the queue is
full, because then the write pointer holds the head.

Job control
-----------

``job_clear`` and reset return every pointer, count and queue to idle, and
``job_start`` also empties the tags and sets every age order to way 0 to way
3. A RAM read that is in flight at ``job_clear`` completes after it, and its
word is dropped, although its SECDED outcome is still counted. The unit does
not use ``job_stop``, because asg_rd stops issuing bursts and drains the
responses before ``job_clear``, so no fill of one job lands in the next.

Stripe passes
-------------

A stripe job reaches the unit as a sequence of passes, each started by
``job_start`` after a ``job_clear`` (the engine's unit_clear), so every pass
begins with an empty cache, empty queues and the age order of a job. The
unit needs no state of its own for the passes. Its ports carry the pass:

- ``par_width`` is the pass width e - a, the length of the output rows. In
  streaming mode it is the length of the rows read, and ``par_addr`` already
  holds the column offset a bpp, so the streamer reads the pass's input
  columns as a job of its own. The streamer does not use ``par_src_width``
  or ``par_strip_last``.
- In cache mode ``par_addr`` is the image base and the coordinates are
  absolute. The taps clamp to ``par_src_width - 1``, the fills take RB and NC
  of the whole image, and the right prefetch allocates column c + 1 only
  while c + 1 <= ``par_strip_last``.

For a job that is not a stripe job ``par_src_width`` is W and
``par_strip_last`` is ((W - 1) bpp) >> 7 = NC - 1, and the rule c + 1 <= CL
is the same as the earlier test 128 (c + 1) < RB, so such a job runs as
before in every cycle.

Every field that holds a source column, a strip column or a byte offset
within a source row covers a 2048-pixel 12-bit row (columns 0 to 2047, strip
columns 0 to 31, bytes 0 to 4095) at every build. Pass columns and RAM
addresses stay sized by MAX_WIDTH. These fields were widened:

.. list-table::
   :header-rows: 1

   * - Field
     - Module
     - Width before (default, 256, proof build)
     - Width now
   * - clamped tap columns
     - ``asg_rcache_tap``
     - 10, 8, 4 bits
     - 11 bits
   * - strip column of a key (tap, prefetch, tag, fill queue)
     - all cache stages
     - 4, 2, 1 bits
     - 5 bits
   * - ADDR + 128c (low part and carry)
     - ``asg_rcache_fill``
     - 11, 9, 8 bits
     - 12 bits

The other fields were already wide enough: tap rows, byte positions and the
strip geometry of the tap and fill stages are 12 to 18 bits, bands 9 bits,
and the streamer counts pass columns only. The quad stage and the data RAM
hold line, strip row, word and lane numbers, which do not depend on the
width.

No response of one pass may reach the next. Unlike ``job_clear`` at a job
end, a changeover does not clear asg_rd, so it waits for asg_rd's
``rd_empty`` flag, which is high once every word issued to a client has been
freed by it. At the end of a pass the streamer has read every word of its
rows, and the landing buffer of the cache mode drains because no quad read
is left, so the flag always comes.

Verification
------------

The unit testbench (``dv/unit/asg_rcache``) connects the unit to a
behavioural read client that packs each request from a byte memory, delays it
by a random latency, inserts random gaps between response words, obeys the
credit and randomizes ``m_req_ready``.

In streaming mode every pixel, poison bit and marker is compared with the
image in the byte memory. One run covers widths 64, 65, 333 and 1024 at 8 and
12 bits with odd strides and unaligned bases, one job whose rows cross
64 KiB (stride 4099 from 0xF003), a memory latency of 100 cycles
with 25% gaps and 25% output back-pressure, a corrected and two uncorrectable
words (one past the ring wrap), and jobs cut by ``job_clear`` and by reset in
mid-traffic, each followed by a checked job. Five streamed stripe passes
start at an address that holds the column offset, with rows of a 2033- or
2048-pixel image, some of which cross 4 KiB. The source width and the
prefetch limit take unrelated values in streaming mode.

In cache mode the expected values come from the model. The script
``dv/tests/cases/gen_rcache.py`` replays each job through the cache policy
model and the rectification model and writes one case file to
``dv/tests/cases/rcache``. A case holds the job, the armed flips, every row
request in order, CNT_MISSES, the SECDED counts and every coordinate with its
expected pixel and poison bit. The memory byte at address i is a hash of i
and a salt of the case, which both sides compute. The testbench memory
repeats every 256 KiB, and the generator gives the model the same copies, so
an image may lie at any address. The testbench compares every
pixel, poison bit and marker, every request (address, length and order), the
number of ``cache_miss`` pulses and the SECDED counts, and checks that the
credit comes back in full.

The generator also has its own replay of the cache rules, written from the
interface specification, which gives the requests and fills of the stripe
cases. It must agree with the model for every case that is not a middle pass,
and for a middle pass a replay without the prefetch limit must allocate more,
so each such case meets the limit.

.. list-table::
   :header-rows: 1

   * - Case
     - Image
     - Coordinates
     - Fills
   * - identity8, identity12
     - 333 x 12, 8-bit; 200 x 11, 12-bit
     - identity grid
     - 6, 8
   * - affine8, affine12
     - 256 x 16, stride 4099; 150 x 14, 12-bit
     - rotation, scale and shift, fractions; flips (corrected and double)
     - 5, 6
   * - rotate12
     - 160 x 40, 12-bit
     - 25 degrees, scale 1.3; a double and a corrected flip
     - 17
   * - radial8
     - 320 x 10
     - radial distortion
     - 5
   * - scatter8, scatter12
     - 256 x 16; 72 x 72, 12-bit
     - random within 40 pixels around the image; coordinate poison, flips
     - 5, 854
   * - thrash8
     - 32 x 80
     - random among five strips of set 0
     - 641
   * - outside8
     - 128 x 24
     - warps that leave the image on all four sides
     - 3
   * - wide12
     - 1024 x 9, 12-bit, 16 strip columns
     - rotation
     - 116
   * - cross8
     - 200 x 24 at 0x7D7C3, stride 1031, rows on both sides of 512 KiB
     - rotation, scale and shift
     - 7
   * - mid12, mid8
     - passes [896, 1536) and [704, 1728) of 2048 x 10, 12- and 8-bit, CL 23
       and 13
     - rotation, scale and shift of the whole job
     - 16, 15
   * - edge12
     - last pass [1408, 2048) of 2048 x 12, 12-bit
     - identity shifted 24.3 pixels right, taps clamped to column 2047
     - 25
   * - edge8
     - last pass [1408, 2033) of 2033 x 12, last strip of 113 bytes
     - random within 48 pixels of column 2033, either side
     - 3
   * - narrow12, narrow8
     - passes [1024, 1280) and [1792, 2048) of 2048 x 16 and 2048 x 12,
       12- and 8-bit, CL 19 and 15
     - random within 48 pixels of the pass end; identity
     - 6, 6

Every case runs once with latency 1 to 8, 20% response gaps, 30% output
back-pressure and 20% coordinate gaps. rotate12, thrash8, identity8, wide12,
mid12 and narrow12 run again with latency 100 to 250, so that four fills are outstanding with
hits under them. scatter12 is cut by ``job_clear`` and wide12 by reset in
mid-fill, and each is followed by a checked job. The testbench counts the
lookup cycles stalled by a pending victim, by a used victim and by four
outstanding fills, and the pushes made while four fills are outstanding, and
fails the run when one of them stays at zero (each was above 3,000 in the
last run). Both streaming and cache runs
take about 5 seconds in the simulator.

``dv/unit/asg_rcache_w256`` runs the same testbench at MAX_WIDTH 256. Jobs
and cases wider than the build are skipped, so it runs the streamed passes
of 256 pixels and the cases of 256 pixels and less, among them narrow12 and
narrow8, which are passes of 2048-pixel images.

.. list-table::
   :header-rows: 1

   * - Unit run (latency 100 to 250, 25% gaps)
     - Output ready
     - Cycles per pixel
   * - identity8, 333 x 12
     - always
     - 1.153
   * - rotate12, 160 x 40
     - 75%
     - 1.735
   * - wide12, 1024 x 9
     - always
     - 2.919
   * - thrash8, 32 x 80
     - 75%
     - 30.68

The figures include the first fills of the job. The thrash case is limited by
its fills, one per coordinate at 128 words each.

.. list-table::
   :header-rows: 1

   * - Unit run (streaming, 100-cycle latency, 25% gaps)
     - Output ready
     - Cycles per pixel
   * - 640 x 8, 8-bit
     - always
     - 1.021
   * - 640 x 8, 12-bit
     - always
     - 1.065
   * - 1024 x 12, 12-bit
     - 75%
     - 1.357
   * - 333 x 10, 8-bit
     - 75%
     - 1.357

At 75% output ready, the ideal is 1.333 cycles per pixel.

At the top level the rectified throughput tests (``dv/run_tests.py --long``,
``make test-long``) run 640 x 480 with 16 lanes, 100-cycle latency, reordering
and 25% back-pressure and gaps:

.. list-table::
   :header-rows: 1

   * - Test
     - Image and grid
     - D
     - Cycles per pixel
     - Limit
   * - TOP-PRF-03
     - 12-bit, identity
     - 32
     - 2.023
     - 2.3
   * - TOP-PRF-05
     - 8-bit, identity
     - 32
     - 2.018
     - 2.3
   * - TOP-PRF-06
     - 8-bit, radial
     - 32
     - 2.025
     - 2.3
   * - TOP-PRF-04
     - 8-bit, radial
     - 128
     - 8.025
     - 8.5
   * - TOP-PRF-07
     - 12-bit, identity
     - 128
     - 8.023
     - 8.5

At width 1024 a 12-bit band fills the whole cache, and TOP-PRF-08 (1024 x 480,
12-bit, radial, D = 32, no limit in the requirements) measured 7.818 cycles
per pixel.

A thrash job takes about 260 cycles per strip fill at the top level. The fill
rate is bound by the eight read bursts that may be outstanding, which both
cameras share, and not by the read credit. At 64 words each camera keeps four
bursts of 16 beats in flight, and the two cameras together already hold all
eight. We tried a credit of 128 words per camera with the tests of
``make test-long``.

.. list-table::
   :header-rows: 1

   * - Test
     - Credit 64
     - Credit 128
   * - TOP-PRF-08, cycles per pixel
     - 7.818
     - 7.790
   * - TOP-PRF-03 to 07, cycles per pixel
     - 2.018 to 8.025
     - unchanged to 0.01%
   * - TOP-RCT-06, CNT_MISSES when its wait ran out (794 at the end)
     - 550
     - 553
   * - TOP-ECC-19, CNT_MISSES when its wait ran out (794 at the end)
     - 642
     - 642
   * - TOP-ECC-18, CNT_MISSES when its record poll ran out (794 at the end)
     - 294
     - 294

The gain is below 0.4%, so the credit stays at 64 words.

The bound checkers (``dv/sva/asg_rcache_sva.sv``) check the request, response,
coordinate and pixel handshakes, the credit balance, the response last marker
against the length of each request, the pixel markers against their own
count, that every cache-mode pixel has an accepted coordinate, the
streaming-mode outputs, a miss output that is low after reset and
``job_clear``, the landing buffer bound and one access per bank and cycle. In
the cache stages they check that no allocation takes an outstanding or used
victim or a fifth fill, that a count never falls below zero and only
for a filled line, that the ages of each set are a permutation and no set
holds a strip twice, that at most four fills are outstanding and words land
only for one of them, and that the lookup and output queues never overflow.

We tried four hand-made faults of the cache stages on copies of the tree,
outside the mutation table. The unit run caught a lower prefetch from strip
row 4 (request 21 differs), a dropped uncorrectable tap (poison missing) and
a first strip row of 0 for staggered top bands (pixels differ). It did not
catch a line that stops counting as used in the cycle after its push. That
fault cannot change the behaviour, because the push makes every line of its
coordinate the newest of its set, so none of them is a victim in the next
cycle. The term stays, because the count of such a line may fall in that
cycle when the queue was empty.

A unit synthesis of the default build at the slow corner (1.08 V, 125 C) with
the project constraints (``make synth-unit UNIT=asg_rcache``) gave 25,799
cells including 4,155 flops and the eight SRAM macros of the four banks, and
met the 96 MHz clock by the synthesis estimate with 0.148 ns to spare. With
ideal clocks the worst path was the later row address of the fill stage
(-0.705 ns), followed by paths of the tap stage from the pixel format input
(-0.684 ns). The streaming row address had 1.14 ns of slack and the first
row address of a fill 1.46 ns. Before the address adders were split, the
estimate was 0.051 ns and the ideal clock figures were -1.283 ns for the fill
row address, -1.232 ns for the streaming ring count and -0.856 ns for the
streaming row address, all from parameter inputs.

With the later row sums registered, the lookup queue entries loaded without
the push and the band flag taken out of the stagger product, as described
above, the same run gives 25,990 cells including 4,198 flops and 0.033 ns by
the estimate, on a path from the mode input to the pixel output. With ideal
clocks the fill row address is gone from the worst paths, the lookup queue
count has 1.03 ns of slack (0.96 ns before) and the stagger product 1.34 ns
(0.77 ns before). The worst paths are those of the tap stage from the pixel
format input (-1.264 ns), followed by the product b STRIDE[15:8] of the fill
(-0.310 ns, 1.35 ns before) and the tag key update from the tap set
(0.103 ns, 1.56 ns before). These three were not changed and moved with the
mapping of the rest of the unit, by more than a nanosecond between runs of
the intermediate steps. The parameter inputs carry 4.17 ns of input delay in
the unit run and come from registers in the engine.

In one whole-engine run at the default build (``make synth``, whose ideal
clock figures vary by about 1 ns between runs), no endpoint of the fill stage
was among the 1,000 worst, which reach -0.99 ns. Before these changes the fill
row address was at -2.54 ns and the first row address at -2.03 ns. The worst
paths of the unit are now those of the lookup loop from the tap set: the
reference flags of the tags at -2.10 ns, the tag keys at -1.91 ns, the lookup
queue count at -1.74 ns and its entries at -1.63 ns, where the run before
gave -2.09, -2.32, -2.64 and -2.62 ns. The tap registers now show the same
loop through the ready of the tap stage (-1.88 ns). No layout of the unit was
run.

With ``cache_miss`` registered and the loop indices of each block made its
own, the same unit run (``make synth-unit UNIT=asg_rcache``, default build)
gives 26,110 cells including 4,198 flops and 0.093 ns by the estimate, on a
path from the mode input to the request address. The lookup loop is the worst
path between registers by the estimate, from the tap set through the tag
compare to the fill flags of the tags (0.158 ns), and it no longer reaches an
output. With ideal clocks the loop has 0.403 ns of slack into the tag keys,
0.824 ns into the lookup queue count and 1.147 ns into the fill queue. The
worst ideal clock paths of the unit come from parameter inputs, into the
streaming ring count (-0.818 ns) and the prefetch flags of the tap stage
(-0.791 ns).
