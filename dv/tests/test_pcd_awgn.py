import numpy as np
import pyuvm

from kpf_model.pcd_code import channel_awgn, decode_block
from kpf_pcd_env import PcdBaseTest, RandomValid

SWEEP_DB = (3.5, 3.75, 3.9, 4.0, 4.1, 4.2, 4.3, 4.5, 5.0, 6.0, 7.0)
SWEEP_BLOCKS = 12
SWEEP_SEED = 8200
FALLBACK_DB = {"corrected": 6.0, "threshold": 4.25, "past": 3.5}
SWEEP = {}


def sweep(code):
    """Model outcome at each Eb/N0 of the sweep: (blocks decoded to the information sent, uncorrectable blocks)."""
    if SWEEP:
        return SWEEP
    rng = np.random.default_rng(SWEEP_SEED)
    for ebn0 in SWEEP_DB:
        infos = [rng.integers(0, 2, size=(code.k, code.k), dtype=np.uint8) for _ in range(SWEEP_BLOCKS)]
        right = uncorr = 0
        for info in infos:
            result = decode_block(code, channel_awgn(code, code.encode_block(info), ebn0, rng))
            uncorr += int(result.uncorr)
            right += int(np.array_equal(result.info, info))
        SWEEP[ebn0] = (right, uncorr)
    return SWEEP


def channel_point(code, regime):
    """The Eb/N0 of a regime as the model's sweep places it, or None when the sweep has no such point.

    The corrected point is the lowest at which at most one block of the
    sweep is flagged or wrong. The past point is the highest at which every
    block is flagged, below a point at which some block is not. The
    threshold point lies between them and splits the blocks most evenly.
    """
    outcome = sweep(code)
    corrected = [ebn0 for ebn0, (right, uncorr) in outcome.items() if right >= SWEEP_BLOCKS - 1 and uncorr <= 1]
    passing = [ebn0 for ebn0, (_, uncorr) in outcome.items() if uncorr < SWEEP_BLOCKS]
    past = [ebn0 for ebn0, (_, uncorr) in outcome.items()
            if uncorr == SWEEP_BLOCKS and passing and ebn0 < min(passing)]
    if regime == "corrected":
        return min(corrected) if corrected else None
    if regime == "past":
        return max(past) if past else None
    between = [ebn0 for ebn0, (_, uncorr) in outcome.items() if 0 < uncorr < SWEEP_BLOCKS
               and (not past or ebn0 > max(past)) and (not corrected or ebn0 < min(corrected))]
    if not between:
        return None
    return min(between, key=lambda ebn0: abs(outcome[ebn0][1] - SWEEP_BLOCKS / 2))


class ChannelPoint(PcdBaseTest):
    """Blocks over AWGN at one point of the model's sweep, with light gaps in valid.

    The lock step compares every bit and flag with the model, and the
    counters read at the end must add up to the model's counts. The test
    also checks that the model's outcome fits the regime it was placed in.
    """

    regime = None
    blocks = 16
    bound = 16 * 80 + 3000

    async def body(self):
        outcome = sweep(self.code)
        self.logger.info("model sweep, blocks right and uncorrectable of " + str(SWEEP_BLOCKS) + ": " +
                         ", ".join(f"{ebn0} dB {right}/{uncorr}" for ebn0, (right, uncorr) in outcome.items()))
        ebn0 = channel_point(self.code, self.regime)
        if not self.check(ebn0 is not None, f"the model's sweep has no {self.regime} point"):
            ebn0 = FALLBACK_DB[self.regime]
        self.logger.info(f"{self.regime} point at {ebn0} dB")

        sent = [self.maker.awgn(ebn0) for _ in range(self.blocks)]
        self.set_valid(RandomValid(0.9, self.seed))
        self.send(sent)
        await self.finish()

        results = [block.result for block in self.predictor.delivered_blocks()]
        right = sum(np.array_equal(result.info, info) for result, (info, _) in zip(results, sent))
        uncorr = sum(result.uncorr for result in results)
        channel = sum(int(np.count_nonzero((soft >> 3) != self.code.encode_block(info))) for info, soft in sent)
        self.logger.info(f"{ebn0} dB: {channel} channel bit errors in {self.blocks} blocks, the model decodes "
                         f"{right} to the information sent and flags {uncorr}, "
                         f"{sum(result.corrected for result in results)} corrected bits")
        if self.regime == "corrected":
            self.check(right >= self.blocks - 1 and uncorr <= 1,
                       f"at {ebn0} dB the model decodes {right} of {self.blocks} blocks right and flags {uncorr}")
        elif self.regime == "threshold":
            self.check(0 < uncorr < self.blocks, f"at {ebn0} dB the model flags {uncorr} of {self.blocks} blocks")
        else:
            self.check(uncorr >= self.blocks // 2,
                       f"at {ebn0} dB the model flags only {uncorr} of {self.blocks} blocks")


@pyuvm.test()
class AwgnCorrected(ChannelPoint):
    seed = 8201
    regime = "corrected"


@pyuvm.test()
class AwgnThreshold(ChannelPoint):
    seed = 8202
    regime = "threshold"


@pyuvm.test()
class AwgnPast(ChannelPoint):
    seed = 8203
    regime = "past"
