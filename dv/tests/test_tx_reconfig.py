import math
from dataclasses import dataclass

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from kpf_env.signals import read_packed, timebase
from kpf_model.format import BLOCK_BITS, BLOCK_MASK, marker, oh_block, symbols
from kpf_tx_env.base_test import TxBaseTest
from kpf_tx_env.stimulus import GapValid, PhyReady, phy_lanes
from test_tx_registers import (
    DRAIN_CYCLES,
    SLOTS,
    START_DELAY,
    TxGroupConfig,
    tx_address,
    tx_grp_cfg,
)

WORD_BITS = 60
WORD_MASK = (1 << WORD_BITS) - 1
WORD_SYMBOLS = 6
MARKER_SYMBOLS = 12
REPLACEMENT = BLOCK_MASK
ENABLE_DELAY = 2                     # register write to data path enable, in edges
WORD_ADVANCE = 6                     # advance at which word w reaches the lane, less w
BLOCK_ADVANCE = 2                    # advance at which a block is taken, less its first word
FIFO_DEPTH = 4


def lane_bits(lanes):
    return sum(WORD_MASK << (WORD_BITS * lane) for lane in lanes)


def period_symbols(m):
    return 257 * m + MARKER_SYMBOLS


# PORTS
class PortRecorder:
    """Outputs of every cycle at the falling edge, and the inputs the design samples at each rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.lanes = {}                  # cycle -> lane_data_o
        self.blk_ready = {}              # cycle -> blk_ready_o
        self.lane_ready = {}             # edge -> lane_ready_i
        self.blk_valid = {}              # edge -> blk_valid_i
        self.accepted = [[] for _ in range(SLOTS)]     # (edge, block)
        self.x_cycles = []

    def start(self):
        cocotb.start_soon(self._outputs())
        cocotb.start_soon(self._inputs())

    async def _outputs(self):
        dut = self.dut
        clock = timebase()
        while True:
            await FallingEdge(dut.clk_i)
            cycle = clock.cycle()
            lanes, lanes_x = read_packed(dut.lane_data_o)
            ready, ready_x = read_packed(dut.blk_ready_o)
            if lanes_x or ready_x:
                self.x_cycles.append(cycle)
            self.lanes[cycle] = lanes
            self.blk_ready[cycle] = ready

    async def _inputs(self):
        dut = self.dut
        clock = timebase()
        while True:
            await RisingEdge(dut.clk_i)
            edge = clock.cycle()
            self.lane_ready[edge], _ = read_packed(dut.lane_ready_i)
            valid, _ = read_packed(dut.blk_valid_i)
            self.blk_valid[edge] = valid
            taken = valid & self.blk_ready.get(edge, 0)
            if taken:
                data, _ = read_packed(dut.blk_data_i)
                for slot in range(SLOTS):
                    if taken >> slot & 1:
                        self.accepted[slot].append((edge, data >> (BLOCK_BITS * slot) & BLOCK_MASK))

    def lane_word(self, cycle, lane):
        return self.lanes.get(cycle, 0) >> (WORD_BITS * lane) & WORD_MASK

    def accepted_between(self, slot, first, last=None):
        return [(edge, block) for edge, block in self.accepted[slot]
                if edge >= first and (last is None or edge <= last)]


# LANE STREAMS
class PhyStream:
    """Lane words of one PHY from word 0 on, taken as lane 0 takes them, cut into markers and instance blocks.

    Every presented word must be the oldest one lane 0 has not taken, so a
    word shown in a cycle without a take must be shown again until it is.
    """

    def __init__(self, recorder, config, phy, first, last):
        self.config = config
        self.phy = phy
        self.lanes = list(config.phy_lanes(phy))
        lane_zero = self.lanes[0]
        self.start = None
        self.hold_errors = []
        taken = []
        held = []
        for cycle in range(first, last + 1):
            if self.start is None:
                if recorder.lane_word(cycle, lane_zero) == 0:
                    continue
                self.start = cycle
            held.append(cycle)
            if recorder.lane_ready.get(cycle, 0) >> lane_zero & 1:
                for earlier in held[:-1]:
                    for lane in self.lanes:
                        if recorder.lane_word(earlier, lane) != recorder.lane_word(cycle, lane):
                            self.hold_errors.append((earlier, lane))
                held = []
                taken.append(cycle)
        self.taken = taken
        words = np.array([[recorder.lane_word(cycle, lane) for cycle in taken] for lane in self.lanes],
                         dtype=np.uint64).reshape(len(self.lanes), len(taken))
        shifts = np.arange(WORD_SYMBOLS, dtype=np.uint64) * np.uint64(10)
        self.symbols = ((words[:, :, None] >> shifts) & np.uint64(0x3FF)).astype(np.uint16).reshape(
            len(self.lanes), -1)

    @property
    def length(self):
        return self.symbols.shape[1]

    def marker_errors(self):
        """(period, lane, seen symbols) of every whole marker that differs from the expected one."""
        errors = []
        period = period_symbols(self.config.m)
        lanes_per_phy = self.config.lanes_per_phy
        frame = 0
        while frame * period + MARKER_SYMBOLS <= self.length:
            for index in range(len(self.lanes)):
                logical = self.phy * lanes_per_phy + index
                expected = symbols(marker(logical, frame % 256), MARKER_SYMBOLS)
                seen = [int(value) for value in self.symbols[index, frame * period:frame * period + MARKER_SYMBOLS]]
                if seen != expected:
                    errors.append((frame, logical, seen))
            frame += 1
        return errors

    def instance_blocks(self, instance):
        """[(frame, index, block)] of every whole block of one instance."""
        config = self.config
        k = config.k
        period = period_symbols(config.m)
        payload = 257 * config.m
        blocks = []
        frame = 0
        while frame * period + MARKER_SYMBOLS < self.length:
            first = frame * period + MARKER_SYMBOLS
            available = min(payload, self.length - first)
            stream = np.empty(4 * available, dtype=np.uint16)
            for part in range(4):
                stream[part::4] = self.symbols[instance + k * part, first:first + available]
            bits = ((stream[:, None] >> np.arange(10, dtype=np.uint16)) & 1).astype(np.uint8).reshape(-1)
            for index in range(len(bits) // BLOCK_BITS):
                chunk = np.packbits(bits[index * BLOCK_BITS:(index + 1) * BLOCK_BITS], bitorder="little")
                blocks.append((frame, index, int.from_bytes(chunk.tobytes(), "little")))
            frame += 1
        return blocks


def first_word(m, frame, index):
    """Word of the lanes that carries the first bit of block index of a frame."""
    return (frame * period_symbols(m) + MARKER_SYMBOLS + 257 * index // 40) // WORD_SYMBOLS


class PhyTiming:
    """Edges at which a PHY advances from its start, from the lane 0 readies the design sampled."""

    def __init__(self, recorder, lane_zero, start, last):
        self.advances = [start]          # advance number -> edge
        words = 0                        # words reached and not yet taken (c)
        for edge in range(start + 1, last + 1):
            reached = False
            if words <= 1:
                self.advances.append(edge)
                reached = len(self.advances) - 1 >= WORD_ADVANCE
            take = recorder.lane_ready.get(edge, 0) >> lane_zero & 1 and words >= 1
            words += reached - take

    def edge(self, advance):
        return self.advances[advance] if advance < len(self.advances) else None

    def take_edge(self, m, frame, index):
        return self.edge(first_word(m, frame, index) + BLOCK_ADVANCE)

    @property
    def first_word_cycle(self):
        reached = self.edge(WORD_ADVANCE)
        return None if reached is None else reached + 1


@dataclass
class SlotPrediction:
    ready: dict                          # cycle -> blk_ready_o of the slot
    takes: list                          # (edge, "oh", "client" or "replacement") in order

    def payload(self):
        return [kind for _, kind in self.takes if kind != "oh"]

    def counts(self, first, last):
        """(OH, client, replacement) taken at edges first to last."""
        kinds = [kind for edge, kind in self.takes if first <= edge <= last]
        return kinds.count("oh"), kinds.count("client"), kinds.count("replacement")


# BENCH
class GroupRun:
    """One enable of a group in the data path, from its enable to its stop."""

    def __init__(self, group, config, enabled, data_enable=None):
        self.group = group
        self.config = config
        self.enabled = enabled           # edge that ends the enabling write
        self.data_enable = enabled + ENABLE_DELAY if data_enable is None else data_enable
        self.planned_start = self.data_enable + START_DELAY
        self.start = None                # S, from the lane readies once resolved
        self.register_last = None        # last cycle in which the registers hold EN
        self.stop = None                 # Edq, the last edge at which the data path runs
        self.timing = None               # PhyTiming per PHY
        self.unchecked_ready = set()     # cycles whose ready the specification leaves open

    def end(self, register_last, stop):
        self.register_last = register_last
        self.stop = stop

    def disable_at(self, edge):
        self.end(edge, edge + ENABLE_DELAY)

    @property
    def slots(self):
        return range(self.config.base, self.config.base + self.config.instances)

    def phy_of(self, slot):
        return (slot - self.config.base) // self.config.k

    def name(self):
        c = self.config
        return f"group {self.group} ({c.nphy} x kind {c.kind} at slice {c.base}, m {c.m}, from edge {self.enabled})"


class StreamChecks:
    """Checks of the ports against the rules of the interface specification, applied to the sampled inputs.

    The start, the advances of each PHY, the FIFO of each slot and the OH
    build edges are derived from the lane readies and valids the design
    sampled, independently of the cycle model.
    """

    def register_in_cycle(self, name, index, cycle):
        """Value a SLOT_MID or SLOT_DIAG register held in a cycle."""
        value = 0
        for edge, written in self.slot_writes[(name, index)]:
            if edge < cycle:
                value = written
        return value

    def planned_build_edge(self, run, frame):
        """OH build edge of a frame with lane 0 ready in every cycle from the planned start."""
        if frame == 0:
            return run.planned_start + 1
        return run.planned_start + first_word(run.config.m, frame - 1, 0) + BLOCK_ADVANCE

    def resolve(self, run):
        """S and the advances of every PHY, from the recorded lane readies."""
        if run.timing is not None:
            return run.start is not None
        config = run.config
        last = run.stop if run.stop is not None else max(self.recorder.lane_ready)
        zeros = [config.lane_zero(phy) for phy in range(config.nphy)]
        mask = sum(1 << lane for lane in zeros)
        edge = run.data_enable + START_DELAY
        while edge <= last and self.recorder.lane_ready.get(edge, 0) & mask != mask:
            edge += 1
        run.timing = []
        if edge > last:
            return False
        run.start = edge
        run.timing = [PhyTiming(self.recorder, lane, edge, last) for lane in zeros]
        return True

    def build_edge(self, run, slot, frame):
        if frame == 0:
            return run.start + 1
        return run.timing[run.phy_of(slot)].take_edge(run.config.m, frame - 1, 0)

    def predict_slot(self, run, slot, last_cycle):
        """Ready of every cycle and the kind of every block taken, from the FIFO rules of the specification."""
        m = run.config.m
        timing = run.timing[run.phy_of(slot)] if run.start is not None else None
        takes = {}
        frame = 0
        while timing is not None:
            edges = [timing.take_edge(m, frame, index) for index in range(40 * m)]
            for index, edge in enumerate(edges):
                if edge is not None:
                    takes[edge] = index
            if edges[-1] is None:
                break
            frame += 1
        register_last = run.register_last if run.register_last is not None else math.inf
        stop = run.stop if run.stop is not None else math.inf
        level = 0
        ready = {}
        kinds = []
        for cycle in range(run.enabled + 1, last_cycle + 1):
            high = cycle <= register_last and run.data_enable + 1 <= cycle - 1 <= stop and level < FIFO_DEPTH
            if cycle in run.unchecked_ready:
                high = self.recorder.blk_ready.get(cycle, 0) >> slot & 1
            ready[cycle] = int(high)
            accepted = high and self.recorder.blk_valid.get(cycle, 0) >> slot & 1
            index = takes.get(cycle)
            took = False
            if index == 0:
                kinds.append((cycle, "oh"))
            elif index is not None:
                took = level > 0
                kinds.append((cycle, "client" if took else "replacement"))
            level += int(accepted) - int(took)
        return SlotPrediction(ready, kinds)

    def expected_oh(self, run, slot, frame):
        built = self.build_edge(run, slot, frame)
        mid_register = self.register_in_cycle("SLOT_MID", slot, built - 2)
        mid = mid_register & 0xFF if mid_register >> 8 & 1 else slot - run.config.base
        diag = self.register_in_cycle("SLOT_DIAG", slot, built - 2)
        return oh_block(frame % 256, run.config.gid, mid, rsvd=diag)

    def check_run(self, run):
        """Ready, markers, OH blocks and payload of a run, from word 0 to its stop or the end of the record.

        Returns the SlotPrediction of every slot.
        """
        config = run.config
        last_cycle = run.stop + 1 if run.stop is not None else max(self.recorder.lanes)
        predictions = {}
        if not self.check(self.resolve(run), f"{run.name()}: never started"):
            return predictions
        for phy in range(config.nphy):
            stream = PhyStream(self.recorder, config, phy, run.enabled + 1, last_cycle)
            name = f"{run.name()} PHY {phy}"
            expected = run.timing[phy].first_word_cycle
            if not self.check(stream.start == expected,
                              f"{name}: word 0 presented from cycle {stream.start}, expected {expected} "
                              f"(start at edge {run.start})"):
                continue
            self.check(not stream.hold_errors, f"{name}: {len(stream.hold_errors)} words changed before lane 0 "
                                               f"took them, first (cycle, lane) {stream.hold_errors[:1]}")
            errors = stream.marker_errors()
            self.check(not errors, f"{name}: {len(errors)} markers differ, first (period, lane, symbols) "
                                   f"{errors[:1]}")
            for instance in range(config.k):
                slot = config.home_slice(phy) + instance
                prediction = self.predict_slot(run, slot, last_cycle)
                predictions[slot] = prediction
                self.check_ready(run, slot, prediction)
                self.check_slot_blocks(run, slot, stream.instance_blocks(instance), prediction)
        return predictions

    def check_ready(self, run, slot, prediction):
        wrong = [cycle for cycle, level in prediction.ready.items()
                 if cycle not in run.unchecked_ready and cycle in self.recorder.blk_ready
                 and self.recorder.blk_ready[cycle] >> slot & 1 != level]
        self.check(not wrong, f"{run.name()} slot {slot}: blk_ready_o differs from the FIFO rules in {len(wrong)} "
                              f"cycles, first {[(c, prediction.ready[c]) for c in wrong[:4]]} as (cycle, expected)")

    def check_slot_blocks(self, run, slot, blocks, prediction):
        expected = [block for _, block in self.recorder.accepted_between(slot, run.enabled + 1, run.stop)]
        kinds = prediction.payload()
        pointer = 0
        ordinal = 0
        counts = [0, 0, 0]
        errors = []
        for frame, index, block in blocks:
            where = f"slot {slot} frame {frame} block {index}"
            if index == 0:
                counts[0] += 1
                wanted = self.expected_oh(run, slot, frame)
                if block != wanted:
                    errors.append(f"{where}: OH block 0x{block:065x}, expected 0x{wanted:065x}")
                continue
            kind = kinds[ordinal] if ordinal < len(kinds) else "client"
            ordinal += 1
            if kind == "replacement":
                counts[2] += 1
                if block != REPLACEMENT:
                    errors.append(f"{where}: 0x{block:065x} where the FIFO was empty, replacement expected")
                continue
            counts[1] += 1
            if pointer >= len(expected):
                errors.append(f"{where}: client block beyond the {len(expected)} accepted in this run")
            elif block != expected[pointer]:
                later = expected.index(block) if block in expected else None
                found = "the replacement block" if block == REPLACEMENT else f"block 0x{block:065x}"
                errors.append(f"{where}: {found} is not accepted block {pointer} of the run "
                              f"(found at position {later})")
            pointer += 1
        for message in errors[:6]:
            self.checks(f"{run.name()}: {message}")
        if len(errors) > 6:
            self.checks(f"{run.name()}: {len(errors) - 6} more block errors on slot {slot}")
        self.logger.info(f"{run.name()} slot {slot}: {counts[0]} OH, {counts[1]} client and {counts[2]} "
                         f"replacement blocks compared")
        return counts

    def check_quiet(self, lanes, slots, first, last, context):
        """Lanes send zeros and ready stays low from cycle first to last (lanes as a mask of lane_data_o bits)."""
        busy = [cycle for cycle in range(first, last + 1)
                if self.recorder.lanes.get(cycle, 0) & lanes or self.recorder.blk_ready.get(cycle, 0) & slots]
        self.check(not busy, f"{context}: lanes or ready 0x{slots:02x} busy in cycles {busy[:6]} of {first} to {last}")

    def add_counts(self, totals, predictions, first=0, last=math.inf):
        for slot, prediction in predictions.items():
            before = totals.get(slot, (0, 0, 0))
            totals[slot] = tuple(a + b for a, b in zip(before, prediction.counts(first, last)))
        return totals


class TxLockstepBench(StreamChecks, TxBaseTest):
    """The lock step with the cycle model, with the ports also recorded for the checks of StreamChecks."""

    bound = 40000

    def build_phase(self):
        super().build_phase()
        self.recorder = PortRecorder(cocotb.top)
        self.runs = []
        self.slot_writes = {(name, slot): [] for name in ("SLOT_MID", "SLOT_DIAG") for slot in range(SLOTS)}
        self.counter_sums = {}

    async def begin(self):
        self.recorder.start()
        await FallingEdge(self.env.dut.clk_i)

    # TIME
    async def until_cycle(self, cycle):
        """Wait for the falling edge of the given cycle, or the next one when it has passed."""
        clock = timebase()
        await FallingEdge(self.env.dut.clk_i)
        while clock.cycle() < cycle:
            await FallingEdge(self.env.dut.clk_i)

    # REGISTERS
    async def access(self, name, value=None, index=0, strobe=0xF):
        """One transfer as the design completed it, after the model has checked it."""
        seen = await self.env.apb.transfer(tx_address(name, index), value, strobe)
        await FallingEdge(self.env.dut.clk_i)
        if value is not None and (name, index) in self.slot_writes and not seen.slverr:
            self.slot_writes[(name, index)].append((seen.end_cycle, value))
        return seen

    async def write_at(self, edge, name, value, index=0, context=""):
        """Write with the access phase ending at the given edge."""
        await self.until_cycle(edge - 3)
        seen = await self.access(name, value, index)
        self.check(seen.end_cycle == edge, f"{context}: write ended at edge {seen.end_cycle}, planned for {edge}")
        return seen

    async def expect_write(self, name, value, index=0, refused=False, context=""):
        seen = await self.access(name, value, index)
        self.check(seen.slverr == refused, f"{context}: write of 0x{value:08x} to {name}[{index}] at edge "
                                           f"{seen.end_cycle} {'accepted' if not seen.slverr else 'refused'}")
        return seen

    # GROUPS
    async def start_group(self, group, config, at=None):
        value = tx_grp_cfg(1, config.kind, config.nphy, config.base, config.m, config.gid)
        if at is None:
            seen = await self.expect_write("GRP_CFG", value, group, context=f"enable group {group}")
        else:
            seen = await self.write_at(at, "GRP_CFG", value, group, context=f"enable group {group}")
            self.check(not seen.slverr, f"enable of group {group} at edge {at} refused")
        if seen.slverr:
            return None
        run = GroupRun(group, config, seen.end_cycle)
        self.runs.append(run)
        self.logger.info(f"{run.name()} enabled")
        return run

    async def stop_group(self, run):
        value = tx_grp_cfg(0, run.config.kind, run.config.nphy, run.config.base, run.config.m, run.config.gid)
        seen = await self.expect_write("GRP_CFG", value, run.group, context=f"disable group {run.group}")
        run.disable_at(seen.end_cycle)
        self.logger.info(f"{run.name()} disabled at edge {seen.end_cycle}")
        return seen

    async def read_counter(self, name, index):
        value = await self.read(name, index)
        self.counter_sums[(name, index)] = self.counter_sums.get((name, index), 0) + value
        return value

    async def check_counters(self, totals, context):
        """Clear-on-read slot counters, added over every read, against (OH, client, replacement) totals per slot."""
        for slot, (oh, client, replacement) in totals.items():
            for name, expected in (("SLOT_OH_CNT", oh), ("SLOT_BLK_CNT", client), ("SLOT_UNDERRUN_CNT", replacement)):
                await self.read_counter(name, slot)
                seen = self.counter_sums[(name, slot)]
                self.check(seen == expected, f"{context}: {name}[{slot}] reads add up to {seen}, expected {expected}")


# RECONFIGURATION
@pyuvm.test()
class TxReconfigGroup2(TxLockstepBench):
    """Group 2 goes from 2 x 100G on slots 4 and 5 to 1 x 200G while groups 0, 1 and 3 keep sending.

    Slots 4 and 5 hold valid high throughout, so they offer blocks across
    the disable, the drain and the new enable. The slots of group 0 have
    gaps in valid, and the PHYs of groups 1 and 3 stall on their lane
    readies.
    """

    seed = 8201

    async def body(self):
        await self.begin()
        lockstep = self.env.lockstep
        setups = {0: TxGroupConfig(True, 0, 2, 0, 4, 0x10), 1: TxGroupConfig(True, 1, 1, 2, 5, 0x11),
                  2: TxGroupConfig(True, 0, 2, 4, 4, 0x12), 3: TxGroupConfig(True, 1, 1, 6, 7, 0x13)}
        lockstep.valid[0] = GapValid(high=(20, 300), low=(1, 30), seed=self.rng.getrandbits(32))
        lockstep.valid[1] = GapValid(high=(5, 80), low=(1, 12), seed=self.rng.getrandbits(32))
        lockstep.ready = PhyReady(phy_lanes(setups[1]) + phy_lanes(setups[3]), seed=self.rng.getrandbits(32),
                                  idle_noise=False)
        await self.drained()
        runs = {}
        for group, config in setups.items():
            runs[group] = await self.start_group(group, config)

        # counter and status reads against events
        until = timebase().cycle() + self.rng.randint(900, 1100)
        while timebase().cycle() < until:
            slot = self.rng.randrange(SLOTS)
            name = self.rng.choice(("SLOT_BLK_CNT", "SLOT_OH_CNT", "SLOT_UNDERRUN_CNT", "SLOT_STATUS", "GRP_STATUS"))
            if name.endswith("_CNT"):
                await self.read_counter(name, slot)
            else:
                await self.read(name, slot if name == "SLOT_STATUS" else slot % 4)

        # disable and the drain
        old = runs[2]
        await self.stop_group(old)
        disabled = old.register_last
        new_config = TxGroupConfig(True, 1, 1, 4, 6, 0x22)
        new_value = tx_grp_cfg(1, new_config.kind, new_config.nphy, new_config.base, new_config.m, new_config.gid)
        refused = (("GRP_CFG", new_value, 2, "new configuration during the drain"),
                   ("GRP_CFG", tx_grp_cfg(1, 0, 1, 5, 4, 0x25), 5, "enable on slice 5 during the drain"),
                   ("GRP_CFG", new_value & ~1, 2, "EN clear to the draining group"),
                   ("GRP_CFG", tx_grp_cfg(1, 2, 1, 4, 4, 0x26), 6, "400G over slices 4 to 7"))
        for name, value, index, reason in refused:
            await self.expect_write(name, value, index, refused=True, context=reason)
        await self.expect_write("SLOT_DIAG", 0x0BAD_F00D, 4, context="SLOT_DIAG of a draining slot")
        last = await self.write_at(disabled + DRAIN_CYCLES, "GRP_CFG", new_value, 2,
                                   context="new configuration at the last drain cycle")
        self.check(last.slverr, f"new configuration accepted at edge {last.end_cycle}, the last drain cycle")
        new = await self.start_group(2, new_config, at=disabled + DRAIN_CYCLES + 5)
        if new is None:
            return
        await self.cycles(self.rng.randint(1400, 1600))

        # stop everything
        for run in (runs[0], runs[1], runs[3], new):
            await self.stop_group(run)
        await self.drained()
        await self.cycles(8)

        # ports of slots 4 and 5 across the change
        pair = 0x30
        self.resolve(new)
        self.check_quiet(lane_bits(range(16, 24)), 0, old.stop + 2, new.start + WORD_ADVANCE,
                         "group 2 between its runs")
        gap = [cycle for cycle in range(disabled + 1, new.data_enable + 2) if self.recorder.blk_ready[cycle] & pair]
        self.check(not gap, f"blk_ready_o of slots 4 or 5 high in cycles {gap[:6]}, EN fell at edge {disabled} "
                            f"and rose again at {new.enabled}")
        for slot in (4, 5):
            taken = self.recorder.accepted_between(slot, disabled + 1, new.data_enable + 1)
            self.check(not taken, f"slot {slot}: blocks accepted at edges {[edge for edge, _ in taken][:4]} "
                                  f"with its group disabled")
            first = self.recorder.accepted_between(slot, new.enabled + 1)
            self.check(bool(first) and first[0][0] == new.data_enable + 2,
                       f"slot {slot}: first block of the new configuration accepted at edge "
                       f"{first[0][0] if first else None}, expected {new.data_enable + 2}")

        # streams and counters
        totals = {}
        for run in (runs[0], runs[1], old, new, runs[3]):
            predictions = self.check_run(run)
            self.add_counts(totals, predictions)
            if run.group in (2, 3):
                for slot, prediction in predictions.items():
                    replacements = prediction.payload().count("replacement")
                    self.check(replacements == 0, f"{run.name()} slot {slot}: {replacements} replacement blocks "
                                                  f"with valid held high")
        self.logger.info(f"blocks taken per slot as (OH, client, replacement): {totals}")
        self.check(all(totals[slot][2] > 0 for slot in (0, 1)), f"no underrun on slots 0 and 1: {totals}")
        await self.check_counters(totals, "after every group stopped")
        for slot in range(SLOTS):
            for name in ("SLOT_BLK_CNT", "SLOT_OH_CNT", "SLOT_UNDERRUN_CNT"):
                self.compare_total(name, slot)
        status = await self.read("IRQ_STATUS")
        self.check(status == 0x03, f"IRQ_STATUS reads 0x{status:08x}, underruns of slots 0 and 1 expected alone")
        self.check(not self.recorder.x_cycles, f"unknown values on the outputs in cycles {self.recorder.x_cycles[:4]}")


@pyuvm.test()
class TxSlotOverheadUnderTraffic(TxLockstepBench):
    """SLOT_MID overrides and SLOT_DIAG values written under traffic, each close to the edge that builds an OH block.

    A write that ends at edge E is in the OH blocks built at edge E + 3 and
    later, so writes are placed from four edges before a build edge to one
    after it. The lane readies stay high, which places the build edges.
    """

    seed = 8202
    frames = 14

    async def body(self):
        await self.begin()
        await self.drained()
        setups = {0: TxGroupConfig(True, 0, 2, 0, 4, 0x31), 1: TxGroupConfig(True, 1, 1, 2, 5, 0x32)}
        runs = [await self.start_group(group, config) for group, config in setups.items()]

        # writes around build edges
        plan = []
        for run in runs:
            for frame in range(2, self.frames):
                built = self.planned_build_edge(run, frame)
                slot = self.rng.choice(list(run.slots))
                offset = self.rng.choice((-4, -3, -3, -2, -2, 1))
                if self.rng.random() < 0.5:
                    plan.append((built + offset, "SLOT_DIAG", slot, self.rng.getrandbits(32)))
                else:
                    override = self.rng.random() < 0.75
                    plan.append((built + offset, "SLOT_MID", slot, override << 8 | self.rng.getrandbits(8)))
        plan.sort()
        placed = []
        for edge, name, slot, value in plan:
            if edge - 4 < timebase().cycle():
                continue
            await self.write_at(edge, name, value, slot, context=f"{name}[{slot}] under traffic")
            placed.append(edge)
        self.logger.info(f"{len(placed)} of {len(plan)} writes placed at their edges")
        self.check(len(placed) >= len(plan) // 2, f"only {len(placed)} of {len(plan)} writes could be placed")

        last = max(self.planned_build_edge(run, self.frames + 1) for run in runs)
        await self.until_cycle(last + 8)
        for run in runs:
            await self.stop_group(run)
        await self.drained()
        for run in runs:
            predictions = self.check_run(run)
            self.check(run.start == run.planned_start, f"{run.name()}: started at edge {run.start}, planned "
                                                       f"{run.planned_start}")
            for slot, prediction in predictions.items():
                oh = prediction.counts(0, math.inf)[0]
                self.check(oh >= self.frames, f"{run.name()} slot {slot}: only {oh} OH blocks taken")
        self.check(not self.recorder.x_cycles, f"unknown values on the outputs in cycles {self.recorder.x_cycles[:4]}")
