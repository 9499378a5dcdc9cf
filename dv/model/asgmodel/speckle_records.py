from collections import deque, namedtuple

PARENT = 'parent'
FIELDS = 'fields'
FREE = 'free'
PEND = 'pend'
POOL_RAMS = (PARENT, FIELDS, FREE, PEND)
WINDOW_SLOTS = 6
SEARCH_READS = 3  # lookup repairs
ENTRY_READS = 4  # root-list and lost-replay repairs
POOL_LOW = 8
POOL_MARGIN = 64
STAMP_EXTRA_BITS = 3
PEND_READ_AGE = 3

KEPT = ('kept',)
INVALID_WORD = ('invalid',)
KEPT_WORD = ('kept',)

# One access of a pool RAM word. op is 'write' or 'read'; count is the write count
# of the word after a write (the value a flip is armed with) and the count of the
# write being read for a read. entry is the entry that the access is for (the
# word's own entry for parent and fields words, the entry named by a list word),
# value the word written, root the root slot (y, x) of the region that held the
# entry then, kind the read's outcome (None, 'corr' or 'uncorr'), order the place of the
# access among all accesses of the pool RAMs in the job.
Access = namedtuple('Access', 'op count y x cause entry value root kind order')


class Undecided(ValueError):
    """A flip whose outcome the specification leaves open."""


def column_bits(max_width):
    return int(max_width - 1).bit_length()


def pool_size(max_width):
    """SPK_POOL, the entries of the region pool."""
    return 2 * int(max_width) + POOL_MARGIN


def entry_bits(max_width):
    """EW, the bits of an entry name."""
    return int(pool_size(max_width) - 1).bit_length()


class Run:
    """The run being labelled: its entry (None for a kept run that names none)."""

    def __init__(self, root, kept):
        self.root = root
        self.kept = kept


