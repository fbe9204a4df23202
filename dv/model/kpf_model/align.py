import itertools
from dataclasses import dataclass, field

from .format import MARKER_BITS, WORD_BITS, period_bits
from .line import bit_cycle, phy_plans
from .predict import FRAME_ENTER
from .timing import block_time

SYNC_BITS = 64
LOCK_MARKERS = 2  # further markers after the candidate
ANCHOR_STEP = 2  # target count above the newest count seen
TARGET_STEP = 5  # target MFAS above the first slot's latest
LAG_LIMIT = 512
MULTIFRAME_OH = FRAME_ENTER + 1  # OH blocks after the first one until IM

# The specification does not time these internal steps, so each may take
# any cycle of its window. A prediction lists every frame the windows allow.
HUNT_SLACK = 8  # enable to the first hunted lane word
LANE_SLACK = 2  # marker seen on one lane against the lock of another
ARM_SLACK = 8  # last lock to the arming of the PHYs
WAIT_BEFORE = 2  # first slot's OH block missed before the end of WAIT
WAIT_AFTER = 8  # first slot's OH block still counted after it
REARM_SLACK = 16  # instance skew alarm to the next ARM


# GROUP TIMELINES
class PlanTimeline:
    """Block times of a group driven from lane plans, in line cycles."""

    def __init__(self, plans, tx):
        self.plans = plans
        self.tx = tx
        self.instances = range(tx.cfg.instances)
        self.frames = tx.frames
        self.blocks_per_frame = tx.blocks_per_frame

    def block_time(self, instance, index):
        frame, position = divmod(index, self.blocks_per_frame)
        return block_time(self.plans, self.tx, instance, frame, position)

    def oh_time(self, instance, frame):
        return self.block_time(instance, frame * self.blocks_per_frame)


def instance_lag(timeline, frame, limit=4096):
    per_frame = timeline.blocks_per_frame
    times = {i: timeline.oh_time(i, frame) for i in timeline.instances}
    leading = min(times, key=times.get)
    last = max(times.values())
    lag = 0
    while lag < limit and timeline.block_time(leading, frame * per_frame + lag) < last:
        lag += 1
    return lag


# LANE LOCK AND ARMING
def sync_words(plan, frame):
    start = frame * period_bits(plan.group.m)
    return bit_cycle(plan, start), bit_cycle(plan, start + SYNC_BITS - 1)


def marker_end(plan, frame):
    return bit_cycle(plan, frame * period_bits(plan.group.m) + MARKER_BITS - 1)


def candidates(plan, hunt):
    """Markers that can be the lane's first candidate, the last one certain."""
    options = []
    for frame in range(plan.group.frames):
        if frame * period_bits(plan.group.m) < plan.offset:
            continue
        first, last = sync_words(plan, frame)
        if hunt is not None and last < hunt[0]:
            continue
        options.append(frame)
        if hunt is None or first >= hunt[1]:
            return options
    return options


