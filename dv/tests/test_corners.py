import random

import pyuvm

from kpf_env.base_test import KpfBaseTest
from kpf_env.regs import GroupStatus
from kpf_env.scenario import GroupSetup, aligned_group, frames_for
from kpf_env.scoreboard import LATENCY_MAX


class CornerTest(KpfBaseTest):
    setup = GroupSetup()
    offset = 0
    compare_frames = 6
    extra_cycles = 0

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, 1, offset=self.offset)
        self.plan_line(part)
        part.extend_to(frames_for([part], self.compare_frames, extra_cycles=self.extra_cycles))
        return self.scenario_of([part])

    def plan_line(self, part):
        pass

    async def body(self):
        await self.compare_groups()

    @property
    def part(self):
        return self.scenario.groups[0]

    @property
    def watch(self):
        return self.watches[0]


# MARKER POSITIONS
class MarkerPositions(CornerTest):
    """With P mod 6 = 5m mod 6 coprime to 6, the marker visits all six symbol positions."""

    check_latency = True
    compare_frames = 8

    async def body(self):
        await super().body()
        tap = self.scenario.decoder
        run = self.watch.runs[0] if self.watch.runs else None
        for lane in self.part.logical_lanes:
            seen = sorted({position for cycle, seen_lane, _, position, _ in tap.markers
                           if seen_lane == lane and run is not None and cycle >= run.start_cycle})
            self.check(seen == list(range(6)), f"logical lane {lane} had markers at symbols {seen} during the run")


@pyuvm.test()
class MarkerPositionsM5(MarkerPositions):
    seed = 6601
    setup = GroupSetup(index=0, kind=0, nphy=1, base=0, m=5, gid=0x15)


@pyuvm.test()
class MarkerPositionsM7(MarkerPositions):
    seed = 6602
    setup = GroupSetup(index=3, kind=1, nphy=1, base=6, m=7, gid=0x17)
    offset = 29


# GEARBOX WRAP AT THE FRAME BOUNDARY
class GearboxWrap(CornerTest):
    """Every instance frame is exactly 40m blocks, so the last block and the next OH block meet at the marker."""

    check_latency = True

    async def body(self):
        await super().body()
        wraps = self.watch.wraps
        self.logger.info(f"frame ends followed by an exact OH block, per member: {wraps}")
        self.check(min(wraps) >= self.compare_frames - 1, f"only {min(wraps)} exact frame ends per member")


@pyuvm.test()
class GearboxWrapM4(GearboxWrap):
    seed = 6611
    setup = GroupSetup(index=0, kind=3, nphy=1, base=0, m=4, gid=0x44)
    offset = 13


@pyuvm.test()
class GearboxWrapM6(GearboxWrap):
    """The marker always starts at symbol 0 of a word."""

    seed = 6612
    setup = GroupSetup(index=7, kind=0, nphy=1, base=3, m=6, gid=0x66)
    offset = 50


# UNCORRECTABLE OH BLOCKS
@pyuvm.test()
class OhUncorrectable(CornerTest):
    """The target OH block of one member in FILL and an OH block of the other in RUN arrive uncorrectable."""

    seed = 6621
    setup = GroupSetup(index=2, kind=1, nphy=1, base=2, m=4, gid=0x9C)
    offset = 35
    compare_frames = 8

    def frame_of_mfas(self, mfas, after=0):
        tx = self.part.tx
        return next(frame for frame in range(after, tx.frames) if tx.mfas(frame) == mfas & 255)

    async def body(self):
        env = self.env
        scenario = self.make_scenario()
        await self.start(scenario)
        part = self.part
        tap = scenario.decoder
        fill_member, run_member = 0, 1

        # FILL: the target is five above the latest MFAS of the first slot when ARM is taken
        cycle = await env.poll_group(part.setup.index, lambda status: status.state in ("ARM", "FILL"),
                                     int(30 * part.period_cycles))
        if not self.check(cycle is not None, "the group never left WAIT"):
            return
        latest = await self.read_counter("SLOT_OH", part.ports[0]) & 0xFF
        # one OH block may have arrived between ARM and the read
        targets = [self.frame_of_mfas(latest + step) for step in (4, 5)]
        for frame in targets:
            tap.mark_oh(part, part.members[fill_member], frame)
        self.logger.info(f"{GroupStatus.decode(await self.read_counter('GRP_STATUS', part.setup.index)).state} "
                         f"by cycle {cycle}, latest MFAS {latest}, OH blocks of member {fill_member} "
                         f"uncorrectable in frames {targets}")
        if not await self.wait_frames(self.watch, 2):
            return
        run = self.watch.runs[0]
        self.check(run.start_frame in targets,
                   f"output starts at frame {run.start_frame}, the uncorrectable OH blocks are in {targets}")
        await self.clear_interrupts()

        # RUN
        phy, q = divmod(part.members[run_member], part.cfg.k)
        lane = part.logical_of(phy, q, 0)
        run_frame = tap.frame[lane] + 2
        tap.mark_oh(part, part.members[run_member], run_frame)
        self.logger.info(f"OH block of member {run_member} uncorrectable in frame {run_frame}")
        if not await self.wait_frames(self.watch, run_frame - run.start_frame + 3):
            return

        errored = set(part.predictor.errored_blocks())
        bpf = part.blocks_per_frame
        first_oh = (part.members[fill_member], run.start_frame * bpf)
        later_oh = (part.members[run_member], run_frame * bpf)
        self.check(first_oh in errored, f"the first OH block of member {fill_member} was not uncorrectable")
        self.check(later_oh in errored, f"the OH block of member {run_member} in frame {run_frame} "
                                        f"was not uncorrectable")
        self.logger.info(f"{self.watch.errored_blocks} errored blocks left")
        self.check_single_run(self.watch)
        await self.check_running(part)
        await self.check_slots_aligned(part)
        await self.check_no_alarm(part)
        await self.disable_all()


