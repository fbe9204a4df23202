import math

import cocotb
from cocotb.triggers import ClockCycles

from .apb import ApbAgent
from .base_test import KpfBaseTest
from .decoder import DecoderResponder
from .env import DRAIN_CYCLES, KpfEnv
from .inst_scoreboard import InstScoreboard
from .lanes import LaneDriver
from .monitors import BlockMonitor, IrqMonitor
from .regs import GroupStatus, SlotStatus, address_of
from .report import ErrorLog
from .watchdog import CycleWatchdog

POLL_CYCLES = 16


class InstEnv(KpfEnv):
    def build_phase(self):
        self.dut = cocotb.top
        self.apb = ApbAgent("apb", self)
        self.lanes = LaneDriver("lanes", self)
        self.decoder = DecoderResponder("decoder", self)
        self.blocks = BlockMonitor("blocks", self)
        self.irq = IrqMonitor("irq", self)
        self.scoreboard = InstScoreboard("scoreboard", self)
        self.watchdog = CycleWatchdog("watchdog", self)


class InstTest(KpfBaseTest):
    """Bring up one or more groups from an InstScenario and compare them run by run."""

    seed = 1
    dec_latency = 16
    decoder_gaps = 0.5
    compare_frames = 6
    check_latency = False

    def build_phase(self):
        self.env = InstEnv("env", self)
        self.checks = ErrorLog(keep=40)

    # SET-UP
    def make_scenario(self):
        raise NotImplementedError

    def cycle_bound(self, scenario):
        return (math.ceil(scenario.frames * scenario.period_cycles)
                + 2 * DRAIN_CYCLES * len(scenario.parts) + 3000)

    async def before_enable(self, scenario):
        pass

    async def start(self, scenario, require_output=True):
        env = self.env
        self.scenario = scenario
        bound = self.cycle_bound(scenario)
        for part in scenario.parts:
            self.logger.info(
                f"seed {self.seed}, group {part.setup}, lane map {part.lane_map()}, "
                f"offsets {[plan.offset for plan in part.plans]}, delays {[plan.delay for plan in part.plans]}, "
                f"lane lag {part.lane_lags}")
        self.logger.info(f"{scenario.frames} frames, DEC_LATENCY {self.dec_latency}, bound {bound} cycles")
        env.watchdog.arm(bound)
        await self.setup_dut()
        self.watches = []
        for part in scenario.parts:
            watch = env.scoreboard.add_group(
                f"group {part.setup.index}", part.ports, scenario.streams(part),
                input_cycle=scenario.input_cycle(part) if self.check_latency else None,
                dec_latency=self.dec_latency, require_output=require_output)
            self.watches.append(watch)
            env.watchdog.reports.append(lambda watch=watch: env.scoreboard.summary(watch))
        await self.before_enable(scenario)
        self.configs = [await self.enable_group(part) for part in scenario.parts]
        scenario.driver_start = lambda: env.lanes.start_cycle
        env.decoder.start(scenario.decoder)
        env.lanes.start(scenario.line)

    # WAITING
    async def wait_state(self, part, state, limit):
        return await self.env.poll_group(part.setup.index, lambda status: status.state == state, limit)

    async def wait_blocks(self, watch, count, limit, runs=1):
        """Wait until run number `runs` of a group has compared `count` blocks per member."""
        start = self.env.cycle()
        while self.env.cycle() - start <= limit:
            if len(watch.runs) >= runs and min(watch.runs[runs - 1].compared) >= count:
                return True
            await ClockCycles(self.env.dut.clk_i, POLL_CYCLES)
        self.checks(f"{watch.name}: run {runs} compared fewer than {count} blocks within {limit} cycles, "
                    f"{self.env.scoreboard.summary(watch)}")
        return False

    async def wait_frames(self, watch, frames, runs=1):
        part = self.part_of(watch)
        limit = math.ceil((frames + 30) * part.period_cycles) + 2000
        return await self.wait_blocks(watch, frames * part.blocks_per_frame, limit, runs)

    async def wait_cycles(self, cycles):
        await ClockCycles(self.env.dut.clk_i, cycles)

    def part_of(self, watch):
        return self.scenario.parts[self.watches.index(watch)]

    # CLOSING CHECKS
    async def check_slots_aligned(self, part):
        for port in part.ports:
            slot = SlotStatus.decode(await self.env.apb.read_checked("SLOT_STATUS", port))
            self.check(slot.in_frame and slot.in_multiframe and not slot.lof and not slot.lom,
                       f"slot {port} status {slot}")

    async def read_counter(self, name, index=0):
        return await self.env.apb.read_checked(name, index)

    async def clear_interrupts(self):
        # LOF and LOM are raised while the slots align after the enable
        for name in ("IRQ_STATUS0", "IRQ_STATUS1", "IRQ_STATUS2"):
            await self.env.apb.write_checked(name, 0xFFFF_FFFF)

    async def check_no_alarm(self, part, dec_errors=0):
        group = part.setup.index
        skew = await self.read_counter("GRP_SKEW_CNT", group)
        self.check(skew == 0, f"GRP_SKEW_CNT[{group}] reads {skew}")
        dec = await self.read_counter("GRP_DEC_ERR_CNT", group)
        self.check(dec == dec_errors, f"GRP_DEC_ERR_CNT[{group}] reads {dec}, expected {dec_errors}")
        for port in part.ports:
            crc = await self.read_counter("SLOT_CRC_ERR_CNT", port)
            self.check(crc == 0, f"SLOT_CRC_ERR_CNT[{port}] reads {crc}")
        status0 = await self.read_counter("IRQ_STATUS0")
        self.check(status0 & (0x0101_0101 << group) == 0, f"IRQ_STATUS0 reads 0x{status0:08x}")
        status1 = await self.read_counter("IRQ_STATUS1")
        slots = sum(0x0101_0000 << port for port in part.ports)
        expected = (1 << (8 + group)) if dec_errors else 0
        self.check(status1 & (slots | 0x0101 << group) == expected,
                   f"IRQ_STATUS1 reads 0x{status1:08x}, expected 0x{expected:08x} in the group's bits")

    async def disable_all(self):
        """Disable every group, wait for the drain, and check the port counters."""
        env = self.env
        disabled = []
        for part, config in zip(self.scenario.parts, self.configs):
            transfer = await env.apb.transfer(address_of("GRP_CFG", part.setup.index), config & ~1)
            self.check(not transfer.slverr, f"disabling GRP_CFG[{part.setup.index}] was refused")
            disabled.append(transfer.end_cycle)
        draining = await env.apb.read_checked("DRAINING")
        for part in self.scenario.parts:
            self.check(draining >> part.setup.index & 1,
                       f"DRAINING reads 0x{draining:02x} just after group {part.setup.index} was disabled")
        await env.wait_drained(limit=DRAIN_CYCLES + 64 + 8 * len(self.scenario.parts))
        for part, watch, cycle in zip(self.scenario.parts, self.watches, disabled):
            env.scoreboard.remove_group(watch)
            last = [env.blocks.last_valid_cycle[port] for port in part.ports]
            self.check(len(set(last)) == 1, f"group {part.setup.index} ports stopped in different cycles {last}")
            self.check(all(value is None or value < cycle + DRAIN_CYCLES for value in last),
                       f"group {part.setup.index} ports sent until cycles {last}, disabled at {cycle}")
            for port in part.ports:
                blocks = await env.apb.read_checked("PORT_BLK_CNT", port)
                errors = await env.apb.read_checked("PORT_ERR_BLK_CNT", port)
                self.check(blocks == env.blocks.blocks[port],
                           f"PORT_BLK_CNT[{port}] reads {blocks}, {env.blocks.blocks[port]} blocks left the port")
                self.check(errors == env.blocks.err_blocks[port],
                           f"PORT_ERR_BLK_CNT[{port}] reads {errors}, {env.blocks.err_blocks[port]} left with err")
        tap = self.scenario.tap
        self.check(not tap.mismatches, f"planned error frames differ from the marker counts: {tap.mismatches[:4]}")
        self.check(not tap.hooks, f"{len(tap.hooks)} planned decoder errors never found their marker")

    def log_latency(self):
        for watch in self.watches:
            compared = sum(min(run.compared) for run in watch.runs)
            self.logger.info(f"{watch.name}: latency {watch.latency_min}..{watch.latency_max} cycles "
                             f"over {compared} blocks per member")
            if self.check_latency:
                self.check(watch.latency_max is not None, f"{watch.name}: no latency was measured")

    def check_single_run(self, watch):
        self.check(len(watch.runs) == 1, f"{watch.name} ran {len(watch.runs)} times, once expected: "
                                         f"{self.env.scoreboard.summary(watch)}")

    async def group_status(self, part):
        return GroupStatus.decode(await self.env.apb.read_checked("GRP_STATUS", part.setup.index))

    # DEFAULT FLOW
    async def body(self):
        scenario = self.make_scenario()
        await self.start(scenario)
        compared = True
        for watch in self.watches:
            compared &= await self.wait_frames(watch, self.compare_frames)
        if not compared:
            return
        for part, watch in zip(scenario.parts, self.watches):
            self.check_single_run(watch)
            await self.check_running(part)
            await self.check_clean_counters(part)
        self.log_latency()
        await self.disable_all()
        self.env.watchdog.disarm()

