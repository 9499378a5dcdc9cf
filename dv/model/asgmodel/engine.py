from collections import deque
from dataclasses import dataclass

from .params import (Build, Params, REFUSE_ABORTING, REFUSE_COMPL_FULL,
                     REFUSE_HALTED, REFUSE_QUEUE_FULL, refuse_mask, validate)
from .secded import CLASSES

# job status codes
DONE = 1
ABORTED = 2
BUS_ERROR = 3
PROT_ERROR = 4

# IRQ bits
IRQ_COMPLETE = 0
IRQ_ABORT_DONE = 1
IRQ_ERROR = 2
IRQ_ECC = 3
IRQ_HALT = 4
IRQ_MASK = 0x1F

QUEUE_DEPTH = 4
COMPLETION_DEPTH = 8
TAG_MASK = 0xFF

# control register offsets
REG_ID = 0x000
REG_VERSION = 0x004
REG_BUILD = 0x008
REG_BUILD_SPK = 0x00C
REG_CMD = 0x010
REG_SUBMIT_TAG = 0x014
REG_STATUS = 0x018
REG_REFUSE = 0x01C
REG_COMPLETION = 0x020
REG_IRQ_STATUS = 0x024
REG_IRQ_ENABLE = 0x028
REG_CNT_DONE = 0x100
REG_CNT_ABORTED = 0x104
REG_CNT_BUS_ERR = 0x108
REG_CNT_PROT_ERR = 0x10C
REG_CNT_CYCLES = 0x110
REG_CNT_MISSES = 0x114
REG_CNT_SPECKLE = 0x118
REG_ECC_CORR = 0x120
REG_ECC_UNCORR = 0x140
REG_SPECKLE = 0x07C
REG_STRIPE = 0x080
ID_VALUE = 0x4153474D
VERSION_VALUE = 0x00010200
COUNTER_MASK = 0xFFFFFFFF

CMD_SUBMIT = 1 << 0
CMD_ABORT = 1 << 1
CMD_CLEAR_COUNTERS = 1 << 2


@dataclass
class Record:
    """One completion record."""

    tag: int
    status: int
    memerr: bool = False

    @property
    def value(self):
        """COMPLETION register value of the record."""
        return ((self.tag & TAG_MASK) | (self.status << 8) | (int(self.memerr) << 12)
                | (1 << 31))


@dataclass
class Job:
    """An accepted job."""

    tag: int
    params: Params
    end: int = None       # status once its end (done or error) is reached
    memerr: bool = False


