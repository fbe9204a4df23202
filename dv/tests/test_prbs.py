import math
import time

import pyuvm

from kpf_env.base_test import KpfBaseTest
from kpf_env.decoder import DecoderFront
from kpf_env.regs import GroupStatus, LaneStatus, SlotStatus, grp_cfg
from kpf_env.scenario import GroupSetup, PrbsLine, period_cycles

PROGRESS_WINDOWS = 100


@pyuvm.test()
class PrbsNoLock(KpfBaseTest):
    """PRBS31 on all 32 lanes of an enabled 800G group for 2,000 marker windows: no lock, no output."""

    seed = 6401
    setup = GroupSetup(index=0, kind=3, nphy=1, base=0, m=4, gid=0x5A)
    windows = 2000

    async def body(self):
        env = self.env
        setup = self.setup
        group = setup.index
        cycles = math.ceil(self.windows * period_cycles(setup.m))
        env.watchdog.arm(cycles + 4000)
        self.logger.info(f"{self.windows} marker windows of {period_cycles(setup.m):.1f} cycles, {cycles} cycles")
        await self.setup_dut()

        # every lock, alarm and decoder event of the group reaches irq_o
        lanes = range(4 * setup.base, 4 * setup.base + 32)
        await env.apb.write_checked("IRQ_ENABLE0", 0x0101_0101 << group)
        await env.apb.write_checked("IRQ_ENABLE1", 0x0101 << group)
        await env.apb.write_checked("IRQ_ENABLE2", sum(1 << lane for lane in lanes))
        config = grp_cfg(1, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)
        self.check(not await env.apb.write("GRP_CFG", config, group), "enabling GRP_CFG was refused")
        line = PrbsLine(lanes, self.seed)
        decoder = DecoderFront()
        env.decoder.start(decoder)
        env.lanes.start(line)
        started = time.time()

        # RUN THE WINDOWS
        window = 0
        while env.lanes.cycles_driven < cycles:
            await self.wait_cycles(math.ceil(PROGRESS_WINDOWS * period_cycles(setup.m)))
            window += PROGRESS_WINDOWS
            status = await self.group_status_of(group)
            self.check(not status.all_locked and not status.map_committed and status.phys_armed == 0,
                       f"window {window}: group status {status}")
            if window % 500 == 0:
                self.logger.info(f"window {window}: {time.time() - started:.0f} s, status {status}")
        self.logger.info(f"{env.lanes.cycles_driven} cycles of PRBS in {time.time() - started:.0f} s")

        # CLOSING CHECKS
        for lane in lanes:
            lane_status = LaneStatus.decode(await env.apb.read_checked("LANE_STATUS", lane))
            self.check(not lane_status.locked, f"lane {lane} status {lane_status}")
            loss = await env.apb.read_checked("LANE_LOSS_CNT", lane)
            biterr = await env.apb.read_checked("LANE_BITERR_CNT", lane)
            self.check(loss == 0 and biterr == 0, f"lane {lane} LANE_LOSS_CNT {loss} LANE_BITERR_CNT {biterr}")
        status = await self.group_status_of(group)
        self.check(status.state == "WAIT", f"group status {status}")
        for port in range(setup.base, setup.base + 8):
            slot = SlotStatus.decode(await env.apb.read_checked("SLOT_STATUS", port))
            self.check(not slot.in_frame and not slot.in_multiframe and slot.lof and slot.lom,
                       f"slot {port} status {slot}, OOF and OOM with LOF and LOM expected")
            blocks = await env.apb.read_checked("PORT_BLK_CNT", port)
            self.check(blocks == 0, f"PORT_BLK_CNT[{port}] reads {blocks}")
        for name in ("GRP_SKEW_CNT", "GRP_DEC_ERR_CNT"):
            value = await env.apb.read_checked(name, group)
            self.check(value == 0, f"{name}[{group}] reads {value}")
        status2 = await env.apb.read_checked("IRQ_STATUS2")
        self.check(status2 == 0, f"IRQ_STATUS2 reads 0x{status2:08x}")
        raised = [cycle for cycle, level in env.irq.changes if level and cycle > self.reset_done]
        self.check(not raised, f"irq_o rose in cycle {raised[:1]}")
        self.check(decoder.total_words == 0,
                   f"{decoder.total_words} words left on the decoder port, the first in cycle {decoder.first_cycle}")
        self.check(sum(env.blocks.blocks) == 0, f"{sum(env.blocks.blocks)} blocks left the ports")

        self.check(not await env.apb.write("GRP_CFG", config & ~1, group), "disabling GRP_CFG was refused")
        await env.wait_drained()
        env.lanes.stop()
        env.watchdog.disarm()

    async def group_status_of(self, group):
        return GroupStatus.decode(await self.env.apb.read_checked("GRP_STATUS", group))
