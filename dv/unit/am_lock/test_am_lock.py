import cocotb
from cocotb.triggers import Timer

from kpf_model.format import MARKER_BITS, WORD_BITS, bits_to_words, period_bits, period_symbols
from kpf_model.line import prbs31
from lock_bench import (
    CLOCK_PERIOD_PS,
    COUNT_BITS,
    SLACK,
    SYNC_BITS,
    Analysis,
    LaneBits,
    LockBench,
    status_fields,
)

M = 4
PRBS_CYCLES = 2000 * period_bits(M) // WORD_BITS  # 2,000 marker windows


def watchdog(cycles):
    """Run as a test that fails once it passes this many clock cycles."""
    return cocotb.test(timeout_time=cycles * CLOCK_PERIOD_PS, timeout_unit="ps")


def phase_rule(pairs):
    """Name the rule that maps the symbol grid in the lane word to status_o.phase."""
    if all(phase == grid for grid, phase in pairs):
        return "first symbol bit"
    if all(phase == (-grid) % 10 for grid, phase in pairs):
        return "bit offset"
    return None


def check(analysis, label=""):
    assert not analysis.errors, f"{label}\n{analysis.report()}"


def new_lane(bench, periods, lane=None, first_count=None, offset=None, m=M, lead=None):
    rng = bench.rng
    return LaneBits(
        m,
        rng.randrange(32) if lane is None else lane,
        rng.randrange(256) if first_count is None else first_count,
        periods,
        rng,
        lead=rng.randrange(period_symbols(m)) if lead is None else lead,
        offset=rng.randrange(WORD_BITS) if offset is None else offset,
    )


async def send(bench, lane, gap=0.0):
    """Reset the unit, send the whole lane and return the checked record."""
    await bench.reset()
    bench.begin(lane)
    await bench.run_until_word(len(bench.words) - 1, gap)
    await bench.drain()
    return Analysis(bench)


def expect_loss(analysis, index, label, after=0):
    """A single loss of lock at marker `index`, from step `after` on."""
    position = analysis.lane.markers[index].position
    low = analysis.word_step_of_bit(position)
    high = analysis.word_step_of_bit(position + MARKER_BITS - 1) + SLACK
    losses = [step for step in analysis.losses if step >= after]
    if not losses or not low <= losses[0] <= high:
        analysis.error(f"{label}: lock_loss expected between steps {low} and {high} "
                       f"(marker {index}), seen at {losses[:3]}")
        return None
    return losses[0]


# MARKER AT EVERY BIT OFFSET
@watchdog(110_000)
async def lock_at_every_offset(dut):
    bench = LockBench(dut, seed=101)
    await bench.start(m=M)
    failures = []
    phases = set()

    for offset in range(WORD_BITS):
        first_count = 0xFD if offset % 8 == 0 else None
        lane = new_lane(bench, 7, first_count=first_count, offset=offset)
        analysis = await send(bench, lane)
        if bench.word_out[0] >> 72 or bench.status[0] or bench.event[0]:
            analysis.error(f"after reset: word_o.valid {bench.word_out[0] >> 72}, status_o "
                           f"{status_fields(bench.status[0])}, event_o {bench.event[0]:#x}")
        analysis.expect_lock(2, "first lock")
        if len(analysis.locks) != 1 or analysis.locks[0][1] is not None:
            analysis.error(f"lock not held to the end: {analysis.locks}")
        if analysis.losses or analysis.nonzero_biterr():
            analysis.error(f"events without cause: lock_loss at {analysis.losses[:3]}, "
                           f"bit errors {analysis.nonzero_biterr()[:3]}")
        if len(analysis.runs) != 1:
            analysis.error(f"{len(analysis.runs)} output runs, expected 1")
        else:
            run = analysis.runs[0]
            if run.base > lane.markers[3].position:
                analysis.error(f"output starts at received bit {run.base}, after marker 3")
            if run.last_base + WORD_BITS <= lane.markers[-1].position:
                analysis.error("output stops before the last marker")
        phases |= analysis.phase_map
        if analysis.errors:
            failures.append(f"offset {offset} (lane {lane.lane}, latency "
                            f"{sorted(analysis.latency)}):\n{analysis.report(6)}")

    grids = {grid for grid, _ in phases}
    if len(grids) != 10:
        failures.append(f"symbol grids seen: {sorted(grids)}")
    elif phase_rule(phases) is None:
        failures.append(f"status_o.phase follows no rule: {sorted(phases)}")
    else:
        dut._log.info(f"status_o.phase is the {phase_rule(phases)}")
    assert not failures, f"{len(failures)} failures\n" + "\n".join(failures[:8])


