import math
import random
import re
import time
from dataclasses import dataclass
from pathlib import Path

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from kpf_env.apb import ApbAgent
from kpf_env.base_test import mixed_seed, run_seed
from kpf_env.monitors import IrqMonitor
from kpf_env.report import ErrorLog
from kpf_env.signals import CLOCK_PERIOD_PS, timebase
from kpf_env.watchdog import CycleWatchdog

HEADER = Path(__file__).resolve().parents[2] / "sw" / "kpf_tx_framer_regs.h"
DRAIN_CYCLES = 256
START_DELAY = 32
GROUPS = 8
SLOTS = 8
LANES = 32
EDGE_GUARD_PS = 40
ALL_LANES = (1 << LANES) - 1
KIND_K = {0: 1, 1: 2, 2: 4, 3: 8}
BAD_STROBES = (0x0, 0x1, 0x3, 0x7, 0x8, 0xB, 0xE)
UNMAPPED = (0x008, 0x00C, 0x010, 0x014, 0x018, 0x028, 0x02C, 0x030, 0x034, 0x038, 0x0FC, 0x180, 0x184,
            0x1FC, 0x200, 0x27C, 0x280, 0x300, 0x3FC, 0x418, 0x41C, 0x4F8, 0x4FC, 0x500, 0x504, 0x7FC,
            0x800, 0x820, 0x904, 0xC1C, 0xFFC)

# IRQ_STATUS BITS
MISMATCH = 8
SLIP = 16


# REGISTER MAP
@dataclass(frozen=True)
class TxRegister:
    name: str
    address: int
    access: str
    reset: int
    mask: int                        # bits that can read as one
    stride: int = 0
    count: int = 1

    def at(self, index=0):
        if not 0 <= index < self.count:
            raise IndexError(f"{self.name}[{index}] is outside the map")
        return self.address + index * self.stride


TX_REGISTERS = {
    register.name: register
    for register in (
        TxRegister("ID", 0x000, "RO", 0x4B50_4654, 0xFFFF_FFFF),
        TxRegister("VERSION", 0x004, "RO", 0x0001_0000, 0xFFFF_FFFF),
        TxRegister("DRAINING", 0x01C, "RO", 0xFF, 0xFF),
        TxRegister("IRQ_STATUS", 0x020, "W1C", 0, 0x00FF_FFFF),
        TxRegister("IRQ_ENABLE", 0x024, "RW", 0, 0x00FF_FFFF),
        TxRegister("GRP_CFG", 0x100, "RW", 0, 0xFFFF_07F7, 16, GROUPS),
        TxRegister("GRP_STATUS", 0x104, "RO", 0, 0x3, 16, GROUPS),
        TxRegister("GRP_MISMATCH_CNT", 0x108, "RC", 0, 0xFFFF_FFFF, 16, GROUPS),
        TxRegister("GRP_SLIP_CNT", 0x10C, "RC", 0, 0xFFFF_FFFF, 16, GROUPS),
        TxRegister("SLOT_STATUS", 0x400, "RO", 0, 0xFF73, 32, SLOTS),
        TxRegister("SLOT_MID", 0x404, "RW", 0, 0x1FF, 32, SLOTS),
        TxRegister("SLOT_DIAG", 0x408, "RW", 0, 0xFFFF_FFFF, 32, SLOTS),
        TxRegister("SLOT_BLK_CNT", 0x40C, "RC", 0, 0xFFFF_FFFF, 32, SLOTS),
        TxRegister("SLOT_OH_CNT", 0x410, "RC", 0, 0xFFFF_FFFF, 32, SLOTS),
        TxRegister("SLOT_UNDERRUN_CNT", 0x414, "RC", 0, 0xFFFF_FFFF, 32, SLOTS),
    )
}


def tx_address(name, index=0):
    return TX_REGISTERS[name].at(index)


def tx_in_map(address):
    word = address & 0xFFC
    return any(word == register.at(index) for register in TX_REGISTERS.values() for index in range(register.count))


def tx_all_registers():
    return [(register.name, index) for register in TX_REGISTERS.values() for index in range(register.count)]


def tx_rw_registers():
    return [(register.name, index) for register in TX_REGISTERS.values() if register.access == "RW"
            for index in range(register.count)]


def tx_grp_cfg(enable, kind, nphy, base, m, gid):
    return (int(enable) & 1 | (kind & 3) << 1 | (nphy & 0xF) << 4 | (base & 7) << 8 | (m & 0xFF) << 16
            | (gid & 0xFF) << 24)


@dataclass(frozen=True)
class TxGroupConfig:
    enable: bool
    kind: int
    nphy: int
    base: int
    m: int
    gid: int

    @classmethod
    def decode(cls, value):
        return cls(bool(value & 1), value >> 1 & 3, value >> 4 & 0xF, value >> 8 & 7, value >> 16 & 0xFF,
                   value >> 24 & 0xFF)

    @property
    def k(self):
        return KIND_K[self.kind]

    @property
    def instances(self):
        return self.k * self.nphy

    @property
    def lanes_per_phy(self):
        return 4 * self.k

    def slices(self):
        return set(range(self.base, min(self.base + self.instances, SLOTS)))

    def home_slice(self, phy):
        return self.base + phy * self.k

    def lane_zero(self, phy):
        return 4 * self.home_slice(phy)

    def phy_lanes(self, phy):
        first = self.lane_zero(phy)
        return range(first, first + self.lanes_per_phy)


