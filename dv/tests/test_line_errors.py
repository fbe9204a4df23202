import random

import pyuvm

from kpf_model import format as fmt
from kpf_env.base_test import KpfBaseTest
from kpf_env.scenario import GroupSetup, aligned_group
from kpf_env.scoreboard import LATENCY_MAX


class LineErrorTest(KpfBaseTest):
    setup = GroupSetup()
    offset = 0
    frames = 40

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, self.frames, offset=self.offset)
        self.plan_line(part)
        return self.scenario_of([part])

    def plan_line(self, part):
        pass

    @property
    def part(self):
        return self.scenario.groups[0]

    @property
    def watch(self):
        return self.watches[0]

    async def check_lane_counters(self, biterrs, losses):
        for plan in self.part.plans:
            biterr = await self.read_counter("LANE_BITERR_CNT", plan.physical)
            loss = await self.read_counter("LANE_LOSS_CNT", plan.physical)
            self.check(biterr == biterrs.get(plan.lane, 0),
                       f"LANE_BITERR_CNT[{plan.physical}] of lane {plan.lane} reads {biterr}, "
                       f"expected {biterrs.get(plan.lane, 0)}")
            self.check(loss == losses.get(plan.lane, 0),
                       f"LANE_LOSS_CNT[{plan.physical}] of lane {plan.lane} reads {loss}, "
                       f"expected {losses.get(plan.lane, 0)}")


def marker_bits(rng, frame, m, count):
    base = frame * fmt.period_bits(m)
    return [base + bit for bit in rng.sample(range(fmt.MARKER_BITS), count)]


# MARKER BIT ERRORS
@pyuvm.test()
class MarkerHits(LineErrorTest):
    """Markers with one to three bit errors, anywhere in the 120 bits, are hits and counted."""

    seed = 6301
    setup = GroupSetup(index=3, kind=1, nphy=1, base=2, m=4, gid=0x33)
    offset = 17
    frames = 38

    def plan_line(self, part):
        self.biterrs = {}
        for plan in part.plans:
            frames = self.rng.sample(range(7, 21), 6)
            for frame in frames:
                count = self.rng.randint(1, 3)
                plan.bit_errors += marker_bits(self.rng, frame, part.cfg.m, count)
                self.biterrs[plan.lane] = self.biterrs.get(plan.lane, 0) + count
        self.logger.info(f"marker bit errors per lane {self.biterrs}")

    async def body(self):
        await self.start(self.make_scenario())
        if not await self.wait_frames(self.watch, 1):
            return
        await self.clear_interrupts()
        if not await self.wait_frames(self.watch, 9):
            return
        self.check_single_run(self.watch)
        await self.check_running(self.part)
        await self.check_lane_counters(self.biterrs, {})
        status2 = await self.read_counter("IRQ_STATUS2")
        self.check(status2 == 0, f"IRQ_STATUS2 reads 0x{status2:08x}")
        await self.check_no_alarm(self.part)
        await self.disable_all()


@pyuvm.test()
class MarkerMisses(LineErrorTest):
    """Three missed markers hold lock, four drop it, and the group aligns again."""

    seed = 6302
    setup = GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x0C)
    offset = 44
    frames = 52

    def plan_line(self, part):
        m = part.cfg.m
        lanes = self.rng.sample(range(part.cfg.lanes), 2)
        self.lost_lane, other = lanes
        plans = {plan.lane: plan for plan in part.plans}
        lost = plans[self.lost_lane]
        hits = {10: 1, 11: 2, 12: 3, 19: 3, 38: 2}
        misses = {16: 4, 17: 5, 18: 120, 22: 4, 23: 4, 24: 9, 25: 60}
        for frame, count in list(hits.items()) + list(misses.items()):
            lost.bit_errors += marker_bits(self.rng, frame, m, count)
        for frame, count in {17: 3, 23: 1, 30: 2}.items():
            plans[other].bit_errors += marker_bits(self.rng, frame, m, count)
        self.biterrs = {self.lost_lane: sum(hits.values()), other: 6}
        self.loss_frame = 25
        self.logger.info(f"lane {self.lost_lane} misses markers of frames {sorted(misses)}, "
                         f"lane {other} takes hits only")

    async def body(self):
        scenario = self.make_scenario()
        await self.start(scenario)
        part = self.part
        loss_cycle = part.period_cycles * self.loss_frame
        if not await self.wait_blocks(self.watch, 1, int(loss_cycle)):
            return
        await self.clear_interrupts()
        run = self.watch.runs[0]
        self.check(run.start_frame < 16, f"first run starts at frame {run.start_frame}, after the first misses")
        if not await self.wait_frames(self.watch, 5, runs=2):
            return
        first = self.watch.runs[0]
        end = min(first.next)
        lost_at = end / part.blocks_per_frame
        self.logger.info(f"first run ended at frame {lost_at:.2f}, second run starts at frame "
                         f"{self.watch.runs[1].start_frame}")
        # the slots are flushed at the teardown, so up to one latency of blocks may be lost
        loss_block = self.loss_frame * part.blocks_per_frame
        self.check(loss_block - LATENCY_MAX <= end <= loss_block,
                   f"first run ended at block {end}, the fourth missed marker is at block {loss_block}")
        self.check(len(self.watch.runs) == 2, f"{len(self.watch.runs)} runs, two expected")
        await self.check_running(part)
        await self.check_lane_counters(self.biterrs, {self.lost_lane: 1})
        physical = next(plan.physical for plan in part.plans if plan.lane == self.lost_lane)
        status2 = await self.read_counter("IRQ_STATUS2")
        self.check(status2 == 1 << physical, f"IRQ_STATUS2 reads 0x{status2:08x}, expected bit {physical}")
        group = part.setup.index
        skew = await self.read_counter("GRP_SKEW_CNT", group)
        dec = await self.read_counter("GRP_DEC_ERR_CNT", group)
        self.check(skew == 0 and dec == 0, f"GRP_SKEW_CNT reads {skew}, GRP_DEC_ERR_CNT reads {dec}")
        status0 = await self.read_counter("IRQ_STATUS0")
        self.check(status0 & (0x0101_0101 << group) == 0, f"IRQ_STATUS0 reads 0x{status0:08x}")
        await self.disable_all()