class PoolSchedule:
    """The labeller's pool RAMs, pixel by pixel, as the unit notes give them.

    valid, right and down are the pixels and joins that the labeller sees
    (after row-line and row-above damage). flips are (ram, address, writes,
    kind) of the pool RAMs ('parent', 'fields', 'free', 'pend') with kind 'corr'
    or 'uncorr': the word is damaged from its writes-th write of the job to the
    next. dead holds the pixels (y, x) whose row-line word is uncorrectable,
    lost_up those whose row-above word is, dropped the root-list entries
    (y, x) read uncorrectable; they are flagged here, so that one decision
    flags a pixel once.

    Undecided is raised only where the specification gives no outcome: a take
    of an entry that is still live, a list holding more than SPK_POOL words,
    and a lost-replay repair whose root found holds a merged-away record. No frame
    without errors reaches them, and the random flips of the tests have not.

    After run_frame: corr and uncorr (pool RAM reads), flags (pixel: number of
    decisions that flag it), handed ((completion pixel, root slot) of every
    region handed over), listed (pixels in the lists of the regions handed
    over), peak_live, min_free, lost (entries dropped or leaked),
    stale (reads or writes of an entry that was not live) and, with log,
    log[(ram, address)] as a list of Access.
    """

    def __init__(self, valid, right, down, size, rows, max_width, flips=(), dead=(),
                 lost_up=(), dropped=(), log=False):
        self.valid, self.right, self.down = valid, right, down
        self.h, self.w = valid.shape
        if self.w > max_width:
            raise ValueError('frame wider than MAX_WIDTH')
        self.size, self.rows = int(size), int(rows)
        self.pool = pool_size(max_width)
        self.stamp_modulo = 1 << (column_bits(max_width) + STAMP_EXTRA_BITS)
        self.armed = {}
        for ram, address, writes, kind in flips:
            if ram not in POOL_RAMS or not 0 <= int(address) < self.pool or int(writes) < 1:
                raise ValueError('no pool word %r %r after write %r' % (ram, address, writes))
            if kind not in ('corr', 'uncorr'):
                raise ValueError('flip kind %r' % (kind,))
            self.armed.setdefault((ram, int(address)), {})[int(writes)] = kind
        self.dead, self.lost_up, self.dropped = set(dead), set(lost_up), set(dropped)
        self.words = {ram: {} for ram in POOL_RAMS}
        self.write_count = {}
        self.damaged = {}
        self.log = {} if log else None
        self.order = 0

        # pool
        self.counter = 0
        self.free_list = deque()
        self.free_written = 0
        self.pend_list = deque()
        self.pend_written = 0
        self.live = set()
        self.lost = set()
        self.area = {}
        self.root_slot = {}

        # labelling
        self.up_words = {}
        self.entries = {}
        self.pixel_entry = {}
        self.pixel_root = {}
        self.merged_into = {}
        self.taken = {}
        self.low_pool = []
        self.corr = self.uncorr = 0
        self.flags = {}
        self.kept = set()
        self.handed = []
        self.meets = {}
        self.repair_runs = []
        self.stale = []
        self.slot_peak = {}
        self.peak_live = 0
        self.min_free = self.pool
        self.live_trace = []

    # WORDS

    def root_of(self, entry):
        return self.root_slot.get(entry)

    def note(self, ram, address, access):
        self.order += 1
        if self.log is not None:
            self.log.setdefault((ram, address), []).append(access)

    def write(self, ram, address, value, cause, entry):
        if ram in (PARENT, FIELDS):
            self.reach(entry)
        key = (ram, address)
        self.words[ram][address] = value
        count = self.write_count.get(key, 0) + 1
        self.write_count[key] = count
        kind = self.armed.get(key, {}).get(count)
        if kind is None:
            self.damaged.pop(key, None)
        else:
            self.damaged[key] = kind
        if ram in (PARENT, FIELDS):
            self.row_writes.append((self.index, key))
        self.slot_access[(ram, 'write')] += 1
        self.note(ram, address, Access('write', count, self.y, self.x, cause, entry, value,
                                       self.root_of(entry), None, self.order))

    def read(self, ram, address, cause, entry=None):
        """A counted read: None, 'corr' or 'uncorr'."""
        entry = address if entry is None else entry
        key = (ram, address)
        kind = self.damaged.get(key)
        if ram in (PARENT, FIELDS):
            self.reach(entry)
        if cause != 'repair':
            self.slot_access[(ram, 'read')] += 1
        self.note(ram, address, Access('read', self.write_count.get(key, 0), self.y, self.x,
                                       cause, entry, self.words[ram].get(address),
                                       self.root_of(entry), kind, self.order))
        if kind == 'corr':
            self.corr += 1
        elif kind == 'uncorr':
            self.uncorr += 1
        return kind

    def parent(self, entry):
        return self.words[PARENT][entry]

    def record(self, entry):
        return self.words[FIELDS][entry]

    def reach(self, entry):
        if entry not in self.live:
            self.stale.append((self.y, self.x, entry))

    def flag(self, pixel):
        self.flagged_now.add(pixel)

    def in_window(self, ram, entry):
        key = (ram, entry)
        for index, written in reversed(self.row_writes):
            if self.index - index > WINDOW_SLOTS:
                break
            if written == key:
                return True
        return False

    # POOL

    def free_count(self):
        return self.pool - self.counter + len(self.free_list)

    def take(self):
        """The entry that a new region takes, or None: kept from its first pixel."""
        here = (self.y, self.x)
        if self.free_count() < POOL_LOW:
            self.low_pool.append(here)
            return None
        if self.counter < self.pool:
            entry = self.counter
            self.counter += 1
        else:
            entry = None
            for _ in range(2):
                address = self.free_list.popleft() % self.pool
                word = self.words[FREE][address]
                if self.read(FREE, address, 'take', word) == 'uncorr':
                    self.flag(here)
                    self.lost.add(word)
                    continue
                entry = word
                break
            if entry is None:
                self.low_pool.append(here)
                return None
        if entry in self.live:
            raise Undecided('pixel (%d, %d) takes entry %d, which is live' % (self.x, self.y,
                                                                                entry))
        self.live.add(entry)
        self.peak_live = max(self.peak_live, len(self.live))
        self.area[entry] = 1
        self.root_slot[entry] = here
        self.taken[here] = entry
        return entry

    def free(self, entry, cause):
        if len(self.free_list) >= self.pool:
            raise Undecided('the free list overflows at pixel (%d, %d)' % (self.x, self.y))
        position = self.free_written
        self.free_written += 1
        self.free_list.append(position)
        self.write(FREE, position % self.pool, entry, cause, entry)
        self.live.discard(entry)

    def push(self, entry, cause):
        if len(self.pend_list) >= self.pool:
            raise Undecided('the pending list overflows at pixel (%d, %d)' % (self.x, self.y))
        position = self.pend_written
        self.pend_written += 1
        self.pend_list.append(position)
        self.write(PEND, position % self.pool, (entry, self.count % self.stamp_modulo), cause,
                   entry)

    def leave(self):
        """The head of the pending list at a labelled pixel's decision: its entry or None.

        A clean head leaves when due, 2W pixels after its push. A damaged head leaves at
        the first decision PEND_READ_AGE or more pixels after its push, and its damage is
        not looked at before.
        """
        if not self.pend_list:
            return None
        address = self.pend_list[0] % self.pool
        entry, stamp = self.words[PEND][address]
        age = (self.count - stamp) % self.stamp_modulo
        if age < PEND_READ_AGE:
            return None
        damaged = self.damaged.get((PEND, address)) == 'uncorr'
        if not damaged and age < 2 * self.w:
            return None
        self.pend_list.popleft()
        self.read(PEND, address, 'leave', entry)
        if damaged:
            self.flag((self.y, self.x))
            self.lost.add(entry)
            return None
        return entry

    # LOOKUP, CHECK AND REPAIRS

    def lookup(self, label, run):
        """Root of a label and whether its region is kept, with the reads of the lookup."""
        above = (self.y - 1, self.x)
        run_root = run.root if run is not None else None
        reads = []
        self.reach(label)
        first = self.parent(label)
        named = self.in_window(PARENT, label)
        if not named:
            reads.append((PARENT, label, 'hop 1'))
        cause = 'lookup'
        if first == label or named:
            root = first
        else:
            self.reach(first)
            named = self.in_window(PARENT, first)
            if not named:
                reads.append((PARENT, first, 'hop 2'))
            root = self.parent(first)
            cause = 'lookup after hop 2'

        # the window's later writes of the root's parent word
        while self.parent(root) != root and self.in_window(PARENT, root):
            root = self.parent(root)
            named = True
        if root != run_root and not named and not self.in_window(FIELDS, root):
            reads.append((FIELDS, root, cause))

        for ram, entry, why in reads:
            if self.read(ram, entry, why) != 'uncorr':
                continue
            self.flag(above)
            if ram == PARENT:
                return self.repair_parent(entry, run, above), True
            # repair 4: the root that the lookup reached may have lost a merge
            root = self.search(root, above)
            self.keep_above(root, run)
            return root, True
        if run is not None and root == run_root:
            return root, run.kept
        self.reach(root)
        record = self.record(root)
        if record[0] == 'merged':
            return self.repair_lost(root, run, above)
        return root, record == KEPT

    def keep_above(self, root, run):
        """A kept mark caused by a damaged word: the run's, or a first fields write."""
        self.kept.add(self.root_of(root))
        if run is not None and run.root == root:
            run.kept = True
        else:
            self.first_fields = (root, KEPT, 'kept by damage', False)

    def search(self, entry, pixel, reads=SEARCH_READS, last_fields=True):
        """The root found from an entry, in at most reads parent reads.

        A damaged parent word reads the entry's fields word: a clean merged-away mark
        goes on from its winner, anything else ends the search at the entry. The last
        read ends the search at its own entry whatever the word holds, after that
        entry's fields word when the word is damaged and last_fields is set.
        """
        for count in range(1, reads + 1):
            last = count == reads
            if self.read(PARENT, entry, 'repair') == 'uncorr':
                self.flag(pixel)
                if last and not last_fields:
                    return entry
                winner = self.winner(entry, pixel)
                if winner is None or last:
                    return entry
                entry = winner
                continue
            following = self.parent(entry)
            if following == entry or last:
                return entry
            entry = following
        return entry

    def winner(self, entry, pixel):
        """The winner that a clean merged-away mark of the entry names, else None."""
        if self.read(FIELDS, entry, 'repair') == 'uncorr':
            self.flag(pixel)
            return None
        record = self.record(entry)
        return record[1] if record[0] == 'merged' else None

    def repair_parent(self, entry, run, pixel):
        """Repair 1: the root of the damaged parent word's entry, kept."""
        winner = self.winner(entry, pixel)
        root = entry if winner is None else self.search(winner, pixel)
        self.keep_above(root, run)
        return root

    def repair_lost(self, root, run, pixel):
        """Repair 3: a root whose record says merged away, after a lost replay."""
        entry = root
        for count in range(1, ENTRY_READS + 1):
            if self.read(PARENT, entry, 'repair') == 'uncorr':
                self.flag(pixel)
                return self.repair_parent(entry, run, pixel), True
            following = self.parent(entry)
            if following == entry or count == ENTRY_READS:
                break
            entry = following
        if self.read(FIELDS, entry, 'repair') == 'uncorr':
            self.flag(pixel)
            self.keep_above(entry, run)
            return entry, True
        if run is not None and entry == run.root:
            # the pixel joins its own run, so the read counts but the record decides nothing
            return entry, run.kept
        record = self.record(entry)
        if record[0] == 'merged':
            raise Undecided('the lost-replay repair of pixel (%d, %d) finds a merged-away '
                            'record' % (self.x, self.y))
        return entry, record == KEPT

    def check(self, run):
        """The root-list check of the entry two rows above."""
        pixel = (self.y - 2, self.x)
        if pixel in self.dropped:
            self.flag(pixel)
            return
        entry = self.entries.get(pixel)
        if entry is None:
            return
        if not self.in_window(FIELDS, entry):
            if self.read(FIELDS, entry, 'check') == 'uncorr':
                self.flag(pixel)
                self.repair_entry(entry, pixel)
                return
        else:
            self.reach(entry)
        record = self.record(entry)
        if record[0] == 'record' and record[2][0] % 4 == pixel[0] % 4 and record[2][1] == pixel[1]:
            self.handed.append((pixel, record[1]))
            self.frees.append((entry, 'hand-over'))

    def repair_entry(self, entry, pixel):
        """Repair 2: the entry's root is kept, by a third fields write or by the run."""
        root = self.search(entry, pixel, ENTRY_READS, last_fields=False)
        self.kept.add(self.root_of(root))
        self.entry_kept = root
        self.third_fields = (root, KEPT, 'repair kept', False)

    # LABELLING

    def older(self, a, b):
        a, b = self.root_slot[a], self.root_slot[b]
        return (a[0], scan_position(a[0], a[1], self.w)) < (b[0], scan_position(b[0], b[1],
                                                                                   self.w))

    def over_limits(self, entry):
        return self.area[entry] > self.size or self.y - self.root_slot[entry][0] + 1 > self.rows

    def joined(self, y, x, other):
        return 0 <= other < self.w and bool(self.right[y, min(x, other)])

    def pixel(self, run):
        y, x = self.y, self.x
        here = (y, x)
        valid = bool(self.valid[y, x])
        if here in self.dead:
            self.flag(here)
        left = valid and run is not None
        if not left:
            run = None
        word = self.up_words[y - 1][x] if y >= 1 else INVALID_WORD
        if here in self.lost_up:
            self.flag(here)
            word = INVALID_WORD
        up = valid and y >= 1 and bool(self.down[y - 1, x]) and word != INVALID_WORD

        # first slot
        found = None
        replay = None
        if word[0] == 'label' and (up or word[2] is not None):
            replay = word[2]
            found = self.lookup(word[1], run)
        if y >= 2:
            self.check(run)

        # decision
        free_now = self.free_count()
        self.min_free = min(self.min_free, free_now)
        parent_writes = []
        loser = None
        if not valid:
            run = None
        elif not left:
            if not up:
                entry = self.take()
                run = Run(entry, entry is None)
                if entry is not None:
                    parent_writes.append((entry, entry, 'creation'))
            elif word[0] == 'kept' or found[1]:
                run = Run(None, True)
            else:
                root = found[0]
                run = Run(root, False)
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
            elif up:
                root, kept = found
                if root == run.root:
                    pass
                elif run.kept:
                    if not kept:
                        self.met(root)
                        self.first_fields = (root, KEPT, 'kept', True)
                elif kept:
                    self.met(run.root)
                    run.kept = True
                else:
                    winner, loser = (run.root, root) if self.older(run.root, root) \
                        else (root, run.root)
                    parent_writes.append((loser, winner, 'loser'))
                    self.merged_into[self.root_slot[loser]] = self.root_slot[winner]
                    self.first_fields = (loser, ('merged', winner), 'merged', True)
                    self.area[winner] = before + self.area[root] + 1
                    run.root = winner
            if not run.kept and self.over_limits(run.root):
                run.kept = True
        if self.entry_kept is not None and run is not None \
                and self.entry_kept in (run.root, loser):
            # the run that the pixel starts under the kept root, or whose merge takes it
            run.kept = True
            if run.root == self.entry_kept:
                self.third_fields = None
            self.repair_runs.append((y, x, 'start' if not left else 'merge'))
        if replay is not None:
            target = found[0]
            if loser is not None and target == loser:
                target = run.root
            parent_writes.append((replay, target, 'replay'))

        # pool words after the decision
        leaving = self.leave()
        if leaving is not None:
            self.frees.append((leaving, 'pending'))
        for entry, value, cause in parent_writes:
            self.write(PARENT, entry, value, cause, entry)
        fields_writes = [self.first_fields]
        following = x + 1 if y % 2 == 0 else x - 1
        end = valid and not self.joined(y, x, following)
        entry = None
        if end and run.root is not None:
            if run.kept:
                fields_writes.append((run.root, KEPT, 'kept', True))
            else:
                fields_writes.append((run.root, ('record', self.root_slot[run.root], here),
                                      'record', False))
                entry = run.root
        fields_writes.append(self.third_fields)
        for write in fields_writes:
            if write is not None:
                self.write(FIELDS, write[0], write[1], write[2], write[0])
        self.free_all()
        for write in fields_writes:
            if write is not None and write[3]:
                self.push(write[0], write[2])
        self.entries[here] = entry
        self.pixel_entry[here] = run.root if valid else None
        if valid and run.root is not None:
            # appended to the lists of the run's region
            self.pixel_root[here] = self.root_slot[run.root]
        if not valid:
            self.row_up[x] = INVALID_WORD
        elif run.kept:
            self.row_up[x] = KEPT_WORD
        else:
            self.row_up[x] = ('label', run.root, loser)
        return None if not valid or end else run

    def free_all(self):
        for entry, cause in self.frees:
            self.free(entry, cause)

    def met(self, entry):
        """The first pixel at which the region of an entry not kept meets a kept region."""
        if entry is not None:
            self.meets.setdefault(self.root_of(entry), (self.y, self.x))

    def run_frame(self):
        self.count = 0
        for y in range(self.h + 2):
            self.y = y
            self.row_writes = []
            self.row_up = {}
            run = None
            columns = range(self.w) if y % 2 == 0 else range(self.w - 1, -1, -1)
            for index, x in enumerate(columns):
                self.index, self.x = index, x
                self.first_fields = self.third_fields = self.entry_kept = None
                self.frees = []
                self.flagged_now = set()
                self.slot_access = {(ram, op): 0 for ram in POOL_RAMS for op in ('read', 'write')}
                if y < self.h:
                    run = self.pixel(run)
                    self.count += 1
                else:
                    self.check(None)
                    if self.third_fields is not None:
                        root = self.third_fields[0]
                        self.write(FIELDS, root, KEPT, 'repair kept', root)
                    self.free_all()
                for pixel in self.flagged_now:
                    self.flags[pixel] = self.flags.get(pixel, 0) + 1
                for key, accesses in self.slot_access.items():
                    self.slot_peak[key] = max(self.slot_peak.get(key, 0), accesses)
            self.up_words[y] = self.row_up
            self.live_trace.append(len(self.live))
        pending = {self.words[PEND][position % self.pool][0] for position in self.pend_list}
        self.leaked = self.live - pending
        handed = {root for _, root in self.handed}
        self.listed = set()
        for pixel, root in self.pixel_root.items():
            while root in self.merged_into:
                root = self.merged_into[root]
            if root in handed:
                self.listed.add(pixel)
        return self

    # LOG QUERIES

    def writes_at(self, x, y, ram=None, cause=None):
        """Writes of the pool RAMs after the decision of pixel (x, y): (ram, address, count,
        cause, entry), in the order made."""
        out = []
        for (word, address), events in self.log.items():
            for event in events:
                if (event.op == 'write' and (event.y, event.x) == (y, x)
                        and ram in (None, word) and cause in (None, event.cause)):
                    out.append((word, address, event.count, event.cause, event.entry))
        return out

    def reads_of(self, ram, address, count):
        """The counted reads of a word between its count-th write and the next."""
        out = []
        seen = 0
        for event in self.log.get((ram, address), []):
            if event.op == 'write':
                seen = event.count
            elif seen == count:
                out.append(event)
        return out


def scan_position(y, x, w):
    """Position of column x in the labelling order of row y."""
    return x if y % 2 == 0 else w - 1 - x


def record_schedule(valid, right, down, size, rows, max_width, flips=(), dead=(), lost_up=(),
                    dropped=(), log=False):
    """The pool schedule of a frame, run to its end."""
    return PoolSchedule(valid, right, down, size, rows, max_width, flips, dead, lost_up,
                        dropped, log).run_frame()
