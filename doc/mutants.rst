Mutation check
==============

The mutation check measures whether the tests would notice a plausible
one-line mistake in the RTL. Each mutant is a deliberate test bug: it is
applied to a copy of the tree, never to the product, and the copy is thrown
away after its run. The table ``dv/mutants/mutants.tsv`` holds 69 mutants,
26 of the first draw and 43 of six later ones. The first 30 were drawn once
across the units by ``dv/mutants/draw.py``, about half of them in control
logic. M32 to M35 were drawn later on the lines
of the cache mode of asg_rcache, two in control logic and two in the
datapath, and the table was committed before they were run. Each row names
the file and line, the old text, the new text and the check that catches it.
The table is not redrawn. A row leaves it only if it does not build or its
line is gone, and later draws only add rows. M09 left the table when the
event counters of asg_regs were rebuilt for timing and its line was gone.
M08, M15 and M27 left it when the timing cuts of asg_sgm rewrote the lines of
the row-path window and the neighbour terms. M36 to M38 were then drawn on
``asg_sgm_hpath.v`` and ``asg_sgm_rpath.v`` with the seed ``asg-mutants-3``,
and the table was committed before they were run. M39 to M46 were drawn with
the seed ``asg-mutants-4`` on the files of the speckle filter
(``asg_spk.v``, ``asg_spk_walk.v`` and the five ``asg_spk_label*.v``), four in
control logic and four in the datapath, and the table was committed before
they were run. A row whose line has moved keeps its id with the line number
of today's RTL. M39 and M44 moved with their lines to ``asg_spk_rows.v`` when
the delay store and emission left the unit top.

M46 left the table when the speckle labeller was moved onto pool entries. Its
line, the root-list forward of ``asg_spk_label_look.v``, now compares entry
numbers rather than slots, so its old text is gone. The same rework gave the
labeller the new file ``asg_spk_label_pool.v``, and M47 to M56 were drawn on
it and on the changed lines of the other five ``asg_spk_label*.v`` files with
the seed ``asg-mutants-5``, five in control logic and five in the datapath.
The table was committed before they were run. Their ids start at M47, so the
id of the removed M46 is not given to a new row.

M40 left the table when the labeller's write history stopped resetting its
data fields: its line, the reset of the whole third history event in
``asg_spk_label.v``, is gone, and only the write valid bits of the events are
reset now. M57 to M66 were then drawn with the seed ``asg-mutants-6`` on the
lines of the labeller that this change and the repairs' root search added or
changed, as listed by ``git diff -U0`` against the labeller before them (43
candidate lines, 9 of them control), five in control logic and five in the
datapath. The table was committed before they were run.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
   * - ``asg_spk_label.v``
     - 191-199, 312-314, 316, 321-335
   * - ``asg_spk_label_look.v``
     - 416-417, 419, 435
   * - ``asg_spk_label_exec.v``
     - 393-400, 509, 561-578
   * - ``asg_spk_label_fix.v``
     - 64, 155-182, 187, 199, 206-221, 243-244, 246, 266-268, 270, 276-277

M67 to M76 were drawn with the seed ``asg-mutants-7`` on the lines that
stripe mode added or changed in ``asg_regs*.v``, ``asg_wr*.v``, ``asg_rd*.v``
and ``asg_rcache*.v``, five in control logic and five in the datapath. The
table was committed before they were run. The list of candidate lines was not
kept with the draw, so only the ten drawn lines are given here. None of them
fell in ``asg_rd*.v`` or ``asg_rcache*.v``.

.. list-table::
   :header-rows: 1

   * - File
     - Drawn lines
   * - ``asg_regs.v``
     - 685
   * - ``asg_regs_pass.v``
     - 176, 177, 200, 298
   * - ``asg_wr.v``
     - 157, 192, 194, 196, 589