class Engine:
    """Job flow of the interface specification at the register level.

    No cycle timing: calls are events in the order the engine sees them. A
    job ends in two steps, its end (done or error, ``job_end``) and the end
    of its drain (``drain_done``); by default both happen in one call.

    With auto_start the oldest queued job starts as soon as the engine is
    idle, which is the state software sees a few cycles after the event.
    """

    def __init__(self, build=Build(), auto_start=True):
        self.build = build
        self.auto_start = auto_start
        self.reset()

    def reset(self):
        """rst_n low: every control state to its reset value."""
        self.queue = deque()
        self.running = None
        self.fifo = deque()
        self.aborting = False
        self.halted = False
        self.tag_next = 0
        self.submit_tag = 0
        self.refuse = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.regs = {offset: 0 for offset in range(0x040, REG_STRIPE + 4, 4)}
        self.clear_counters()
        self.records = []     # every record pushed since reset, in order

    def clear_counters(self):
        """CMD.CLEAR_COUNTERS."""
        self.cnt_done = 0
        self.cnt_aborted = 0
        self.cnt_bus_err = 0
        self.cnt_prot_err = 0
        self.cnt_cycles = 0
        self.cnt_misses = 0
        self.cnt_speckle = 0
        self.ecc_corr = [0] * CLASSES
        self.ecc_uncorr = [0] * CLASSES

    # SUBMIT

    def submit(self, params):
        """SUBMIT of a descriptor: (accepted, tag or None, set of REFUSE bits raised)."""
        bits = set(validate(params, self.build))
        if len(self.queue) >= QUEUE_DEPTH:
            bits.add(REFUSE_QUEUE_FULL)
        if self.reserved() >= COMPLETION_DEPTH:
            bits.add(REFUSE_COMPL_FULL)
        if self.aborting:
            bits.add(REFUSE_ABORTING)
        if self.halted:
            bits.add(REFUSE_HALTED)
        if bits:
            self.refuse |= refuse_mask(bits)
            self.submit_tag &= TAG_MASK
            return False, None, bits
        tag = self.tag_next
        self.tag_next = (self.tag_next + 1) & TAG_MASK
        self.queue.append(Job(tag, params.masked()))
        self.submit_tag = tag | 0x100
        self._start()
        return True, tag, set()

    def reserved(self):
        """Unread records plus the running job plus queued jobs."""
        return len(self.fifo) + (self.running is not None) + len(self.queue)

    def start(self):
        """Start the oldest queued job if idle (only needed without auto_start)."""
        if self.running is None and self.queue and not self.halted:
            self.running = self.queue.popleft()
        return self.running

    def _start(self):
        if self.auto_start and not self.aborting:
            self.start()

    # JOB END

    def job_end(self, status=DONE, drained=True, removed=None):
        """The running job reaches its end (DONE, BUS_ERROR or PROT_ERROR).

        Only the first end of a job counts. With drained the drain finishes
        at once and the record is pushed. removed, the pixels that the speckle
        filter removed in the job, is loaded into CNT_SPECKLE; without it the
        counter keeps its value, as for a job ended by an error, whose count
        the model does not predict.
        """
        if self.running is None:
            raise RuntimeError('no running job')
        if self.running.end is None:
            self.running.end = status
            if removed is not None:
                self.cnt_speckle = removed & COUNTER_MASK
        if drained:
            self.drain_done()

    def responses(self, bus=0, prot=0, drained=True):
        """Error responses accepted in one cycle, counted, and ending the running job.

        A protocol error wins over a bus error in the same cycle.
        """
        self.cnt_bus_err = (self.cnt_bus_err + bus) & COUNTER_MASK
        self.cnt_prot_err = (self.cnt_prot_err + prot) & COUNTER_MASK
        if self.running is not None and (bus or prot) and not self.halted:
            self.job_end(PROT_ERROR if prot else BUS_ERROR, drained)

    def drain_done(self):
        """The drain of the running job ends: record, queued aborts, next job."""
        job = self.running
        if job is not None:
            self.running = None
            status = job.end if job.end is not None else ABORTED
            self._push(job, status)
        if self.aborting:
            self._finish_abort()
        self._start()

    def _push(self, job, status):
        record = Record(job.tag, status, job.memerr)
        self.fifo.append(record)
        self.records.append(record)
        self.irq_status |= 1 << IRQ_COMPLETE
        if status in (BUS_ERROR, PROT_ERROR):
            self.irq_status |= 1 << IRQ_ERROR
        if status == DONE:
            self.cnt_done = (self.cnt_done + 1) & COUNTER_MASK
        elif status == ABORTED:
            self.cnt_aborted = (self.cnt_aborted + 1) & COUNTER_MASK

    # ABORT AND HALT

    def abort(self, drained=True):
        """CMD.ABORT. With drained the running job's drain ends at once."""
        self.aborting = True
        if self.running is None or drained:
            self.drain_done()

    def _finish_abort(self):
        while self.queue:
            self._push(self.queue.popleft(), ABORTED)
        self.aborting = False
        self.irq_status |= 1 << IRQ_ABORT_DONE

    def halt(self):
        """DRAIN_TIMEOUT expired: the memory lost a response."""
        job = self.running
        if job is not None:
            self.running = None
            self._push(job, job.end if job.end is not None else ABORTED)
        while self.queue:
            self._push(self.queue.popleft(), ABORTED)
        if self.aborting:
            self.aborting = False
            self.irq_status |= 1 << IRQ_ABORT_DONE
        self.halted = True
        self.irq_status |= 1 << IRQ_HALT

    def halted_response(self, count=1):
        """Responses arriving while halted, each a protocol error."""
        self.cnt_prot_err = (self.cnt_prot_err + count) & COUNTER_MASK

    # SECDED AND CACHE EVENTS

    def ecc(self, corr=None, uncorr=None):
        """Add SECDED read outcomes per class; uncorrectable ones set ECC and MEMERR."""
        for k, n in enumerate(corr or []):
            self.ecc_corr[k] = (self.ecc_corr[k] + n) & COUNTER_MASK
        for k, n in enumerate(uncorr or []):
            self.ecc_uncorr[k] = (self.ecc_uncorr[k] + n) & COUNTER_MASK
        if any(uncorr or []):
            self.irq_status |= 1 << IRQ_ECC
            if self.running is not None:
                self.running.memerr = True

    def cache_fills(self, count):
        """Strip fills of both cameras' caches."""
        self.cnt_misses = (self.cnt_misses + count) & COUNTER_MASK

    # REGISTERS

    @property
    def status(self):
        """STATUS register value."""
        return ((self.running is not None) | (self.aborting << 1) | (self.halted << 2)
                | (len(self.queue) << 4) | (len(self.fifo) << 8))

    @property
    def irq(self):
        """irq output level (registered in the engine)."""
        return int(bool(self.irq_status & self.irq_enable))

    def read_completion(self):
        """Read of COMPLETION: the oldest record's value, popped, or 0."""
        if not self.fifo:
            return 0
        return self.fifo.popleft().value

    def read(self, offset):
        """APB read: (value, pslverr). COMPLETION pops."""
        counters = {
            REG_CNT_DONE: self.cnt_done, REG_CNT_ABORTED: self.cnt_aborted,
            REG_CNT_BUS_ERR: self.cnt_bus_err, REG_CNT_PROT_ERR: self.cnt_prot_err,
            REG_CNT_CYCLES: self.cnt_cycles, REG_CNT_MISSES: self.cnt_misses,
            REG_CNT_SPECKLE: self.cnt_speckle,
        }
        for k in range(CLASSES):
            counters[REG_ECC_CORR + 4 * k] = self.ecc_corr[k]
            counters[REG_ECC_UNCORR + 4 * k] = self.ecc_uncorr[k]
        fixed = {
            REG_ID: ID_VALUE, REG_VERSION: VERSION_VALUE,
            REG_BUILD: self.build.build_register(), REG_BUILD_SPK: self.build.spk_rows,
            REG_CMD: 0,
            REG_SUBMIT_TAG: self.submit_tag, REG_STATUS: self.status,
            REG_REFUSE: self.refuse, REG_IRQ_STATUS: self.irq_status,
            REG_IRQ_ENABLE: self.irq_enable,
        }
        if offset == REG_COMPLETION:
            return self.read_completion(), False
        if offset in fixed:
            return fixed[offset], False
        if offset in counters:
            return counters[offset], False
        if offset in self.regs:
            return self.regs[offset], False
        return 0, True

    def write(self, offset, value, strobe=0xF):
        """APB write: returns pslverr. CMD acts, W1C and RW registers honour strobes."""
        mask = 0
        for b in range(4):
            if strobe >> b & 1:
                mask |= 0xFF << (8 * b)
        value &= mask
        if offset == REG_CMD:
            self.command(value)
            return False
        if offset == REG_REFUSE:
            self.refuse &= ~value
            return False
        if offset == REG_IRQ_STATUS:
            self.irq_status &= ~value & IRQ_MASK
            return False
        if offset == REG_IRQ_ENABLE:
            self.irq_enable = ((self.irq_enable & ~mask) | value) & IRQ_MASK
            return False
        if offset in self.regs:
            self.regs[offset] = (self.regs[offset] & ~mask) | value
            return False
        return True

    def descriptor(self):
        """Params from the descriptor registers."""
        return Params.from_registers(self.regs)

    def command(self, value, drained=True):
        """CMD write: ABORT first, then SUBMIT (refused while aborting), then CLEAR_COUNTERS."""
        result = None
        if value & CMD_ABORT:
            self.aborting = True
        if value & CMD_SUBMIT:
            result = self.submit(self.descriptor())
        if value & CMD_ABORT:
            self.abort(drained)
        if value & CMD_CLEAR_COUNTERS:
            self.clear_counters()
        return result
