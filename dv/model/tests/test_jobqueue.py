# ------------------------------------------------------------------------------
# test_jobqueue.py  Self-checks of the job order model
# ------------------------------------------------------------------------------

from check import expect, finish, run

from mnm_model import acq, jobqueue

HOST = jobqueue.HOST
LOOP = jobqueue.LOOP


def job(tag, fresh=False, mode=acq.MODE_EXHAUSTIVE):
    return acq.Job(g2_init=0x3A5, tag=tag, bins=1, segment_length=512, fresh=fresh, mode=mode)


def ended(queue):
    return [(item.entry.job.tag, item.entry.snapshot, item.how) for item in queue.ended]


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------

def check_overtaking():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(0x85), LOOP)
    queue.push(job(2), HOST)
    queue.push(job(3, fresh=True), HOST)
    queue.push(job(4), HOST)
    queue.push(job(0x86), LOOP)
    queue.run_all()
    full = jobqueue.ENDED_FULL
    want = [(1, 1, full), (2, 1, full), (0x85, 2, full), (3, 3, full), (4, 3, full), (0x86, 4, full)]
    expect(ended(queue) == want, "jobs of the current snapshot pass a waiting capture", f"{ended(queue)}")


def check_many_passing():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(0x85), LOOP)
    for tag in range(0x20, 0x20 + 20):
        queue.push(job(tag), HOST)
    queue.push(job(0x40, fresh=True), HOST)
    queue.run_all()
    tags = [tag for tag, _, _ in ended(queue)]
    want = [1] + list(range(0x20, 0x20 + 20)) + [0x85, 0x40]
    expect(tags == want, "twenty host jobs pass, captures keep push order", f"{tags}")
    expect([snapshot for _, snapshot, _ in ended(queue)][-2:] == [2, 3], "snapshots 2 and 3 in push order")


def check_flush():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(2), HOST)
    queue.push(job(0x85), LOOP)
    queue.push(job(0x86), LOOP)
    queue.push(job(3, fresh=True), HOST)
    queue.abort(flush=True)
    aborted = jobqueue.ENDED_ABORTED
    want = [(1, 1, aborted), (2, 1, aborted), (0x85, 2, aborted), (0x86, 3, aborted), (3, 4, aborted)]
    expect(ended(queue) == want, "a flush ends the running and every queued job in queue order",
           f"{ended(queue)}")
    expect([item.running for item in queue.ended] == [True, False, False, False, False], "only the first was running")
    later = queue.push(job(4), HOST)
    fresh = queue.push(job(5, fresh=True), HOST)
    expect(later.snapshot == 1 and fresh.snapshot == 2, "flushed requests are withdrawn",
           f"{later.snapshot} {fresh.snapshot}")


def check_flush_order():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(0x85), LOOP)
    queue.push(job(2), HOST)
    queue.push(job(3), HOST)
    queue.abort(flush=True)
    aborted = jobqueue.ENDED_ABORTED
    want = [(1, 1, aborted), (0x85, 2, aborted), (2, 1, aborted), (3, 1, aborted)]
    expect(ended(queue) == want, "an early flush ends the queued jobs in push order", f"{ended(queue)}")
    expect(not any(item.taken for item in queue.ended), "no job taken before the last pass")


def check_flush_taken():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(0x85), LOOP)
    queue.push(job(2), HOST)
    queue.push(job(3), HOST)
    queue.abort(flush=True, late=True)
    aborted = jobqueue.ENDED_ABORTED
    want = [(1, 1, aborted), (2, 1, aborted), (0x85, 2, aborted), (3, 1, aborted)]
    expect(ended(queue) == want, "the job taken for the next search ends first, then push order",
           f"{ended(queue)}")
    expect([item.taken for item in queue.ended] == [False, True, False, False], "one job taken")


