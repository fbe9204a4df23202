import math

import cocotb
from cocotb.triggers import Timer

from deinterleave_bench import (
    ROW_PAD_MAX,
    SLOTS,
    DeinterleaveBench,
    PadTable,
    Run,
    bit_pad,
    block_last_lane_symbol,
    row_pads,
)
from kpf_model.format import SYMBOL_BITS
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
            if not value.is_resolvable:
                problems.append(f"phase {phase} shift {shift}: unknown value {value}")
                continue
            seen = PadTable.unpack(int(value))
            for row in range(WORD_SYMBOLS):
                for bit in range(SYMBOL_BITS):
                    want = bit_pad(phase, shift, row, bit)
                    if seen.pad(row, bit) != want:
                        problems.append(f"phase {phase} shift {shift} row {row} bit {bit}: "
                                        f"expected {want}, seen {seen.pad(row, bit)} from {seen!r}")
    assert not problems, "\n".join(problems)


# PAD LINE
ALL_ZERO = [0] * WORD_SYMBOLS
ALL_TWO = [ROW_PAD_MAX] * WORD_SYMBOLS
# one phase and shift for each distinct table of the function
FUNCTION_TABLES = [row_pads(phase, shift)
                   for phase, shift in ((0, 0), (1, 0), (0, 1), (5, 1), (7, 2), (2, 3), (9, 4))]
# tables no phase and shift give, where a block can wait longer than the next one
CROSSING_TABLES = [[2, 0, 2, 0, 2, 0], [0, 2, 0, 2, 0, 2], [2, 1, 0, 2, 1, 0], [1, 0, 1, 0, 1, 0]]


def junk_pads(bench):
    """Random tables on every slice, which the tests then replace on the home slices."""
    return [[bench.rng.randrange(ROW_PAD_MAX + 1) for _ in range(WORD_SYMBOLS)]
            for _ in range(SLOTS)]


def homes(bench):
    return sorted({phy.home for phy in bench.phys})


def pad_timing(bench, zero_cycles):
    """Per slot: (zero-pad cycle, pad, expected cycle) of every event under the bench's pads.

    A block leaves its pad later than in the zero-pad run, or the cycle after the
    block ahead of it if that is later. A teardown keeps its cycle.
    """
    timing = {}
    for slot in range(SLOTS):
        home = bench.home_of(slot)
        events = []
        last_exit = None
        for place, cycle in zip(bench.expected_rows[slot], zero_cycles[slot]):
            if place is None:
                events.append((cycle, None, cycle))
                continue
            pad = bench.pads[home].pad(*place)
            exit_cycle = cycle + pad
            if last_exit is not None and exit_cycle <= last_exit:
                exit_cycle = last_exit + 1
            last_exit = exit_cycle
            events.append((cycle, pad, exit_cycle))
        timing[slot] = events
    return timing


async def zero_pad_run(bench):
    pads = junk_pads(bench)
    for home in homes(bench):
        pads[home] = ALL_ZERO
    await bench.run(pads)
    check(bench)
    return {slot: list(cycles) for slot, cycles in bench.observed_cycles.items()}


def timing_problems(bench, timing, label):
    """Data and order against the model, then each event's cycle against `timing`."""
    problems = [f"{label}: {problem}" for problem in bench.compare()]
    if problems:
        return problems
    for slot in range(SLOTS):
        seen_cycles = bench.observed_cycles[slot]
        teardowns = set(bench.teardown_cycles[slot])
        for index, ((zero, pad, want), seen) in enumerate(zip(timing[slot], seen_cycles)):
            if seen != want:
                kind = "teardown" if pad is None else f"block with pad {pad}"
                problems.append(f"{label}: slot {slot} event {index} ({kind}) left at cycle "
                                f"{seen}, expected {want}, {zero} without pads")
                break
            if pad is not None and seen in teardowns:
                problems.append(f"{label}: slot {slot} block {index} left with teardown_o at "
                                f"cycle {seen}")
                break
    return problems


def describe_pads(bench):
    return ", ".join(f"home {home}: {bench.pads[home]}" for home in homes(bench))


def shift_layout(bench, layout):
    if layout == "800g":
        bench.simple_phy(bench.group(0, KIND_800G, 1, 0, 4, frames=3), 0, gap_probability=0.05)
        return
    for tx, probability in ((bench.group(0, KIND_200G, 1, 0, 4, frames=4), 0.0),
                            (bench.group(1, KIND_100G, 1, 2, 5, frames=4), 0.2),
                            (bench.group(2, KIND_100G, 1, 3, 4, frames=4), 0.0),
                            (bench.group(3, KIND_400G, 1, 4, 6, frames=3), 0.05)):
        bench.simple_phy(tx, 0, gap_probability=probability)


@cocotb.test()
@cocotb.parametrize(layout=[cocotb.Param("mixed", "mixed"), cocotb.Param("800g", "800g")])
async def pads_shift_blocks(dut, layout):
    """Every block leaves the pad of its last bit later than without pads, or the cycle
    after the block ahead of it when both would leave in one cycle."""
    bench = DeinterleaveBench(dut, seed=209)
    shift_layout(bench, layout)
    zero_cycles = await zero_pad_run(bench)

    tables = [ALL_ZERO, ALL_TWO] + FUNCTION_TABLES
    slices = homes(bench)
    runs = math.ceil(len(tables) / len(slices))
    problems = []
    for run in range(runs):
        pads = junk_pads(bench)
        for index, home in enumerate(slices):
            pads[home] = tables[(run * len(slices) + index) % len(tables)]
        await bench.run(pads)
        label = f"run {run + 1} ({describe_pads(bench)})"
        problems += timing_problems(bench, pad_timing(bench, zero_cycles), label)
    assert not problems, f"seed {bench.seed}:\n" + "\n".join(problems)


