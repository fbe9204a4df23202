import math

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from kpf_env.env import DRAIN_CYCLES
from kpf_env.regs import address_of
from kpf_env.scenario import GroupSetup, period_cycles
from kpf_env.signals import read_packed
from regs_bench import RegisterBench, all_registers, finish_groups, reset_value, rw_registers

LOF = 16
LOM = 24


class ResetTest(RegisterBench):
    """Group 0 at 1 x 100G and group 1 at 2 x 100G, both running when a reset arrives."""

    dec_latency = 100
    frames_compared = 3
    busy_cycles = 13000

    def make_runs(self, groups=2):
        setups = (GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x61),
                  GroupSetup(index=1, kind=0, nphy=2, base=4, m=5, gid=0x62))
        return [self.new_group(setup, frames=math.ceil(self.busy_cycles / period_cycles(setup.m)))
                for setup in setups[:groups]]

    def member_slots(self, runs):
        return [port for run in runs for port in run.ports]

    def loss_bits(self, runs):
        return sum(1 << (LOF + slot) | 1 << (LOM + slot) for slot in self.member_slots(runs))

    async def read_blocks(self, runs, totals):
        for port in self.member_slots(runs):
            totals[port] = totals.get(port, 0) + await self.env.apb.read_checked("PORT_BLK_CNT", port)

    async def check_alarms(self, runs, context):
        """No decoder error, skew, alignment, map or member fault, lock loss, CRC or bit error."""
        env = self.env
        for run in runs:
            for name in ("GRP_SKEW_CNT", "GRP_DEC_ERR_CNT"):
                value = await env.apb.read_checked(name, run.index)
                self.check(value == 0, f"{context}: {name}[{run.index}] reads {value}")
        lanes = [lane for run in runs for lane in run.physical_lanes]
        for lane in lanes:
            for name in ("LANE_LOSS_CNT", "LANE_BITERR_CNT"):
                value = await env.apb.read_checked(name, lane)
                self.check(value == 0, f"{context}: {name}[{lane}] reads {value}")
        for slot in self.member_slots(runs):
            for name in ("SLOT_CRC_ERR_CNT", "PORT_ERR_BLK_CNT"):
                value = await env.apb.read_checked(name, slot)
                self.check(value == 0, f"{context}: {name}[{slot}] reads {value}")
        groups = sum(0x0101_0101 << run.index for run in runs)
        status0 = await env.apb.read_checked("IRQ_STATUS0")
        status1 = await env.apb.read_checked("IRQ_STATUS1")
        status2 = await env.apb.read_checked("IRQ_STATUS2")
        self.check(status0 & groups == 0, f"{context}: IRQ_STATUS0 reads 0x{status0:08x}")
        self.check(status1 & sum(0x0101 << run.index for run in runs) == 0,
                   f"{context}: IRQ_STATUS1 reads 0x{status1:08x}")
        self.check(status2 & sum(1 << lane for lane in lanes) == 0, f"{context}: IRQ_STATUS2 reads 0x{status2:08x}")