def newest_markers(plan, before):
    """Latest marker of the lane whose last word comes no later than `before`."""
    frame = max(((before - plan.delay + 1) * WORD_BITS + plan.offset) // period_bits(plan.group.m) + 1, 0)
    while frame >= 0 and marker_end(plan, frame) > before:
        frame -= 1
    return frame


def anchor_frames(plans, tx, enable=None):
    """Frames of the marker at which each PHY is deskewed.

    enable gives the first and last line cycle in which the write enabling
    the group can complete, or None when it completes before the lanes start.
    """
    hunt = None if enable is None else (enable[0], enable[1] + HUNT_SLACK)
    locks = {}
    for plan in plans:
        options = candidates(plan, hunt)
        locks[id(plan)] = [marker_end(plan, frame + LOCK_MARKERS) for frame in options]
    commit_first = max(min(ends) for ends in locks.values())
    commit_last = max(max(ends) for ends in locks.values())

    anchors = {}
    for phy in range(tx.cfg.nphy):
        lanes = phy_plans(plans, tx, phy)
        low = max(newest_markers(plan, commit_first - LANE_SLACK) for plan in lanes)
        low = max([low] + [min(candidates(plan, hunt)) + LOCK_MARKERS for plan in lanes])
        high = max(newest_markers(plan, commit_last + ARM_SLACK + LANE_SLACK) for plan in lanes)
        anchors[phy] = list(range(low + ANCHOR_STEP, high + ANCHOR_STEP + 1))
    return anchors


# INSTANCE ALIGNMENT
def latest_frames(timeline, instance, first_frame, earliest, latest):
    """Frames the first slot's latest OH block can have when ARM samples it."""
    frames = range(first_frame, timeline.frames)
    certain = [f for f in frames if timeline.oh_time(instance, f) <= earliest]
    possible = [f for f in frames if timeline.oh_time(instance, f) <= latest]
    low = max(certain + [first_frame])
    return list(range(low, max(possible + [low]) + 1))


@dataclass
class Attempt:
    target: int
    lag: int = None
    reference: tuple = None  # cycles between which ARM sampled the first slot
    alarm: tuple = None  # cycles between which the lag went over the limit


@dataclass
class Alignment:
    anchors: dict = field(default_factory=dict)  # PHY -> anchor frames
    targets: set = field(default_factory=set)  # first target frames
    outputs: set = field(default_factory=set)  # first output frames, None for none
    attempts: list = field(default_factory=list)  # one list of Attempt per path

    @property
    def target(self):
        return next(iter(self.targets)) if len(self.targets) == 1 else None

    @property
    def output(self):
        return next(iter(self.outputs)) if len(self.outputs) == 1 else None

    def describe(self):
        paths = ["; ".join(f"target {a.target} lag {a.lag}" for a in path) for path in self.attempts]
        anchors = f"anchors {self.anchors}, " if self.anchors else ""
        return (f"{anchors}targets {sorted(self.targets)}, first output "
                f"{sorted(self.outputs, key=lambda f: -1 if f is None else f)}, attempts [{' | '.join(paths)}]")


def follow(timeline, first_frames, target, reference, path, result, limit=LAG_LIMIT):
    if target >= timeline.frames:
        result.outputs.add(None)
        result.attempts.append(path + [Attempt(target, reference=reference)])
        return
    lag = instance_lag(timeline, target)
    attempt = Attempt(target, lag, reference)
    if lag <= limit:
        result.outputs.add(target)
        result.attempts.append(path + [attempt])
        return

    # over the limit from the leading slot's next block until the last target OH block
    times = {i: timeline.oh_time(i, target) for i in timeline.instances}
    leading = min(times, key=times.get)
    start = timeline.block_time(leading, target * timeline.blocks_per_frame + limit)
    attempt.alarm = (start, max(times.values()))
    first = min(timeline.instances)
    frames = latest_frames(timeline, first, first_frames[first], start - WAIT_BEFORE,
                           attempt.alarm[1] + REARM_SLACK)
    for frame in frames:
        follow(timeline, first_frames, frame + TARGET_STEP, (start, attempt.alarm[1]), path + [attempt],
               result, limit)


def group_alignment(timeline, first_frames, result=None):
    """Target and first output frames of a group whose slots see OH blocks from first_frames on.

    first_frames maps each instance to its first OH block after the slot
    went out of frame. The slot with the lowest instance is the group's
    first slot.
    """
    result = result or Alignment()
    multiframe = {i: timeline.oh_time(i, f + MULTIFRAME_OH) for i, f in first_frames.items()}
    reference = max(multiframe.values())
    first = min(first_frames)
    frames = latest_frames(timeline, first, first_frames[first] + MULTIFRAME_OH,
                           reference - WAIT_BEFORE, reference + WAIT_AFTER)
    for frame in frames:
        result.targets.add(frame + TARGET_STEP)
        follow(timeline, first_frames, frame + TARGET_STEP, (reference, reference), [], result)
    return result


def predict_alignment(plans, tx, enable=None, known=None):
    """Anchors, targets and first output frames of a group brought up from cold.

    The plans are timing plans (stalls folded into the delays), and every
    lane of the group starts unlocked with its slots out of frame. known
    keeps the slot predictions of earlier calls on the same plans.
    """
    plans = [plan for plan in plans if plan.group is tx and not plan.prbs]
    anchors = anchor_frames(plans, tx, enable)
    key = tuple(tuple(anchors[phy]) for phy in range(tx.cfg.nphy))
    if known is not None and key in known:
        return known[key]
    timeline = PlanTimeline(plans, tx)
    result = Alignment(anchors=anchors)
    k = tx.cfg.k
    for choice in itertools.product(*key):
        first_frames = {i: choice[i // k] for i in timeline.instances}
        group_alignment(timeline, first_frames, result)
    if known is not None:
        known[key] = result
    return result


def enable_search(plans, tx, accept, enables, window=(0, 0)):
    """First enable cycle, None for before the lanes start, whose prediction `accept` takes.

    window widens each enable cycle to the cycles in which the write can
    complete. Returns the enable cycle and its prediction, or (None, None).
    """
    known = {}
    for enable in enables:
        span = None if enable is None else (enable + window[0], enable + window[1])
        alignment = predict_alignment(plans, tx, span, known)
        if accept(alignment):
            return enable, alignment
    return None, None
