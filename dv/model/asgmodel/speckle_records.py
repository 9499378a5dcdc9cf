from collections import namedtuple

PARENT = 'parent'
FIELDS = 'fields'
WINDOW_SLOTS = 6
REPAIR_HOPS = 3
HANDOVER_QUEUE = 4
KEPT = ('kept',)

# Points that the unit note leaves open. A prediction stands only where every
# reading gives the same reads, flags and kept regions.
#   kept_start: a run that starts joined above only to a kept label, or to a
#     region whose record is kept, names the root that its lookup found
#     ('found', none for a kept label), or starts a region of its own with a
#     creation write ('own'), or names no slot ('none'); its run end writes the
#     kept mark to the slot that it names;
#   window_hop2: hop 2 is made after a hop 1 taken from the window, or it is not
#     and the slot named there is taken as the root, as the note says;
#   kept_run_own_root: a kept run skips the record read of a lookup that finds its
#     own root, as a run not kept does, or it reads the record like a new run.
# A root-list repair in one of the two rows after the last writes its kept mark
# although the note says those rows write nothing: without it the root of a
# merged-away record would stay live and its region would be removed, against
# the interface rule that a damaged record keeps its region.
Reading = namedtuple('Reading', 'kept_start window_hop2 kept_run_own_root')
OTHER_READINGS = dict(kept_start=('found', 'own', 'none'), window_hop2=(False, True),
                      kept_run_own_root=(True, False))
READINGS = tuple(Reading(a, b, c) for a in OTHER_READINGS['kept_start']
                 for b in OTHER_READINGS['window_hop2']
                 for c in OTHER_READINGS['kept_run_own_root'])


class Run:
    """The run being labelled: its root (None for a kept run that names no slot)."""

    def __init__(self, root, kept):
        self.root = root
        self.kept = kept


