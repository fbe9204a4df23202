import pyuvm

from kpf_model.pcd_regs import IRQ_PROTO, IRQ_UNCORR
from kpf_pcd_env import Idle
from test_pcd_registers import INPUT_BEATS, DirectedTest


class ProtocolTest(DirectedTest):
    """Input faults under traffic, each followed by blocks that must come through.

    After each fault the test reads PROTO_ERRORS and IRQ_STATUS, checks that
    the model's irq_o is high with PROTO enabled, clears the bit and checks
    that irq_o falls. The lock step compares every beat, read and irq_o
    cycle with the models.
    """

    bound = 8000

    async def settle_errors(self, expected, what):
        """Drain, then check and clear the protocol errors counted since the last call."""
        await self.drain()
        count = await self.expect_read("PROTO_ERRORS", expected, what)
        status = (await self.access("IRQ_STATUS")).rdata
        self.check(bool(status & IRQ_PROTO) == bool(expected), f"{what}: IRQ_STATUS reads 0x{status:x} after "
                                                                f"{count} protocol errors")
        enabled = (await self.access("IRQ_ENABLE")).rdata
        self.check(self.expected_irq() == int(bool(status & enabled)),
                   f"{what}: the model's irq_o is {self.expected_irq()} with status 0x{status:x}, enable 0x{enabled:x}")
        await self.access("IRQ_STATUS", IRQ_PROTO | IRQ_UNCORR)
        await self.cycles(3)
        self.check(self.expected_irq() == 0, f"{what}: the model's irq_o is high after the W1C")
        return count

    def taken_count(self):
        return len(self.predictor.blocks)

    def gap(self, low=0, high=12):
        count = self.rng.randint(low, high)
        return [Idle(count)] if count else []


# START OF BLOCK IN MID-BLOCK
@pyuvm.test()
class StartInBlock(ProtocolTest):
    """A start of block after 1, 63 and a random number of beats of a block, with and without a gap before it.

    Each partial block is dropped with one protocol error and the block that
    starts there is decoded.
    """

    seed = 9501

    async def body(self):
        self.trace_irq()
        cuts = [1, INPUT_BEATS - 1, self.rng.randint(2, INPUT_BEATS - 2), self.rng.randint(2, INPUT_BEATS - 2)]
        self.send([self.correctable()])
        for cut in cuts:
            partial = self.block_beats(self.correctable()[1])[:cut]
            self.send_beats(partial)
            self.queue(self.gap())
            self.send([self.correctable()])
        await self.settle_errors(len(cuts), f"after starts at beats {cuts}")

        # recovery
        self.send([self.correctable(), self.uncorrectable()])
        await self.settle_errors(0, "after two whole blocks")
        self.logger.info(f"partial blocks of {cuts} beats dropped")
        await self.finish()
        self.log_irq()


# BEAT WITHOUT A START
@pyuvm.test()
class BeatWhileIdle(ProtocolTest):
    """Beats without a start while hunting after reset, which are dropped quietly, and while idle, which are errors."""

    seed = 9502

    async def body(self):
        self.trace_irq()
        hunting = self.rng.randint(1, 40)
        self.send_beats(self.stray_beats(hunting))
        self.send([self.correctable()])
        await self.settle_errors(0, f"after {hunting} beats without a start after reset")

        idle = []
        for _ in range(3):
            count = self.rng.randint(1, 5)
            idle.append(count)
            for beat in self.stray_beats(count):
                self.queue(self.gap(0, 3))
                self.send_beats([beat])
            self.queue(self.gap())
            self.send([self.correctable()])
        await self.settle_errors(sum(idle), f"after {idle} beats without a start while idle")

        # recovery
        self.send([self.uncorrectable(), self.correctable()])
        await self.settle_errors(0, "after two whole blocks")
        await self.finish()
        self.log_irq()


# DISABLE
@pyuvm.test()
class DisableInTraffic(ProtocolTest):
    """CTRL.EN cleared with a block partly received, and with one block waiting and one in decoding.

    Each disabling write ends at the edge of a beat, which the decoder still
    takes. The partial block is dropped without an error, the complete ones
    are decoded and delivered, and the beats that follow are ignored until
    the decoder is enabled and sees a start.
    """

    seed = 9503
    irq_enable = IRQ_PROTO

    async def body(self):
        self.trace_irq()

        # a partial block
        cut = self.rng.randint(2, INPUT_BEATS - 2)
        start = self.next_block_edge(16)
        beats = self.block_beats(self.correctable()[1])
        self.send_at(start, blocks=[self.correctable()])
        self.send_at(start + INPUT_BEATS, beats=beats)
        await self.access_at(start + INPUT_BEATS + cut - 1, "CTRL", 0)
        await self.cycles(2)
        partial = [block for block in self.predictor.blocks if block.last_edge >= start + INPUT_BEATS]
        self.check(not partial and self.predictor.state == "hunting",
                   f"the model took a block or is {self.predictor.state} after a disable at beat {cut}")
        await self.wait_sent()
        await self.access("CTRL", 1)
        self.send_beats(self.stray_beats(self.rng.randint(1, 6)))
        self.send([self.correctable()])
        await self.settle_errors(0, f"after a disable at beat {cut} of a block")

        # one block waiting and one in decoding
        start = self.next_block_edge(16)
        plan = self.planned(start, 2)
        last = plan[1][0]
        self.send_at(start, blocks=[self.uncorrectable(), self.correctable()])
        self.send_at(last + 1, beats=self.block_beats(self.correctable()[1]))
        await self.access_at(last, "CTRL", 0)
        await self.cycles(1)
        waiting = [block.index for block in self.predictor.waiting]
        self.check(len(waiting) == 1, f"blocks {waiting} wait after the disable, the test expected one")
        self.logger.info(f"disabled at the last beat of block {self.predictor.blocks[-1].index}, waiting {waiting}")
        await self.drain()
        self.check_plan(self.predictor.blocks[-2:], plan)
        delivered = [block.index for block in self.predictor.delivered_blocks()[-2:]]
        self.check(delivered == [block.index for block in self.predictor.blocks[-2:]],
                   f"the blocks complete at the disable were not delivered, the model delivered {delivered} last")
        await self.access("CTRL", 1)
        self.send([self.correctable()])
        await self.settle_errors(0, "after a disable with complete blocks")
        await self.finish()
        self.log_irq()


