import cocotb
from cocotb.triggers import Timer

from deinterleave_bench import ROW_PAD_BITS, DeinterleaveBench, Run, row_pads
from kpf_model.format import WORD_SYMBOLS

KIND_100G, KIND_200G, KIND_400G, KIND_800G = range(4)


def check(bench, extra=()):
    problems = bench.compare() + list(extra)
    assert not problems, f"seed {bench.seed}:\n" + "\n".join(problems)


def count_blocks(bench):
    return {slot: sum(1 for event in events if event[0] == "blk")
            for slot, events in bench.observed.items()}


# PHY KINDS AND SLOTS
@cocotb.test()
async def mixed_kinds(dut):
    bench = DeinterleaveBench(dut, seed=201)
    for tx in (bench.group(0, KIND_200G, 1, 0, 4, frames=5),
               bench.group(1, KIND_100G, 1, 2, 4, frames=5),
               bench.group(2, KIND_100G, 1, 3, 4, frames=5),
               bench.group(3, KIND_400G, 1, 4, 4, frames=5)):
        bench.simple_phy(tx, 0)
    await bench.run()
    check(bench)
    dut._log.info("blocks per slot: %s", count_blocks(bench))


@cocotb.test()
async def kind_800g(dut):
    bench = DeinterleaveBench(dut, seed=202)
    tx = bench.group(0, KIND_800G, 1, 0, 4, frames=4)
    bench.simple_phy(tx, 0)
    await bench.run()
    check(bench)


@cocotb.test()
async def groups_of_several_phys(dut):
    bench = DeinterleaveBench(dut, seed=203)
    pair = bench.group(0, KIND_200G, 2, 0, 5, frames=4)
    bench.simple_phy(pair, 0, lead=3)
    bench.simple_phy(pair, 1, lead=29)
    quad = bench.group(1, KIND_400G, 1, 4, 7, frames=4)
    bench.simple_phy(quad, 0, lead=11)
    await bench.run()
    check(bench)


# MARKER AT EVERY SYMBOL POSITION
@cocotb.test()
async def marker_positions(dut):
    bench = DeinterleaveBench(dut, seed=204)
    sizes = [5, 7, 4, 8, 9, 11, 6, 10]
    for slot, m in enumerate(sizes):
        tx = bench.group(slot, KIND_100G, 1, slot, m, frames=8)
        bench.simple_phy(tx, 0)
    await bench.run()
    missing = [f"slot {slot} (m = {sizes[slot]}) saw marker positions "
               f"{sorted(bench.positions_seen.get(slot, ()))}"
               for slot in (0, 1) if bench.positions_seen.get(slot) != set(range(6))]
    check(bench, missing)


# VALID GAPS
@cocotb.test()
async def valid_gaps(dut):
    bench = DeinterleaveBench(dut, seed=205)
    for tx, probability in ((bench.group(0, KIND_200G, 1, 0, 5, frames=4), 0.3),
                            (bench.group(1, KIND_100G, 1, 2, 7, frames=4), 0.1),
                            (bench.group(2, KIND_100G, 1, 3, 4, frames=4), 0.5),
                            (bench.group(3, KIND_400G, 1, 4, 5, frames=4), 0.2)):
        bench.simple_phy(tx, 0, gap_probability=probability)
    await bench.run()
    check(bench)


# UNCORRECTABLE WORDS
def mark_uncorrectable(bench, phy, density):
    stream = phy.runs[0].stream
    lanes = len(stream.words)
    for index in range(stream.n_words):
        for local in range(lanes):
            if bench.rng.random() < density:
                stream.uncorr.add((local, index))
    # the marker word and the two after it, where marker and payload symbols share words
    for index, tag in enumerate(stream.tags):
        if tag:
            for after in range(3):
                if index + after < stream.n_words:
                    stream.uncorr.add((bench.rng.randrange(lanes), index + after))


@cocotb.test()
async def uncorrectable_words(dut):
    bench = DeinterleaveBench(dut, seed=206)
    for tx, density in ((bench.group(0, KIND_400G, 1, 0, 5, frames=5), 0.002),
                        (bench.group(1, KIND_200G, 1, 4, 7, frames=5), 0.004),
                        (bench.group(2, KIND_100G, 1, 6, 5, frames=5), 0.01),
                        (bench.group(3, KIND_100G, 1, 7, 4, frames=5), 0.0)):
        phy = bench.simple_phy(tx, 0, gap_probability=0.1)
        mark_uncorrectable(bench, phy, density)
    await bench.run()
    errored = {slot: sum(1 for e in events if e[0] == "blk" and e[3])
               for slot, events in bench.expected().items()}
    dut._log.info("errored blocks expected per slot: %s", errored)
    check(bench)


