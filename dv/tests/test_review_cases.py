import math

import numpy as np
import pyuvm

from kpf_model.format import MARKER_BITS, period_bits
from kpf_model.line import marker_cycle
from kpf_model.tx import BLOCK_BYTES
from kpf_env.regs import GroupStatus, SlotStatus, address_of, grp_cfg
from kpf_env.scenario import GroupSetup, period_cycles
from regs_bench import RegisterBench, finish_groups

LOF = 16
LOM = 24
MEMBER_ERROR = 24
LOSS_TICKS = 3
CFG_SLACK = 8                    # register write to data path, in cycles


class ReviewTest(RegisterBench):
    frames_compared = 3

    def line_cycle(self, run, cycle):
        """Absolute cycle of a line cycle of the run."""
        return self.env.lanes.start_cycle + run.line_start + cycle

    def stop_checks(self, run):
        self.detach(run)
        run.check.target_blocks = min(run.check.compared)
        run.check.finished.set()

    async def poll_slots(self, slots, until, limit):
        """Read SLOT_STATUS of the slots in turn until until(history) holds; history is {slot: [(edge, status)]}."""
        env = self.env
        history = {slot: [] for slot in slots}
        start = self.cycle()
        while self.cycle() - start <= limit:
            for slot in slots:
                transfer = await env.apb.transfer(address_of("SLOT_STATUS", slot))
                history[slot].append((transfer.setup_cycle + 1, SlotStatus.decode(transfer.rdata)))
            if until(history):
                return history
        return history


# S1: GID CHANGE IN RUN
@pyuvm.test()
class S1GidChangeInRun(ReviewTest):
    """The far end is reprovisioned to another GID while the group runs: all ports stop, member error."""

    seed = 7301
    frames = 34
    change_frame = 24
    new_gid = 0xC5

    async def body(self):
        env = self.env
        setup = GroupSetup(index=2, kind=0, nphy=2, base=2, m=4, gid=0x3A)
        run = self.new_group(setup, frames=self.frames)
        tx = run.tx
        for member, instance in run.members.items():
            for frame in range(self.change_frame, tx.frames):
                tx.overrides[(member, frame)] = {"gid": self.new_gid}
                block = tx.oh(instance, frame)
                tx.payload[instance][frame][0] = np.frombuffer(block.to_bytes(BLOCK_BYTES, "little"), dtype=np.uint8)
        bound = await self.bring_up([run])
        self.check(await self.wait_groups([run], bound), "group 2 did not start")

        per_frame = run.blocks_per_frame
        first_changed = self.change_frame * per_frame
        changed = max(self.line_cycle(run, run.block_cycle(member, first_changed)) for member in run.members)
        status = await env.group_status(2)
        self.check(status.state == "RUN" and self.cycle() < changed - 100,
                   f"group 2 in {status.state} at cycle {self.cycle()}, the new GID reaches the line at {changed}")
        await self.until_cycle(changed + math.ceil(4 * run.period_cycles))

        ports = run.ports
        last = [env.blocks.last_valid_cycle[port] for port in ports]
        self.logger.info(f"new GID on the line in cycle {changed}, ports {ports} stopped in cycles {last} "
                         f"before positions {run.check.position}, first changed OH block at {first_changed}")
        self.check(len(set(last)) == 1, f"member ports stopped in cycles {last}")
        self.check(all(cycle is not None and cycle <= changed + self.dec_latency + 64 for cycle in last),
                   f"member ports sent until cycles {last}, the first OH block with GID 0x{self.new_gid:02x} "
                   f"was on the line in cycle {changed}")
        self.check(all(position is not None and position <= first_changed for position in run.check.position),
                   f"blocks up to positions {run.check.position} left, the GID changed at position {first_changed}")
        status = GroupStatus.decode(await env.apb.read_checked("GRP_STATUS", 2))
        self.check(status.state == "WAIT" and status.member_error,
                   f"group 2 status after the GID change: {status}")
        irq = await env.apb.read_checked("IRQ_STATUS0")
        self.check(irq >> (MEMBER_ERROR + 2) & 1, f"IRQ_STATUS0 reads 0x{irq:08x} after the GID change")
        for member, port in enumerate(ports):
            slot = SlotStatus.decode(await env.apb.read_checked("SLOT_STATUS", port))
            captured = await env.apb.read_checked("SLOT_OH", port)
            self.check(slot.in_frame and slot.in_multiframe, f"slot {port} status {slot} after the GID change")
            self.check(captured >> 8 & 0xFF == self.new_gid and captured >> 16 & 0xFF == member,
                       f"slot {port} captured OH 0x{captured:08x}")
        self.stop_checks(run)
        stopped = list(last)
        await finish_groups(self, [run])
        self.check([env.blocks.last_valid_cycle[port] for port in ports] == stopped,
                   "member ports sent again after the GID change")
        env.watchdog.disarm()


