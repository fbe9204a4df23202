import random
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from kpf_model.align import group_alignment
from kpf_model.format import BLOCK_BITS, MARKER_SYMBOLS, SYMBOL_BITS, WORD_SYMBOLS, period_symbols
from kpf_model.format import field as bit_field
from kpf_model.predict import SlotModel
from kpf_model.tx import GroupConfig, TxGroup

CLOCK_PERIOD_PS = 2222
SLOTS = 8
GROUPS = 8
BLOCK_MASK = (1 << BLOCK_BITS) - 1
SLICE_CFG_BITS = 21
GRP_CFG_BITS = 26
TAG_BITS = 28
STOP_SLACK = 8  # cycles from a disturbance at the input to the last block on the ports
STATES = ("WAIT", "ARM", "FILL", "RUN")


# PORT LAYOUT
def slice_cfg_value(en, group, kind, nphy, base, m):
    return (int(en) | (group & 7) << 1 | (kind & 3) << 4 | (nphy & 15) << 6
            | (base & 7) << 10 | (m & 255) << 13)


def grp_cfg_value(en, kind, nphy, base, m, gid):
    return (int(en) | (kind & 3) << 1 | (nphy & 15) << 3 | (base & 7) << 7
            | (m & 255) << 10 | (gid & 255) << 18)


def tag_value(teardown, in_frame, in_mf, ids_valid, mfas, mid, gid):
    return (gid & 255 | (mid & 255) << 8 | (mfas & 255) << 16 | int(ids_valid) << 24
            | int(in_mf) << 25 | int(in_frame) << 26 | int(teardown) << 27)


# BLOCK CADENCE
def block_cycle(tx, frame, block):
    """Cycle, from the marker of frame 0, in which the deinterleave completes a block."""
    last_symbol = (BLOCK_BITS * block + BLOCK_BITS - 1) // SYMBOL_BITS
    lane_symbol = frame * period_symbols(tx.m) + MARKER_SYMBOLS + last_symbol // 4
    return lane_symbol // WORD_SYMBOLS


