import math

import pyuvm
from cocotb.triggers import ClockCycles

from kpf_env.env import DRAIN_CYCLES
from kpf_env.regs import REGISTERS, SlotStatus, address_of, grp_cfg, in_map
from kpf_env.scenario import GroupSetup, period_cycles
from regs_bench import (
    RegisterBench,
    all_registers,
    counter_flops,
    finish_groups,
    fit_event_delay,
    reset_value,
)

UNMAPPED = (0x008, 0x00C, 0x038, 0x03C, 0x040, 0x0FC, 0x180, 0x1F0, 0x1FC, 0x380, 0x3FC,
            0x418, 0x41C, 0x4F8, 0x500, 0x7FC, 0x800, 0xFFC)
BAD_STROBES = (0x0, 0x1, 0x3, 0x7, 0x8, 0xB, 0xE)
GRP_CFG_FIELDS = 0xFFFF_07F7
LOF = 16
LOM = 24
DEC_ERR = 8
IRQ_SLACK = 8                    # enable write to data path, in cycles


class RegisterTest(RegisterBench):
    def irq_level(self, cycle):
        level = 0
        for change, value in self.env.irq.changes:
            if change > cycle:
                break
            level = value
        return level

    def irq_changes(self, first, last):
        return [(cycle, level) for cycle, level in self.env.irq.changes if first <= cycle <= last]

    def check_irq_step(self, end_cycle, level, what):
        """irq_o takes its new level one cycle after the register written at end_cycle."""
        before = self.irq_level(end_cycle + 1)
        after = self.irq_level(end_cycle + 2)
        self.check(before == 1 - level and after == level,
                   f"{what}: irq_o reads {before} then {after} in cycles {end_cycle + 1} and {end_cycle + 2} "
                   f"after the write ending at edge {end_cycle}, expected {1 - level} then {level}")

    async def poll_bits(self, name, bits, limit, index=0):
        """Read a register until all bits are set and return the edge of the first read that saw them."""
        start = self.cycle()
        while self.cycle() - start <= limit:
            transfer = await self.env.apb.transfer(address_of(name, index))
            if transfer.rdata & bits == bits:
                return transfer.setup_cycle + 1
        return None

    async def refuse(self, name, value, index=0, strobe=0xF, reason="", draining=0):
        """A write that must be refused: pslverr, and neither the register nor DRAINING change."""
        await self.write_expect(name, value, index, refused=True, strobe=strobe, context=reason)
        if (name, index) in self.expected_rw:
            seen = await self.env.apb.read_checked(name, index)
            expected = self.expected_rw[(name, index)]
            self.check(seen == expected, f"{reason}: {name}[{index}] reads 0x{seen:08x} after a refused write, "
                                         f"expected 0x{expected:08x}")
        now = await self.env.apb.read_checked("DRAINING")
        self.check(now & ~draining == 0, f"{reason}: DRAINING reads 0x{now:02x} after a refused write, "
                                         f"only 0x{draining:02x} may drain")


# RESET VALUES
@pyuvm.test()
class RegResetValues(RegisterTest):
    """Every register at its reset value, and DRAINING clears 256 cycles after the release."""

    seed = 7101

    async def body(self):
        env = self.env
        env.watchdog.arm(3000)
        released = await self.power_up()
        reads = []
        while True:
            transfer = await env.apb.transfer(address_of("DRAINING"))
            self.check(not transfer.slverr, "read of DRAINING completed with pslverr")
            reads.append((transfer.setup_cycle + 1, transfer.rdata))
            if transfer.rdata == 0 or self.cycle() > released + DRAIN_CYCLES + 64:
                break
        # The drain is counted from the internal release, which follows the
        # input by up to three edges, and reads sample one edge into the access.
        clear_first = released + DRAIN_CYCLES + 1
        clear_last = clear_first + 4
        for edge, value in reads:
            if edge < clear_first:
                self.check(value == 0xFF, f"DRAINING reads 0x{value:02x} at edge {edge}, "
                                          f"{edge - released} cycles after the release")
            elif edge > clear_last:
                self.check(value == 0, f"DRAINING reads 0x{value:02x} at edge {edge}, "
                                       f"{edge - released} cycles after the release")
            else:
                self.check(value in (0, 0xFF), f"DRAINING reads 0x{value:02x} at edge {edge}")
        cleared = [edge for edge, value in reads if value == 0]
        self.logger.info(f"DRAINING first read 0 at edge {cleared[:1]}, release at edge {released}")
        self.check(bool(cleared), "DRAINING never cleared")

        values = await self.read_many(all_registers())
        for (name, index), value in values.items():
            expected = 0 if name == "DRAINING" else reset_value(name)
            self.check(value == expected, f"{name}[{index}] reads 0x{value:08x} after reset, "
                                          f"expected 0x{expected:08x}")
        raised = [cycle for cycle, level in env.irq.changes if level]
        self.check(not raised, f"irq_o high in cycle {raised[:1]} after reset")
        env.watchdog.disarm()


