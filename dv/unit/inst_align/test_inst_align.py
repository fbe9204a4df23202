import cocotb

from inst_align_bench import STOP_SLACK, InstAlignBench, Segment, block_cycle, delay_for_lag

KIND_100G, KIND_200G = 0, 1
PAIR_MAP = {(0, 0): 2, (0, 1): 0, (1, 0): 3, (1, 1): 1}
QUAD_MAP = {(0, 0): 3, (1, 0): 1, (2, 0): 0, (3, 0): 2}


def in_frame(tag):
    return tag >> 26 & 1


def in_mf(tag):
    return tag >> 25 & 1


def tag_gid(tag):
    return tag & 255


def tag_mid(tag):
    return tag >> 8 & 255


def pair_group(bench, delays, m=4, frames=24, gid=0x5A, **kwargs):
    group = bench.group(0, KIND_200G, 2, 0, m, gid, member_of=PAIR_MAP, frames=frames, **kwargs)
    for phy, delay in zip(group.phys, delays):
        phy.segments = [Segment(0, delay)]
    return group


def quad_group(bench, delays, m=4, frames=24, gid=0xC3, **kwargs):
    group = bench.group(1, KIND_100G, 4, 4, m, gid, member_of=QUAD_MAP, frames=frames, **kwargs)
    for phy, delay in zip(group.phys, delays):
        phy.segments = [Segment(0, delay)]
    return group


def clean(bench, group, problems):
    """One run from the target MFAS to the last block, with no alarm."""
    runs = bench.episodes(group, problems)
    if len(runs) != 1:
        problems.append(f"group {group.index}: {len(runs)} runs of output, one expected")
    if runs:
        bench.check_runs(group, runs, problems)
        bench.check_complete(group, runs[-1], problems)
        bench.dut._log.info("group %d: output from cycle %d at frame %d", group.index,
                            runs[0]["cycle"], runs[0]["frame"])
    if bench.skew_alarms[group.index] or bench.member_err_events[group.index]:
        problems.append(f"group {group.index}: skew alarms at "
                        f"{bench.skew_alarms[group.index][:4]}, member errors at "
                        f"{bench.member_err_events[group.index][:4]}")
    return runs


def stopped_by(bench, group, run, cycle, what, problems):
    if cycle is None:
        problems.append(f"group {group.index}: {what} never reached the input")
        return
    if run["last_cycle"] > cycle + STOP_SLACK:
        problems.append(f"group {group.index}: {what} at cycle {cycle}, ports still running "
                        f"at cycle {run['last_cycle']}")
    if run["last_cycle"] < cycle - 2 * STOP_SLACK:
        problems.append(f"group {group.index}: ports stopped at cycle {run['last_cycle']}, "
                        f"well before the {what} at cycle {cycle}")


def finish(bench, problems):
    bench.check_common(problems)
    assert not problems, bench.report(problems)


# BONDED GROUPS
@cocotb.test()
async def bonded_groups(dut):
    bench = InstAlignBench(dut, seed=301)
    pair = pair_group(bench, (17, 240), frames=18, err_rate=0.01)
    quad = quad_group(bench, (300, 5, 150, 420), m=5, frames=16, err_rate=0.01)
    # errored OH blocks with a wrong MFAS, where the unit must follow the tags
    for group, slot, frames in ((pair, 0, range(4, 13)), (quad, 5, range(5, 14))):
        for frame in frames:
            group.override(slot, [frame], mfas=group.tx.mfas(frame) ^ 0x55)
            group.err_blocks.add((group.slot_instance(slot), frame, 0))
    await bench.run()
    problems = []
    for group in (pair, quad):
        clean(bench, group, problems)
    finish(bench, problems)


@cocotb.test()
async def single_phy_groups(dut):
    bench = InstAlignBench(dut, seed=308)
    single = bench.group(2, KIND_100G, 1, 2, 4, 0x0F, frames=14, err_rate=0.01)
    single.phys[0].segments = [Segment(0, 33)]
    quad = bench.group(5, 2, 1, 4, 5, 0xE1, member_of={(0, 0): 1, (0, 1): 3, (0, 2): 0, (0, 3): 2},
                       frames=14, err_rate=0.01)
    quad.phys[0].segments = [Segment(0, 2)]
    bench.junk_slots = [0, 1, 3]
    await bench.run()
    problems = []
    for group in (single, quad):
        clean(bench, group, problems)
    finish(bench, problems)