# DATA PATH RESET
@pyuvm.test()
class DataResetMidTraffic(ResetTest):
    """rst_ni alone, twice, at random phases under traffic, with DEC_LATENCY 100."""

    seed = 7201
    resets = 2

    async def reads_in_reset(self, pulse, runs, totals):
        env = self.env
        limit = pulse.first_low + self.low_cycles - 6
        checks = [("GRP_STATUS", run.index) for run in runs]
        checks += [("SLOT_STATUS", slot) for slot in self.member_slots(runs)]
        checks += [("LANE_STATUS", lane) for lane in runs[0].physical_lanes]
        for name, index in checks:
            if self.cycle() >= limit:
                break
            value = await env.apb.read_checked(name, index)
            self.check(value == 0, f"{name}[{index}] reads 0x{value:08x} while rst_ni is low")
        for run in runs:
            if self.cycle() >= limit:
                break
            value = await env.apb.read_checked("GRP_CFG", run.index)
            self.check(value == run.config, f"GRP_CFG[{run.index}] reads 0x{value:08x} while rst_ni is low")
        if self.cycle() < limit:
            port = runs[0].ports[0]
            totals[port] += await env.apb.read_checked("PORT_BLK_CNT", port)
        self.check(self.cycle() < pulse.first_low + self.low_cycles,
                   "reads in reset ran past the release")

    async def body(self):
        env = self.env
        runs = self.make_runs()
        bound = await self.bring_up(runs)
        self.check(await self.wait_groups(runs, bound), "groups did not start")
        config = await self.read_many(rw_registers())
        totals = {}
        await self.read_blocks(runs, totals)
        await self.write_expect("IRQ_STATUS1", self.loss_bits(runs), context="clear LOF and LOM of the bring-up")

        for number in range(self.resets):
            self.low_cycles = self.rng.randint(30, 48)
            pulse = await self.data_reset(
                runs, self.low_cycles, self.frames_compared,
                during=lambda pulse: self.reads_in_reset(pulse, runs, totals))
            first = await env.apb.transfer(address_of("GRP_STATUS", 0))
            self.check(first.setup_cycle == pulse.first_high + 1 and not first.slverr,
                       f"GRP_STATUS read set up in cycle {first.setup_cycle}, pslverr {int(first.slverr)}, "
                       f"rst_ni first sampled high at edge {pulse.first_high}")
            self.check(first.rdata == 0, f"GRP_STATUS[0] reads 0x{first.rdata:08x} as rst_ni releases")
            self.check_quiet(pulse)
            finished = await self.wait_groups(runs, bound)
            self.check(finished, f"groups did not align again after reset {number}")
            if not finished:
                return
            self.check_quiet(pulse)
            now = await self.read_many(rw_registers())
            for key, value in now.items():
                self.check(value == config[key], f"{key[0]}[{key[1]}] reads 0x{value:08x} after rst_ni, "
                                                 f"0x{config[key]:08x} before")
            status1 = await env.apb.read_checked("IRQ_STATUS1")
            bits = self.loss_bits(runs)
            self.check(status1 & bits == bits, f"IRQ_STATUS1 reads 0x{status1:08x} after rst_ni, the member slots "
                                               f"were out of frame for longer than 3 frames")
            await self.write_expect("IRQ_STATUS1", bits, context="clear LOF and LOM")
            for run in runs:
                await self.check_running(run)

        await self.check_alarms(runs, "after rst_ni")
        await finish_groups(self, runs)
        await self.read_blocks(runs, totals)
        for port in self.member_slots(runs):
            flagged = self.flagged_blocks(port)
            expected = env.blocks.blocks[port] - flagged
            self.logger.info(f"port {port}: {env.blocks.blocks[port]} blocks, {flagged} while a reset flag was set")
            self.check(totals[port] == expected,
                       f"PORT_BLK_CNT[{port}] reads add up to {totals[port]}, {env.blocks.blocks[port]} blocks "
                       f"left the port, {flagged} of them while a reset flag was set")
        env.watchdog.disarm()


