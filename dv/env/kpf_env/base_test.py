import math
import time

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, First

from .env import DRAIN_CYCLES, KpfEnv
from .regs import GroupStatus, LaneStatus, SlotStatus, address_of, grp_cfg
from .report import ErrorLog
from .scenario import GroupScenario, GroupSetup

APB_POLL_SLACK = 4


class KpfBaseTest(pyuvm.uvm_test):
    """Bring one group up from reset, compare its blocks, then disable and drain it."""

    seed = 1
    group = GroupSetup()
    frames_compared = 20
    frames_bringup = 18
    frames_margin = 6
    dec_latency = 16
    max_offset = 59
    max_skew = 126
    decoder_gaps = 0.5
    lane_lag = None
    lock_periods = 4

    def build_phase(self):
        self.env = KpfEnv("env", self)
        self.checks = ErrorLog(keep=40)

    async def run_phase(self):
        self.raise_objection()
        started = time.time()
        try:
            await self.body()
        finally:
            self.logger.info(f"{type(self).__name__}: {time.time() - started:.1f} s of wall time")
            self.drop_objection()

    def check(self, condition, message):
        if not condition:
            self.checks(message)
        return condition

    def check_phase(self):
        self.checks.dump(self.logger, "test checks")
        assert not self.checks, f"{len(self.checks)} failed test checks"

    # STEPS
    def make_scenario(self):
        frames = self.frames_bringup + self.frames_compared + self.frames_margin
        return GroupScenario(
            self.group, self.seed, frames, dec_latency=self.dec_latency, max_offset=self.max_offset,
            max_skew=self.max_skew, decoder_gaps=self.decoder_gaps, lane_lag=self.lane_lag)

    def cycle_bound(self, scenario):
        return math.ceil(scenario.tx.frames * scenario.period_cycles) + 4 * DRAIN_CYCLES + 2000

    async def setup_dut(self):
        env = self.env
        await env.reset()
        self.reset_done = env.cycle()
        await env.wait_drained()
        self.check(not await env.apb.write("DEC_LATENCY", self.dec_latency), "DEC_LATENCY write refused")
        self.check(
            await env.apb.read_checked("DEC_LATENCY") == self.dec_latency, "DEC_LATENCY does not read back")

    async def enable_group(self, scenario):
        env = self.env
        setup = scenario.setup
        value = grp_cfg(1, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)
        self.check(not await env.apb.write("GRP_CFG", value, setup.index), "enabling GRP_CFG was refused")
        readback = await env.apb.read_checked("GRP_CFG", setup.index)
        self.check(readback == value, f"GRP_CFG reads 0x{readback:08x} after writing 0x{value:08x}")
        return value

    def start_traffic(self, scenario):
        self.env.decoder.start(scenario.decoder)
        self.env.lanes.start(scenario.line)

    async def measure_lock(self, scenario):
        env = self.env
        lanes = scenario.physical_lanes()
        period = scenario.period_cycles
        limit = math.ceil(self.lock_periods * period) + scenario.max_skew + 200
        start = env.cycle()
        locked_cycle = None
        while locked_cycle is None and env.cycle() - start <= limit:
            cycle = await env.poll_group(scenario.setup.index, lambda status: status.all_locked, limit)
            if cycle is None:
                break
            unlocked = []
            for lane in lanes:
                if not LaneStatus.decode(await env.apb.read_checked("LANE_STATUS", lane)).locked:
                    unlocked.append(lane)
            if unlocked:
                self.check(False, f"cycle {cycle}: GRP_STATUS reports all lanes locked, "
                                  f"LANE_STATUS shows lanes {unlocked} unlocked")
            else:
                locked_cycle = cycle
        valid_cycle = env.lanes.last_lane_valid_cycle(lanes)
        if not self.check(locked_cycle is not None, f"lanes not all locked within {limit} cycles"):
            return None
        lock_time = locked_cycle - valid_cycle
        bound = math.ceil(self.lock_periods * period) + APB_POLL_SLACK
        self.logger.info(
            f"lanes locked {lock_time} cycles after the last lane turned valid "
            f"(bound {bound}, marker period {period:.1f} cycles)")
        self.check(lock_time <= bound, f"lock took {lock_time} cycles, more than {bound}")
        return lock_time

    async def trace_group(self, scenario, interval=64):
        """Log every change of the group and slot status, to show where a bring-up stalls."""
        env = self.env
        last = None
        while self.tracing:
            status = await env.group_status(scenario.setup.index)
            slots = []
            for port in scenario.ports:
                slots.append(SlotStatus.decode(await env.apb.read_checked("SLOT_STATUS", port)))
            summary = (status, tuple((s.in_frame, s.in_multiframe, s.lof, s.lom) for s in slots))
            if summary != last:
                flags = " ".join(
                    f"slot{port}:{'IF' if s.in_frame else 'OOF'}/{'IM' if s.in_multiframe else 'OOM'}"
                    for port, s in zip(scenario.ports, slots))
                self.trace.append((env.cycle(), status, slots))
                self.logger.info(f"cycle {env.cycle()}: {status.state} locked {int(status.all_locked)} "
                                 f"map {int(status.map_committed)} armed 0x{status.phys_armed:02x} "
                                 f"released 0x{status.phys_released:02x} {flags}")
                last = summary
            await ClockCycles(env.dut.clk_i, interval)

    async def wait_compared(self, scenario, bound):
        env = self.env
        timeout = ClockCycles(env.dut.clk_i, bound)
        await First(env.scoreboard.done.wait(), timeout)
        return env.scoreboard.done.is_set()

    async def check_running(self, scenario):
        env = self.env
        setup = scenario.setup
        cfg = scenario.cfg
        status = await env.group_status(setup.index)
        homes = sum(1 << cfg.home_slice(phy) for phy in range(cfg.nphy))
        self.check(status.state == "RUN", f"group state {status.state} while blocks flow")
        self.check(status.all_locked and status.map_committed, f"group status {status}")
        self.check(not status.map_error and not status.member_error, f"group reports errors: {status}")
        self.check(status.phys_armed == homes, f"PHYs armed 0x{status.phys_armed:02x}, expected 0x{homes:02x}")
        self.check(status.phys_released == homes,
                   f"PHYs released 0x{status.phys_released:02x}, expected 0x{homes:02x}")
        for physical, lane in sorted(scenario.lane_map().items()):
            lane_status = LaneStatus.decode(await env.apb.read_checked("LANE_STATUS", physical))
            self.check(lane_status.locked and lane_status.lane == lane,
                       f"physical lane {physical} carries lane {lane}, status {lane_status}")
        for member, port in enumerate(scenario.ports):
            slot = SlotStatus.decode(await env.apb.read_checked("SLOT_STATUS", port))
            self.check(slot.in_frame and slot.in_multiframe and not slot.lof and not slot.lom,
                       f"slot {port} status {slot}")
            captured = await env.apb.read_checked("SLOT_OH", port)
            self.check(captured >> 31 & 1 and captured >> 8 & 0xFF == setup.gid and captured >> 16 & 0xFF == member,
                       f"slot {port} captured OH 0x{captured:08x}")

    async def check_clean_counters(self, scenario):
        env = self.env
        setup = scenario.setup
        for name in ("GRP_SKEW_CNT", "GRP_DEC_ERR_CNT"):
            value = await env.apb.read_checked(name, setup.index)
            self.check(value == 0, f"{name}[{setup.index}] reads {value}")
        for physical in scenario.physical_lanes():
            for name in ("LANE_BITERR_CNT", "LANE_LOSS_CNT"):
                value = await env.apb.read_checked(name, physical)
                self.check(value == 0, f"{name}[{physical}] reads {value}")
        for port in scenario.ports:
            value = await env.apb.read_checked("SLOT_CRC_ERR_CNT", port)
            self.check(value == 0, f"SLOT_CRC_ERR_CNT[{port}] reads {value}")
        group_bits = 0x0101_0101 << setup.index
        status0 = await env.apb.read_checked("IRQ_STATUS0")
        self.check(status0 & group_bits == 0, f"IRQ_STATUS0 reads 0x{status0:08x}")
        status1 = await env.apb.read_checked("IRQ_STATUS1")
        self.check(status1 & (0x0101 << setup.index) == 0, f"IRQ_STATUS1 reads 0x{status1:08x}")
        lane_bits = sum(1 << lane for lane in scenario.physical_lanes())
        status2 = await env.apb.read_checked("IRQ_STATUS2")
        self.check(status2 & lane_bits == 0, f"IRQ_STATUS2 reads 0x{status2:08x}")
        raised = [cycle for cycle, level in env.irq.changes if level and cycle > self.reset_done]
        self.check(not raised, f"irq_o rose in cycle {raised[:1]} with every interrupt enable clear")

    async def disable_and_drain(self, scenario, group_check, config):
        env = self.env
        setup = scenario.setup
        transfer = await env.apb.transfer(address_of("GRP_CFG", setup.index), config & ~1)
        self.check(not transfer.slverr, "disabling GRP_CFG was refused")
        disabled = transfer.end_cycle
        draining = await env.apb.read_checked("DRAINING")
        self.check(draining >> setup.index & 1, f"DRAINING reads 0x{draining:02x} just after the disable")
        drained = await env.wait_drained(limit=DRAIN_CYCLES + 64)
        self.logger.info(f"group drained {drained} cycles after the first poll")
        env.scoreboard.remove_group(group_check)
        last = [env.blocks.last_valid_cycle[port] for port in scenario.ports]
        self.check(len(set(last)) == 1, f"member ports stopped in different cycles {last}")
        self.check(all(cycle is not None and cycle < disabled + DRAIN_CYCLES for cycle in last),
                   f"member ports kept sending until cycles {last}, disabled at {disabled}")
        for port in scenario.ports:
            blocks = await env.apb.read_checked("PORT_BLK_CNT", port)
            errors = await env.apb.read_checked("PORT_ERR_BLK_CNT", port)
            self.check(blocks == env.blocks.blocks[port],
                       f"PORT_BLK_CNT[{port}] reads {blocks}, {env.blocks.blocks[port]} blocks left the port")
            self.check(errors == env.blocks.err_blocks[port],
                       f"PORT_ERR_BLK_CNT[{port}] reads {errors}, {env.blocks.err_blocks[port]} left with err")

    async def body(self):
        env = self.env
        scenario = self.make_scenario()
        self.scenario = scenario
        bound = self.cycle_bound(scenario)
        self.logger.info(
            f"seed {self.seed}, group {self.group}, lane map {scenario.lane_map()}, "
            f"lane lag {scenario.lane_lags}, {scenario.tx.frames} frames, bound {bound} cycles")
        env.watchdog.arm(bound)

        await self.setup_dut()
        group_check = env.scoreboard.add_group(
            f"group {self.group.index}", scenario.ports, scenario.expected(),
            target_blocks=self.frames_compared * scenario.blocks_per_frame,
            input_cycle=scenario.input_cycle, dec_latency=self.dec_latency)
        env.watchdog.reports.append(lambda: env.scoreboard.summary(group_check))
        config = await self.enable_group(scenario)
        scenario.driver_start = lambda: env.lanes.start_cycle
        self.start_traffic(scenario)

        await self.measure_lock(scenario)
        self.trace = []
        self.tracing = True
        tracer = cocotb.start_soon(self.trace_group(scenario))
        compared = await self.wait_compared(scenario, bound)

        # The tracer finishes its APB transfer before it stops, so no
        # completion is left over for the next access.
        self.tracing = False
        await tracer
        if not compared:
            self.checks(f"blocks not all compared: {env.scoreboard.summary(group_check)}")
            return
        self.logger.info(env.scoreboard.summary(group_check))
        await self.check_running(scenario)
        await self.check_clean_counters(scenario)
        await self.disable_and_drain(scenario, group_check, config)
        env.watchdog.disarm()
