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
list and ``link[tail of the winner's list] = head of a list of the loser`` when
it joins lists at a merge, since list A starts at the winner's record. The walker reads them. A link is read only after the region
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

Labeller
--------

The labeller (``asg_spk_label``) takes one slot of two cycles per pixel. Its
pipeline reads the pixel's row-line word, the row-above word and a root-list
entry in the first slot, looks up the region above in the next four, and
decides the pixel in the seventh. Nothing is searched: a lookup is at most two
parent reads and one record read.

Regions and records
~~~~~~~~~~~~~~~~~~~

Every region that is not kept is named by its root slot. When two regions
merge, the older one wins: the one whose first row comes first, and between
two with the same first row, the one whose first pixel comes first in that
row's scan order. The root of a region is therefore the first pixel of its
first row in that row's scan order, and it never changes while the region
grows, because the winner keeps its root.

Each slot has two record words:

- a parent word, which names the slot itself for a root and the winner for a
  slot whose region lost a merge;
- a fields word, which holds the record of a root (area, the balance of its
  lists, list B present, the row modulo 4 and column of its last run end, and
  the tail of list A, the head and tail of list B), marks a merged-away root
  with the winner's slot, or marks a kept region.

The row-above word of a pixel holds its disparity and either nothing (invalid
pixel), a kept mark, or the root of its region when it was labelled. A region
becomes kept once its area exceeds SPK_SIZE, its height exceeds SPK_ROWS or it
meets a kept region or label; its root's fields word is then a kept mark and
its pixels carry the kept mark from that point.

Merges and replays
~~~~~~~~~~~~~~~~~~

A pixel that joins both the run to its left and a region above of another
root merges the two. The loser's parent word names the winner, and the
pixel's row-above word records the loser. When the next row, which runs the
other way, reaches that pixel, it writes the loser's parent word again with
the current root of that pixel's label, after the pixel's own merge. This
replay reaches every stale label of the row above before it is read, since
the stale labels were written before the merge and the next row meets them
after it.

With replays, no lookup needs more than two parent hops. A label that lost a
merge in the row above is replayed to a root; that root can lose once more in
the current row, as the region above a run whose region is older, but never
again while the label is still ahead, since an older region that meets the
run from above would have to enclose the run's own pixels. A pixel-level model
of this method matched a flood fill of the rule on 70,000 random and
adversarial frames (combs of 2 to 64 prongs both ways, U shapes, spirals,
nested cups, ramps and noise, with SPK_SIZE, SPK_DIFF and SPK_ROWS swept), and
the unit testbench asserts that no frame without a damaged word needs more.

One hop is not enough. In the 3 x 4 frame below (SPK_DIFF 50), row 2 merges
the region of (0,0) with that of (0,1), the second losing as the region above
although row 1 had already merged the region of (1,3) into it; the label of
(1,3), one pixel further on, is then two hops from the root. Replaying before
the pixel's own merge fails more often still.

::

     3  79   .   .
     3  82  57  32
    12   9  10  68

A lost replay, from a damaged row-above word, can need a third hop; the
repair below takes it.

Lists
~~~~~

A region's slots form lists A and B. List A starts at the root. A new slot
goes to list A when the lists are of equal length or A is shorter, else to
list B, so the balance (length of A minus length of B) stays within one. At a
merge the loser's lists are joined onto the ends of the winner's: list A of
the loser onto list A and list B onto list B, or crosswise when both
balances have the same sign, so that the balance again stays within one. A
merge therefore writes up to two links and the pixel's own append a third.
List B is present exactly when the region has two or more pixels.

Completion
~~~~~~~~~~

At the end of every run of a region that is not kept, the run's record is
written to its root's fields word, with the row and column of that end, and
the root is entered in the root list at the run's last pixel. Two rows later,
the labeller reads the entry at the same column and the root's fields word: a
live record whose last run end is that entry hands the region over. This is
the last pixel, in scan order, of the region's last row, so each region is
handed over once. The check of row y - 2 runs with the labelling of row y, so
``rows_labelled`` counts row y once its last pixel is decided and every region
and flag it produced has been taken.

RAMs of the labeller
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Word
     - Wrapper, depth x (data + check) at 1024 / 16
     - Macros at 1024 / 16
   * - row lines
     - disparity
     - ``asg_ram_1p``, 3 x 1024 x (16 + 6)
     - 3 x 1024x32
   * - row-above line
     - {replay loser, replay, label, kept, disparity}
     - ``asg_ram_1p``, 1024 x (48 + 7)
     - 1 x 1024x64
   * - root lists
     - {entry valid, root}
     - ``asg_ram_1p``, 3 x 1024 x (16 + 6)
     - 3 x 1024x32
   * - parent words
     - slot
     - ``asg_ram_2p``, 20 x 1024 x (15 + 6)
     - 20 x 2P 1024x32
   * - fields words
     - record
     - ``asg_ram_2p``, 20 x 1024 x (71 + 8)
     - 20 x (2 x 2P 1024x32 + 2P 1024x16)

In all, 2.24 Mbit with check bits. The parent and fields words take two reads
and two writes in a slot, which a one-port RAM cannot give; they are the
largest part of the filter's area. All five count in RAM class 6.

Per-pixel schedule
~~~~~~~~~~~~~~~~~~

A slot is the two cycles in which the pipeline takes one pixel. Slots follow
the labelling order: row 0 left to right, row 1 right to left, and so on,
then two extra rows in which only root-list entries are checked (row H checks
row H - 2, row H + 1 checks row H - 1; there is no pixel and no write). Every
row starts after seven empty slots, so the words a row writes have all
reached the RAMs before the next row reads any. Within a row the slots are
consecutive.

Window. A parent or fields word that one of the six slots before pixel p, in
the same row, wrote is taken from that write, the newest if several did, and
not read from the RAM. When a lookup finds that a word was rewritten in this
way, the reads that followed from the old value are not used either, and a
root named by such a write comes with its record from the same slot (the
replaying pixel's record of it, or the run's record after a merge). A read
that is not used does not count.

For pixel (x, y) of row y:

- Row lines, word {y mod 3, x}: written when the pixel is taken from the
  input, read once at its first slot.
- Row-above line, word x: read once at the pixel's first slot (rows 1 to
  H - 1), then written with the pixel's own word after its decision (rows 0 to
  H - 1). The word row y - 1 wrote is the one row y reads.
