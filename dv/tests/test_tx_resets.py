import math

import cocotb
import pyuvm

from kpf_env.signals import CLOCK_PERIOD_PS, read_packed, timebase
from kpf_model.tx_framer import ID_VALUE
from kpf_tx_env.lockstep import EDGE_GUARD_PS, HALF_PERIOD_PS
from kpf_tx_env.stimulus import AlwaysValid, GapValid, NeverValid, PhyReady, phy_lanes
from test_tx_reconfig import GroupRun, TxLockstepBench, lane_bits
from test_tx_registers import GROUPS, SLOTS, TX_REGISTERS, TxGroupConfig, tx_all_registers, tx_rw_registers

SETUPS = {0: TxGroupConfig(True, 0, 2, 0, 4, 0x61), 1: TxGroupConfig(True, 1, 1, 2, 5, 0x62),
          2: TxGroupConfig(True, 2, 1, 4, 4, 0x63)}
ALL_LANE_BITS = lane_bits(range(32))
RELEASE_TO_ENABLE = 3                # Edp at the fourth edge that samples rst_ni high
COUNTERS = ("SLOT_OH_CNT", "SLOT_BLK_CNT", "SLOT_UNDERRUN_CNT")


class TxResetBench(TxLockstepBench):
    """Groups 0 (2 x 100G), 1 (1 x 200G) and 2 (1 x 400G) fill every slice.

    Slot 1 has gaps in valid and the 400G PHY stalls on its lane readies,
    the other slots and lanes stay high.
    """

    async def bring_up(self):
        await self.begin()
        lockstep = self.env.lockstep
        lockstep.valid[1] = GapValid(high=(10, 200), low=(1, 20), seed=self.rng.getrandbits(32))
        lockstep.ready = PhyReady(phy_lanes(SETUPS[2]), seed=self.rng.getrandbits(32), idle_noise=False)
        await self.drained()
        runs = {}
        for group, config in SETUPS.items():
            runs[group] = await self.start_group(group, config)
        return runs

    async def drive_reset(self, name, level):
        """Change a reset input at a random phase, as early as the lock step allows, and return its first sampling edge."""
        guard = EDGE_GUARD_PS
        while True:
            lead = self.rng.randint(guard, CLOCK_PERIOD_PS - guard)
            if abs(lead - HALF_PERIOD_PS) > guard:
                break
        edge = await self.env.drive_reset(name, level, lead_ps=lead)
        self.logger.info(f"{name} driven to {level} {lead} ps before edge {edge}, the first to sample it")
        return edge

    def check_accepted_gap(self, first, last, context):
        for slot in range(SLOTS):
            taken = self.recorder.accepted_between(slot, first, last)
            self.check(not taken, f"{context}: slot {slot} accepted blocks at edges {[e for e, _ in taken][:4]}")

    async def read_counters(self):
        return {slot: tuple(await self.read_counters_of(slot)) for slot in range(SLOTS)}

    async def read_counters_of(self, slot):
        return [await self.read(name, slot) for name in COUNTERS]

    def first_acceptance(self, slot, after):
        accepted = self.recorder.accepted_between(slot, after)
        return accepted[0][0] if accepted else None

    def compare_totals(self):
        for slot in range(SLOTS):
            for name in COUNTERS:
                self.compare_total(name, slot)


