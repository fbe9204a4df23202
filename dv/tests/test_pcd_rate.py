import pyuvm

from pcd_rate_bench import Rate, Burst


@pyuvm.test()
class FullRate(Rate):
    """in_valid_i high in every cycle for 200 blocks."""

    seed = 8301
    bound = 200 * 64 + 3000


@pyuvm.test()
class RandomGaps(Rate):
    """Valid drawn in every cycle, with beats going in at 85 % of the cycles."""

    seed = 8302
    blocks = 40
    valid_probability = 0.85
    check_rate = False
    bound = 40 * 80 + 3000


@pyuvm.test()
class BurstLate16(Burst):
    seed = 8313
    delay = 16