# ACCESS TYPES
@pyuvm.test()
class RegAccessTypes(RegisterTest):
    """Read-only and counter writes are ignored without error, read-write fields hold their values."""

    seed = 7102

    async def body(self):
        env = self.env
        env.watchdog.arm(6000)
        await self.setup_dut()

        # read-only and counters
        targets = [("ID", 0), ("VERSION", 0), ("DRAINING", 0)]
        targets += [("GRP_STATUS", g) for g in (0, 3, 7)] + [("LANE_STATUS", lane) for lane in (0, 13, 31)]
        targets += [(name, slot) for name in ("SLOT_STATUS", "SLOT_OH", "SLOT_RSVD") for slot in (0, 7)]
        targets += [("GRP_SKEW_CNT", 0), ("GRP_DEC_ERR_CNT", 5), ("LANE_BITERR_CNT", 9), ("LANE_LOSS_CNT", 30),
                    ("SLOT_CRC_ERR_CNT", 2), ("PORT_ERR_BLK_CNT", 4), ("PORT_BLK_CNT", 6)]
        for name, index in targets:
            for value in (0xFFFF_FFFF, 0x5A5A_A5A5):
                await self.write_expect(name, value, index, context=f"{REGISTERS[name].access} write")
            expected = 0 if name == "DRAINING" else reset_value(name)
            seen = await env.apb.read_checked(name, index)
            self.check(seen == expected, f"{name}[{index}] reads 0x{seen:08x} after writes, "
                                         f"expected 0x{expected:08x}")
        await self.verify_rw("after writes to read-only registers")

        # read-write fields
        for name, values in (("MARKER_ERR_MAX", (0, 1, 64, 119, 120, 3)), ("UNLOCK_MISSES", (1, 8, 15, 4)),
                             ("DEC_LATENCY", (1, 2, 127, 128, self.dec_latency))):
            for value in values:
                await self.write_expect(name, value)
                seen = await env.apb.read_checked(name)
                self.check(seen == value, f"{name} reads {seen} after writing {value}")
        for index in range(3):
            name = f"IRQ_ENABLE{index}"
            for value in (0xFFFF_FFFF, self.rng.getrandbits(32), 1 << self.rng.randrange(32), 0):
                await self.write_expect(name, value)
                seen = await env.apb.read_checked(name)
                self.check(seen == value, f"{name} reads 0x{seen:08x} after writing 0x{value:08x}")
        for group in range(8):
            # With EN clear no field is checked, so out-of-range fields are stored too.
            for value in (self.rng.getrandbits(32) & GRP_CFG_FIELDS & ~1, GRP_CFG_FIELDS & ~1, 0):
                await self.write_expect("GRP_CFG", value, group)
                seen = await env.apb.read_checked("GRP_CFG", group)
                self.check(seen & GRP_CFG_FIELDS == value,
                           f"GRP_CFG[{group}] reads 0x{seen:08x} after writing 0x{value:08x}")
        await self.verify_rw("after read-write checks")
        draining = await env.apb.read_checked("DRAINING")
        self.check(draining == 0, f"DRAINING reads 0x{draining:02x} after writes with EN clear")
        env.watchdog.disarm()