# DATA PATH RESET
@pyuvm.test()
class TxDataResetMidTraffic(TxResetBench):
    """rst_ni alone, twice, at random phases under traffic on every slice.

    The groups start again after each release as if just enabled. Counters
    keep what they had and take no events while the reset is in force.
    """

    seed = 8301
    resets = 2

    async def body(self):
        runs = await self.bring_up()
        for slot in range(SLOTS):
            await self.expect_write("SLOT_DIAG", self.rng.getrandbits(32), slot, context="SLOT_DIAG")
        await self.expect_write("SLOT_MID", 0x100 | 0x5A, 3, context="SLOT_MID")
        registers = {key: await self.read(*key) for key in tx_rw_registers()}
        segments = [dict(runs)]
        pulses = []
        in_reset = []                    # counters read while rst_ni is low, per pulse

        for number in range(self.resets):
            await self.cycles(self.rng.randint(700, 1300))
            first_low = await self.drive_reset("rst_ni", 0)
            for run in segments[-1].values():
                # The internal reset asserts after edge first_low + 2, so the
                # last word is presented in that cycle, as after a stop at first_low + 1.
                run.end(first_low + 2, first_low + 1)
            await self.until_cycle(first_low + 4)
            for group in SETUPS:
                status = await self.read("GRP_STATUS", group)
                self.check(status == 0, f"GRP_STATUS[{group}] reads 0x{status:08x} while rst_ni is low")
            for slot in (0, 3, 7):
                status = await self.read("SLOT_STATUS", slot)
                self.check(status == 0, f"SLOT_STATUS[{slot}] reads 0x{status:08x} while rst_ni is low")
            in_reset.append(await self.read_counters())
            again = await self.read_counters_of(5)
            self.check(again == [0, 0, 0], f"slot 5 counters read {again} a second time while rst_ni is low")
            await self.cycles(self.rng.randint(1, 12))
            first_high = await self.drive_reset("rst_ni", 1)
            pulses.append((first_low, first_high))

            # access in the first cycle after the release
            await self.until_cycle(first_high + 3)
            first = await self.access("GRP_STATUS", index=0)
            self.check(first.setup_cycle == first_high + 4 and not first.slverr and first.rdata == 0,
                       f"GRP_STATUS[0] read set up in cycle {first.setup_cycle} gives 0x{first.rdata:08x}, pslverr "
                       f"{int(first.slverr)}, rst_ni first sampled high at edge {first_high}")
            idle = await self.read_counters_of(0)
            self.check(idle == [0, 0, 0], f"slot 0 counters read {idle} before the groups start again")
            restarted = {}
            for group, run in segments[-1].items():
                again = GroupRun(group, run.config, first_high, data_enable=first_high + RELEASE_TO_ENABLE)
                restarted[group] = again
                self.runs.append(again)
            segments.append(restarted)

        await self.cycles(self.rng.randint(900, 1200))
        for run in segments[-1].values():
            await self.stop_group(run)
        await self.drained()
        await self.cycles(8)
        final = await self.read_counters()

        # ports around each reset
        for number, (first_low, first_high) in enumerate(pulses):
            context = f"rst_ni pulse {number}"
            after = segments[number + 1]
            for run in after.values():
                self.resolve(run)
            data_enable = first_high + RELEASE_TO_ENABLE
            first_word = min(run.timing[0].first_word_cycle for run in after.values())
            self.check_quiet(ALL_LANE_BITS, 0xFF, first_low + 3, data_enable + 1, context)
            self.check_quiet(ALL_LANE_BITS, 0, first_low + 3, first_word - 1, context)
            self.check_accepted_gap(first_low + 3, data_enable + 1, context)
            for slot in range(SLOTS):
                edge = self.first_acceptance(slot, first_low + 3)
                valid = self.recorder.blk_valid.get(data_enable + 2, 0) >> slot & 1
                self.check(edge == data_enable + 2 or not valid and edge is not None and edge > data_enable + 2,
                           f"slot {slot}: first block after {context} accepted at edge {edge}, the first edge "
                           f"allowed is {data_enable + 2} (valid {valid} there)")

        # streams of every segment
        for segment in segments:
            for run in segment.values():
                self.check_run(run)

        # counters hold the takes up to the first low sample
        for number, (first_low, _) in enumerate(pulses):
            for slot in range(SLOTS):
                expected = self.prediction_of(segments[number], slot).counts(0, first_low)
                self.check(in_reset[number][slot] == expected,
                           f"slot {slot}: counters read {in_reset[number][slot]} in rst_ni pulse {number}, {expected} "
                           f"taken up to edge {first_low}, the first low sample")
        for slot in range(SLOTS):
            expected = self.prediction_of(segments[-1], slot).counts(0, math.inf)
            self.check(final[slot] == expected, f"slot {slot}: counters read {final[slot]} after the last run, "
                                                f"{expected} taken")
        self.compare_totals()
        status = await self.read("IRQ_STATUS")
        self.check(status == 0x02, f"IRQ_STATUS reads 0x{status:08x}, underruns of slot 1 expected alone")
        for key, value in registers.items():
            now = await self.read(*key)
            if key[0] != "GRP_CFG":
                self.check(now == value, f"{key[0]}[{key[1]}] reads 0x{now:08x} after rst_ni, 0x{value:08x} before")
        self.check(not self.recorder.x_cycles, f"unknown values on the outputs in cycles {self.recorder.x_cycles[:4]}")

    def prediction_of(self, segment, slot):
        run = next(run for run in segment.values() if slot in run.slots)
        self.resolve(run)
        last = run.stop + 1 if run.stop is not None else max(self.recorder.lanes)
        return self.predict_slot(run, slot, last)


