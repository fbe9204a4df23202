import random
import time

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, Event, First, Timer

from kpf_env.base_test import DEFAULT_SEED, mixed_seed, run_seed
from kpf_env.report import ErrorLog
from kpf_env.signals import CLOCK_PERIOD_PS
from kpf_model.pcd_code import PcdCode, code_size_of_beat, pack_input_beats, unpack_output_beats
from kpf_model.pcd_regs import COUNTERS, address_of

from .env import PcdEnv
from .stimulus import Beat, BlockMaker, Idle, Until, block_items

COUNTED = {"BLOCKS": "blocks", "UNCORR_BLOCKS": "uncorr", "CORRECTED_BITS": "corrected", "PROTO_ERRORS": "proto"}
LATENCY_BOUND = 256              # last input beat to first output beat, in edges


class PcdBaseTest(pyuvm.uvm_test):
    """The decoder from power-on, with both models taking every edge beside it.

    A test queues blocks and register accesses in body(). Every output beat,
    irq_o and every APB completion is compared by the lock step as it
    happens. finish() drains the decoder, reads the counters and logs the
    figures of the run.
    """

    seed = 1
    bound = 20000                    # cycles, for the watchdog
    enable_on_start = True           # CTRL.EN is set before body()
    irq_enable = 0x3                 # IRQ_ENABLE written before body()

    def build_phase(self):
        self.env = PcdEnv("env", self)
        self.code_r = code_size_of_beat(len(cocotb.top.in_data_i))
        self.checks = ErrorLog(keep=40)
        self.own_seed = self.seed
        self.run_seed = run_seed()
        self.seed = mixed_seed(self.own_seed, self.run_seed)
        self.rng = random.Random(self.seed)
        self.code = PcdCode(self.code_r)
        self.maker = BlockMaker(self.code, self.seed)
        self.sent = []                   # (info or None, soft) of every block queued, in order
        self.counters_read = {name: [] for name in COUNTERS}

    async def run_phase(self):
        self.raise_objection()
        name = type(self).__name__
        if self.run_seed == DEFAULT_SEED:
            how = f"its own under the default SEED {self.run_seed}"
        else:
            how = f"its own seed {self.own_seed} mixed with SEED {self.run_seed}"
        self.logger.info(f"{name} draws from seed {self.seed}, {how}")
        started = time.time()
        self.env.watchdog.arm(self.bound)
        self.env.watchdog.reports.append(self.env.lockstep.summary)
        try:
            if not await self.env.power_on(self.code_r):
                self.checks("the models did not leave the power-on reset")
            await self.bring_up()
            await self.body()
            self.env.watchdog.disarm()
        finally:
            self.logger.info(f"{name}: {self.env.lockstep.summary()}, {time.time() - started:.1f} s of wall time")
            self.drop_objection()

    async def bring_up(self):
        if self.irq_enable:
            await self.write("IRQ_ENABLE", self.irq_enable)
        if self.enable_on_start:
            await self.enable()

    async def body(self):
        raise NotImplementedError

    def check(self, condition, message):
        if not condition:
            self.checks(message)
        return condition

    def check_phase(self):
        self.checks.dump(self.logger, "test checks")
        lockstep = self.env.lockstep
        assert not self.checks and not lockstep.errors, (
            f"{len(self.checks)} failed test checks, {len(lockstep.errors)} lock step errors: {lockstep.summary()}")

    # TIME
    @property
    def predictor(self):
        return self.env.scoreboard.predictor

    @property
    def monitor(self):
        return self.env.lockstep.monitor

    def cycle(self):
        return self.env.cycle()

    async def cycles(self, count):
        await ClockCycles(self.env.dut.clk_i, count)

    async def until(self, predicate, limit, what):
        """Wait until predicate() holds after an edge, and fail the test after limit cycles.

        The lock step checks the predicate once per cycle after the models
        have taken the edge, which saves a wake-up per cycle here.
        """
        if predicate():
            return True
        event = Event()
        self.env.lockstep.waiters.append([predicate, event])
        timeout = Timer(limit * CLOCK_PERIOD_PS, "ps")
        if await First(event.wait(), timeout) is timeout:
            self.checks(f"{what} did not happen within {limit} cycles")
            return False
        return True

    # REGISTERS
    async def write(self, name, value, strobe=0xF):
        """Write a register by name and return the transfer as the APB monitor saw it."""
        return await self.env.apb.transfer(address_of(name), value, strobe)

    async def read(self, name):
        """Read a register by name and return the data. The lock step compares it with the register model."""
        transfer = await self.env.apb.transfer(address_of(name))
        if name in self.counters_read:
            self.counters_read[name].append(transfer.rdata)
        return transfer.rdata

    async def enable(self):
        await self.write("CTRL", 1)

    async def disable(self):
        await self.write("CTRL", 0)

    # TRAFFIC
    def queue(self, items):
        self.env.lockstep.queue.extend(items)

    def send(self, blocks, gaps=None, at=None):
        """Queue soft blocks, or (info, soft) pairs, back to back.

        gaps maps a block's place in this call to {beat: idle cycles before
        that beat}, so gaps={1: {0: 9}} sends block 1 nine cycles late. With
        at, the first beat goes in no earlier than edge `at`. Returns the
        indexes of the blocks in self.sent.
        """
        if at is not None:
            self.queue([Until(at)])
        indexes = []
        for place, block in enumerate(blocks):
            info, soft = block if isinstance(block, tuple) else (None, block)
            index = len(self.sent)
            self.sent.append((info, soft))
            beat_gaps = (gaps or {}).get(place)
            self.queue(block_items(pack_input_beats(self.code, soft), beat_gaps, index))
            indexes.append(index)
        return indexes

    def send_beats(self, beats):
        """Queue raw beats as (start, data) pairs, or idle runs as ints, for protocol faults."""
        self.queue([Idle(item) if isinstance(item, int) else Beat(*item) for item in beats])

    def set_valid(self, pattern):
        """Gate every beat with a valid pattern, a callable of the cycle number."""
        self.env.lockstep.queue.valid = pattern

    async def wait_sent(self, limit=None):
        queue = self.env.lockstep.queue
        return await self.until(queue.empty, limit or self.bound, "the input queue to empty")

    async def drain(self, limit=1000):
        """Wait until every block queued has been taken and every complete block has left, and its events counted."""
        if not await self.wait_sent():
            return False
        predictor = self.predictor
        if not await self.until(lambda: not predictor.waiting and not predictor.leaving, limit,
                                "the decoder to drain"):
            return False
        await self.cycles(3)
        return True

    # RESULTS
    async def read_counters(self):
        values = {}
        for name in COUNTERS:
            values[name] = await self.read(name)
        return values

    def check_counters(self):
        """The reads of each counter add up to the events the registers took."""
        counted = self.env.scoreboard.counted
        for name, key in COUNTED.items():
            total = sum(self.counters_read[name])
            self.check(total == counted[key], f"{name} read {total} in all, the model counted {counted[key]}")

    async def finish(self, check_sent=True):
        """Drain, read the counters and the status, check them and log the run's figures."""
        await self.drain()
        await self.read_counters()
        await self.read("IRQ_STATUS")
        await self.read("STATUS")
        self.check_counters()
        if check_sent:
            self.check_blocks_once()
        self.check(not self.predictor.overflows, f"more than two blocks waited at edges {self.predictor.overflows[:4]}")
        self.report()

    def check_blocks_once(self):
        """Every block sent was taken whole and delivered once, in order, with the design's beats as decoded."""
        blocks = self.predictor.blocks
        self.check(len(blocks) == len(self.sent), f"{len(self.sent)} blocks sent, the model took {len(blocks)}")
        for block, (_, soft) in zip(blocks, self.sent):
            if not np.array_equal(block.soft, soft):
                self.checks(f"block {block.index} as taken differs from the block sent")
                break
        delivered = self.predictor.delivered_blocks()
        self.check(len(delivered) == len(blocks), f"{len(delivered)} of {len(blocks)} blocks delivered")
        seen = self.observed_blocks()
        self.check(len(seen) == len(delivered), f"{len(seen)} blocks seen at the output, {len(delivered)} expected")
        for number, ((info, uncorr), block) in enumerate(zip(seen, delivered)):
            if not np.array_equal(info, block.result.info) or uncorr != block.result.uncorr:
                self.checks(f"output block {number} differs from the model's decoding of input block {block.index}")

    def observed_blocks(self):
        """(information bits, uncorrectable flag) of every complete block seen at the output."""
        return [(unpack_output_beats(self.code, beats), uncorr) for beats, uncorr in self.monitor.blocks]

    def latency_range(self):
        return self.predictor.latency_range()

    def output_rate(self, first_block=0):
        """(blocks seen from first_block on, cycles from the first beat of first_block to the last output beat)."""
        starts = self.monitor.start_edges[first_block:]
        beats = self.monitor.beat_edges
        if not starts:
            return 0, 0
        return len(starts), beats[-1] - starts[0] + 1

    def check_latency(self):
        low, high, count = self.latency_range()
        self.check(count > 0, "no block was delivered")
        if count:
            self.check(high <= LATENCY_BOUND, f"latency up to {high} edges, past the bound of {LATENCY_BOUND}")
            late = [block.index for block in self.predictor.delivered_blocks() if block.latency > LATENCY_BOUND]
            self.check(not late, f"blocks {late[:8]} exceeded the latency bound")
        return low, high, count

    def report(self):
        predictor = self.predictor
        delivered = predictor.delivered_blocks()
        low, high, count = self.latency_range()
        corrected = sum(block.result.corrected for block in delivered)
        uncorr = sum(block.result.uncorr for block in delivered)
        waits = [block.wait for block in delivered]
        blocks, span = self.output_rate()
        rate = f", {blocks} blocks over {span} cycles at the output" if blocks > 1 else ""
        self.logger.info(
            f"{count} blocks delivered and compared, latency {low} to {high} edges, wait for a load edge "
            f"{min(waits) if waits else None} to {max(waits) if waits else None} edges, {uncorr} uncorrectable, "
            f"{corrected} corrected bits, {len(predictor.protocol_errors)} protocol errors{rate}")