# SLAVE ERRORS
@pyuvm.test()
class RegSlaveErrors(RegisterTest):
    """Every pslverr case of the register map, and a refused write changes nothing."""

    seed = 7103

    async def body(self):
        env = self.env
        env.watchdog.arm(8000)
        await self.setup_dut()

        # unmapped addresses
        for address in UNMAPPED:
            self.check(not in_map(address), f"0x{address:03x} is in the map")
            read = await env.apb.transfer(address)
            write = await env.apb.transfer(address, 0xFFFF_FFFF)
            self.check(read.slverr, f"read of unmapped 0x{address:03x} completed without pslverr")
            self.check(write.slverr, f"write to unmapped 0x{address:03x} completed without pslverr")
        await self.verify_rw("after unmapped accesses")
        for low in (1, 2, 3):
            for name in ("ID", "VERSION"):
                data, slverr = await env.apb.read_address(address_of(name) | low)
                self.check(not slverr and data == reset_value(name),
                           f"read of {name} at byte address +{low} gives 0x{data:08x}, pslverr {int(slverr)}")

        # strobes
        for strobe in BAD_STROBES:
            reason = f"strobe 0x{strobe:x}"
            await self.refuse("MARKER_ERR_MAX", 7, strobe=strobe, reason=reason)
            await self.refuse("IRQ_ENABLE1", 0xFFFF_FFFF, strobe=strobe, reason=reason)
            await self.refuse("GRP_CFG", grp_cfg(1, 0, 1, 6, 4, 0x11), 6, strobe=strobe, reason=reason)
            await self.refuse("GRP_CFG", grp_cfg(0, 0, 1, 6, 4, 0x11), 6, strobe=strobe, reason=reason)

        # global limits
        await self.refuse("MARKER_ERR_MAX", 121, reason="MARKER_ERR_MAX over 120")
        await self.refuse("MARKER_ERR_MAX", 127, reason="MARKER_ERR_MAX over 120")
        await self.refuse("UNLOCK_MISSES", 0, reason="UNLOCK_MISSES zero")
        for value in (0, 129, 200, 255):
            await self.refuse("DEC_LATENCY", value, reason=f"DEC_LATENCY {value}")

        # invalid enables
        await self.write_expect("GRP_CFG", grp_cfg(0, 0, 1, 0, 4, 0x21), 0)
        invalid = (
            ("BASE not a multiple of k", grp_cfg(1, 1, 1, 1, 4, 0x21)),
            ("BASE not a multiple of k", grp_cfg(1, 2, 1, 2, 4, 0x21)),
            ("BASE not a multiple of k", grp_cfg(1, 3, 1, 4, 4, 0x21)),
            ("past slice 7", grp_cfg(1, 0, 2, 7, 4, 0x21)),
            ("past slice 7", grp_cfg(1, 1, 3, 4, 4, 0x21)),
            ("past slice 7", grp_cfg(1, 3, 2, 0, 4, 0x21)),
            ("M below 4", grp_cfg(1, 0, 1, 0, 3, 0x21)),
            ("M below 4", grp_cfg(1, 0, 1, 0, 0, 0x21)),
            ("NPHY 0", grp_cfg(1, 0, 0, 0, 4, 0x21)),
            ("NPHY over 8", grp_cfg(1, 0, 9, 0, 4, 0x21)),
            ("NPHY over 8", grp_cfg(1, 0, 15, 0, 4, 0x21)),
        )
        for reason, value in invalid:
            await self.refuse("GRP_CFG", value, 0, reason=reason)

        # overlap with an enabled group
        first = grp_cfg(1, 0, 2, 0, 4, 0x21)
        await self.write_expect("GRP_CFG", first, 0, context="enable group 0 on slices 0 and 1")
        await self.refuse("GRP_CFG", grp_cfg(1, 0, 1, 1, 4, 0x22), 1, reason="overlap with enabled group 0")
        await self.refuse("GRP_CFG", grp_cfg(1, 1, 1, 0, 4, 0x23), 2, reason="overlap with enabled group 0")
        await self.refuse("GRP_CFG", grp_cfg(1, 3, 1, 0, 4, 0x24), 3, reason="overlap with enabled group 0")
        second = grp_cfg(1, 0, 1, 2, 5, 0x22)
        await self.write_expect("GRP_CFG", second, 1, context="enable group 1 on slice 2")
        await self.refuse("DEC_LATENCY", 20, reason="DEC_LATENCY with groups enabled")
        await self.refuse("GRP_CFG", first, 0, reason="same value to an enabled group")
        await self.refuse("GRP_CFG", grp_cfg(1, 0, 1, 0, 6, 0x25), 0, reason="new EN value to an enabled group")
        await self.verify_rw("after refused writes to enabled groups")

        # a disable keeps the other fields
        await self.write_expect("GRP_CFG", grp_cfg(0, 1, 3, 4, 9, 0x7E), 0, context="disable group 0")
        disabled = self.cycle()
        await self.refuse("GRP_CFG", grp_cfg(0, 0, 1, 0, 5, 0x26), 0, reason="EN clear to draining group 0",
                          draining=0x01)
        await self.refuse("GRP_CFG", first, 0, reason="EN set to draining group 0", draining=0x01)
        await self.refuse("GRP_CFG", grp_cfg(1, 0, 1, 1, 4, 0x27), 3, reason="overlap with draining group 0",
                          draining=0x01)
        await self.refuse("GRP_CFG", grp_cfg(1, 1, 1, 0, 4, 0x28), 4, reason="overlap with draining group 0",
                          draining=0x01)
        await self.refuse("DEC_LATENCY", 20, reason="DEC_LATENCY with a group enabled and one draining",
                          draining=0x01)
        await self.write_expect("GRP_CFG", second & ~1, 1, context="disable group 1")
        await self.refuse("DEC_LATENCY", 20, reason="DEC_LATENCY with groups draining", draining=0x03)
        await self.refuse("GRP_CFG", second, 1, reason="EN set to draining group 1", draining=0x03)
        still = await env.apb.read_checked("DRAINING")
        self.check(still & 1 and self.cycle() < disabled + DRAIN_CYCLES,
                   f"the drain ended before the draining cases were done (DRAINING 0x{still:02x}, "
                   f"{self.cycle() - disabled} cycles after the disable)")
        await self.verify_rw("after refused writes to draining groups")

        # after the drain
        await self.wait_drained()
        await self.write_expect("DEC_LATENCY", 20, context="DEC_LATENCY after the drain")
        await self.write_expect("DEC_LATENCY", self.dec_latency, context="DEC_LATENCY after the drain")
        third = grp_cfg(1, 0, 1, 1, 4, 0x27)
        await self.write_expect("GRP_CFG", third, 3, context="enable group 3 on a drained slice")
        await self.write_expect("GRP_CFG", third & ~1, 3, context="disable group 3")
        await self.wait_drained()
        await self.verify_rw("at the end")
        env.watchdog.disarm()


