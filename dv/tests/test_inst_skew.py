import random

import pyuvm

from kpf_env.base_test import KpfBaseTest
from kpf_env.regs import GroupStatus
from kpf_env.scenario import GroupSetup, aligned_group, frames_for, place_instance_lag, place_phy_skew

LAG_FRAMES = range(2, 30)


class SkewTest(KpfBaseTest):
    setup = GroupSetup(index=0, kind=0, nphy=2, base=0, m=4, gid=0x2B)
    compare_frames = 5

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, 1, offset=self.rng.randrange(60))
        self.place(part)
        lags = part.instance_lags(LAG_FRAMES)
        self.logger.info(f"instance lag {min(lags)}..{max(lags)} blocks over frames "
                         f"{LAG_FRAMES.start} to {LAG_FRAMES.stop - 1}")
        self.instance_lag = max(lags)
        parts = [part] + self.other_parts()
        frames = frames_for(parts, self.compare_frames)
        for other in parts:
            other.extend_to(frames)
        return self.scenario_of(parts)

    def place(self, part):
        raise NotImplementedError

    def other_parts(self):
        return []

    async def check_no_skew_alarm(self, part):
        group = part.setup.index
        skew = await self.read_counter("GRP_SKEW_CNT", group)
        self.check(skew == 0, f"GRP_SKEW_CNT[{group}] reads {skew}")
        status0 = await self.read_counter("IRQ_STATUS0")
        status1 = await self.read_counter("IRQ_STATUS1")
        self.check(status0 & (0x0101_0101 << group) == 0, f"IRQ_STATUS0 reads 0x{status0:08x}")
        self.check(status1 & (0x0101 << group) == 0, f"IRQ_STATUS1 reads 0x{status1:08x}")


class InstanceLagPasses(SkewTest):
    lag = 463
    late_phy = 1

    def place(self, part):
        delay, offset = place_instance_lag(part, self.lag, self.late_phy)
        self.logger.info(f"PHY {self.late_phy} is {delay} cycles late at bit offset {offset}")

    async def body(self):
        await self.start(self.make_scenario())
        watch = self.watches[0]
        part = self.scenario.groups[0]
        if not await self.wait_frames(watch, self.compare_frames):
            return
        self.check(self.instance_lag == self.lag, f"instance lag {self.instance_lag}, {self.lag} intended")
        self.check_single_run(watch)
        await self.check_running(part)
        await self.check_no_skew_alarm(part)
        await self.check_clean_counters(part)
        await self.disable_all()


@pyuvm.test()
class InstanceLag463(InstanceLagPasses):
    """1.1 us between the PHYs of a bonded 2 x 100G group."""

    seed = 6501
    lag = 463
    late_phy = 1


@pyuvm.test()
class InstanceLag512(InstanceLagPasses):
    """The largest instance lag that passes, on a bonded 2 x 200G group with PHY 0 late."""

    seed = 6502
    setup = GroupSetup(index=2, kind=1, nphy=2, base=0, m=4, gid=0x7E)
    lag = 512
    late_phy = 0


@pyuvm.test()
class InstanceLag513(SkewTest):
    """One block over the limit: the group stays silent, and a 200G group beside it runs on."""

    seed = 6503
    lag = 513
    late_phy = 1
    watch_frames = 24

    def place(self, part):
        delay, offset = place_instance_lag(part, self.lag, self.late_phy)
        self.logger.info(f"PHY {self.late_phy} is {delay} cycles late at bit offset {offset}")

    def other_parts(self):
        setup = GroupSetup(index=5, kind=1, nphy=1, base=4, m=4, gid=0x3A)
        return [aligned_group(setup, self.rng, 1, offset=None)]

    def make_scenario(self):
        self.compare_frames = self.watch_frames
        return super().make_scenario()

    async def body(self):
        env = self.env
        scenario = self.make_scenario()
        await self.start(scenario, require_output=False)
        skewed, other = scenario.groups
        skewed_watch, other_watch = self.watches
        self.check(self.instance_lag == self.lag, f"instance lag {self.instance_lag}, {self.lag} intended")

        # ALARM ON THE SKEWED GROUP
        if not await self.wait_frames(other_watch, 2):
            return
        group = skewed.setup.index
        limit = int(12 * skewed.period_cycles)
        start = env.cycle()
        status1 = 0
        while env.cycle() - start < limit and not status1 >> group & 1:
            status1 = await self.read_counter("IRQ_STATUS1")
        self.check(status1 >> group & 1, f"IRQ_STATUS1 reads 0x{status1:08x}, no instance skew alarm")
        alarm_cycle = env.cycle()
        if not await self.wait_frames(other_watch, self.watch_frames - 4):
            return

        blocks = [env.blocks.blocks[port] for port in skewed.ports]
        last = [env.blocks.last_valid_cycle[port] for port in skewed.ports]
        self.logger.info(f"alarm seen by cycle {alarm_cycle}, blocks on the skewed group's ports {blocks}, "
                         f"last in cycles {last}, runs {len(skewed_watch.runs)}")
        quiet = int(8 * skewed.period_cycles)
        self.check(all(cycle is None or cycle < env.cycle() - quiet for cycle in last),
                   f"the skewed group still sends blocks, last in cycles {last} at cycle {env.cycle()}")
        skew = await self.read_counter("GRP_SKEW_CNT", group)
        self.logger.info(f"GRP_SKEW_CNT[{group}] reads {skew}")
        self.check(skew >= 1, f"GRP_SKEW_CNT[{group}] reads {skew}")
        status0 = await self.read_counter("IRQ_STATUS0")
        self.check(status0 & (0x0101_0101 << group) == 0,
                   f"IRQ_STATUS0 reads 0x{status0:08x}, a lane alarm on a group without lane skew")
        status = GroupStatus.decode(await self.read_counter("GRP_STATUS", group))
        self.check(status.state != "RUN" and not status.member_error and not status.map_error,
                   f"skewed group status {status}")

        # THE OTHER GROUP RUNS ON
        self.check_single_run(other_watch)
        await self.check_running(other)
        await self.check_no_skew_alarm(other)
        await self.disable_all()


@pyuvm.test()
class PhySkew1100ns(SkewTest):
    """1.1 us between PHYs and 280 ns of lane skew inside each, drawn independently."""

    seed = 6504
    setup = GroupSetup(index=1, kind=1, nphy=2, base=0, m=4, gid=0x61)
    compare_frames = 6

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, 1, offset=None)
        late = self.rng.randrange(2)
        shifts = place_phy_skew(part, self.rng, 126, 495, late)
        lags = part.instance_lags(LAG_FRAMES)
        self.logger.info(f"PHY {late} late by {shifts} cycles between latest lanes, lane lag {part.lane_lags}, "
                         f"instance lag {min(lags)}..{max(lags)} blocks")
        self.check(part.lane_lags == [126, 126] and max(lags) <= 512, "skew placement is off")
        frames = frames_for([part], self.compare_frames)
        part.extend_to(frames)
        return self.scenario_of([part])

    async def body(self):
        await self.start(self.make_scenario())
        watch = self.watches[0]
        part = self.scenario.groups[0]
        if not await self.wait_frames(watch, self.compare_frames):
            return
        self.check_single_run(watch)
        await self.check_running(part)
        await self.check_no_skew_alarm(part)
        await self.check_clean_counters(part)
        await self.disable_all()