# REGISTER RESET
@pyuvm.test()
class TxRegisterResetMidTraffic(TxResetBench):
    """preset_ni alone, twice, at random phases under traffic on every slice.

    The first time a read starts while the input is low and waits. The
    second time a read is set up at the fourth edge after the release. Every
    group stops two edges after the first low sample, and none of its takes
    after the first low sample is counted.
    """

    seed = 8302

    async def register_reset(self, runs, late_read):
        first_low = await self.drive_reset("preset_ni", 0)
        for run in runs.values():
            run.end(first_low + 2, first_low + 2)
        low = self.rng.randint(10, 24)
        if late_read:
            await self.until_cycle(first_low + low)
            first_high = await self.drive_reset("preset_ni", 1)
            await self.until_cycle(first_high + 3)
            read = await self.access("IRQ_ENABLE")
            self.check(read.setup_cycle == first_high + 4 and read.wait_states == 1,
                       f"read set up in cycle {read.setup_cycle} took {read.wait_states} wait states, "
                       f"preset_ni first sampled high at edge {first_high}")
        else:
            await self.until_cycle(first_low + 4)
            pending = cocotb.start_soon(self.access("IRQ_ENABLE"))
            await self.until_cycle(first_low + low)
            first_high = await self.drive_reset("preset_ni", 1)
            read = await pending
            self.check(read.setup_cycle < first_high < read.end_cycle,
                       f"read set up in cycle {read.setup_cycle} ended in {read.end_cycle}, preset_ni low from "
                       f"edge {first_low} to {first_high}")
        self.check(not read.slverr and read.rdata == 0, f"IRQ_ENABLE reads 0x{read.rdata:08x}, pslverr "
                                                         f"{int(read.slverr)}, after preset_ni")
        draining = await self.read("DRAINING")
        self.check(draining == 0xFF, f"DRAINING reads 0x{draining:02x} after preset_ni")
        values = {key: await self.read(*key) for key in tx_all_registers()}
        for (name, index), value in values.items():
            if TX_REGISTERS[name].access == "RC" or name in ("DRAINING", "IRQ_STATUS"):
                continue
            if name == "SLOT_STATUS":
                # OH sent and the MFAS of the last OH block are left as the stopped group had them.
                value &= ~0xFF02
            expected = TX_REGISTERS[name].reset
            self.check(value == expected, f"{name}[{index}] reads 0x{value:08x} after preset_ni, "
                                          f"expected 0x{expected:08x}")
        await self.drained()
        await self.cycles(8)
        return first_low, first_high, values

    async def body(self):
        self.env.apb.monitor.expected_wait_states = None
        runs = await self.bring_up()
        for number, late_read in enumerate((False, True)):
            await self.expect_write("IRQ_ENABLE", 0x00F0_0F0F, context="IRQ_ENABLE")
            await self.cycles(self.rng.randint(700, 1100))
            first_low, first_high, values = await self.register_reset(runs, late_read)
            context = f"preset_ni pulse {number}"
            stop = first_low + 2
            self.check_quiet(0, 0xFF, first_low + 3, timebase_cycle(), context)
            self.check_quiet(ALL_LANE_BITS, 0, stop + 2, timebase_cycle(), context)
            self.check_accepted_gap(first_low + 3, timebase_cycle(), context)

            # cleared counters, and no event of the stop
            for run in runs.values():
                for slot in self.check_run(run):
                    counted = tuple(values[(name, slot)] + value
                                    for name, value in zip(COUNTERS, await self.read_counters_of(slot)))
                    self.check(counted == (0, 0, 0), f"slot {slot}: counters read {counted} after {context}")
            status = await self.read("IRQ_STATUS")
            self.check(status == 0, f"IRQ_STATUS reads 0x{status:08x} after {context}")
            await self.expect_write("IRQ_STATUS", 0xFF, context="W1C")

            # groups come up again
            runs = {}
            for group, config in SETUPS.items():
                runs[group] = await self.start_group(group, config)
        await self.cycles(self.rng.randint(600, 900))
        for run in runs.values():
            await self.stop_group(run)
        await self.drained()
        for run in runs.values():
            self.check_run(run)
        await self.read_counters()
        self.compare_totals()
        self.check(not self.recorder.x_cycles, f"unknown values on the outputs in cycles {self.recorder.x_cycles[:4]}")