A file given to ``draw.py`` as ``file:first-last`` (spans separated by
commas) is drawn from those lines only. The cache-mode draw used the seed
``asg-mutants-2`` on ``asg_rcache_tap.v``, ``asg_rcache_tag.v``,
``asg_rcache_fill.v`` and ``asg_rcache_quad.v`` whole, lines 135-145 and
183-325 of ``asg_rcache.v`` and lines 101-104 and 129-133 of
``asg_rcache_data.v``.
The labeller draw took ``asg_spk_label_pool.v`` whole and, in the other five
files, the lines that the rework added or changed, as listed by ``git diff -U0``
against the labeller before the rework (136 candidate lines, 36 of them
control):

.. list-table::
   :header-rows: 1

   * - File
     - Lines
   * - ``asg_spk_label.v``
     - 51-52, 58-61, 218-219, 233-234, 325, 327, 333, 338-376, 379-391,
       404-405, 422, 424, 431-434, 447, 466-467, 495, 505-506, 555-565, 570,
       574-620, 623-669, 690, 720, 745-748, 759-771, 773
   * - ``asg_spk_label_look.v``
     - 7, 9-12, 38, 40, 43, 49, 51, 77-78, 87, 93, 96, 105, 120, 122, 132,
       136, 138, 163, 165, 168, 170, 181, 194-195, 204-205, 240, 254-255,
       257, 262, 266, 271, 273-274, 276, 288, 297, 307, 310-311, 321, 325,
       341, 346-347, 358, 368, 379, 392
   * - ``asg_spk_label_exec.v``
     - 8, 12-15, 32-36, 40-51, 57-76, 114-121, 158-159, 166-167, 169-174,
       176, 210, 212, 221-222, 227, 240-241, 244, 322, 334-337, 342, 362,
       384, 402, 411-423, 428-429, 442-446, 448-449, 451, 454, 460, 462, 465,
       497, 499, 501, 520-522, 531, 540, 547-548, 550-555, 580, 582
   * - ``asg_spk_label_fix.v``
     - 7, 9, 20, 26, 28, 32, 39-47, 68, 80, 93, 131-138, 147-148, 155, 159,
       168-174, 176-179, 186, 189, 202, 205, 215-216, 227-232, 235, 246-247,
       268
   * - ``asg_spk_label_out.v``
     - 18-19, 52-54, 61-62, 161, 163-170, 173, 175-179, 182, 184-185, 192,
       194-195, 203, 208-209, 232-233

Running
-------

``make test-mutants`` runs ``dv/mutants/run.py``, which copies ``rtl/``,
``dv/`` and ``tools/`` to ``build/mutants/<id>/``, applies the row and runs
its check. A row
whose line has moved since the draw is found by its text. The check column
takes four forms:

.. list-table::
   :header-rows: 1

   * - Check
     - Passes when
   * - ``unit:<unit>``
     - the unit testbench fails in the simulator
   * - ``top:<TEST-ID>``
     - the top-level test fails
   * - ``top:<TEST-ID>/<assertion>``
     - the top-level test fails and its log names the assertion
   * - ``eqy:<file>``
     - eqy proves the original and the mutated unit equivalent (status PASS)
   * - ``waived: <reason>``
     - never, the row is listed and counted as waived

A failure counts as a kill only if it is a test failure, and this includes an
assertion, a mismatch and the testbench's cycle watchdog. A build error, a
wall-clock time-out or a proof that does not end in PASS is a failure of the
check, as is a row without a check. The last line of the run is
``N passed, N failed``, where a row passes when it is killed or proved.
``run.py --find`` tries the unit testbench and then a fixed list of top-level
tests on every row and writes the first that kills it into the table.
A top-level check runs its test with the top-level runner's own command,
build parameters, RAM path, seed and random start state included, so
TOP-RAM-01 runs on the synthesis path of the RAM wrappers. Before, the check
ran without the seed and the random start state, and TOP-ABT-01 then failed
on the unmutated tree, so ``--find`` could report a kill that was not one.
Every row was run again with the runner as it is now.

The copy must hold ``tools/``, because the unit runner reaches the simulator
through the hook there. All 26 unit rows were run with the full copy, and
each failed on a mismatch, an assertion or the watchdog of its testbench.