# WAIT STATES
@pyuvm.test()
class RegWaitStates(RegisterTest):
    """Back-to-back reads and writes, accepted and refused, each with exactly one wait state."""

    seed = 7104

    async def body(self):
        env = self.env
        env.watchdog.arm(4000)
        await self.setup_dut()
        enable = grp_cfg(1, 0, 1, 4, 4, 0x31)
        plan = [
            (address_of("ID"), None, 0xF, False, reset_value("ID")),
            (address_of("MARKER_ERR_MAX"), 9, 0xF, False, None),
            (address_of("MARKER_ERR_MAX"), None, 0xF, False, 9),
            (address_of("MARKER_ERR_MAX"), 121, 0xF, True, None),
            (address_of("MARKER_ERR_MAX"), 5, 0x3, True, None),
            (address_of("MARKER_ERR_MAX"), None, 0xF, False, 9),
            (0x500, None, 0xF, True, None),
            (0x500, 1, 0xF, True, None),
            (address_of("GRP_CFG", 2), enable, 0xF, False, None),
            (address_of("GRP_CFG", 2), enable, 0xF, True, None),
            (address_of("GRP_CFG", 2), None, 0xF, False, enable),
            (address_of("PORT_BLK_CNT", 4), None, 0xF, False, 0),
            (address_of("LANE_LOSS_CNT", 17), 3, 0xF, False, None),
            (address_of("IRQ_ENABLE2"), 0x8000_0001, 0xF, False, None),
            (address_of("IRQ_ENABLE2"), None, 0xF, False, 0x8000_0001),
            (address_of("IRQ_STATUS0"), 0xFFFF_FFFF, 0xF, False, None),
            (address_of("DEC_LATENCY"), 30, 0xF, True, None),
            (address_of("GRP_CFG", 2), enable & ~1, 0xF, False, None),
            (address_of("DRAINING"), None, 0xF, False, 0x04),
            (address_of("VERSION"), 0, 0xF, False, None),
            (address_of("VERSION"), None, 0xF, False, reset_value("VERSION")),
        ]
        seen = await self.burst([(address, value, strobe) for address, value, strobe, _, _ in plan])
        for index, ((address, value, strobe, slverr, rdata), transfer) in enumerate(zip(plan, seen)):
            kind = "read" if value is None else f"write of 0x{value:08x}"
            self.check(transfer.slverr == slverr,
                       f"transfer {index}, {kind} at 0x{address:03x}: pslverr {int(transfer.slverr)}")
            if rdata is not None:
                self.check(transfer.rdata == rdata,
                           f"transfer {index}, read at 0x{address:03x}: 0x{transfer.rdata:08x}, "
                           f"expected 0x{rdata:08x}")
            self.check(transfer.wait_states == 1, f"transfer {index} took {transfer.wait_states} wait states")
        for index, (before, after) in enumerate(zip(seen, seen[1:])):
            self.check(after.setup_cycle == before.end_cycle + 1,
                       f"transfer {index + 1} set up in cycle {after.setup_cycle}, "
                       f"the one before ended in {before.end_cycle}")
        checked = [setup for setup, _ in self.phases.transfers if setup >= seen[0].setup_cycle]
        self.check(len(checked) >= len(plan), f"the phase check saw {len(checked)} of {len(plan)} transfers")
        await self.wait_drained()
        env.watchdog.disarm()