# DECODER ERRORS
class DecoderErrorTest(LineErrorTest):
    async def wait_running(self):
        part = self.part
        if not await self.wait_blocks(self.watch, part.blocks_per_frame, int(30 * part.period_cycles)):
            return False
        await self.clear_interrupts()
        self.base_words = list(self.scenario.decoder_model.word_index)
        return True

    def lane(self, phy, q, row):
        return self.part.logical_of(phy, q, row)

    def expected_errored(self, oh_only=False):
        """Errored blocks the model predicts inside the compared run."""
        run = self.watch.runs[0]
        errored = self.part.predictor.errored_blocks()
        count = 0
        for member, port in enumerate(self.part.ports):
            instance = self.part.members[member]
            first, end = run.first[member], run.next[member]
            count += sum(1 for inst, position in errored if inst == instance and first <= position < end
                         and not (oh_only and position % self.part.blocks_per_frame))
        return count


@pyuvm.test()
class UncorrectableSpans(DecoderErrorTest):
    """Uncorrectable words mark exactly the predicted blocks and never move alignment."""

    seed = 6303
    setup = GroupSetup(index=1, kind=1, nphy=1, base=0, m=4, gid=0x5D)
    offset = 3
    frames = 42

    async def body(self):
        scenario = self.make_scenario()
        await self.start(scenario)
        if not await self.wait_running():
            return
        model = scenario.decoder_model
        tap = scenario.decoder
        part = self.part
        words_per_frame = fmt.period_symbols(part.cfg.m) // fmt.WORD_SYMBOLS + 1
        base = max(self.base_words[lane] for lane in part.logical_lanes)
        model.add_uncorrectable(self.lane(0, 0, 0), base + 50, 1)
        model.add_uncorrectable(self.lane(0, 1, 2), base + 300, 40)
        for row in range(4):
            model.add_uncorrectable(self.lane(0, 1, row), base + 500, 6)
        # six frames cover six OH blocks of instance 0, which the slot must skip
        model.add_uncorrectable(self.lane(0, 0, 3), base + 700, 6 * words_per_frame)
        shifted = self.lane(0, 1, 1)
        tap.at_marker(shifted, lambda word, position, frame: model.add_uncorrectable(shifted, word, 3),
                      shifted_only=True)
        self.logger.info(f"uncorrectable spans planned from word {base} of the group's lanes")
        if not await self.wait_frames(self.watch, 12):
            return
        self.check_single_run(self.watch)
        expected = self.expected_errored()
        oh_blocks = self.expected_errored(oh_only=True)
        self.logger.info(f"{self.watch.errored_blocks} errored blocks left, {expected} predicted, "
                         f"{oh_blocks} of them OH blocks")
        self.check(oh_blocks >= 6, f"only {oh_blocks} errored OH blocks were compared")
        self.check(expected > 6 * 2 and self.watch.errored_blocks == expected,
                   f"{self.watch.errored_blocks} errored blocks left, {expected} predicted")
        await self.check_running(part)
        await self.check_lane_counters({}, {})
        await self.check_no_alarm(self.part)
        await self.disable_all()


@pyuvm.test()
class PayloadWordGaps(DecoderErrorTest):
    """Missing payload words are counted one by one and mark exactly the predicted blocks."""

    seed = 6304
    setup = GroupSetup(index=4, kind=0, nphy=1, base=4, m=4, gid=0x4A)
    offset = 52
    frames = 38

    async def body(self):
        scenario = self.make_scenario()
        await self.start(scenario)
        if not await self.wait_running():
            return
        model = scenario.decoder_model
        tap = scenario.decoder
        lanes = list(self.part.logical_lanes)

        def drop(lane, *steps):
            def action(word, position, frame):
                for step in steps:
                    model.drop_payload_word(lane, word + step)

            tap.at_marker(lane, action)

        # words 3 to 170 after a tag hold payload only, and the lanes of a PHY share word numbers
        drop(lanes[0], 40)
        drop(lanes[1], 100)
        drop(lanes[2], 100)
        drop(lanes[3], 150, 151)

        # the word with a shifted tag also holds the end of the frame before
        tap.at_marker(lanes[0], lambda word, position, frame: model.drop_payload_word(lanes[0], word),
                      shifted_only=True)
        # two words after a shifted tag, the marker ends and payload starts
        tap.at_marker(lanes[2], lambda word, position, frame: model.drop_payload_word(lanes[2], word + 2),
                      shifted_only=True)
        planned = 7
        if not await self.wait_frames(self.watch, 8):
            return
        dropped = int(model.dec_error_count(lanes))
        self.check(dropped == planned, f"the decoder model dropped {dropped} payload words, {planned} planned")
        self.logger.info(f"{dropped} payload words dropped, blocks with missing symbols "
                         f"{scenario.dropped_blocks()}")
        self.check_single_run(self.watch)
        expected = self.expected_errored()
        self.check(self.watch.errored_blocks == expected,
                   f"{self.watch.errored_blocks} errored blocks left, {expected} predicted")
        await self.check_running(self.part)
        await self.check_lane_counters({}, {})
        await self.check_no_alarm(self.part, dec_errors=dropped)
        await self.disable_all()
