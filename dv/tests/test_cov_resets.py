import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from kpf_env.regs import address_of
from kpf_env.signals import read_bit
from regs_bench import RegisterBench, reset_value, rw_registers


@pyuvm.test()
class IdleResets(RegisterBench):
    """Each reset alone with no group enabled, and a register access just after each release.

    rst_ni leaves every register as written and the status registers at
    zero. preset_ni returns every register to its reset value and starts the
    drain of every group again. A read set up at the fourth edge after the
    release completes with one wait state.
    """

    seed = 7701

    async def body(self):
        env = self.env
        env.watchdog.arm(4000)
        await self.setup_dut()
        await self.write_expect("MARKER_ERR_MAX", 7)
        await self.write_expect("UNLOCK_MISSES", 9)
        await self.write_expect("IRQ_ENABLE0", 0x0101_0101)

        # DATA PATH RESET
        pulse = await self.assert_reset("rst_ni")
        await self.release_reset(pulse, pulse.first_low + self.rng.randint(8, 24))
        await self.until_cycle(pulse.first_high)
        first = await env.apb.transfer(address_of("GRP_STATUS", 0))
        self.check(first.setup_cycle <= pulse.first_high + 2 and not first.slverr and first.rdata == 0,
                   f"GRP_STATUS read set up in cycle {first.setup_cycle} reads 0x{first.rdata:08x}, pslverr "
                   f"{int(first.slverr)}, rst_ni first sampled high at edge {pulse.first_high}")
        await self.verify_rw("after rst_ni")

        # REGISTER RESET
        pulse = await self.assert_reset("preset_ni")
        self.phases.allow_waits(pulse.first_low - 2)
        await self.release_reset(pulse, pulse.first_low + self.rng.randint(8, 24))
        self.phases.close_waits(pulse.first_high + 3)
        await self.until_cycle(pulse.first_high + 3)
        read = await env.apb.transfer(address_of("MARKER_ERR_MAX"))
        self.check(read.setup_cycle == pulse.first_high + 4 and read.wait_states == 1,
                   f"read set up in cycle {read.setup_cycle} took {read.wait_states} wait states, "
                   f"preset_ni first sampled high at edge {pulse.first_high}")
        self.check(not read.slverr and read.rdata == reset_value("MARKER_ERR_MAX"),
                   f"MARKER_ERR_MAX reads {read.rdata}, pslverr {int(read.slverr)}, after preset_ni")
        draining = await env.apb.read_checked("DRAINING")
        self.check(draining == 0xFF, f"DRAINING reads 0x{draining:02x} after preset_ni")
        self.expected_rw = {key: reset_value(key[0]) for key in rw_registers()}
        await self.verify_rw("after preset_ni")
        await self.wait_drained()
        env.watchdog.disarm()


@pyuvm.test()
class RegisterResetTakesHold(RegisterBench):
    """Two reads back to back, with preset_ni first sampled low at the second one's setup or one edge before.

    The internal reset asserts at L0 + 2, so a read set up at L0 completes
    with one wait state and the written value. A read set up at L0 + 1 waits
    through the reset and returns the reset value.
    """

    seed = 7702
    written = 7

    async def read_across(self, setup_after_low):
        env = self.env
        address = address_of("MARKER_ERR_MAX")
        await self.write_expect("MARKER_ERR_MAX", self.written)
        self.phases.allow_waits(self.cycle())
        pending = cocotb.start_soon(self.burst([(address, None, 0xF), (address, None, 0xF)]))

        # A back-to-back transfer is set up three edges after the one before it.
        while not (read_bit(env.dut.psel_i) and not read_bit(env.dut.penable_i)):
            await FallingEdge(env.dut.clk_i)
        await self.until_cycle(self.cycle() + 3 - setup_after_low)
        pulse = await self.assert_reset("preset_ni", now=True)
        await self.release_reset(pulse, pulse.first_low + self.rng.randint(8, 16))
        self.phases.close_waits(pulse.first_high + 3)
        _, read = await pending

        context = f"read set up at L0 + {setup_after_low}"
        self.logger.info(f"{context}: {read.wait_states} wait states, ended at edge {read.end_cycle}, preset_ni "
                         f"first sampled high at edge {pulse.first_high}")
        self.check(read.setup_cycle == pulse.first_low + setup_after_low,
                   f"{context}: set up in cycle {read.setup_cycle}, preset_ni first sampled low at edge "
                   f"{pulse.first_low}")
        self.check(not read.slverr, f"{context}: completed with pslverr")
        if setup_after_low == 0:
            self.check(read.wait_states == 1 and read.rdata == self.written,
                       f"{context}: {read.wait_states} wait states, reads {read.rdata}, expected 1 wait state "
                       f"and {self.written}")
        else:
            self.check(read.end_cycle > pulse.first_high + 2 and read.rdata == reset_value("MARKER_ERR_MAX"),
                       f"{context}: ended in cycle {read.end_cycle} and reads {read.rdata}, preset_ni first "
                       f"sampled high at edge {pulse.first_high}")
        self.expected_rw = {key: reset_value(key[0]) for key in rw_registers()}
        await self.wait_drained()

    async def body(self):
        env = self.env
        env.watchdog.arm(4000)
        env.apb.monitor.expected_wait_states = None
        await self.setup_dut()
        await self.read_across(0)
        await self.read_across(1)
        await self.verify_rw("after preset_ni")
        env.watchdog.disarm()