# INSTANCE LAG
@cocotb.test()
async def lag_at_limit(dut):
    bench = InstAlignBench(dut, seed=302)
    pair = bench.group(0, KIND_200G, 2, 0, 6, 0x21, member_of=PAIR_MAP, frames=20)
    # the first slot trails, so the target comes from the late PHY
    pair.phys[0].segments = [Segment(0, 10 + delay_for_lag(pair.tx, 512))]
    pair.phys[1].segments = [Segment(0, 10)]
    quad = bench.group(1, KIND_100G, 4, 4, 6, 0x42, member_of=QUAD_MAP, frames=20)
    for phy, lag in zip(quad.phys, (463, 200, 0, 7)):
        phy.segments = [Segment(0, 30 + delay_for_lag(quad.tx, lag))]
    await bench.run()
    problems = []
    for group, lag in ((pair, 512), (quad, 463)):
        runs = clean(bench, group, problems)
        if runs:
            seen = bench.instance_lag(group, runs[0]["frame"])
            if seen != lag:
                problems.append(f"group {group.index}: bench built a lag of {seen}, not {lag}")
    finish(bench, problems)


@cocotb.test()
async def lag_over_limit(dut):
    bench = InstAlignBench(dut, seed=303)
    pair = bench.group(0, KIND_200G, 2, 0, 6, 0x21, member_of=PAIR_MAP, frames=32)
    late = 10 + delay_for_lag(pair.tx, 513)
    # the late PHY restarts with a small lag, which the group must then take
    stop = 10 + block_cycle(pair.tx, 16, 100)
    restart = 10 + delay_for_lag(pair.tx, 40)
    first = next(f for f in range(32) if restart + block_cycle(pair.tx, f, 0) > stop + 20)
    pair.phys[0].segments = [Segment(0, 10)]
    pair.phys[1].segments = [Segment(0, late, stop=stop, teardown=True), Segment(first, restart)]
    quad = quad_group(bench, (60, 0, 250, 120), frames=50)
    await bench.run()

    problems = []
    clean(bench, quad, problems)
    alarms = bench.skew_alarms[pair.index]
    early = [c for c in alarms if c < stop]
    if not early:
        problems.append(f"group 0: no instance skew alarm before cycle {stop}")
    late_alarms = [c for c in alarms if c > stop]
    if late_alarms:
        problems.append(f"group 0: skew alarms after the restart at {late_alarms}")
    # the first attempt takes a target five frames above the first slot's latest OH block
    arm = bench.arm_cycles(pair)[0]
    target = [d for d in bench.delivered[pair.base] if d.sof and d.cycle <= arm][-1].frame + 5
    seen = bench.instance_lag(pair, target)
    if seen != 513:
        problems.append(f"group 0: bench built a lag of {seen}, not 513")
    window = bench.lag_window(pair, target, 513)
    dut._log.info("skew alarms at cycles %s, 513th block at %d, last target OH at %d",
                  alarms, *window)
    if early and not window[0] <= early[0] <= window[1] + STOP_SLACK:
        problems.append(f"group 0: alarm at cycle {early[0]}, the 513th block of the leading "
                        f"slot came at cycle {window[0]} and the last slot's target OH block "
                        f"at cycle {window[1]}")
    if early and not [c for c in bench.wait_cycles(pair)
                      if early[0] - 2 <= c <= early[0] + STOP_SLACK]:
        problems.append(f"group 0: no return to WAIT within {STOP_SLACK} cycles of the alarm "
                        f"at cycle {early[0]}")
    runs = bench.episodes(pair, problems)
    if any(run["cycle"] < stop for run in runs):
        problems.append(f"group 0: output at cycle {runs[0]['cycle']} while the lag was 513")
    if len(runs) != 1:
        problems.append(f"group 0: {len(runs)} runs of output, one expected after the restart")
    if runs:
        bench.check_runs(pair, runs, problems)
        bench.check_complete(pair, runs[-1], problems)
    finish(bench, problems)


# FRAME PHASE
# At m = 4 a frame is 173 1/3 cycles, so the block cadence repeats every third
# frame. Each group targets a frame of another phase, with the leading slot's
# FIFO filled to the limit when RUN starts.
PHASE_LEAD_DELAY = 10
PHASES = (2, 0, 1)  # target frame mod 3 of groups 0 to 2


