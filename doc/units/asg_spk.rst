asg_spk
=======

The speckle filter sits between asg_post and asg_wr. It holds SPK_HELD =
SPK_ROWS + 4 rows of disparity and confidence, labels the regions of the plane
one row behind the input, and removes a small region by marking its pixels
before they leave. Pixels leave in raster order, one every two cycles at the
fastest rate. With SPK_SIZE = 0 the stream passes through a multiplexer while
the unit's clock is off and no RAM is selected.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Part
     - Module
     - Job
   * - input and delay store
     - asg_spk
     - writes each pixel into the delay store at (row mod SPK_HELD, column),
       clears its mark and hands its disparity to the labeller
   * - labeller
     - asg_spk_label
     - row lines, row-above line, region records, list appends, completion
       of regions
   * - walker
     - asg_spk_walk
     - reads the list of a completed small region into the address FIFO and
       marks its slots after a clean walk
   * - emission
     - asg_spk
     - reads the delay store and the mark of each pixel once, in raster order,
       when its row may leave

A slot is the position of a held pixel, ``{row mod SPK_HELD, column}``. The
records, links and marks are addressed by slot, and a region is named by the
slot of its record.

Labelling
---------

Row r is labelled while row r + 1 is written, in zig-zag order: even rows
left to right and odd rows right to left. The next row then meets the merges
of a row in the reverse of the order in which they were made. A region record
holds its area (saturating above SPK_SIZE), its first and last row, a kept
flag and the heads and tails of its two slot lists. A region is kept once its
area passes SPK_SIZE, its height passes SPK_ROWS or it merges with a kept
region, and pixels of kept regions carry a kept mark instead of a region
name. A region that is not kept completes when a row passes with none of its
pixels. After the last row the labeller labels one row with no valid pixel,
so regions on the last row complete too.

Row r may leave once row r + SPK_ROWS + 1 has been labelled and every region
that completed by then has been walked. A region that touches row r and may be
removed ends by row r + SPK_ROWS - 1, so it has completed by then.

Interfaces between the parts
----------------------------

Labeller input, from the input stage: one pixel disparity per handshake
(``pix_valid``, ``pix_ready``, ``pix_disp``) in raster order. The labeller
counts columns and rows from the job's width and height.

Labeller progress: ``rows_labelled`` counts the rows labelled in the job, the
extra row after the last one included. When it reaches k, every region whose
last row is at most k - 3 and that is to be removed has been handed to the
walker. ``label_done`` is high once the extra row is labelled and every
region has been handed over.

Completed regions, labeller to walker (``reg_valid``, ``reg_ready``):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - reg_root
     - slot of the record, the first slot of list A
   * - reg_tail_a
     - last slot of list A
   * - reg_has_b, reg_head_b, reg_tail_b
     - list B, present when the region has two or more pixels
   * - reg_area
     - number of pixels of the region, at most SPK_SIZE

Links: the labeller writes ``link[tail] = slot`` when it appends a slot to a
list and ``link[tail of the loser] = head of the winner's list`` when it joins
lists at a merge. The walker reads them. A link is read only after the region
that owns it has completed, so no link is read while it may still be written.

Marks: one word per slot with a removed bit and a flag bit. The input stage
clears the word when the pixel is written, the walker sets removed on every
slot of a removed region, the labeller and the walker set the flag bit of the
slot that owns a damaged word, and emission reads the word once.

RAMs
----

The organisation of each RAM, its width and depth at the default build, and
the reads and writes each pixel makes in it are given here by the designers
of each part, together with the double-error rule of the interface
specification that each word follows.
