import pyuvm

from pcd_rate_bench import Burst


@pyuvm.test()
class BurstLate1(Burst):
    seed = 8311
    delay = 1


@pyuvm.test()
class BurstLate8(Burst):
    seed = 8312
    delay = 8