# SHORT PULSES
@pyuvm.test()
class TxShortResetPulses(TxResetBench):
    """rst_ni and then preset_ni low for one or two sampled edges each, at random phases under traffic.

    The data path restarts after the rst_ni pulse, and the groups stop after
    the preset_ni pulse and are enabled again.
    """

    seed = 8304

    async def body(self):
        self.env.apb.monitor.expected_wait_states = None
        runs = await self.bring_up()
        await self.cycles(self.rng.randint(600, 900))

        # short rst_ni pulse
        first_low = await self.drive_reset("rst_ni", 0)
        first_high = await self.drive_reset("rst_ni", 1)
        for run in runs.values():
            run.end(first_low + 2, first_low + 1)
        await self.until_cycle(first_high + 3)
        read = await self.access("GRP_STATUS", index=1)
        self.check(read.setup_cycle == first_high + 4 and read.wait_states == 1 and read.rdata == 0,
                   f"GRP_STATUS[1] read set up in cycle {read.setup_cycle} took {read.wait_states} wait states and "
                   f"gives 0x{read.rdata:08x}, rst_ni first sampled high at edge {first_high}")
        restarted = {group: GroupRun(group, run.config, first_high, data_enable=first_high + RELEASE_TO_ENABLE)
                     for group, run in runs.items()}
        self.runs += list(restarted.values())
        data_enable = first_high + RELEASE_TO_ENABLE
        await self.cycles(self.rng.randint(600, 900))
        self.check_quiet(ALL_LANE_BITS, 0xFF, first_low + 3, data_enable + 1, "short rst_ni pulse")
        for slot in range(SLOTS):
            edge = self.first_acceptance(slot, first_low + 3)
            valid = self.recorder.blk_valid.get(data_enable + 2, 0) >> slot & 1
            self.check(edge == data_enable + 2 or not valid and edge is not None and edge > data_enable + 2,
                       f"slot {slot}: first block after the short rst_ni pulse accepted at edge {edge}, the first "
                       f"edge allowed is {data_enable + 2} (valid {valid} there)")

        # short preset_ni pulse
        first_low = await self.drive_reset("preset_ni", 0)
        first_high = await self.drive_reset("preset_ni", 1)
        for run in restarted.values():
            run.end(first_low + 2, first_low + 2)
        await self.until_cycle(first_high + 3)
        read = await self.access("GRP_CFG", index=0)
        self.check(read.setup_cycle == first_high + 4 and read.wait_states == 1 and read.rdata == 0,
                   f"GRP_CFG[0] read set up in cycle {read.setup_cycle} took {read.wait_states} wait states and "
                   f"gives 0x{read.rdata:08x}, preset_ni first sampled high at edge {first_high}")
        await self.drained()
        await self.cycles(8)
        self.check_quiet(0, 0xFF, first_low + 3, timebase_cycle(), "short preset_ni pulse")
        self.check_quiet(ALL_LANE_BITS, 0, first_low + 4, timebase_cycle(), "short preset_ni pulse")
        for segment in (runs, restarted):
            for run in segment.values():
                self.check_run(run)
        await self.read_counters()

        # enabled again
        again = {}
        for group, config in SETUPS.items():
            again[group] = await self.start_group(group, config)
        await self.cycles(self.rng.randint(600, 900))
        for run in again.values():
            await self.stop_group(run)
        await self.drained()
        for run in again.values():
            self.check_run(run)
        await self.read_counters()
        self.compare_totals()
        self.check(not self.recorder.x_cycles, f"unknown values on the outputs in cycles {self.recorder.x_cycles[:4]}")