With six rows at a time on eight cores, the 26 test rows take about two
minutes. The M35 proof takes about 15 seconds, M17 about two minutes, M04
and M07 about five minutes each and M34 four to six, so the proofs set the
length of the run. A
test row and a proof are each stopped after 15 minutes. On a loaded machine
the proofs can run past that: with a load average of about 40 on the eight
cores, M07 took six minutes and M04 took 17.

The 17 rows of the speckle filter are quick. With three rows at a time and
a load average of about 12, M39 to M45 took 46 seconds and M47 to M56 took
95 seconds. The longest are M55 and M56, which leave the pool registers
unknown after reset and run the pool testbench to its watchdog. An assertion
that fails in every cycle of such a run writes up to 3 GB to the log (M49
and M55), and the unit runner holds that output in memory. In the first run
of M55 the runner was stopped for want of memory, so its exit code was not
the testbench's. That run is not counted, and M55 was run again alone, where
it failed on ``a_enables_known`` of the RAM checker and on the watchdog.

Equivalence proofs
------------------

Fifteen mutants survived every test and were found equivalent on reading
the RTL, so no test can kill them. Thirteen are proved and two are waived. A proof runs eqy on the unit at its
default parameters, with the original RTL in ``gold/`` and the mutated copy in
``gate/`` of the row's build folder. Submodules that the mutant does not touch
are the same on both sides, so they are kept as black boxes and eqy proves
their inputs equal.

* M26 changes combinational logic only. It differs at ``start_groups == 2``,
  where both forms give 1, and the SAT strategy proves every register's next
  state equal.
* M04 changes a reset value. Both sides start from reset, the changed register
  and the run and first line stage valid flags that guard its use are left
  unmatched, and the sby strategy with the PDR engine proves that the value is
  never read before ``job_start`` loads it, over all later inputs, including
  further resets and clears. The valid flag joined when the line stage began to
  read the width one cycle after the slot step.
* M07 adds an iteration to the group read loop of ``asg_cost_window`` that
  writes past the end of ``ham_next``, and the write is dropped. The SAT
  strategy did not finish the ``ham_reg`` partition, which holds all 80
  popcounts, in 10 minutes, because it compares the two adder trees without
  merging them. That partition is therefore given to ABC's PDR engine, which
  hashes both sides into one structure, and the proof ends in four to five
  minutes.
* M17 changes the reset value of the burst start beat in ``asg_wr_pack``,
  which ``job_start`` reloads before any pixel is taken. The pixel handshake
  reads ``s_out_ready``, an output port of ``asg_wr``, and eqy cuts partitions
  at ports, which separates the handshake from the run flag. The config
  therefore amends ``s_out_ready``, which keeps its logic inside every
  partition that reads it. The 16 burst queue entries, the only partitions
  that read the start beat, are pinned to PDR, so they are proved from reset
  in two-valued logic. The proof takes about two minutes.
* M35 changes ``>`` to ``>=`` where the fill stage limits the last row of a
  band to the image. The two forms differ only when the band ends on the last
  image row, and both then give that row, so the SAT strategy proves every
  register of ``asg_rcache_fill`` equal, in about 15 seconds.

* M34 runs the tag compare of the lookup stage over a fifth way, which is the
  first way of the next set, or line 16 past the last set. The proof runs on
  ``asg_rcache_tag`` in a harness (``dv/mutants/eqy/M34_tag.v``) that forms
  each set from its key, as the tap stage does, and registers every output,
  to keep eqy from cutting the stage at its output nets. It rests on one
  invariant of the stage: every valid line holds a strip of its own set, so
  the fifth way never hits. The formal run ``rcache_tag`` proves that
  invariant on the unmodified stage by k-induction, under the same rule for
  the sets (``dv/formal/README.rst``), and the bound checker
  ``asg_rcache_tag_set_sva`` asserts it in every simulation. The harness holds
  the stage (no tap is taken) and clears its outputs in any state that breaks
  the invariant. Those states are unreachable, so the harness changes neither
  side, and every register can then be matched, so the SAT strategy proves
  each register and output equal for any matched state. The shifts that read
  line 16 are mapped to gates before ``setundef``, so the undefined bits they
  fill in are taken as 0, as a four-state simulator treats the condition,
  and are not left free for the solver. The proof took 3.5 and 6 minutes
  in two runs.
