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
     - asg_spk_rows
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
     - asg_spk_rows
     - reads the delay store and the mark of each pixel once, in raster order,
       when its row may leave

``asg_spk`` holds only the three instances (``u_rows``, ``u_label`` and
``u_walk``) and the wires between them, which keep the names used below.
``asg_spk_rows`` holds everything else: the job parameters, input position,
flag write-backs, region barrier, emission, the store, mark and link banks,
the output queue, the bypass multiplexer and the SECDED counts. Its ports are
those of ``asg_spk`` without ``par_spk_diff``, plus the labeller and walker
interfaces below. The split lets the layout take the rows block apart from the
labeller and the walker.

A slot is the position of a held pixel, ``{row mod SPK_HELD, column}``. The
links, marks and the delay store are addressed by slot. The labeller names a
region by an entry of its region pool, which holds the region's record.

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
     - root slot of the region, the first slot of list A
   * - reg_tail_a
     - last slot of list A
   * - reg_has_b, reg_head_b, reg_tail_b
     - list B, present when the region has two or more pixels
   * - reg_area
     - number of pixels of the region, at most SPK_SIZE

Links: the labeller writes ``link[tail] = slot`` when it appends a slot to a
list and ``link[tail of the winner's list] = head of a list of the loser`` when
it joins lists at a merge, since list A starts at the winner's record. The
walker reads them. A link is read only after the region
that owns it has completed, so no link is read while it may still be written.

Marks: one word per slot with a removed bit. The input stage clears the word
when the pixel is written, the walker sets it on every slot of a removed
region, and emission reads it once.

Flags (``flag_valid``, ``flag_ready``, ``flag_slot``): the labeller names the
slot that owns a damaged word of its own RAMs, and the walker that of a
damaged link word. The unit sets MEMERR in the delay-store word of that slot
(see Flag write-back below). The flag is kept out of the mark word because
the walker writes marks without reading them, so a flag set there earlier
would be lost.

The unit relies on three more properties of the labeller, which its bound
checker asserts: ``rows_labelled`` steps by one, every slot of a region handed
over lies in a labelled row, and a flag for a slot of row r is handed over
before ``rows_labelled`` reaches r + SPK_ROWS + 2.

Labeller
--------

The labeller (``asg_spk_label``) takes one slot of two cycles per pixel. Its
pipeline reads the pixel's row-line word, the row-above word and a root-list
entry in the first slot, looks up the region above in the next four, and
decides the pixel in the seventh. Nothing is searched: a lookup is at most two
parent reads and one record read.

Reset and job commands clear only the valid bits of the six token stages and
the front token, and the write valid bits of the decision's event and its
three history copies. Their other fields, and the record of the run being
labelled, load without reset, because nothing reads a field of a token or a
write that is not valid. This keeps ``rst_n`` off the fields, where hold
repair had put delay cells on its paths.

Regions and records
~~~~~~~~~~~~~~~~~~~

A region that is not kept has a record in an entry of the region pool
(below), and labels, parent words and root-list words name the entry. When
two regions merge, the older one wins: the one whose first row comes first,
and between two with the same first row, the one whose first pixel comes
first in that row's scan order. That first pixel is the region's root slot.
It never changes while the region grows, because the winner keeps its root
slot, and it is the first slot of list A.

Each entry has two record words:

- a parent word, which names the entry itself for a live region and the
  winner's entry for an entry whose region lost a merge;
- a fields word, which holds the record of a live region (area, the balance
  of its lists, list B present, the row modulo 4 and column of its last run
  end, the root slot, the tail of list A, the head and tail of list B), marks
  a merged-away entry with the winner's entry, or marks a kept region.

Every use of a region's position takes the root slot from its record: the
winner of a merge, the height limit (rows since the root slot's row), the head
of the loser's list A at a merge, and ``reg_root`` at the hand-over.

The row-above word of a pixel holds its disparity and either nothing (invalid
pixel), a kept mark, or the entry of its region when it was labelled. A
region becomes kept once its area exceeds SPK_SIZE, its height exceeds
SPK_ROWS or it meets a kept region or label; its entry's fields word is then
a kept mark and its pixels carry the kept mark from that point. Where the text
below speaks of a root, it means the entry of a live region.

Region pool
~~~~~~~~~~~

The pool holds SPK_POOL = 2 x MAX_WIDTH + 64 entries (2,112 at the default
build, 576 at the layout build, 96 at the proof build), named by
EW = clog2(SPK_POOL) bits. No word of the pool RAMs is cleared at a job start.

Taking. A pixel that starts a region (it joins neither the pixel to its left
nor a region above) takes an entry at its decision. Entries 0 to SPK_POOL - 1
are handed out from a counter first. Once the counter has reached SPK_POOL,
entries come from the free list, a FIFO of entry names, in the order in which
they were freed. FREE is the number of entries not yet handed out by the
counter plus the words in the free list not yet taken, counted at the
decision with the frees of every earlier slot and none of its own.

Low-pool rule. When FREE is below SPK_POOL_LOW = 8 at the decision, the new
region takes no entry and is kept from its first pixel, as a run that starts
under a kept label: it makes no creation write, its run end writes no fields
word and an empty root-list entry, and its pixels carry the kept mark.
Without memory errors FREE never falls that low (see the bound below).

A take from the free list uses the head word. When that word is
uncorrectable, it is dropped (its entry is not used again in the job), the
next word is taken instead and the taking pixel is flagged. When the next word
is uncorrectable too, both are dropped, the region takes no entry and is kept
as under the low-pool rule, and the pixel is flagged.

Freeing. An entry is freed in two ways:

- at the hand-over of its region to the walker, by the root-list check of
  that slot (first free-list write of the slot);
- through the pending list, when its region lost a merge or became kept. The
  pending list is a FIFO of {entry, stamp} words, where the stamp is the
  number of labelled pixels decided in the job before the pushing decision,
  modulo 2^(CW + 3). Its head is due at a labelled pixel's decision when that
  number, less the stamp, is at least twice the job width, so at the same
  column two rows later. At most one word leaves per labelled pixel's
  decision, never in an empty slot or in the two extra rows, and a due head
  leaves and frees its entry (second free-list write of the slot).

An entry goes onto the pending list, in this order and at most twice a slot:

- the loser of a merge, with its merged-away mark;
- a region above that a kept run meets, with its kept mark, when its record
  was read clean or taken from the window as live;
- the run's entry, with the kept mark that the run end writes for a kept run
  that names an entry.

A kept mark that a damaged word causes (a damaged record of the region above,
or the repair's third write) pushes nothing, because the state of that entry
is not known and a second push would free it twice. Such an entry is freed
only by a push made before the mark, if any, and is otherwise not used again
in the job. The delay of two rows keeps every label, replay and window
write of an entry's region ahead of its reuse: the stale labels of a
merged-away or kept entry lie in its own row and the next, and the replays of
a loser are made in the next row.

Bound. Without memory errors, at most 2W + 3 entries are live (taken and not
freed) in a job of width W. At the decision of pixel (y, i), the 2W positions
from (y - 2, i) to (y, i - 1) in labelling order are the window. A region that
is neither kept nor merged away has its last run end in the window, because
the check of that entry would otherwise have handed it over, except the
region that the open run has started. An entry on the pending list was pushed
at a pixel in the window. A run of n pixels pushes at most n entries (none at
its first pixel, at most one merge a pixel, and at its end a kept mark that
replaces the run-end charge of its own region), so only the run that the
window's trailing edge cuts can hold one entry more than its positions. The
pushes up to any pixel of a row never exceed the pixels up to it, so the
pending list is at most one word behind its due points. This gives
2W + 1 + 1 + 1, so FREE stays at 61 or more. A checkerboard of single pixels
holds 2W + 1 live entries, and merges do not raise that.

Merges and replays
~~~~~~~~~~~~~~~~~~

A pixel that joins both the run to its left and a region above of another
entry merges the two. The loser's parent word names the winner, and the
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

A region's slots form lists A and B. List A starts at the root slot. A new slot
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
live record whose last run end is that entry hands the region over and frees
its pool entry. This is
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
     - ``asg_ram_1p``, 1024 x (42 + 7)
     - 1 x 1024x64
   * - root lists
     - {entry valid, entry}
     - ``asg_ram_1p``, 3 x 1024 x (13 + 6)
     - 3 x 1024x32
   * - parent words (``u_parent``)
     - entry
     - ``asg_ram_2p``, 2112 x (12 + 6)
     - 3 x 2P 1024x32
   * - fields words (``u_fields``)
     - record
     - ``asg_ram_2p``, 2112 x (86 + 8)
     - 9 x 2P 1024x32
   * - free list (``u_pool.u_free``)
     - entry
     - ``asg_ram_2p``, 2112 x (12 + 6)
     - 3 x 2P 1024x32
   * - pending list (``u_pool.u_pend``)
     - {stamp, entry}
     - ``asg_ram_2p``, 2112 x (25 + 6)
     - 3 x 2P 1024x32

In all, about 0.52 Mbit with check bits, against 2.24 Mbit when every slot of
the held rows had its own record. The row lines and root lists are addressed
{row mod 3, column}, so each holds three blocks of 2^CW words, where CW is
the column width of MAX_WIDTH (1,536 words at MAX_WIDTH 320). At 256, 512 and
1024 that is 3 x MAX_WIDTH. The four pool RAMs are addressed by entry (parent
and fields words) or by list position modulo SPK_POOL (free and pending
lists). Each takes at most two reads and two writes in a slot, which a
two-port RAM gives:

.. list-table::
   :header-rows: 1

   * - RAM
     - Reads in a slot
     - Writes in a slot
   * - parent words
     - hop 1 and hop 2 (a repair freezes the pipeline for its own)
     - creation or loser, then the replay
   * - fields words
     - root record of the lookup, record of the root-list entry
     - loser or kept region above, then the run end; a repair's third write
       freezes the next slot
   * - free list
     - read ahead, up to two
     - hand-over, then the pending word that leaves
   * - pending list
     - read ahead, one leaves
     - up to two pushes

All seven count in RAM class 6.

Per-pixel schedule
~~~~~~~~~~~~~~~~~~

A slot is the two cycles in which the pipeline takes one pixel. Slots follow
the labelling order: row 0 left to right, row 1 right to left, and so on,
then two extra rows in which only root-list entries are checked (row H checks
row H - 2, row H + 1 checks row H - 1). They have no pixel, and their only
write is the kept mark of a root-list repair (see Fields words). Every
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

The six slots are the running slots before p, which are pixels of its row or
empty slots before the row. A frozen slot is not one of them, because the
pipeline does not move while it is frozen. The labeller freezes a slot after a
pixel with three links and after a repair's kept mark, while flags enter
their queue or four decided rows wait for their regions and flags to be
taken, and during a repair. The hand-over queue freezes every slot while it
holds four regions, the one pushed by the last decision included, and not
only a slot that hands a region over.

Counting. Row-line, row-above and root-list reads are always used, so they
count in the cycle after they return. A parent or fields read of the lookup
or the root-list check counts at the decision of its pixel, six slots or more
after the read, because only then is it known to be used. A root's fields
read that starts a repair (a damaged word or a merged-away mark) counts when
the repair starts instead, because the root that the repair finds may be the
open run's, whose record read does not count. The reads of a repair count in
the cycle after they return. A parent or fields read of a pixel that a job
clear drops before its decision is never counted.

For pixel (x, y) of row y:

- Row lines, word {y mod 3, x}: written when the pixel is taken from the
  input, read once at its first slot.
- Row-above line, word x: read once at the pixel's first slot (rows 1 to
  H - 1), then written with the pixel's own word after its decision (rows 0 to
  H - 1). The word row y - 1 wrote is the one row y reads.
- Root lists, word {y mod 3, x}: written after the decision of pixel (x, y)
  with the root if a run of a region not kept ends there, else with an empty
  entry; read once in the slot of column x of row y + 2.
- Parent words, for pixel p with label L above (a root entry at the time it
  was written):

  - a lookup is made when L names a region and p joins the pixel above or its
    row-above word carries a replay;
  - hop 1 reads L's word (or takes it from the window); if it names another
    entry P1, hop 2 reads P1's word (or takes it from the window); the root is
    what the last hop names;
  - a P1 taken from the window is the root, and no hop 2 is used. When a
    later slot of the window writes that root's parent word (it loses a
    merge in the row), the root becomes the winner that the write names, with
    no read. In the 3 x 4 frame above, pixel (2,3) takes the entry of (0,1)
    from the replay of (2,1), and then that of (0,0) from the merge of (2,2). A root read from
    the RAM follows the later writes of the window in the same way;
  - writes after the decision, first the creation (p starts a region and its
    new entry names itself) or the loser of a merge (names the winner), then
    the replay (the loser recorded above names the root of L after p's
    merge).