# SYNCHRONIZER EDGES
class TxOneEdgeBench(TxResetBench):
    """Group 0 (2 x 100G) with every lane ready, an underrun interrupt enabled and irq_o sampled every cycle."""

    def one_edge_pulse(self, name):
        """Sample name low at a single edge a few cycles ahead, and return that edge."""
        first_low = self.cycle() + 4
        self.env.lockstep.change_reset(name, 0, first_low)
        self.env.lockstep.change_reset(name, 1, first_low + 1)
        self.logger.info(f"{name} sampled low at edge {first_low} alone")
        return first_low

    async def bring_up_group(self):
        self.env.apb.monitor.expected_wait_states = None
        dut = self.env.dut
        self.irq = {}
        self.env.lockstep.hooks.append(lambda cycle: self.irq.__setitem__(cycle, read_packed(dut.irq_o)[0]))
        self.set_valid(NeverValid)
        await self.begin()
        await self.drained()
        await self.expect_write("IRQ_ENABLE", 0x03, context="IRQ_ENABLE")
        run = await self.start_group(0, SETUPS[0])
        await self.cycles(300)
        return run

    def set_valid(self, pattern):
        for slot in range(SLOTS):
            self.env.lockstep.valid[slot] = pattern()


@pyuvm.test()
class TxResetEdges(TxOneEdgeBench):
    """rst_ni and then preset_ni sampled low at one edge L each, with the ports checked at the edges that follow.

    Valid stays low up to the rst_ni pulse, so the slots keep ready high
    while the data path runs and the underruns raise the enabled interrupt.
    It is high from then on, so no underrun meets the preset_ni pulse.
    """

    seed = 8305

    async def body(self):
        slots = 0x03
        lanes = lane_bits(range(8))
        run = await self.bring_up_group()

        # rst_ni
        first_low = self.one_edge_pulse("rst_ni")
        run.end(first_low + 2, first_low + 1)
        data_enable = first_low + 1 + RELEASE_TO_ENABLE
        await self.until_cycle(data_enable + 4)
        context = f"rst_ni low at edge {first_low} alone"
        ready = self.recorder.blk_ready.get(first_low + 2, 0)
        self.check(ready == slots and self.recorder.lanes.get(first_low + 2, 0) & lanes,
                   f"{context}: blk_ready_o 0x{ready:02x} or idle lanes in cycle {first_low + 2}, where the data "
                   f"path still runs")
        self.check_quiet(lanes, slots, first_low + 3, data_enable + 1, context)
        ready = self.recorder.blk_ready.get(data_enable + 2, 0)
        self.check(ready == slots, f"{context}: blk_ready_o 0x{ready:02x} in cycle {data_enable + 2}, two after "
                                   f"Edp = {data_enable}")

        # The old run shows its last word in cycle first_low + 2.
        restarted = GroupRun(0, SETUPS[0], first_low + 2, data_enable=data_enable)
        self.runs.append(restarted)
        self.set_valid(AlwaysValid)
        await self.cycles(300)

        # preset_ni
        first_low = self.one_edge_pulse("preset_ni")
        first_high = first_low + 1
        restarted.end(first_low + 2, first_low + 2)
        context = f"preset_ni low at edge {first_low} alone"
        await self.until_cycle(first_high)
        early = await self.access("ID")
        self.check(early.setup_cycle == first_high + 1 and early.wait_states > 1 and early.rdata == ID_VALUE,
                   f"{context}: ID read set up in cycle {early.setup_cycle} took {early.wait_states} wait states and "
                   f"gives 0x{early.rdata:08x}, a wait expected for a setup before edge {first_high + 4}")
        await self.cycles(20)
        last = timebase_cycle() - 1
        self.check(self.irq.get(first_low + 2) == 1,
                   f"{context}: irq_o {self.irq.get(first_low + 2)} in cycle {first_low + 2}, before the registers "
                   f"are cleared")
        self.check(self.recorder.lanes.get(first_low + 3, 0) & lanes,
                   f"{context}: idle lanes in cycle {first_low + 3}, the last one after Edq = {first_low + 2}")
        self.check_quiet(0, slots, first_low + 3, last, context)
        self.check_quiet(lanes, 0, first_low + 4, last, context)
        raised = [cycle for cycle in range(first_low + 3, last + 1) if self.irq.get(cycle)]
        self.check(not raised, f"{context}: irq_o high in cycles {raised[:4]}")

        await self.drained()
        for segment in (run, restarted):
            self.check_run(segment)
        self.check(not self.recorder.x_cycles, f"unknown values on the outputs in cycles {self.recorder.x_cycles[:4]}")


