from dataclasses import dataclass

import numpy as np

# CODE CONSTANTS
CODE_SIZES = (3, 5, 7)
ALPHA_RESET = (0, 2, 3, 4, 5, 6, 7, 8)
BETA_RESET = (4, 6, 8, 10, 12, 13, 14, 15)
HALF_ITERATIONS = 8
LRP_COUNT = 4
PATTERNS = 1 << LRP_COUNT
Q_MAX = 7
W_MAX = 15
R_PRIME_MAX = 31
NO_METRIC = 1 << 12  # above every metric, marks a missing candidate

# Statistics of decode_lines, called as observer(result, raw_input, raw_ext, corrected_at).
# raw_input and raw_ext are R + E and F - R' before their clamps, and
# corrected_at holds c(t) of each pattern, or -1 where P(t) is 0.
line_observers = []

PATTERN_BITS = (np.arange(PATTERNS)[:, None] >> np.arange(LRP_COUNT)) & 1 == 1
PATTERN_PARITY = PATTERN_BITS.sum(axis=1) & 1
PATTERN_BITS_NONE = np.concatenate([PATTERN_BITS, np.zeros((PATTERNS, 1), dtype=bool)], axis=1)  # column 4: not an LRP


class PcdCode:
    def __init__(self, r=7):
        if r not in CODE_SIZES:
            raise ValueError(f"r must be one of {CODE_SIZES}")
        self.r = r
        self.n = 1 << r
        self.k = self.n - r - 1
        positions = np.arange(self.n)
        self.info_pos = positions[(positions & (positions - 1)) != 0]

    def __repr__(self):
        return f"PcdCode(r={self.r})"

    # ENCODER
    def encode_lines(self, info):
        info = np.asarray(info, dtype=np.uint8) & 1
        if info.shape[-1] != self.k:
            raise ValueError(f"expected {self.k} information bits per line")
        lines = np.zeros(info.shape[:-1] + (self.n,), dtype=np.uint8)
        lines[..., self.info_pos] = info
        syndrome, _ = syndrome_parity(lines)
        for i in range(self.r):
            lines[..., 1 << i] = (syndrome >> i) & 1
        lines[..., 0] = lines[..., 1:].sum(axis=-1) & 1
        return lines

    def encode_line(self, info_bits):
        return self.encode_lines(np.asarray(info_bits).reshape(self.k))

    def encode_block(self, info):
        info = np.asarray(info)
        if info.shape != (self.k, self.k):
            raise ValueError(f"expected a {self.k} x {self.k} information block")
        block = np.zeros((self.n, self.n), dtype=np.uint8)
        block[self.info_pos] = self.encode_lines(info)
        return self.encode_lines(block[self.info_pos].T).T.copy()

    def info_of(self, block):
        return np.asarray(block)[..., self.info_pos[:, None], self.info_pos].astype(np.uint8)

    def syndrome_parity(self, lines):
        return syndrome_parity(lines)

    def random_info(self, rng):
        return rng.integers(0, 2, size=(self.k, self.k), dtype=np.uint8)


def syndrome_parity(lines):
    """Syndrome (XOR of the indices of the ones) and parity of each line along the last axis."""
    # float32 products of small counts are exact and take the fast matrix path
    lines = (np.asarray(lines) & 1).astype(np.float32)
    n = lines.shape[-1]
    index_bits = ((np.arange(n)[:, None] >> np.arange(max(n.bit_length() - 1, 1))) & 1).astype(np.float32)
    counts = (lines @ index_bits).astype(np.int64) & 1
    syndrome = counts @ (1 << np.arange(index_bits.shape[1]))
    parity = lines.sum(axis=-1).astype(np.int64) & 1
    return syndrome, parity


# SOFT VALUES
def soft_from_bits(bits, q=Q_MAX):
    bits = np.asarray(bits).astype(np.uint8) & 1
    q = np.broadcast_to(np.asarray(q, dtype=np.int64), bits.shape)
    if np.any((q < 0) | (q > Q_MAX)):
        raise ValueError("reliability must be 0 to 7")
    return (bits << 3 | q).astype(np.uint8)