@pyuvm.test()
class DataResetCountEdge(ResetTest):
    """rst_ni first sampled low just before an errored block leaves, so that a block is presented at L0 + 1.

    The data path flag is set at L0 + 1, so blocks presented up to and
    including that edge count in PORT_BLK_CNT and PORT_ERR_BLK_CNT, and those
    presented from L0 + 2 until the flag clears do not. A span of
    uncorrectable words on every lane of the group puts errored blocks around
    the reset, so both counters are checked at the same edge.
    """

    seed = 7204
    attempts = 3
    uncorrectable_cycles = 64
    error_wait_cycles = 2000

    async def errored_block(self, run):
        """Plan uncorrectable words on the group's lanes and wait for a falling edge that shows an errored block."""
        env = self.env
        model = self.scenario.decoder.model
        for lane in run.logical_lanes:
            model.add_uncorrectable_cycles(lane, model.cycle + 8, self.uncorrectable_cycles)
        ports = sum(1 << port for port in run.ports)
        start = self.cycle()
        while self.cycle() - start < self.error_wait_cycles:
            await FallingEdge(env.dut.clk_i)
            valid, _ = read_packed(env.dut.blk_valid_o)
            errored, _ = read_packed(env.dut.blk_err_o)
            if valid & errored & ports:
                return True
        return False

    async def body(self):
        env = self.env
        runs = self.make_runs(groups=1)
        run = runs[0]
        ports = self.member_slots(runs)
        bound = await self.bring_up(runs)
        self.check(await self.wait_groups(runs, bound), "group 0 did not start")
        totals = {port: await env.apb.read_checked("PORT_BLK_CNT", port) for port in ports}
        errored = {port: await env.apb.read_checked("PORT_ERR_BLK_CNT", port) for port in ports}

        edge_blocks = 0
        for attempt in range(self.attempts):
            if not self.check(await self.errored_block(run), "no errored block left the port"):
                return
            pulse = await self.data_reset(runs, self.rng.randint(16, 40), self.frames_compared, now=True)
            edge = pulse.first_low + 1
            edge_blocks = sum(self.outputs.blocks(port, [edge], errored=True) for port in ports)
            self.logger.info(f"attempt {attempt}: rst_ni first sampled low at edge {pulse.first_low}, "
                             f"{edge_blocks} errored blocks at L0 + 1, "
                             f"{sum(self.outputs.blocks(port, [edge + 1]) for port in ports)} blocks at L0 + 2")
            finished = await self.wait_groups(runs, bound)
            self.check(finished, f"group 0 did not align again after reset {attempt}")
            if not finished:
                return
            self.check_quiet(pulse)
            if edge_blocks:
                break
        self.check(edge_blocks > 0, f"no errored block at L0 + 1 in {self.attempts} resets")

        await finish_groups(self, runs)
        for port in ports:
            totals[port] += await env.apb.read_checked("PORT_BLK_CNT", port)
            errored[port] += await env.apb.read_checked("PORT_ERR_BLK_CNT", port)
        for port in ports:
            for name, counts, seen, flagged in (
                    ("PORT_BLK_CNT", totals, env.blocks.blocks[port], self.flagged_blocks(port)),
                    ("PORT_ERR_BLK_CNT", errored, env.blocks.err_blocks[port], self.flagged_blocks(port, True))):
                self.check(counts[port] == seen - flagged,
                           f"{name}[{port}] reads add up to {counts[port]}, {seen} blocks left the port, "
                           f"{flagged} of them while the data path flag was set")
        env.watchdog.disarm()