- Fields words:

  - the lookup reads the root's word, unless the root is that of the run
    being labelled, kept or not (its record is in the pipeline), or the
    window has it;
  - the root-list check of the entry read in the pixel's first slot reads the
    entry root's word (or takes it from the window);
  - writes after the decision, first the merged-away mark of a merge's loser
    or the kept mark of a region above that a kept run meets (or that a
    damaged word keeps), then the record of the run's root when a run ends
    there (a kept mark if the run is kept), then a kept mark that a repair of
    a root-list check adds (third write cycle, the next slot is frozen). The
    repair's mark is written in the two extra rows too, and it is left out
    when the pixel's run takes the root found, whose run end writes it;
  - a run that starts under a kept label, or under a region whose record is
    a kept mark (read, taken from the window or set by a repair), names no
    entry: the pixel makes no creation write, and the run end writes no
    fields word and an empty root-list entry. A run that starts under a
    region not kept names its root, also when the pixel takes the region
    past a limit.

- Links: after the decision, the join of list A, the join of list B and the
  append, one a cycle. A pixel with all three freezes the next slot.
- Free list: a take at the decision of a pixel that starts a region, once the
  counter is spent, uses the head word and, when that is uncorrectable, the
  next. The words are read ahead, and a free-list read counts when its word is
  taken or dropped at a take, never when it is read ahead; words still read
  ahead at the end of the job never count. Writes after the decision: the
  entry handed over by the root-list check, then the entry of the pending
  word that leaves.
