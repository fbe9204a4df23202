from kpf_model.pcd_predict import LOAD_SPACING
from kpf_pcd_env import LATENCY_BOUND, PcdBaseTest, RandomValid

CYCLES_PER_BLOCK = 64            # input beats of a block, and the sustained rate at the output
LIGHT_DB = 6.0                   # Eb/N0 of the blocks that carry a few channel errors


class Rate(PcdBaseTest):
    """Blocks back to back or with gaps in valid, counted at the output.

    Each block is compared beat for beat, so none is lost, repeated or
    reordered. The latency of every block, from its last input beat to its
    first output beat, is held to the bound, and the output rate is taken
    over the cycles from the first to the last output beat.
    """

    blocks = 200
    valid_probability = None
    late = {}                        # block: idle cycles before its first beat
    check_rate = True
    rate_from = 0                    # first block of the rate measurement

    def first_edge(self):
        return None

    def blocks_to_send(self):
        return [self.maker.awgn(LIGHT_DB) if number % 2 else self.maker.clean() for number in range(self.blocks)]

    async def body(self):
        if self.valid_probability is not None:
            self.set_valid(RandomValid(self.valid_probability, self.seed))
        self.send(self.blocks_to_send(), gaps={block: {0: cycles} for block, cycles in self.late.items()},
                  at=self.first_edge())
        await self.finish()

        low, high, count = self.check_latency()
        delivered = self.predictor.delivered_blocks()
        waits = [block.wait for block in delivered]
        self.logger.info(f"latency {low} to {high} edges over {count} blocks (bound {LATENCY_BOUND}), wait for a load "
                         f"edge {min(waits)} to {max(waits)} edges")
        if len(delivered) > 1:
            self.logger.info(f"block 1: last beat at edge {delivered[1].last_edge}, edge 0 at {self.predictor.origin}")
        seen, _ = self.output_rate()
        self.check(seen == self.blocks, f"{seen} of {self.blocks} blocks seen at the output")
        blocks, span = self.output_rate(self.rate_from)
        self.logger.info(f"output rate from block {self.rate_from}: {blocks} blocks over {span} cycles, "
                         f"{span / max(blocks, 1):.2f} cycles per block")
        if self.check_rate:
            # The first and the last block of the window may wait for their
            # load edges differently, so the span may exceed 64 cycles per
            # block by the spread of the latencies in the window.
            latencies = [block.latency for block in delivered[self.rate_from:]]
            allowed = CYCLES_PER_BLOCK * blocks + max(latencies) - min(latencies)
            self.check(span <= allowed, f"{blocks} blocks took {span} cycles at the output, more than {allowed}")


class Burst(Rate):
    """Block 0, then block 1 ending `delay` cycles late, then 200 blocks back to back.

    Block 1's last beat is placed on a load edge, the phase at which the
    blocks that follow wait longest for a free array.
    """

    blocks = 202
    delay = 0
    rate_from = 2
    bound = 202 * 64 + 3000

    def build_phase(self):
        super().build_phase()
        self.late = {1: self.delay}

    def first_edge(self):
        block_one_last = 2 * CYCLES_PER_BLOCK - 1 + self.delay
        first = self.cycle() + 4
        return first + (self.predictor.origin - first - block_one_last) % LOAD_SPACING
