#!/usr/bin/env python3
# ==============================================================================
# sleep_gaps_case.py : sleep checks with the resume block of a kept time
# ==============================================================================

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "top"))

import sleep_case  # noqa: E402
from mnm_model import resume, sky  # noqa: E402

sleeps_as_logged = sleep_case.sleeps_from_log


def sleeps_from_log(tally, log):
    """The sleeps of sleep_case.py, each with the receiver time of the cycle
    after its set strobe, so that a wake after an AON reset takes R from it."""
    after_set = sleep_case.of_kind(log, "setnext")
    out = []
    for index, span in enumerate(sleeps_as_logged(tally, log)):
        tally.check(index < len(after_set), f"sleep {index}: receiver time after the set logged")
        running = after_set[index][1] if index < len(after_set) else 0
        out.append(resume.KeptTimeSleep(stop_block=span.stop_block, t0=span.t0, ticks=span.ticks,
                                        cal_value=span.cal_value, cal_log=span.cal_log, running=running))
        if out[-1].t1 <= running:
            print(f"figure: sleep {index}: t1 {out[-1].t1} not after the receiver time {running} at the set, "
                  f"R {out[-1].resume_block}")
    return out


def check(args):
    sleep_case.sleeps_from_log = sleeps_from_log
    return sleep_case.check(args)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="sleep_gaps_case.py")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("check")
    command.add_argument("--dir", required=True)
    command.set_defaults(handler=check)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
