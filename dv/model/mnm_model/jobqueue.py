# ------------------------------------------------------------------------------
# jobqueue.py  Acquisition job order, snapshot naming, abort and flush
# ------------------------------------------------------------------------------

import dataclasses

MODE_EXHAUSTIVE = 0
QUEUE_PLACES = 8
LOOP_PLACES = 4

HOST = 0
LOOP = 1

ENDED_FULL = 0
ENDED_ABORTED = 1
ENDED_REJECTED = 2


@dataclasses.dataclass
class Entry:
    index: int
    job: object
    source: int
    snapshot: int

    @property
    def fresh(self):
        return self.source == LOOP or bool(self.job.fresh)


@dataclasses.dataclass
class Ended:
    entry: Entry
    how: int
    running: bool
    taken: bool = False


class JobQueue:
    """The queue of both job sources, without timing.

    Jobs wait in push order. A job starts when the one before it has ended,
    and the job picked is the first waiting job that uses the current
    snapshot, or else the first waiting job, whose capture then starts.
    Nothing ends between calls except as a call says, so a caller must
    only push while the order it assumes cannot yet have been decided.

    A flushed job keeps its place until its record is made. By default
    the flushed jobs end as soon as they may, and with hold they end one
    by one through end_flushed.

    A capture abort leaves its snapshot current but never valid again, so
    a job that names it is rejected when it reaches the head.
    """

    def __init__(self):
        self.current = 0
        self.requested = 0
        self.host_newest = 0
        self.waiting = []
        self.running = None
        self.ended = []
        self.pushed = 0
        self.dropped = set()
        self.flushing = []
        self.flush_waits = False
        self.hold = False

    # Snapshot numbers
    def capture(self):
        if self.waiting or self.running is not None:
            raise ValueError("host capture with a job queued or running")
        self.requested += 1
        self.current = self.requested
        self.host_newest = self.requested

    def name_snapshot(self, source, fresh):
        if source == LOOP or fresh:
            self.requested += 1
            if source == HOST:
                self.host_newest = self.requested
            return self.requested
        return self.host_newest

    def push(self, job, source):
        entry = Entry(self.pushed, job, source, self.name_snapshot(source, job.fresh))
        self.pushed += 1
        self.waiting.append(entry)
        if self.running is None:
            self.start_next()
        return entry

    # Pushes that the queue may refuse
    def offer(self, job, source):
        """Push unless refused, and return the entry or None."""
        if source == HOST:
            refused = self.full()
        else:
            loop_jobs = sum(entry.source == LOOP for entry in self.waiting)
            refused = bool(self.flushing) or self.level() > QUEUE_PLACES - 2 or loop_jobs >= LOOP_PLACES
        return None if refused else self.push(job, source)

    # Places in use, which a job taken for the next search and every flushed
    # job without its record still hold
    def level(self):
        return len(self.waiting) + len(self.flushing)

    def full(self):
        return self.level() >= QUEUE_PLACES

    # Order
    def pick(self):
        for position, entry in enumerate(self.waiting):
            if entry.snapshot == self.current:
                return position
        head = self.waiting[0]
        if not head.fresh:
            raise ValueError(f"job {head.index} names snapshot {head.snapshot}, which no capture will start")
        return 0

    def start_next(self):
        while self.running is None and self.waiting and not self.flushing:
            entry = self.waiting.pop(self.pick())
            if entry.fresh:
                self.current = entry.snapshot
                self.host_newest = max(self.host_newest, entry.snapshot)
            if entry.snapshot in self.dropped:
                self.ended.append(Ended(entry, ENDED_REJECTED, False))
            else:
                self.running = entry

    def end_running(self, how):
        self.ended.append(Ended(self.running, how, True))
        self.running = None
        if self.flush_waits:
            self.flush_waits = False
            if not self.hold:
                self.end_flushed(len(self.flushing))
        self.start_next()

    def end_flushed(self, count=1):
        """End the next flushed jobs in their order, each freeing its place."""
        if self.flush_waits:
            raise ValueError("the flushed jobs wait for the running job")
        for _ in range(min(count, len(self.flushing))):
            self.ended.append(self.flushing.pop(0))
        self.start_next()

    def run_until_started(self, snapshot):
        """End jobs in order until a job of the given snapshot is running."""
        while self.running is not None and self.running.snapshot != snapshot:
            self.end_running(ENDED_FULL)
        if self.running is None:
            raise ValueError(f"no job starts a capture of snapshot {snapshot}")

    def run_all(self):
        while self.running is not None:
            self.end_running(ENDED_FULL)

    # Current-snapshot jobs not yet ended, which hold off the next capture
    def holding(self):
        held = [entry for entry in self.waiting if entry.snapshot == self.current]
        if self.running is not None and self.running.snapshot == self.current:
            held.append(self.running)
        return held

    def fresh_waiting(self):
        return any(entry.fresh and entry.snapshot > self.current for entry in self.waiting)

    # Job taken for the next search once the running job has offered its
    # last pass. Only a host job of FRESH = 0 on the running job's snapshot
    # is taken, and only between exhaustive jobs.
    def taken_position(self):
        if self.running is None or not self.waiting:
            return None
        position = self.pick()
        head = self.waiting[position]
        if self.running.job.mode != MODE_EXHAUSTIVE or head.job.mode != MODE_EXHAUSTIVE:
            return None
        if head.source != HOST or head.job.fresh or head.snapshot != self.running.snapshot:
            return None
        return position

    # Abort, flush and capture abort of Section 8.10 in one ACQ_ABORT write.
    # A capture abort is made only while the current snapshot's capture
    # waits or runs, and then a running job names that snapshot. It ends the
    # running job aborted, and a job taken for the next search after it in
    # the form of a flushed taken job. Requests of flushed fresh jobs are
    # withdrawn, so the next capture takes the number after the current one.
    # A late flush comes after the running job has offered its last pass.
    # Without ABORT the flushed jobs then end after the running job if one
    # of them has been taken, and otherwise at once. The call returns the
    # number of flushed jobs, which hold their places until they end.
    def abort(self, flush, abort=True, late=False, hold=False, capture=False):
        if self.flushing:
            raise ValueError("an abort while flushed jobs remain is not modelled")
        flushed = []
        taken = self.taken_position() if late else None
        dropped_taken = None
        if capture:
            if self.running is not None and self.running.snapshot != self.current:
                raise ValueError("a capture waits or runs only for the running job's snapshot")
            self.dropped.add(self.current)
            abort = abort or self.running is not None
            if not flush and taken is not None:
                dropped_taken = Ended(self.waiting.pop(taken), ENDED_ABORTED, False, True)
        if flush:
            order = list(self.waiting)
            if taken is not None:
                order.insert(0, order.pop(taken))
            flushed = [Ended(entry, ENDED_ABORTED, False, taken is not None and place == 0)
                       for place, entry in enumerate(order)]
            self.waiting = []
            self.requested = self.current
            self.host_newest = self.current
        if abort and self.running is not None:
            self.ended.append(Ended(self.running, ENDED_ABORTED, True))
            self.running = None
        if dropped_taken is not None:
            self.ended.append(dropped_taken)
        held = len(flushed)
        self.flushing = flushed
        self.flush_waits = bool(flushed) and self.running is not None and taken is not None
        self.hold = hold
        if not hold and not self.flush_waits:
            self.end_flushed(held)
        self.start_next()
        return held
