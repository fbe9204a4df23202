import random
import time

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from kpf_env.base_test import DEFAULT_SEED, mixed_seed, run_seed
from kpf_env.report import ErrorLog
from kpf_model.tx import GroupConfig
from kpf_model.tx_framer import COUNTERS, DRAIN_CYCLES, BlockStream, TxFramerModel, address_of

from .env import TxEnv
from .lockstep import register_name

GROUP_COUNTERS = ("GRP_MISMATCH_CNT", "GRP_SLIP_CNT")
SLOT_COUNTERS = ("SLOT_BLK_CNT", "SLOT_OH_CNT", "SLOT_UNDERRUN_CNT")


def group(index, kind, nphy, base, m=4, gid=None):
    return GroupConfig(index, kind, nphy, base, m, 0x10 * kind + index if gid is None else gid)


def period_cycles(cfg):
    """Cycles of one lane period, rounded up."""
    return -(-(257 * cfg.m + 12) // 6)


class TxBaseTest(pyuvm.uvm_test):
    """The transmitter from power-on, with the model taking every edge beside it.

    A test sets the patterns of env.lockstep, enables its groups, waits
    and reads registers. Every output, read and pslverr is compared with
    the model as it happens. body() is the test.
    """

    seed = 1
    fixed_draws = False
    bound = 20000                    # cycles, for the watchdog
    record = False                   # the model keeps every block it takes and every counted event

    def build_phase(self):
        self.env = TxEnv("env", self)
        self.checks = ErrorLog(keep=40)
        self.own_seed = self.seed
        self.run_seed = run_seed()
        if not self.fixed_draws:
            self.seed = mixed_seed(self.own_seed, self.run_seed)
        self.rng = random.Random(self.seed)
        self.model = TxFramerModel(streams=[BlockStream([self.seed, slot]) for slot in range(8)], record=self.record)
        self.counters_read = {}

    async def run_phase(self):
        self.raise_objection()
        name = type(self).__name__
        if self.fixed_draws:
            how = f"its own, fixed for every SEED (this run has SEED {self.run_seed})"
        elif self.run_seed == DEFAULT_SEED:
            how = f"its own under the default SEED {self.run_seed}"
        else:
            how = f"its own seed {self.own_seed} mixed with SEED {self.run_seed}"
        self.logger.info(f"{name} draws from seed {self.seed}, {how}")
        started = time.time()
        self.env.watchdog.arm(self.bound)
        try:
            await self.env.power_on(self.model)
            await self.body()
            self.env.watchdog.disarm()
        finally:
            self.logger.info(f"{name}: {self.env.lockstep.summary()}, {time.time() - started:.1f} s of wall time")
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def check(self, condition, message):
        if not condition:
            self.checks(message)
        return condition

    def check_phase(self):
        self.checks.dump(self.logger, "test checks")
        assert not self.checks, f"{len(self.checks)} failed test checks"

    # TIME
    def cycle(self):
        """The current cycle. The model may have taken this cycle's edge already, when the lock step ran first."""
        return self.env.cycle()

    async def cycles(self, count):
        await ClockCycles(self.env.dut.clk_i, count)

    async def until(self, predicate, limit, what):
        """Wait at falling edges until predicate() holds, and fail the test after limit cycles."""
        for _ in range(limit):
            if predicate():
                return True
            await FallingEdge(self.env.dut.clk_i)
        self.checks(f"{what} did not happen within {limit} cycles")
        return False

    # REGISTERS
    async def write(self, name, value, index=0, strobe=0xF):
        """Write a register and return the transfer the model checked."""
        await self.env.apb.transfer(address_of(name, index), value, strobe)
        await FallingEdge(self.env.dut.clk_i)
        return self.env.lockstep.transfers[-1]

    async def read(self, name, index=0):
        """Read a register, leave the comparison to the model, and return the value."""
        transfer = await self.env.apb.transfer(address_of(name, index))
        await FallingEdge(self.env.dut.clk_i)
        if name in COUNTERS:
            self.counters_read.setdefault((name, index), []).append(transfer.rdata)
        return transfer.rdata

    async def drained(self, limit=DRAIN_CYCLES + 64):
        start = self.cycle()
        while self.cycle() - start <= limit:
            if await self.read("DRAINING") == 0:
                return True
        self.checks(f"DRAINING did not clear within {limit} cycles")
        return False

    async def enable(self, *configs):
        for cfg in configs:
            transfer = await self.write("GRP_CFG", cfg.register, cfg.index)
            self.check(not transfer.slverr, f"the model refused GRP_CFG[{cfg.index}] = 0x{cfg.register:08x}")

    async def disable(self, *configs):
        for cfg in configs:
            await self.write("GRP_CFG", cfg.register & ~1, cfg.index)

    def run_of(self, cfg):
        return self.model.runs[cfg.index]

    async def started(self, *configs, limit=2000):
        return await self.until(lambda: all(self.run_of(cfg) is not None and self.run_of(cfg).start is not None
                                            for cfg in configs), limit, "the start of every group")

    async def bring_up(self, *configs):
        """Wait for the drain, enable the groups and wait for their start. False when a group did not start."""
        await self.drained()
        await self.enable(*configs)
        return await self.started(*configs)

    async def run_periods(self, configs, periods, extra=0):
        """Bring the groups up and let them send for periods of the longest lane period, and extra cycles."""
        if not await self.bring_up(*configs):
            return False
        longest = max(period_cycles(cfg) for cfg in configs)
        await self.cycles(periods * longest + extra)
        return True

    # COUNTERS
    async def read_counters(self, configs):
        """Read every counter and status register of the groups, each checked by the model."""
        for cfg in configs:
            for name in GROUP_COUNTERS + ("GRP_STATUS",):
                await self.read(name, cfg.index)
            for slot in cfg.slices:
                for name in SLOT_COUNTERS + ("SLOT_STATUS",):
                    await self.read(name, slot)
        await self.read("IRQ_STATUS")

    def counter_total(self, name, index):
        """Sum of the values this test read from a counter."""
        return sum(self.counters_read.get((name, index), []))

    @staticmethod
    def model_counter(name, index):
        return COUNTERS.index(name) * 8 + index

    async def finish(self, configs):
        """Disable the groups, wait for the drain, read every counter, and check the sums of the reads with the model."""
        await self.disable(*configs)
        await self.drained()
        await self.read_counters(configs)
        for cfg in configs:
            for name in GROUP_COUNTERS:
                self.compare_total(name, cfg.index)
            for slot in cfg.slices:
                for name in SLOT_COUNTERS:
                    self.compare_total(name, slot)

    def compare_total(self, name, index):
        reads, fewest, most = self.model.counter_balance(self.model_counter(name, index))
        expected = f"{fewest}" if fewest == most else f"{fewest} to {most}"
        self.check(fewest <= reads <= most, f"{name}[{index}] read {reads} in all, the model counted {expected}")

    # LATENCY
    def latency_range(self, cfg, before_start=False):
        """(lowest, highest, count) of the latencies of the blocks accepted from S on, or before S."""
        values = []
        for run in self.model.all_runs():
            if run.cfg.index != cfg.index:
                continue
            values += [latency for _, _, accepted, latency in run.latencies
                       if (accepted < run.start) == before_start]
        return (min(values), max(values), len(values)) if values else (None, None, 0)

    def transfer_name(self, transfer):
        return register_name(transfer.address)
