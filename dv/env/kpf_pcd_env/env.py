import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from kpf_env.apb import ApbAgent
from kpf_env.signals import CLOCK_PERIOD_PS, timebase
from kpf_env.watchdog import CycleWatchdog

from .lockstep import HALF_PERIOD_PS, LockStep


class PcdEnv(pyuvm.uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        self.apb = ApbAgent("apb", self)
        self.lockstep = LockStep("lockstep", self)
        self.watchdog = CycleWatchdog("watchdog", self)
        self.clock = None
        self.released = None             # first edge that sampled both resets high after power-on

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.preset_ni.value = 0
        dut.in_valid_i.value = 0
        dut.in_start_i.value = 0
        dut.in_data_i.value = 0

    def cycle(self):
        return timebase().cycle()

    @property
    def scoreboard(self):
        return self.lockstep.scoreboard

    async def power_on(self, r, cycles=8):
        """Start the clock and the lock step with both resets low, and release the resets after `cycles` edges.

        Returns once the data path has reached edge 0 and the registers take
        APB transfers.
        """
        dut = self.dut
        dut.clk_i.value = 0
        await Timer(CLOCK_PERIOD_PS, "ps")
        self.clock = Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps")
        self.clock.start(start_high=False)
        self.lockstep.start(r)
        await ClockCycles(dut.clk_i, cycles)
        released = timebase().cycle() + 1
        for name in ("rst_ni", "preset_ni"):
            self.lockstep.resets.change(name, 1, released)
        self.released = released
        return await self.until_released()

    async def until_released(self, limit=64):
        """Wait at falling edges until both block flags are clear in the models."""
        scoreboard = self.scoreboard
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if not scoreboard.rst.flag and not scoreboard.preset.flag and not self.lockstep.resets.changes:
                return True
        return False

    async def drive_reset(self, name, level, lead_ps=HALF_PERIOD_PS, edge=None):
        """Change rst_ni or preset_ni lead_ps before a rising edge and return that edge, the first to sample it.

        Without an edge the change comes as early as the plan allows. The
        call returns once the input has changed.
        """
        resets = self.lockstep.resets
        if edge is None:
            edge = resets.earliest(name, lead_ps)
        resets.change(name, level, edge, lead_ps)
        change = edge * CLOCK_PERIOD_PS + HALF_PERIOD_PS - lead_ps
        await Timer(change - get_sim_time("ps"), "ps")
        return edge

    async def pulse(self, rst=False, preset=False, cycles=4):
        """Hold rst_ni, preset_ni or both low for `cycles` sampled edges from the earliest edge, and return it."""
        resets = self.lockstep.resets
        names = [name for name, chosen in (("rst_ni", rst), ("preset_ni", preset)) if chosen]
        first = max(resets.earliest(name) for name in names)
        for name in names:
            resets.change(name, 0, first)
            resets.change(name, 1, first + cycles)
        await ClockCycles(self.dut.clk_i, first + cycles + 1 - timebase().cycle())
        return first

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)
