import numpy as np
import pyuvm

from kpf_model.pcd_code import ALPHA_RESET, BETA_RESET, channel_value, decode_lines, flip_soft, soft_from_bits
from kpf_pcd_env import PcdBaseTest, pack_table


def half_iterations(code, soft, alpha=ALPHA_RESET, beta=BETA_RESET):
    """Each half-iteration of the model's block decoding, with R + E and F - R' before they are clamped.

    Yields (m, lines result, R + E, F - R'), with the lines in their own
    orientation (rows for even m, columns for odd m).
    """
    n = code.n
    ext = np.zeros((n, n), dtype=np.int32)
    for m in range(8):
        rows = m % 2 == 0
        lines_soft = soft if rows else soft.T
        lines_ext = ext if rows else ext.T
        raw_input = channel_value(lines_soft) + 2 * ((alpha[m] * lines_ext + 8) >> 4)
        result = decode_lines(lines_soft, lines_ext, alpha[m], beta[m])
        magnitude = np.where(result.competitor, result.competitor_metric - result.metric_dec[:, None], beta[m])
        raw_output = (1 - 2 * result.dec.astype(np.int32)) * magnitude - result.r_prime
        yield m, result, raw_input, raw_output
        ext = result.ext if rows else result.ext.T


class Corner(PcdBaseTest):
    """A few crafted blocks, each drained and followed by a read of every counter.

    The lock step compares every output beat and every read with the
    models, so each block's count and flag is checked on its own. Each test
    also checks on the model that its blocks reach the corner they are made
    for.
    """

    bound = 6000
    alpha = ALPHA_RESET
    beta = BETA_RESET

    def make_blocks(self):
        raise NotImplementedError

    def reaches(self, softs):
        """A message when the blocks miss the corner, else None."""
        return None

    async def body(self):
        if self.alpha != ALPHA_RESET:
            await self.write("ALPHA", pack_table(self.alpha))
        if self.beta != BETA_RESET:
            await self.write("BETA", pack_table(self.beta))
        blocks = self.make_blocks()
        softs = [soft for _, soft in blocks]
        missed = self.reaches(softs)
        self.check(missed is None, f"the stimulus misses its corner: {missed}")
        for block in blocks:
            self.send([block])
            await self.drain()
            await self.read_counters()
        await self.finish()
        for block in self.predictor.delivered_blocks():
            result = block.result
            self.logger.info(f"block {block.index}: uncorrectable {int(result.uncorr)}, {result.corrected} corrected "
                             f"bits, latency {block.latency}")

    # CONSTRUCTION
    def positions(self, count, rows=None):
        """count distinct (row, column) positions, in the given rows when named."""
        n = self.code.n
        chosen = set()
        while len(chosen) < count:
            row = self.rng.choice(rows) if rows else self.rng.randrange(n)
            chosen.add((row, self.rng.randrange(n)))
        return sorted(chosen)

    def lines_at_first(self, soft):
        return next(half_iterations(self.code, soft, self.alpha, self.beta))[1]


@pyuvm.test()
class ZeroReliability(Corner):
    """Every soft value at reliability 0: a clean block, one with hard errors, and one of random bits."""

    seed = 8401

    def make_blocks(self):
        clean = self.maker.clean(q=0)
        info, soft = self.maker.clean(q=0)
        errors = self.positions(24)
        rows, columns = zip(*errors)
        soft = flip_soft(soft, (np.array(rows), np.array(columns)), 0)
        noise = soft_from_bits(self.maker.rng.integers(0, 2, size=soft.shape), 0)
        return [clean, (info, soft), (None, noise)]

    def reaches(self, softs):
        if any(np.any(soft & 7) for soft in softs):
            return "a reliability is not 0"
        return None


@pyuvm.test()
class LrpTies(Corner):
    """Equal reliabilities in whole lines, so the least reliable positions are chosen by position alone."""

    seed = 8402

    def make_blocks(self):
        blocks = [self.maker.clean(q=3)]
        blocks.append(self.maker.with_errors(self.positions(16), q_wrong=3, q_right=3))
        info, soft = self.maker.with_errors(self.positions(12), q_wrong=1, q_right=5)
        # five positions of a few rows at reliability 1, one more than the search keeps
        for row in self.rng.sample(range(self.code.n), 8):
            columns = self.rng.sample(range(self.code.n), 5)
            soft[row, columns] = (soft[row, columns] & 8) | 1
        blocks.append((info, soft))
        return blocks

    def reaches(self, softs):
        for soft in softs:
            result = self.lines_at_first(soft)
            reliability = np.sort(np.abs(result.r_prime), axis=1)
            if not np.any(reliability[:, 3] == reliability[:, 4]):
                return "no line has a tie across the fourth least reliable position"
        return None