# INTERRUPTS
@pyuvm.test()
class RegIrqW1C(RegisterTest):
    """W1C clears only the bits written, and irq_o follows status and enable one cycle later.

    A group enabled with its lanes idle raises LOF and LOM on its slot, which
    gives two status bits to work with.
    """

    seed = 7105

    async def raise_loss_bits(self, value):
        transfer = await self.write_expect("GRP_CFG", value, 0, context="enable group 0 with idle lanes")
        limit = 3 * period_cycles(4) + IRQ_SLACK + 64
        seen = await self.poll_bits("IRQ_STATUS1", 1 << LOF | 1 << LOM, limit)
        self.check(seen is not None, f"LOF and LOM of slot 0 not raised within {limit} cycles of the enable")
        return transfer.end_cycle

    async def body(self):
        env = self.env
        env.watchdog.arm(10000)
        await self.setup_dut()
        config = grp_cfg(1, 0, 1, 0, 4, 0x41)
        both = 1 << LOF | 1 << LOM
        await self.raise_loss_bits(config)
        self.check(not [c for c, level in env.irq.changes if level], "irq_o high with every enable clear")

        # enable follows
        transfer = await self.write_expect("IRQ_ENABLE1", 1 << LOF)
        await ClockCycles(env.dut.clk_i, 3)
        self.check_irq_step(transfer.end_cycle, 1, "IRQ_ENABLE1 set on a pending LOF")
        rose = transfer.end_cycle + 2

        # bits not written stay
        await self.write_expect("IRQ_STATUS1", 0)
        await self.write_expect("IRQ_STATUS1", 1 << (LOF + 1) | 1 << 3)
        status = await env.apb.read_checked("IRQ_STATUS1")
        self.check(status & 0xFFFF_FF00 == both, f"IRQ_STATUS1 reads 0x{status:08x} after W1C of clear bits")
        await self.write_expect("IRQ_STATUS1", 1 << LOM)
        status = await env.apb.read_checked("IRQ_STATUS1")
        self.check(status & 0xFFFF_FF00 == 1 << LOF, f"IRQ_STATUS1 reads 0x{status:08x} after clearing LOM")
        changes = self.irq_changes(rose + 1, self.cycle())
        self.check(not changes, f"irq_o changed at {changes} while LOF and its enable stayed set")

        # clear follows
        transfer = await self.write_expect("IRQ_STATUS1", 1 << LOF)
        await ClockCycles(env.dut.clk_i, 3)
        self.check_irq_step(transfer.end_cycle, 0, "W1C of LOF")
        await ClockCycles(env.dut.clk_i, math.ceil(2 * period_cycles(4)))
        status = await env.apb.read_checked("IRQ_STATUS1")
        slot = SlotStatus.decode(await env.apb.read_checked("SLOT_STATUS", 0))
        self.check(status & both == 0, f"IRQ_STATUS1 reads 0x{status:08x} with no new LOF or LOM event")
        self.check(slot.lof and slot.lom, f"slot 0 of a group with idle lanes reads {slot}")
        transfer = await self.write_expect("IRQ_ENABLE1", 0xFFFF_FFFF)
        await ClockCycles(env.dut.clk_i, 3)
        self.check(self.irq_level(transfer.end_cycle + 2) == 0, "irq_o high with every IRQ_STATUS1 bit clear")
        await self.write_expect("IRQ_ENABLE1", 0)

        # refused clear
        await self.write_expect("GRP_CFG", config & ~1, 0, context="disable group 0")
        await self.wait_drained()
        await self.raise_loss_bits(config)
        await self.refuse("IRQ_STATUS1", 0xFFFF_FFFF, strobe=0x7, reason="W1C with strobe 0x7")
        status = await env.apb.read_checked("IRQ_STATUS1")
        self.check(status & both == both, f"IRQ_STATUS1 reads 0x{status:08x} after a refused W1C")
        transfer = await self.write_expect("IRQ_ENABLE1", 1 << LOM)
        await ClockCycles(env.dut.clk_i, 3)
        self.check_irq_step(transfer.end_cycle, 1, "IRQ_ENABLE1 set on a pending LOM")
        transfer = await self.write_expect("IRQ_ENABLE1", 0)
        await ClockCycles(env.dut.clk_i, 3)
        self.check_irq_step(transfer.end_cycle, 0, "IRQ_ENABLE1 cleared on a pending LOM")
        await self.write_expect("IRQ_STATUS1", 0xFFFF_FFFF)
        status = await env.apb.read_checked("IRQ_STATUS1")
        self.check(status == 0, f"IRQ_STATUS1 reads 0x{status:08x} after W1C of every bit")

        await self.write_expect("GRP_CFG", config & ~1, 0, context="disable group 0")
        await self.wait_drained()
        env.watchdog.disarm()


