import pyuvm

from kpf_env.base_test import KpfBaseTest
from kpf_env.scenario import GroupSetup


@pyuvm.test()
class BringupM4(KpfBaseTest):
    seed = 4101
    group = GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x05)


@pyuvm.test()
class BringupM4LaneLag126(KpfBaseTest):
    seed = 4105
    group = GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x12)
    lane_lag = 126


@pyuvm.test()
class BringupM4Aligned(KpfBaseTest):
    """No skew and no bit offset, which is where the latency limit is defined."""

    seed = 4106
    group = GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x33)
    max_offset = 0
    max_skew = 0


@pyuvm.test()
class BringupBase5(KpfBaseTest):
    seed = 4103
    group = GroupSetup(index=2, kind=0, nphy=1, base=5, m=4, gid=0xA7)


@pyuvm.test()
class BringupM64(KpfBaseTest):
    seed = 4102
    group = GroupSetup(index=0, kind=0, nphy=1, base=0, m=64, gid=0x3C)


@pyuvm.test()
class BringupM255(KpfBaseTest):
    """A frame is 10,925 cycles here, so fewer frames are compared."""

    seed = 4104
    group = GroupSetup(index=0, kind=0, nphy=1, base=0, m=255, gid=0x81)
    frames_compared = 4
    frames_margin = 4
