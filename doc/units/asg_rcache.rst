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

Both modes share the request and response plumbing, the four data banks and
the pixel output stage.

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
     - image base, stride and size, pixel format and mode, stable from job_start
   * - s_coord_*
     - in
     - 16 + 16 + 3
     - source coordinates in stream order, cache mode only
   * - m_req_*
     - out
     - 32 + 13
     - one request per row, address and byte count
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
     - pixels in raster order with poison, eol and eof
   * - cache_miss
     - out
     - 1
     - one strip allocated this cycle, low in streaming mode
   * - ecc_corr_cnt, ecc_uncorr_cnt
     - out
     - 4, 4
     - data RAM reads completing this cycle with that SECDED outcome, combinational

Row requests
------------

A job starts on ``job_start`` with ``par_rectify`` low. Row y is requested at
``par_addr + y par_stride`` with B bytes, where B is W for 8-bit pixels and 2W
for 12-bit pixels, and it takes R = ceil(B / 8) words of the ring. The
streamer requests a row only when R ring words are free, so every response
word has its place before its request leaves. A word becomes free when it has
been read out of the RAM. At the default build the ring holds 16 rows of 1024
8-bit pixels or 8 rows of 1024 12-bit pixels, and asg_rd keeps up to 64 words
of the unit in flight (its credit), which covers 100 cycles of read latency at
the full pixel rate.

The credit is returned one word at a time, in the cycle that the word leaves
the landing buffer for the RAM. The ring reservation, not the credit, bounds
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

Response words arrive at up to one per cycle into a four-word landing buffer.
Reads and writes share the single port with this rule:

- a read goes when one is pending, the read word queue has room for it, and
  fewer than two words wait in the landing buffer;
- otherwise the oldest landed word is written, if there is one.

At most two words ever wait, so the landing buffer never overflows and RREADY
is never held low. Reads have priority while the landing buffer is nearly
empty, because an output pixel waits on them. Since a row takes R writes and R
reads, and the output takes 8 or 4 cycles per word, the port is busy at most
half of the time at one pixel per cycle.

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

The cache mode is a pipeline with no search loop and no one-request-at-a-time
state:

- The tap stage registers the coordinate and forms the four tap positions,
  weights, strip keys (c, b), strip rows and words, and both prefetch targets.
- The lookup stage keeps the 16 tags (valid, strip key, fill outstanding,
  count of queued coordinates that use the line) and the age order of each
  set in flops. It applies the demand and prefetch steps of the policy in
  order, allocating at most one line per cycle, so a hit takes one cycle and a
  coordinate with k allocations takes k cycles. An allocation stalls while its
  victim is outstanding or still used by a queued coordinate, or while four
  fills are outstanding. Each coordinate then enters the in-order lookup
  queue with the lines, strip rows and words of its used taps.
- The fill stage turns each allocated strip into its row requests, in
  allocation order, and lands the response words at the words of their line.
  A line's outstanding flag clears when its last word is stored. Fills
  complete in order, because asg_rd returns one client's words in request
  order.
- The data stage takes the head of the lookup queue once none of its lines is
  outstanding, reads its words from the four banks in one cycle, and two
  cycles later forms the bilinear sum and the poison bit. Reads are issued only
  when the output queue has room for the result, so a read is never repeated.

Hits flow at one coordinate per cycle while misses are outstanding, so the
unit delivers one pixel per cycle on hits and the prefetches hide the strip
fills of ordinary warps.

Job control
-----------

``job_clear`` and reset return every pointer, count and queue to idle. A RAM
read that is in flight at ``job_clear`` completes after it, and its word is
dropped, although its SECDED outcome is still counted. The unit does not use
``job_stop``, because asg_rd stops issuing bursts and drains the responses
before ``job_clear``.

Verification
------------

The unit testbench (``dv/unit/asg_rcache``) connects the unit to a
behavioural read client that packs each request from a byte memory, delays it
by a random latency, inserts random gaps between response words, obeys the
credit and randomizes ``m_req_ready``. Every pixel, poison bit and marker is
compared with the image in the byte memory. One run covers widths 64, 65, 333
and 1024 at 8 and 12 bits with odd strides and unaligned bases, a memory
latency of 100 cycles with 25% gaps and 25% output back-pressure, a corrected
and two uncorrectable words (one past the ring wrap), a rectify job that must
stay idle, and jobs cut by ``job_clear`` and by reset in mid-traffic, each
followed by a checked job. It takes under a second.

.. list-table::
   :header-rows: 1

   * - Run (100-cycle latency, 25% response gaps)
     - Output ready
     - Cycles per pixel
   * - 640 x 8, 8-bit
     - always
     - 1.022
   * - 640 x 8, 12-bit
     - always
     - 1.071
   * - 1024 x 12, 12-bit
     - 75%
     - 1.342
   * - 333 x 10, 8-bit
     - 75%
     - 1.386

The figures include the first row latency of the job. At 75% output ready,
the ideal is 1.333 cycles per pixel.

The bound checkers (``dv/sva/asg_rcache_sva.sv``) check the request and pixel
handshakes, the credit balance, the response last marker, the pixel markers
against their own count, the streaming-mode outputs, the landing buffer bound
and that a read and a write never share the port.
