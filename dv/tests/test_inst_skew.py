import random

import pyuvm

from kpf_env.base_test import ENABLE_WINDOW, KpfBaseTest
from kpf_env.regs import GroupStatus
from kpf_env.scenario import (
    GroupSetup,
    aligned_group,
    frames_for,
    place_instance_lag,
    place_phy_skew,
    timing_plans,
)
from kpf_model import format as fmt
from kpf_model.align import enable_search, predict_alignment
from kpf_model.timing import target_frame

LAG_FRAMES = range(2, 30)
LAG_LIMIT = 512

# TARGET SEARCH
TARGETS = range(10, 40)
SEARCH_FRAMES = 30  # frames generated while the target is searched
ENABLE_LATEST = 1100  # cycles from the lanes to the enable
OUTPUT_SLACK = 400  # cycles from a block's time to its output, with margin


class SkewTest(KpfBaseTest):
    setup = GroupSetup(index=0, kind=0, nphy=2, base=0, m=4, gid=0x2B)
    compare_frames = 5

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, 1, offset=self.rng.randrange(60))
        self.place(part)
        self.instance_lag = self.placed_lag(part)
        parts = [part] + self.other_parts()
        frames = frames_for(parts, self.compare_frames, extra_cycles=self.enable_after or 0)
        for other in parts:
            other.extend_to(frames)
        return self.scenario_of(parts)

    def place(self, part):
        raise NotImplementedError

    def placed_lag(self, part):
        lags = part.instance_lags(LAG_FRAMES)
        self.logger.info(f"instance lag {min(lags)}..{max(lags)} blocks over frames "
                         f"{LAG_FRAMES.start} to {LAG_FRAMES.stop - 1}")
        return max(lags)

    def other_parts(self):
        return []

    async def note_target(self, part):
        pass

    def check_first_output(self, part, watch):
        pass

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
        await self.note_target(part)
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
        await self.note_target(skewed)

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
        runs = [(run.start_frame, skewed.instance_lag(run.start_frame)) for run in skewed_watch.runs]
        self.logger.info(f"alarm seen by cycle {alarm_cycle}, blocks on the skewed group's ports {blocks}, "
                         f"last in cycles {last}, runs from (target frame, instance lag) {runs}")

        # The group aligns again by itself after the alarm. Where the lag
        # alternates between 512 and 513 from frame to frame, it can then run
        # from a later target at 512, which is correct.
        over = [run for run in runs if run[1] > LAG_LIMIT]
        self.check(not over, f"the skewed group ran from targets over the limit, (frame, lag) {over}")
        rerun = len(over) < len(runs)
        if not rerun:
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
        self.check((rerun or status.state != "RUN") and not status.member_error and not status.map_error,
                   f"skewed group status {status}")

        self.check_first_output(skewed, skewed_watch)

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