class RecordSchedule:
    """The labeller's parent and fields words, pixel by pixel, as the unit note gives them.

    valid, right and down are the pixels and joins that the labeller sees
    (after row-line and row-above damage). flips are (ram, address, writes,
    kind) with kind 'corr' or 'uncorr': the word is damaged from its writes-th
    write of the job to the next. flag_at holds the (row, column) positions at
    which the labeller raises a flag of another RAM, and dropped the root-list
    entries (row, column) lost to an uncorrectable read.

    Every read that the note counts is made against the current words; the
    window of six slots only decides whether a read is made. A slot is taken
    as one pixel. Where a frozen slot could lie between a write and a read in
    the window (after a pixel with three links, a flag, a repair, a hand-over
    or a region turning kept, and anywhere once four regions have been handed
    over, since the hand-over queue may then be full), the read is decided
    only if it is the same with and without the frozen slots; otherwise, if it
    concerns a damaged word, Undecided is raised.
    """

    def __init__(self, valid, right, down, size, rows, max_width, flips=(), flag_at=(),
                 dropped=(), reading=READINGS[0], log=False):
        from . import speckle as S
        self.S = S
        self.valid, self.right, self.down = valid, right, down
        self.h, self.w = valid.shape
        self.size, self.rows = int(size), int(rows)
        self.max_width = max_width
        self.reading = reading
        self.armed = {(ram, int(address)): (int(writes), kind)
                      for ram, address, writes, kind in flips}
        self.flag_at = set(flag_at)
        self.dropped = set(dropped)
        self.words = {PARENT: {}, FIELDS: {}}
        self.write_count = {}
        self.damaged = {}
        self.area = {}
        self.up_words = {}
        self.entries = {}
        self.corr = self.uncorr = 0
        self.flags = {}
        self.kept = set()
        self.handed = []
        self.meets = {}
        self.repair_runs = []
        self.touched = set()
        self.log = {} if log else None

    # WORDS

    def address(self, ram, slot):
        return self.S.labeller_address(ram, slot[1], slot[0], self.max_width, self.rows)

    def value(self, ram, slot):
        owner, value = self.words[ram][self.address(ram, slot)]
        if owner != slot:
            raise self.S.Undecided('the %s word of slot (%d, %d) is named after its slot was '
                                   'taken by row %d' % (ram, slot[1], slot[0], owner[0]))
        return value

    def note(self, ram, slot, event):
        if self.log is not None:
            self.log.setdefault((ram, self.address(ram, slot)), []).append(event)

    def write(self, ram, slot, value, cause):
        key = (ram, self.address(ram, slot))
        self.words[ram][key[1]] = (slot, value)
        count = self.write_count.get(key, 0) + 1
        self.write_count[key] = count
        if key in self.armed:
            writes, kind = self.armed[key]
            if count == writes:
                self.damaged[key] = kind
            elif count > writes:
                self.damaged.pop(key, None)
        self.row_writes.append((self.index, key))
        self.note(ram, slot, ('write', count, self.y, self.x, cause, slot))

    def is_damaged(self, ram, slot):
        return (ram, self.address(ram, slot)) in self.damaged

    def read(self, ram, slot, cause):
        """A counted read: None, 'corr' or 'uncorr'."""
        kind = self.damaged.get((ram, self.address(ram, slot)))
        self.note(ram, slot, ('read', self.y, self.x, cause, kind))
        if kind == 'corr':
            self.corr += 1
        elif kind == 'uncorr':
            self.uncorr += 1
            self.flags[slot] = self.flags.get(slot, 0) + 1
            self.freeze(None)
        return kind

    # WINDOW

    def freeze(self, slots):
        """A frozen slot after the current pixel: slots known, or None for an unknown count."""
        if slots is None:
            self.uncertain[self.index] = True
        else:
            self.certain[self.index] += slots

    def window(self, ram, slot):
        """None (read from the RAM), 'window' or 'ambiguous' (frozen slots decide)."""
        key = (ram, self.address(ram, slot))
        here = self.index
        for index, written in reversed(self.row_writes):
            if here - index > WINDOW_SLOTS:
                break
            if written == key:
                frozen = sum(self.certain[index:here])
                unknown = any(self.uncertain[index:here])
                if here - index + frozen <= WINDOW_SLOTS and not unknown:
                    return 'window'
                return 'ambiguous'
        return None

    @staticmethod
    def route(word, cause, where, used, counted_if_frozen):
        if where is None:
            used.append(word + (cause,))
        if where != 'window':
            counted_if_frozen.append(word)

    def same_with_frozen_slots(self, used, counted_if_frozen, what):
        one = {word[:2] for word in used if self.is_damaged(*word[:2])}
        other = {word for word in counted_if_frozen if self.is_damaged(*word)}
        if one != other:
            ram, slot = sorted(one ^ other)[0]
            raise self.S.Undecided(
                '%s of pixel (%d, %d): the damaged %s word of slot (%d, %d) is read only if '
                'a frozen slot counts in the window' % (what, self.x, self.y, ram, slot[1],
                                                        slot[0]))

    # LOOKUP, CHECK AND REPAIRS

    def lookup(self, label, run):
        """Root of a label and whether its region is kept, with the reads of the lookup."""
        run_root = run.root if run is not None else None
        used, frozen = [], []
        first = self.value(PARENT, label)
        where = self.window(PARENT, label)
        self.route((PARENT, label), 'hop 1', where, used, frozen)
        named = where
        fields_cause = 'lookup'
        if first != label:
            # the note's own example of two hops has a P1 from the window that lost a
            # merge since, so hop 2 is made there under either reading
            if where is not None and self.value(PARENT, first) == first:
                self.touched.add('window_hop2')
            if where is None or self.reading.window_hop2 or self.value(PARENT, first) != first:
                where = self.window(PARENT, first)
                self.route((PARENT, first), 'hop 2', where, used, frozen)
                root = self.value(PARENT, first)
                named = where
                fields_cause = 'lookup after hop 2'
            else:
                root = first
                if where == 'ambiguous' and self.window(PARENT, first) != 'window':
                    frozen.append((PARENT, first))
        else:
            root = label
        if self.value(PARENT, root) != root:
            raise self.S.Undecided('the label (%d, %d) read by pixel (%d, %d) is more than two '
                                   'hops from its root' % (label[1], label[0], self.x, self.y))
        if run is not None and run.kept and root == run_root:
            self.touched.add('kept_run_own_root')
            if not self.reading.kept_run_own_root:
                run_root = None
        if root != run_root:
            where = self.window(FIELDS, root)
            if named is None:
                self.route((FIELDS, root), fields_cause, where, used, frozen)
            elif named == 'ambiguous' and where != 'window':
                frozen.append((FIELDS, root))
        self.same_with_frozen_slots(used, frozen, 'the lookup')

        for ram, slot, cause in used:
            if self.read(ram, slot, cause) != 'uncorr':
                continue
            if ram == PARENT:
                return self.repair_parent(slot, run), True
            self.keep_above(slot, run)
            return root, True
        if run is not None and root == run_root:
            return root, run.kept
        return root, self.value(FIELDS, root) == KEPT

    def keep_above(self, root, run):
        self.kept.add(root)
        if run is not None and run.root == root:
            run.kept = True
        else:
            self.first_fields = (root, KEPT, 'kept')

    def hops(self, slot, what):
        """The root from a slot over at most three parent reads, for a repair."""
        for _ in range(REPAIR_HOPS):
            if self.read(PARENT, slot, 'repair') == 'uncorr':
                raise self.S.Undecided('%s of pixel (%d, %d) meets a second damaged word'
                                       % (what, self.x, self.y))
            following = self.value(PARENT, slot)
            if following == slot:
                return slot
            slot = following
        raise self.S.Undecided('%s of pixel (%d, %d) finds no root in three hops'
                               % (what, self.x, self.y))

    def repair_parent(self, slot, run):
        """Repair 1: the root of the damaged parent word's slot, kept."""
        self.freeze(None)
        if self.read(FIELDS, slot, 'repair') == 'uncorr':
            raise self.S.Undecided('the parent repair of pixel (%d, %d) meets a damaged fields '
                                   'word' % (self.x, self.y))
        record = self.value(FIELDS, slot)
        root = self.hops(record[1], 'the parent repair') if record[0] == 'merged' else slot
        self.keep_above(root, run)
        return root

    def check(self, run):
        """The root-list check of the entry two rows above."""
        y, x = self.y, self.x
        entry = self.entries.get((y - 2, x))
        if entry is None or (y - 2, x) in self.dropped:
            return
        used, frozen = [], []
        self.route((FIELDS, entry), 'check', self.window(FIELDS, entry), used, frozen)
        self.same_with_frozen_slots(used, frozen, 'the root-list check')
        if used and self.read(FIELDS, entry, 'check') == 'uncorr':
            self.repair_entry(entry, run)
            return
        record = self.value(FIELDS, entry)
        if record[0] == 'record' and record[1] == (y - 2, x):
            self.handed.append(((y - 2, x), entry))
            self.freeze(None)

    def repair_entry(self, entry, run):
        """Repair 2: the entry root's region is kept, by a third fields write."""
        self.freeze(None)
        root = self.hops(entry, 'the root-list repair')
        self.kept.add(root)
        if run is not None and run.root == root:
            run.kept = True
            return
        self.entry_kept = root
        self.third_fields = (root, KEPT, 'kept')
        self.freeze(1)

    # LABELLING

    def older(self, a, b):
        return (a[0], self.S.scan_position(a[0], a[1], self.w)) < \
            (b[0], self.S.scan_position(b[0], b[1], self.w))

    def over_limits(self, root):
        return self.area[root] > self.size or self.y - root[0] + 1 > self.rows

    def joined(self, y, x, other):
        return 0 <= other < self.w and bool(self.right[y, min(x, other)])

    def pixel(self, run):
        y, x = self.y, self.x
        here = (y, x)
        valid = bool(self.valid[y, x])
        left = valid and run is not None
        if not left:
            run = None
        word = self.up_words[y - 1][x] if y >= 1 else ('invalid',)
        up = valid and y >= 1 and bool(self.down[y - 1, x])
        if here in self.flag_at or len(self.handed) >= HANDOVER_QUEUE:
            self.freeze(None)

        # first slot
        self.first_fields = self.third_fields = self.entry_kept = None
        found = None
        replay = None
        if word[0] == 'label' and (up or word[2] is not None):
            replay = word[2]
            found = self.lookup(word[1], run)
        if y >= 2:
            self.check(run)

        # decision
        parent_writes = []
        loser = None
        if not valid:
            run = None
        elif not left:
            if not up:
                run = Run(here, False)
                parent_writes.append((here, here, 'creation'))
                self.area[here] = 1
            elif word[0] == 'kept' or found[1]:
                self.touched.add('kept_start')
                how = self.reading.kept_start
                root = found[0] if word[0] != 'kept' and how == 'found' else None
                if how == 'own':
                    root = here
                    parent_writes.append((here, here, 'creation'))
                run = Run(root, True)
            else:
                root, kept = found
                run = Run(root, kept)
                if not kept:
                    self.area[root] += 1
                    run.kept = self.over_limits(root)
        else:
            before = self.area.get(run.root, 0)
            if not run.kept:
                self.area[run.root] += 1
            if up and word[0] == 'kept':
                if not run.kept:
                    self.met(run.root)
                    run.kept = True
                    self.freeze(None)
            elif up:
                root, kept = found
                if root == run.root:
                    pass
                elif run.kept:
                    if not kept:
                        self.kept_meets(root)
                elif kept:
                    self.met(run.root)
                    run.kept = True
                    self.freeze(None)
                else:
                    winner, loser = (run.root, root) if self.older(run.root, root) \
                        else (root, run.root)
                    parent_writes.append((loser, winner, 'loser'))
                    self.first_fields = (loser, ('merged', winner), 'merged')
                    self.area[winner] = before + self.area[root] + 1
                    if before >= 2 and self.area[root] >= 2:
                        self.freeze(1)
                    run.root = winner
            if not run.kept and self.over_limits(run.root):
                run.kept = True
                self.freeze(None)
        if self.entry_kept is not None and run is not None and run.root == self.entry_kept:
            # the run that the pixel starts under the kept root, or that its merge gives
            # that root, is the run being labelled
            run.kept = True
            self.third_fields = None
            self.repair_runs.append((y, x, 'start' if not left else 'merge'))
        if replay is not None:
            target = found[0]
            if loser is not None and target == loser:
                target = run.root
            parent_writes.append((replay, target, 'replay'))

        # writes after the decision
        for slot, value, cause in parent_writes:
            self.write(PARENT, slot, value, cause)
        fields_writes = [self.first_fields]
        following = x + 1 if y % 2 == 0 else x - 1
        end = valid and not self.joined(y, x, following)
        entry = None
        if end and run.root is not None:
            if run.kept:
                fields_writes.append((run.root, KEPT, 'kept'))
            else:
                fields_writes.append((run.root, ('record', here), 'record'))
                entry = run.root
        fields_writes.append(self.third_fields)
        for write in fields_writes:
            if write is not None:
                self.write(FIELDS, *write)
        self.entries[here] = entry
        if not valid:
            self.row_up[x] = ('invalid',)
        elif run.kept:
            self.row_up[x] = ('kept',)
        else:
            self.row_up[x] = ('label', run.root, loser)
        return None if not valid or end else run

    def kept_meets(self, root):
        """A kept run meets a region above that is not kept: that region gets a kept mark."""
        self.met(root)
        self.first_fields = (root, KEPT, 'kept')
        self.freeze(None)

    def met(self, root):
        """The first pixel at which the region of a root not kept meets a kept region."""
        if root is not None:
            self.meets.setdefault(root, (self.y, self.x))

    def run_frame(self):
        for y in range(self.h + 2):
            self.y = y
            self.row_writes = []
            self.certain = [0] * self.w
            self.uncertain = [False] * self.w
            self.row_up = {}
            run = None
            columns = range(self.w) if y % 2 == 0 else range(self.w - 1, -1, -1)
            for index, x in enumerate(columns):
                self.index, self.x = index, x
                if y < self.h:
                    run = self.pixel(run)
                else:
                    self.first_fields = self.third_fields = self.entry_kept = None
                    if (y, x) in self.flag_at or len(self.handed) >= HANDOVER_QUEUE:
                        self.freeze(None)
                    self.check(None)
                    if self.third_fields is not None:
                        self.write(FIELDS, *self.third_fields)
            self.up_words[y] = self.row_up
        return self


def record_schedule(valid, right, down, size, rows, max_width, flips=(), flag_at=(),
                    dropped=(), log=False):
    """The record schedule under every reading of the open points; Undecided where they differ.

    Only the points that a run meets are read the other way, since a run that
    meets none of them gives the same schedule under every reading. Returns the
    schedule of the first reading.
    """
    from . import speckle as S
    runs = {}
    pending = [READINGS[0]]
    while pending:
        reading = pending.pop()
        if reading in runs:
            continue
        run = RecordSchedule(valid, right, down, size, rows, max_width, flips, flag_at,
                             dropped, reading, log).run_frame()
        runs[reading] = run
        pending += [reading._replace(**{point: other}) for point in sorted(run.touched)
                    for other in OTHER_READINGS[point]]
    first = runs[READINGS[0]]
    for other in runs.values():
        if (other.corr, other.uncorr, other.flags, other.kept) != \
                (first.corr, first.uncorr, first.flags, first.kept):
            changed = [name for name, a, b in zip(Reading._fields, first.reading, other.reading)
                       if a != b]
            raise S.Undecided('the record flips give other reads when %s is read the other '
                              'way' % ' and '.join(changed))
    return first