def hard_of(soft):
    return (np.asarray(soft) >> 3 & 1).astype(np.uint8)


def reliability_of(soft):
    return (np.asarray(soft) & 7).astype(np.uint8)


def channel_value(soft):
    """Signed channel value R = (1 - 2h)(2q + 1)."""
    soft = np.asarray(soft).astype(np.int32)
    return (1 - 2 * (soft >> 3 & 1)) * (2 * (soft & 7) + 1)


def flip_soft(soft, where, q=Q_MAX):
    """Invert the hard decision at `where` (mask or index) and give those values reliability q."""
    soft = np.array(soft, dtype=np.uint8)
    mask = np.zeros(soft.shape, dtype=bool)
    mask[where] = True
    soft[mask] = ((soft[mask] ^ 8) & 8) | q
    return soft


def with_errors(bits, count, rng, q_wrong=Q_MAX, q_right=Q_MAX):
    """Soft values of a block with `count` distinct positions inverted at reliability q_wrong."""
    bits = np.asarray(bits)
    soft = soft_from_bits(bits, q_right)
    flat = rng.choice(bits.size, size=count, replace=False)
    return flip_soft(soft, np.unravel_index(flat, bits.shape), q_wrong), flat


# CHANNEL
def code_rate(code):
    return (code.k / code.n) ** 2


def noise_sigma(code, ebn0_db):
    return np.sqrt(1.0 / (2.0 * code_rate(code) * 10.0 ** (ebn0_db / 10.0)))


def channel_values(code, bits, ebn0_db, rng):
    """BPSK with amplitude 1 (bit 0 as +1) over AWGN at Eb/N0 for the product-code rate."""
    bits = np.asarray(bits)
    return (1.0 - 2.0 * bits) + noise_sigma(code, ebn0_db) * rng.standard_normal(bits.shape)


def quantize(values):
    values = np.asarray(values)
    q = np.minimum(Q_MAX, np.floor(4.0 * np.abs(values))).astype(np.uint8)
    return ((values < 0).astype(np.uint8) << 3 | q).astype(np.uint8)


def channel_awgn(code, bits, ebn0_db, rng):
    return quantize(channel_values(code, bits, ebn0_db, rng))


# LINE DECODING
@dataclass
class LinesResult:
    ext: np.ndarray  # new W (L, n)
    dec: np.ndarray  # decision D (L, n)
    corrected: np.ndarray  # positions where D differs from h (L,)
    valid_count: np.ndarray  # valid candidates (L,)
    competitor: np.ndarray  # positions with a competitor (L, n)
    lrp: np.ndarray  # L0 to L3 (L, 4)
    metric_dec: np.ndarray  # MD (L,)
    competitor_metric: np.ndarray  # MC, NO_METRIC where there is none (L, n)
    pattern: np.ndarray  # pattern of the decision (L,)
    metric: np.ndarray  # metric of each pattern, NO_METRIC where invalid (L, 16)
    soft_out: np.ndarray  # F, 0 where there is no competitor (L, n)
    r_prime: np.ndarray  # R' (L, n)