def check_flush_without_abort():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(0x85), LOOP)
    queue.push(job(2), HOST)
    queue.abort(flush=True, abort=False, late=True)
    expect(ended(queue) == [], "the flushed jobs wait for the running job")
    later = queue.push(job(3), HOST)
    fresh = queue.push(job(4, fresh=True), HOST)
    queue.run_all()
    full = jobqueue.ENDED_FULL
    aborted = jobqueue.ENDED_ABORTED
    want = [(1, 1, full), (2, 1, aborted), (0x85, 2, aborted), (3, 1, full), (4, 2, full)]
    expect(ended(queue) == want, "running job, flushed jobs, then the jobs pushed after the write",
           f"{ended(queue)}")
    expect(later.snapshot == 1 and fresh.snapshot == 2, "snapshots named as if the flushed jobs were never pushed")

    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(2), HOST)
    queue.abort(flush=True, abort=False)
    queue.run_all()
    expect(ended(queue) == [(2, 1, aborted), (1, 1, full)], "an early flush ends the queued job at once",
           f"{ended(queue)}")


def check_not_taken():
    for first, second in ((acq.MODE_TWO_STEP, acq.MODE_EXHAUSTIVE), (acq.MODE_EXHAUSTIVE, acq.MODE_FOLD)):
        queue = jobqueue.JobQueue()
        queue.capture()
        queue.push(job(1, mode=first), HOST)
        queue.push(job(2, mode=second), HOST)
        queue.abort(flush=True, abort=False, late=True)
        expect([tag for tag, _, _ in ended(queue)] == [2], "no job taken next to a two-step or fold job")

    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(2, fresh=True), HOST)
    queue.push(job(3), HOST)
    queue.abort(flush=True, abort=False, late=True)
    expect([tag for tag, _, _ in ended(queue)] == [2, 3], "a fresh head is not taken")


def check_abort_idle():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.abort(flush=True)
    queue.push(job(1), HOST)
    queue.run_all()
    expect(ended(queue) == [(1, 1, jobqueue.ENDED_FULL)], "an abort with no job running is ignored")


def check_started_capture():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(0x85), LOOP)
    before = queue.push(job(2), HOST)
    queue.push(job(0x86), LOOP)
    queue.run_until_started(2)
    after = queue.push(job(3), HOST)
    queue.run_all()
    tags = [tag for tag, _, _ in ended(queue)]
    expect(before.snapshot == 1 and after.snapshot == 2, "a started capture is the newest snapshot",
           f"{before.snapshot} {after.snapshot}")
    expect(tags == [1, 2, 0x85, 3, 0x86], "the job of the started snapshot passes the next capture", f"{tags}")


def full_queue():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    for tag in range(2, 7):
        queue.push(job(tag), HOST)
    queue.push(job(0x85), LOOP)
    queue.push(job(0x86), LOOP)
    queue.push(job(7), HOST)
    return queue


def check_flushed_places():
    queue = full_queue()
    expect(queue.level() == 8 and queue.full(), "eight jobs queued behind the running job", f"{queue.level()}")
    expect(queue.offer(job(8), HOST) is None, "a push against a full queue is refused")
    held = queue.abort(flush=True, hold=True)
    aborted = jobqueue.ENDED_ABORTED
    expect(held == 8 and ended(queue) == [(1, 1, aborted)], "the running job ends, eight flushed jobs hold places",
           f"{held} {ended(queue)}")
    expect(queue.offer(job(8), HOST) is None, "a queue still full of flushed jobs refuses a push")

    # Each flushed record frees one place, and a kept job waits for the last
    levels = []
    refused = []
    for record in range(held):
        queue.end_flushed()
        levels.append(queue.level())
        if record == 0:
            expect(queue.offer(job(8), HOST) is not None, "the first flushed record frees a place for a push")
        refused.append(queue.offer(job(0x87), LOOP) is None)
        if record < held - 1:
            expect(queue.running is None, f"no job starts with {held - 1 - record} flushed jobs left")
    expect(levels == [7, 7, 6, 5, 4, 3, 2, 0], "the level after each flushed record", f"{levels}")
    expect(refused[:-1] == [True] * (held - 1) and not refused[-1],
           "reacquisition jobs refused until the last flushed job has ended", f"{refused}")
    tags = [tag for tag, _, _ in ended(queue)]
    expect(tags == [1, 2, 3, 4, 5, 6, 0x85, 0x86, 7], "flushed jobs end in queue order", f"{tags}")
    expect(queue.running is not None and queue.running.job.tag == 8, "the kept job runs after the flush")

    # Held and immediate flushes end the same jobs in the same order
    at_once = full_queue()
    expect(at_once.abort(flush=True) == held, "an immediate flush reports the places it held")
    expect(ended(at_once) == ended(queue)[:9], "a held flush ends as an immediate one")


