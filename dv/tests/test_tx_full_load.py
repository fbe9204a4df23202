import cocotb
import pyuvm

from kpf_tx_env.base_test import TxBaseTest, group
from kpf_tx_env.schedule import take_edge

FRAMES = 3


class FullLoad(TxBaseTest):
    """Ready high on every lane and valid high on every slot: a word on every lane in every cycle, no underrun."""

    configs = ()
    frames = FRAMES
    bound = 8000

    async def body(self):
        configs = self.configs
        for cfg in configs:
            self.logger.info(f"group {cfg.index}: kind {cfg.kind}, {cfg.nphy} PHYs from slice {cfg.base}, "
                             f"M {cfg.m}, GID 0x{cfg.gid:02x}")
        if not await self.run_periods(configs, self.frames):
            return
        self.check_every_cycle(configs)
        await self.read_counters(configs)
        await self.finish(configs)
        for cfg in configs:
            for slot in cfg.slices:
                self.check(self.counter_total("SLOT_UNDERRUN_CNT", slot) == 0,
                           f"slot {slot} counted {self.counter_total('SLOT_UNDERRUN_CNT', slot)} underruns")
                self.check(self.counter_total("SLOT_OH_CNT", slot) >= self.frames,
                           f"slot {slot} sent {self.counter_total('SLOT_OH_CNT', slot)} OH blocks")

    def check_every_cycle(self, configs):
        # lane 0 of every PHY has taken one word of its stream at every edge since S + 7
        now = self.model.cycle
        for cfg in configs:
            run = self.run_of(cfg)
            for phy in run.phys:
                self.check(phy.taken == now - (run.start + 7),
                           f"group {cfg.index} PHY {phy.number}: {phy.taken} words taken in "
                           f"{now - run.start - 7} cycles")


@pyuvm.test()
class Full100GEight(FullLoad):
    seed = 7101
    configs = tuple(group(index, 0, 1, index) for index in range(8))


@pyuvm.test()
class Full200GFour(FullLoad):
    seed = 7102
    configs = tuple(group(index, 1, 1, 2 * index) for index in range(4))


@pyuvm.test()
class Full400GTwo(FullLoad):
    seed = 7103
    configs = (group(0, 2, 1, 0), group(5, 2, 1, 4))


@pyuvm.test()
class Full800G(FullLoad):
    seed = 7104
    configs = (group(0, 3, 1, 0),)


@pyuvm.test()
class Full8x100G(FullLoad):
    seed = 7105
    configs = (group(2, 0, 8, 0),)


@pyuvm.test()
class FullBonded3And5(FullLoad):
    """A 3 x 100G and a 5 x 100G group beside each other."""

    seed = 7106
    configs = (group(0, 0, 3, 0), group(1, 0, 5, 3))


@pyuvm.test()
class FullBondedMix(FullLoad):
    seed = 7107
    configs = (group(3, 1, 2, 0), group(4, 0, 2, 4), group(6, 0, 1, 6), group(7, 0, 1, 7))


@pyuvm.test()
class FullBonded4x200G(FullLoad):
    seed = 7108
    configs = (group(1, 1, 4, 0),)


@pyuvm.test()
class FullBonded2x400G(FullLoad):
    seed = 7109
    configs = (group(5, 2, 2, 0),)


@pyuvm.test()
class FullBonded6x100G(FullLoad):
    seed = 7111
    configs = (group(4, 0, 6, 2), group(0, 0, 2, 0))


@pyuvm.test()
class FullBonded7x100G(FullLoad):
    seed = 7110
    configs = (group(6, 0, 7, 1),)


@pyuvm.test()
class FullOhRegisterWrites(FullLoad):
    """SLOT_MID and SLOT_DIAG written back to back under full load.

    A write is in the OH blocks built from three edges after it on. The
    writes fall at every phase against the OH build edges, so lock step
    checks both sides of that edge.
    """

    seed = 7112
    configs = (group(0, 1, 1, 0, gid=0x3C), group(1, 0, 2, 2, gid=0xC3), group(2, 2, 1, 4, gid=0x5A))
    frames = 8
    bound = 12000

    async def body(self):
        writer = cocotb.start_soon(self.write_registers())
        await super().body()
        self.stop = True
        await writer
        self.logger.info(f"{self.writes} SLOT_MID and SLOT_DIAG writes")

    async def write_registers(self):
        self.stop = False
        self.writes = 0
        while not self.stop:
            slot = self.rng.randrange(8)
            if self.rng.random() < 0.3:
                await self.write("SLOT_MID", self.rng.getrandbits(9), slot)
            else:
                await self.write("SLOT_DIAG", self.rng.getrandbits(32), slot)
            self.writes += 1


@pyuvm.test()
class FullOhBuildEdge(FullLoad):
    """SLOT_DIAG writes that complete three and two edges before an OH build edge.

    The first is in the OH block built at that edge, the second only in the
    next one. The model's OH blocks confirm that the writes met their edges.
    """

    seed = 7113
    configs = (group(4, 0, 1, 3, gid=0x77),)
    frames = 1
    bound = 6000

    async def body(self):
        cfg = self.configs[0]
        if not await self.bring_up(cfg):
            return
        slot = self.model.slots[cfg.base]
        phy = slot.phy
        for number in range(8):
            ahead = 3 if number % 2 else 2
            value = 0x1000_0000 * (number + 1) + self.rng.getrandbits(24)
            frame = phy.next_frame + (phy.next_block > 0) + 1
            build = take_edge(self.model, phy, frame, 0)
            planned = build - ahead
            # a transfer asked for in cycle t has its setup phase in cycle t + 1
            await self.until(lambda: self.cycle() >= planned - 3, 400, "the cycle of the write")
            transfer = await self.write("SLOT_DIAG", value, cfg.base)
            self.check(transfer.edge == planned, f"SLOT_DIAG write completed at edge {transfer.edge}, "
                                                 f"planned {planned}")
            await self.until(lambda: frame + 1 in slot.oh, 400, "the OH build")
            carried = slot.oh[frame + 1] >> 56 & 0xFFFF_FFFF
            self.check((carried == value) == (ahead == 3),
                       f"OH block of frame {frame + 1} built at edge {build} carries 0x{carried:08x}, "
                       f"write of 0x{value:08x} at edge {transfer.edge}")
        await self.finish([cfg])
