# ------------------------------------------------------------------------------
# resume.py  Resume block of a wake whose receiver time is not moved on
# ------------------------------------------------------------------------------

import dataclasses

from . import sleep


@dataclasses.dataclass
class KeptTimeSleep(sleep.Sleep):
    """A sleep with the receiver time of the cycle after the set strobe.

    R follows from t1, or from that receiver time when t1 is not greater
    than it, which is the case after an AON reset made the elapsed ticks 0.
    """
    running: int = 0

    @property
    def resume_block(self):
        t1 = self.t1
        return sleep.resume_block(t1 if t1 > self.running else self.running)
