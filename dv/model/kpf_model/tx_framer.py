from collections import deque
from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from .format import BLOCK_BITS, MARKER_BITS, int_to_bits, marker, oh_block, period_symbols
from .reset_sync import ResetSync
from .tx import GroupConfig

# TIMING RULES
ENABLE_DELAY = 2                 # GRP_CFG write to data path enable, Edp = E + 2
START_DELAY = 32                 # S >= Edp + 32
WORD_ADVANCE = 6                 # word w reaches the lane at advance w + 6
BLOCK_ADVANCE = 2                # a block is taken at advance w + 2 of its first word
OH_REGISTER_AGE = 2              # an OH block built at t carries SLOT_MID and SLOT_DIAG of cycle t - 2
FIFO_DEPTH = 4
SLIP_LIMIT = 256
DRAIN_CYCLES = 256
REGISTER_LAG = 3                 # edges a counter or status may trail a data path event

# SIZES
SLOTS = 8
LANES = 32
LANE_BITS = 60
WORD_SYMBOLS = 6
CHUNK_WORDS = 64
PAGE_BLOCKS = 1024
PAGES_KEPT = 24
REPLACEMENT_BLOCK = (1 << BLOCK_BITS) - 1
OH_USED = -2
REPLACEMENT_USED = -1
UNKNOWN_USED = -3

ID_VALUE = 0x4B50_4654
VERSION_VALUE = 0x0001_0000

# REGISTER MAP
REGISTERS = {
    "ID": (0x000, 0, 1),
    "VERSION": (0x004, 0, 1),
    "DRAINING": (0x01C, 0, 1),
    "IRQ_STATUS": (0x020, 0, 1),
    "IRQ_ENABLE": (0x024, 0, 1),
    "GRP_CFG": (0x100, 16, 8),
    "GRP_STATUS": (0x104, 16, 8),
    "GRP_MISMATCH_CNT": (0x108, 16, 8),
    "GRP_SLIP_CNT": (0x10C, 16, 8),
    "SLOT_STATUS": (0x400, 32, 8),
    "SLOT_MID": (0x404, 32, 8),
    "SLOT_DIAG": (0x408, 32, 8),
    "SLOT_BLK_CNT": (0x40C, 32, 8),
    "SLOT_OH_CNT": (0x410, 32, 8),
    "SLOT_UNDERRUN_CNT": (0x414, 32, 8),
}
COUNTERS = ("SLOT_BLK_CNT", "SLOT_OH_CNT", "SLOT_UNDERRUN_CNT", "GRP_MISMATCH_CNT", "GRP_SLIP_CNT")
ADDRESS_MAP = {
    base + stride * index: (name, index)
    for name, (base, stride, count) in REGISTERS.items()
    for index in range(count)
}
COUNTER_ID = {name: number * 8 for number, name in enumerate(COUNTERS)}
BLK_EVENT, OH_EVENT, UNDERRUN_EVENT, MISMATCH_EVENT, SLIP_EVENT = (COUNTER_ID[name] for name in COUNTERS)
COUNTER_COUNT = 8 * len(COUNTERS)
IRQ_UNDERRUN, IRQ_MISMATCH, IRQ_SLIP = 0, 8, 16
IRQ_BITS = 0xFF_FFFF
COUNTER_MAX = 0xFFFF_FFFF


def address_of(name, index=0):
    base, stride, count = REGISTERS[name]
    if not 0 <= index < count:
        raise IndexError(f"{name}[{index}] is outside the map")
    return base + stride * index