def decode_lines(soft, ext, alpha, beta):
    soft = np.asarray(soft).astype(np.int32)
    ext = np.asarray(ext).astype(np.int32)
    if soft.ndim != 2 or soft.shape != ext.shape:
        raise ValueError("soft and ext must both be (lines, n)")
    lines, n = soft.shape
    alpha = int(alpha)
    beta = int(beta)
    hard = soft >> 3 & 1
    received = (1 - 2 * hard) * (2 * (soft & 7) + 1)

    # steps 1 to 3: scaled extrinsic, R', y and a
    scaled = 2 * ((alpha * ext + 8) >> 4)
    raw_input = received + scaled
    r_prime = np.clip(raw_input, -R_PRIME_MAX, R_PRIME_MAX)
    y = (r_prime < 0).astype(np.int32)
    reliability = np.abs(r_prime)

    # step 4
    syndrome, parity = syndrome_parity(y)

    # step 5: four smallest keys, lowest first
    keys = reliability * n + np.arange(n)
    lrp = np.argpartition(keys, LRP_COUNT - 1, axis=1)[:, :LRP_COUNT]
    order = np.argsort(np.take_along_axis(keys, lrp, axis=1), axis=1)
    lrp = np.take_along_axis(lrp, order, axis=1)
    lrp_reliability = np.take_along_axis(reliability, lrp, axis=1)

    # step 6: pattern syndromes, parities and validity
    flipped = np.where(PATTERN_BITS[None], lrp[:, None, :], 0)
    syndrome_t = syndrome[:, None] ^ np.bitwise_xor.reduce(flipped, axis=2)
    parity_t = parity[:, None] ^ PATTERN_PARITY[None]
    corrects = parity_t == 1
    valid = corrects | (syndrome_t == 0)

    # step 7
    in_flip_set = (lrp[:, None, :] == syndrome_t[:, :, None]) & PATTERN_BITS[None]
    in_flip_set = in_flip_set.any(axis=2)
    corrected_reliability = np.take_along_axis(reliability, syndrome_t, axis=1)
    metric = (PATTERN_BITS[None] * lrp_reliability[:, None, :]).sum(axis=2)
    metric += corrects * np.where(in_flip_set, -corrected_reliability, corrected_reliability)
    metric = np.where(valid, metric, NO_METRIC)

    # step 8: argmin keeps the lowest pattern among equal metrics
    line_index = np.arange(lines)
    pattern = np.argmin(metric, axis=1)
    metric_dec = metric[line_index, pattern]

    # Candidates differ from y only at L0 to L3 and at the corrected positions,
    # so every candidate is tracked at these 20 places alone.
    places = np.concatenate([lrp, syndrome_t], axis=1)
    at_lrp = lrp[:, :, None] == syndrome_t[:, None, :]
    lrp_of_place = np.concatenate(
        [np.broadcast_to(np.arange(LRP_COUNT), (lines, LRP_COUNT)),
         np.where(at_lrp.any(axis=1), at_lrp.argmax(axis=1), LRP_COUNT)], axis=1)
    member = PATTERN_BITS_NONE[:, lrp_of_place].transpose(1, 0, 2)
    member = member ^ (corrects[:, :, None] & (syndrome_t[:, :, None] == places[:, None, :]))
    decision_member = member[line_index, pattern]
    dec = y.copy()
    dec[line_index[:, None], places] = np.take_along_axis(y, places, axis=1) ^ decision_member

    # step 9
    differs = (member ^ decision_member[:, None, :]) & valid[:, :, None]
    competitor_places = np.where(differs, metric[:, :, None], NO_METRIC).min(axis=1)
    competitor_metric = np.full((lines, n), NO_METRIC, dtype=metric.dtype)
    competitor_metric[line_index[:, None], places] = competitor_places
    competitor = competitor_metric < NO_METRIC

    # steps 10 and 11
    sign = 1 - 2 * dec
    soft_out = np.where(competitor, sign * (competitor_metric - metric_dec[:, None]), 0)
    raw_ext = soft_out - r_prime
    new_ext = np.where(competitor, np.clip(raw_ext, -W_MAX, W_MAX), sign * beta)

    # step 12
    corrected = (dec != hard).sum(axis=1)

    result = LinesResult(
        ext=new_ext.astype(np.int32),
        dec=dec.astype(np.uint8),
        corrected=corrected,
        valid_count=valid.sum(axis=1),
        competitor=competitor,
        lrp=lrp,
        metric_dec=metric_dec,
        competitor_metric=competitor_metric,
        pattern=pattern,
        metric=metric,
        soft_out=soft_out,
        r_prime=r_prime,
    )
    if line_observers:
        corrected_at = np.where(corrects, syndrome_t, -1)
        for observer in line_observers:
            observer(result, raw_input, raw_ext, corrected_at)
    return result


# BLOCK DECODING
@dataclass
class BlockResult:
    info: np.ndarray  # (k, k)
    uncorr: bool
    corrected: int
    dec: np.ndarray  # (n, n)


def check_tables(alpha_table, beta_table):
    for name, table in (("alpha", alpha_table), ("beta", beta_table)):
        if len(table) != HALF_ITERATIONS or any(not 0 <= int(v) <= 15 for v in table):
            raise ValueError(f"{name} table must hold 8 values of 0 to 15")


