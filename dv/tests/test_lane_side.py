import random

import pyuvm
from cocotb.triggers import ClockCycles

from kpf_model.line import LanePlan
from kpf_model.tx import GroupConfig, TxGroup
from kpf_env.base_test import KpfBaseTest
from kpf_env.scenario import GroupSetup, period_cycles

PHY_SKEW_MAX_CYCLES = 495
INSTANCE_LAG_LIMIT_BLOCKS = 463


class LaneSideTest(KpfBaseTest):
    """Bring up the groups of make_runs() together and compare every block of each."""

    trace = False

    def make_runs(self):
        raise NotImplementedError

    async def body(self):
        runs = self.make_runs()
        bound = await self.bring_up(runs, trace=self.trace)
        await self.after_lock(runs)
        await self.run_to_end(runs, bound)

    async def after_lock(self, runs):
        pass


# BONDED COLD BRING-UP
@pyuvm.test()
class BondedColdBringup(LaneSideTest):
    """Four 200G PHYs bonded, lanes anywhere in the group's slices, skew inside and between PHYs."""

    seed = 5101
    trace = True
    setup = GroupSetup(index=3, kind=1, nphy=4, base=0, m=4, gid=0x6B)

    def make_runs(self):
        setup = self.setup
        for _ in range(100):
            stalls = [self.rng.randint(0, PHY_SKEW_MAX_CYCLES) for _ in range(setup.nphy)]
            stalls[self.rng.randrange(setup.nphy)] = 0
            self.runs = []
            run = self.new_group(setup, phy_stalls=stalls)
            lags = [run.instance_lag(frame) for frame in (8, 9, 10)]
            if max(lags) <= INSTANCE_LAG_LIMIT_BLOCKS:
                break
        self.instance_lags = lags
        self.logger.info(f"instance lag {lags} blocks for PHY stalls {stalls}")
        return [run]


@pyuvm.test()
class BondedColdBringupM7(BondedColdBringup):
    seed = 5102
    setup = GroupSetup(index=0, kind=1, nphy=4, base=0, m=7, gid=0xC4)


# ONE PHY OF EACH KIND
class SinglePhy(LaneSideTest):
    frames_compared = 4
    kind = 0
    base = 0

    def make_runs(self):
        setup = GroupSetup(index=self.kind * 2 + 1, kind=self.kind, nphy=1, base=self.base, m=4,
                           gid=0x40 + self.kind)
        return [self.new_group(setup)]


@pyuvm.test()
class SinglePhy100G(SinglePhy):
    seed = 5111
    kind = 0
    base = 3


@pyuvm.test()
class SinglePhy200G(SinglePhy):
    seed = 5112
    kind = 1
    base = 6


@pyuvm.test()
class SinglePhy400G(SinglePhy):
    seed = 5113
    kind = 2
    base = 4


@pyuvm.test()
class SinglePhy800G(SinglePhy):
    seed = 5114
    kind = 3
    base = 0


# LANE LAG AT THE LIMIT
class LaneLag(LaneSideTest):
    frames_compared = 8
    lag = 126

    def make_runs(self):
        setup = GroupSetup(index=4, kind=1, nphy=1, base=2, m=4, gid=0x5D)
        run = self.new_group(setup, lane_lag=self.lag)
        self.check(run.lane_lags == [self.lag], f"lane lag {run.lane_lags}")
        return [run]

    async def after_lock(self, runs):
        self.logger.info(f"lane lag {runs[0].lane_lags} cycles")


@pyuvm.test()
class LaneLag126(LaneLag):
    seed = 5121
    lag = 126


@pyuvm.test()
class LaneLag128(LaneLag):
    seed = 5122
    lag = 128


