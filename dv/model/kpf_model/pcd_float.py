import itertools

import numpy as np

# Chase-Pyndiah decoding in floating point, written from R. Pyndiah, "Near-optimum
# decoding of product codes: block turbo codes", IEEE Transactions on
# Communications, 1998. It sets the coding performance that the bit-exact
# decoder is measured against, and shares no code with it.

ALPHA = (0.0, 0.2, 0.3, 0.5, 0.7, 0.9, 1.0, 1.0)
BETA = (0.2, 0.4, 0.6, 0.8, 1.0, 1.0, 1.0, 1.0)
LEAST_RELIABLE = 4
TEST_PATTERNS = np.array(list(itertools.product((0, 1), repeat=LEAST_RELIABLE)), dtype=bool)


class HammingLine:
    """Algebraic decoder of the extended Hamming line code, N = 2^r."""

    def __init__(self, r):
        self.n = 1 << r
        index = np.arange(self.n)
        self.check = ((index[:, None] >> np.arange(r)) & 1).astype(np.float32)
        self.weights = 1 << np.arange(r)

    def correct(self, words):
        # Hamming part on positions 1 to N - 1, then the overall parity rebuilt
        words = words.copy()
        counts = words.astype(np.float32) @ self.check
        syndrome = (counts.astype(np.int64) & 1) @ self.weights
        flat = words.reshape(-1, self.n)
        rows = np.arange(flat.shape[0])
        position = syndrome.reshape(-1)
        flat[rows, position] ^= position != 0
        flat[:, 0] = flat[:, 1:].sum(axis=1) & 1
        return flat.reshape(words.shape)


def soft_in_soft_out(line_code, r_in, beta):
    """One Chase-Pyndiah pass over lines r_in (L, n); returns extrinsic (L, n) and decisions."""
    count, n = r_in.shape
    hard = r_in < 0

    # test patterns on the least reliable positions
    order = np.argsort(np.abs(r_in), axis=1, kind="stable")[:, :LEAST_RELIABLE]
    tests = np.repeat(hard[:, None, :], len(TEST_PATTERNS), axis=1)
    line_index = np.arange(count)[:, None]
    for b in range(LEAST_RELIABLE):
        tests[line_index, :, order[:, b : b + 1]] ^= TEST_PATTERNS[None, :, b]
    codewords = line_code.correct(tests)

    # squared Euclidean distance of each codeword to the input
    signal = 1.0 - 2.0 * codewords
    distance = ((r_in[:, None, :] - signal) ** 2).sum(axis=2)
    best = np.argmin(distance, axis=1)
    decision = codewords[np.arange(count), best]
    decision_signal = 1.0 - 2.0 * decision
    best_distance = distance[np.arange(count), best]

    # nearest competing codeword at each position
    disagree = codewords != decision[:, None, :]
    competitor = np.where(disagree, distance[:, :, None], np.inf).min(axis=1)
    has_competitor = np.isfinite(competitor)
    gap = np.where(has_competitor, competitor - best_distance[:, None], 0.0)
    # Without a competitor the extrinsic value is beta times the decision
    # itself, as in the paper, and the input is not subtracted from it.
    extrinsic = np.where(has_competitor, gap / 4.0 * decision_signal - r_in, beta * decision_signal)
    return extrinsic, decision


def decode_float_blocks(r, received, alpha=ALPHA, beta=BETA):
    """Decode channel values (B, n, n); returns the decided code bits (B, n, n)."""
    line_code = HammingLine(r)
    received = np.asarray(received, dtype=np.float64)
    count, n, _ = received.shape
    extrinsic = np.zeros_like(received)
    for m in range(len(alpha)):
        columns = m % 2 == 1
        block_in = received + alpha[m] * extrinsic
        if columns:
            block_in = block_in.transpose(0, 2, 1)
        lines_ext, lines_dec = soft_in_soft_out(line_code, block_in.reshape(count * n, n), beta[m])
        lines_ext = lines_ext.reshape(count, n, n)
        decision = lines_dec.reshape(count, n, n)
        if columns:
            lines_ext = lines_ext.transpose(0, 2, 1)
            decision = decision.transpose(0, 2, 1)
        scale = np.abs(lines_ext).mean(axis=(1, 2), keepdims=True)
        extrinsic = lines_ext / np.where(scale > 0, scale, 1.0)
    return decision.astype(np.uint8)


def decode_float_block(r, received, alpha=ALPHA, beta=BETA):
    return decode_float_blocks(r, np.asarray(received)[None], alpha, beta)[0]