# COUNTERS
class CounterTest(RegisterTest):
    frames_compared = 2
    frames = 40

    def make_run(self):
        return self.new_group(GroupSetup(index=0, kind=0, nphy=1, base=0, m=4, gid=0x51), frames=self.frames)

    async def start_group(self):
        run = self.make_run()
        self.runs = [run]
        bound = await self.bring_up([run])
        self.check(await self.wait_groups([run], bound), "group 0 did not start")
        return run


@pyuvm.test()
class RegClearOnRead(CounterTest):
    """PORT_BLK_CNT read back to back under traffic: the reads add up to the blocks on the port."""

    seed = 7106
    reads = 48

    async def body(self):
        env = self.env
        run = await self.start_group()
        reads = []
        for _ in range(self.reads):
            transfer = await env.apb.transfer(address_of("PORT_BLK_CNT", 0))
            self.check(not transfer.slverr, "read of PORT_BLK_CNT[0] completed with pslverr")
            reads.append((transfer.setup_cycle + 1, transfer.rdata))
        span = reads[-1][0] - reads[0][0]
        collisions = sum(1 for edge, _ in reads[1:] if self.outputs.blk.get(edge, 0) & 1)
        self.logger.info(f"{len(reads)} reads over {span} cycles, {collisions} with a block at the clearing edge")

        await finish_groups(self, [run])
        await self.write_expect("PORT_BLK_CNT", 0, 0, context="counter write")
        await self.write_expect("PORT_BLK_CNT", 0xFFFF_FFFF, 0, context="counter write")
        rest = await env.apb.read_checked("PORT_BLK_CNT", 0)
        again = await env.apb.read_checked("PORT_BLK_CNT", 0)
        total = sum(value for _, value in reads) + rest
        seen = env.blocks.blocks[0]
        self.check(total == seen, f"PORT_BLK_CNT[0] reads add up to {total}, {seen} blocks left port 0")
        self.check(rest > 0, "the counter writes cleared PORT_BLK_CNT[0]")
        self.check(again == 0, f"PORT_BLK_CNT[0] reads {again} straight after a read with the group stopped")
        errors = await env.apb.read_checked("PORT_ERR_BLK_CNT", 0)
        self.check(errors == 0, f"PORT_ERR_BLK_CNT[0] reads {errors}")

        # one fixed delay from block to count must explain every read
        delays = fit_event_delay(reads, self.outputs.block_cycles(0))
        self.logger.info(f"reads match blocks counted {delays} edges after they left the port")
        self.check(bool(delays), "no fixed delay from block to count explains the reads")
        env.watchdog.disarm()