@pyuvm.test()
class LaneLag129(LaneSideTest):
    """A lag of 129 raises the lane skew alarm and holds the group off, the other group runs on."""

    seed = 5123
    frames_compared = 12
    trace = True

    def make_runs(self):
        self.skewed = self.new_group(GroupSetup(index=1, kind=1, nphy=1, base=0, m=4, gid=0x29),
                                     lane_lag=129, silent=True)
        self.check(self.skewed.lane_lags == [129], f"lane lag {self.skewed.lane_lags}")
        self.running = self.new_group(GroupSetup(index=6, kind=0, nphy=1, base=5, m=5, gid=0x71))
        return [self.skewed, self.running]

    async def run_to_end(self, runs, bound):
        env = self.env
        finished = await self.wait_groups([self.running], bound)
        await self.stop_tracing(self.tracer)
        if not finished:
            return
        skewed = self.skewed
        group = skewed.index
        status0 = await env.apb.read_checked("IRQ_STATUS0")
        self.check(status0 >> group & 1, f"IRQ_STATUS0 reads 0x{status0:08x}, no lane skew alarm for {skewed.name}")
        self.check(not status0 >> (8 + group) & 1 and not status0 >> (16 + group) & 1,
                   f"IRQ_STATUS0 reads 0x{status0:08x}, alarms other than lane skew for {skewed.name}")
        alarms = await env.apb.read_checked("GRP_SKEW_CNT", group)
        self.check(alarms > 0, f"GRP_SKEW_CNT[{group}] reads 0 after a lane lag of 129")
        status = await env.group_status(group)
        self.check(status.state != "RUN", f"{skewed.name} reports {status} with a lane lag of 129")
        running = [cycle for cycle, seen in self.history.get(group, []) if seen.state == "RUN"]
        self.check(not running, f"{skewed.name} was seen in RUN in cycles {running[:4]}")
        # Blocks that do leave are compared with the model by the scoreboard.
        blocks = [env.blocks.blocks[port] for port in skewed.ports]
        words = self.scenario.decoder.words_sent(skewed)
        self.logger.info(f"{skewed.name}: {alarms} skew alarms, status {status}, blocks per port {blocks}, "
                         f"{words} decoder port words")
        await self.check_groups([self.running])
        await self.disable_groups(runs)
        env.watchdog.disarm()


# MAP ERRORS
class MapError(LaneSideTest):
    """A group whose lane numbers fail the map check beside a group that runs."""

    frames_compared = 10
    trace = True
    running_cycles = 0

    def crafted_lanes(self, setup):
        raise NotImplementedError

    def make_runs(self):
        self.running = self.new_group(GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x0E),
                                      min_cycles=self.running_cycles)
        setup = self.bad_setup
        cfg = GroupConfig(setup.index, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)
        tx, lanes = self.crafted_lanes(setup)
        physical = list(cfg.physical_lanes)
        self.rng.shuffle(physical)
        plans = [LanePlan(physical=lane_in, group=tx, lane=lane, offset=self.rng.randint(0, 59),
                          delay=self.rng.randint(0, 126), seed=self.rng.getrandbits(16))
                 for lane_in, lane in zip(physical, lanes)]
        self.bad = self.crafted_group(setup, plans)
        self.bad_cfg = cfg
        return [self.running, self.bad]

    async def after_lock(self, runs):
        env = self.env
        bad = self.bad
        period = period_cycles(bad.setup.m)
        start = env.cycle()
        status = None
        while env.cycle() - start < 8 * period:
            status = await env.group_status(bad.index)
            if status.all_locked and status.map_error:
                break
        self.check(status is not None and status.all_locked and status.map_error,
                   f"{bad.name}: no map error with all lanes locked, status {status}")
        self.logger.info(f"cycle {env.cycle()}: {bad.name} status {status}")

    async def run_to_end(self, runs, bound):
        env = self.env
        finished = await self.wait_groups([self.running], bound)
        await self.stop_tracing(self.tracer)
        if not finished:
            return
        bad = self.bad
        group = bad.index
        status = await env.group_status(group)
        self.check(status.all_locked and status.map_error and not status.map_committed,
                   f"{bad.name}: status {status}, expected all locked, map error, no commit")
        self.check(status.phys_armed == 0 and status.phys_released == 0 and status.state == "WAIT",
                   f"{bad.name}: status {status}, expected no PHY armed")
        armed = [(cycle, seen) for cycle, seen in self.history.get(group, []) if seen.phys_armed or seen.phys_released]
        self.check(not armed, f"{bad.name}: PHYs armed while the map was in error: {armed[:2]}")
        status0 = await env.apb.read_checked("IRQ_STATUS0")
        self.check(status0 >> (16 + group) & 1, f"IRQ_STATUS0 reads 0x{status0:08x}, no map error for {bad.name}")
        ports = list(self.bad_cfg.ports)
        blocks = [env.blocks.blocks[port] for port in ports]
        self.check(not any(blocks), f"{bad.name} sent blocks {blocks} on ports {ports}")
        words = self.scenario.decoder.words_sent_on(range(4 * bad.setup.base, 4 * bad.setup.base + len(bad.plans)))
        self.check(words == 0, f"{bad.name}: {words} words left on the decoder port")
        await self.check_groups([self.running])
        await self.disable_groups(runs)
        env.watchdog.disarm()