def decode_blocks(code, soft, alpha_table=ALPHA_RESET, beta_table=BETA_RESET):
    """Decode a stack of blocks (B, n, n) at once; returns decisions (B, n, n)."""
    check_tables(alpha_table, beta_table)
    soft = np.asarray(soft)
    count, n = soft.shape[0], code.n
    if soft.shape[1:] != (n, n):
        raise ValueError(f"expected blocks of {n} x {n} soft values")
    columns_soft = soft.transpose(0, 2, 1).reshape(count * n, n)
    rows_soft = soft.reshape(count * n, n)
    ext = np.zeros((count, n, n), dtype=np.int32)  # W[i][j] by row i and column j
    for m in range(HALF_ITERATIONS):
        if m % 2 == 0:
            result = decode_lines(rows_soft, ext.reshape(count * n, n), alpha_table[m], beta_table[m])
            ext = result.ext.reshape(count, n, n)
        else:
            line_ext = ext.transpose(0, 2, 1).reshape(count * n, n)
            result = decode_lines(columns_soft, line_ext, alpha_table[m], beta_table[m])
            ext = result.ext.reshape(count, n, n).transpose(0, 2, 1)
    return result.dec.reshape(count, n, n).transpose(0, 2, 1).copy()


def block_outcome(code, soft, dec):
    syndrome, parity = syndrome_parity(dec)
    uncorr = bool(np.any(syndrome != 0) or np.any(parity != 0))
    corrected = int(np.count_nonzero(dec != hard_of(soft)))
    return BlockResult(info=code.info_of(dec), uncorr=uncorr, corrected=corrected, dec=dec)


def decode_block(code, soft, alpha_table=ALPHA_RESET, beta_table=BETA_RESET):
    soft = np.asarray(soft, dtype=np.uint8)
    dec = decode_blocks(code, soft[None], alpha_table, beta_table)[0]
    return block_outcome(code, soft, dec)


# BEATS
def code_size_of_beat(width):
    """r of the code whose input beat, two rows of 4-bit soft values, is width bits wide."""
    for r in CODE_SIZES:
        if width == 2 * 4 << r:
            return r
    raise ValueError(f"an input beat of {width} bits fits no code size of {CODE_SIZES}")


def pack_input_beats(code, soft):
    soft = np.asarray(soft, dtype=np.uint8)
    if soft.shape != (code.n, code.n):
        raise ValueError(f"expected {code.n} x {code.n} soft values")
    beats = []
    for beat in range(code.n // 2):
        nibbles = soft[2 * beat : 2 * beat + 2].reshape(-1) & 15
        data = (nibbles[0::2] | nibbles[1::2] << 4).astype(np.uint8)
        beats.append(int.from_bytes(data.tobytes(), "little"))
    return beats


def unpack_input_beats(code, beats):
    soft = np.zeros((code.n, code.n), dtype=np.uint8)
    for beat, value in enumerate(beats):
        data = np.frombuffer(int(value).to_bytes(code.n, "little"), dtype=np.uint8)
        nibbles = np.stack([data & 15, data >> 4], axis=1).reshape(-1)
        soft[2 * beat : 2 * beat + 2] = nibbles.reshape(2, code.n)
    return soft


def pack_output_beats(code, info):
    info = np.asarray(info, dtype=np.uint8)
    if info.shape != (code.k, code.k):
        raise ValueError(f"expected {code.k} x {code.k} information bits")
    beats = []
    for beat in range(code.k // 2):
        bits = info[2 * beat : 2 * beat + 2].reshape(-1) & 1
        data = np.packbits(bits, bitorder="little")
        beats.append(int.from_bytes(data.tobytes(), "little"))
    return beats


def unpack_output_beats(code, beats):
    info = np.zeros((code.k, code.k), dtype=np.uint8)
    for beat, value in enumerate(beats):
        data = np.frombuffer(int(value).to_bytes((2 * code.k + 7) // 8, "little"), dtype=np.uint8)
        bits = np.unpackbits(data, bitorder="little")[: 2 * code.k]
        info[2 * beat : 2 * beat + 2] = bits.reshape(2, code.k)
    return info
