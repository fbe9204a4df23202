import math
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from kpf_env.env import DRAIN_CYCLES
from kpf_env.base_test import KpfBaseTest
from kpf_env.regs import REGISTERS, address_of
from kpf_env.signals import CLOCK_PERIOD_PS, read_packed, timebase

EDGE_GUARD_PS = 40
GLOBAL_RW = ("MARKER_ERR_MAX", "UNLOCK_MISSES", "DEC_LATENCY", "IRQ_ENABLE0", "IRQ_ENABLE1", "IRQ_ENABLE2")


def all_registers():
    return [(register.name, index) for register in REGISTERS.values() for index in range(register.count)]


def rw_registers():
    return [(name, 0) for name in GLOBAL_RW] + [("GRP_CFG", group) for group in range(8)]


def reset_value(name):
    return REGISTERS[name].reset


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


def generate_block(parent, array, index):
    """One block of a generate array under parent.

    A Verilator model that makes only part of the design public lists a
    generate array as one scope whose children cannot be indexed, so the
    block is then looked up by its name.
    """
    try:
        return getattr(parent, array)[index]
    except (IndexError, KeyError, TypeError):
        return parent._id(f"{array}[{index}]", extended=False)


def counter_flops(dut, array, index, unit):
    """count_q of one register counter, found by its path under u_csr, or None."""
    try:
        return getattr(generate_block(dut.u_csr, array, index), unit).count_q
    except AttributeError:
        return None


@dataclass
class ResetPulse:
    name: str
    first_low: int                   # rising edge that first samples the input low
    first_high: int = None           # rising edge that first samples it high again

    @property
    def quiet(self):
        """Samples in which every output valid must be low."""
        return range(self.first_low + 3, self.first_high + 4)

    @property
    def flagged(self):
        """Edges at which the other domain ignores this domain's events."""
        return range(self.first_low + 2, self.first_high + 4)


# MONITORS
class ApbPhaseChecker:
    """Check pready in every access cycle: low in the first and high in the second."""

    def __init__(self, dut, report):
        self.dut = dut
        self.report = report
        self.waits_allowed = []          # (first, last) setup cycles that may wait longer
        self.transfers = []              # (setup cycle, pready per access cycle)

    def allow_waits(self, first, last=None):
        """Let transfers set up from cycle first to last wait longer, with no end until close_waits()."""
        self.waits_allowed.append((first, math.inf if last is None else last))

    def close_waits(self, last):
        first, _ = self.waits_allowed.pop()
        self.waits_allowed.append((first, last))

    def _may_wait(self, setup):
        return any(first <= setup <= last for first, last in self.waits_allowed)

    async def run(self):
        dut = self.dut
        clock = timebase()
        setup = None
        readies = []
        while True:
            await FallingEdge(dut.clk_i)
            cycle = clock.cycle()
            select, _ = read_packed(dut.psel_i)
            enable, _ = read_packed(dut.penable_i)
            if not select:
                if setup is not None:
                    self.report(f"cycle {cycle}: psel fell before the transfer set up in cycle {setup} completed")
                setup = None
                continue
            if not enable:
                if setup is not None and readies:
                    self.report(f"cycle {cycle}: penable fell before the transfer set up in cycle {setup} completed")
                setup = cycle
                readies = []
                continue
            if setup is None:
                self.report(f"cycle {cycle}: access phase with no setup phase before it")
                setup = cycle - 1
                readies = []
            ready, ready_x = read_packed(dut.pready_o)
            if ready_x:
                self.report(f"cycle {cycle}: pready_o is X in an access cycle")
            readies.append(ready)
            if not ready:
                continue
            self.transfers.append((setup, tuple(readies)))
            if self._may_wait(setup):
                if readies[0]:
                    self.report(f"transfer set up in cycle {setup}: pready high in the first access cycle")
            elif readies != [0, 1]:
                self.report(f"transfer set up in cycle {setup}: pready {readies} in its access cycles, "
                            f"expected low then high")
            setup = None