@pyuvm.test()
class MapErrorDuplicate(MapError):
    """Two lanes carry number 5 and none number 1, so PHY 1 is complete but must not arm."""

    seed = 5131
    bad_setup = GroupSetup(index=2, kind=0, nphy=2, base=2, m=4, gid=0x22)

    def crafted_lanes(self, setup):
        cfg = GroupConfig(setup.index, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)
        tx = TxGroup(cfg, random.Random(self.seed)).generate(self.frames_crafted())
        return tx, [0, 5, 2, 3, 4, 5, 6, 7]

    def frames_crafted(self):
        return self.frames_bringup + self.frames_compared + 16


@pyuvm.test()
class MapErrorRecovery(MapErrorDuplicate):
    """The duplicate is cured by new lanes, so the map is checked again and the group runs bit-exact."""

    seed = 5133
    running_cycles = 9000
    lane_gap = 100

    async def run_to_end(self, runs, bound):
        env = self.env
        bad = self.bad
        group = bad.index
        fixed = self.new_group(self.bad_setup, phy_stalls=[self.lane_gap] * self.bad_setup.nphy)
        self.logger.info(self.describe(fixed))
        at = self.replace_group(bad, fixed)
        fixed.config = bad.config
        fixed.enabled_cycle = bad.enabled_cycle
        self.attach(fixed)
        switch = env.lanes.start_cycle + at
        self.logger.info(f"the lanes of {bad.name} change in cycle {switch}")
        await ClockCycles(env.dut.clk_i, switch + self.lane_gap - env.cycle())
        status = await env.group_status(group)
        self.check(status.map_error and not status.phys_armed, f"{bad.name}: status {status} before the new lanes")
        self.check(not await env.apb.write("IRQ_STATUS0", 1 << (16 + group)), "IRQ_STATUS0 write refused")
        await self.measure_locks([fixed])
        finished = await self.wait_groups([self.running, fixed], bound)
        await self.stop_tracing(self.tracer)
        if not finished:
            return
        await self.check_groups([self.running])
        self.logger.info(env.scoreboard.summary(fixed.check))
        await self.check_running(fixed)
        status0 = await env.apb.read_checked("IRQ_STATUS0")
        self.check(not status0 >> (16 + group) & 1,
                   f"IRQ_STATUS0 reads 0x{status0:08x}, map error raised again with the lanes fixed")
        for lane in fixed.physical_lanes:
            losses = await env.apb.read_checked("LANE_LOSS_CNT", lane)
            self.check(losses == 1, f"LANE_LOSS_CNT[{lane}] reads {losses} after one gap of {self.lane_gap} cycles")
        await self.disable_groups([self.running, fixed])
        env.watchdog.disarm()


@pyuvm.test()
class MapErrorOutOfRange(MapError):
    """A 200G group (numbers 0 to 7) receives lane 9 of a transmitter set up for two PHYs."""

    seed = 5132
    bad_setup = GroupSetup(index=7, kind=1, nphy=1, base=4, m=4, gid=0x77)

    def crafted_lanes(self, setup):
        cfg = GroupConfig(setup.index, setup.kind, 2, setup.base, setup.m, setup.gid)
        tx = TxGroup(cfg, random.Random(self.seed)).generate(self.frames_bringup + self.frames_compared + 16)
        return tx, [0, 1, 2, 3, 4, 5, 6, 9]