- Root lists, word {y mod 3, x}: written after the decision of pixel (x, y)
  with the root if a run of a region not kept ends there, else with an empty
  entry; read once in the slot of column x of row y + 2.
- Parent words, for pixel p with label L above (a root at the time it was
  written):

  - a lookup is made when L names a region and p joins the pixel above or its
    row-above word carries a replay;
  - hop 1 reads L's word (or takes it from the window); if it names another
    slot P1, hop 2 reads P1's word, unless P1 came from the window, where it
    names a root; the root is what the last hop names;
  - writes after the decision, first the creation (p starts a region: its own
    slot names itself) or the loser of a merge (names the winner), then the
    replay (the loser recorded above names the root of L after p's merge).

- Fields words:

  - the lookup reads the root's word, unless the root is that of the run
    being labelled (its record is in the pipeline) or the window has it;
  - the root-list check of the entry read in the pixel's first slot reads the
    entry root's word (or takes it from the window);
  - writes after the decision, first the merged-away mark of a merge's loser
    or the kept mark of a region above that a kept run meets (or that a
    damaged word keeps), then the record of the run's root when a run ends
    there (a kept mark if the run is kept), then a kept mark that a repair of
    a root-list check adds (third write cycle, the next slot is frozen).

- Links: after the decision, the join of list A, the join of list B and the
  append, one a cycle. A pixel with all three freezes the next slot.

Double errors and repairs
~~~~~~~~~~~~~~~~~~~~~~~~~

A corrected read only counts. An uncorrectable read counts once and has the
following outcome; a flagged slot is passed on ``flag_slot`` before
``rows_labelled`` counts the row being labelled.

.. list-table::
   :header-rows: 1

   * - Word read
     - Outcome
     - Flagged slot
   * - row line
     - the pixel is invalid for the region search and joins nothing; its
       row-above word says invalid
     - the pixel
   * - row-above line
     - the pixel below is not joined to the pixel above; a replay the word
       carried is lost
     - the pixel below
   * - root list
     - the entry is dropped: the region whose completion entry it was (its
       last row's last pixel) is kept; any other entry has no effect
     - the entry's pixel
   * - parent word of L or P1, at a lookup
     - the region of the word's slot is kept (repair 1)
     - the word's slot
   * - fields word of the root, at a lookup
     - that region is kept: its root gets a kept mark
     - the root
   * - fields word of an entry root, at a root-list check
     - the region of the entry root is kept (repair 2); the entry is not
       handed over
     - the entry root

The pipeline freezes for a repair, before the pixel's decision, and then
reads, with no window, after every write of the pixels before:

1. Damaged parent word of slot S: S's fields word. If it marks S merged
   away, the parent words from the winner it names, up to three hops, until a
   word names its own slot; else S is the root. The root found gets a kept mark with the pixel's
   decision, or the run being labelled is kept if it is that root.
2. Damaged entry fields word: the parent words from the entry root, up to
   three hops, to the root; the root gets a kept mark (third fields write) or
   the run being labelled is kept.
3. A root whose fields word says merged away, which only a lost replay
   causes: the parent words from that root, up to three hops, then the fields
   word of the root found; the pixel then proceeds with that record. A
   damaged fields word here keeps that region as in the table.

Each read of a repair counts. A parent word stays damaged until it is written
again, so every later lookup that reads it meets it once more, counts, and is
repaired the same way.

Outputs to the unit
~~~~~~~~~~~~~~~~~~~

The port list is the one of the interface above. ``rows_labelled`` steps by
one, and counts row y only after every region and flag that the decisions of
row y produced has been taken; a flag raised in row y names a slot of row
y - SPK_ROWS - 1 or later. ``label_done`` follows the check of row H - 1.
``ram_busy`` is high in every cycle in which a labeller RAM may be read (the
cycles of running slots and repairs) or is written, so it covers every
select; the bound checker asserts this. It is low before ``job_start`` and
from the second cycle after ``label_done``.

Rate
~~~~

The labeller takes one pixel every two cycles and adds fourteen cycles at the
start of each row, for the seven empty slots. It freezes one slot after a
pixel that writes three links (a merge of two regions of two pixels or more,
which joins both lists and appends), about one slot for each flag, while the
hand-over queue of four regions is full, and for a repair. The row lines hold
three rows, so the input runs up to two rows ahead of the labelling.