def crossings(bench, timing):
    """Blocks that wait 2 with the next waiting 0 one cycle later, and blocks moved up by slot."""
    pairs = 0
    moved = {}
    for events in timing.values():
        blocks = [event for event in events if event[1] is not None]
        for (zero, pad, _), (next_zero, next_pad, _) in zip(blocks, blocks[1:]):
            if pad == ROW_PAD_MAX and next_pad == 0 and next_zero == zero + 1:
                pairs += 1
        for zero, pad, exit_cycle in blocks:
            if exit_cycle > zero + pad:
                moved[exit_cycle - zero] = moved.get(exit_cycle - zero, 0) + 1
    return pairs, moved


@cocotb.test()
async def pads_never_reorder(dut):
    """Tables that would let a block pass the one ahead of it: order, count and data hold."""
    bench = DeinterleaveBench(dut, seed=210)
    bench.simple_phy(bench.group(0, KIND_100G, 1, 0, 4, frames=4), 0)
    bench.simple_phy(bench.group(1, KIND_100G, 1, 1, 5, frames=4), 0, gap_probability=0.3)
    pair = bench.group(2, KIND_200G, 1, 2, 4, frames=4)
    stream = bench.stream(pair, 0)
    cut = stream.marker_word(1) + 75
    bench.add_phy(pair, 0, [Run(stream, 0, cut, 0.1, 6, teardown_after=True),
                            Run(stream, cut, stream.n_words, 0.1)])
    bench.simple_phy(bench.group(3, KIND_400G, 1, 4, 6, frames=3), 0, gap_probability=0.05)
    zero_cycles = await zero_pad_run(bench)

    tables = CROSSING_TABLES + [[bench.rng.randrange(ROW_PAD_MAX + 1) for _ in range(WORD_SYMBOLS)]
                                for _ in range(4)]
    slices = homes(bench)
    problems = []
    pairs = 0
    moved = {}
    for run in range(len(tables) // len(slices)):
        pads = junk_pads(bench)
        for index, home in enumerate(slices):
            pads[home] = tables[run * len(slices) + index]
        await bench.run(pads)
        timing = pad_timing(bench, zero_cycles)
        label = f"run {run + 1} ({describe_pads(bench)})"
        problems += timing_problems(bench, timing, label)
        run_pairs, run_moved = crossings(bench, timing)
        pairs += run_pairs
        for slot, count in run_moved.items():
            moved[slot] = moved.get(slot, 0) + count
    dut._log.info("blocks waiting 2 before one waiting 0: %d, blocks moved up by slot: %s",
                  pairs, moved)
    # the tables must have made the line move blocks up into both slots
    if not pairs or set(moved) != {1, 2}:
        problems.append(f"no crossing to check: {pairs} pairs, moved {moved}")
    assert not problems, f"seed {bench.seed}:\n" + "\n".join(problems)


def cut_after_block(stream, frame, block):
    """One past the lane word that holds the last bit of `block` in `frame`."""
    last = (frame - stream.anchor) * stream.period + block_last_lane_symbol(block)
    return last // WORD_SYMBOLS + 1


@cocotb.test()
async def pads_teardown_order(dut):
    """A teardown right behind blocks still in the line leaves after every one of them."""
    bench = DeinterleaveBench(dut, seed=211)
    for index, (kind, base, m) in enumerate(((KIND_100G, 0, 4), (KIND_200G, 2, 5),
                                             (KIND_400G, 4, 4))):
        tx = bench.group(index, kind, 1, base, m, frames=5)
        stream = bench.stream(tx, 0)
        first = cut_after_block(stream, 1, bench.rng.randrange(tx.blocks_per_frame))
        second = cut_after_block(stream, 3, bench.rng.randrange(tx.blocks_per_frame))
        bench.add_phy(tx, 0, [Run(stream, 0, first, 0.05, 3, teardown_after=True, teardown_gap=0),
                              Run(stream, first, second, 0.05, 0, teardown_after=True),
                              Run(stream, second, stream.n_words, 0.05)])
    zero_cycles = await zero_pad_run(bench)

    slices = homes(bench)
    tables = [ALL_TWO, CROSSING_TABLES[2], row_pads(3, 0)]
    problems = []
    in_line = 0
    for run in range(len(tables)):
        pads = junk_pads(bench)
        for index, home in enumerate(slices):
            pads[home] = tables[(run + index) % len(tables)]
        await bench.run(pads)
        timing = pad_timing(bench, zero_cycles)
        label = f"run {run + 1} ({describe_pads(bench)})"
        problems += timing_problems(bench, timing, label)
        for slot, events in timing.items():
            exits = [event[2] for event in events if event[1] is not None]
            for _, pad, teardown in events:
                if pad is not None:
                    continue
                # a block that leaves one or two cycles ahead was in the line with the teardown
                held = any(teardown - 2 <= exit_cycle < teardown for exit_cycle in exits)
                in_line += held
                if bench.pads[bench.home_of(slot)] == ALL_TWO and not held:
                    problems.append(f"{label}: slot {slot} teardown at cycle {teardown} "
                                    "found no block in the line")
    dut._log.info("teardowns with blocks in the line: %d", in_line)
    assert not problems, f"seed {bench.seed}:\n" + "\n".join(problems)
