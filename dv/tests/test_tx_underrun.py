import pyuvm

from kpf_model.tx_framer import OH_USED, REPLACEMENT_USED
from kpf_tx_env.base_test import TxBaseTest, group, period_cycles
from kpf_tx_env.schedule import UnderrunWindow
from kpf_tx_env.stimulus import GapValid, PhyReady, phy_lanes


class Underrun(TxBaseTest):
    """Replacement blocks on one slot exactly where the test empties its FIFO, with the framing unmoved.

    windows holds (slot, first block, last block), each block as (frame,
    position). Every slot has the underrun interrupt enabled.
    """

    record = True
    configs = ()
    windows = ()
    frames = 4
    bound = 8000

    async def body(self):
        configs = self.configs
        lockstep = self.env.lockstep
        for slot, first, last in self.windows:
            lockstep.valid[slot] = UnderrunWindow(self.model, slot, first, last)
        await self.drained()
        await self.write("IRQ_ENABLE", 0xFF)
        await self.enable(*configs)
        if not await self.started(*configs):
            return
        longest = max(period_cycles(cfg) for cfg in configs)
        await self.cycles(self.frames * longest)
        self.check_replacements()
        status = await self.read("IRQ_STATUS")
        expected = sum(1 << slot for slot, _, _ in self.windows)
        self.check(status & 0xFF == expected, f"IRQ_STATUS reads 0x{status:06x}, underruns expected on 0x{expected:02x}")
        await self.write("IRQ_STATUS", 0xFF)
        await self.cycles(8)
        self.check(not self.env.dut.irq_o.value, "irq_o is still high after the underrun bits were cleared")
        await self.finish(configs)
        for slot, first, last in self.windows:
            self.check(self.counter_total("SLOT_UNDERRUN_CNT", slot) == self.replaced(first, last),
                       f"SLOT_UNDERRUN_CNT[{slot}] read {self.counter_total('SLOT_UNDERRUN_CNT', slot)} in all")

    def replaced(self, first, last):
        blocks = 40 * self.configs[0].m
        count = 0
        frame, position = first
        while (frame, position) <= last:
            count += position > 0
            position += 1
            if position == blocks:
                frame, position = frame + 1, 0
        return count

    def check_replacements(self):
        # the stimulus made exactly the planned replacement blocks
        windows = {slot: (first, last) for slot, first, last in self.windows}
        for slot in self.model.slots:
            if not slot.blocks:
                continue
            replaced = [(frame, position) for frame, position, index, _ in slot.blocks if index == REPLACEMENT_USED]
            oh = [frame for frame, position, index, _ in slot.blocks if index == OH_USED]
            self.check(oh == list(range(len(oh))), f"slot {slot.index}: OH blocks of frames {oh[:8]}")
            if slot.index not in windows:
                self.check(not replaced, f"slot {slot.index}: replacement blocks at {replaced[:4]}")
                continue
            first, last = windows[slot.index]
            planned = self.replaced(first, last)
            self.check(len(replaced) == planned and replaced[0] == first and replaced[-1] <= last,
                       f"slot {slot.index}: {len(replaced)} replacement blocks from {replaced[:1]} to "
                       f"{replaced[-1:]}, planned {planned} from {first} to {last}")
            self.logger.info(f"slot {slot.index}: replacement blocks from {replaced[0]} to {replaced[-1]}")


@pyuvm.test()
class UnderrunPayload100G(Underrun):
    """One replacement block in the middle of frame 1."""

    seed = 7401
    configs = (group(0, 0, 1, 2, m=4, gid=0x51),)
    windows = ((2, (1, 57), (1, 57)),)


@pyuvm.test()
class UnderrunAfterOh200G(Underrun):
    """The block right after the OH block, on one instance of a 200G PHY."""

    seed = 7402
    configs = (group(1, 1, 1, 4, m=5, gid=0x52),)
    windows = ((5, (2, 1), (2, 1)),)


@pyuvm.test()
class UnderrunWholeFrame100G(Underrun):
    """Every payload block of frame 1 replaced, with the OH blocks of frames 1 and 2 sent as usual."""

    seed = 7403
    configs = (group(2, 0, 2, 0, m=4, gid=0x53),)
    windows = ((1, (1, 1), (1, 159)),)


@pyuvm.test()
class UnderrunMixed800G(Underrun):
    """Three slots of one 800G PHY, each at its own place: after an OH block, mid-frame, and a run of blocks."""

    seed = 7404
    configs = (group(3, 3, 1, 0, m=4, gid=0x54),)
    windows = ((0, (1, 1), (1, 1)), (3, (1, 80), (1, 80)), (6, (2, 150), (3, 12)))


@pyuvm.test()
class UnderrunRandomGaps(TxBaseTest):
    """Valid in runs with gaps on every slot, and random ready per PHY, so underruns fall anywhere."""

    seed = 7405
    bound = 9000

    async def body(self):
        configs = (group(0, 0, 2, 0, m=5), group(1, 1, 1, 2, m=4), group(2, 0, 1, 4, m=6), group(3, 0, 3, 5, m=4))
        lockstep = self.env.lockstep
        for slot in range(8):
            lockstep.valid[slot] = GapValid(high=(5, 120), low=(1, 30), seed=self.seed * 8 + slot)
        lockstep.ready = PhyReady([phy for cfg in configs for phy in phy_lanes(cfg)], seed=self.seed, drop=0.03)
        await self.drained()
        await self.write("IRQ_ENABLE", 0xFF)
        await self.enable(*configs)
        if not await self.started(*configs):
            return
        await self.cycles(3500)
        await self.read("IRQ_STATUS")
        await self.write("IRQ_STATUS", 0xFF)
        await self.finish(configs)
        underruns = [self.counter_total("SLOT_UNDERRUN_CNT", slot) for slot in range(8)]
        self.logger.info(f"underruns per slot {underruns}")
        self.check(all(underruns), f"a slot had no underrun: {underruns}")