class TxRegisterModel:
    """Read-write values and drains as the accepted writes leave them.

    A group drains in the 256 cycles after the edge of the disabling write,
    so a GRP_CFG write that ends at the edge closing the last of them is
    still refused. A read returns the value of its first access cycle.
    """

    def __init__(self):
        self.reset()

    def reset(self, release=None):
        """Reset values, with every group draining for 256 cycles once the internal reset is removed.

        release is the first edge that samples preset_ni high. The internal
        reset is removed just after the third such edge, release + 2.
        """
        self.values = {key: TX_REGISTERS[key[0]].reset for key in tx_rw_registers()}
        self.drain_end = [None if release is None else release + 2 + DRAIN_CYCLES] * GROUPS
        self.drained_config = [None] * GROUPS

    def config(self, group):
        return TxGroupConfig.decode(self.values[("GRP_CFG", group)])

    def enabled(self, group):
        return self.config(group).enable

    def draining(self, group, cycle):
        end = self.drain_end[group]
        return end is not None and cycle <= end

    def refusal(self, name, index, value, strobe, edge):
        """Reason a write ending at this edge is refused, or None."""
        if strobe != 0xF:
            return "write strobes"
        if name != "GRP_CFG":
            return None
        group = index
        new = TxGroupConfig.decode(value)
        if self.draining(group, edge):
            return "GRP_CFG of a draining group"
        if self.enabled(group):
            return None if not new.enable else "EN set on an enabled group"
        if not new.enable:
            return None
        if not 1 <= new.nphy <= 8:
            return "NPHY out of range"
        if new.base % new.k:
            return "BASE not a multiple of k"
        if new.base + new.instances > SLOTS:
            return "past slice 7"
        if new.m < 4:
            return "M below 4"
        for other in range(GROUPS):
            if other == group:
                continue
            if self.enabled(other) and new.slices() & self.config(other).slices():
                return f"overlap with enabled group {other}"
            kept = self.drained_config[other]
            if self.draining(other, edge) and kept is not None and new.slices() & kept.slices():
                return f"overlap with draining group {other}"
        return None

    def accept(self, name, index, value, edge):
        register = TX_REGISTERS[name]
        if register.access != "RW":
            return
        if name == "GRP_CFG" and self.enabled(index):
            if not value & 1:
                self.drained_config[index] = self.config(index)
                self.values[(name, index)] &= ~1
                self.drain_end[index] = edge + DRAIN_CYCLES
            return
        self.values[(name, index)] = value & register.mask


# HEADER
def header_defines(path):
    """Object-like and one-argument defines of a C header, as {name: text}."""
    defines = {}
    pattern = re.compile(r"^\s*#\s*define\s+(\w+)(\(\w+\))?\s+(.+?)\s*(/\*.*)?$")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            defines[match.group(1)] = match.group(3)
    return defines


def c_number(text):
    text = text.strip().strip("()")
    match = re.fullmatch(r"(0[xX][0-9A-Fa-f_]+|\d+)[uUlL]*", text)
    return int(match.group(1), 0) if match else None


def c_offset(text, index):
    """Value of an offset define, with its argument replaced by index."""
    expression = re.sub(r"(0[xX][0-9A-Fa-f]+|\d+)[uUlL]+", r"\1", text)
    expression = re.sub(r"\(\s*\w\s*\)", f"({index})", expression)
    expression = re.sub(r"\b[a-z]\b", str(index), expression)
    if not re.fullmatch(r"[0-9a-fA-FxX+*()\s]+", expression):
        return None
    return eval(expression, {"__builtins__": {}})


# TIMING
def rising_edge_after(time_ps):
    """Cycle number of the first rising edge after a time.

    Falling edge n is at n periods and rising edge n half a period later, so
    an input driven at falling edge n is sampled at rising edge n.
    """
    return math.floor(time_ps / CLOCK_PERIOD_PS - 0.5) + 1


def random_phase(rng):
    """Picoseconds after a falling edge, clear of both clock edges."""
    half = CLOCK_PERIOD_PS // 2
    while True:
        offset = rng.randint(EDGE_GUARD_PS, CLOCK_PERIOD_PS - EDGE_GUARD_PS)
        if abs(offset - half) > EDGE_GUARD_PS:
            return offset


