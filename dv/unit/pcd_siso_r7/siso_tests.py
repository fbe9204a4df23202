import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from siso_bench import CLOCK_PERIOD_PS, SISO_STAGES, SisoBench, line_statistics


def watchdog(cycles):
    """Run as a test that fails once it passes this many clock cycles."""
    return cocotb.test(timeout_time=cycles * CLOCK_PERIOD_PS, timeout_unit="ps")


def log_statistics(dut, lines):
    stats = line_statistics(lines)
    dut._log.info("lines: " + ", ".join(f"{name} {count}" for name, count in sorted(stats.items())))
    return stats


async def send_and_check(dut, seed, build, gap=0.0, burst=1):
    bench = SisoBench(dut, seed)
    await bench.start()
    lines = bench.source.expect(build(bench.source))
    await bench.run(lines, gap, burst)
    stats = log_statistics(dut, lines)
    assert bench.checked == len(lines)
    assert not bench.failures, bench.report()
    return stats


def corner_lines(source, each):
    lines = []
    for _ in range(each):
        lines += [
            source.reliability_zero(),
            source.lrp_ties(),
            source.metric_ties(),
            source.full_reliability_errors(),
            source.saturation(),
            source.codeword_errors(1),
            source.codeword_errors(2),
        ]
    source.random.shuffle(lines)
    return lines


# RESET
# These run first, so that a pipeline left unknown at power-up shows here
# rather than in the line checks.
@watchdog(200)
async def reset_from_power_up(dut):
    bench = SisoBench(dut, 700)
    dut.rst_ni.value = 0
    bench.drive_idle()
    Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start()
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    seen = []
    for _ in range(2 * SISO_STAGES):
        await FallingEdge(dut.clk_i)
        value = dut.tag_o.value
        seen.append("X" if not value.is_resolvable else str(value.to_unsigned() >> 15 & 1))
        bench.drive_idle()
    dut.rst_ni.value = 1
    for _ in range(2 * SISO_STAGES):
        await FallingEdge(dut.clk_i)
        value = dut.tag_o.value
        seen.append("X" if not value.is_resolvable else str(value.to_unsigned() >> 15 & 1))
        bench.drive_idle()
    trace = "".join(seen)
    assert set(trace) == {"0"}, (f"tag_o.valid from the second edge in reset, {2 * SISO_STAGES} cycles "
                                 f"in reset and {2 * SISO_STAGES} after: {trace}")


@watchdog(3_000)
async def reset_clears_lines_in_flight(dut):
    bench = SisoBench(dut, 707)
    await bench.start()
    lines = bench.source.expect([bench.source.random_line() for _ in range(40)])
    await bench.run(lines[:SISO_STAGES + 4], drain=False)

    # asserted between edges, the reset must clear the valid flags at once
    await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
    dut.rst_ni.value = 0
    await Timer(1, unit="ps")
    valid = dut.tag_o.value
    assert valid.is_resolvable and not valid.to_unsigned() >> 15 & 1, "tag_o.valid high in reset"
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert not dut.tag_o.value.to_unsigned() >> 15 & 1, "tag_o.valid high in reset"
    await bench.reset(cycles=1)

    await bench.idle(2 * SISO_STAGES)
    await bench.run(lines[SISO_STAGES + 4 :])
    assert not bench.failures, bench.report()


# RANDOM LINES
@watchdog(5_000)
async def random_lines_full_rate(dut):
    await send_and_check(dut, 701, lambda source: [source.random_line() for _ in range(1500)])


@watchdog(8_000)
async def random_lines_with_gaps(dut):
    await send_and_check(dut, 702, lambda source: [source.random_line() for _ in range(1500)],
                         gap=0.4, burst=3)


# CORNER LINES
@watchdog(5_000)
async def corner_lines_full_rate(dut):
    stats = await send_and_check(dut, 703, lambda source: corner_lines(source, 60))
    for name in ("R' at +31", "R' at -31", "W at +15", "W at -15", "metric tie against the decision"):
        assert stats[name] > 0, f"no line reached {name}"


@watchdog(5_000)
async def corner_lines_with_gaps(dut):
    await send_and_check(dut, 704, lambda source: corner_lines(source, 30), gap=0.3)


@watchdog(5_000)
async def single_and_double_errors(dut):
    def build(source):
        return [source.codeword_errors(1 + index % 2) for index in range(400)]

    await send_and_check(dut, 705, build)


# VALID CANDIDATE COUNTS
# Eight patterns are always valid, and at most two of the other eight can
# match the syndrome, so 8 to 10 are the only counts a line can give.
@watchdog(5_000)
async def valid_candidate_counts(dut):
    def build(source):
        lines = [source.valid_count_line(count) for count in (8, 9, 10) for _ in range(60)]
        source.random.shuffle(lines)
        return lines

    stats = await send_and_check(dut, 706, build)
    reached = sorted(int(name.split()[-1]) for name in stats if name.startswith("valid candidates"))
    dut._log.info(f"valid candidate counts reached: {reached}")
    assert reached == [8, 9, 10]
