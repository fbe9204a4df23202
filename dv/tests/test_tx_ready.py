import pyuvm

from kpf_model.tx_framer import ENABLE_DELAY, IRQ_MISMATCH, address_of
from kpf_tx_env.base_test import TxBaseTest, group
from kpf_tx_env.stimulus import ALL_LANES, AllReady, HeldLow, LaneDifference, PhyReady, RandomValid, phy_lanes


class RandomReady(TxBaseTest):
    """lane_ready_i drawn per PHY, equal on its lanes, with single drops and long low runs.

    Lock step proves that no word is lost, repeated or reordered. With
    flips, lanes other than lane 0 differ from it in some cycles after the
    start, and every such cycle is a ready mismatch.
    """

    configs = ()
    cycles_run = 3000
    drop = 0.05
    run_start = 0.004
    run_length = (16, 150)
    flip_probability = 0.0
    flip_from = 40                   # cycles after the last start
    valid_probability = None
    bound = 10000

    async def body(self):
        configs = self.configs
        lockstep = self.env.lockstep
        phys = [phy for cfg in configs for phy in phy_lanes(cfg)]
        lockstep.ready = PhyReady(phys, seed=self.seed, drop=self.drop, run_start=self.run_start,
                                  run_length=self.run_length)
        if self.valid_probability is not None:
            for slot in range(8):
                lockstep.valid[slot] = RandomValid(self.valid_probability, seed=self.seed + slot)
        mismatch_bits = sum(1 << (8 + cfg.index) for cfg in configs)
        await self.drained()
        await self.write("IRQ_ENABLE", mismatch_bits)
        await self.enable(*configs)
        if not await self.started(*configs, limit=4000):
            return
        if self.flip_probability:
            await self.cycles(self.flip_from)
            lockstep.ready = LaneDifference(lockstep.ready, phys, self.flip_probability, seed=self.seed)
        await self.cycles(self.cycles_run // 2)
        await self.read_counters(configs)
        await self.cycles(self.cycles_run // 2)
        if self.flip_probability:
            flips = lockstep.ready.flips
            status = await self.read("IRQ_STATUS")
            self.check(status & mismatch_bits == mismatch_bits,
                       f"IRQ_STATUS reads 0x{status:06x} after {len(flips)} lane flips")
        await self.finish(configs)
        for cfg in configs:
            mismatches = self.counter_total("GRP_MISMATCH_CNT", cfg.index)
            slips = self.counter_total("GRP_SLIP_CNT", cfg.index)
            self.logger.info(f"group {cfg.index}: {mismatches} mismatch cycles, {slips} slip alarms, PHY words "
                             f"taken {[phy.taken for phy in self.runs_of(cfg)[-1].phys]}")
            if self.flip_probability:
                self.check(mismatches > 0, f"group {cfg.index}: no ready mismatch was counted")
            else:
                self.check(mismatches == 0, f"group {cfg.index}: {mismatches} ready mismatches counted")

    def runs_of(self, cfg):
        return [run for run in self.model.all_runs() if run.cfg.index == cfg.index]


@pyuvm.test()
class Ready100GBonded(RandomReady):
    seed = 7201
    configs = (group(0, 0, 4, 0), group(1, 0, 4, 4))


@pyuvm.test()
class Ready200GAnd400G(RandomReady):
    seed = 7202
    configs = (group(2, 1, 2, 0), group(3, 2, 1, 4))


@pyuvm.test()
class Ready800G(RandomReady):
    seed = 7203
    configs = (group(4, 3, 1, 0),)
    drop = 0.15


@pyuvm.test()
class ReadyEight100GRandomValid(RandomReady):
    """Eight groups, with valid drawn at random as well, so FIFO levels move both ways."""

    seed = 7204
    configs = tuple(group(index, 0, 1, index) for index in range(8))
    valid_probability = 0.8


@pyuvm.test()
class ReadyLongRuns(RandomReady):
    """Long low runs and no single drops, on a 3 x 100G group and a 200G group."""

    seed = 7205
    configs = (group(5, 0, 3, 0), group(6, 1, 1, 4))
    drop = 0.0
    run_start = 0.01
    run_length = (100, 300)


@pyuvm.test()
class ReadyMismatch100G(RandomReady):
    """Lanes of a PHY with ready other than lane 0: counted, interrupted, and the words follow lane 0."""

    seed = 7206
    configs = (group(1, 0, 2, 2),)
    flip_probability = 0.02


@pyuvm.test()
class ReadyMismatch400G(RandomReady):
    seed = 7207
    configs = (group(7, 2, 1, 4), group(0, 0, 1, 0))
    flip_probability = 0.01


@pyuvm.test()
class ReadyMismatchAtStart(TxBaseTest):
    """Lane 1 of a PHY low in the cycles around the start edge S, which lane 0 ready places.

    The model counts the mismatches sampled at edges after S, so two of the
    three cycles with lane 0 high and lane 1 low count.
    """

    seed = 7208
    bound = 4000

    async def body(self):
        cfg = group(2, 0, 1, 1)
        lane0 = 4 * cfg.base
        await self.drained()
        first = self.cycle() + 80
        self.env.lockstep.ready = HeldLow(HeldLow(AllReady(), 1 << lane0, [(0, first)]), 2 << lane0,
                                          [(first - 2, 5)])
        await self.enable(cfg)
        if not await self.started(cfg):
            return
        self.check(self.run_of(cfg).start == first, f"group started at edge {self.run_of(cfg).start}, not {first}")
        await self.cycles(200)
        await self.finish([cfg])
        mismatches = self.counter_total("GRP_MISMATCH_CNT", cfg.index)
        self.check(mismatches == 2, f"GRP_MISMATCH_CNT[{cfg.index}] read {mismatches} in all")


# LAST RUNNING CYCLES
class ReadyAfterDisable:
    """Every lane ready, but for one pattern in cycle Edq + after of the write that clears EN of a group."""

    def __init__(self, transfers, address, pattern, after):
        self.transfers = transfers
        self.address = address
        self.pattern = pattern
        self.after = after
        self.applied = []                # cycles given the pattern

    def __call__(self, cycle):
        for transfer in reversed(self.transfers):
            if transfer.write and transfer.address & 0xFFC == self.address:
                if not transfer.wdata & 1 and cycle == transfer.edge + ENABLE_DELAY + self.after:
                    self.applied.append(cycle)
                    return self.pattern
                break
        return ALL_LANES


class ReadyMismatchAtStop(TxBaseTest):
    """One cycle of lane readies that differ inside the 800G PHY of group 4, in cycle Edq or Edq + 1 of its stop.

    The group is running up to cycle Edq + 1, so the cycle counts as one
    ready mismatch in both places.
    """

    pattern = 0xFFFF_0000
    after = 1                        # cycles after Edq
    bound = 4000

    async def body(self):
        cfg = group(4, 3, 1, 0, m=4, gid=0x74)
        ready = ReadyAfterDisable(self.env.lockstep.transfers, address_of("GRP_CFG", cfg.index), self.pattern,
                                  self.after)
        self.env.lockstep.ready = ready
        mismatch_bit = 1 << (IRQ_MISMATCH + cfg.index)
        if not await self.bring_up(cfg):
            return
        await self.cycles(300)
        before = await self.read("GRP_MISMATCH_CNT", cfg.index)
        self.check(before == 0, f"GRP_MISMATCH_CNT[4] reads {before} with every lane ready")

        disable = await self.write("GRP_CFG", cfg.register & ~1, cfg.index)
        edq = disable.edge + ENABLE_DELAY
        self.logger.info(f"GRP_CFG[4] cleared EN at edge {disable.edge}, so Edq = {edq}")
        await self.cycles(20)
        count = await self.read("GRP_MISMATCH_CNT", cfg.index)
        status = await self.read("IRQ_STATUS")

        where = f"0x{self.pattern:08x} in cycle Edq{f' + {self.after}' if self.after else ''}"
        self.check(ready.applied == [edq + self.after],
                   f"the pattern was driven in cycles {ready.applied}, planned for {edq + self.after}")
        self.check(count == 1, f"GRP_MISMATCH_CNT[4] reads {count} after {where}, expected 1")
        self.check(status & mismatch_bit, f"IRQ_STATUS reads 0x{status:06x} after {where}, bit 12 expected set")

        await self.drained()
        await self.read("GRP_MISMATCH_CNT", cfg.index)
        self.compare_total("GRP_MISMATCH_CNT", cfg.index)


@pyuvm.test()
class ReadyMismatchLastCycleUpper(ReadyMismatchAtStop):
    """Lanes 16 to 31 high and 0 to 15 low in cycle Edq + 1."""

    seed = 7209


@pyuvm.test()
class ReadyMismatchLastCycleLower(ReadyMismatchAtStop):
    """Lanes 0 to 15 high and 16 to 31 low in cycle Edq + 1."""

    seed = 7210
    pattern = 0x0000_FFFF


@pyuvm.test()
class ReadyMismatchLastCycleLane0(ReadyMismatchAtStop):
    """Lane 0 alone low in cycle Edq + 1, a difference inside one slice."""

    seed = 7211
    pattern = 0xFFFF_FFFE


@pyuvm.test()
class ReadyMismatchAtEdqUpper(ReadyMismatchAtStop):
    seed = 7212
    after = 0


@pyuvm.test()
class ReadyMismatchAtEdqLower(ReadyMismatchAtStop):
    seed = 7213
    pattern = 0x0000_FFFF
    after = 0
