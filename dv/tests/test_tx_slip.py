import pyuvm

from kpf_tx_env.base_test import TxBaseTest, group
from kpf_tx_env.stimulus import AllReady, HeldLow, phy_lanes

HOLD = 600


class Slip(TxBaseTest):
    """Lane 0 ready of one PHY of a bonded group held low for 600 cycles, at the start or in traffic.

    At the start the group starts late and raises no alarm. In traffic the
    PHY falls more than 256 advances behind the first, so the slip alarm
    is raised once, interrupts, and the group keeps sending.
    """

    cfg = group(0, 0, 2, 0)
    phy = 1
    whole_phy = False                # hold every lane of the PHY, not lane 0 alone
    at_start = False
    bound = 8000

    async def body(self):
        cfg = self.cfg
        index = cfg.index
        lane0, mask = phy_lanes(cfg)[self.phy]
        held = HeldLow(AllReady(), mask if self.whole_phy else 1 << lane0)
        self.env.lockstep.ready = held
        await self.drained()
        await self.write("IRQ_ENABLE", 0x0101_0100 << index & 0xFF_FF00)
        if self.at_start:
            held.add(self.cycle() + 2, HOLD)
            await self.enable(cfg)
            if not await self.started(cfg, limit=HOLD + 200):
                return
            run = self.run_of(cfg)
            self.check(run.start >= held.windows[0][0] + HOLD, f"group started at edge {run.start}, "
                                                               f"before lane 0 of PHY {self.phy} was ready")
            await self.cycles(1500)
            self.check(not run.slip, "slip alarm raised by a late start")
        else:
            await self.enable(cfg)
            if not await self.started(cfg):
                return
            await self.cycles(400)
            held.add(self.cycle() + 2, HOLD)
            await self.cycles(HOLD + 400)
            run = self.run_of(cfg)
            self.check(run.slip, "no slip alarm after 600 cycles without advances")
            status = await self.read("GRP_STATUS", index)
            self.check(status == 3, f"GRP_STATUS[{index}] reads 0x{status:x}, running with the slip alarm expected")
            irq = await self.read("IRQ_STATUS")
            self.check(irq >> (16 + index) & 1, f"IRQ_STATUS reads 0x{irq:06x}")
            self.check(bool(self.env.dut.irq_o.value), "irq_o low with the slip alarm enabled")
            phys = [phy.taken for phy in run.phys]
            await self.cycles(300)
            self.check(all(phy.taken > taken + 250 for phy, taken in zip(run.phys, phys)),
                       "the group stopped sending after the slip alarm")
        await self.finish([cfg])
        slips = self.counter_total("GRP_SLIP_CNT", index)
        mismatches = self.counter_total("GRP_MISMATCH_CNT", index)
        self.logger.info(f"group {index}: {slips} slip alarms, {mismatches} mismatch cycles")
        self.check(slips == (0 if self.at_start else 1), f"GRP_SLIP_CNT[{index}] read {slips} in all")
        expected = 0 if self.at_start or self.whole_phy else HOLD
        self.check(mismatches == expected, f"GRP_MISMATCH_CNT[{index}] read {mismatches} in all, {expected} expected")


@pyuvm.test()
class SlipLateStart(Slip):
    seed = 7601
    at_start = True


@pyuvm.test()
class SlipInTraffic(Slip):
    seed = 7602


@pyuvm.test()
class SlipInTrafficWholePhy(Slip):
    """Every lane of the PHY held, so the alarm comes without a ready mismatch."""

    seed = 7603
    cfg = group(3, 1, 3, 2)
    phy = 2
    whole_phy = True


@pyuvm.test()
class SlipLateStartFirstPhy(Slip):
    seed = 7604
    cfg = group(5, 0, 4, 4)
    phy = 0
    at_start = True


@pyuvm.test()
class SlipInTrafficFirstPhy(Slip):
    """The first PHY held, so every other PHY runs more than 256 advances ahead of it."""

    seed = 7605
    cfg = group(6, 0, 4, 4)
    phy = 0
