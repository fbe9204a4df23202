import random

import pytest

from kpf_model.decoder import DecoderModel
from kpf_model.format import MARKER_SYMBOLS, WORD_MASK, period_symbols
from kpf_model.predict import Predictor, decoder_words
from kpf_model.tx import GroupConfig, TxGroup


def framer_feed(tx, anchor, rng, idle_probability=0.2):
    # words of every lane of the group as the framer would send them, PHYs in step
    base = 4 * tx.cfg.base
    words = {base + lane: decoder_words(tx, lane, anchor) for lane in range(tx.cfg.lanes)}
    length = min(len(w) for w in words.values())
    index = 0
    while index < length:
        if rng.random() < idle_probability:
            yield None, 0, 0, 0
            continue
        data = valid = tags = 0
        for lane, stream in words.items():
            word, tag = stream[index]
            data |= word << (60 * lane)
            valid |= 1 << lane
            tags |= tag << (4 * lane)
        yield index, data, valid, tags
        index += 1


def run(tx, decoder, anchor, rng):
    sent, returned = [], []
    for index, data, valid, tags in framer_feed(tx, anchor, rng):
        sent.append((index, data, valid, tags))
        returned.append(decoder.step(data, valid, tags))
    for _ in range(decoder.latency - 1):
        sent.append((None, 0, 0, 0))
        returned.append(decoder.step(0, 0, 0))
    # the value returned by step c is driven in cycle c + 1, DEC_LATENCY after step c + 1 - L
    shift = decoder.latency - 1
    return [(sent[c], returned[c + shift]) for c in range(len(sent) - shift)]


def reference_errors(tx, pairs, anchor):
    # flag instance symbols from words that came back uncorrectable or missing
    cfg = tx.cfg
    period = period_symbols(tx.m)
    flagged, dec_errors = set(), 0
    for (index, data, valid, tags), (rdata, rvalid, runcorr) in pairs:
        if index is None:
            continue
        for lane in range(cfg.lanes):
            x = 4 * cfg.base + lane
            bad_word = not (rvalid >> x) & 1 or (runcorr >> x) & 1
            payload = False
            for j in range(6):
                frame, position = divmod(6 * index + j, period)
                if position < MARKER_SYMBOLS:
                    continue
                payload = True
                if bad_word:
                    phy, q, row = cfg.lane_position(lane)
                    n = 4 * (position - MARKER_SYMBOLS) + row
                    first = (anchor + frame) * tx.blocks_per_frame
                    for block in {10 * n // 257, (10 * n + 9) // 257}:
                        flagged.add((phy * cfg.k + q, first + block))
            dec_errors += payload and not (rvalid >> x) & 1
    return flagged, dec_errors


@pytest.mark.parametrize("latency", [1, 2, 16, 128])
def test_delay_line(latency):
    decoder = DecoderModel(latency, 1, gap_probability=0.0, scramble=False)
    outputs = [decoder.step(c + 1, 1, 0) for c in range(300)]
    for c, (data, valid, uncorr) in enumerate(outputs):
        sent = c + 1 - (latency - 1)
        assert (data, valid, uncorr) == ((sent, 1, 0) if sent >= 1 else (0, 0, 0))


@pytest.mark.parametrize("kind, nphy, base, m, latency",
                         [(1, 2, 2, 4, 5), (0, 1, 7, 7, 1), (2, 1, 4, 6, 33)])
def test_errors_reach_predicted_blocks(kind, nphy, base, m, latency):
    rng = random.Random(kind * 100 + m)
    tx = TxGroup(GroupConfig(0, kind, nphy, base, m, 5), rng).generate(5)
    decoder = DecoderModel(latency, rng, gap_probability=0.6, uncorr_probability=0.01,
                           drop_probability=0.005)
    x = 4 * tx.cfg.base
    decoder.add_uncorrectable(x + 1, 10, 3)
    decoder.drop_payload_word(x + 2, 40)
    decoder.add_uncorrectable_cycles(x, 25, 2)
    online = Predictor(tx, decoder=decoder)
    pairs = run(tx, decoder, anchor=1, rng=rng)
    flagged, dec_errors = reference_errors(tx, pairs, anchor=1)
    assert set(Predictor(tx, decoder=decoder).errored_blocks()) == flagged
    assert set(online.errored_blocks()) == flagged
    assert online.pending_records() == []
    assert len(flagged) > 5
    assert decoder.dec_error_count() == dec_errors > 0
    assert sum(decoder.gaps) > 0


def test_returned_words_and_gaps():
    rng = random.Random(3)
    tx = TxGroup(GroupConfig(0, 0, 1, 0, 4, 5), rng).generate(4)
    decoder = DecoderModel(3, rng, gap_probability=0.5)
    period = period_symbols(4)
    for (index, data, valid, tags), (rdata, rvalid, runcorr) in run(tx, decoder, 0, rng):
        for lane in range(32):
            if not (valid >> lane) & 1:
                continue
            positions = [(6 * index + j) % period for j in range(6)]
            marker_only = all(p < MARKER_SYMBOLS for p in positions)
            assert (rvalid >> lane) & 1 or marker_only
            if (rvalid >> lane) & 1:
                sent = (data >> (60 * lane)) & WORD_MASK
                back = (rdata >> (60 * lane)) & WORD_MASK
                for j, p in enumerate(positions):
                    if p >= MARKER_SYMBOLS:
                        assert (sent >> (10 * j)) & 0x3FF == (back >> (10 * j)) & 0x3FF
            tag = (tags >> (4 * lane)) & 15
            assert bool(tag & 8) == any(p == 0 for p in positions)
    assert decoder.records == []


def test_marker_counts_resolve_through_wrap():
    rng = random.Random(4)
    tx = TxGroup(GroupConfig(0, 0, 1, 0, 4, 5), rng, start_count=254).generate(5)
    decoder = DecoderModel(2, rng, gap_probability=0.0)
    words = decoder_words(tx, 0, 0)
    for index in range(len(words)):
        word, tag = words[index]
        decoder.step(word, 1, tag)
        decoder.add_uncorrectable(0, index + 1)
    counts = [r.count for r in decoder.records]
    assert counts[0] == 254 and max(counts) == 258
    period = period_symbols(4)
    for record in decoder.records:
        assert (record.count - 254) * period + record.offset == 6 * record.word