class OutputRecorder:
    """Record the block valids and decoder port valids and tags of every cycle."""

    def __init__(self, dut, tag_lanes=()):
        self.dut = dut
        self.blk = {}                    # cycle -> blk_valid_o, nonzero only
        self.err = {}                    # cycle -> blk_err_o of valid ports, nonzero only
        self.dec = {}                    # cycle -> dec_valid_o, nonzero only
        self.tag_lanes = list(tag_lanes)
        self.tags = {lane: [] for lane in self.tag_lanes}   # cycles with a marker tag present
        self.x_cycles = []

    async def run(self):
        dut = self.dut
        clock = timebase()
        while True:
            await FallingEdge(dut.clk_i)
            cycle = clock.cycle()
            blk, blk_x = read_packed(dut.blk_valid_o)
            dec, dec_x = read_packed(dut.dec_valid_o)
            if blk_x or dec_x:
                self.x_cycles.append(cycle)
            if blk:
                self.blk[cycle] = blk
                err = read_packed(dut.blk_err_o)[0] & blk
                if err:
                    self.err[cycle] = err
            if dec:
                self.dec[cycle] = dec
                if self.tag_lanes:
                    mtag, _ = read_packed(dut.dec_mtag_o)
                    for lane in self.tag_lanes:
                        if dec >> lane & 1 and mtag >> (4 * lane + 3) & 1:
                            self.tags[lane].append(cycle)

    def blocks(self, port, cycles, errored=False):
        seen = self.err if errored else self.blk
        return sum(seen.get(cycle, 0) >> port & 1 for cycle in cycles)

    def block_cycles(self, port, first=0, last=None):
        return sorted(c for c, valid in self.blk.items()
                      if valid >> port & 1 and c >= first and (last is None or c <= last))

    def busy(self, cycles):
        """Cycles of a range in which any output valid was high."""
        return [c for c in cycles if self.blk.get(c) or self.dec.get(c) or c in self.x_cycles]