- Pending list: at the decision of a labelled pixel, the head leaves when it
  is due, or when it is uncorrectable and at least three labelled pixels have
  been decided since its push, and its read counts then. A word pushed into an
  empty list is read back only four cycles after its decision, so a damaged
  word is not looked at before its third pixel; a clean word is due much
  later. Writes after the
  decision: the pushes of the pixel, in the order given under Region pool.

Double errors and repairs
~~~~~~~~~~~~~~~~~~~~~~~~~

A corrected read only counts. An uncorrectable read counts once and has the
following outcome. A flagged pixel's slot is passed on ``flag_slot`` before
``rows_labelled`` counts the row being labelled, and a pixel that several
causes of one decision flag is passed once.

.. list-table::
   :header-rows: 1

   * - Word read
     - Outcome
     - Flagged pixel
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
     - the region of the root that repair 1 finds from the word's entry is
       kept
     - the pixel above
   * - fields word of the root, at a lookup
     - the region of the root that repair 4 finds from that root is kept
     - the pixel above
   * - fields word of an entry's root, at a root-list check
     - the region of that entry is kept (repair 2); the entry is not handed
       over
     - the entry's pixel
   * - free list, at a take
     - the word is dropped and its entry is not used again in the job; the
       next word is taken, and when it is damaged too the region is kept
     - the taking pixel
   * - pending list, when it leaves
     - its entry is not freed and not used again in the job; no region
       changes
     - the pixel decided in that slot