@pyuvm.test()
class TxPresetPulseUnderUnderruns(TxOneEdgeBench):
    """preset_ni sampled low at one edge while both slots of group 0 take a replacement block every few cycles.

    No event of the stop is counted, so the underrun counters and
    IRQ_STATUS read zero after the pulse.
    """

    seed = 8306

    async def body(self):
        run = await self.bring_up_group()
        first_low = self.one_edge_pulse("preset_ni")
        run.end(first_low + 2, first_low + 2)
        await self.until_cycle(first_low + 8)
        status = await self.read("IRQ_STATUS")
        self.check(status == 0, f"IRQ_STATUS reads 0x{status:08x} after preset_ni")
        for slot in run.slots:
            count = await self.read("SLOT_UNDERRUN_CNT", slot)
            self.check(count == 0, f"SLOT_UNDERRUN_CNT[{slot}] reads {count} after preset_ni")
        await self.drained()
        self.check_run(run)
        self.check(not self.recorder.x_cycles, f"unknown values on the outputs in cycles {self.recorder.x_cycles[:4]}")


# RANDOM START
@pyuvm.test()
class RandomInitialState(TxResetBench):
    """Power-up from whatever state the simulator starts the design in, then every slice brought up under traffic."""

    seed = 8303

    async def body(self):
        await self.begin()
        released = timebase_cycle()
        values = {key: await self.read(*key) for key in tx_all_registers()}
        for (name, index), value in values.items():
            expected = TX_REGISTERS[name].reset
            self.check(value == expected, f"{name}[{index}] reads 0x{value:08x} after power-up, "
                                          f"expected 0x{expected:08x}")
        await self.drained()
        runs = {}
        for group, config in SETUPS.items():
            runs[group] = await self.start_group(group, config)
        self.check_quiet(ALL_LANE_BITS, 0xFF, released, runs[0].data_enable + 1, "after power-up with no group")
        await self.cycles(self.rng.randint(1200, 1500))
        for run in runs.values():
            await self.stop_group(run)
        await self.drained()
        await self.cycles(8)
        counters = await self.read_counters()
        for run in runs.values():
            predictions = self.check_run(run)
            for slot, prediction in predictions.items():
                expected = prediction.counts(0, math.inf)
                self.check(counters[slot] == expected, f"slot {slot}: counters read (OH, client, replacement) "
                                                       f"{counters[slot]}, {expected} taken")
        self.compare_totals()
        for group in range(GROUPS):
            for name in ("GRP_MISMATCH_CNT", "GRP_SLIP_CNT"):
                value = await self.read(name, group)
                self.check(value == 0, f"{name}[{group}] reads {value}")
        status = await self.read("IRQ_STATUS")
        self.check(status == 0, f"IRQ_STATUS reads 0x{status:08x}")
        self.check(not self.recorder.x_cycles, f"unknown values on the outputs in cycles {self.recorder.x_cycles[:4]}")


def timebase_cycle():
    return timebase().cycle()
