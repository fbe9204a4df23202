import random

import pyuvm

from kpf_env.base_test import KpfBaseTest
from kpf_env.scenario import GroupSetup, aligned_group, frames_for


class FullLoad(KpfBaseTest):
    """Every lane of the line valid in every cycle, with no skew, and the latency checked."""

    setups = ()
    offset = 0
    compare_frames = 6
    check_latency = True

    def make_scenario(self):
        rng = random.Random(self.seed)
        parts = [aligned_group(setup, rng, 1, offset=self.offset) for setup in self.setups]
        frames = frames_for(parts, self.compare_frames)
        for part in parts:
            part.extend_to(frames)
        return self.scenario_of(parts)

    async def body(self):
        await self.compare_groups()
        for watch in self.watches:
            self.check(watch.errored_blocks == 0, f"{watch.name}: {watch.errored_blocks} blocks left with err")


# PHY KINDS
@pyuvm.test()
class Full800G(FullLoad):
    seed = 6201
    setups = (GroupSetup(index=0, kind=3, nphy=1, base=0, m=4, gid=0x80),)


@pyuvm.test()
class Full400GTwoGroups(FullLoad):
    seed = 6202
    offset = 23
    setups = (GroupSetup(index=0, kind=2, nphy=1, base=0, m=4, gid=0x40),
              GroupSetup(index=5, kind=2, nphy=1, base=4, m=4, gid=0x41))


@pyuvm.test()
class Full400GBonded(FullLoad):
    seed = 6203
    offset = 41
    setups = (GroupSetup(index=1, kind=2, nphy=2, base=0, m=4, gid=0x42),)


@pyuvm.test()
class Full200GFourGroups(FullLoad):
    seed = 6204
    offset = 7
    setups = tuple(GroupSetup(index=group, kind=1, nphy=1, base=2 * group, m=4, gid=0x20 + group)
                   for group in range(4))


@pyuvm.test()
class Full200GBonded(FullLoad):
    seed = 6205
    offset = 59
    setups = (GroupSetup(index=0, kind=1, nphy=4, base=0, m=4, gid=0x24),)


@pyuvm.test()
class Full100GEightGroups(FullLoad):
    seed = 6206
    offset = 31
    setups = tuple(GroupSetup(index=group, kind=0, nphy=1, base=group, m=4, gid=0x10 + group)
                   for group in range(8))


@pyuvm.test()
class FullBondedMix(FullLoad):
    """A 2 x 200G group beside a 4 x 100G group, both bonded."""

    seed = 6207
    offset = 12
    setups = (GroupSetup(index=2, kind=1, nphy=2, base=0, m=4, gid=0x22),
              GroupSetup(index=6, kind=0, nphy=4, base=4, m=4, gid=0x14))


# DECODER LATENCY
class FullDecLatency(FullLoad):
    setups = (GroupSetup(index=0, kind=3, nphy=1, base=0, m=4, gid=0x81),)


@pyuvm.test()
class FullDecLatency1(FullDecLatency):
    seed = 6211
    dec_latency = 1


@pyuvm.test()
class FullDecLatency2(FullDecLatency):
    seed = 6212
    dec_latency = 2


@pyuvm.test()
class FullDecLatency127(FullDecLatency):
    seed = 6213
    dec_latency = 127


@pyuvm.test()
class FullDecLatency128(FullDecLatency):
    seed = 6214
    dec_latency = 128