* M65 stops clearing the valid bit of the labeller's front token at a reset
  or job command. The lookup stage's first token register is the only reader
  of the front token, and it takes the token only in the second cycle of a
  running slot, after the first cycle has loaded it. The proof reads the
  labeller with its lookup stage flattened in (by the Verilog front end, as
  the labeller's proofs do) and its other submodules boxed. The front token
  and the slot's second-cycle flag are left unmatched, the flag starts from
  its reset value, and ``slot_b`` is amended, as it feeds boxed submodules and
  would otherwise cut the flag from the register that it loads. The SAT
  strategy then proves every register and boxed input equal, in about one
  minute.

  The first runs of this proof failed on the original side. Yosys took the
  loop indices that the lookup shared with the later blocks of the stage as
  driven from several processes and resolved them to a constant, so its
  model of the lookup missed lines that hold the key. Those blocks now have
  their own indices. The lookup keeps its own, so the mutated line is
  unchanged.

* M71 widens the zero fill of the next pass width before the value is cut
  back to the register width, so the register takes the same bits. The proof
  runs on ``asg_regs_pass`` alone, and the PDR engine proves every register
  equal in about 15 seconds. The SAT strategy at depth 5 also passed the
  control pair below, which fills the upper bits with ones, so M70 to M72 use
  PDR alone.
* M70 resets the AW pass tag to 1. After a reset or clear the burst queues
  are empty and no pass has started, so the tag takes the packers' tag in the
  first cycle, before any burst can be offered. The tag, the started flag and
  the counts of both burst queues are left unmatched and start from their
  reset values, and PDR proves every register equal in about four minutes.
* M72 resets the last column of a row to all ones, which ``job_start`` loads
  before the run flag lets a pixel be taken. The proof is set up as for M17,
  with ``x_last_reg`` and the run flag unmatched, and takes about three
  minutes.

M68 and M69 reset the grid and input start offsets of the next pass in
``asg_regs_pass``. The offsets and the address sums that follow them are
loaded in every cycle, and the changeover that reads the sums is at least
four job states away from a reset. Their proofs run on ``asg_regs`` with the
pass and job controllers flattened in, with PDR alone, and pass on the RTL
whose job controller drives ``unit_clear``, ``job_clear`` and ``job_stop``
from registers. On the RTL before, PDR found the advance in the second cycle
after reset in the partitions of the pass address registers, which we did
not explain.

As a check that each set-up can fail, we ran it once on a pair that is not
equivalent:

* M26 with ``start_groups < 4``, where eqy failed on ``slot_last_reg``
* M07 with ``<`` in place of ``<=`` in the bank row select, where PDR found
  ``ham_reg`` not equivalent
* M17 with the ``job_start`` load of the start beat removed from both sides,
  so that the first burst of a job reads the reset value, where PDR found the
  burst queue entries not equivalent
* M35 against a fill stage that compares ``band_top + 6`` instead, where eqy
  failed on ``last_row_reg``
* M34 against a lookup that leaves out the last way (``w < WAYS - 1``), where
  eqy failed on the age, key and output registers of ``asg_rcache_tag``
* M65 with the front token loaded only when a pixel or row is issued, so that
  a slot without one passes on the token before, where eqy failed on the
  lookup stage's first token register
* M71 with ones in place of the zero fill, where PDR found ``next_width_reg``
  not equivalent
* M72 with the ``job_start`` load of ``x_last_reg`` also removed from the
  mutated side, where PDR found the column and row counters and the done
  flags not equivalent
* M70 with the reload of the AW pass tag also removed from the mutated side,
  where PDR found the AW arbitration and the burst queue pointers not
  equivalent

A planted fault in the allocation (the victim line taken in the set of
operation 0 rather than of the missing operation) made the ``rcache_tag``
induction fail.

Two rows are waived, the most the requirements allow. Both are equivalent, but
their proofs need an invariant over pipeline state that we did not complete:

* M21 removes the job clear of the horizontal path's running minima and
  ``path_min_reg``. The first group and the first column of every job write
  them before they are read.
* M23 lets the third history entry of the cost sums be clocked at radius 0.
  That entry is not read at radius 0, and every row refills it before a wider
  window reads it, so the change costs power only.

Results
-------

Of M57 to M66, six were killed by the check named in the table and three by
tests added for them, and one is proved equivalent.
M62 sets the replay record's valid bit of a history event at reset, which
the window reads only together with the replay write, so the labeller's
output is unchanged; the new assertion ``a_history_replay_record`` of the
labeller checker, that the replay's record comes with the replay write and
with nothing else, kills it. M57 drops the keeping of the open run when a
root-list repair finds that run's own root, which no test reached, and
TOP-SPK-ECC-90 was added for it: a check that meets a damaged record while
the run being labelled is already the region's. M63 inverts the test for a
merged-away mark in the search of a root-list repair. It needs a
damaged parent word of a second entry that the check's repair reads before
any lookup does, and TOP-SPK-ECC-91 was added for it: a check in the first
extra row, after the last row merged three regions in one run. M58 counts
the parent reads of a root-list repair's search down after it follows a
merged-away mark, which matters only once a search has read three parent
words without a root. The interface specification now gives the outcome of
a search at its read limit, and TOP-SPK-ECC-92 was added for it: a check in
the first extra row whose repair follows a mark past a damaged word and
reads a fourth parent word, so that the search ends on a merged-away entry
and the region is removed. The mutant searches on to the region's root and
keeps the region. M65 is proved equivalent (see Equivalence proofs).

Of the stripe-mode draw, M67 to M76, five are killed by their unit
testbenches and five are proved equivalent. M67 makes every pass the last, M73 resets the grid
address register to all ones, and M74 and M75 break the reset and the
toggling of the pass tags of ``asg_wr``. The first top-level candidates of
``run.py --find`` hold no stripe test, so M68 to M70 first survived them; the
list now ends with five stripe tests. M76 clears the write error flag at every
pass start. An error that lands in the cycle a later pass starts is then lost,
and in a stripe job every earlier error ends the job at the changeover, so
only that cycle tells the mutant apart at the top level. It survived every
stripe test except TOP-STR-ECC-10, which fails on the unmutated tree as a
listed known issue. The ``asg_wr`` testbench now sends one error response at
a swept distance from the start of a second pass and checks that
``wr_done`` stays low until the clear. It kills M76 with the error classified
in the cycle of the pass start and with every earlier error, since the unit
bench starts the second pass regardless. M68 and M69 are discussed under
Equivalence proofs.

The check of ``run.py`` for ``top:`` rows runs the simulator without the
random initial state and the seed that ``run_tests.py`` gives it. In that
form TOP-ABT-01 fails ``a_bypass_stream`` on the unmutated tree, so
``run.py --find`` reports any mutant that reaches it as killed by it. We
did not use those verdicts: every ``top:`` check of M57 to M66,
TOP-SPK-ECC-92 included, was run once on the unmutated tree in the same way,
and it passed. M39, M41 to M45 and M47 to M56 were run again on this RTL and
are still killed by their checks.

All ten rows of the labeller draw were killed by the unit testbench named in
the table when it was committed, so no new test was needed. M39 to M45 were
run again on the reworked labeller and are still killed by their checks. Two
kills rest on assertions alone. M50 enables a fields write in the cycle after
a reset or clear, which lands on an entry that is written again before it is
read, so the labeller's output matches the model and only ``a_write_live`` and
``a_record_owner`` of the pool checker fail. M56 leaves the pool counts unknown after reset, and
the pool testbench stops at its watchdog.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Class
     - Result
   * - M01
     - census
     - data
     - killed by the ``asg_census`` testbench
   * - M02
     - warp
     - data
     - killed by the ``asg_warp`` testbench
   * - M03
     - rd
     - data
     - killed by the ``asg_rd`` testbench
   * - M04
     - cost
     - data
     - proved equivalent (``dv/mutants/eqy/M04.eqy``)
   * - M05
     - warp
     - data
     - killed by the ``asg_warp`` testbench
   * - M06
     - select
     - data
     - killed by the ``asg_select`` testbench
   * - M07
     - cost
     - data
     - proved equivalent (``dv/mutants/eqy/M07.eqy``)
   * - M10
     - select
     - data
     - killed by the ``asg_select`` testbench
   * - M11
     - regs
     - control
     - killed by the ``asg_regs`` testbench
   * - M13
     - regs
     - data
     - killed by the ``asg_regs`` testbench
   * - M14
     - rd
     - data
     - killed by the ``asg_rd`` testbench
   * - M16
     - warp
     - data
     - killed by the ``asg_warp`` testbench
   * - M17
     - wr
     - data
     - proved equivalent (``dv/mutants/eqy/M17.eqy``)
   * - M18
     - regs
     - control
     - killed by the ``asg_regs`` testbench
   * - M19
     - regs
     - data
     - killed by the ``asg_regs`` testbench
   * - M20
     - regs
     - control
     - killed by the ``asg_regs`` testbench
   * - M21
     - sgm
     - control
     - waived, see below
   * - M22
     - select
     - control
     - killed by the ``asg_select`` testbench
   * - M23
     - cost
     - control
     - waived, see below
   * - M24
     - sgm
     - control
     - killed by the ``asg_sgm`` testbench
   * - M25
     - rd
     - control
     - killed by the ``asg_rd`` testbench
   * - M26
     - sgm
     - control
     - proved equivalent (``dv/mutants/eqy/M26.eqy``)
   * - M28
     - rd
     - control
     - killed by the ``asg_rd`` testbench
   * - M29
     - wr
     - control
     - killed by the ``asg_wr`` testbench
   * - M30
     - regs
     - control
     - killed by the ``asg_regs`` testbench
   * - M31
     - cost
     - data
     - killed by the ``asg_cost`` testbench
   * - M32
     - rcache
     - data
     - killed by the ``asg_rcache`` testbench
   * - M33
     - rcache
     - control
     - killed by the ``asg_rcache`` testbench
   * - M34
     - rcache
     - data
     - proved equivalent (``dv/mutants/eqy/M34.eqy``), with the set invariant
       of ``rcache_tag``
   * - M35
     - rcache
     - control
     - proved equivalent (``dv/mutants/eqy/M35.eqy``)
   * - M36
     - sgm
     - control
     - killed by the ``asg_sgm`` testbench
   * - M37
     - sgm
     - data
     - proved equivalent (``dv/mutants/eqy/M37.eqy``): the mutant sets the
       default of ``cand_le`` entries that are never read
   * - M38
     - sgm
     - data
     - killed by the ``asg_sgm`` testbench
   * - M39
     - spk
     - data
     - killed by the ``asg_spk`` testbench (``a_store_em_port``)
   * - M41
     - spk
     - data
     - killed by the ``asg_spk_label`` testbench (``a_lookup_current``)
   * - M42
     - spk
     - data
     - killed by the ``asg_spk`` testbench (list balance of the walk)
   * - M43
     - spk
     - control
     - killed by the ``asg_spk_label`` testbench (``a_events_known``)
   * - M44
     - spk
     - control
     - killed by the ``asg_spk`` testbench (``a_last_x_in_range``)
   * - M45
     - spk
     - control
     - killed by the ``asg_spk_walk`` testbench (a slot visited twice)
   * - M47
     - spk
     - data
     - killed by the ``asg_spk_label_pool`` testbench (grant refused at 8 free
       entries)
   * - M48
     - spk
     - data
     - killed by the ``asg_spk_label`` testbench (``a_flag_slot``)
   * - M49
     - spk
     - data
     - killed by the ``asg_spk_label_pool`` testbench (``a_waddr_range``, a
       free-list read before its write)
   * - M50
     - spk
     - data
     - killed by the ``asg_spk_label`` testbench (``a_write_live``,
       ``a_record_owner``)
   * - M51
     - spk
     - control
     - killed by the ``asg_spk_label_pool`` testbench (wrong ``grant_entry``)
   * - M52
     - spk
     - data
     - killed by the ``asg_spk_label_pool`` testbench (free and pending counts)
   * - M53
     - spk
     - control
     - killed by the ``asg_spk_label`` testbench (``a_record_owner``)
   * - M54
     - spk
     - control
     - killed by the ``asg_spk_label`` testbench (``a_write_live``)
   * - M55
     - spk
     - control
     - killed by the ``asg_spk_label_pool`` testbench (``a_enables_known``,
       watchdog)
   * - M56
     - spk
     - control
     - killed by the ``asg_spk_label_pool`` testbench (watchdog)
   * - M57
     - spk
     - data
     - killed by TOP-SPK-ECC-90
   * - M58
     - spk
     - data
     - killed by TOP-SPK-ECC-92
   * - M59
     - spk
     - data
     - killed by TOP-SPK-ECC-85 (the job never ends: the repair waits for a read that is never made)
   * - M60
     - spk
     - control
     - killed by the ``asg_spk_label`` testbench
   * - M61
     - spk
     - data
     - killed by the ``asg_spk_label`` testbench (``a_history_entries``)
   * - M62
     - spk
     - data
     - killed by the ``asg_spk_label`` testbench (``a_history_replay_record``)
   * - M63
     - spk
     - control
     - killed by TOP-SPK-ECC-91
   * - M64
     - spk
     - control
     - killed by TOP-SPK-ECC-44
   * - M65
     - spk
     - control
     - proved equivalent (``dv/mutants/eqy/M65.eqy``)
   * - M66
     - spk
     - control
     - killed by the ``asg_spk_label`` testbench
   * - M67
     - regs
     - control
     - killed by the ``asg_regs`` testbench
   * - M68
     - regs
     - data
     - proved equivalent (eqy, PDR)
   * - M69
     - regs
     - control
     - proved equivalent (eqy, PDR)
   * - M70
     - wr
     - data
     - proved equivalent (``dv/mutants/eqy/M70.eqy``)
   * - M71
     - regs
     - data
     - proved equivalent (``dv/mutants/eqy/M71.eqy``)
   * - M72
     - wr
     - data
     - proved equivalent (``dv/mutants/eqy/M72.eqy``)
   * - M73
     - regs
     - data
     - killed by the ``asg_regs`` testbench
   * - M74
     - wr
     - control
     - killed by the ``asg_wr`` testbench
   * - M75
     - wr
     - control
     - killed by the ``asg_wr`` testbench
   * - M76
     - wr
     - control
     - killed by the ``asg_wr`` testbench

Directed checker tests
----------------------

The table ``dv/mutants/directed.tsv`` holds deliberate test bugs written by
hand for one checker, in the columns of the drawn table. They show that the
checker fires, and they are not part of the drawn set or its figures.
``run.py`` applies and runs them after the drawn rows, in the same way, and
each must fail its test with the named assertion in the log. They are
counted in the last line of the run with the drawn rows.

.. list-table::
   :header-rows: 1

   * - Bug
     - Change
     - Caught by
   * - D01
     - asg_warp selects its grid RAM whenever no job runs
     - ``a_ram_off_when_idle`` in TOP-REG-01
   * - D02
     - asg_post selects its line RAM (two-port) in every cycle of the first
       row, which includes the idle state
     - ``a_ram_off_when_idle`` in TOP-REG-01
   * - D03
     - the asg_post clock enable is left on
     - ``a_units_off_when_idle`` in TOP-REG-01
   * - D04
     - the clock enable of word 0 is left on in every gated flop array
       (``asg_ram_flops``)
     - ``a_word_clocks_off_when_idle`` in TOP-RAM-01, which runs the
       synthesis path of the RAM wrappers at the proof build