# ACQUISITION
@watchdog(16_000)
async def acquisition_rules(dut):
    bench = LockBench(dut, seed=151)
    await bench.start(m=M)
    rng = bench.rng
    failures = []

    def finish(analysis, label):
        if analysis.nonzero_biterr() or analysis.losses:
            analysis.error(f"lock_loss at {analysis.losses}, "
                           f"bit errors {analysis.nonzero_biterr()}")
        failures.extend(f"{label}: {text}" for text in analysis.errors[:6])

    # first marker fails its check
    lane = new_lane(bench, 7)
    lane.flip(0, 1, rng, within=range(80, 96))
    analysis = await send(bench, lane)
    analysis.expect_lock(3, "lock")
    finish(analysis, "LANE_CHK or COUNT_CHK error")

    # lane number out of range
    lane = new_lane(bench, 6, lane=40)
    analysis = await send(bench, lane)
    if analysis.locks or analysis.valid_steps:
        analysis.error(f"locks {analysis.locks[:2]} on LANE 40")
    finish(analysis, "LANE 40")

    # count jump, which may start a new candidate
    lane = new_lane(bench, 8)
    for index in range(1, len(lane.markers)):
        lane.rewrite(index, lane.lane, (lane.markers[index].count + 5) & 0xFF)
    analysis = await send(bench, lane)
    analysis.expect_lock(3, "lock", latest=4)
    finish(analysis, "COUNT jump")

    # another lane number on the second marker
    lane = new_lane(bench, 8)
    lane.rewrite(1, lane.lane ^ 1, lane.markers[1].count)
    analysis = await send(bench, lane)
    analysis.expect_lock(4, "lock")
    finish(analysis, "LANE change")

    # SYNC error on the second marker
    lane = new_lane(bench, 8)
    lane.flip(1, 1, rng, within=SYNC_BITS)
    analysis = await send(bench, lane)
    analysis.expect_lock(4, "lock")
    finish(analysis, "SYNC error")

    # PAD is not looked at before lock
    lane = new_lane(bench, 7)
    lane.flip(0, 3, rng, within=range(96, 120))
    lane.flip(1, 3, rng, within=range(96, 120))
    analysis = await send(bench, lane)
    analysis.expect_lock(2, "lock")
    finish(analysis, "PAD errors")

    # a false marker ahead of the first one and another once locked
    lane = new_lane(bench, 8, lead=300)
    lane.plant(rng.randrange(100, 500), lane.lane, rng.randrange(256))
    lane.plant(lane.between_markers(4), lane.lane, lane.markers[4].count)
    analysis = await send(bench, lane)
    analysis.expect_lock(2, "lock", latest=3)
    if len(analysis.runs) != 1:
        analysis.error(f"{len(analysis.runs)} output runs, expected 1")
    finish(analysis, "false markers")

    assert not failures, "\n".join(failures)


# PERIOD LENGTH
@watchdog(60_000)
async def other_periods(dut):
    bench = LockBench(dut, seed=161)
    await bench.start(m=5)
    failures = []
    for m, periods in ((5, 6), (255, 4)):
        dut.m_i.value = m
        lane = new_lane(bench, periods, m=m, lead=bench.rng.randrange(50))
        analysis = await send(bench, lane)
        analysis.expect_lock(2, "lock")
        if len(analysis.runs) != 1 or analysis.losses or analysis.nonzero_biterr():
            analysis.error(f"{len(analysis.runs)} output runs, lock_loss at {analysis.losses}, "
                           f"bit errors {analysis.nonzero_biterr()}")
        elif analysis.runs[0].last_base < lane.markers[3].position:
            analysis.error("output stops before marker 3")
        failures.extend(f"m {m}: {text}" for text in analysis.errors[:8])
    assert not failures, "\n".join(failures)


# MARKER BIT ERRORS
@watchdog(8_000)
async def marker_bit_errors(dut):
    bench = LockBench(dut, seed=202)
    await bench.start(m=M, marker_err_max=3, unlock_misses=4)
    lane = new_lane(bench, 22)
    rng = bench.rng

    # hits, three misses and a hit, four misses, relock, hits
    plan = {3: (3, None), 4: (1, None), 5: (3, COUNT_BITS), 6: (4, None), 7: (4, None),
            8: (4, None), 9: (2, None), 10: (3, SYNC_BITS), 11: (4, None), 12: (4, COUNT_BITS),
            13: (4, None), 14: (4, SYNC_BITS), 19: (3, None), 20: (2, None)}
    for index, (count, within) in plan.items():
        lane.flip(index, count, rng, within=within or range(MARKER_BITS))
    hits = [plan[i][0] for i in sorted(plan) if plan[i][0] <= 3]

    analysis = await send(bench, lane)
    analysis.expect_lock(2, "first lock")
    loss = expect_loss(analysis, 14, "fourth miss")
    if len(analysis.losses) != 1:
        analysis.error(f"lock_loss at steps {analysis.losses}, expected once at marker 14")
    if loss is not None:
        analysis.expect_lock(17, "relock", after=loss)
        if analysis.locks[0][1] is None or abs(analysis.locks[0][1] - loss) > SLACK:
            analysis.error(f"status_o.locked falls at {analysis.locks[0][1]}, lock_loss at {loss}")
    if analysis.nonzero_biterr() != hits:
        analysis.error(f"bit errors reported {analysis.nonzero_biterr()}, hits carried {hits}")
    if len(analysis.runs) != 2:
        analysis.error(f"{len(analysis.runs)} output runs, expected 2")
    check(analysis, f"lane {lane.lane}, latency {sorted(analysis.latency)}")