# LAG AT EVERY FRAME PHASE
class FramePhase:
    """Lag on a bonded 2 x 100G group, placed at the target frame, with that frame on a chosen phase.

    The lanes of the leading PHY are at bit offset lead_offset and those of
    the late PHY at late_offset, both 0 unless a test sets them. At m = 4 a
    frame is 10400 bits, so frame f starts at bit (20 f - offset) mod 60 of a
    lane word and the block cadence repeats every three frames. The phase of
    the target frame is f mod 3. The late PHY gets the largest delay that
    still gives the lag at the target frame, so the lag can be one more at the
    other frames. With earliest it gets the smallest, so that one cycle less
    gives a lag one smaller and the lag can be one less at the other frames.

    The model predicts the target frame from the lane timing and the cycle of
    the enable. place() takes the first frame on the phase that the model
    predicts alone for some enable time, and the lanes then run that many
    cycles before the enable, or the enable comes first when that will do.
    """

    setup = GroupSetup(index=0, kind=0, nphy=2, base=0, m=4, gid=0x2B)
    late_phy = 1
    phase = 0
    lead_offset = 0
    late_offset = 0
    earliest = False
    enable_after = None
    expected_target = None
    alignment = None

    def place(self, part):
        for target in TARGETS:
            if target % 3 != self.phase:
                continue
            part.extend_to(target + SEARCH_FRAMES)
            delay, _ = place_instance_lag(part, self.lag, self.late_phy, frames=[target],
                                          lead_offset=self.lead_offset, late_offset=self.late_offset,
                                          earliest=self.earliest)

            def unique(alignment, target=target):
                return alignment.targets == {target} and (self.lag > LAG_LIMIT or alignment.outputs == {target})

            enables = [None] + list(range(ENABLE_LATEST))
            enable, alignment = enable_search(timing_plans(part.plans), part.tx, unique, enables, ENABLE_WINDOW)
            if alignment is not None:
                break
        else:
            raise ValueError(f"no enable time gives a single target frame on phase {self.phase}")
        self.expected_target = target
        self.enable_after = enable
        when = "before the lanes start" if enable is None else f"{enable} cycles after the lanes start"
        self.logger.info(f"PHY {self.late_phy} is {delay} cycles late at bit offset {self.late_offset}, the "
                         f"other PHY at bit offset {self.lead_offset}, enable {when}")

    def predict(self, part):
        self.alignment = predict_alignment(timing_plans(part.plans), part.tx, self.enable_span())
        self.logger.info(f"model: {self.alignment.describe()}")
        self.check(self.alignment.targets == {self.expected_target},
                   f"model targets {sorted(self.alignment.targets)} after the last frames were added, "
                   f"{self.expected_target} when placed")

    def make_scenario(self):
        scenario = super().make_scenario()
        self.predict(scenario.groups[0])
        return scenario

    def frame_start_bits(self, frame):
        """Bit of a lane word at which the frame starts, on the leading and on the late PHY."""
        start = frame * fmt.period_bits(self.setup.m)
        return [(start - offset) % fmt.WORD_BITS for offset in (self.lead_offset, self.late_offset)]

    def placed_lag(self, part):
        lags = part.instance_lags(range(self.expected_target - 3, self.expected_target + 3))
        self.logger.info(f"instance lag {lags} blocks over frames {self.expected_target - 3} to "
                         f"{self.expected_target + 2}")
        return part.instance_lag(self.expected_target)

    async def note_target(self, part):
        """Find the target frame from the first slot's MFAS around the end of WAIT."""
        env = self.env
        self.check_enable_span(part)
        port = part.ports[0]
        limit = int(60 * part.period_cycles)
        start = env.cycle()
        previous = current = await self.read_counter("SLOT_OH", port) & 0xFF
        state = "WAIT"
        while env.cycle() - start < limit:
            state = (await env.group_status(part.index)).state
            if state != "WAIT":
                break
            previous, current = current, await self.read_counter("SLOT_OH", port) & 0xFF
        after = await self.read_counter("SLOT_OH", port) & 0xFF
        if not self.check(state != "WAIT", f"{part.name} stayed in WAIT for {limit} cycles"):
            return

        # The first slot's OH block can arrive between the reads, so the target is one of two frames.
        frames = sorted({target_frame(part.tx, (mfas + 5) & 0xFF) for mfas in (previous, after)})
        target = self.expected_target
        self.logger.info(f"{part.name} left WAIT for {state} by cycle {env.cycle()} with slot {port} at MFAS "
                         f"{previous} to {after}, so the target is frame {' or '.join(map(str, frames))}")
        lead_bit, late_bit = self.frame_start_bits(target)
        self.logger.info(f"expected target frame {target}, MFAS {part.tx.mfas(target)}, phase {target % 3}, "
                         f"starting at bit {lead_bit} of a lane word of the leading PHY and at bit {late_bit} "
                         f"of the late PHY, instance lag {part.instance_lag(target)} blocks")
        self.check(target % 3 == self.phase, f"target frame {target} is not on phase {self.phase}")
        self.check(target in frames, f"target frame {' or '.join(map(str, frames))}, {target} expected")

    def check_first_output(self, part, watch):
        """The first run starts at a frame the model allows, or no run when the model predicts none yet."""
        outputs = self.alignment.outputs
        if watch.runs:
            first = watch.runs[0].start_frame
            self.check(first in outputs, f"output starts at frame {first}, model allows "
                                         f"{sorted(outputs, key=lambda f: -1 if f is None else f)}")
            return
        due = [f for f in outputs if f is not None
               and self.env.lanes.start_cycle + part.block_cycle(0, f * part.blocks_per_frame) + OUTPUT_SLACK
               < self.env.cycle()]
        self.check(None in outputs or not due, f"no output, the model predicts output from frame {min(due or [0])}")