# BENCH
class RegisterBench(KpfBaseTest):
    """Multi-group bench with random-phase resets, a cycle-level APB check and register helpers."""

    frames_compared = 4
    tag_lanes = ()

    def build_phase(self):
        super().build_phase()
        self.phases = ApbPhaseChecker(cocotb.top, self.checks)
        self.outputs = OutputRecorder(cocotb.top, self.tag_lanes)
        self.pulses = []
        self.expected_rw = {key: reset_value(key[0]) for key in rw_registers()}

    async def run_phase(self):
        cocotb.start_soon(self.phases.run())
        cocotb.start_soon(self.outputs.run())
        await super().run_phase()

    # TIME
    def cycle(self):
        return self.env.cycle()

    async def until_cycle(self, cycle):
        """Wait for the falling edge of the given cycle, or the next one when it has passed."""
        await FallingEdge(self.env.dut.clk_i)
        while self.cycle() < cycle:
            await FallingEdge(self.env.dut.clk_i)

    # RESETS
    async def power_up(self, low_cycles=8):
        """Both resets low before the first edge, released together at a random phase."""
        env = self.env
        dut = env.dut
        env.set_active(False)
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
        self.pulses.append(ResetPulse("both", first_low=0, first_high=released))
        await ClockCycles(dut.clk_i, 4)
        env.set_active(True)
        self.expected_rw = {key: reset_value(key[0]) for key in rw_registers()}
        return released

    async def setup_dut(self):
        env = self.env
        await self.power_up()
        self.reset_done = env.cycle()
        await env.wait_drained()
        self.check(not await env.apb.write("DEC_LATENCY", self.dec_latency), "DEC_LATENCY write refused")
        self.expected_rw[("DEC_LATENCY", 0)] = self.dec_latency
        self.check(
            await env.apb.read_checked("DEC_LATENCY") == self.dec_latency, "DEC_LATENCY does not read back")

    async def assert_reset(self, name, now=False):
        """Drive a reset input low at a random phase and return its pulse.

        With now set, the caller is at a falling edge and the input is
        driven before the next rising edge, which then samples it low.
        """
        signal = getattr(self.env.dut, name)
        if now:
            await Timer(self.rng.randint(EDGE_GUARD_PS, CLOCK_PERIOD_PS // 2 - EDGE_GUARD_PS), "ps")
        else:
            await FallingEdge(self.env.dut.clk_i)
            await Timer(random_phase(self.rng), "ps")
        signal.value = 0
        pulse = ResetPulse(name, first_low=rising_edge_after(get_sim_time("ps")))
        self.pulses.append(pulse)
        self.logger.info(f"{name} low, first sampled low at edge {pulse.first_low}")
        return pulse

    async def release_reset(self, pulse, not_before):
        """Drive the input high at a random phase once cycle not_before is reached."""
        await self.until_cycle(not_before)
        await Timer(random_phase(self.rng), "ps")
        getattr(self.env.dut, pulse.name).value = 1
        pulse.first_high = rising_edge_after(get_sim_time("ps"))
        self.logger.info(f"{pulse.name} high, first sampled high at edge {pulse.first_high}")
        return pulse

    def check_quiet(self, pulse):
        busy = self.outputs.busy(pulse.quiet)
        self.check(not busy, f"{pulse.name}: output valids high in cycles {busy[:8]} while the data path "
                             f"was in reset (edges {pulse.first_low} to {pulse.first_high})")

    # REGISTERS
    async def read_many(self, registers):
        return {key: await self.env.apb.read_checked(*key) for key in registers}

    async def verify_rw(self, context):
        """Every read-write register holds what the accepted writes left in it."""
        seen = await self.read_many(rw_registers())
        for key, value in seen.items():
            expected = self.expected_rw[key]
            self.check(value == expected, f"{context}: {key[0]}[{key[1]}] reads 0x{value:08x}, "
                                          f"expected 0x{expected:08x}")

    async def write_expect(self, name, value, index=0, refused=False, strobe=0xF, context=""):
        """Write a register, check pslverr and track the value of an accepted write."""
        transfer = await self.env.apb.transfer(address_of(name, index), value, strobe)
        what = f"{context}: " if context else ""
        if refused:
            self.check(transfer.slverr, f"{what}write of 0x{value:08x} to {name}[{index}] with strobe "
                                        f"0x{strobe:x} completed without pslverr")
        else:
            self.check(not transfer.slverr, f"{what}write of 0x{value:08x} to {name}[{index}] was refused")
            if (name, index) in self.expected_rw and not transfer.slverr:
                if name == "GRP_CFG" and self.expected_rw[(name, index)] & 1 and not value & 1:
                    self.expected_rw[(name, index)] &= ~1
                else:
                    self.expected_rw[(name, index)] = value
        return transfer

    async def burst(self, transfers):
        """Queue transfers on the master back to back and return what the monitor saw of each.

        Each item is (address, value or None, strobe).
        """
        apb = self.env.apb
        async with apb.lock:
            before = len(apb.monitor.transfers)
            for address, value, strobe in transfers:
                if value is None:
                    apb.master.read_nowait(address)
                else:
                    apb.master.write_nowait(address, value, strobe)
            while len(apb.monitor.transfers) < before + len(transfers):
                await FallingEdge(self.env.dut.clk_i)
            apb.master.queue_rx.clear()
            return apb.monitor.transfers[before:before + len(transfers)]

    async def wait_drained(self, limit=DRAIN_CYCLES + 64):
        return await self.env.wait_drained(limit=limit)

    def group_ports(self, run):
        return list(run.ports)

    # DATA PATH RESET UNDER TRAFFIC
    async def data_reset(self, runs, low_cycles, frames=None, during=None, now=False):
        """Pulse rst_ni under traffic and hand the runs to fresh scoreboard checks.

        The checks are swapped once the internal reset has asserted, so every
        block before it is still compared. during(pulse) runs while the input
        is low, and now is passed on to assert_reset().
        """
        pulse = await self.assert_reset("rst_ni", now=now)
        await self.until_cycle(pulse.first_low + 3)
        for run in runs:
            self.detach(run)
            run.check.target_blocks = min(run.check.compared)
            run.check.finished.set()
        for run in runs:
            self.attach(run, frames)
        if during is not None:
            await during(pulse)
        await self.release_reset(pulse, pulse.first_low + low_cycles)
        return pulse

    def flagged_blocks(self, port, errored=False):
        """Blocks a port presented while a data path reset flag was set."""
        total = 0
        for pulse in self.pulses:
            if pulse.name == "rst_ni" and pulse.first_high is not None:
                total += self.outputs.blocks(port, pulse.flagged, errored)
        return total


def fit_event_delay(reads, event_cycles, delays=range(0, 4)):
    """Delays d for which every counter read matches the events, each counted d edges after its sample.

    reads is [(clearing edge, value)] in order, the first only marking where
    counting starts. A read returns the events counted at edges from the
    previous clearing edge up to the edge before its own.
    """
    fitting = []
    for delay in delays:
        edges = [cycle + delay for cycle in event_cycles]
        good = True
        for (previous, _), (edge, value) in zip(reads, reads[1:]):
            if sum(1 for e in edges if previous <= e < edge) != value:
                good = False
                break
        if good:
            fitting.append(delay)
    return fitting


async def finish_groups(bench, runs):
    """Disable the runs back to back, wait for the drain and check that each group's ports stopped together."""
    env = bench.env
    disabled = {}
    for run in runs:
        transfer = await bench.write_expect("GRP_CFG", run.config & ~1, run.index, context=f"disable {run.name}")
        disabled[run.index] = transfer.end_cycle
    await bench.wait_drained(limit=DRAIN_CYCLES + 64 + 8 * len(runs))
    for run in runs:
        if run.check is not None and run.check in env.scoreboard.groups:
            env.scoreboard.remove_group(run.check)
        last = [env.blocks.last_valid_cycle[port] for port in bench.group_ports(run)]
        bench.check(len(set(last)) == 1, f"{run.name}: member ports stopped in different cycles {last}")
        bench.check(all(cycle is None or cycle < disabled[run.index] + DRAIN_CYCLES for cycle in last),
                    f"{run.name}: member ports sent until cycles {last}, disabled at {disabled[run.index]}")
    return disabled