@watchdog(8_000)
async def marker_error_limits(dut):
    bench = LockBench(dut, seed=203)
    await bench.start(m=M, marker_err_max=0, unlock_misses=1)
    failures = []

    # no bit error allowed, one miss drops lock
    lane = new_lane(bench, 12)
    lane.flip(4, 1, bench.rng, within=SYNC_BITS)
    lane.flip(8, 1, bench.rng)
    analysis = await send(bench, lane)
    analysis.expect_lock(2, "first lock")
    loss = expect_loss(analysis, 4, "single miss")
    if loss is not None:
        analysis.expect_lock(7, "relock", after=loss)
        expect_loss(analysis, 8, "second single miss", after=loss + 1)
    if len(analysis.losses) != 2 or analysis.nonzero_biterr():
        analysis.error(f"lock_loss at {analysis.losses}, bit errors {analysis.nonzero_biterr()}")
    failures += analysis.errors

    # seven errors allowed, two misses drop lock
    bench.dut.marker_err_max_i.value = 7
    bench.dut.unlock_misses_i.value = 2
    lane = new_lane(bench, 13)
    for index, count in {3: 7, 4: 8, 5: 6, 6: 8, 7: 8}.items():
        lane.flip(index, count, bench.rng, within=SYNC_BITS if index == 7 else range(MARKER_BITS))
    analysis = await send(bench, lane)
    analysis.expect_lock(2, "first lock")
    loss = expect_loss(analysis, 7, "second miss")
    if loss is not None:
        analysis.expect_lock(10, "relock", after=loss)
    if len(analysis.losses) != 1 or analysis.nonzero_biterr() != [7, 6]:
        analysis.error(f"lock_loss at {analysis.losses}, bit errors {analysis.nonzero_biterr()}, "
                       f"expected one loss and [7, 6]")
    failures += analysis.errors
    assert not failures, "\n".join(failures[:25])


# BIT SLIP
@watchdog(8_000)
async def bit_slip(dut):
    bench = LockBench(dut, seed=303)
    await bench.start(m=M)
    lane = new_lane(bench, 22)
    lane.slip(lane.between_markers(4), insert=False, rng=bench.rng)
    lane.slip(lane.between_markers(12), insert=True, rng=bench.rng)
    analysis = await send(bench, lane)

    # Markers 5 to 8 and 13 to 16 are misses. The hunt may take the fourth
    # missed marker as its candidate, so relock can come one marker early.
    analysis.expect_lock(2, "first lock")
    first = expect_loss(analysis, 8, "bit dropped")
    if first is not None:
        analysis.expect_lock(10, "relock after the dropped bit", latest=11, after=first)
        second = expect_loss(analysis, 16, "bit inserted", after=first + 1)
        if second is not None:
            analysis.expect_lock(18, "relock after the inserted bit", latest=19, after=second)
    if len(analysis.losses) != 2 or analysis.nonzero_biterr():
        analysis.error(f"lock_loss at {analysis.losses}, bit errors {analysis.nonzero_biterr()}")
    grids = [run.base % 10 for run in analysis.runs]
    if len(grids) != 3:
        analysis.error(f"{len(grids)} output runs, expected 3")
    if phase_rule(analysis.phase_map) is None or len(analysis.phase_map) != len(set(grids)):
        analysis.error(f"status_o.phase does not follow the new grid: {sorted(analysis.phase_map)}")
    check(analysis, f"lane {lane.lane}, latency {sorted(analysis.latency)}")