# S2: LANE DARK AND NO SIGNAL
@pyuvm.test()
class S2LaneDark(ReviewTest):
    """One lane of a running group goes dark for good: LOF and LOM 2 to 3 frames after OOF."""

    seed = 7302
    frames = 34
    dark_frame = 24

    async def body(self):
        env = self.env
        setup = GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x2D)
        run = self.new_group(setup, frames=self.frames)
        plan = run.plans[self.rng.randrange(len(run.plans))]
        period = run.period_cycles
        dark_line = math.ceil(self.dark_frame * period)
        plan.stalls = list(plan.stalls) + [(dark_line, 1 << 30)]
        bound = await self.bring_up([run])
        self.check(await self.wait_groups([run], bound), "group 0 did not start")
        dark = self.line_cycle(run, dark_line)
        self.logger.info(f"physical lane {plan.physical} (lane {plan.lane}) dark from cycle {dark}")
        self.check(self.cycle() < dark - 64, f"group 0 started too late, cycle {self.cycle()}, dark at {dark}")
        await self.until_cycle(dark - 32)

        limit = math.ceil((LOSS_TICKS + 2) * period) + 64 + 400
        history = (await self.poll_slots([0], lambda h: h[0] and h[0][-1][1].lof and h[0][-1][1].lom, limit))[0]
        await self.check_loss_timing(history, period, dark)

        loss = await env.apb.read_checked("LANE_LOSS_CNT", plan.physical)
        self.check(loss == 1, f"LANE_LOSS_CNT[{plan.physical}] reads {loss}")
        irq1 = await env.apb.read_checked("IRQ_STATUS1")
        irq2 = await env.apb.read_checked("IRQ_STATUS2")
        self.check(irq1 >> LOF & 1 and irq1 >> LOM & 1, f"IRQ_STATUS1 reads 0x{irq1:08x} with the lane dark")
        self.check(irq2 >> plan.physical & 1, f"IRQ_STATUS2 reads 0x{irq2:08x} with lane {plan.physical} dark")
        status = await env.group_status(0)
        self.check(status.state == "WAIT", f"group 0 in {status.state} with a lane dark")
        self.stop_checks(run)
        await finish_groups(self, [run])
        env.watchdog.disarm()

    async def check_loss_timing(self, history, period, dark):
        """LOF and LOM rise 2 to 3 nominal frames after OOF, checked at the resolution of the polls.

        Both bits and IF come through the same status path, so its delay
        cancels. One cycle is allowed each way for the timer's rounding.
        """
        for name, state, loss in (("LOF", "in_frame", "lof"), ("LOM", "in_multiframe", "lom")):
            left = [i for i, (_, status) in enumerate(history) if not getattr(status, state)]
            raised = [i for i, (_, status) in enumerate(history) if getattr(status, loss)]
            if not self.check(left and raised, f"{name}: no {state} loss or no {name} seen"):
                continue
            first_out, first_raised = left[0], raised[0]
            if not self.check(first_out > 0 and first_raised > first_out,
                              f"{name}: polling started too late or {name} rose before the state was lost"):
                continue
            last_in = history[first_out - 1][0]
            out_seen = history[first_out][0]
            last_clear = history[first_raised - 1][0]
            raised_seen = history[first_raised][0]
            self.logger.info(f"{name}: state lost between edges {last_in} and {out_seen}, {name} rose between "
                             f"{last_clear} and {raised_seen} (frame {period:.1f} cycles, lane dark at {dark})")
            self.check(out_seen >= dark + 64, f"{name}: state lost at edge {out_seen}, before 64 dark cycles")
            self.check(raised_seen >= last_in + 2 * period - 1,
                       f"{name} rose by edge {raised_seen}, less than 2 frames after edge {last_in}")
            self.check(last_clear <= out_seen + LOSS_TICKS * period + 1,
                       f"{name} still clear at edge {last_clear}, more than 3 frames after edge {out_seen}")


