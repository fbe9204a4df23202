import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from kpf_env.apb import ApbAgent
from kpf_env.signals import CLOCK_PERIOD_PS, timebase
from kpf_env.watchdog import CycleWatchdog

from .lockstep import LockStep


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
        await FallingEdge(dut.clk_i)
        self.lockstep.rst_n = 1
        self.lockstep.preset_n = 1
        await ClockCycles(dut.clk_i, 4)

    async def pulse(self, rst=False, preset=False, cycles=4):
        """Hold rst_ni, preset_ni or both low for `cycles` edges, from the next falling edge."""
        await FallingEdge(self.dut.clk_i)
        if rst:
            self.lockstep.rst_n = 0
        if preset:
            self.lockstep.preset_n = 0
        await ClockCycles(self.dut.clk_i, cycles)
        await FallingEdge(self.dut.clk_i)
        self.lockstep.rst_n = 1
        self.lockstep.preset_n = 1

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)
