import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Timer

from kpf_env.apb import ApbAgent
from kpf_env.signals import CLOCK_PERIOD_PS, timebase
from kpf_env.watchdog import CycleWatchdog

from .lockstep import HALF_PERIOD_PS, LockStep


class TxEnv(pyuvm.uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        self.apb = ApbAgent("apb", self)
        self.lockstep = LockStep("lockstep", self)
        self.watchdog = CycleWatchdog("watchdog", self)
        self.clock = None

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.preset_ni.value = 0
        dut.blk_valid_i.value = 0
        dut.blk_data_i.value = 0
        dut.lane_ready_i.value = 0

    def cycle(self):
        return timebase().cycle()

    async def power_on(self, model, cycles=8):
        """Start the clock with both resets low, start the lock step and release the resets after `cycles` edges."""
        dut = self.dut
        # Both resets are low before the first clock edge, so the design
        # never sees an edge in an unknown state.
        dut.clk_i.value = 0
        await Timer(CLOCK_PERIOD_PS, "ps")
        self.clock = Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps")
        self.clock.start(start_high=False)
        self.lockstep.start(model)
        await ClockCycles(dut.clk_i, cycles)
        released = timebase().cycle() + 1
        for name in ("rst_ni", "preset_ni"):
            self.lockstep.change_reset(name, 1, released)
        await ClockCycles(dut.clk_i, 5)

    async def drive_reset(self, name, level, lead_ps=HALF_PERIOD_PS, edge=None):
        """Change rst_ni or preset_ni lead_ps before a rising edge and return that edge, the first to sample it.

        Without an edge the change comes as early as the lock step allows.
        The call returns once the input has changed.
        """
        lockstep = self.lockstep
        if edge is None:
            edge = lockstep.earliest_reset_edge(name, lead_ps)
        lockstep.change_reset(name, level, edge, lead_ps)
        change = edge * CLOCK_PERIOD_PS + HALF_PERIOD_PS - lead_ps
        await Timer(change - get_sim_time("ps"), "ps")
        return edge

    async def pulse(self, rst=False, preset=False, cycles=4):
        """Hold rst_ni, preset_ni or both low for `cycles` edges, from the earliest edge, and return that edge."""
        names = [name for name, chosen in (("rst_ni", rst), ("preset_ni", preset)) if chosen]
        first = max(self.lockstep.earliest_reset_edge(name) for name in names)
        for name in names:
            self.lockstep.change_reset(name, 0, first)
            self.lockstep.change_reset(name, 1, first + cycles)
        await ClockCycles(self.dut.clk_i, first + cycles + 1 - timebase().cycle())
        return first

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)