# BLOCK SOURCES
class BlockStream:
    """Client blocks of one slot, numbered from 0 in the order they are accepted."""

    def __init__(self, seed):
        self.seed = seed
        self.pages = {}

    def page(self, number):
        found = self.pages.get(number)
        if found is None:
            rng = np.random.default_rng([self.seed, number, 0x7E])
            data = rng.integers(0, 256, size=(PAGE_BLOCKS, 33), dtype=np.uint8)
            data[:, 32] &= 1
            bits = np.unpackbits(data, axis=1, bitorder="little")[:, :BLOCK_BITS]
            found = (data, np.ascontiguousarray(bits))
            if len(self.pages) >= PAGES_KEPT:
                self.pages.pop(min(self.pages))
            self.pages[number] = found
        return found

    def value(self, index):
        data, _ = self.page(index // PAGE_BLOCKS)
        return int.from_bytes(data[index % PAGE_BLOCKS].tobytes(), "little")

    def bits(self, start, count):
        out = np.empty((count, BLOCK_BITS), dtype=np.uint8)
        done = 0
        while done < count:
            index = start + done
            page, offset = divmod(index, PAGE_BLOCKS)
            size = min(count - done, PAGE_BLOCKS - offset)
            out[done:done + size] = self.page(page)[1][offset:offset + size]
            done += size
        return out


def block_bits(value):
    raw = np.frombuffer(value.to_bytes(33, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:BLOCK_BITS]


@lru_cache(maxsize=None)
def marker_symbol_bits(lane, count):
    return int_to_bits(marker(lane, count), MARKER_BITS).reshape(12, 10)


# READ EXPECTATIONS
@dataclass
class ReadExpect:
    """Allowed read data, as fields each with a set of allowed values. Bits outside the fields read zero."""

    fields: list                     # (shift, width, allowed values)
    slverr: bool = False
    counter: tuple = None            # (counter id, cumulative low, cumulative high) of a clear-on-read counter

    @classmethod
    def exact(cls, value, slverr=False):
        return cls([(0, 32, {value})], slverr)

    def matches(self, value):
        covered = 0
        for shift, width, allowed in self.fields:
            mask = (1 << width) - 1
            covered |= mask << shift
            if (value >> shift) & mask not in allowed:
                return False
        return value & ~covered & 0xFFFF_FFFF == 0

    def describe(self):
        parts = []
        for shift, width, allowed in self.fields:
            values = sorted(allowed)
            text = f"0x{values[0]:x}" if len(values) == 1 else "{" + ", ".join(f"0x{v:x}" for v in values) + "}"
            parts.append(text if width == 32 else f"[{shift + width - 1}:{shift}] in {text}")
        return ", ".join(parts) + (" with pslverr" if self.slverr else "")


@dataclass
class ApbResult:
    edge: int
    write: bool
    address: int
    wdata: int
    expect: ReadExpect = None
    slverr: bool = False             # predicted pslverr of a write
    wait_states: int = 1
    wait_allowed: bool = False       # the transfer met a register reset and may wait
    value: int = None                # read data seen
    errors: list = field(default_factory=list)


# DATA PATH STATE
@dataclass
class Slot:
    index: int
    stream: BlockStream
    accepted: int = 0                # blocks accepted since the model started
    fifo: deque = field(default_factory=deque)      # (stream index, accept edge)
    run: object = None
    phy: object = None
    q: int = 0
    oh: dict = field(default_factory=dict)           # frame -> OH block
    oh_sent: bool = False
    mfas: int = 0
    blocks: list = None              # (frame, position, stream index or OH/replacement marker, edge) when recorded


class Phy:
    def __init__(self, run, number):
        cfg = run.cfg
        self.run = run
        self.number = number
        self.home = cfg.home_slice(number)
        self.k = cfg.k
        self.lanes = cfg.lanes_per_phy
        self.lane0 = 4 * self.home
        self.lane_mask = ((1 << self.lanes) - 1) << self.lane0
        self.shift = LANE_BITS * self.lane0
        self.slots = []
        self.lane_numbers = [number * self.lanes + local for local in range(self.lanes)]
        local = np.arange(self.lanes)
        self.lane_q = local % self.k
        self.lane_row = local // self.k
        self.c = 0
        self.advances = 0
        self.taken = 0
        self.next_frame = 0
        self.next_block = 0
        self.next_word = run.first_word(0, 0)
        self.frames = {}             # frame -> (bits (k, blocks * 257), used (k, blocks))
        self.chunks = {}             # chunk -> PHY lane words, shifted into place
        self.pending = deque()       # (last word, accept edge, slot, stream index) of client blocks
        self.taken_words = None      # PHY words taken by lane 0, when recorded

    def payload_ordinal(self, frame, position):
        return frame * (self.run.blocks - 1) + position - 1

    def next_payload_ordinal(self):
        return self.payload_ordinal(self.next_frame, max(self.next_block, 1))


class GroupRun:
    """One enable of a group in the data path, from Edp to the clear after Edq."""

    def __init__(self, cfg, edp, slots):
        self.cfg = cfg
        self.edp = edp
        self.edq = None
        self.start = None
        self.slip = False
        self.m = cfg.m
        self.period = period_symbols(cfg.m)
        self.blocks = 40 * cfg.m
        self.symbols = 1028 * cfg.m
        self.phys = [Phy(self, p) for p in range(cfg.nphy)]
        self.slots = []
        self.lane0_mask = 0
        for phy in self.phys:
            self.lane0_mask |= 1 << phy.lane0
            for q in range(cfg.k):
                slot = slots[phy.home + q]
                slot.run, slot.phy, slot.q = self, phy, q
                slot.oh = {}
                slot.oh_sent = False
                slot.mfas = 0
                phy.slots.append(slot)
                self.slots.append(slot)
        self.slot_mask = sum(1 << slot.index for slot in self.slots)
        self.latencies = []          # (slot, stream index, accept edge, latency from the later of acceptance and S)

    def first_word(self, frame, position):
        return (frame * self.period + 12 + (257 * position) // 40) // WORD_SYMBOLS

    def last_word(self, frame, position):
        return (frame * self.period + 12 + (257 * position + 256) // 40) // WORD_SYMBOLS

    @property
    def running(self):
        return self.start is not None


class TxFramerModel:
    """Cycle model of kpf_tx_framer.

    Call outputs() for the values of the current cycle, then edge() with the
    inputs sampled at the edge that ends it. Cycle t ends at edge t. The
    model follows these readings of the interface specification:

    - The running bits read high in cycles S + 1 to Edq + 1, and a ready
      mismatch is counted in the same cycles, so at the edges t with
      S < t <= Edq + 1.
    - OH sent is high once the first OH block of the run was taken.
    - Counters, status registers and interrupt bits may trail a data path
      event by zero to three edges, each event on its own. Reads and irq_o are
      checked against the range this allows.
    - A drain lasts from the edge of the disabling write to 256 edges later,
      so DRAINING reads high in cycles E + 1 to E + 256.
    - With L the first edge that samples a reset input low, the registers
      take the data path events up to edge L and none from L + 1 until the
      block flag clears at the fourth high sample. An internal reset asserts
      at edge L + 2, also when the input is high again there.
    """

    def __init__(self, streams=None, seed=0, record=False):
        if streams is None:
            streams = [BlockStream([seed, slot]) for slot in range(SLOTS)]
        self.slots = [Slot(index, stream) for index, stream in enumerate(streams)]
        self.record = record
        self.cycle = 0
        self.runs = [None] * 8       # data path run per group
        self.ended = []              # finished runs, for latency and records
        self.ready = 0
        self.events = []             # (edge, name, index) of counted data path events, when recorded

        # registers
        self.grp_cfg = [0] * 8
        self.drain_end = [None] * 8
        self.irq_enable = 0
        self.slot_mid = [0] * SLOTS
        self.slot_diag = [0] * SLOTS
        self.register_history = deque([(tuple(self.slot_mid), tuple(self.slot_diag))] * 4, maxlen=4)
        self.pending_runs = []       # (edge, group, action, config)

        # register views with their lag
        self.event_ring = deque([[0] * COUNTER_COUNT for _ in range(4)], maxlen=4)
        self.irq_ring = deque([0] * 4, maxlen=4)
        self.w1c_ring = deque([0] * 4, maxlen=4)
        self.totals = [0] * COUNTER_COUNT
        self.base_sure = [0] * COUNTER_COUNT          # totals at the last register reset, for the low bound
        self.base_all = [0] * COUNTER_COUNT           # the same, for the high bound
        self.reads = [0] * COUNTER_COUNT             # read since the last register reset
        self.counting = True
        self.irq_certain = 0
        self.irq_possible = 0
        self.irq_now = (0, 0)        # irq_o must and may be high in the current cycle
        self.status_ring = deque(maxlen=REGISTER_LAG + 1)

        # resets, both held low from power-on
        self.rst = ResetSync()
        self.preset = ResetSync()
        self.w1c_now = 0
        self.apb = None
        self.apb_results = []
        self.status_ring.append(self.snapshot())

    # OUTPUTS
    def lane_data(self):
        value = 0
        for run in self.runs:
            if run is None or run.start is None:
                continue
            for phy in run.phys:
                if phy.c:
                    value |= self.word(phy, phy.taken)
        return value

    def outputs(self):
        """(lane_data_o, blk_ready_o, irq_o must be high, irq_o may be high) of the current cycle."""
        must, may = self.irq_now
        return self.lane_data(), self.ready, must, may

    def lane_words(self, value=None):
        value = self.lane_data() if value is None else value
        mask = (1 << LANE_BITS) - 1
        return [(value >> (LANE_BITS * lane)) & mask for lane in range(LANES)]

    # LANE WORDS
    def word(self, phy, index):
        chunk = phy.chunks.get(index // CHUNK_WORDS)
        if chunk is None:
            chunk = self.compute_chunk(phy, index // CHUNK_WORDS)
        return chunk[index % CHUNK_WORDS]

    def compute_chunk(self, phy, number):
        run = phy.run
        first = number * CHUNK_WORDS * WORD_SYMBOLS
        count = CHUNK_WORDS * WORD_SYMBOLS
        out = np.empty((phy.lanes, count, 10), dtype=np.uint8)
        frame_first, frame_last = first // run.period, (first + count - 1) // run.period
        for frame in range(frame_first, frame_last + 1):
            low = max(first, frame * run.period)
            high = min(first + count, (frame + 1) * run.period)
            bits, _ = self.frame_arrays(phy, frame)
            symbols = bits.reshape(phy.k, run.symbols, 10)
            marker_end = min(high, frame * run.period + 12)
            if low < marker_end:
                positions = np.arange(low - frame * run.period, marker_end - frame * run.period)
                for local, lane in enumerate(phy.lane_numbers):
                    out[local, low - first:marker_end - first] = marker_symbol_bits(lane, frame & 255)[positions]
            payload_low = max(low, frame * run.period + 12)
            if payload_low < high:
                payload = np.arange(payload_low - frame * run.period - 12, high - frame * run.period - 12)
                index = 4 * payload[None, :] + phy.lane_row[:, None]
                out[:, payload_low - first:high - first] = symbols[phy.lane_q[:, None], index]
        words = out.reshape(phy.lanes, CHUNK_WORDS, LANE_BITS).transpose(1, 0, 2).reshape(CHUNK_WORDS, -1)
        packed = np.packbits(words, axis=1, bitorder="little")
        chunk = [int.from_bytes(row.tobytes(), "little") << phy.shift for row in packed]
        phy.chunks[number] = chunk
        for old in [key for key in phy.chunks if key < number - 1]:
            del phy.chunks[old]
        return chunk

    def frame_arrays(self, phy, frame):
        found = phy.frames.get(frame)
        if found is None:
            run = phy.run
            if (frame, 0) < (phy.next_frame, phy.next_block):
                raise RuntimeError(f"frame {frame} of PHY {phy.number} is built after its blocks were taken")
            found = (np.empty((phy.k, run.blocks * BLOCK_BITS), dtype=np.uint8),
                     np.empty((phy.k, run.blocks), dtype=np.int64))
            phy.frames[frame] = found
            for q in range(phy.k):
                self.fill(phy, frame, q, 0)
            for old in [key for key in phy.frames if key < frame - 2]:
                del phy.frames[old]
        return found

    def fill(self, phy, frame, q, position):
        # Blocks not yet taken are filled as if every slot FIFO stays full. A
        # take that differs rewrites the frame from that block on.
        run = phy.run
        bits, used = phy.frames[frame]
        slot = phy.slots[q]
        if position == 0:
            oh = slot.oh.get(frame)
            if oh is None:
                bits[q, :BLOCK_BITS] = 0
                used[q, 0] = UNKNOWN_USED
            else:
                bits[q, :BLOCK_BITS] = block_bits(oh)
                used[q, 0] = OH_USED
            position = 1
        count = run.blocks - position
        if count <= 0:
            return
        head = slot.fifo[0][0] if slot.fifo else slot.accepted
        start = head + phy.payload_ordinal(frame, position) - phy.next_payload_ordinal()
        bits[q, BLOCK_BITS * position:] = slot.stream.bits(start, count).reshape(-1)
        used[q, position:] = np.arange(start, start + count)

    def invalidate(self, phy, frame, position):
        first = phy.run.first_word(frame, position) // CHUNK_WORDS
        for number in [key for key in phy.chunks if key >= first]:
            del phy.chunks[number]

    # DATA PATH EDGE
    def take_blocks(self, phy, edge):
        run = phy.run
        frame, position = phy.next_frame, phy.next_block
        bits, used = self.frame_arrays(phy, frame)
        for slot in phy.slots:
            q = slot.q
            if position == 0:
                value = slot.oh.get(frame)
                if used[q, 0] != OH_USED:
                    bits[q, :BLOCK_BITS] = block_bits(value)
                    used[q, 0] = OH_USED
                    self.invalidate(phy, frame, 0)
                slot.oh_sent = True
                slot.mfas = frame & 255
                self.event(edge, OH_EVENT, slot.index)
                self.build_oh(slot, frame + 1, edge)
                if slot.blocks is not None:
                    slot.blocks.append((frame, 0, OH_USED, edge))
                continue
            if slot.fifo:
                index, accepted = slot.fifo.popleft()
                self.event(edge, BLK_EVENT, slot.index)
                phy.pending.append((run.last_word(frame, position), accepted, slot.index, index))
            else:
                index = REPLACEMENT_USED
                self.event(edge, UNDERRUN_EVENT, slot.index, IRQ_UNDERRUN + slot.index)
            if slot.blocks is not None:
                slot.blocks.append((frame, position, index, edge))
            if used[q, position] != index:
                if index == REPLACEMENT_USED:
                    bits[q, BLOCK_BITS * position:BLOCK_BITS * (position + 1)] = 1
                else:
                    bits[q, BLOCK_BITS * position:BLOCK_BITS * (position + 1)] = slot.stream.bits(index, 1)[0]
                used[q, position] = index
                self.pending_refill.append((phy, frame, q, position))
        position += 1
        if position == run.blocks:
            frame, position = frame + 1, 0
        phy.next_frame, phy.next_block = frame, position
        phy.next_word = run.first_word(frame, position)
        if self.pending_refill:
            # the rest of each changed frame is filled from the state after the take
            for changed_phy, changed_frame, q, changed_position in self.pending_refill:
                self.fill(changed_phy, changed_frame, q, changed_position + 1)
                for later in changed_phy.frames:
                    if later > changed_frame:
                        self.fill(changed_phy, later, q, 0)
                self.invalidate(changed_phy, changed_frame, changed_position)
            self.pending_refill = []

    def build_oh(self, slot, frame, edge):
        run = slot.run
        mids, diags = self.register_history[-1 - OH_REGISTER_AGE]
        mid_register = mids[slot.index]
        mid = mid_register & 0xFF if mid_register >> 8 & 1 else slot.index - run.cfg.base
        value = oh_block(frame & 255, run.cfg.gid, mid, rsvd=diags[slot.index])
        slot.oh[frame] = value
        slot.oh.pop(frame - 3, None)
        phy = slot.phy
        if frame in phy.frames:
            self.fill(phy, frame, slot.q, 0)
            self.invalidate(phy, frame, 0)

    def event(self, edge, counter, index, irq_bit=None):
        if not self.counting:
            return
        self.edge_events[counter + index] += 1
        if irq_bit is not None:
            self.edge_irq |= 1 << irq_bit
        if self.record:
            self.events.append((edge, COUNTERS[counter // 8], index))

    def counts_events(self):
        # none from the first low sample until the block flag clears
        rst, preset = self.rst, self.preset
        return not (rst.flag or preset.flag or not rst.sampled or not preset.sampled)

    def run_edge(self, run, edge, lane_ready):
        group = run.cfg.index
        if run.start is None:
            if edge >= run.edp + START_DELAY and lane_ready & run.lane0_mask == run.lane0_mask:
                run.start = edge
            return
        if edge == run.start + 1:
            for slot in run.slots:
                self.build_oh(slot, 0, edge)
        if edge <= run.start:
            return
        for phy in run.phys:
            c = phy.c
            reach = 0
            if c <= 1:
                phy.advances += 1
                if phy.advances >= WORD_ADVANCE:
                    reach = 1
                if phy.advances - BLOCK_ADVANCE == phy.next_word:
                    self.take_blocks(phy, edge)
            take = c >= 1 and lane_ready >> phy.lane0 & 1
            if take:
                if phy.taken_words is not None:
                    phy.taken_words.append(self.word(phy, phy.taken) >> phy.shift)
                pending = phy.pending
                while pending and pending[0][0] == phy.taken:
                    _, accepted, slot, index = pending.popleft()
                    run.latencies.append((slot, index, accepted, edge - max(accepted, run.start)))
                phy.taken += 1
                phy.c = c + reach - 1
            else:
                phy.c = c + reach
        self.count_mismatch(run, edge, lane_ready)
        if not run.slip and len(run.phys) > 1:
            first = run.phys[0].advances
            if any(abs(phy.advances - first) > SLIP_LIMIT for phy in run.phys[1:]):
                run.slip = True
                self.event(edge, SLIP_EVENT, group, IRQ_SLIP + group)

    def count_mismatch(self, run, edge, lane_ready):
        group = run.cfg.index
        for phy in run.phys:
            ready = lane_ready & phy.lane_mask
            if ready and ready != phy.lane_mask:
                self.event(edge, MISMATCH_EVENT, group, IRQ_MISMATCH + group)
                return

    def clear_run(self, group):
        run = self.runs[group]
        self.runs[group] = None
        self.ended.append(run)
        for slot in run.slots:
            slot.fifo.clear()
            slot.run = slot.phy = None
            slot.oh = {}
            slot.oh_sent = False
            slot.mfas = 0

    def start_run(self, group, cfg, edp):
        run = GroupRun(cfg, edp, self.slots)
        self.runs[group] = run
        for slot in run.slots:
            if self.record:
                slot.blocks = []
        if self.record:
            for phy in run.phys:
                phy.taken_words = []
        return run

    # EDGE
    def edge(self, valid=0, lane_ready=0, apb=None, rst_n=1, preset_n=1):
        """Apply the rising edge that ends the current cycle.

        valid and lane_ready are blk_valid_i and lane_ready_i as one integer
        each. apb is an ApbSample of the bus in this cycle, or None when psel
        is low. Returns the APB transfer completed at this edge, if any.
        """
        t = self.cycle
        self.edge_events = [0] * COUNTER_COUNT
        self.edge_irq = 0
        self.counting = self.counts_events()
        self.pending_refill = []
        ready = self.ready
        self.irq_enable_before = self.irq_enable
        mids, diags = tuple(self.slot_mid), tuple(self.slot_diag)
        self.register_history.append((mids, diags))

        # data path
        for edge, group, action, cfg in [item for item in self.pending_runs if item[0] == t]:
            if action == "start" and not self.rst.internal:
                if self.runs[group] is None:
                    self.start_run(group, cfg, t)
            elif action == "stop" and self.runs[group] is not None:
                self.runs[group].edq = t
        self.pending_runs = [item for item in self.pending_runs if item[0] > t]
        for group, run in enumerate(self.runs):
            if run is None:
                continue
            if run.edq is not None and t == run.edq + 1:
                # the cycle of the clear is the last running one
                if run.running:
                    self.count_mismatch(run, t, lane_ready)
                self.clear_run(group)
                continue
            if t > run.edp:
                self.run_edge(run, t, lane_ready)
        accepted = valid & ready
        if accepted:
            for slot in self.slots:
                if accepted >> slot.index & 1:
                    slot.fifo.append((slot.accepted, t))
                    slot.accepted += 1

        # registers
        result = self.apb_edge(apb, t)
        self.register_edge(t)
        self.reset_edge(t, rst_n, preset_n)

        # next cycle
        self.cycle = t + 1
        self.ready = self.next_ready()
        self.status_ring.append(self.snapshot())
        return result

    def next_ready(self):
        ready = 0
        for group, run in enumerate(self.runs):
            if run is None or not self.grp_cfg[group] & 1 or self.cycle - 1 <= run.edp:
                continue
            if run.edq is not None and self.cycle - 1 > run.edq:
                continue
            for slot in run.slots:
                if len(slot.fifo) < FIFO_DEPTH:
                    ready |= 1 << slot.index
        return ready

    # RESETS
    def reset_edge(self, t, rst_n, preset_n):
        rst_change = self.rst.edge(rst_n)
        preset_change = self.preset.edge(preset_n)

        # internal resets
        if rst_change == "asserted":
            for group, run in enumerate(self.runs):
                if run is not None:
                    self.clear_run(group)
        if preset_change == "asserted":
            self.clear_registers()
            self.irq_now = (False, False)

        # rst_ni
        if self.rst.went_low:
            self.pending_runs = [item for item in self.pending_runs if item[2] != "start"]
        elif self.rst.flag_cleared:
            for group in range(8):
                if self.grp_cfg[group] & 1 and self.runs[group] is None:
                    self.start_run(group, GroupConfig.from_register(group, self.grp_cfg[group]), t)

        # preset_ni
        if self.preset.went_low:
            self.pending_runs = []
            for run in self.runs:
                if run is not None and (run.edq is None or run.edq > t + 1):
                    run.edq = t + 1
        elif preset_change == "released":
            self.drain_end = [t + DRAIN_CYCLES] * 8

    def clear_registers(self):
        self.grp_cfg = [0] * 8
        self.irq_enable = 0
        self.slot_mid = [0] * SLOTS
        self.slot_diag = [0] * SLOTS
        self.irq_certain = self.irq_possible = 0
        self.base_sure = list(self.totals)
        self.base_all = list(self.totals)
        self.reads = [0] * COUNTER_COUNT
        for back in range(len(self.irq_ring)):
            self.irq_ring[back] = 0

    # REGISTER SIDE
    def register_edge(self, t):
        # irq_o of the next cycle follows status and enable of this one
        enable = self.irq_enable_before
        self.irq_now = (bool(self.irq_certain & enable), bool(self.irq_possible & enable))
        self.event_ring.append(self.edge_events)
        for number, count in enumerate(self.edge_events):
            if count:
                self.totals[number] += count
        self.irq_ring.append(self.edge_irq)
        w1c = self.w1c_now
        self.w1c_ring.append(w1c)
        self.w1c_now = 0
        # index -1 of the rings is edge t, -4 is edge t - 3
        possible = self.irq_ring
        recent = possible[-4] | possible[-3] | possible[-2] | possible[-1]
        self.irq_possible = (self.irq_possible & ~w1c) | (w1c & recent) | possible[-1]
        cleared_since = self.w1c_ring[-3] | self.w1c_ring[-2] | w1c
        self.irq_certain = (self.irq_certain & ~w1c) | (self.irq_ring[-4] & ~cleared_since)
        if self.preset.internal:
            self.irq_certain = self.irq_possible = 0

    def snapshot(self):
        running = slip = 0
        slots = []
        if not (self.rst.flag or self.preset.flag):
            for group, run in enumerate(self.runs):
                if run is not None and run.start is not None and self.cycle > run.start:
                    running |= 1 << group
                    slip |= run.slip << group
        for slot in self.slots:
            run = slot.run
            if run is None or self.rst.flag or self.preset.flag:
                slots.append((0, 0, 0, 0))
                continue
            live = run.start is not None and self.cycle > run.start
            slots.append((int(live), int(slot.oh_sent), len(slot.fifo), slot.mfas))
        return running, slip, tuple(slots)

    def draining(self, t):
        value = 0
        for group, end in enumerate(self.drain_end):
            if end is not None and t <= end:
                value |= 1 << group
        return value

    def group_cfg_refused(self, group, value, t):
        current = self.grp_cfg[group]
        draining = self.draining(t)
        if draining >> group & 1:
            return True
        if current & 1:
            return bool(value & 1)
        if not value & 1:
            return False
        cfg = GroupConfig.from_register(group, value)
        if not cfg.valid():
            return True
        owned = set(cfg.slices)
        for other in range(8):
            if other == group:
                continue
            other_value = self.grp_cfg[other]
            if other_value & 1 or draining >> other & 1:
                if owned & set(GroupConfig.from_register(other, other_value).slices):
                    return True
        return False

    def write_register(self, address, value, strobe, t):
        """Apply a write completed at edge t and return pslverr."""
        word = address & 0xFFC
        if word not in ADDRESS_MAP or strobe != 0xF:
            return True
        name, index = ADDRESS_MAP[word]
        if name == "IRQ_STATUS":
            self.w1c_now |= value & IRQ_BITS
        elif name == "IRQ_ENABLE":
            self.irq_enable = value & IRQ_BITS
        elif name == "SLOT_MID":
            self.slot_mid[index] = value & 0x1FF
        elif name == "SLOT_DIAG":
            self.slot_diag[index] = value & 0xFFFF_FFFF
        elif name == "GRP_CFG":
            if self.group_cfg_refused(index, value, t):
                return True
            current = self.grp_cfg[index]
            if current & 1:
                self.grp_cfg[index] = current & ~1
                self.drain_end[index] = t + DRAIN_CYCLES
                if not self.preset.flag:
                    self.pending_runs.append((t + ENABLE_DELAY, index, "stop", None))
            else:
                self.grp_cfg[index] = value
                if value & 1 and not self.preset.flag:
                    cfg = GroupConfig.from_register(index, value)
                    self.pending_runs.append((t + ENABLE_DELAY, index, "start", cfg))
        return False

    def read_register(self, address, t):
        """Expected data of a read whose first access cycle ends at edge t, and clear a counter."""
        word = address & 0xFFC
        if word not in ADDRESS_MAP:
            return ReadExpect.exact(0, slverr=True)
        name, index = ADDRESS_MAP[word]
        if name == "ID":
            return ReadExpect.exact(ID_VALUE)
        if name == "VERSION":
            return ReadExpect.exact(VERSION_VALUE)
        if name == "DRAINING":
            return ReadExpect.exact(self.draining(t))
        if name == "IRQ_ENABLE":
            return ReadExpect.exact(self.irq_enable)
        if name == "GRP_CFG":
            return ReadExpect.exact(self.grp_cfg[index])
        if name == "SLOT_MID":
            return ReadExpect.exact(self.slot_mid[index])
        if name == "SLOT_DIAG":
            return ReadExpect.exact(self.slot_diag[index])
        if name == "IRQ_STATUS":
            certain, possible = self.irq_certain, self.irq_possible
            fields = [(bit, 1, {certain >> bit & 1} if not (possible ^ certain) >> bit & 1 else {0, 1})
                      for bit in range(24)]
            return ReadExpect(fields)
        if name == "GRP_STATUS":
            running = {snap[0] >> index & 1 for snap in self.status_ring}
            slip = {snap[1] >> index & 1 for snap in self.status_ring}
            return ReadExpect([(0, 1, running), (1, 1, slip)])
        if name == "SLOT_STATUS":
            fields = [(0, 1, set()), (1, 1, set()), (4, 3, set()), (8, 8, set())]
            for snap in self.status_ring:
                for (shift, width, allowed), value in zip(fields, snap[2][index]):
                    allowed.add(value)
            return ReadExpect(fields)
        return self.read_counter(COUNTER_ID[name] + index)

    def read_counter(self, number):
        # Events at edges up to t - 4 are in the value and no event at edge t
        # is. The ring holds edges t - 4 to t - 1 here.
        recent = sum(events[number] for events in list(self.event_ring)[-REGISTER_LAG:])
        low = self.totals[number] - recent - self.base_sure[number] - self.reads[number]
        high = self.totals[number] - self.base_all[number] - self.reads[number]
        allowed = {min(value, COUNTER_MAX) for value in range(max(low, 0), max(high, 0) + 1)}
        return ReadExpect([(0, 32, allowed)], counter=(number, low, high))

    def counter_balance(self, number):
        """(values read, fewest and most events counted) since the last register reset.

        Once the events have stopped and the counter was read, the values
        read must lie in the range.
        """
        return (self.reads[number], self.totals[number] - self.base_sure[number],
                self.totals[number] - self.base_all[number])

    # APB
    def apb_edge(self, sample, t):
        if sample is None or not sample.psel:
            self.apb = None
            return None
        held = self.preset.flag or self.preset.internal
        if not sample.penable:
            self.apb = {"setup": t, "read": None, "wait": held}
            return None
        state = self.apb
        if state is None:
            state = self.apb = {"setup": t - 1, "read": None, "wait": True}
        if t == state["setup"] + 1 and not sample.pwrite:
            state["read"] = self.read_register(sample.paddr, t)
        state["wait"] = state["wait"] or held
        if not sample.pready:
            return None
        self.apb = None
        result = ApbResult(edge=t, write=bool(sample.pwrite), address=sample.paddr, wdata=sample.pwdata,
                           wait_states=t - state["setup"] - 1, wait_allowed=state["wait"])
        if sample.pwrite:
            result.slverr = self.write_register(sample.paddr, sample.pwdata, sample.pstrb, t)
        else:
            result.expect = state["read"] or self.read_register(sample.paddr, t)
        self.check_transfer(result, sample)
        self.apb_results.append(result)
        return result

    def check_transfer(self, result, sample):
        name = ADDRESS_MAP.get(result.address & 0xFFC, ("unmapped", 0))
        where = f"edge {result.edge}: {'write' if result.write else 'read'} of {name[0]}[{name[1]}] " \
                f"(0x{result.address:03x})"
        if result.wait_states != 1 and not result.wait_allowed:
            result.errors.append(f"{where} took {result.wait_states} wait states")
        expect = result.expect
        if result.write:
            if sample.pslverr is not None and bool(sample.pslverr) != result.slverr:
                result.errors.append(f"{where} of 0x{result.wdata:08x}: pslverr {sample.pslverr}, "
                                     f"expected {int(result.slverr)}")
            return
        if sample.prdata is None:
            if expect.counter is not None:
                self.reads[expect.counter[0]] += min(expect.fields[0][2])
            return
        if bool(sample.pslverr) != expect.slverr:
            result.errors.append(f"{where}: pslverr {sample.pslverr}, expected {int(expect.slverr)}")
        if not expect.slverr and not expect.matches(sample.prdata):
            result.errors.append(f"{where}: 0x{sample.prdata:08x}, expected {expect.describe()}")
        if expect.counter is not None:
            allowed = expect.fields[0][2]
            value = sample.prdata if sample.prdata in allowed else min(allowed, key=lambda v: abs(v - sample.prdata))
            self.reads[expect.counter[0]] += value
        result.value = sample.prdata

    # RESULTS
    def all_runs(self):
        return self.ended + [run for run in self.runs if run is not None]

    def latencies(self, group=None):
        return [entry for run in self.all_runs() if group is None or run.cfg.index == group
                for entry in run.latencies]


@dataclass
class ApbSample:
    psel: int
    penable: int
    pwrite: int
    paddr: int
    pwdata: int
    pstrb: int
    pready: int
    prdata: int = None               # seen at completion, None when the model runs alone
    pslverr: int = None


class StandaloneBench:
    """Inputs and one-wait-state APB transfers for the model without a design."""

    def __init__(self, model):
        self.model = model
        self.queue = deque()
        self.current = None
        self.phase = 0
        self.results = []

    def write(self, address, value, strobe=0xF):
        self.queue.append((1, address, value, strobe))

    def read(self, address):
        self.queue.append((0, address, 0, 0xF))

    def idle(self):
        return self.current is None and not self.queue

    def sample(self):
        if self.current is None:
            if not self.queue:
                return None
            self.current = self.queue.popleft()
            self.phase = 0
        write, address, value, strobe = self.current
        self.phase += 1
        done = self.phase == 3
        sample = ApbSample(1, int(self.phase > 1), write, address, value, strobe, int(done))
        if done:
            self.current = None
        return sample

    def step(self, valid=0xFF, lane_ready=0xFFFF_FFFF, rst_n=1, preset_n=1):
        result = self.model.edge(valid, lane_ready, self.sample(), rst_n, preset_n)
        if result is not None:
            self.results.append(result)
        return result

    def power_on(self, cycles=8):
        for _ in range(cycles):
            self.step(0, 0, 0, 0)
        for _ in range(4):
            self.step(0, 0)

    def settle(self, valid=0xFF, lane_ready=0xFFFF_FFFF):
        while not self.idle():
            self.step(valid, lane_ready)