def lead_cycles(tx, first_frame, count):
    """Cycle of each of `count` blocks from the OH block of `first_frame`, relative to it."""
    per_frame = tx.blocks_per_frame
    start = block_cycle(tx, first_frame, 0)
    return [block_cycle(tx, first_frame + i // per_frame, i % per_frame) - start
            for i in range(count)]


def delay_for_lag(tx, lag, frame=0):
    """Extra delay of the last member that gives an instance lag of exactly `lag` blocks."""
    return lead_cycles(tx, frame, lag + 1)[lag]


@dataclass
class Segment:
    first_frame: int
    delay: int
    stop: int = None  # first cycle without blocks
    teardown: bool = False  # teardown pulse in the stop cycle


@dataclass
class Phy:
    tx: object
    index: int
    segments: list = field(default_factory=list)


@dataclass
class Delivered:
    cycle: int
    frame: int
    position: int
    data: int
    sof: int
    err: int
    tag: int


class Group:
    def __init__(self, bench, index, kind, nphy, base, m, gid, member_of=None, frames=20,
                 err_rate=0.0):
        self.index = index
        self.cfg = GroupConfig(index, kind, nphy, base, m, gid)
        self.tx = TxGroup(self.cfg, bench.rng.randrange(1 << 30), member_of=member_of)
        self.frames = frames
        self.err_rate = err_rate
        self.phys = [Phy(self.tx, p) for p in range(nphy)]
        self.err_blocks = set()  # (instance, frame, position)

    @property
    def base(self):
        return self.cfg.base

    @property
    def slots(self):
        return list(self.cfg.slices)

    def slot_instance(self, slot):
        return slot - self.base

    def member(self, slot):
        return self.tx.member_of_instance(self.slot_instance(slot))

    def port_of_slot(self, slot):
        return self.base + self.member(slot)

    def override(self, slot, frames, **fields):
        for frame in frames:
            self.tx.overrides[(self.member(slot), frame)] = dict(fields)

    # MODEL PREDICTION
    @property
    def instances(self):
        return range(self.cfg.instances)

    @property
    def blocks_per_frame(self):
        return self.tx.blocks_per_frame

    def block_time(self, instance, index):
        """Input cycle of a block in the first segment of its PHY."""
        frame, position = divmod(index, self.tx.blocks_per_frame)
        segment = self.phys[instance // self.cfg.k].segments[0]
        return segment.delay + block_cycle(self.tx, frame, position)

    def oh_time(self, instance, frame):
        return self.block_time(instance, frame * self.tx.blocks_per_frame)

    def alignment(self):
        """Target and first output frames the model predicts from the first segment of every PHY."""
        first_frames = {i: self.phys[i // self.cfg.k].segments[0].first_frame for i in self.instances}
        return group_alignment(self, first_frames)


class InstAlignBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.groups = []
        self.unknown = []
        self.junk_slots = []  # slots of no group, fed with random blocks in frame

    def group(self, *args, **kwargs):
        group = Group(self, *args, **kwargs)
        self.groups.append(group)
        return group

    # INPUT STREAMS
    def slot_events(self, group, slot):
        """Blocks and teardowns of one slot, in cycle order."""
        phy = group.phys[group.slot_instance(slot) // group.cfg.k]
        events = []
        for segment in phy.segments:
            for frame in range(segment.first_frame, group.frames):
                for position in range(group.tx.blocks_per_frame):
                    cycle = segment.delay + block_cycle(group.tx, frame, position)
                    if segment.stop is not None and cycle >= segment.stop:
                        break
                    events.append((cycle, "blk", frame, position))
                else:
                    continue
                break
            if segment.teardown:
                events.append((segment.stop, "teardown"))
        cycles = [event[0] for event in events]
        assert cycles == sorted(cycles) and len(set(cycles)) == len(cycles), \
            f"slot {slot}: overlapping segments"
        return events

    def build(self):
        """Per-cycle input vectors and, per slot, the blocks delivered."""
        inputs = {}
        self.delivered = {}
        self.tags = {}  # slot -> list of (cycle, tag) changes
        for group in self.groups:
            group.tx.generate(group.frames)
            for slot in group.slots:
                instance = group.slot_instance(slot)
                model = SlotModel()
                changes = [(0, 0)]
                blocks = []
                for event in self.slot_events(group, slot):
                    cycle = event[0]
                    if event[1] == "teardown":
                        model.teardown()
                        inputs.setdefault(cycle, {})[slot] = (None, self.tag_of(model, 1))
                        changes.append((cycle, self.tag_of(model, 1)))
                        changes.append((cycle + 1, self.tag_of(model, 0)))
                        continue
                    _, _, frame, position = event
                    data = group.tx.block(instance, frame, position)
                    err = int(self.rng.random() < group.err_rate
                              or (instance, frame, position) in group.err_blocks)
                    if position == 0:
                        model.oh(data, bool(err))
                    tag = self.tag_of(model, 0)
                    inputs.setdefault(cycle, {})[slot] = ((data, int(position == 0), err), tag)
                    if tag != changes[-1][1]:
                        changes.append((cycle, tag))
                    blocks.append(Delivered(cycle, frame, position, data, int(position == 0),
                                            err, tag))
                self.delivered[slot] = blocks
                self.tags[slot] = changes
        self.last_input = max(inputs)
        return inputs

    @staticmethod
    def tag_of(model, teardown):
        captured = model.captured or {}
        return tag_value(teardown, model.in_frame, model.in_multiframe, model.captured is not None,
                         model.expected_mfas, captured.get("mid", 0), captured.get("gid", 0))

    # SIMULATION
    async def run(self, tail=700):
        dut = self.dut
        inputs = self.build()
        slice_cfg = [0] * SLOTS
        grp_cfg = [0] * GROUPS
        for group in self.groups:
            c = group.cfg
            grp_cfg[group.index] = grp_cfg_value(1, c.kind, c.nphy, c.base, c.m, c.gid)
            for slot in group.slots:
                slice_cfg[slot] = slice_cfg_value(1, group.index, c.kind, c.nphy, c.base, c.m)
        dut.rst_ni.value = 0
        dut.grp_cfg_i.value = sum(v << (GRP_CFG_BITS * g) for g, v in enumerate(grp_cfg))
        dut.slice_cfg_i.value = sum(v << (SLICE_CFG_BITS * s) for s, v in enumerate(slice_cfg))
        for name in ("blk_valid_i", "blk_sof_i", "blk_err_i", "blk_data_i", "tag_i"):
            getattr(dut, name).value = 0
        dut.clk_i.value = 0
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start()
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk_i)

        self.out = {port: [] for port in range(SLOTS)}  # (cycle, data, sof, err)
        self.valid_trace = []
        self.states = {g.index: [] for g in self.groups}  # (cycle, state, member_err)
        self.skew_alarms = {g.index: [] for g in self.groups}
        self.member_err_events = {g.index: [] for g in self.groups}
        self.port_blk = [0] * SLOTS
        self.port_err_blk = [0] * SLOTS
        tag_now = [0] * SLOTS
        end = self.last_input + tail
        for cycle in range(end):
            valid = sof = err = data = 0
            tags = list(tag_now)
            for slot, (blk, tag) in inputs.get(cycle, {}).items():
                tags[slot] = tag
                if blk is not None:
                    valid |= 1 << slot
                    sof |= blk[1] << slot
                    err |= blk[2] << slot
                    data |= blk[0] << (BLOCK_BITS * slot)
                    tag_now[slot] = tag
                else:
                    tag_now[slot] = tag & ~(1 << 27)
            # blocks of idle cycles are junk that the unit must ignore
            for slot in range(SLOTS):
                if not valid >> slot & 1:
                    data |= self.rng.getrandbits(BLOCK_BITS) << (BLOCK_BITS * slot)
            for slot in self.junk_slots:
                valid |= self.rng.getrandbits(1) << slot
                sof |= int(self.rng.random() < 0.05) << slot
                tags[slot] = tag_value(0, 1, 1, 1, self.rng.randrange(256), self.rng.randrange(8),
                                       self.rng.randrange(256))
            dut.blk_valid_i.value = valid
            dut.blk_sof_i.value = sof
            dut.blk_err_i.value = err
            dut.blk_data_i.value = data
            dut.tag_i.value = sum(t << (TAG_BITS * s) for s, t in enumerate(tags))
            await FallingEdge(dut.clk_i)
            self.sample(cycle)

    def read(self, signal, cycle):
        value = signal.value
        if not value.is_resolvable:
            self.unknown.append((cycle, signal._name))
            return 0
        return int(value)

    def sample(self, cycle):
        dut = self.dut
        valid = self.read(dut.blk_valid_o, cycle)
        self.valid_trace.append(valid)
        if valid:
            sof = self.read(dut.blk_sof_o, cycle)
            err = self.read(dut.blk_err_o, cycle)
            data = self.read(dut.blk_data_o, cycle)
            for port in range(SLOTS):
                if valid >> port & 1:
                    self.out[port].append((cycle, data >> (BLOCK_BITS * port) & BLOCK_MASK,
                                           sof >> port & 1, err >> port & 1))
        state = self.read(dut.state_o, cycle)
        member_err = self.read(dut.member_err_o, cycle)
        skew = self.read(dut.skew_alarm_o, cycle)
        member_event = self.read(dut.member_err_event_o, cycle)
        for group in self.groups:
            g = group.index
            now = (state >> (2 * g) & 3, member_err >> g & 1)
            if not self.states[g] or self.states[g][-1][1:] != now:
                self.states[g].append((cycle, *now))
            if skew >> g & 1:
                self.skew_alarms[g].append(cycle)
            if member_event >> g & 1:
                self.member_err_events[g].append(cycle)
        blk = self.read(dut.port_blk_o, cycle)
        err_blk = self.read(dut.port_err_blk_o, cycle)
        for port in range(SLOTS):
            self.port_blk[port] += blk >> port & 1
            self.port_err_blk[port] += err_blk >> port & 1

    # STATE HISTORY
    def state_at(self, group, cycle):
        value = (0, 0)
        for when, state, member_err in self.states[group.index]:
            if when > cycle:
                break
            value = (state, member_err)
        return value

    def state_text(self, group):
        return ", ".join(f"{STATES[s]}{'+merr' if e else ''}@{c}"
                         for c, s, e in self.states[group.index][:24])

    def arm_cycles(self, group):
        """Cycles in which the group left WAIT."""
        history = self.states[group.index]
        return [history[i][0] for i in range(1, len(history))
                if history[i - 1][1] == 0 and history[i][1] != 0]

    def wait_cycles(self, group):
        """Cycles in which the group returned to WAIT."""
        history = self.states[group.index]
        return [history[i][0] for i in range(1, len(history))
                if history[i - 1][1] != 0 and history[i][1] == 0]

    # OUTPUT ANALYSIS
    def episodes(self, group, problems):
        """Runs of output between flushes: list of dicts port -> list of delivered indices."""
        index_of = {}
        for slot in group.slots:
            index_of[slot] = {d.data: i for i, d in enumerate(self.delivered[slot])}
        slot_of_port = {group.port_of_slot(slot): slot for slot in group.slots}
        ports = sorted(slot_of_port)

        # ports of one group present blocks in the same cycles
        mask = sum(1 << p for p in ports)
        for cycle, valid in enumerate(self.valid_trace):
            if valid & mask and valid & mask != mask:
                problems.append(f"group {group.index}: ports {ports} not in step at cycle "
                                f"{cycle}, valid {valid & mask:#04x}")
                break

        runs = []
        current = None
        previous = {port: None for port in ports}
        length = min(len(self.out[p]) for p in ports)
        for n in range(length):
            entries = {p: self.out[p][n] for p in ports}
            cycle = entries[ports[0]][0]
            located = {}
            for port, (_, data, sof, err) in entries.items():
                slot = slot_of_port[port]
                index = index_of[slot].get(data)
                if index is None:
                    owner = [s for s in index_of if data in index_of[s]]
                    problems.append(f"group {group.index}: port {port} at cycle {cycle} gave a "
                                    f"block that slot {slot} never delivered"
                                    + (f" (it is a block of slot {owner[0]})" if owner else ""))
                    return runs
                block = self.delivered[slot][index]
                if (sof, err) != (block.sof, block.err):
                    problems.append(f"group {group.index}: port {port} at cycle {cycle}: sof/err "
                                    f"{sof}/{err}, delivered as {block.sof}/{block.err}")
                located[port] = index
            follows = [previous[p] is not None and located[p] == previous[p] + 1 for p in ports]
            if all(follows) and current is not None:
                for port in ports:
                    current[port].append(located[port])
            else:
                if any(follows):
                    problems.append(f"group {group.index}: ports broke step at cycle {cycle}")
                starts = {p: self.delivered[slot_of_port[p]][located[p]] for p in ports}
                frames = {b.frame for b in starts.values()}
                if not all(b.sof for b in starts.values()) or len(frames) != 1:
                    problems.append(
                        f"group {group.index}: output at cycle {cycle} does not start with the "
                        f"OH blocks of one frame: " + ", ".join(
                            f"port {p} frame {b.frame} block {b.position}"
                            for p, b in starts.items()))
                current = {p: [located[p]] for p in ports}
                current["cycle"] = cycle
                current["frame"] = starts[ports[0]].frame
                runs.append(current)
            for port in ports:
                previous[port] = located[port]
            current["last_cycle"] = cycle
        if any(len(self.out[p]) != length for p in ports):
            problems.append(f"group {group.index}: block counts differ between ports "
                            f"{[len(self.out[p]) for p in ports]}")
        return runs

    def check_target(self, group, run, problems):
        """The first OH blocks carry the MFAS five above the first slot's latest one at ARM."""
        arms = [c for c in self.arm_cycles(group) if c <= run["cycle"]]
        if not arms:
            problems.append(f"group {group.index}: output at cycle {run['cycle']} without ARM")
            return
        arm = arms[-1]
        first = group.base
        seen = set()
        for cycle in range(arm - 3, arm + 1):
            latest = [d for d in self.delivered[first] if d.sof and d.cycle <= cycle]
            if latest:
                seen.add(bit_field(latest[-1].tag, (16, 8)))
        target = group.tx.mfas(run["frame"])
        if target not in {(m + 5) & 255 for m in seen}:
            problems.append(f"group {group.index}: target MFAS {target:#04x}, first slot's "
                            f"latest MFAS at ARM (cycle {arm}) was "
                            f"{sorted(hex(m) for m in seen)}")

    def check_complete(self, group, run, problems):
        """The run goes on to the last block every slot delivered."""
        for slot in group.slots:
            port = group.port_of_slot(slot)
            want = len(self.delivered[slot]) - 1
            if run[port][-1] != want:
                last = self.delivered[slot][run[port][-1]]
                problems.append(f"group {group.index}: port {port} stopped at frame {last.frame} "
                                f"block {last.position}, {want - run[port][-1]} blocks short")

    def check_counters(self, group, problems):
        for slot in group.slots:
            port = group.port_of_slot(slot)
            blocks = len(self.out[port])
            errors = sum(entry[3] for entry in self.out[port])
            if (self.port_blk[port], self.port_err_blk[port]) != (blocks, errors):
                problems.append(f"port {port}: port events {self.port_blk[port]} blocks, "
                                f"{self.port_err_blk[port]} errored; output {blocks} and {errors}")

    def check_idle_ports(self, problems):
        used = {port for group in self.groups for port in group.slots}
        for port in range(SLOTS):
            if port not in used and self.out[port]:
                problems.append(f"port {port} of no group gave {len(self.out[port])} blocks")

    def instance_lag(self, group, target_frame):
        """Blocks of the leading slot from its target OH block earlier than the last one's."""
        starts = {}
        for slot in group.slots:
            oh = [d for d in self.delivered[slot] if d.sof and d.frame == target_frame]
            starts[slot] = oh[0] if oh else None
        if any(v is None for v in starts.values()):
            return None
        last = max(b.cycle for b in starts.values())
        lead = min(starts, key=lambda s: starts[s].cycle)
        first = self.delivered[lead].index(starts[lead])
        return sum(1 for d in self.delivered[lead][first:] if d.cycle < last)

    def check_runs(self, group, runs, problems):
        """A new run only follows a return to WAIT, and starts at the target MFAS."""
        waits = self.wait_cycles(group)
        for before, after in zip(runs, runs[1:]):
            if not any(before["last_cycle"] - STOP_SLACK <= c <= after["cycle"] for c in waits):
                problems.append(f"group {group.index}: output jumps at cycle {after['cycle']} "
                                f"without a return to WAIT")
        for run in runs:
            self.check_target(group, run, problems)

    def first_tag(self, slot, predicate, after=0):
        """First cycle from `after` on in which the slot's tag meets `predicate`."""
        for cycle, tag in self.tags[slot]:
            if cycle >= after and predicate(tag):
                return cycle
        return None

    def first_block(self, slot, frame):
        return next(d for d in self.delivered[slot] if d.frame == frame)

    def lag_window(self, group, target_frame, lag):
        """Cycles of the leading slot's block `lag` from its target and of the last target OH."""
        starts = {slot: self.first_block(slot, target_frame) for slot in group.slots}
        lead = min(starts, key=lambda s: starts[s].cycle)
        first = self.delivered[lead].index(starts[lead])
        return self.delivered[lead][first + lag - 1].cycle, max(b.cycle for b in starts.values())

    def check_common(self, problems):
        if self.unknown:
            problems.append(f"unknown output values, first at cycle {self.unknown[0][0]} on "
                            f"{self.unknown[0][1]}")
        self.check_idle_ports(problems)
        for group in self.groups:
            self.check_counters(group, problems)

    def report(self, problems):
        lines = [f"seed {self.seed}:"] + problems
        for group in self.groups:
            lines.append(f"group {group.index} states: {self.state_text(group)}")
        return "\n".join(lines)
