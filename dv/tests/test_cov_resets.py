import pyuvm

from kpf_env.regs import address_of
from regs_bench import RegisterBench, reset_value, rw_registers


@pyuvm.test()
class IdleResets(RegisterBench):
    """Each reset alone with no group enabled, and a register access just after each release.

    rst_ni leaves every register as written and the status registers at
    zero. preset_ni returns every register to its reset value and starts the
    drain of every group again. A read set up at the third edge after the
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
        self.phases.close_waits(pulse.first_high + 2)
        await self.until_cycle(pulse.first_high + 2)
        read = await env.apb.transfer(address_of("MARKER_ERR_MAX"))
        self.check(read.setup_cycle == pulse.first_high + 3 and read.wait_states == 1,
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