class InstanceLagAtPhase(FramePhase, InstanceLagPasses):
    lag = 512

    async def body(self):
        env = self.env
        await self.start(self.make_scenario())
        watch = self.watches[0]
        part = self.scenario.groups[0]
        await self.note_target(part)

        # FIRST BLOCKS OR THE ALARM
        group = part.setup.index
        limit = int(12 * part.period_cycles)
        start = env.cycle()
        status1 = 0
        while env.cycle() - start < limit and not watch.runs and not status1 >> group & 1:
            status1 = await self.read_counter("IRQ_STATUS1")
        if status1 >> group & 1:
            skew = await self.read_counter("GRP_SKEW_CNT", group)
            self.logger.error(f"instance skew alarm by cycle {env.cycle()} at a lag of {self.lag} blocks, "
                              f"IRQ_STATUS1 reads 0x{status1:08x}, GRP_SKEW_CNT[{group}] reads {skew}")
            self.check(False, f"instance skew alarm at a lag of {self.lag} blocks")
            return

        if not await self.wait_frames(watch, self.compare_frames):
            return
        self.check_first_output(part, watch)
        self.check(self.instance_lag == self.lag, f"instance lag {self.instance_lag}, {self.lag} intended")
        self.check_single_run(watch)
        await self.check_running(part)
        await self.check_no_skew_alarm(part)
        await self.check_clean_counters(part)
        await self.disable_all()


@pyuvm.test()
class InstanceLag512Phase0(InstanceLagAtPhase):
    """Lag 512 at a target frame that starts at bit 0 of a lane word."""

    seed = 6505
    phase = 0


@pyuvm.test()
class InstanceLag512Phase1(InstanceLagAtPhase):
    """Lag 512 at a target frame that starts at bit 20 of a lane word."""

    seed = 6506
    phase = 1


@pyuvm.test()
class InstanceLag512Phase2(InstanceLagAtPhase):
    """Lag 512 at a target frame that starts at bit 40, where the late PHY can be one cycle later than elsewhere."""

    seed = 6507
    phase = 2


@pyuvm.test()
class InstanceLag513Phase2(FramePhase, InstanceLag513):
    """Lag 513 at a target frame that starts at bit 40 alarms and silences the group."""

    seed = 6508
    lag = 513
    phase = 2


# LAG LIMIT AT EVERY OFFSET AND PHASE
# Bit offset of the late PHY, then of the leading PHY
OFFSETS = ((0, 33), (10, 47), (25, 4), (40, 18), (59, 29))
PHASES = (0, 1, 2)


class InstanceLagOverAtPhase(FramePhase, InstanceLag513):
    """Lag 513 from the smallest delay of the late PHY that gives it, one cycle away from 512."""

    lag = 513
    earliest = True


def phase_test(base, lag, late_offset, lead_offset, phase, seed):
    start = (phase * fmt.period_bits(base.setup.m) - late_offset) % fmt.WORD_BITS
    outcome = "passes" if lag == 512 else "raises the alarm and silences the group at that target"
    attributes = {
        "__doc__": f"Lag {lag} with the late PHY at bit offset {late_offset} and its target frame starting at bit "
                   f"{start} of a lane word {outcome}.",
        "seed": seed,
        "lag": lag,
        "phase": phase,
        "late_offset": late_offset,
        "lead_offset": lead_offset,
    }
    return pyuvm.test()(type(f"InstanceLag{lag}Offset{late_offset}Phase{phase}", (base,), attributes))


for index, (late_offset, lead_offset) in enumerate(OFFSETS):
    for phase in PHASES:
        seed = 6510 + 6 * index + 2 * phase
        phase_test(InstanceLagAtPhase, 512, late_offset, lead_offset, phase, seed)
        phase_test(InstanceLagOverAtPhase, 513, late_offset, lead_offset, phase, seed + 1)
