import random

import numpy as np
import pyuvm

from kpf_model.tx import BLOCK_BYTES
from kpf_env.base_test import KpfBaseTest
from kpf_env.regs import GroupStatus, address_of
from kpf_env.scenario import GroupSetup, aligned_group

MEMBER_ERROR = 24


@pyuvm.test()
class MidGlitches(KpfBaseTest):
    """Single OH blocks with another MID stop a running group, which aligns again, under back-to-back polls.

    Each CRC-good OH block with MID 1 on a one-member group flushes the group
    and raises the member error. The next OH block carries MID 0 again, so
    the group goes through WAIT, ARM and FILL back to RUN. GRP_STATUS is read
    back to back the whole time.
    """

    seed = 6901
    setup = GroupSetup(index=6, kind=0, nphy=1, base=7, m=4, gid=0x7A)
    glitches = range(20, 100, 8)
    frames = 110

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, self.frames, offset=self.rng.randrange(60))
        tx = part.tx
        instance = tx.instance_of(0)
        for frame in self.glitches:
            tx.overrides[(0, frame)] = {"mid": 1}
            block = tx.oh(instance, frame)
            tx.payload[instance][frame][0] = np.frombuffer(block.to_bytes(BLOCK_BYTES, "little"), dtype=np.uint8)
        return self.scenario_of([part])

    async def body(self):
        env = self.env
        scenario = self.make_scenario()
        await self.start(scenario)
        part = scenario.groups[0]
        watch = self.watches[0]
        group = part.setup.index
        per_frame = part.blocks_per_frame
        runs = len(self.glitches) + 1
        if not await self.wait_blocks(watch, 1, int(20 * part.period_cycles)):
            return
        self.check(watch.runs[0].start_frame < self.glitches[0], f"the group started at frame "
                                                                 f"{watch.runs[0].start_frame}")

        seen = {}
        member_error_in_wait = 0
        end = env.cycle() + int((self.glitches[-1] + 10 - watch.runs[0].start_frame) * part.period_cycles)
        while env.cycle() < end and not (len(watch.runs) == runs and min(watch.run.compared) >= per_frame):
            transfer = await env.apb.transfer(address_of("GRP_STATUS", group))
            status = GroupStatus.decode(transfer.rdata)
            seen.setdefault(status.state, 0)
            seen[status.state] += 1
            member_error_in_wait += status.state == "WAIT" and status.member_error
        self.logger.info(f"GRP_STATUS reads by state {seen}, {member_error_in_wait} in WAIT with the member error")
        self.logger.info(env.scoreboard.summary(watch))

        self.check(len(watch.runs) == runs, f"{len(watch.runs)} runs, {runs} expected")
        for run, following, frame in zip(watch.runs, watch.runs[1:], self.glitches):
            self.check(min(run.next) <= frame * per_frame + 1,
                       f"a run ran to block {min(run.next)}, MID 1 arrived in frame {frame}")
            self.check(following.start_frame > frame, f"a run restarted at frame {following.start_frame}, "
                                                      f"MID 1 arrived in frame {frame}")
        for state in ("WAIT", "FILL", "RUN"):
            self.check(seen.get(state), f"GRP_STATUS never read {state}")
        self.check(member_error_in_wait, "GRP_STATUS never showed the member error in WAIT")
        status0 = await self.read_counter("IRQ_STATUS0")
        self.check(status0 >> (MEMBER_ERROR + group) & 1, f"IRQ_STATUS0 reads 0x{status0:08x}, no member error")
        await self.clear_interrupts()
        await self.check_running(part)
        await self.disable_all()
        env.watchdog.disarm()