@pyuvm.test()
class S2NoSignal(ReviewTest):
    """A group enabled with every lane invalid raises LOF and LOM on all its slots."""

    seed = 7303

    async def body(self):
        env = self.env
        env.watchdog.arm(4000)
        await self.setup_dut()
        period = period_cycles(4)
        value = grp_cfg(1, 0, 2, 2, 4, 0x44)
        enabled = (await self.write_expect("GRP_CFG", value, 1, context="enable group 1 with no signal")).end_cycle
        slots = (2, 3)
        limit = math.ceil((LOSS_TICKS + 1) * period) + 200
        history = await self.poll_slots(
            slots, lambda h: all(h[s] and h[s][-1][1].lof and h[s][-1][1].lom for s in slots), limit)
        bound = enabled + LOSS_TICKS * period + CFG_SLACK
        for slot in slots:
            for name in ("lof", "lom"):
                seen = [edge for edge, status in history[slot] if getattr(status, name)]
                clear = [edge for edge, status in history[slot] if not getattr(status, name)]
                if not self.check(bool(seen), f"slot {slot}: {name.upper()} not raised within {limit} cycles"):
                    continue
                before = max([edge for edge in clear if edge < seen[0]], default=enabled)
                self.logger.info(f"slot {slot}: {name.upper()} rose between edges {before} and {seen[0]}, "
                                 f"{before - enabled} to {seen[0] - enabled} cycles after the enable")
                self.check(before <= bound, f"slot {slot}: {name.upper()} still clear at edge {before}, "
                                            f"more than 3 frames after the enable at {enabled}")
        irq = await env.apb.read_checked("IRQ_STATUS1")
        bits = sum(1 << (LOF + slot) | 1 << (LOM + slot) for slot in slots)
        self.check(irq & bits == bits, f"IRQ_STATUS1 reads 0x{irq:08x} for a group with no signal")
        await self.write_expect("GRP_CFG", value & ~1, 1, context="disable group 1")
        await self.wait_drained()
        env.watchdog.disarm()


# S3: DATA PATH RESET WITH LANE EVENTS
@pyuvm.test()
class S3ResetWithLaneEvents(ReviewTest):
    """rst_ni under traffic with marker bit errors: LANE_BITERR_CNT holds exactly the hits before the reset.

    Every marker from frame 4 on has one to three bit errors, except the
    four after each reset, where the lanes lock again. Each reset asserts in
    mid-period, away from the markers, so every error of a marker before it
    has been counted and none after it.
    """

    seed = 7304
    frames = 68
    resets = (22, 43)
    relock_frames = 5
    reset_after_marker = 90

    def plant_errors(self, run):
        errors = {}
        quiet = set()
        for frame in self.resets:
            quiet |= set(range(frame + 1, frame + self.relock_frames))
        frames = [f for f in range(4, self.frames - 2) if f not in quiet]
        bits = period_bits(run.setup.m)
        for plan in run.plans:
            errors[plan.physical] = {}
            for frame in frames:
                count = self.rng.randint(1, 3)
                positions = self.rng.sample(range(MARKER_BITS), count)
                plan.bit_errors.extend(frame * bits + position for position in positions)
                errors[plan.physical][frame] = count
        return errors

    async def read_biterr(self, run, errors, first, last, context):
        for plan in run.plans:
            expected = sum(count for frame, count in errors[plan.physical].items() if first <= frame <= last)
            value = await self.env.apb.read_checked("LANE_BITERR_CNT", plan.physical)
            self.check(value == expected, f"{context}: LANE_BITERR_CNT[{plan.physical}] reads {value}, "
                                          f"markers of frames {first} to {last} had {expected} bit errors")

    async def body(self):
        env = self.env
        setup = GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x5C)
        run = self.new_group(setup, frames=self.frames, max_skew=6)
        errors = self.plant_errors(run)
        bound = await self.bring_up([run])
        self.check(await self.wait_groups([run], bound), "group 0 did not start")

        counted = 0
        for frame in self.resets:
            marker_end = max(marker_cycle(plan, frame, MARKER_BITS - 1) for plan in run.plans)
            target = self.line_cycle(run, marker_end + self.reset_after_marker)
            if not self.check(self.cycle() < target - 8,
                              f"cycle {self.cycle()} is past the reset planned for cycle {target}"):
                return
            await self.until_cycle(target)
            pulse = await self.data_reset([run], self.rng.randint(16, 40), self.frames_compared)
            await self.read_biterr(run, errors, counted, frame, f"after the reset at edge {pulse.first_low}")
            counted = frame + 1
            self.check_quiet(pulse)
            self.check(await self.wait_groups([run], bound), f"group 0 did not align again after frame {frame}")
            self.check_quiet(pulse)

        last = max(errors[run.plans[0].physical])
        marker_end = max(marker_cycle(plan, last, MARKER_BITS - 1) for plan in run.plans)
        await self.until_cycle(self.line_cycle(run, marker_end) + 100)
        await self.read_biterr(run, errors, counted, last, "at the end")
        for plan in run.plans:
            loss = await env.apb.read_checked("LANE_LOSS_CNT", plan.physical)
            self.check(loss == 0, f"LANE_LOSS_CNT[{plan.physical}] reads {loss} after resets")
        irq2 = await env.apb.read_checked("IRQ_STATUS2")
        self.check(irq2 & 0xF == 0, f"IRQ_STATUS2 reads 0x{irq2:08x} after resets")
        await finish_groups(self, [run])
        env.watchdog.disarm()