# LOSS OF ONE PHY IN A BONDED GROUP
@pyuvm.test()
class PhyLost(CornerTest):
    """The lanes of one PHY of a bonded 2 x 100G group stop for 100 cycles, then the line resumes."""

    seed = 6631
    setup = GroupSetup(index=4, kind=0, nphy=2, base=4, m=4, gid=0xB2)
    offset = None
    compare_frames = 24
    stall_frame = 18.5
    stall_cycles = 100
    lost_phy = 1

    def plan_line(self, part):
        self.stall_start = int(self.stall_frame * part.period_cycles)
        for plan in part.plans:
            if plan.lane // part.cfg.lanes_per_phy == self.lost_phy:
                plan.stalls.append((self.stall_start, self.stall_cycles))

    async def body(self):
        env = self.env
        scenario = self.make_scenario()
        await self.start(scenario)
        part = self.part
        watch = self.watch
        if not await self.wait_frames(watch, 2):
            return
        await self.clear_interrupts()
        stall = env.lanes.start_cycle + self.stall_start
        self.check(env.cycle() < stall, f"the group ran only from cycle {watch.runs[0].start_cycle}, "
                                        f"the stall starts in cycle {stall}")
        if not await self.wait_frames(watch, 4, runs=2):
            return

        first = watch.runs[0]
        last_cycle = first.end_cycle if first.end_cycle is not None else first.last_cycle
        self.logger.info(f"stall from cycle {stall}, first run stopped after cycle {last_cycle} at blocks "
                         f"{first.next}, second run from cycle {watch.runs[1].start_cycle} frame "
                         f"{watch.runs[1].start_frame}")
        self.check(len(watch.runs) == 2, f"{len(watch.runs)} runs, two expected")
        self.check(last_cycle <= stall + LATENCY_MAX + self.dec_latency,
                   f"blocks left until cycle {last_cycle}, the stall started in cycle {stall}")
        lost = set(part.phy_physical_lanes(self.lost_phy))
        for physical in part.physical_lanes:
            loss = await self.read_counter("LANE_LOSS_CNT", physical)
            self.check(loss == (physical in lost), f"LANE_LOSS_CNT[{physical}] reads {loss}")
        status2 = await self.read_counter("IRQ_STATUS2")
        expected = sum(1 << physical for physical in lost)
        self.check(status2 == expected, f"IRQ_STATUS2 reads 0x{status2:08x}, expected 0x{expected:08x}")
        group = part.setup.index
        skew = await self.read_counter("GRP_SKEW_CNT", group)
        self.check(skew == 0, f"GRP_SKEW_CNT[{group}] reads {skew}")
        status0 = await self.read_counter("IRQ_STATUS0")
        self.check(status0 & (0x0101_0101 << group) == 0, f"IRQ_STATUS0 reads 0x{status0:08x}")
        await self.check_running(part)
        await self.disable_all()


# EXTREME MULTIFRAME LENGTHS
@pyuvm.test()
class SmallestM(CornerTest):
    """m = 4, the shortest frame of 1040 symbols, on all eight slots as one bonded 8 x 100G group."""

    seed = 6641
    setup = GroupSetup(index=6, kind=0, nphy=8, base=0, m=4, gid=0x04)
    offset = None
    compare_frames = 6

    async def body(self):
        await super().body()
        self.check(min(self.watch.wraps) >= self.compare_frames - 1,
                   f"only {min(self.watch.wraps)} exact frame ends per member")


@pyuvm.test()
class LargestM(CornerTest):
    """m = 255 on a bonded 2 x 100G group: one whole frame of 10,200 blocks per member and the next OH block.

    A frame takes about 10,900 cycles, so the line carries only the frames
    that lock, alignment and one compared frame need.
    """

    seed = 6651
    setup = GroupSetup(index=1, kind=0, nphy=2, base=2, m=255, gid=0xFF)
    frames = 15
    check_latency = True

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, self.frames, offset=0)
        return self.scenario_of([part])

    async def body(self):
        scenario = self.make_scenario()
        await self.start(scenario)
        part = scenario.groups[0]
        watch = self.watches[0]
        if not await self.wait_blocks(watch, part.blocks_per_frame + 1, int(15 * part.period_cycles)):
            return
        self.check(min(watch.wraps) >= 1, f"frame ends followed by an exact OH block: {watch.wraps}")
        self.check_single_run(watch)
        await self.check_running(part)
        await self.check_clean_counters(part)
        self.log_latency()
        await self.disable_all()
        self.env.watchdog.disarm()
