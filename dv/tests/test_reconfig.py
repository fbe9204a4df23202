import math

import pyuvm

from kpf_env.env import DRAIN_CYCLES
from kpf_env.regs import address_of, grp_cfg
from kpf_env.scenario import GroupSetup, period_cycles
from regs_bench import RegisterBench


@pyuvm.test()
class Reconfig2x100To200(RegisterBench):
    """Group 2 goes from 2 x 100G to 1 x 200G on the same slices while groups 0, 1 and 3 keep running.

    The disable, an enable with the new configuration, an enable of another
    group on one of the slices and a DEC_LATENCY write go back to back. The
    new configuration is then written until it is taken, which must be when
    the drain of 256 cycles ends.
    """

    seed = 7401
    frames_compared = 3
    busy_cycles = 12500
    new_cycles = 6000

    async def body(self):
        env = self.env
        setups = (GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x10),
                  GroupSetup(index=1, kind=0, nphy=1, base=1, m=6, gid=0x11),
                  GroupSetup(index=2, kind=0, nphy=2, base=2, m=4, gid=0x12),
                  GroupSetup(index=3, kind=0, nphy=1, base=4, m=5, gid=0x13))
        runs = [self.new_group(setup, frames=math.ceil(self.busy_cycles / period_cycles(setup.m)))
                for setup in setups]
        old = runs[2]
        others = [run for run in runs if run is not old]
        bound = await self.bring_up(runs)
        self.check(await self.wait_groups(runs, bound), "groups did not start")
        for run in runs:
            await self.check_running(run)

        # back-to-back writes
        setup = GroupSetup(index=2, kind=1, nphy=1, base=2, m=5, gid=0x22)
        new = self.new_group(setup, frames=math.ceil(self.new_cycles / period_cycles(setup.m)))
        value = grp_cfg(1, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)
        seen = await self.burst([
            (address_of("GRP_CFG", 2), old.config & ~1, 0xF),
            (address_of("GRP_CFG", 2), value, 0xF),
            (address_of("GRP_CFG", 5), grp_cfg(1, 0, 1, 3, 4, 0x55), 0xF),
            (address_of("DEC_LATENCY"), 40, 0xF),
        ])
        expected = (False, True, True, True)
        for transfer, slverr in zip(seen, expected):
            self.check(transfer.slverr == slverr, f"write of 0x{transfer.wdata:08x} to 0x{transfer.address:03x} "
                                                  f"in the back-to-back burst: pslverr {int(transfer.slverr)}")
        disabled = seen[0].end_cycle
        self.replace_group(old, new, margin=300)

        # the new configuration is taken when the drain ends
        attempts = []
        while self.cycle() <= disabled + DRAIN_CYCLES + 64:
            transfer = await env.apb.transfer(address_of("GRP_CFG", 2), value)
            attempts.append(transfer)
            if not transfer.slverr:
                break
        refused = [transfer.end_cycle - disabled for transfer in attempts if transfer.slverr]
        taken = [transfer.end_cycle - disabled for transfer in attempts if not transfer.slverr]
        self.logger.info(f"{len(refused)} writes refused up to {max(refused, default=None)} cycles after the "
                         f"disable, taken at {taken}")
        if not self.check(bool(taken), "the new configuration of group 2 was never taken"):
            return
        self.check(max(refused, default=0) <= DRAIN_CYCLES + 1 and taken[0] >= DRAIN_CYCLES - 1,
                   f"writes refused up to {max(refused, default=None)} cycles after the disable and taken at "
                   f"{taken[0]}, the drain lasts {DRAIN_CYCLES}")
        new.config = value
        new.enabled_cycle = attempts[-1].end_cycle
        readback = await env.apb.read_checked("GRP_CFG", 2)
        latency = await env.apb.read_checked("DEC_LATENCY")
        self.check(readback == value, f"GRP_CFG[2] reads 0x{readback:08x} after writing 0x{value:08x}")
        self.check(latency == self.dec_latency, f"DEC_LATENCY reads {latency} after a refused write")

        # the old group stopped as a whole
        last = [env.blocks.last_valid_cycle[port] for port in old.ports]
        self.check(len(set(last)) == 1 and last[0] is not None and last[0] < disabled + DRAIN_CYCLES,
                   f"group 2 ports stopped in cycles {last}, disabled at {disabled}")
        self.detach(old)

        # the new group comes up while the others keep running
        self.attach(new)
        await self.measure_locks([new])
        self.check(await self.wait_groups([new] + others, bound), "the 1 x 200G group or the others stalled")
        for run in [new] + others:
            await self.check_running(run)
        for run in [new] + others:
            await self.check_clean_counters(run)
        await self.disable_groups(others + [new])
        env.watchdog.disarm()