def phase_groups(bench, lag, frames=26):
    """Three 2 x 100G groups with an instance lag of `lag` at target frames 0, 1 and 2 mod 3.

    Each group takes the first frame on its phase that the model predicts as
    its only target once the late PHY is delayed for the lag there.
    """
    groups = []
    for index, phase in enumerate(PHASES):
        group = bench.group(index, KIND_100G, 2, 2 * index, 4, 0x31 + index,
                            member_of={(0, 0): 1, (1, 0): 0}, frames=frames)
        group.phys[0].segments = [Segment(index, PHASE_LEAD_DELAY)]
        for target in range(index, frames):
            if target % 3 != phase:
                continue
            late = PHASE_LEAD_DELAY + delay_for_lag(group.tx, lag, target)
            group.phys[1].segments = [Segment(index, late)]
            alignment = group.alignment()
            if alignment.targets == {target}:
                break
        else:
            raise ValueError(f"group {index}: no target frame on phase {phase} is predicted alone")
        bench.dut._log.info("group %d: model %s", index, alignment.describe())
        groups.append((group, alignment))
    return groups


def first_target(bench, group):
    """Frame five above the first slot's latest OH block when the group first left WAIT."""
    arms = bench.arm_cycles(group)
    if not arms:
        return None
    return [d for d in bench.delivered[group.base] if d.sof and d.cycle <= arms[0]][-1].frame + 5


def check_outputs(bench, group, alignment, runs, problems):
    bench.dut._log.info("group %d: left WAIT at cycles %s, model ends WAIT in cycle %d", group.index,
                        bench.arm_cycles(group)[:4], alignment.attempts[0][0].reference[0])
    outputs = alignment.outputs
    if runs and runs[0]["frame"] not in outputs:
        problems.append(f"group {group.index}: output starts at frame {runs[0]['frame']}, model "
                        f"allows {sorted(outputs, key=lambda f: -1 if f is None else f)}")
    if not runs and None not in outputs:
        problems.append(f"group {group.index}: no output, model predicts output from frame "
                        f"{min(outputs)}")


@cocotb.test()
async def lag_at_limit_each_phase(dut):
    bench = InstAlignBench(dut, seed=309)
    # group 0 takes the phase at which the leading FIFO needs 514 entries in RUN
    groups = phase_groups(bench, 512)
    await bench.run()
    problems = []
    for group, alignment in groups:
        target = alignment.target
        runs = clean(bench, group, problems)
        check_outputs(bench, group, alignment, runs, problems)
        seen = bench.instance_lag(group, target)
        if seen != 512:
            problems.append(f"group {group.index}: bench built a lag of {seen} at frame "
                            f"{target}, not 512")
    finish(bench, problems)


@cocotb.test()
async def lag_over_limit_each_phase(dut):
    bench = InstAlignBench(dut, seed=310)
    groups = phase_groups(bench, 513)
    await bench.run()
    problems = []
    for group, alignment in groups:
        target = alignment.target
        seen = bench.instance_lag(group, target)
        if first_target(bench, group) != target or seen != 513:
            problems.append(f"group {group.index}: first target frame "
                            f"{first_target(bench, group)} with a lag of {seen}, model predicts "
                            f"frame {target} with a lag of 513")
            continue
        window = bench.lag_window(group, target, 513)
        alarms = bench.skew_alarms[group.index]
        if not [c for c in alarms if window[0] <= c <= window[1] + STOP_SLACK]:
            problems.append(f"group {group.index}: no skew alarm between the 513th block at "
                            f"cycle {window[0]} and the last target OH block at cycle "
                            f"{window[1]}, alarms at {alarms[:4]}")
        # a later target of another phase can give a lag of 512, which must pass
        runs = bench.episodes(group, problems)
        check_outputs(bench, group, alignment, runs, problems)
        for run in runs:
            lag = bench.instance_lag(group, run["frame"])
            if run["frame"] == target or lag is None or lag > 512:
                problems.append(f"group {group.index}: output at cycle {run['cycle']} from "
                                f"frame {run['frame']} with a lag of {lag}")
    finish(bench, problems)


# MEMBER LOSS AND TEARDOWN
@cocotb.test()
async def member_loss(dut):
    bench = InstAlignBench(dut, seed=304)
    pair = pair_group(bench, (0, 200), frames=52)
    quad = quad_group(bench, (60, 0, 250, 120), frames=52, err_rate=0.005)
    # five bad FAWs take slot 1 out of frame, five wrong MFAS values take slot 2 out of multiframe
    pair.override(1, range(16, 21), faw=0)
    for frame in range(34, 39):
        pair.override(2, [frame], mfas=pair.tx.mfas(frame) ^ 0x40)
    await bench.run()

    problems = []
    clean(bench, quad, problems)
    runs = bench.episodes(pair, problems)
    if len(runs) != 3:
        problems.append(f"group 0: {len(runs)} runs of output, three expected")
    else:
        loss = bench.first_tag(1, lambda t: not in_frame(t), after=runs[0]["cycle"])
        stopped_by(bench, pair, runs[0], loss, "loss of frame on slot 1", problems)
        loss = bench.first_tag(2, lambda t: not in_mf(t), after=runs[1]["cycle"])
        stopped_by(bench, pair, runs[1], loss, "loss of multiframe on slot 2", problems)
        bench.check_runs(pair, runs, problems)
        bench.check_complete(pair, runs[-1], problems)
    finish(bench, problems)


