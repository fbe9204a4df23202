import numpy as np
import pytest

from kpf_model.pcd_code import PcdCode, channel_values
from kpf_model.pcd_float import HammingLine, decode_float_block, decode_float_blocks, soft_in_soft_out


@pytest.mark.parametrize("r", [3, 5, 7])
def test_hamming_corrects_every_single_error(r):
    code = PcdCode(r)
    rng = np.random.default_rng(r)
    codeword = code.encode_line(rng.integers(0, 2, size=code.k))
    words = np.repeat(codeword[None], code.n, axis=0).astype(bool)
    words[np.arange(code.n), np.arange(code.n)] ^= True
    corrected = HammingLine(r).correct(words)
    assert np.array_equal(corrected, np.broadcast_to(codeword.astype(bool), corrected.shape))


def test_hamming_output_is_codeword():
    code = PcdCode(5)
    words = np.random.default_rng(2).integers(0, 2, size=(200, 32)).astype(bool)
    syndrome, parity = code.syndrome_parity(HammingLine(5).correct(words))
    assert not syndrome.any() and not parity.any()


def test_soft_output_signs():
    code = PcdCode(5)
    rng = np.random.default_rng(3)
    codeword = code.encode_line(rng.integers(0, 2, size=code.k))
    received = (1.0 - 2.0 * codeword) * rng.uniform(0.5, 1.5, size=code.n)
    received[7] = -received[7] * 0.2
    extrinsic, decision = soft_in_soft_out(HammingLine(5), received[None], 0.5)
    assert np.array_equal(decision[0], codeword)
    assert np.all(np.sign(extrinsic[0] + received) == 1.0 - 2.0 * codeword)


@pytest.mark.parametrize("r, step", [(3, 1), (5, 7)])
def test_single_errors_corrected(r, step):
    code = PcdCode(r)
    bits = code.encode_block(code.random_info(np.random.default_rng(4)))
    flat_positions = np.arange(0, code.n * code.n, step)
    blocks = np.repeat((1.0 - 2.0 * bits)[None], len(flat_positions), axis=0)
    blocks.reshape(len(flat_positions), -1)[np.arange(len(flat_positions)), flat_positions] *= -1
    decided = decode_float_blocks(r, blocks)
    assert np.array_equal(decided, np.broadcast_to(bits, decided.shape))


def test_beats_hard_decision():
    code = PcdCode(7)
    rng = np.random.default_rng(5)
    info = code.random_info(rng)
    bits = code.encode_block(info)
    received = channel_values(code, bits, 4.0, rng)
    decided = decode_float_block(7, received)
    assert np.count_nonzero(code.info_of(decided) != info) < np.count_nonzero((received < 0) != bits) / 20