# RANDOM DATA
@watchdog(PRBS_CYCLES + 1_000)
async def prbs_never_locks(dut):
    cycles = PRBS_CYCLES
    bench = LockBench(dut, seed=404)
    await bench.start(m=M)
    seed = 0x2468_ACE1
    expected = bits_to_words(prbs31(31 + 8 * WORD_BITS, seed=seed)[31:]).tolist()

    # harness source against the model
    dut.prbs_seed_i.value = seed
    await bench.falling
    dut.prbs_i.value = 1
    seen = []
    for _ in range(len(expected) - 1):
        await bench.falling
        seen.append(dut.lane_data.value.to_unsigned())
    assert seen == expected[1:], "the PRBS source differs from the model"
    await Timer((cycles - len(expected) + SLACK) * CLOCK_PERIOD_PS, unit="ps")
    await bench.falling

    counts = {name: int(getattr(dut, name).value)
              for name in ("prbs_words_o", "valid_words_o", "locked_cycles_o", "events_o")}
    dut.prbs_i.value = 0
    assert counts["prbs_words_o"] >= cycles, f"only {counts['prbs_words_o']} PRBS words sent"
    assert not (counts["valid_words_o"] or counts["locked_cycles_o"] or counts["events_o"]), (
        f"random data: {counts}")


# VALID GAPS
@watchdog(6_000)
async def valid_gaps(dut):
    bench = LockBench(dut, seed=505)
    await bench.start(m=M)
    lane = new_lane(bench, 12)
    bench.begin(lane)

    await bench.run_until_bit(lane.between_markers(1), gap=0.2)
    await bench.run(63, valid=False)
    await bench.cycle()
    await bench.run_until_bit(lane.between_markers(3), gap=0.2)
    await bench.run(63, valid=False)
    await bench.cycle()
    await bench.run_until_bit(lane.between_markers(5), gap=0.3)
    gap = bench.step
    await bench.run(64, valid=False)
    await bench.cycle()
    await bench.run_until_word(len(bench.words) - 1, gap=0.2)
    await bench.drain()

    analysis = Analysis(bench)
    analysis.expect_lock(2, "first lock")
    losses = analysis.losses
    if len(losses) != 1 or not gap + 64 <= losses[0] <= gap + 64 + SLACK:
        analysis.error(f"lock_loss at {losses}, expected once between steps {gap + 64} "
                       f"and {gap + 64 + SLACK}")
    else:
        analysis.expect_lock(8, "relock after the gap", after=losses[0])
    if analysis.nonzero_biterr():
        analysis.error(f"bit errors {analysis.nonzero_biterr()} without cause")
    if len(analysis.runs) != 2:
        analysis.error(f"{len(analysis.runs)} output runs, expected 2")
    check(analysis, f"lane {lane.lane}, latency {sorted(analysis.latency)}")


# ENABLE
@watchdog(6_000)
async def enable_clears_state(dut):
    bench = LockBench(dut, seed=606)
    await bench.start(m=M, enable=0)
    lane = new_lane(bench, 16)
    bench.begin(lane)

    await bench.run_until_bit(lane.between_markers(3))
    enabled = bench.step
    bench.set_enable(1)
    await bench.run_until_bit(lane.between_markers(7))
    disabled = bench.step
    bench.set_enable(0)
    await bench.run(40)
    reenabled = bench.step
    bench.set_enable(1)
    await bench.run_until_bit(lane.between_markers(11))
    pulse = bench.step
    bench.set_enable(0)
    await bench.cycle()
    bench.set_enable(1)
    await bench.run_until_word(len(bench.words) - 1)
    await bench.drain()

    analysis = Analysis(bench)
    quiet = [t for t in range(enabled + 1)
             if bench.word_out[t] >> 72 & 1 or bench.status[t] >> 17 & 1 or bench.event[t]]
    if quiet:
        analysis.error(f"output, lock or event while disabled from reset, first at step {quiet[0]}")
    analysis.expect_lock(6, "lock after enable", after=enabled)
    analysis.expect_lock(10, "lock after 40 disabled cycles", after=disabled + 1)
    analysis.expect_lock(14, "lock after one disabled cycle", after=pulse + 1)
    for start, label in ((disabled, "40 cycles"), (pulse, "one cycle")):
        ends = [end for _, end in analysis.locks if end is not None and start <= end]
        if not ends or ends[0] > start + SLACK:
            analysis.error(f"disable for {label} at step {start}: lock held to {ends[:1]}")
    for step, source in analysis.source.items():
        if not bench.enable[source + 1]:
            analysis.error(f"step {step}: word_o.valid for a word taken while disabled")
            break
    late = [t for t in range(disabled + SLACK, reenabled + 1) if bench.word_out[t] >> 72 & 1]
    if late:
        analysis.error(f"word_o.valid while disabled, first at step {late[0]}")
    if len(analysis.runs) != 3:
        analysis.error(f"{len(analysis.runs)} output runs, expected 3")
    if analysis.losses or analysis.nonzero_biterr():
        analysis.error(f"events on disable: lock_loss at {analysis.losses}, "
                       f"bit errors {analysis.nonzero_biterr()}")
    check(analysis, f"lane {lane.lane}, latency {sorted(analysis.latency)}")