# REGISTER RESET
@pyuvm.test()
class RegisterResetMidTraffic(ResetTest):
    """preset_ni alone, twice, at random phases under traffic.

    The first time an APB read starts while the input is low. The second
    time a read is set up at the fourth edge after the input is sampled high.
    """

    seed = 7202
    busy_cycles = 14000

    async def register_reset(self, runs, late_read):
        env = self.env
        pulse = await self.assert_reset("preset_ni")
        self.phases.allow_waits(pulse.first_low - 2)
        low_cycles = self.rng.randint(8, 24)
        if late_read:
            await self.release_reset(pulse, pulse.first_low + low_cycles)
            self.phases.close_waits(pulse.first_high + 3)
            await self.until_cycle(pulse.first_high + 3)
            read = await env.apb.transfer(address_of("MARKER_ERR_MAX"))
            self.check(read.setup_cycle == pulse.first_high + 4 and read.wait_states == 1,
                       f"read set up in cycle {read.setup_cycle} took {read.wait_states} wait states, "
                       f"preset_ni first sampled high at edge {pulse.first_high}")
        else:
            await self.until_cycle(pulse.first_low + 3)
            pending = cocotb.start_soon(env.apb.transfer(address_of("MARKER_ERR_MAX")))
            await self.release_reset(pulse, pulse.first_low + low_cycles)
            self.phases.close_waits(pulse.first_high + 3)
            read = await pending
            self.check(read.setup_cycle < pulse.first_high and read.end_cycle > pulse.first_high,
                       f"read set up in cycle {read.setup_cycle} and ended in {read.end_cycle}, preset_ni low "
                       f"from edge {pulse.first_low} to {pulse.first_high}")
        self.check(not read.slverr and read.rdata == reset_value("MARKER_ERR_MAX"),
                   f"MARKER_ERR_MAX reads {read.rdata}, pslverr {int(read.slverr)}, after preset_ni")

        draining = await env.apb.read_checked("DRAINING")
        self.check(draining == 0xFF, f"DRAINING reads 0x{draining:02x} after preset_ni")
        for name in ("IRQ_STATUS0", "IRQ_STATUS1", "IRQ_STATUS2"):
            value = await env.apb.read_checked(name)
            self.check(value == 0, f"{name} reads 0x{value:08x} after preset_ni")
        self.expected_rw = {key: reset_value(key[0]) for key in rw_registers()}
        await self.verify_rw("after preset_ni")

        await self.wait_drained()
        for run in runs:
            ports = self.group_ports(run)
            last = [env.blocks.last_valid_cycle[port] for port in ports]
            self.check(len(set(last)) == 1, f"{run.name}: member ports stopped in cycles {last} after preset_ni")
            self.check(all(cycle is not None and cycle < pulse.first_high + DRAIN_CYCLES for cycle in last),
                       f"{run.name}: member ports sent until cycles {last}, preset_ni released at edge "
                       f"{pulse.first_high}")
            self.detach(run)
            run.check.target_blocks = min(run.check.compared)
            run.check.finished.set()

        # Blocks that left after the counters came out of reset are counted.
        counting = pulse.first_high + 3
        after = {port: len(self.outputs.block_cycles(port, first=counting)) for port in self.member_slots(runs)}
        self.logger.info(f"blocks left after the counters came out of reset: {after}")
        values = await self.read_many(all_registers())
        for (name, index), value in values.items():
            expected = 0 if name == "DRAINING" else reset_value(name)
            if name == "PORT_BLK_CNT":
                expected = len(self.outputs.block_cycles(index, first=counting))
            self.check(value == expected, f"{name}[{index}] reads 0x{value:08x} after preset_ni, "
                                          f"expected 0x{expected:08x}")
        return pulse

    async def body(self):
        env = self.env
        # Transfers across the register reset wait longer; the phase check allows it for them alone.
        env.apb.monitor.expected_wait_states = None
        runs = self.make_runs()
        bound = await self.bring_up(runs)
        self.check(await self.wait_groups(runs, bound), "groups did not start")
        await self.write_expect("MARKER_ERR_MAX", 7)
        await self.write_expect("UNLOCK_MISSES", 9)
        for index in range(3):
            await self.write_expect(f"IRQ_ENABLE{index}", 0x0100_0000 << index)

        await self.register_reset(runs, late_read=False)
        await self.write_expect("DEC_LATENCY", self.dec_latency)
        for run in runs:
            self.attach(run, self.frames_compared)
            await self.enable(run)
        finished = await self.wait_groups(runs, bound)
        self.check(finished, "groups did not come back after preset_ni")
        if not finished:
            return
        for run in runs:
            await self.check_running(run)

        await self.register_reset(runs, late_read=True)
        env.watchdog.disarm()


# RANDOM START
@pyuvm.test()
class RandomInitialState(ResetTest):
    """Power-up from whatever state the simulator starts the design in, then a normal bring-up."""

    seed = 7203
    dec_latency = 16
    busy_cycles = 6000

    async def setup_dut(self):
        await super().setup_dut()
        values = await self.read_many(all_registers())
        for (name, index), value in values.items():
            expected = {"DRAINING": 0, "DEC_LATENCY": self.dec_latency}.get(name, reset_value(name))
            self.check(value == expected, f"{name}[{index}] reads 0x{value:08x} after power-up, "
                                          f"expected 0x{expected:08x}")

    async def body(self):
        env = self.env
        runs = self.make_runs(groups=1)
        bound = await self.bring_up(runs)
        self.check(await self.wait_groups(runs, bound), "group 0 did not start")
        await self.check_running(runs[0])
        await self.check_alarms(runs, "after power-up")
        await finish_groups(self, runs)
        env.watchdog.disarm()