The pixel above p (its label led to the lookup) and the entry's pixel (its run
end wrote the root-list word) belong to the region that owns every word the
lookup or the check reads, so they stand for the region as the word's slot
did when records were kept per slot. Every read of a repair flags the pixel
of the lookup or check that started it.

A pixel needs a repair when its token, with the writes of the decision just
before it applied, still holds a damaged word or a root marked merged away.
A root that the last replay has corrected therefore starts no repair.
The pipeline freezes for a repair, before the pixel's decision, and then
reads, with no window, after every write of the pixels before.

Every repair finds a root with the same search from an entry S. It reads S's
parent word. A clean word that names S ends the search at S, and one that
names another entry goes on from that entry. When the parent word is
damaged, the search reads S's fields word: a clean merged-away mark goes on
from the winner that the mark names, and any other fields word, damaged
included, ends the search at S. A search has a limit of parent reads, four
in repair 2 and three in repairs 1 and 4 (in repair 1 counted from the winner
that S's fields word names). A mark that is followed counts through the
parent read of its winner. The read that reaches the limit ends the search
at its own entry, whatever its word holds. When that word is damaged, repairs
1 and 4 still read the entry's fields word, which counts and flags, but
follow no mark in it, and repair 2 reads no fields word. The entry where a
search ends is the root found. The repairs are:

1. Damaged parent word of entry S at a lookup: S's fields word. If it marks
   S merged away, a search from the winner it names; else S is the root
   found. The root found gets a kept mark with the pixel's decision, or the
   run being labelled is kept if it is that root.
2. Damaged fields word at a root-list check: a search from the entry; the
   root found gets a kept mark (third fields write) or the run being labelled
   is kept. Here the run being labelled is the run of the pixel after its
   decision when it holds the root found: the open run with that root, a run
   that the pixel starts under it, or a run whose merge at the pixel takes
   it, as winner or as loser. That run is kept. When the run names the root
   found, the third write is not made and the run end writes the kept mark;
   when the root found loses the merge, the third write follows the
   merged-away mark. In the two extra rows there is no run, so the third
   write is always made.
3. A root whose fields word says merged away, which only a lost replay
   causes: the parent words from that root, up to four reads, then the fields
   word of the root found. The fourth read ends the hops at its own entry
   unless its word is damaged; the pixel then proceeds with that record. A
   damaged fields word here keeps that region as in the table. A damaged
   parent word met on these hops is repaired as in repair 1 from its entry,
   so the root that it leads to gets a kept mark.
4. Damaged fields word of the root at a lookup: a search from that root. The
   root found gets a kept mark, or the run being labelled is kept if it is
   that root, as in repair 1. The root that the lookup reached names itself
   unless a lost replay left it merged away, so the search usually ends with
   one clean parent read.

Each read of a repair counts. A parent word stays damaged until it is
written again, so every later lookup that reads it meets it once more,
counts, and is repaired the same way. A kept mark written by a repair, or
because a record read was damaged, frees nothing (see Region pool).

With these repairs a region is kept whole however many of its record words
are damaged, except when a search ends at an entry whose parent and fields
words are both damaged, or at its read limit on an entry that is not a root.
That entry is taken as the root found. When it is
in fact a merged-away entry, the kept mark lands on it and not on the
region's root, so only the pixels labelled under that mark from then on are
kept (the repaired pixel and the rest of its run, when a lookup started the
repair), together with every region that a kept run meets later. A
check in the two extra rows labels no pixel after it, so its mark keeps
none. The region's root keeps its record without the pixels kept under the
mark, and it is handed over and decided by that record. The read limit
bounds the freeze of a repair. For the two damaged words, no other word names
the winner of a merged-away entry, so no read of a repair can find the root.
Finding it another way would take a search of the held rows' labels or a
pass over a row's root lists, up to W reads, and a row end has 14 cycles, so
the labeller keeps this outcome and the interface specification states it.

Outputs to the unit
~~~~~~~~~~~~~~~~~~~

The port list is the one of the interface above. ``rows_labelled`` steps by
one, and counts row y only after every region and flag that the decisions of
row y produced has been taken; a flag raised in row y names a slot of row
y - SPK_ROWS - 1 or later. ``label_done`` follows the check of row H - 1.
An internal summary, ``ram_busy``, is high in every cycle in which a
labeller RAM may be read (the cycles of running slots and repairs) or is
written, so it covers every select; the bound checker asserts this. It is low
before ``job_start`` and from the second cycle after ``label_done``, and low
in a bypass job. It is no port, so that the labeller's layout run does not
time it.

Rate
~~~~

The labeller takes one pixel every two cycles and adds fourteen cycles at the
start of each row, for the seven empty slots. It freezes one slot after a
pixel that writes three links (a merge of two regions of two pixels or more,
which joins both lists and appends), about one slot for each flag, while the
hand-over queue of four regions is full, and for a repair. The row lines hold
three rows, so the input runs up to two rows ahead of the labelling.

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
     - 1, 1
     - the unit's gated clock and its reset from asg_pwr, also low in the
       cycle after each job_clear
   * - job_start, job_clear
     - in
     - 1, 1
     - start of a job, end or abort of a job, one cycle each
   * - par_width, par_height
     - in
     - 16, 16
     - job size, stable for the job and copied at job_start
   * - par_spk_size, par_spk_diff
     - in
     - 8, 8
     - SPK_SIZE (0 selects the bypass) and SPK_DIFF, stable for the job
   * - s_in_*
     - in
     - 16 + 8 + 2
     - median disparity, confidence byte, eol, eof from asg_post
   * - m_out_*
     - out
     - 16 + 8 + 2
     - disparity, confidence byte, eol, eof to asg_wr
   * - ecc_corr_cnt, ecc_uncorr_cnt
     - out
     - 4, 4
     - reads of the rows block's RAMs that completed in the previous cycle
       with that outcome, plus the labeller's counts (see Counting above),
       registered

Bypass
------

With SPK_SIZE = 0 the unit passes ``s_in_*`` to ``m_out_*`` and
``m_out_ready`` to ``s_in_ready`` through a multiplexer. The input stage sees
no valid pixel, the labeller sees no job start and no RAM is selected, even
where the unit clock runs.

RAMs of the rows block
----------------------

Every RAM of the unit except the labeller's is split into SPK_HELD banks, one
per held row, so that the input, emission, walker and flag accesses of one
cycle find their banks free (see Bank access below). Each bank is an
``asg_ram_1p`` of MAX_WIDTH words addressed by the column. All of them count
in RAM class 6.

.. list-table::
   :header-rows: 1

   * - RAM
     - Word
     - Banks x depth x (data + check) at 1024 / 16
     - Macros at 1024 / 16
   * - delay store
     - {confidence, disparity}
     - 20 x 1024 x (24 + 6)
     - 20 x 1024x32
   * - marks
     - {0, removed}
     - 20 x 1024 x (2 + 4)
     - 20 x 1024x8
   * - links
     - next slot of the list
     - 20 x 1024 x (15 + 6)
     - 20 x 1024x32

The mark word carries a zero pad bit. With one data bit a bank of 1024 words
would store exactly 4,096 bits and be built from flops.

The walker's address FIFO is 256 entries of flops, not a RAM, so it carries no
SECDED code. Its contents depend on how the labeller built the lists, so the
effect of a flip in it could not be modelled.

Schedule of the rows block
--------------------------

These are all the reads and writes of the unit's RAMs for pixel (x, y), in
bank y mod SPK_HELD at address x. The labeller's writes of links follow its
own schedule.

- Delay store: one write at input, one read at emission. For each flag on the
  pixel, one read and one write-back between the two, always in that order.
- Marks: one write of 0 at input. One write of 1 by the walker if the pixel's
  region is removed, after the clean walk of that region. One read at
  emission.
- Links: for every region handed over for removal, the walker reads the link
  word of each slot of the region once, except the tail of list A and the tail
  of list B, until it meets an uncorrectable word. The link words of kept
  regions are never read.

Each read counts once in ECC_CORR or ECC_UNCORR of class 6. A flip armed on
the input write of a mark word is replaced by the walker's write when the
pixel is removed, and is then never read.

Double errors in the rows block
-------------------------------

.. list-table::
   :header-rows: 1

   * - Word read
     - Outcome
   * - delay store, at emission
     - the pixel leaves as 0xFFFF with confidence 0x40 and is not counted as
       removed; it took part in the region search as it came, because the
       labeller has its disparity from the stream
   * - delay store, at a flag write-back
     - the word is written back as {0x40, 0xFFFF}, so the pixel leaves as
       above; the emission read is then clean, and a marked pixel whose word
       holds disparity 0xFFFF is not counted or written as removed, because
       every marked pixel came in valid
   * - mark, at emission
     - the pixel leaves as it came, with MEMERR set
   * - link, by the walker
     - the walk stops, no slot of the region is marked, so the whole region
       leaves as it came, and the slot whose link word was read is flagged

Input stage
-----------

The input stage counts columns and rows of the job itself; the bound checker
compares ``s_in_eol`` and ``s_in_eof`` with that count. Pixel (x, y) is
accepted when the labeller is ready and its slot is free, that is, when pixel
(x, y - SPK_HELD) has been read for emission. The accepted pixel is written
to the delay store, its mark is cleared and its disparity goes to the
labeller in the same cycle.

Emission
--------

Row e may leave once ``rows_labelled`` has reached e + SPK_ROWS + 2 and the
walker has finished every region that it had taken when ``rows_labelled``
reached that value. Each time ``rows_labelled`` reaches k >= SPK_ROWS + 2, the
count of regions taken is queued (four entries, which the store size bounds).
Once the walker has ended that many walks, the count of FIFO entries
committed so far is latched for the head entry. The entry leaves, releasing
one row, once marking has taken that many entries and no flag write-back is
pending or waiting. After ``label_done``, with every walk ended, every entry
marked and no flag pending, all remaining rows are released.

Emission reads the store word and the mark of each released pixel once, in
raster order, and regenerates eol and eof from its own count. The words arrive
two cycles later and go to an output queue of four entries. A read is issued
only while the queue has room for it and the reads in flight, so
back-pressure from asg_wr never repeats a read. Emission reads up to one pixel
a cycle.

Walker
------

The walker takes one region at a time. It visits one slot a cycle: it pushes
the slot into the address FIFO and, unless the slot is the tail of its list,
reads its link word. The word arrives two cycles later and names the next slot
of the same list, which is visited in that cycle, so lists A and B alternate
and keep one read a cycle. A list whose next read meets the labeller's link
write in the same bank waits a cycle, and the other list goes first. The
walk ends when both tails have been visited. A region takes its area plus one
cycle to walk when nothing waits.

Entries of the walk in progress lie above a commit pointer. A clean walk
moves the pointer over them. An uncorrectable link read, or a walk that has
visited as many slots as the area without reaching both tails, drops them.
After a damaged read the walker hands the owning slot to the flag write-back
and takes no new region until it is accepted. The walker reports each walk
that ends, and its FIFO pointers count entries over the job, which is what
the region barrier compares.

Marking runs one stage behind the FIFO head at one slot a cycle, in parallel
with the next walk. The FIFO holds 256 slots and never fills: a walk starts
only after the previous one has committed, and from then on marking takes one
entry a cycle while the walk pushes at most one, so it holds at most the 255
slots of one region. The checker asserts the bound. At most 4,096 bits
(SPK_ROWS 32 at MAX_WIDTH 1024), the FIFO stays within the size that
synthesis accepts as flops. A visit is written into the FIFO a cycle after it
is made, and marking takes an entry that is still in that stage from the
stage, which only a region of one slot needs.

Flag write-back
---------------

A flag reads the slot's store word and writes it back with MEMERR set two
cycles later (or as {0x40, 0xFFFF} when the read is uncorrectable). One flag
is handled at a time. Walker flags go before labeller flags.

Bank access
-----------

Every bank takes at most one access a cycle:

- the input writes the store and mark banks of the input row;
- emission reads the store and mark banks of the emission row;
- flag write-backs use the store bank of the flagged row;
- the walker writes marks in the banks of its region's rows and reads links;
- the labeller writes links and goes first in a link bank.

The input row and the emission row share a bank only when the input is
SPK_HELD rows ahead, behind emission in the row. Emission then waits while
an input pixel is offered. A flagged or marked row has been labelled and has
not started to leave, so its bank is neither the input nor the emission bank.
The bound checker asserts each of these.

Flow control
------------

At one pixel every two cycles the input waits only when a row may not leave
in time. Row e leaves during the input of row e + SPK_ROWS + 3, so the store
has one row of slack. A walker burst beyond that slack stalls the input until
the row is released. The output order never changes.

Job start and job clear
-----------------------

job_start and job_clear return every part of the unit to idle and drop the
rows held. The labeller gets job_start only with the filter on. A new job
reads no RAM word before writing it: every store and mark word is written at
input before emission reads it, flags and marks go only to labelled pixels,
and links are read only for regions the labeller built in the job. A read in
flight at job_clear is cut by the unit reset.

The width and height are copied at job_start, so the input takes no pixel
between a reset and the first job_start. The bypass select is taken from
``par_spk_size`` directly, because the unit clock does not run in a bypass job.

Assertions
----------

``dv/sva/asg_spk_sva.sv`` binds one checker to ``asg_spk_rows``, one to the
region hand-over between the labeller and the walker in ``asg_spk``, and one
to ``asg_spk_walk``. They check:

- every handshake (input, output, labeller pixel, region and flag, walker
  flag): valid held until ready, data stable;
- the input markers against the own count, and each output pixel once in
  raster order with its markers, nothing after the last;
- emission never reaching a row before it is input, and the input never more
  than SPK_HELD rows ahead;
- ``rows_labelled`` stepping by one and never ahead of the input, the region
  barrier never overflowing;
- marks only in labelled rows that have not started to leave, flag
  write-backs only in input rows that have not started to leave;
- every RAM address inside the job width and the held banks, at most one
  access a cycle per bank;
- no RAM select and no output of the filter path in bypass;
- the walker never reading the link word of a tail, visiting no slot twice
  and exactly the area of a region in a clean walk, marking exactly the
  slots of its clean walks in order and no slot of an abandoned walk, and
  flagging the slot whose link word was damaged;
- the address FIFO within 256 entries and its commit pointer between its read
  and write pointers.

Verification
------------

``dv/unit/asg_spk`` drives the unit with post-median planes and checks the
output stream bit-exact against the speckle reference model. Its
``cases.py`` writes the cases from the speckle case generator into the run's
log folder before the build (``make test-unit``). The cases cover the bypass
at widths 64 and 333, widths 16, 64 and 333, heights 8 and 12, SPK_SIZE 1, 100
and 255, SPK_DIFF 0, 16 and 255, and the blob, comb, U, spiral, sliver,
border, checkerboard, limit, dense and random scenes. Each job runs with
random input gaps and output back-pressure, and checks the pixels that
enter the output queue as removed against the model's count, and the SECDED
counts.

After the cases the testbench runs one paced job (one pixel offered every
second cycle, no back-pressure) and fails if the input needs more than two
cycles a pixel plus one row. It then injects single and double flips into a
store word and into the mark word of a kept pixel, and a double flip into the
mark of a removed pixel, with the expected stream adjusted by the rules
above. It also aborts a job and resets the unit in mid-frame with rows held,
checks that nothing leaves afterwards, and runs the case again bit-exact.

Link-word injection is not part of this testbench, because which slots of a
region are list tails depends on the labeller.

``dv/unit/asg_spk_walk`` runs the walker alone against a link RAM model with
the wrapper's two-cycle read. It builds the two lists of each region itself,
with a stale link in each tail, and hands over regions of 1 to 4 slots, of
255 slots, and 300 random regions of which one in ten has an uncorrectable
link word of a slot that is not a tail and one in ten is given an area one
short of its slots. The labeller writes a random bank in 30% of the cycles
of the random part. The testbench checks that every slot of a clean walk is
marked once and no slot of an abandoned walk, that walks end and are marked
in order, and that each damaged walk flags its slot. It requires 8 regions of 255 slots
back to back to take at most 256 cycles each plus the marking of the last,
and 64 regions of one slot at most two cycles each. It also clears the walker
in mid-walk and runs two more regions.

Timing
------

We time the unit alone with ``make synth-unit UNIT=asg_spk`` at 1024/16 and
the slow corner, against ``asg.sdc``, on 2 threads. The labeller is not in
the tree yet, so ``RTL_F`` names ``rtl/asg.f`` plus a synthesis stand-in of
``asg_spk_label``: a shift register of the pixel input whose taps drive every
labeller output. Paths from the labeller therefore start at flops, and the
labeller's own logic and RAMs are not counted. The stand-in is not part of
the tree. Before is the RTL ahead of the timing pass, after is the current
RTL.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells
     - 36,426
     - 36,326
   * - Registers
     - 5,864
     - 5,919
   * - Macros
     - 60
     - 60
   * - Area, macros included (mm2)
     - 7.173
     - 7.174
   * - Setup slack, estimate (ns)
     - -0.665, link word read by the walker to ``ram_busy``
     - -0.147, link word read by the walker to ``ram_busy``
   * - Setup slack, plain (ns)
     - -1.271, ``par_width`` to ``em_bank_reg``
     - -0.472, link word read by the walker to the link bank enables

The pass made three changes:

- ``width - 1``, ``height - 1`` and the height are copied at job_start. The
  paths from ``par_width`` and ``par_height`` into the row counters (plain
  -1.271 ns) now start at these copies.
- ``ram_busy`` is formed from the RAM requests instead of the bank selects,
  which takes the bank decode and a 60-input OR off the walker's link read.
  Every request names a bank below SPK_HELD, so the two agree.
- The walker writes its visits into the address FIFO a cycle late. The visit
  decision had reached the enables of all 256 entries (plain -1.028 to
  -1.347 ns during the pass).

By the estimate, every path but one meets the clock. The worst of each kind:

.. list-table::
   :header-rows: 1

   * - Kind
     - Path
     - Slack, estimate (ns)
   * - register to port
     - link word read by the walker to ``ram_busy``
     - -0.147
   * - port to port
     - ``par_spk_size`` to ``m_out_disp`` (bypass)
     - +0.070
   * - port to register
     - ``rst_n`` to a delay-store read register
     - +0.459
   * - register to register
     - link word read by the walker to the FIFO write stage
     - +0.675

The unit top had a ``ram_busy`` output, a summary of its RAM selects for the
idle checker, and the path into it was the only one that missed by the
estimate. The idle checker holds every RAM wrapper to the idle rule by
itself, so the port was taken out. The summary stays inside the rows block
for the bound checkers, and the figures above were taken before that change.
The labeller's summary went the same way later: as an output of the
labeller it missed setup by 0.280 ns at the slow corner in the labeller's
layout run, and it is now a wire read by the checkers only.

The bypass multiplexer stays combinational too, since it passes the stream
while the unit clock is off. Its paths are the only ones of the unit that
run from port to port and so see both port delays. In the engine the select starts at the active parameter
register of asg_regs and the data at the output queue of asg_post, and both
end at the registered inputs of asg_wr (its pack registers and pixel
counters). The ready runs from the run flag and FIFO flags of asg_wr back
into the output queue of asg_post.

The worst plain path is the walker's loop from the returned link word to the
link bank enable of the next slot, which the estimate gives +0.74 ns. It is
the loop that keeps one link read a cycle, so it is not cut. The input's slot
check and the delay-store address multiplexer are on no failing path by
either figure (plain +0.025 ns at worst, from the emission row into the
selects of the delay-store banks), so they were left as they were.