# ENVIRONMENT
class TxRegisterEnv(pyuvm.uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        self.apb = ApbAgent("apb", self)
        self.irq = IrqMonitor("irq", self)
        self.watchdog = CycleWatchdog("watchdog", self)

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.preset_ni.value = 0
        dut.blk_valid_i.value = 0
        dut.blk_data_i.value = 0
        dut.lane_ready_i.value = 0
        self.clock = None

    def cycle(self):
        return timebase().cycle()


class TxRegisterBench(pyuvm.uvm_test):
    """Clock, resets, APB and lane readies for the transmitter, with a register model of the specification."""

    seed = 1
    watchdog_cycles = 20000

    def build_phase(self):
        self.env = TxRegisterEnv("env", self)
        self.checks = ErrorLog(keep=40)
        self.own_seed = self.seed
        self.seed = mixed_seed(self.own_seed, run_seed())
        self.rng = random.Random(self.seed)
        self.model = TxRegisterModel()

    async def run_phase(self):
        self.raise_objection()
        self.logger.info(f"{type(self).__name__} draws from seed {self.seed}")
        started = time.time()
        self.env.watchdog.arm(self.watchdog_cycles)
        try:
            await self.body()
        finally:
            self.env.watchdog.disarm()
            self.logger.info(f"{type(self).__name__}: {time.time() - started:.1f} s of wall time")
            self.drop_objection()

    def check(self, condition, message):
        if not condition:
            self.checks(message)
        return condition

    def check_phase(self):
        self.checks.dump(self.logger, "test checks")
        assert not self.checks, f"{len(self.checks)} failed test checks"

    # TIME
    def cycle(self):
        return self.env.cycle()

    async def until_cycle(self, cycle):
        """Wait for the falling edge of the given cycle, or the next one when it has passed."""
        await FallingEdge(self.env.dut.clk_i)
        while self.cycle() < cycle:
            await FallingEdge(self.env.dut.clk_i)

    async def cycles(self, count):
        await ClockCycles(self.env.dut.clk_i, count)

    # RESETS
    async def power_up(self, low_cycles=8):
        """Both resets low before the first edge, released together at a random phase."""
        env = self.env
        dut = env.dut
        env.irq.active = False
        dut.rst_ni.value = 0
        dut.preset_ni.value = 0
        if env.clock is None:
            dut.clk_i.value = 0
            await Timer(CLOCK_PERIOD_PS, "ps")
            env.clock = Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps")
            env.clock.start(start_high=False)
        await ClockCycles(dut.clk_i, low_cycles)
        await FallingEdge(dut.clk_i)
        await Timer(random_phase(self.rng), "ps")
        dut.rst_ni.value = 1
        dut.preset_ni.value = 1
        released = rising_edge_after(get_sim_time("ps"))
        self.model.reset(released)
        await self.until_cycle(released + 3)
        env.irq.active = True
        return released

    async def register_reset(self, low_cycles):
        """preset_ni low and high again, each at a random phase, and return the first edge that samples it high."""
        dut = self.env.dut
        await FallingEdge(dut.clk_i)
        await Timer(random_phase(self.rng), "ps")
        dut.preset_ni.value = 0
        await self.cycles(low_cycles)
        await FallingEdge(dut.clk_i)
        await Timer(random_phase(self.rng), "ps")
        dut.preset_ni.value = 1
        released = rising_edge_after(get_sim_time("ps"))
        self.model.reset(released)
        await self.until_cycle(released + 3)
        return released

    async def draining_reads(self, first, last):
        """DRAINING read back to back from the falling edge of cycle first, as (end edge, value)."""
        await self.until_cycle(first)
        reads = []
        while self.cycle() < last:
            transfer = await self.transfer(tx_address("DRAINING"))
            reads.append((transfer.end_cycle, transfer.rdata))
        return reads

    def check_draining_reads(self, reads, context):
        for edge, value in reads:
            expected = sum(1 << group for group in range(GROUPS) if self.model.draining(group, edge - 1))
            self.check(value == expected, f"{context}: DRAINING reads 0x{value:02x} in the read ending at edge "
                                          f"{edge}, expected 0x{expected:02x}")

    # LANES
    def set_lane_ready(self, value):
        """Drive lane_ready_i from the current falling edge on."""
        self.env.dut.lane_ready_i.value = value & ALL_LANES

    # REGISTERS
    async def transfer(self, address, value=None, strobe=0xF):
        return await self.env.apb.transfer(address, value, strobe)

    async def read(self, name, index=0):
        transfer = await self.transfer(tx_address(name, index))
        self.check(not transfer.slverr, f"read of {name}[{index}] completed with pslverr")
        return transfer.rdata

    async def read_many(self, registers):
        return {key: await self.read(*key) for key in registers}

    async def write(self, name, value, index=0, strobe=0xF, address=None, context=""):
        """Write a register, check pslverr against the model and track what it keeps."""
        transfer = await self.transfer(tx_address(name, index) if address is None else address, value, strobe)
        self.judge_write(name, index, value, strobe, transfer, context)
        return transfer

    async def write_at(self, edge, name, value, index=0, strobe=0xF, context=""):
        """Write with the access phase ending at the given edge."""
        await self.until_cycle(edge - 3)
        transfer = await self.transfer(tx_address(name, index), value, strobe)
        self.check(transfer.end_cycle == edge, f"{context}: write ended at edge {transfer.end_cycle}, "
                                               f"planned for {edge}")
        self.judge_write(name, index, value, strobe, transfer, context)
        return transfer

    def judge_write(self, name, index, value, strobe, transfer, context):
        reason = self.model.refusal(name, index, value, strobe, transfer.end_cycle)
        what = f"{context}: " if context else ""
        if reason is None:
            self.check(not transfer.slverr, f"{what}write of 0x{value:08x} to {name}[{index}] at edge "
                                            f"{transfer.end_cycle} was refused")
            if not transfer.slverr:
                self.model.accept(name, index, value, transfer.end_cycle)
        else:
            self.check(transfer.slverr, f"{what}write of 0x{value:08x} to {name}[{index}] with strobe "
                                        f"0x{strobe:x} at edge {transfer.end_cycle} completed without pslverr, "
                                        f"expected refused for {reason}")

    async def verify_rw(self, context):
        """Every read-write register holds what the accepted writes left in it."""
        for key in tx_rw_registers():
            value = await self.read(*key)
            expected = self.model.values[key]
            self.check(value == expected, f"{context}: {key[0]}[{key[1]}] reads 0x{value:08x}, "
                                          f"expected 0x{expected:08x}")

    async def check_draining(self, context):
        transfer = await self.transfer(tx_address("DRAINING"))
        self.check_draining_reads([(transfer.end_cycle, transfer.rdata)], context)

    async def wait_drained(self, limit=DRAIN_CYCLES + 64):
        start = self.cycle()
        while True:
            value = await self.read("DRAINING")
            if value == 0:
                return self.cycle() - start
            if not self.check(self.cycle() - start <= limit, f"DRAINING still 0x{value:02x} after {limit} cycles"):
                return None

    async def poll(self, name, index, predicate, limit):
        """Read a register until predicate holds and return the transfer, or None."""
        start = self.cycle()
        while self.cycle() - start <= limit:
            transfer = await self.transfer(tx_address(name, index))
            if predicate(transfer.rdata):
                return transfer
        return None

    # GROUPS
    async def enable(self, group, config, context=""):
        value = config if isinstance(config, int) else tx_grp_cfg(1, config.kind, config.nphy, config.base,
                                                                  config.m, config.gid)
        transfer = await self.write("GRP_CFG", value, group, context=context or f"enable group {group}")
        return transfer

    async def disable(self, group, context=""):
        value = self.model.values[("GRP_CFG", group)] & ~1
        return await self.write("GRP_CFG", value, group, context=context or f"disable group {group}")

    async def wait_running(self, group, limit=START_DELAY + 200):
        seen = await self.poll("GRP_STATUS", group, lambda value: value & 1, limit)
        self.check(seen is not None, f"group {group} not running within {limit} cycles")
        return seen

    # INTERRUPTS
    def irq_level(self, cycle):
        level = 0
        for change, value in self.env.irq.changes:
            if change > cycle:
                break
            level = value
        return level

    def check_irq_step(self, end_cycle, level, what):
        """irq_o takes its new level one cycle after the register written at end_cycle."""
        before = self.irq_level(end_cycle + 1)
        after = self.irq_level(end_cycle + 2)
        self.check(before == 1 - level and after == level,
                   f"{what}: irq_o reads {before} then {after} in cycles {end_cycle + 1} and {end_cycle + 2} "
                   f"after the write ending at edge {end_cycle}, expected {1 - level} then {level}")


# RESET VALUES
@pyuvm.test()
class TxRegResetValues(TxRegisterBench):
    """Every register at its reset value after power-up and after two register resets, and DRAINING across its end."""

    seed = 8101

    async def body(self):
        released = await self.power_up()
        for number in range(3):
            if number:
                await self.write("IRQ_ENABLE", 0x00A5_5A5A)
                await self.write("SLOT_DIAG", 0xFFFF_FFFF, number)
                await self.write("GRP_CFG", tx_grp_cfg(1, 0, 1, number, 4, 0x70), number)
                released = await self.register_reset(self.rng.randint(2, 20))
            draining = await self.transfer(tx_address("DRAINING"))
            self.check(draining.rdata == 0xFF, f"DRAINING reads 0x{draining.rdata:02x} in the read ending at edge "
                                               f"{draining.end_cycle}, the reset released at {released}")

            # drain end, read at every edge over the three passes
            reads = await self.draining_reads(released + DRAIN_CYCLES - 10 + number, released + DRAIN_CYCLES + 12)
            self.logger.info(f"DRAINING after the release at edge {released}: {reads}")
            self.check_draining_reads(reads, f"pass {number}")

            after = await self.read_many(tx_all_registers())
            for (name, index), value in after.items():
                expected = 0 if name == "DRAINING" else TX_REGISTERS[name].reset
                self.check(value == expected, f"pass {number}: {name}[{index}] reads 0x{value:08x} after the drain, "
                                              f"expected 0x{expected:08x}")
        for low in (1, 2, 3):
            for name in ("ID", "VERSION"):
                transfer = await self.transfer(tx_address(name) | low)
                self.check(not transfer.slverr and transfer.rdata == TX_REGISTERS[name].reset,
                           f"read of {name} at byte address +{low} gives 0x{transfer.rdata:08x}, "
                           f"pslverr {int(transfer.slverr)}")
        raised = [cycle for cycle, level in self.env.irq.changes if level]
        self.check(not raised, f"irq_o high in cycle {raised[:1]} after reset")


@pyuvm.test()
class TxRegIdentity(TxRegisterBench):
    """ID and VERSION equal the specification and the software header, and so do the header's offsets."""

    seed = 8102

    async def body(self):
        await self.power_up()
        identity = {name: await self.read(name) for name in ("ID", "VERSION")}
        for name, value in identity.items():
            expected = TX_REGISTERS[name].reset
            self.check(value == expected, f"{name} reads 0x{value:08x}, the specification gives 0x{expected:08x}")

        if not self.check(HEADER.is_file(), f"the software header {HEADER.name} does not exist"):
            return
        defines = header_defines(HEADER)
        for name in ("ID", "VERSION"):
            found = {key: text for key, text in defines.items() if key.endswith(f"_{name}_VALUE")}
            if not self.check(len(found) == 1, f"header defines {sorted(found)} for the {name} value, "
                                               f"exactly one expected"):
                continue
            key, text = next(iter(found.items()))
            value = c_number(text)
            if not self.check(value is not None, f"header value {key} = {text} does not parse"):
                continue
            expected = TX_REGISTERS[name].reset
            self.check(value == expected, f"header gives {key} = 0x{value:08x}, the specification 0x{expected:08x}")
            self.check(value == identity[name], f"header gives {key} = 0x{value:08x}, the design reads "
                                                f"0x{identity[name]:08x}")

        # Offsets are compared for every register the header names.
        matched = []
        for register in TX_REGISTERS.values():
            found = [key for key in defines if re.fullmatch(rf"KPF_(TX_)?{register.name}", key)]
            if not found:
                continue
            text = defines[found[0]]
            for index in {0, register.count - 1}:
                offset = c_offset(text, index)
                if not self.check(offset is not None, f"header offset {found[0]} = {text} does not parse"):
                    break
                self.check(offset == register.at(index),
                           f"header gives {found[0]}({index}) = 0x{offset:03x}, the specification "
                           f"0x{register.at(index):03x}")
            matched.append(register.name)
        missing = sorted(set(TX_REGISTERS) - set(matched))
        self.logger.info(f"header offsets compared for {matched}, not named as in the specification {missing}")


# ACCESS TYPES
@pyuvm.test()
class TxRegAccessTypes(TxRegisterBench):
    """Read-only and counter writes are ignored without error, read-write fields keep what they can hold."""

    seed = 8103

    async def body(self):
        await self.power_up()
        await self.wait_drained()

        # read-only and counters
        for name, register in TX_REGISTERS.items():
            if register.access in ("RW", "W1C"):
                continue
            for index in sorted({0, register.count // 2, register.count - 1}):
                for value in (0xFFFF_FFFF, 0x5A5A_A5A5, 0):
                    await self.write(name, value, index, context=f"{register.access} write")
                expected = 0 if name == "DRAINING" else register.reset
                seen = await self.read(name, index)
                self.check(seen == expected, f"{name}[{index}] reads 0x{seen:08x} after writes, "
                                             f"expected 0x{expected:08x}")
        await self.write("IRQ_STATUS", 0xFFFF_FFFF, context="W1C with no bit set")
        seen = await self.read("IRQ_STATUS")
        self.check(seen == 0, f"IRQ_STATUS reads 0x{seen:08x} after a W1C of every bit")
        await self.verify_rw("after writes to read-only registers")

        # read-write fields
        patterns = (0xFFFF_FFFF, 0x5555_5555, 0xAAAA_AAAA, 0)
        for value in patterns + (self.rng.getrandbits(32), 1 << 23, 1 << 24, 0xFF00_0000):
            await self.write("IRQ_ENABLE", value)
            seen = await self.read("IRQ_ENABLE")
            self.check(seen == value & 0x00FF_FFFF, f"IRQ_ENABLE reads 0x{seen:08x} after writing 0x{value:08x}, "
                                                    f"bits 31:24 read zero")
        for group in range(GROUPS):
            # With EN clear no field is checked, so out-of-range fields are stored too.
            for value in (0xFFFF_FFFE, self.rng.getrandbits(32) & ~1, 0x0000_F808, 0):
                await self.write("GRP_CFG", value, group)
                seen = await self.read("GRP_CFG", group)
                self.check(seen == value & 0xFFFF_07F6, f"GRP_CFG[{group}] reads 0x{seen:08x} after writing "
                                                        f"0x{value:08x}")
        for slot in range(SLOTS):
            for value in patterns + (self.rng.getrandbits(32), 0xFFFF_FE00):
                await self.write("SLOT_MID", value, slot)
                seen = await self.read("SLOT_MID", slot)
                self.check(seen == value & 0x1FF, f"SLOT_MID[{slot}] reads 0x{seen:08x} after writing 0x{value:08x}")
                await self.write("SLOT_DIAG", value ^ 0x1234_5678, slot)
                seen = await self.read("SLOT_DIAG", slot)
                self.check(seen == value ^ 0x1234_5678, f"SLOT_DIAG[{slot}] reads 0x{seen:08x} after writing "
                                                        f"0x{value ^ 0x1234_5678:08x}")

        # address bits 1 and 0
        for low in (1, 2, 3):
            value = self.rng.getrandbits(32)
            await self.write("SLOT_DIAG", value, 3, address=tx_address("SLOT_DIAG", 3) | low,
                             context=f"write at byte address +{low}")
            seen = await self.read("SLOT_DIAG", 3)
            self.check(seen == value, f"SLOT_DIAG[3] reads 0x{seen:08x} after writing 0x{value:08x} at +{low}")
            transfer = await self.transfer(tx_address("SLOT_DIAG", 3) | low)
            self.check(not transfer.slverr and transfer.rdata == value,
                       f"read of SLOT_DIAG[3] at +{low} gives 0x{transfer.rdata:08x}, pslverr {int(transfer.slverr)}")

        # random mix against the model
        for _ in range(60):
            name, index = self.rng.choice(tx_rw_registers())
            value = self.rng.getrandbits(32)
            if name == "GRP_CFG":
                value &= ~1
            await self.write(name, value, index, context="random write")
        await self.verify_rw("after random writes")
        await self.check_draining("after writes with EN clear")


# SLAVE ERRORS
@pyuvm.test()
class TxRegSlaveErrors(TxRegisterBench):
    """Unmapped addresses, bad strobes and every GRP_CFG rule refuse the write, and a refused write changes nothing."""

    seed = 8104
    watchdog_cycles = 30000

    async def refuse(self, name, value, index=0, strobe=0xF, reason=""):
        """A write that must be refused: pslverr, and neither the read-write registers nor DRAINING change."""
        transfer = await self.write(name, value, index, strobe=strobe, context=reason)
        self.check(transfer.slverr, f"{reason}: the register model of this test accepts the write")
        if (name, index) in self.model.values:
            seen = await self.read(name, index)
            expected = self.model.values[(name, index)]
            self.check(seen == expected, f"{reason}: {name}[{index}] reads 0x{seen:08x} after a refused write, "
                                         f"expected 0x{expected:08x}")
        await self.check_draining(reason)

    async def fill_registers(self):
        for key in tx_rw_registers():
            value = self.rng.getrandbits(32)
            if key[0] == "GRP_CFG":
                value &= ~1
            await self.write(key[0], value, key[1], context="fill")

    async def body(self):
        await self.power_up()
        await self.wait_drained()
        await self.fill_registers()

        # unmapped addresses
        for address in UNMAPPED:
            self.check(not tx_in_map(address), f"0x{address:03x} is in the map")
            read = await self.transfer(address)
            write = await self.transfer(address, 0xFFFF_FFFF)
            self.check(read.slverr, f"read of unmapped 0x{address:03x} completed without pslverr")
            self.check(write.slverr, f"write to unmapped 0x{address:03x} completed without pslverr")
        await self.verify_rw("after unmapped accesses")

        # strobes on every kind of register
        targets = [("IRQ_ENABLE", 0), ("IRQ_STATUS", 0), ("GRP_CFG", 6), ("SLOT_MID", 2), ("SLOT_DIAG", 5),
                   ("ID", 0), ("DRAINING", 0), ("GRP_STATUS", 1), ("SLOT_BLK_CNT", 4)]
        for strobe in BAD_STROBES:
            for name, index in targets:
                value = self.rng.getrandbits(32)
                if name == "GRP_CFG":
                    value &= ~1
                await self.refuse(name, value, index, strobe=strobe, reason=f"strobe 0x{strobe:x} to {name}")
            await self.refuse("GRP_CFG", tx_grp_cfg(1, 0, 1, 6, 4, 0x11), 6, strobe=strobe,
                              reason=f"enable with strobe 0x{strobe:x}")
        await self.verify_rw("after writes with bad strobes")
        for group in range(GROUPS):
            await self.write("GRP_CFG", 0, group, context="clear GRP_CFG")

        # invalid enables
        invalid = (
            ("BASE not a multiple of k", tx_grp_cfg(1, 1, 1, 1, 4, 0x21)),
            ("BASE not a multiple of k", tx_grp_cfg(1, 1, 1, 3, 4, 0x21)),
            ("BASE not a multiple of k", tx_grp_cfg(1, 2, 1, 2, 4, 0x21)),
            ("BASE not a multiple of k", tx_grp_cfg(1, 3, 1, 4, 4, 0x21)),
            ("past slice 7", tx_grp_cfg(1, 0, 2, 7, 4, 0x21)),
            ("past slice 7", tx_grp_cfg(1, 0, 8, 1, 4, 0x21)),
            ("past slice 7", tx_grp_cfg(1, 1, 3, 4, 4, 0x21)),
            ("past slice 7", tx_grp_cfg(1, 2, 2, 4, 4, 0x21)),
            ("past slice 7", tx_grp_cfg(1, 3, 2, 0, 4, 0x21)),
            ("M below 4", tx_grp_cfg(1, 0, 1, 0, 3, 0x21)),
            ("M below 4", tx_grp_cfg(1, 0, 1, 0, 0, 0x21)),
            ("M below 4", tx_grp_cfg(1, 1, 2, 0, 1, 0x21)),
            ("NPHY 0", tx_grp_cfg(1, 0, 0, 0, 4, 0x21)),
            ("NPHY over 8", tx_grp_cfg(1, 0, 9, 0, 4, 0x21)),
            ("NPHY over 8", tx_grp_cfg(1, 0, 15, 0, 4, 0x21)),
        )
        for reason, value in invalid:
            await self.refuse("GRP_CFG", value, 0, reason=reason)
        for value in (tx_grp_cfg(1, 3, 1, 0, 255, 0xFE), tx_grp_cfg(1, 0, 8, 0, 4, 0x01)):
            await self.enable(0, value, context="largest valid group")
            await self.disable(0)
            await self.wait_drained()

        # overlap with an enabled group
        first = tx_grp_cfg(1, 0, 2, 0, 4, 0x21)
        await self.enable(0, first, context="enable group 0 on slices 0 and 1")
        await self.refuse("GRP_CFG", tx_grp_cfg(1, 0, 1, 1, 4, 0x22), 1, reason="overlap with enabled group 0")
        await self.refuse("GRP_CFG", tx_grp_cfg(1, 1, 1, 0, 4, 0x23), 2, reason="overlap with enabled group 0")
        await self.refuse("GRP_CFG", tx_grp_cfg(1, 3, 1, 0, 4, 0x24), 3, reason="overlap with enabled group 0")
        await self.write("GRP_CFG", tx_grp_cfg(0, 0, 1, 1, 4, 0x22), 1, context="EN clear on slice 1 only stores")
        second = tx_grp_cfg(1, 0, 1, 2, 5, 0x22)
        await self.enable(1, second, context="enable group 1 on slice 2")

        # writes to an enabled group
        await self.refuse("GRP_CFG", first, 0, reason="same value to an enabled group")
        await self.refuse("GRP_CFG", tx_grp_cfg(1, 0, 1, 0, 6, 0x25), 0, reason="new EN value to an enabled group")
        await self.refuse("GRP_CFG", first & ~1, 0, strobe=0x7, reason="disable with bad strobes")
        await self.verify_rw("after refused writes to enabled groups")

        # a disable keeps the other fields
        await self.disable(0)
        transfer = await self.write("GRP_CFG", tx_grp_cfg(0, 1, 3, 4, 9, 0x7E), 1, context="disable group 1")
        disabled = transfer.end_cycle
        self.check(self.model.values[("GRP_CFG", 1)] == second & ~1, "the model changed fields on a disable")
        await self.verify_rw("after the disables")

        # writes during the drain
        await self.refuse("GRP_CFG", tx_grp_cfg(0, 0, 1, 0, 5, 0x26), 0, reason="EN clear to draining group 0")
        await self.refuse("GRP_CFG", first, 0, reason="EN set to draining group 0")
        await self.refuse("GRP_CFG", second, 1, reason="EN set to draining group 1")
        await self.refuse("GRP_CFG", tx_grp_cfg(1, 0, 1, 1, 4, 0x27), 3, reason="overlap with draining group 0")
        await self.refuse("GRP_CFG", tx_grp_cfg(1, 1, 1, 0, 4, 0x28), 4, reason="overlap with draining group 0")
        await self.refuse("GRP_CFG", tx_grp_cfg(1, 1, 1, 2, 4, 0x29), 4, reason="overlap with draining group 1")
        await self.write("GRP_CFG", tx_grp_cfg(0, 0, 1, 1, 4, 0x2A), 3, context="EN clear on a draining slice")
        await self.write("SLOT_MID", 0x1A5, 0, context="SLOT_MID of a draining slot")
        await self.write("SLOT_DIAG", 0xC0FF_EE00, 2, context="SLOT_DIAG of a draining slot")
        third = tx_grp_cfg(1, 1, 1, 4, 4, 0x2B)
        await self.enable(5, third, context="enable group 5 clear of the drains")
        self.check(self.cycle() < disabled + DRAIN_CYCLES - 8,
                   f"the draining cases ran {self.cycle() - disabled} cycles after the disable")
        await self.check_draining("during the drains")
        await self.verify_rw("after refused writes to draining groups")

        # after the drain
        await self.wait_drained()
        await self.enable(3, tx_grp_cfg(1, 0, 1, 1, 4, 0x27), context="enable group 3 on a drained slice")
        await self.enable(0, tx_grp_cfg(1, 0, 1, 0, 4, 0x2C), context="enable group 0 again")
        for group in (0, 3, 5):
            await self.disable(group)
        await self.wait_drained()
        await self.verify_rw("at the end")


@pyuvm.test()
class TxRegLastDrainCycle(TxRegisterBench):
    """GRP_CFG writes that end at the edges around the end of a drain, one disable per write."""

    seed = 8105
    watchdog_cycles = 20000
    offsets = (254, 255, 256, 257, 258)

    async def trial(self, offset, own_group):
        config = tx_grp_cfg(1, 0, 1, 4, 4, 0x40 + offset % 16)
        await self.enable(4, config)
        await self.cycles(self.rng.randint(1, 40))
        disabled = (await self.disable(4)).end_cycle
        edge = disabled + offset
        still = self.model.draining(4, edge)
        if own_group:
            value = tx_grp_cfg(0, 1, 2, 6, 9, offset)
            transfer = await self.write_at(edge, "GRP_CFG", value, 4, context=f"own GRP_CFG {offset} after")
        else:
            value = tx_grp_cfg(1, 1, 1, 4, 4, offset)
            transfer = await self.write_at(edge, "GRP_CFG", value, 6, context=f"overlapping enable {offset} after")
        self.logger.info(f"write {offset} edges after the disable: pslverr {int(transfer.slverr)}, "
                         f"drain still running per the model {still}")
        await self.verify_rw(f"write {offset} edges after the disable")
        await self.wait_drained()
        for group in (4, 6):
            if self.model.enabled(group):
                await self.disable(group)
        await self.wait_drained()

    async def body(self):
        await self.power_up()
        await self.wait_drained()
        await self.write("GRP_CFG", tx_grp_cfg(0, 1, 1, 4, 4, 0x66), 6, context="GRP_CFG of group 6")
        for own_group in (True, False):
            for offset in self.offsets:
                await self.trial(offset, own_group)

        # DRAINING read at every edge across the end
        for shift in range(3):
            await self.enable(4, tx_grp_cfg(1, 0, 1, 4, 4, 0x44))
            disabled = (await self.disable(4)).end_cycle
            reads = await self.draining_reads(disabled + DRAIN_CYCLES - 10 + shift, disabled + DRAIN_CYCLES + 10)
            self.logger.info(f"DRAINING after the disable at edge {disabled}: {reads}")
            self.check_draining_reads(reads, f"pass {shift}")
            await self.wait_drained()


# INTERRUPTS AND COUNTERS
@pyuvm.test()
class TxRegIrqCounters(TxRegisterBench):
    """W1C, irq_o, the clear-on-read counters and the status registers with running groups and no client blocks.

    Group 0 (1 x 100G on slice 0) underruns, group 1 (1 x 100G on slice 1)
    sees a ready mismatch for a counted number of cycles, and group 2
    (2 x 100G on slices 2 and 3) raises its slip alarm when the lane 0 ready
    of its second PHY is held low.
    """

    seed = 8106
    watchdog_cycles = 20000

    async def body(self):
        await self.power_up()
        await self.wait_drained()
        configs = {0: tx_grp_cfg(1, 0, 1, 0, 4, 0x50), 1: tx_grp_cfg(1, 0, 1, 1, 5, 0x51),
                   2: tx_grp_cfg(1, 0, 2, 2, 4, 0x52)}
        self.set_lane_ready(0xFFFF)
        for group, value in configs.items():
            await self.enable(group, value)
        for group in configs:
            await self.wait_running(group)
        await self.cycles(100)
        for group in configs:
            status = await self.read("GRP_STATUS", group)
            self.check(status == 1, f"GRP_STATUS[{group}] reads 0x{status:08x} while running")
        for slot in range(4):
            status = await self.read("SLOT_STATUS", slot)
            self.check(status & 0x73 == 0x03, f"SLOT_STATUS[{slot}] reads 0x{status:08x} while running without "
                                              f"client blocks, expected running, OH sent and level 0")
        for slot in range(4, SLOTS):
            status = await self.read("SLOT_STATUS", slot)
            self.check(status == 0, f"SLOT_STATUS[{slot}] of an unused slot reads 0x{status:08x}")
        status = await self.read("IRQ_STATUS")
        self.check(status == 0x0F, f"IRQ_STATUS reads 0x{status:08x} with slots 0 to 3 underrunning")

        # counters of the underrunning slots
        for slot in range(4):
            blocks = await self.read("SLOT_BLK_CNT", slot)
            oh = await self.read("SLOT_OH_CNT", slot)
            underruns = await self.read("SLOT_UNDERRUN_CNT", slot)
            m = 4 if slot != 1 else 5
            self.check(blocks == 0, f"SLOT_BLK_CNT[{slot}] reads {blocks} with no client block offered")
            self.check(oh > 0 and abs(underruns - oh * (40 * m - 1)) <= 40 * m,
                       f"slot {slot}: {oh} OH blocks and {underruns} replacement blocks, frames of {40 * m} blocks")
            mfas = (await self.read("SLOT_STATUS", slot)) >> 8 & 0xFF
            self.logger.info(f"slot {slot}: {oh} OH blocks, {underruns} replacement blocks, MFAS {mfas}")
            await self.write("SLOT_OH_CNT", 0, slot, context="counter write")
            again = await self.read("SLOT_OH_CNT", slot)
            self.check(again <= 2, f"SLOT_OH_CNT[{slot}] reads {again} straight after a read")

        # ready mismatch of group 1, counted per cycle
        mismatch_cycles = self.rng.randint(5, 40)
        await FallingEdge(self.env.dut.clk_i)
        first = self.cycle()
        self.set_lane_ready(0xFFFF & ~(1 << 5))
        await self.until_cycle(first + mismatch_cycles)
        self.set_lane_ready(0xFFFF)
        await self.cycles(8)
        await self.write("GRP_MISMATCH_CNT", 0, 1, context="counter write")
        count = await self.read("GRP_MISMATCH_CNT", 1)
        again = await self.read("GRP_MISMATCH_CNT", 1)
        self.check(count == mismatch_cycles, f"GRP_MISMATCH_CNT[1] reads {count} after {mismatch_cycles} cycles "
                                             f"of lane 5 ready low")
        self.check(again == 0, f"GRP_MISMATCH_CNT[1] reads {again} straight after a read")
        for group in (0, 2):
            count = await self.read("GRP_MISMATCH_CNT", group)
            self.check(count == 0, f"GRP_MISMATCH_CNT[{group}] reads {count}")
        status = await self.read("IRQ_STATUS")
        self.check(status == 0x0F | 1 << (MISMATCH + 1), f"IRQ_STATUS reads 0x{status:08x} after the mismatch")

        # slip alarm of group 2
        self.set_lane_ready(0xFFFF & ~0xF000)
        await self.cycles(2 * DRAIN_CYCLES)
        self.set_lane_ready(0xFFFF)
        await self.cycles(8)
        status = await self.read("GRP_STATUS", 2)
        self.check(status == 3, f"GRP_STATUS[2] reads 0x{status:08x} after the slip, expected running and alarm")
        slips = await self.read("GRP_SLIP_CNT", 2)
        self.check(slips == 1, f"GRP_SLIP_CNT[2] reads {slips} after one slip alarm")
        count = await self.read("GRP_MISMATCH_CNT", 2)
        self.check(count == 0, f"GRP_MISMATCH_CNT[2] reads {count} with whole PHYs stalled")
        expected = 0x0F | 1 << (MISMATCH + 1) | 1 << (SLIP + 2)
        status = await self.read("IRQ_STATUS")
        self.check(status == expected, f"IRQ_STATUS reads 0x{status:08x}, expected 0x{expected:08x}")
        raised = [cycle for cycle, level in self.env.irq.changes if level]
        self.check(not raised, f"irq_o high in cycle {raised[:1]} with every enable clear")

        # W1C and irq_o
        await self.write("IRQ_STATUS", 0)
        await self.write("IRQ_STATUS", 1 << (MISMATCH + 2) | 1 << (SLIP + 1) | 0xFF00_0000)
        status = await self.read("IRQ_STATUS")
        self.check(status == expected, f"IRQ_STATUS reads 0x{status:08x} after W1C of clear bits")
        transfer = await self.write("IRQ_ENABLE", 1 << (MISMATCH + 1) | 0xFF00_0000)
        await self.cycles(3)
        self.check_irq_step(transfer.end_cycle, 1, "enable of a pending mismatch")
        enable = await self.read("IRQ_ENABLE")
        self.check(enable == 1 << (MISMATCH + 1), f"IRQ_ENABLE reads 0x{enable:08x}")
        transfer = await self.write("IRQ_STATUS", 1 << (MISMATCH + 1), strobe=0x3)
        status = await self.read("IRQ_STATUS")
        self.check(status == expected, f"IRQ_STATUS reads 0x{status:08x} after a W1C with bad strobes")
        transfer = await self.transfer(0x820, 0xFFFF_FFFF)
        self.check(transfer.slverr, "write to unmapped 0x820 completed without pslverr")
        status = await self.read("IRQ_STATUS")
        self.check(status == expected, f"IRQ_STATUS reads 0x{status:08x} after a write to 0x820")
        transfer = await self.write("IRQ_STATUS", 1 << (MISMATCH + 1))
        await self.cycles(3)
        self.check_irq_step(transfer.end_cycle, 0, "W1C of the enabled mismatch")
        expected &= ~(1 << (MISMATCH + 1))
        status = await self.read("IRQ_STATUS")
        self.check(status == expected, f"IRQ_STATUS reads 0x{status:08x} after the W1C, expected 0x{expected:08x}")
        transfer = await self.write("IRQ_ENABLE", 1 << (SLIP + 2))
        await self.cycles(3)
        self.check_irq_step(transfer.end_cycle, 1, "enable of a pending slip alarm")
        transfer = await self.write("IRQ_ENABLE", 1 << (SLIP + 2) | 1)
        await self.cycles(3)
        changes = [(cycle, level) for cycle, level in self.env.irq.changes if cycle > transfer.end_cycle - 3]
        self.check(not changes, f"irq_o changed at {changes} while a pending bit stayed enabled")
        transfer = await self.write("IRQ_ENABLE", 0)
        await self.cycles(3)
        self.check_irq_step(transfer.end_cycle, 0, "IRQ_ENABLE cleared")

        # underruns keep coming, so their bits are set again at once
        await self.write("IRQ_STATUS", 0x0F)
        await self.cycles(8)
        status = await self.read("IRQ_STATUS")
        self.check(status & 0x0F == 0x0F, f"IRQ_STATUS reads 0x{status:08x} with underruns still coming")
        transfer = await self.write("IRQ_ENABLE", 1)
        await self.cycles(3)
        self.check_irq_step(transfer.end_cycle, 1, "enable of slot 0 underruns")
        await self.write("IRQ_STATUS", 1)
        await self.cycles(8)
        self.check(self.env.irq.level == 1, "irq_o fell on a W1C against a steady stream of underruns")
        transfer = await self.write("IRQ_ENABLE", 0)

        # disables stop the groups and clear their status
        for group in configs:
            await self.disable(group)
        await self.cycles(16)
        for group in configs:
            status = await self.read("GRP_STATUS", group)
            self.check(status == 0, f"GRP_STATUS[{group}] reads 0x{status:08x} after the disable")
        for slot in range(4):
            status = await self.read("SLOT_STATUS", slot)
            self.check(status & 0x71 == 0, f"SLOT_STATUS[{slot}] reads 0x{status:08x} after the disable")
            for name in ("SLOT_OH_CNT", "SLOT_UNDERRUN_CNT"):
                await self.read(name, slot)
        await self.write("IRQ_STATUS", 0x00FF_FFFF)
        await self.cycles(8)
        status = await self.read("IRQ_STATUS")
        self.check(status == 0, f"IRQ_STATUS reads 0x{status:08x} with every group stopped")
        for slot in range(4):
            for name in ("SLOT_BLK_CNT", "SLOT_OH_CNT", "SLOT_UNDERRUN_CNT"):
                value = await self.read(name, slot)
                self.check(value == 0, f"{name}[{slot}] reads {value} with its group stopped")
        await self.wait_drained()
        await self.verify_rw("at the end")