# ENABLE IN MID-BLOCK
@pyuvm.test()
class EnableInBlock(ProtocolTest):
    """CTRL.EN set in mid-block, one edge before a start, and at the edge of a start, with traffic running.

    The decoder hunts: the rest of a block is dropped without an error, and
    the first block it takes is the one whose start comes after the enable.
    """

    seed = 9504
    enable_on_start = False

    async def body(self):
        self.trace_irq()
        cases = [("mid-block", self.rng.randint(1, INPUT_BEATS - 3)), ("one edge before a start", INPUT_BEATS - 1),
                 ("at a start", INPUT_BEATS)]
        self.rng.shuffle(cases)
        for name, offset in cases:
            # three blocks from `start`, and the enabling write ends `offset` edges after the first start
            start = self.next_block_edge(16)
            first = self.correctable()
            rest = [self.correctable() for _ in range(2)]
            taken_before = self.taken_count()
            self.send_at(start, beats=self.block_beats(first[1]))
            if offset == INPUT_BEATS:
                self.send_at(start + INPUT_BEATS, beats=self.block_beats(rest[0][1]))
                self.send_at(start + 2 * INPUT_BEATS, blocks=rest[1:])
                expected = 1
            else:
                self.send_at(start + INPUT_BEATS, blocks=rest)
                expected = 2
            await self.access_at(start + offset, "CTRL", 1)
            await self.drain()
            taken = self.taken_count() - taken_before
            self.check(taken == expected, f"enable {name} ({offset} edges after a start): the model took {taken} "
                                          f"blocks, the test expected {expected}")
            await self.settle_errors(0, f"after an enable {name}")
            await self.access("CTRL", 0)
        self.logger.info(f"enabled {', '.join(f'{name} ({offset} edges after a start)' for name, offset in cases)}")
        await self.finish()
        self.log_irq()


# UNCORRECTABLE BLOCK
@pyuvm.test()
class UncorrectableBlock(ProtocolTest):
    """Uncorrectable blocks among correctable ones, with only UNCORR enabled.

    UNCORR_BLOCKS and IRQ_STATUS.UNCORR follow the model, irq_o rises for
    them and falls on the W1C, and the correctable blocks after them come
    out unflagged.
    """

    seed = 9505
    irq_enable = IRQ_UNCORR

    async def body(self):
        self.trace_irq()
        ebn0 = [round(self.rng.uniform(1.0, 3.0), 2) for _ in range(3)]
        rounds = [[self.correctable(), self.uncorrectable(ebn0[0]), self.uncorrectable(ebn0[1]), self.correctable()],
                  [self.uncorrectable(ebn0[2]), self.correctable(), self.correctable()]]
        for number, blocks in enumerate(rounds):
            flagged = sum(self.decoded(block).uncorr for block in blocks)
            self.send(blocks)
            await self.drain()
            await self.expect_read("UNCORR_BLOCKS", flagged, f"round {number}")
            await self.expect_read("BLOCKS", len(blocks), f"round {number}")
            await self.expect_read("IRQ_STATUS", IRQ_UNCORR, f"round {number}")
            self.check(self.expected_irq() == 1, f"round {number}: the model's irq_o is low with UNCORR pending")
            await self.access("IRQ_STATUS", IRQ_UNCORR)
            await self.cycles(3)
            self.check(self.expected_irq() == 0, f"round {number}: the model's irq_o is high after the W1C")

        # recovery
        self.send([self.correctable(), self.correctable()])
        await self.drain()
        await self.expect_read("UNCORR_BLOCKS", 0, "after correctable blocks")
        await self.expect_read("PROTO_ERRORS", 0, "after every round")
        self.logger.info(f"uncorrectable blocks at Eb/N0 {ebn0} dB")
        await self.finish()
        self.check(self.log_irq() == len(rounds), f"irq_o rose {self.log_irq()} times for {len(rounds)} rounds")