# TEARDOWN AND RESTART
@cocotb.test()
async def teardown_and_restart(dut):
    bench = DeinterleaveBench(dut, seed=207)

    # mid-frame, then the same stream goes on and the unit waits for the next marker
    pair = bench.group(0, KIND_200G, 1, 0, 5, frames=5)
    stream = bench.stream(pair, 0)
    cut = stream.marker_word(1) + 61
    bench.add_phy(pair, 0, [Run(stream, 0, cut, 0.1, 5, teardown_after=True),
                            Run(stream, cut, stream.n_words, 0.1)])

    # just before a marker word, so the next marker comes at once
    single = bench.group(1, KIND_100G, 1, 2, 7, frames=5)
    stream = bench.stream(single, 0)
    cut = stream.marker_word(2)
    bench.add_phy(single, 0, [Run(stream, 0, cut, 0.0, 9, teardown_after=True),
                              Run(stream, cut, stream.n_words, 0.0)])

    # before the first word, then just after a marker word, so that marker is not taken,
    # and once more while the unit waits for the next marker
    other = bench.group(2, KIND_100G, 1, 3, 5, frames=5)
    stream = bench.stream(other, 0)
    cut = stream.marker_word(2) + 1
    bench.add_phy(other, 0, [Run(stream, 0, 0, 0.0, 5, teardown_after=True),
                             Run(stream, 0, cut, 0.0, 2, teardown_after=True),
                             Run(stream, cut, cut + 20, 0.0, 0, teardown_after=True),
                             Run(stream, cut + 20, stream.n_words, 0.0)])

    # mid-frame, then a fresh start with the marker at symbol 0
    quad = bench.group(3, KIND_400G, 1, 4, 4, frames=6)
    first = bench.stream(quad, 0)
    fresh = bench.stream(quad, 0, anchor=3)
    cut = first.marker_word(1) + 100
    bench.add_phy(quad, 0, [Run(first, 0, cut, 0.05, 0, teardown_after=True),
                            Run(fresh, 0, fresh.n_words, 0.05, 37)])

    await bench.run()
    check(bench)


# DISABLED SLOTS
@cocotb.test()
async def disabled_slots(dut):
    bench = DeinterleaveBench(dut, seed=208)
    idle = bench.group(0, KIND_400G, 1, 0, 4, enable=False, frames=4)
    stream = bench.stream(idle, 0)
    half = stream.n_words // 2
    bench.add_phy(idle, 0, [Run(stream, 0, half, 0.1, 4, teardown_after=True),
                            Run(stream, half, stream.n_words, 0.1)])
    live = bench.group(1, KIND_400G, 1, 4, 4, frames=4)
    bench.simple_phy(live, 0)
    await bench.run()
    blocks = count_blocks(bench)
    silent = [f"disabled slot {slot} gave {len(bench.observed[slot])} events"
              for slot in range(4) if bench.observed[slot]]
    check(bench, silent)
    assert all(blocks[slot] for slot in range(4, 8)), blocks


# RANDOM MIX
@cocotb.test()
async def random_mix(dut):
    """Kinds, sizes, gaps, errors and teardowns drawn from the run's seed."""
    bench = DeinterleaveBench(dut, seed=cocotb.RANDOM_SEED)
    rng = bench.rng
    slot = index = 0
    while slot < 8:
        kind = rng.choice([k for k in range(4) if slot % (1 << k) == 0 and slot + (1 << k) <= 8])
        k = 1 << kind
        nphy = rng.randint(1, (8 - slot) // k)
        tx = bench.group(index, kind, nphy, slot, rng.randint(4, 24), enable=rng.random() < 0.9,
                         frames=3)
        for phy in range(nphy):
            stream = bench.stream(tx, phy)
            gaps = rng.choice((0.0, 0.05, 0.3))
            if rng.random() < 0.4:
                cut = rng.randrange(1, stream.n_words)
                runs = [Run(stream, 0, cut, gaps, rng.randrange(60), teardown_after=True),
                        Run(stream, cut, stream.n_words, gaps)]
            else:
                runs = [Run(stream, 0, stream.n_words, gaps, rng.randrange(60))]
            mark_uncorrectable(bench, bench.add_phy(tx, phy, runs), rng.choice((0.0, 0.003)))
        slot += k * nphy
        index += 1
    await bench.run()
    dut._log.info("slice configuration %s", [hex(v) for v in bench.slice_cfg])
    check(bench)


# ROW PAD FUNCTION
@cocotb.test()
async def row_pads_function(dut):
    """The package function against the model for every bit phase and symbol shift."""
    problems = []
    for phase in range(10):
        for shift in range(WORD_SYMBOLS):
            dut.pad_phase_i.value = phase
            dut.pad_shift_i.value = shift
            await Timer(1, unit="ns")
            value = dut.row_pads_o.value
            want = row_pads(phase, shift)
            if not value.is_resolvable:
                problems.append(f"phase {phase} shift {shift}: unknown value {value}")
                continue
            seen = [int(value) >> (ROW_PAD_BITS * row) & ((1 << ROW_PAD_BITS) - 1)
                    for row in range(WORD_SYMBOLS)]
            if seen != want:
                problems.append(f"phase {phase} shift {shift}: expected {want}, seen {seen}")
    assert not problems, "\n".join(problems)

