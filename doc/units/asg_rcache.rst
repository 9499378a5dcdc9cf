asg_rcache
==========

asg_rcache is the source pixel unit of one camera. In this build it works in
row streaming mode only (MODE.rectify low). It requests each raster row of
its image from asg_rd, lands the packed response words in its 16 KiB data RAM,
which it uses as a ring of rows, and reads the words back to deliver one pixel
per cycle in raster order. The data RAM, the request and response plumbing and
the pixel output stage are the parts that the cache mode will share. The cache
mode itself (coordinate input, 4-way cache of 8x8 blocks, strip fills,
bilinear interpolation) is not built yet. ``s_coord_ready`` and
``cache_miss`` stay low, and a job with rectify set leaves the unit idle.

The unit is split into ``asg_rcache_stream`` (row requests, ring accounting,
word reads, pixel extraction) and ``asg_rcache_data`` (landing buffer, data
RAM, port arbitration, read word queue).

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
     - source coordinates for the cache mode, held off (ready low)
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
     - strip fill requested, low in streaming mode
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

The data RAM is one ``asg_ram_1p`` of 2048 words of 64 bits, RAM class 0
(cache data).

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - word layout
     - byte i (bits 8i + 7 to 8i) is byte 8w + i of the row, as packed by the read client
   * - 8-bit pixel x
     - word x / 8, byte x mod 8
   * - 12-bit pixel x
     - word x / 4, bits 11:0 of halfword x mod 4 (bits 16 (x mod 4) + 11 to 16 (x mod 4))
   * - address
     - job word n = y R + w (row y, word w) at address n mod 2048
   * - writes
     - each job word once, in order, from the landing buffer
   * - reads
     - each job word once, in order, when the read word queue has room

The bytes past the row end in the last word of a row are not used. Both
pointers start at address 0 on every ``job_start``.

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

An injection is reproduced from the job word number n. With
``arm_flip(n mod 2048, n / 2048 + 1, mask)`` armed before ``job_start``, the
word n is stored with the flip, it is read once, and it adds exactly one count.
With an uncorrectable mask, the pixels 8w to 8w + 7 (8-bit) or 4w to 4w + 3
(12-bit) of row y = n / R, w = n mod R, that lie in the row are poisoned.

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