@cocotb.test()
async def teardown(dut):
    bench = InstAlignBench(dut, seed=305)
    pair = pair_group(bench, (90, 10), frames=34)
    stop = 10 + block_cycle(pair.tx, 17, 70)
    pair.phys[1].segments = [Segment(0, 10, stop=stop, teardown=True), Segment(18, 10)]
    quad = quad_group(bench, (60, 0, 250, 120), frames=34)
    await bench.run()

    problems = []
    clean(bench, quad, problems)
    runs = bench.episodes(pair, problems)
    if len(runs) != 2:
        problems.append(f"group 0: {len(runs)} runs of output, two expected")
    else:
        stopped_by(bench, pair, runs[0], stop, "teardown", problems)
        bench.check_runs(pair, runs, problems)
        bench.check_complete(pair, runs[-1], problems)
    finish(bench, problems)


# MEMBER AND GROUP IDS
@cocotb.test()
async def member_ids_in_wait(dut):
    bench = InstAlignBench(dut, seed=306)
    pair = pair_group(bench, (0, 130), frames=30)
    # MID out of range, then a duplicate MID, then the right one
    pair.override(2, range(0, 10), mid=6)
    pair.override(2, range(10, 16), mid=pair.member(0))
    quad = quad_group(bench, (60, 0, 250, 120), frames=30)
    quad.override(5, range(0, 14), gid=0x77)
    await bench.run()

    problems = []
    for group, slot, good in ((pair, 2, lambda t: tag_mid(t) == pair.member(2)),
                              (quad, 5, lambda t: tag_gid(t) == quad.cfg.gid)):
        fixed = bench.first_tag(slot, lambda t: in_mf(t) and good(t))
        all_im = max(bench.first_tag(s, in_mf) for s in group.slots)
        early = [c for c in bench.arm_cycles(group) if c < fixed]
        if early:
            problems.append(f"group {group.index}: left WAIT at cycle {early[0]} with bad IDs "
                            f"(fixed at cycle {fixed})")
        if not bench.state_at(group, (all_im + fixed) // 2)[1]:
            problems.append(f"group {group.index}: no member error at cycle "
                            f"{(all_im + fixed) // 2}, between {all_im} and {fixed}")
        if not [c for c in bench.member_err_events[group.index] if c < fixed]:
            problems.append(f"group {group.index}: no member error event before cycle {fixed}")
        runs = bench.episodes(group, problems)
        if len(runs) != 1:
            problems.append(f"group {group.index}: {len(runs)} runs of output, one expected")
        if runs:
            bench.check_runs(group, runs, problems)
            bench.check_complete(group, runs[-1], problems)
        dut._log.info("group %d: all IM at %d, IDs good at %d, member error %s",
                      group.index, all_im, fixed, bench.member_err_events[group.index][:4])
    finish(bench, problems)


@cocotb.test()
async def ids_change_in_run(dut):
    bench = InstAlignBench(dut, seed=307)
    pair = pair_group(bench, (40, 0), frames=34)
    pair.override(3, range(17, 20), gid=0x99)
    quad = quad_group(bench, (60, 0, 250, 120), frames=34)
    quad.override(6, range(18, 20), mid=quad.member(4))
    await bench.run()

    problems = []
    for group, slot, bad in ((pair, 3, lambda t: tag_gid(t) == 0x99),
                             (quad, 6, lambda t: tag_mid(t) == quad.member(4))):
        runs = bench.episodes(group, problems)
        if len(runs) != 2:
            problems.append(f"group {group.index}: {len(runs)} runs of output, two expected")
            continue
        change = bench.first_tag(slot, bad)
        stopped_by(bench, group, runs[0], change, "ID change", problems)
        if not [c for c in bench.member_err_events[group.index]
                if change <= c <= change + STOP_SLACK]:
            problems.append(f"group {group.index}: no member error event within {STOP_SLACK} "
                            f"cycles of cycle {change}: {bench.member_err_events[group.index][:4]}")
        restored = bench.first_tag(slot, lambda t: not bad(t), after=change)
        if runs[1]["cycle"] < restored:
            problems.append(f"group {group.index}: output again at cycle {runs[1]['cycle']} "
                            f"before the IDs were restored at cycle {restored}")
        bench.check_runs(group, runs, problems)
        bench.check_complete(group, runs[-1], problems)
    finish(bench, problems)
