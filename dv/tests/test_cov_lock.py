import random

import pyuvm

from kpf_model import format as fmt
from kpf_env.base_test import KpfBaseTest
from kpf_env.regs import GroupStatus, LaneStatus, address_of
from kpf_env.scenario import GroupSetup, aligned_group


@pyuvm.test()
class ThirdMarkerBad(KpfBaseTest):
    """One lane has a SYNC bit error in every third marker, so two good markers never follow a candidate.

    The lane goes back to the hunt from the first or the second confirmation
    and never locks. The other lanes lock, and the group stays in WAIT.
    """

    seed = 6801
    setup = GroupSetup(index=1, kind=0, nphy=1, base=1, m=4, gid=0x1D)
    frames = 30
    watch_frames = 20

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, self.frames, offset=self.rng.randrange(60))
        self.bad = self.rng.choice(part.plans)
        period = fmt.period_bits(part.cfg.m)
        for frame in range(2, self.frames, 3):
            self.bad.bit_errors.append(frame * period + self.rng.randrange(64))
        self.logger.info(f"lane {self.bad.lane} on physical lane {self.bad.physical} has a bad SYNC "
                         f"in every third marker")
        return self.scenario_of([part])

    async def body(self):
        env = self.env
        scenario = self.make_scenario()
        await self.start(scenario, require_output=False)
        part = scenario.groups[0]
        group = part.setup.index

        locked_seen = []
        end = env.cycle() + int(self.watch_frames * part.period_cycles)
        while env.cycle() < end:
            transfer = await env.apb.transfer(address_of("LANE_STATUS", self.bad.physical))
            if LaneStatus.decode(transfer.rdata).locked:
                locked_seen.append(transfer.end_cycle)
        self.check(not locked_seen, f"physical lane {self.bad.physical} read locked in cycles {locked_seen[:4]}")

        for plan in part.plans:
            status = LaneStatus.decode(await self.read_counter("LANE_STATUS", plan.physical))
            if plan is not self.bad:
                self.check(status.locked and status.lane == plan.lane,
                           f"physical lane {plan.physical} with lane {plan.lane} reads {status}")
            loss = await self.read_counter("LANE_LOSS_CNT", plan.physical)
            self.check(loss == 0, f"LANE_LOSS_CNT[{plan.physical}] reads {loss}")
        status = GroupStatus.decode(await self.read_counter("GRP_STATUS", group))
        self.check(status.state == "WAIT" and not status.all_locked and not status.map_committed,
                   f"group {group} status {status} with one lane that never locks")
        status2 = await self.read_counter("IRQ_STATUS2")
        lanes = sum(1 << plan.physical for plan in part.plans)
        self.check(status2 & lanes == 0, f"IRQ_STATUS2 reads 0x{status2:08x}")
        for port in part.ports:
            self.check(env.blocks.blocks[port] == 0, f"port {port} sent {env.blocks.blocks[port]} blocks")
        await self.disable_all()
        env.watchdog.disarm()
