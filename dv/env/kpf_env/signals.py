from cocotb.simtime import get_sim_time
from cocotb.utils import get_sim_steps

# Weak high reads as 1, every other non-binary value as 0.
_RESOLVE = str.maketrans("XZUWLH-xzuwlh", "0000010000001")

CLOCK_PERIOD_PS = 2222


def read_packed(handle):
    """Return the value of a vector as an int, and whether any bit was not 0 or 1."""
    text = str(handle.value)
    try:
        return int(text, 2), False
    except ValueError:
        return int(text.translate(_RESOLVE), 2), True


class Timebase:
    """Cycle numbers from simulation time, so every component agrees on them.

    Components sample and drive at the falling edge, once per cycle, which
    reads settled values on every simulator. The cycle of a sample is the
    number of whole clock periods before it.
    """

    def __init__(self, period_ps=CLOCK_PERIOD_PS):
        self.period_ps = period_ps
        self.period_steps = get_sim_steps(period_ps, "ps")

    def cycle(self):
        return get_sim_time("step") // self.period_steps


TIMEBASE = None


def timebase():
    global TIMEBASE
    if TIMEBASE is None:
        TIMEBASE = Timebase()
    return TIMEBASE