@pyuvm.test()
class RegDecErrCollisions(CounterTest):
    """Decoder errors in nearly every cycle: counter reads add up, and W1C never clears a bit being set.

    The decoder drops every payload word, so each lane word with payload is
    a decoder error. Only the marker-only words, once a period, carry none.
    """

    seed = 7107
    dec_latency = 24
    reads = 24
    clears = 8
    tag_lanes = (0,)

    async def body(self):
        env = self.env
        run = self.make_run()
        self.runs = [run]
        env.watchdog.arm(9000)
        await self.setup_dut()
        config = await self.enable(run)
        self.start_line([run])
        model = self.scenario.decoder_model
        model.drop_probability = 1.0
        home = 1 << run.setup.base
        released = await env.poll_group(0, lambda status: status.phys_released & home, 3000)
        self.check(released is not None, "PHY of group 0 never released words to the decoder")
        await ClockCycles(env.dut.clk_i, self.dec_latency + 16)

        transfer = await self.write_expect("IRQ_ENABLE1", 1 << DEC_ERR)
        await ClockCycles(env.dut.clk_i, 3)
        self.check_irq_step(transfer.end_cycle, 1, "IRQ_ENABLE1 set on a pending decoder error")
        rose = transfer.end_cycle + 2

        reads = []
        period = period_cycles(run.setup.m)
        clears = []
        for number in range(self.clears):
            for _ in range(self.reads // self.clears):
                transfer = await env.apb.transfer(address_of("GRP_DEC_ERR_CNT", 0))
                reads.append((transfer.setup_cycle + 1, transfer.rdata))
            # Clear in mid-period, far from the marker-only words, so that
            # an error is counted at the clearing edge.
            tags = self.outputs.tags[0]
            self.check(bool(tags), "no marker tag seen on logical lane 0")
            if not tags:
                break
            gapless = tags[-1] + self.dec_latency + math.ceil(period / 2) - 8 + self.rng.randrange(16)
            while gapless - 3 < self.cycle():
                gapless += math.ceil(period)
            await self.until_cycle(gapless - 3)
            transfer = await self.write_expect("IRQ_STATUS1", 1 << DEC_ERR, context="W1C against an event")
            clears.append(transfer.end_cycle)
        hold_end = self.cycle()
        self.logger.info(f"W1C writes against decoder errors ended at edges {clears}")
        changes = self.irq_changes(rose + 1, hold_end)
        self.check(not changes, f"irq_o changed at {changes[:4]} while decoder errors kept coming, "
                                f"W1C writes ended at edges {clears}")

        model.drop_probability = 0.0
        await ClockCycles(env.dut.clk_i, self.dec_latency + 64)
        transfer = await env.apb.transfer(address_of("GRP_DEC_ERR_CNT", 0))
        reads.append((transfer.setup_cycle + 1, transfer.rdata))
        quiet = await env.apb.read_checked("GRP_DEC_ERR_CNT", 0)
        total = sum(value for _, value in reads)
        expected = int(model.dec_error_count(range(4)))
        self.logger.info(f"{expected} decoder errors over {len(reads)} reads")
        self.check(total == expected, f"GRP_DEC_ERR_CNT[0] reads add up to {total}, the decoder dropped "
                                      f"{expected} payload words")
        self.check(quiet == 0, f"GRP_DEC_ERR_CNT[0] reads {quiet} with no drops")

        transfer = await self.write_expect("IRQ_STATUS1", 1 << DEC_ERR, context="W1C with no event")
        await ClockCycles(env.dut.clk_i, 3)
        self.check_irq_step(transfer.end_cycle, 0, "W1C of the decoder error with no event")
        status = await env.apb.read_checked("IRQ_STATUS1")
        self.check(not status >> DEC_ERR & 1, f"IRQ_STATUS1 reads 0x{status:08x} after the errors stopped")
        await self.write_expect("IRQ_ENABLE1", 0)
        await self.write_expect("GRP_CFG", config & ~1, 0, context="disable group 0")
        await self.wait_drained()
        env.watchdog.disarm()


@pyuvm.test()
class RegCounterSaturation(CounterTest):
    """A block counter set near the top holds at 32'hFFFF_FFFF."""

    seed = 7108

    def counter_handles(self):
        # The counter flops are written by path, because 32 bits cannot be
        # reached by events in simulation. Which port each one counts is
        # confirmed by reads below.
        handles = []
        for port in range(8):
            handle = counter_flops(self.env.dut, "g_slot_counter", port, "u_blk")
            found = handle is not None and len(handle) == 32
            self.check(found, f"no 32-bit block counter of port {port} under g_slot_counter[{port}]")
            handles.append(handle if found else None)
        return handles

    async def body(self):
        env = self.env
        env.watchdog.arm(9000)
        await self.setup_dut()
        handles = self.counter_handles()
        if None in handles:
            return
        for port, handle in enumerate(handles):
            value = 0x1000_0000 + 0x111 * port
            await self.until_cycle(self.cycle() + 1)
            handle.value = value
            seen = await env.apb.read_checked("PORT_BLK_CNT", port)
            again = await env.apb.read_checked("PORT_BLK_CNT", port)
            self.check(seen == value and again == 0,
                       f"PORT_BLK_CNT[{port}] reads 0x{seen:08x} then 0x{again:08x} after 0x{value:08x} "
                       f"was placed in the counter")
        run = self.make_run()
        self.runs = [run]
        bound = await self.bring_up([run])
        self.check(await self.wait_groups([run], bound), "group 0 did not start")

        await self.until_cycle(self.cycle() + 1)
        placed = self.cycle()
        handles[0].value = 0xFFFF_FFF0
        await ClockCycles(env.dut.clk_i, 100)
        transfer = await env.apb.transfer(address_of("PORT_BLK_CNT", 0))
        blocks = self.outputs.blocks(0, range(placed + 1, transfer.setup_cycle + 1))
        self.check(blocks > 16, f"only {blocks} blocks after the counter was set")
        self.check(transfer.rdata == 0xFFFF_FFFF, f"PORT_BLK_CNT[0] reads 0x{transfer.rdata:08x} after "
                                                  f"{blocks} blocks from 0xFFFFFFF0")
        after = await env.apb.transfer(address_of("PORT_BLK_CNT", 0))
        span = after.setup_cycle - transfer.setup_cycle
        self.check(0 < after.rdata <= span + 1,
                   f"PORT_BLK_CNT[0] reads {after.rdata} {span} cycles after the saturated read")
        await finish_groups(self, [run])
        env.watchdog.disarm()