def check_flushed_places_waiting():
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(2), HOST)
    queue.push(job(0x85), LOOP)
    held = queue.abort(flush=True, abort=False, late=True, hold=True)
    expect(held == 2 and queue.level() == 2 and ended(queue) == [],
           "flushed jobs behind a taken job hold their places while the running job runs",
           f"{held} {queue.level()} {ended(queue)}")
    try:
        queue.end_flushed()
        early = True
    except ValueError:
        early = False
    expect(not early, "no flushed job ends before the running job")
    queue.end_running(jobqueue.ENDED_FULL)
    expect(queue.level() == 2, "the running job's record frees no place", f"{queue.level()}")
    queue.end_flushed()
    expect(queue.level() == 1, "the taken job's record frees its place", f"{queue.level()}")
    queue.end_flushed()
    expect(queue.level() == 0 and queue.running is None, "the last flushed record frees the last place")
    want = [(1, 1, jobqueue.ENDED_FULL), (2, 1, jobqueue.ENDED_ABORTED), (0x85, 2, jobqueue.ENDED_ABORTED)]
    expect(ended(queue) == want, "running job, taken job, then the queued job", f"{ended(queue)}")


def check_capture_abort():
    full = jobqueue.ENDED_FULL
    aborted = jobqueue.ENDED_ABORTED
    rejected = jobqueue.ENDED_REJECTED
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(2), HOST)
    queue.push(job(3, fresh=True), HOST)
    queue.push(job(4), HOST)
    queue.push(job(0x85), LOOP)
    queue.abort(flush=False, abort=False, capture=True)
    expect(ended(queue) == [(1, 1, aborted), (2, 1, rejected)],
           "the running job is aborted and a queued job on the aborted snapshot rejected", f"{ended(queue)}")
    expect(queue.running is not None and queue.running.job.tag == 3 and queue.current == 2,
           "the fresh job then takes the number after the aborted snapshot")
    queue.run_all()
    want = [(1, 1, aborted), (2, 1, rejected), (3, 2, full), (4, 2, full), (0x85, 3, full)]
    expect(ended(queue) == want, "later jobs run on their own snapshots", f"{ended(queue)}")

    # Nothing running, then pushes that name the aborted snapshot or ask again
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.abort(flush=False, abort=False, capture=True)
    late = queue.push(job(1), HOST)
    fresh = queue.push(job(2, fresh=True), HOST)
    queue.run_all()
    expect(late.snapshot == 1 and fresh.snapshot == 2, "the aborted number is not given again",
           f"{late.snapshot} {fresh.snapshot}")
    expect(ended(queue) == [(1, 1, rejected), (2, 2, full)], "a later job of FRESH = 0 is rejected",
           f"{ended(queue)}")

    # A job taken for the next search ends after the running job
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(2), HOST)
    queue.push(job(3), HOST)
    queue.abort(flush=False, abort=False, late=True, capture=True)
    expect(ended(queue) == [(1, 1, aborted), (2, 1, aborted), (3, 1, rejected)],
           "running job, taken job, then the queued job rejected", f"{ended(queue)}")
    expect([item.taken for item in queue.ended] == [False, True, False], "the second record is the taken form")

    # With FLUSH in the same write the queued jobs are flushed, not rejected
    queue = jobqueue.JobQueue()
    queue.capture()
    queue.push(job(1), HOST)
    queue.push(job(2), HOST)
    queue.push(job(3, fresh=True), HOST)
    queue.abort(flush=True, abort=False, capture=True)
    expect(ended(queue) == [(1, 1, aborted), (2, 1, aborted), (3, 2, aborted)],
           "a flush in the same write ends the queued jobs aborted", f"{ended(queue)}")
    fresh = queue.push(job(4, fresh=True), HOST)
    expect(fresh.snapshot == 2, "the flushed request is withdrawn, the aborted number is kept", f"{fresh.snapshot}")


if __name__ == "__main__":
    run([check_overtaking, check_many_passing, check_flush, check_flush_order, check_flush_taken,
         check_flush_without_abort, check_not_taken, check_abort_idle, check_started_capture,
         check_flushed_places, check_flushed_places_waiting, check_capture_abort])
    finish()
