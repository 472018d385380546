# ------------------------------------------------------------------------------
# jobqueue.py  Acquisition job order, snapshot naming, abort and flush
# ------------------------------------------------------------------------------

import dataclasses

MODE_EXHAUSTIVE = 0

HOST = 0
LOOP = 1

ENDED_FULL = 0
ENDED_ABORTED = 1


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
    """

    def __init__(self):
        self.current = 0
        self.requested = 0
        self.host_newest = 0
        self.waiting = []
        self.running = None
        self.ended = []
        self.pushed = 0
        self.deferred = []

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
        if self.running is not None or not self.waiting:
            return
        entry = self.waiting.pop(self.pick())
        if entry.fresh:
            self.current = entry.snapshot
            self.host_newest = max(self.host_newest, entry.snapshot)
        self.running = entry

    def end_running(self, how):
        self.ended.append(Ended(self.running, how, True))
        self.running = None
        self.ended.extend(self.deferred)
        self.deferred = []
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

    # Abort and flush of Section 8.10. Requests of flushed fresh jobs are
    # withdrawn, so the next capture takes the number after the current one.
    # A late flush comes after the running job has offered its last pass.
    # Without ABORT the flushed jobs then end after the running job if one
    # of them has been taken, and otherwise at once.
    def abort(self, flush, abort=True, late=False):
        flushed = []
        taken = None
        if flush:
            taken = self.taken_position() if late else None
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
        if self.running is not None and taken is not None:
            self.deferred = flushed
        else:
            self.ended.extend(flushed)
        self.start_next()