@pyuvm.test()
class MetricTies(Corner):
    """Lines at equal distance from two codewords, so two candidates share the least metric.

    Positions a, b, c and d with a ^ b = c ^ d get reliability 0, and the
    bits at a and b are wrong. Flipping a and b or c and d gives codewords
    of equal metric, and the lower pattern number must win.
    """

    seed = 8403

    def make_blocks(self):
        n = self.code.n
        blocks = []
        for _ in range(3):
            info, soft = self.maker.clean(q=6)
            for row in self.rng.sample(range(n), 10):
                a, b, c = self.rng.sample(range(1, n), 3)
                d = a ^ b ^ c
                if len({a, b, c, d}) < 4 or d == 0:
                    continue
                soft[row, [a, b, c, d]] = (soft[row, [a, b, c, d]] & 8) | 0
                soft[row, [a, b]] ^= 8
            blocks.append((info, soft))
        return blocks

    def reaches(self, softs):
        for soft in softs:
            result = self.lines_at_first(soft)
            tied = result.competitor & (result.competitor_metric == result.metric_dec[:, None])
            if not tied.any():
                return "no line has two codewords of equal least metric"
        return None


@pyuvm.test()
class WrongFullReliability(Corner):
    """Wrong bits that arrive at reliability 7, one or two in a row."""

    seed = 8404

    def make_blocks(self):
        n = self.code.n
        single = [(row, self.rng.randrange(n)) for row in self.rng.sample(range(n), 12)]
        double = []
        for row in self.rng.sample(range(n), 6):
            double += [(row, column) for column in self.rng.sample(range(n), 2)]
        return [self.maker.with_errors(single), self.maker.with_errors(double),
                self.maker.with_errors(self.positions(3))]


@pyuvm.test()
class Saturation(Corner):
    """alpha and beta at 15 in every half-iteration, so R' and W reach their clamps."""

    seed = 8405
    alpha = (15,) * 8
    beta = (15,) * 8

    def make_blocks(self):
        return [self.maker.clean(q=7), self.maker.with_errors(self.positions(20), q_wrong=7),
                self.maker.random_reliability()]

    def reaches(self, softs):
        input_clamped = output_clamped = False
        for soft in softs:
            for _, _, raw_input, raw_output in half_iterations(self.code, soft, self.alpha, self.beta):
                input_clamped |= bool(np.any(np.abs(raw_input) > 31))
                output_clamped |= bool(np.any(np.abs(raw_output) > 15))
        if not input_clamped:
            return "R + E stays within 31"
        if not output_clamped:
            return "F - R' stays within 15"
        return None


@pyuvm.test()
class SingleAndDoubleErrors(Corner):
    """Rows with one wrong bit and rows with two, at low and middle reliabilities."""

    seed = 8406

    def make_blocks(self):
        n = self.code.n
        blocks = []
        for per_row in (1, 2):
            rows = self.rng.sample(range(n), 10)
            errors = [(row, column) for row in rows for column in self.rng.sample(range(n), per_row)]
            info, soft = self.maker.with_errors(errors, q_wrong=self.rng.randint(1, 4), q_right=7)
            blocks.append((info, soft))
        info, soft = self.maker.random_reliability(2, 7)
        rows = self.rng.sample(range(n), 12)
        errors = [(row, column) for row in rows for column in self.rng.sample(range(n), 1 + row % 2)]
        rows_of, columns_of = zip(*errors)
        blocks.append((info, flip_soft(soft, (np.array(rows_of), np.array(columns_of)), 2)))
        return blocks


@pyuvm.test()
class FourErrorSquare(Corner):
    """Four wrong bits at the corners of a rectangle, which no single row or column decoding sees as one error."""

    seed = 8407

    def make_blocks(self):
        n = self.code.n
        blocks = []
        for q_wrong in (7, 3, 1):
            top, bottom = sorted(self.rng.sample(range(n), 2))
            left, right = sorted(self.rng.sample(range(n), 2))
            corners = [(top, left), (top, right), (bottom, left), (bottom, right)]
            blocks.append(self.maker.with_errors(corners, q_wrong=q_wrong))
        return blocks


@pyuvm.test()
class WrongRow(Corner):
    """A whole row inverted, at full and at low reliability."""

    seed = 8408

    def make_blocks(self):
        n = self.code.n
        blocks = []
        for q_wrong in (7, 2):
            row = self.rng.randrange(n)
            blocks.append(self.maker.with_errors([(row, column) for column in range(n)], q_wrong=q_wrong))
        return blocks
