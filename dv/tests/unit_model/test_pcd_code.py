import math

import numpy as np
import pytest

from kpf_model.pcd_code import (
    ALPHA_RESET,
    BETA_RESET,
    NO_METRIC,
    PcdCode,
    channel_awgn,
    channel_value,
    channel_values,
    decode_block,
    decode_blocks,
    decode_lines,
    flip_soft,
    noise_sigma,
    pack_input_beats,
    pack_output_beats,
    quantize,
    soft_from_bits,
    syndrome_parity,
    unpack_input_beats,
    unpack_output_beats,
    with_errors,
)


# PLAIN READING OF THE LINE STEPS
# One line and one pattern at a time, with whole candidate vectors, kept apart
# from the model's vectorized code on purpose.
def reference_line(soft, ext, alpha, beta):
    n = len(soft)
    hard = [int(value) >> 3 & 1 for value in soft]
    received = [(1 - 2 * h) * (2 * (int(value) & 7) + 1) for h, value in zip(hard, soft)]
    scaled = [2 * ((alpha * int(w) + 8) // 16) for w in ext]
    r_prime = [max(-31, min(31, value + e)) for value, e in zip(received, scaled)]
    y = [1 if value < 0 else 0 for value in r_prime]
    a = [abs(value) for value in r_prime]

    syndrome = 0
    for j in range(n):
        if y[j]:
            syndrome ^= j
    parity = sum(y) % 2

    least = sorted(range(n), key=lambda j: (a[j], j))[:4]

    candidates = []
    metrics = {}
    for t in range(16):
        flips = [least[b] for b in range(4) if t >> b & 1]
        syndrome_t = syndrome
        for position in flips:
            syndrome_t ^= position
        parity_t = parity ^ (len(flips) % 2)
        candidate = list(y)
        for position in flips:
            candidate[position] ^= 1
        if parity_t == 1:
            corrected = syndrome_t
            candidate[corrected] ^= 1
            metric = sum(a[position] for position in flips)
            metric += -a[corrected] if corrected in flips else a[corrected]
        elif syndrome_t == 0:
            metric = sum(a[position] for position in flips)
        else:
            continue
        assert metric == sum(a[j] for j in range(n) if candidate[j] != y[j])
        candidates.append((metric, t, candidate))
        metrics[t] = metric

    metric_dec, pattern, decision = min(candidates, key=lambda item: (item[0], item[1]))

    competitor = [None] * n
    for metric, _, candidate in candidates:
        for j in range(n):
            if candidate[j] != decision[j] and (competitor[j] is None or metric < competitor[j]):
                competitor[j] = metric

    soft_out, new_ext = [], []
    for j in range(n):
        sign = 1 - 2 * decision[j]
        if competitor[j] is None:
            soft_out.append(0)
            new_ext.append(sign * beta)
        else:
            soft_out.append(sign * (competitor[j] - metric_dec))
            new_ext.append(max(-15, min(15, soft_out[j] - r_prime[j])))

    return {
        "r_prime": r_prime,
        "lrp": least,
        "metrics": metrics,
        "pattern": pattern,
        "metric_dec": metric_dec,
        "dec": decision,
        "competitor": competitor,
        "soft_out": soft_out,
        "ext": new_ext,
        "corrected": sum(d != h for d, h in zip(decision, hard)),
        "valid_count": len(candidates),
    }


def soft_of_values(values):
    """Soft values whose signed channel values are the given odd numbers."""
    values = np.asarray(values)
    return soft_from_bits(values < 0, (np.abs(values) - 1) // 2)


# WORKED EXAMPLE
def test_worked_example():
    soft = soft_of_values([7, -5, 3, 1, -3, 9, 11, 13])[None]
    result = decode_lines(soft, np.zeros((1, 8), dtype=int), 0, 4)
    assert list(result.r_prime[0]) == [7, -5, 3, 1, -3, 9, 11, 13]
    assert list(result.lrp[0]) == [3, 2, 4, 1]
    metrics = {t: int(m) for t, m in enumerate(result.metric[0]) if m != NO_METRIC}
    assert metrics == {1: 12, 2: 16, 4: 8, 7: 14, 8: 8, 11: 18, 12: 8, 13: 8, 14: 8}
    assert result.pattern[0] == 4
    assert result.metric_dec[0] == 8
    assert list(result.dec[0]) == [0] * 8
    assert list(result.competitor_metric[0]) == [14, 12, 14, 12, 12, 18, 12, 16]
    assert list(result.soft_out[0]) == [6, 4, 6, 4, 4, 10, 4, 8]
    assert list(result.ext[0]) == [-1, 9, 3, 3, 7, 1, -7, -5]
    assert result.corrected[0] == 2
    assert result.valid_count[0] == 9
    assert result.competitor[0].all()


def test_worked_example_plain_reading():
    soft = soft_of_values([7, -5, 3, 1, -3, 9, 11, 13])
    plain = reference_line(soft, [0] * 8, 0, 4)
    assert plain["metrics"] == {1: 12, 2: 16, 4: 8, 7: 14, 8: 8, 11: 18, 12: 8, 13: 8, 14: 8}
    assert plain["ext"] == [-1, 9, 3, 3, 7, 1, -7, -5]


# CODE AND LAYOUT
@pytest.mark.parametrize("r, n, k", [(3, 8, 4), (5, 32, 26), (7, 128, 120)])
def test_sizes(r, n, k):
    code = PcdCode(r)
    assert (code.n, code.k, len(code.info_pos)) == (n, k, k)
    assert 0 not in code.info_pos
    assert not any(int(p) == 1 << i for p in code.info_pos for i in range(r))


def test_unsupported_size():
    with pytest.raises(ValueError):
        PcdCode(4)


def test_layout_of_first_and_last_information_bits():
    code = PcdCode(7)
    assert code.info_pos[0] == 3 and code.info_pos[-1] == 127
    assert list(code.info_pos[:6]) == [3, 5, 6, 7, 9, 10]
    for a, b in [(0, 0), (119, 119), (0, 119), (119, 0)]:
        info = np.zeros((120, 120), dtype=np.uint8)
        info[a, b] = 1
        block = code.encode_block(info)
        assert block[code.info_pos[a], code.info_pos[b]] == 1
        assert np.array_equal(code.info_of(block), info)


def test_encode_line_parities():
    code = PcdCode(3)
    # information at positions 3, 6 and 7 leaves syndrome 2
    line = code.encode_line([1, 0, 1, 1])
    assert list(line) == [0, 0, 1, 1, 0, 0, 1, 1]


@pytest.mark.parametrize("r", [3, 5, 7])
def test_encoded_blocks_are_codewords(r):
    code = PcdCode(r)
    rng = np.random.default_rng(10 + r)
    for _ in range(4):
        info = code.random_info(rng)
        block = code.encode_block(info)
        for lines in (block, block.T):
            syndrome, parity = syndrome_parity(lines)
            assert not syndrome.any() and not parity.any()
        assert np.array_equal(code.info_of(block), info)
        assert np.array_equal(block[code.info_pos][:, code.info_pos], info)


def test_syndrome_is_xor_of_indices():
    rng = np.random.default_rng(3)
    lines = rng.integers(0, 2, size=(50, 32))
    syndrome, parity = syndrome_parity(lines)
    for line, s, p in zip(lines, syndrome, parity):
        expected = 0
        for j in np.flatnonzero(line):
            expected ^= int(j)
        assert s == expected and p == line.sum() % 2


# SOFT VALUES AND CHANNEL
def test_soft_values():
    bits = np.array([0, 1, 0, 1])
    assert list(soft_from_bits(bits)) == [7, 15, 7, 15]
    assert list(soft_from_bits(bits, [0, 0, 3, 5])) == [0, 8, 3, 13]
    assert list(channel_value(np.arange(16))) == [1, 3, 5, 7, 9, 11, 13, 15,
                                                 -1, -3, -5, -7, -9, -11, -13, -15]
    flipped = flip_soft(soft_from_bits(np.zeros(4, dtype=np.uint8)), [1, 3], q=2)
    assert list(flipped) == [7, 10, 7, 10]


def test_quantizer():
    values = np.array([0.0, -0.0001, 0.2499, 0.25, -0.74, 1.0, 1.76, 1.75, -3.0, 20.0])
    soft = quantize(values)
    assert list(soft >> 3) == [0, 1, 0, 0, 1, 0, 0, 0, 1, 0]
    assert list(soft & 7) == [0, 0, 0, 1, 2, 4, 7, 7, 7, 7]


def test_channel_noise_and_error_rate():
    code = PcdCode(7)
    rng = np.random.default_rng(4)
    bits = rng.integers(0, 2, size=(200, 128, 128)).astype(np.uint8)
    ebn0 = 3.0
    values = channel_values(code, bits, ebn0, rng)
    sigma = noise_sigma(code, ebn0)
    noise = values - (1.0 - 2.0 * bits)
    assert abs(noise.std() / sigma - 1) < 0.01
    expected_ber = 0.5 * math.erfc(1 / (sigma * math.sqrt(2)))
    ber = np.mean((values < 0) != bits)
    assert abs(ber / expected_ber - 1) < 0.02
    soft = channel_awgn(code, bits[0], ebn0, rng)
    assert soft.shape == (128, 128) and soft.dtype == np.uint8 and soft.max() <= 15


def test_with_errors():
    code = PcdCode(5)
    rng = np.random.default_rng(8)
    bits = code.encode_block(code.random_info(rng))
    soft, flat = with_errors(bits, 5, rng, q_wrong=3)
    wrong = np.flatnonzero((soft >> 3) != bits)
    assert sorted(wrong) == sorted(flat)
    assert np.all(soft.reshape(-1)[flat] & 7 == 3)


# BLOCK DECODING
def single_error_blocks(code, positions, q=7):
    bits = code.encode_block(np.random.default_rng(code.r).integers(0, 2, (code.k, code.k)))
    clean = soft_from_bits(bits, q)
    blocks = np.repeat(clean[None], len(positions), axis=0)
    for index, (i, j) in enumerate(positions):
        blocks[index, i, j] ^= 8
    return bits, blocks


@pytest.mark.parametrize("r", [3, 5])
def test_every_single_error_corrected(r):
    code = PcdCode(r)
    positions = [(i, j) for i in range(code.n) for j in range(code.n)]
    bits, blocks = single_error_blocks(code, positions)
    decisions = decode_blocks(code, blocks)
    wrong = [positions[index] for index, dec in enumerate(decisions) if not np.array_equal(dec, bits)]
    assert not wrong, f"{len(wrong)} of {len(positions)} single errors not corrected, first {wrong[:4]}"


def test_single_errors_corrected_r7():
    code = PcdCode(7)
    rng = np.random.default_rng(71)
    corners = [(0, 0), (0, 127), (127, 0), (127, 127), (1, 64), (64, 1), (3, 3)]
    positions = corners + [tuple(int(v) for v in p) for p in rng.integers(0, 128, size=(57, 2))]
    bits, blocks = single_error_blocks(code, positions)
    wrong = []
    for position, block in zip(positions, blocks):
        result = decode_block(code, block)
        good = (not result.uncorr and result.corrected == 1 and np.array_equal(result.dec, bits)
                and np.array_equal(result.info, code.info_of(bits)))
        if not good:
            wrong.append((position, result.uncorr, result.corrected))
    assert not wrong, (f"{len(wrong)} of {len(positions)} single errors not corrected, "
                       f"first (position, uncorr, count) {wrong[:4]}")


@pytest.mark.parametrize("q", range(8))
def test_clean_block(q):
    code = PcdCode(7)
    bits = code.encode_block(code.random_info(np.random.default_rng(2)))
    result = decode_block(code, soft_from_bits(bits, q))
    assert (result.uncorr, result.corrected) == (False, 0)
    assert np.array_equal(result.dec, bits)


def test_uncorrectable_and_count():
    code = PcdCode(5)
    rng = np.random.default_rng(12)
    seen_uncorr = False
    for _ in range(30):
        bits = code.encode_block(code.random_info(rng))
        soft = channel_awgn(code, bits, 0.0, rng)
        result = decode_block(code, soft)
        syndrome, parity = syndrome_parity(result.dec)
        assert result.uncorr == bool(syndrome.any() or parity.any())
        column_syndrome, column_parity = syndrome_parity(result.dec.T)
        assert not column_syndrome.any() and not column_parity.any()
        assert result.corrected == np.count_nonzero(result.dec != soft >> 3)
        seen_uncorr |= result.uncorr
    assert seen_uncorr


def reference_block(code, soft, alpha_table, beta_table):
    """Half-iterations line by line through the plain reading."""
    n = code.n
    ext = [[0] * n for _ in range(n)]
    for m in range(8):
        new = [[0] * n for _ in range(n)]
        dec = [[0] * n for _ in range(n)]
        corrected = 0
        for line in range(n):
            if m % 2 == 0:
                out = reference_line(soft[line], ext[line], alpha_table[m], beta_table[m])
                for j in range(n):
                    new[line][j], dec[line][j] = out["ext"][j], out["dec"][j]
            else:
                column = [soft[i][line] for i in range(n)]
                out = reference_line(column, [ext[i][line] for i in range(n)],
                                     alpha_table[m], beta_table[m])
                for i in range(n):
                    new[i][line], dec[i][line] = out["ext"][i], out["dec"][i]
            corrected += out["corrected"]
        ext = new
    return np.array(dec, dtype=np.uint8), corrected


def test_block_against_plain_reading():
    code = PcdCode(3)
    rng = np.random.default_rng(21)
    tables = [(ALPHA_RESET, BETA_RESET), ((15,) * 8, (0,) * 8), ((7, 9, 11, 13, 15, 1, 2, 3), (1,) * 8)]
    for index in range(24):
        bits = code.encode_block(code.random_info(rng))
        soft = channel_awgn(code, bits, -1.0 + index % 4, rng)
        alpha_table, beta_table = tables[index % len(tables)]
        dec, corrected = reference_block(code, soft.tolist(), alpha_table, beta_table)
        result = decode_block(code, soft, alpha_table, beta_table)
        assert np.array_equal(result.dec, dec)
        assert result.corrected == corrected


def test_table_checks():
    code = PcdCode(3)
    soft = np.zeros((8, 8), dtype=np.uint8)
    with pytest.raises(ValueError):
        decode_block(code, soft, alpha_table=(16,) * 8)
    with pytest.raises(ValueError):
        decode_block(code, soft, beta_table=(1,) * 7)


# LINE DECODER AGAINST THE PLAIN READING
def random_lines(n, count, rng):
    """Random and corner lines as (soft, ext, alpha, beta) tuples."""
    code = PcdCode(n.bit_length() - 1)
    lines = []
    for index in range(count):
        kind = index % 6
        alpha, beta = int(rng.integers(0, 16)), int(rng.integers(0, 16))
        ext = rng.integers(-15, 16, size=n)
        if kind == 0:
            soft = rng.integers(0, 16, size=n)
        elif kind == 1:
            # few reliabilities: ties in the search and in the metrics
            soft = rng.integers(0, 2, size=n) << 3 | rng.integers(0, 2, size=n)
            ext = rng.integers(-1, 2, size=n)
        elif kind == 2:
            # R' and W at their limits
            soft = rng.choice([0, 7, 8, 15], size=n)
            ext = rng.choice([-15, 15], size=n)
            alpha = 15
        elif kind == 3:
            codeword = code.encode_line(rng.integers(0, 2, size=code.k))
            soft = soft_from_bits(codeword, rng.integers(0, 8, size=n)).astype(int)
            for j in rng.choice(n, size=int(rng.integers(1, 3)), replace=False):
                soft[j] ^= 8
            ext = np.zeros(n, dtype=int)
        elif kind == 4:
            codeword = code.encode_line(rng.integers(0, 2, size=code.k))
            soft = soft_from_bits(codeword, 7).astype(int)
            ext = rng.integers(-15, 16, size=n) * (rng.random(n) < 0.2)
        else:
            soft = np.zeros(n, dtype=int)
            ext = np.zeros(n, dtype=int)
        lines.append((np.asarray(soft, dtype=np.uint8), np.asarray(ext, dtype=int), alpha, beta))
    return lines


@pytest.mark.parametrize("r, count", [(3, 300), (5, 300), (7, 150)])
def test_lines_against_plain_reading(r, count):
    n = 1 << r
    rng = np.random.default_rng(100 + r)
    lines = random_lines(n, count, rng)
    counts = set()
    saturated_r_prime = saturated_w = False
    for soft, ext, alpha, beta in lines:
        plain = reference_line(soft, ext, alpha, beta)
        result = decode_lines(soft[None], ext[None], alpha, beta)
        assert list(result.r_prime[0]) == plain["r_prime"]
        assert list(result.lrp[0]) == plain["lrp"]
        metrics = {t: int(m) for t, m in enumerate(result.metric[0]) if m != NO_METRIC}
        assert metrics == plain["metrics"]
        assert result.pattern[0] == plain["pattern"]
        assert result.metric_dec[0] == plain["metric_dec"]
        assert list(result.dec[0]) == plain["dec"]
        competitor = [None if m == NO_METRIC else int(m) for m in result.competitor_metric[0]]
        assert competitor == plain["competitor"]
        assert list(result.soft_out[0]) == plain["soft_out"]
        assert list(result.ext[0]) == plain["ext"]
        assert result.corrected[0] == plain["corrected"]
        assert result.valid_count[0] == plain["valid_count"]
        counts.add(plain["valid_count"])
        saturated_r_prime |= max(abs(v) for v in plain["r_prime"]) == 31
        saturated_w |= max(plain["ext"]) == 15 and min(plain["ext"]) == -15
    assert counts == {8, 9, 10}
    assert saturated_r_prime and saturated_w


def test_lines_batch_matches_single_lines():
    rng = np.random.default_rng(55)
    lines = random_lines(32, 120, rng)
    alpha, beta = 9, 11
    soft = np.stack([line[0] for line in lines])
    ext = np.stack([line[1] for line in lines])
    batch = decode_lines(soft, ext, alpha, beta)
    for index in range(len(lines)):
        single = decode_lines(soft[index : index + 1], ext[index : index + 1], alpha, beta)
        assert np.array_equal(single.ext[0], batch.ext[index])
        assert np.array_equal(single.dec[0], batch.dec[index])


def test_valid_count_range_and_competitor():
    # At most two of the eight patterns of the even class can share one
    # syndrome, so a line has 8 to 10 valid candidates, and two of them always
    # differ, so some position has a competitor.
    rng = np.random.default_rng(77)
    for n in (8, 32, 128):
        soft = rng.integers(0, 16, size=(4000, n)) & rng.choice([15, 9, 8], size=(4000, 1))
        ext = rng.integers(-15, 16, size=(4000, n))
        result = decode_lines(soft, ext, int(rng.integers(0, 16)), 5)
        assert result.valid_count.min() >= 8 and result.valid_count.max() <= 10
        assert result.competitor.any(axis=1).all()


# BEATS
def test_input_beats_known_block():
    code = PcdCode(3)
    soft = np.zeros((8, 8), dtype=np.uint8)
    soft[0] = np.arange(8)
    soft[1] = np.arange(8, 16)
    soft[7, 7] = 0xA
    beats = pack_input_beats(code, soft)
    assert len(beats) == 4
    assert beats[0] == 0xFEDC_BA98_7654_3210
    assert beats[1] == 0 and beats[2] == 0
    assert beats[3] == 0xA << 60
    assert np.array_equal(unpack_input_beats(code, beats), soft)


def test_input_beat_fields_r7():
    code = PcdCode(7)
    rng = np.random.default_rng(9)
    soft = rng.integers(0, 16, size=(128, 128)).astype(np.uint8)
    beats = pack_input_beats(code, soft)
    assert len(beats) == 64
    for b in (0, 17, 63):
        for e in (0, 1):
            for j in (0, 1, 77, 127):
                assert beats[b] >> (4 * (e * 128 + j)) & 15 == soft[2 * b + e, j]
    assert all(beat < 1 << 1024 for beat in beats)


def test_output_beats_known_block():
    code = PcdCode(3)
    info = np.array([[1, 0, 0, 0], [0, 0, 0, 1], [1, 1, 1, 1], [0, 1, 0, 1]], dtype=np.uint8)
    beats = pack_output_beats(code, info)
    assert beats == [0x81, 0xAF]
    assert np.array_equal(unpack_output_beats(code, beats), info)


def test_output_beat_fields_r7():
    code = PcdCode(7)
    info = np.random.default_rng(6).integers(0, 2, size=(120, 120)).astype(np.uint8)
    beats = pack_output_beats(code, info)
    assert len(beats) == 60
    for b in (0, 31, 59):
        for e in (0, 1):
            for c in (0, 1, 118, 119):
                assert beats[b] >> (e * 120 + c) & 1 == info[2 * b + e, c]
    assert all(beat < 1 << 240 for beat in beats)

