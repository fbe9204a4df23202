import random
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from kpf_model.format import (
    BLOCK_BITS,
    MARKER_BITS,
    MARKER_SYMBOLS,
    SYMBOL_BITS,
    WORD_BITS,
    WORD_SYMBOLS,
    bits_to_words,
    period_bits,
    period_symbols,
)
from kpf_model.predict import Predictor
from kpf_model.tx import GroupConfig, TxGroup

CLOCK_PERIOD_PS = 2222
FLUSH_CYCLES = 80
SLOTS = 8
LANES = 32
SLICE_CFG_BITS = 21
ROW_PAD_MAX = 2
ROW_PAD_BITS = 2


# PORT LAYOUT
def slice_cfg_value(en, group, kind, nphy, base, m):
    return (int(en) | (group & 7) << 1 | (kind & 3) << 4 | (nphy & 15) << 6
            | (base & 7) << 10 | (m & 255) << 13)


def block_last_lane_symbol(block):
    """Lane symbol of a frame that carries the last bit of a block."""
    last_symbol = (BLOCK_BITS * block + BLOCK_BITS - 1) // SYMBOL_BITS
    return MARKER_SYMBOLS + last_symbol // 4


# ROW PADS
SPLIT_BIT_BITS = 4
ROW_PAD_TABLE_BITS = ROW_PAD_BITS * WORD_SYMBOLS + SPLIT_BIT_BITS + 3


class PadTable(list):
    """Pads of a block by the row of its last bit, one more for the bits of the
    split row from split_bit on."""

    def __init__(self, pads, split_row=0, split_bit=SYMBOL_BITS):
        super().__init__(pads)
        self.split_row = split_row
        self.split_bit = split_bit

    @classmethod
    def of(cls, table):
        if isinstance(table, PadTable):
            return PadTable(table, table.split_row, table.split_bit)
        return PadTable(table)

    def pad(self, row, bit):
        return self[row] + int(row == self.split_row and bit >= self.split_bit)

    def pack(self):
        value = sum(pad << (ROW_PAD_BITS * row) for row, pad in enumerate(self))
        value |= self.split_bit << (ROW_PAD_BITS * WORD_SYMBOLS)
        value |= self.split_row << (ROW_PAD_BITS * WORD_SYMBOLS + SPLIT_BIT_BITS)
        return value

    @classmethod
    def unpack(cls, value):
        pads = [value >> (ROW_PAD_BITS * row) & ((1 << ROW_PAD_BITS) - 1) for row in range(WORD_SYMBOLS)]
        split_bit = value >> (ROW_PAD_BITS * WORD_SYMBOLS) & ((1 << SPLIT_BIT_BITS) - 1)
        split_row = value >> (ROW_PAD_BITS * WORD_SYMBOLS + SPLIT_BIT_BITS) & 7
        return PadTable(pads, split_row, split_bit)

    def __repr__(self):
        if self.split_bit >= SYMBOL_BITS:
            return list.__repr__(self)
        return f"{list.__repr__(self)} +1 in row {self.split_row} from bit {self.split_bit}"


def bit_pad(phase, shift, row, bit):
    """Cycles a bit waits after it leaves the lane pipeline to reach the latency of the slowest bit."""
    # the deskew holds rows taken from the previous written word for a cycle
    deskew_wait = int(shift != 0 and row < WORD_SYMBOLS - shift)
    # marker lock sends a bit with the next input word, so every bit of the
    # word it was cut from waits a cycle, and the bits cut from the next one do not
    lock_bit = SYMBOL_BITS * ((row + shift) % WORD_SYMBOLS) + bit
    lock_wait = int(lock_bit + phase < WORD_BITS)
    return ROW_PAD_MAX - deskew_wait - lock_wait


def row_pads(phase, shift):
    """The table the design should hold for a bit phase and symbol shift, from bit_pad."""
    pads = [min(bit_pad(phase, shift, row, bit) for bit in range(SYMBOL_BITS)) for row in range(WORD_SYMBOLS)]
    split = [(row, bit) for row in range(WORD_SYMBOLS) for bit in range(SYMBOL_BITS)
             if bit_pad(phase, shift, row, bit) > pads[row]]
    if not split:
        return PadTable(pads)
    return PadTable(pads, split[0][0], split[0][1])



# PHY WORD STREAMS
class PhyStream:
    """Symbol-aligned words of every lane of one PHY, from the marker of `anchor` on."""

    def __init__(self, tx, phy, anchor, rng):
        self.tx = tx
        self.phy = phy
        self.anchor = anchor
        cfg = tx.cfg
        self.k = cfg.k
        self.lanes = cfg.lanes_per_phy
        self.period = period_symbols(cfg.m)
        group_lanes = [cfg.lane_of(phy, 0, 0) + l for l in range(self.lanes)]
        arrays = tx.lane_arrays(group_lanes)
        start = anchor * period_bits(cfg.m)
        frames = tx.frames - anchor
        n_words = frames * self.period // WORD_SYMBOLS
        self.n_words = n_words
        self.words = []
        for lane in group_lanes:
            bits = arrays[lane][start:start + n_words * WORD_BITS].copy()
            # the decoder returns marker symbols as noise, so the unit may not use them
            for frame in range(frames):
                first = frame * self.period * SYMBOL_BITS
                noise = rng.getrandbits(MARKER_BITS)
                bits[first:first + MARKER_BITS] = [(noise >> i) & 1 for i in range(MARKER_BITS)]
            self.words.append([int(w) for w in bits_to_words(bits)])
        self.tags = [0] * n_words
        for frame in range(frames):
            word, position = divmod(frame * self.period, WORD_SYMBOLS)
            if word < n_words:
                self.tags[word] = 8 | position
        self.uncorr = set()  # (local lane, word)
        self.group_lanes = group_lanes

    def marker_word(self, frame):
        return ((frame - self.anchor) * self.period) // WORD_SYMBOLS

    def first_marker_frame(self, word):
        frame = self.anchor
        while self.marker_word(frame) < word:
            frame += 1
        return frame

    def complete_blocks(self, frame, words):
        """Blocks of `frame` whose symbols all lie in the first `words` words."""
        symbols = WORD_SYMBOLS * words - (frame - self.anchor) * self.period
        count = 0
        for block in range(self.tx.blocks_per_frame):
            if block_last_lane_symbol(block) < symbols:
                count += 1
            else:
                break
        return count


@dataclass
class Run:
    stream: PhyStream
    first: int  # first word driven
    last: int  # one past the last word driven
    gap_probability: float = 0.0
    lead: int = 0  # idle cycles ahead of the run
    teardown_after: bool = False  # teardown pulse after the run
    teardown_gap: int = 1  # idle cycles between the last word and the teardown


@dataclass
class Phy:
    home: int
    kind: int
    runs: list = field(default_factory=list)

    @property
    def k(self):
        return 1 << self.kind

    @property
    def lanes(self):
        return range(4 * self.home, 4 * self.home + 16 * self.k // 4)


class DeinterleaveBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.phys = []
        self.slice_cfg = [0] * SLOTS
        self.groups = []
        self.positions_seen = {}  # home -> set of marker positions driven
        self.pads = [PadTable([0] * WORD_SYMBOLS) for _ in range(SLOTS)]  # row pads per home slice
        self.vectors = None
        self.clock_running = False

    # CONFIGURATION
    def group(self, index, kind, nphy, base, m, gid=0x11, enable=True, member_of=None,
              frames=6):
        cfg = GroupConfig(index, kind, nphy, base, m, gid)
        tx = TxGroup(cfg, self.rng.randrange(1 << 30), member_of=member_of)
        tx.generate(frames)
        for slot in cfg.slices:
            self.slice_cfg[slot] = slice_cfg_value(enable, index, kind, nphy, base, m)
        self.groups.append(tx)
        return tx

    def stream(self, tx, phy, anchor=0):
        return PhyStream(tx, phy, anchor, self.rng)

    def add_phy(self, tx, phy, runs):
        entry = Phy(tx.cfg.home_slice(phy), tx.cfg.kind, runs)
        self.phys.append(entry)
        return entry

    def simple_phy(self, tx, phy, gap_probability=0.0, lead=None):
        stream = self.stream(tx, phy)
        lead = self.rng.randrange(40) if lead is None else lead
        return self.add_phy(tx, phy, [Run(stream, 0, stream.n_words, gap_probability, lead)])

    # SCHEDULE
    def noise_word(self):
        return self.rng.getrandbits(WORD_BITS)

    def schedule(self, phy):
        """Per-cycle entries: None, ('word', stream, index) or ('teardown',)."""
        cycles = []
        for run in phy.runs:
            cycles.extend([None] * run.lead)
            index = run.first
            while index < run.last:
                if run.gap_probability and self.rng.random() < run.gap_probability:
                    burst = 1 if self.rng.random() < 0.7 else self.rng.randrange(2, 9)
                    cycles.extend([None] * burst)
                cycles.append(("word", run.stream, index))
                index += 1
            if run.teardown_after:
                cycles.extend([None] * run.teardown_gap)
                cycles.append(("teardown",))
                cycles.append(None)
        return cycles

    def build_vectors(self):
        schedules = [(phy, self.schedule(phy)) for phy in self.phys]
        length = max(len(s) for _, s in schedules) + FLUSH_CYCLES
        vectors = []
        for cycle in range(length):
            valid = present = pos = uncorr = data = teardown = 0
            busy = set()
            for phy, entries in schedules:
                entry = entries[cycle] if cycle < len(entries) else None
                busy.update(phy.lanes)
                if entry is not None and entry[0] == "word":
                    _, stream, index = entry
                    tag = stream.tags[index]
                    if tag:
                        self.positions_seen.setdefault(phy.home, set()).add(tag & 7)
                    for local, lane in enumerate(phy.lanes):
                        valid |= 1 << lane
                        present |= (tag >> 3) << lane
                        pos |= (tag & 7) << (3 * lane)
                        uncorr |= int((local, index) in stream.uncorr) << lane
                        data |= stream.words[local][index] << (WORD_BITS * lane)
                    continue
                if entry is not None:
                    teardown |= 1 << phy.home
                # idle cycles carry junk that the unit must ignore
                tag = self.rng.randrange(16)
                for lane in phy.lanes:
                    present |= (tag >> 3) << lane
                    pos |= (tag & 7) << (3 * lane)
                    uncorr |= self.rng.getrandbits(1) << lane
                    data |= self.noise_word() << (WORD_BITS * lane)
            for lane in range(LANES):
                if lane not in busy:
                    data |= self.noise_word() << (WORD_BITS * lane)
            vectors.append((valid, present, pos, uncorr, data, teardown))
        return vectors

    # EXPECTED EVENTS
    def expected(self):
        """Per slot: list of ('blk', data, sof, err) and ('teardown',) in stream order.

        Also keeps in `expected_rows` the row of each block's last bit in its lane word
        and the bit of that symbol, and None for a teardown.
        """
        out = {slot: [] for slot in range(SLOTS)}
        rows = {slot: [] for slot in range(SLOTS)}
        predictors = {}
        for phy in self.phys:
            for run in phy.runs:
                stream = run.stream
                tx = stream.tx
                predictor = predictors.setdefault(id(tx), Predictor(tx))
                for local, index in stream.uncorr:
                    predictor.mark_symbols(tx, stream.group_lanes[local], stream.anchor,
                                           WORD_SYMBOLS * index)
        for phy in self.phys:
            for run in phy.runs:
                stream = run.stream
                tx = stream.tx
                predictor = predictors[id(tx)]
                frame = stream.first_marker_frame(run.first)
                while frame < tx.frames:
                    if stream.marker_word(frame) >= run.last:
                        break
                    count = stream.complete_blocks(frame, run.last)
                    frame_start = (frame - stream.anchor) * stream.period
                    for q in range(phy.k):
                        instance = stream.phy * phy.k + q
                        for block in range(count):
                            index = frame * tx.blocks_per_frame + block
                            data, sof, err, _ = predictor.received(tx, instance, index)
                            out[phy.home + q].append(("blk", data, int(sof), int(err)))
                            last = frame_start + block_last_lane_symbol(block)
                            bit = (BLOCK_BITS * block + BLOCK_BITS - 1) % SYMBOL_BITS
                            rows[phy.home + q].append((last % WORD_SYMBOLS, bit))
                    if count < tx.blocks_per_frame:
                        break
                    frame += 1
                if run.teardown_after:
                    for q in range(phy.k):
                        out[phy.home + q].append(("teardown",))
                        rows[phy.home + q].append(None)
        for slot in range(SLOTS):
            if not self.slice_cfg[slot] & 1:
                out[slot] = []
                rows[slot] = []
        self.expected_rows = rows
        return out

    def home_of(self, slot):
        for phy in self.phys:
            if phy.home <= slot < phy.home + phy.k:
                return phy.home
        return None

    # SIMULATION
    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.slice_cfg_i.value = sum(v << (SLICE_CFG_BITS * s) for s, v in enumerate(self.slice_cfg))
        for name in ("word_valid_i", "word_present_i", "word_pos_i", "word_uncorr_i",
                     "word_data_i", "teardown_i", "pad_phase_i", "pad_shift_i"):
            getattr(dut, name).value = 0
        dut.row_pad_i.value = sum(table.pack() << (ROW_PAD_TABLE_BITS * slot)
                                  for slot, table in enumerate(self.pads))
        # start the clock only once reset is settled, so no edge sees a random reset
        if not self.clock_running:
            dut.clk_i.value = 0
            await Timer(CLOCK_PERIOD_PS, unit="ps")
            Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start()
            self.clock_running = True
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk_i)

    async def run(self, pads=None):
        """Drive the schedule from reset. Later runs of one bench drive the same vectors,
        with the row pads given per home slice."""
        dut = self.dut
        if self.vectors is None:
            self.vectors = self.build_vectors()
        vectors = self.vectors
        if pads is not None:
            self.pads = [PadTable.of(table) for table in pads]
        await self.reset()
        observed = {slot: [] for slot in range(SLOTS)}
        cycles = {slot: [] for slot in range(SLOTS)}
        teardown_cycles = {slot: [] for slot in range(SLOTS)}
        self.unknown = []
        last_teardown = 0
        for cycle, (valid, present, pos, uncorr, data, teardown) in enumerate(vectors):
            dut.word_valid_i.value = valid
            dut.word_present_i.value = present
            dut.word_pos_i.value = pos
            dut.word_uncorr_i.value = uncorr
            dut.word_data_i.value = data
            dut.teardown_i.value = teardown
            await FallingEdge(dut.clk_i)
            blk_valid = self.read(dut.blk_valid_o, cycle)
            teardown_out = self.read(dut.teardown_o, cycle)
            if blk_valid:
                sof = self.read(dut.blk_sof_o, cycle)
                err = self.read(dut.blk_err_o, cycle)
                blocks = self.read(dut.blk_data_o, cycle)
                for slot in range(SLOTS):
                    if blk_valid >> slot & 1:
                        block = blocks >> (BLOCK_BITS * slot) & ((1 << BLOCK_BITS) - 1)
                        observed[slot].append(("blk", block, sof >> slot & 1, err >> slot & 1))
                        cycles[slot].append(cycle)
            # a teardown held for several cycles counts once
            for slot in range(SLOTS):
                if teardown_out >> slot & 1:
                    teardown_cycles[slot].append(cycle)
                if teardown_out >> slot & 1 and not last_teardown >> slot & 1:
                    observed[slot].append(("teardown",))
                    cycles[slot].append(cycle)
            last_teardown = teardown_out
        self.observed = observed
        self.observed_cycles = cycles
        self.teardown_cycles = teardown_cycles
        return observed

    def read(self, signal, cycle):
        value = signal.value
        if not value.is_resolvable:
            self.unknown.append((cycle, signal._name))
            return 0
        return int(value)

    # CHECKS
    def compare(self, slots=range(SLOTS)):
        expected = self.expected()
        problems = []
        if self.unknown:
            problems.append(f"unknown output values, first at cycle {self.unknown[0][0]} "
                            f"on {self.unknown[0][1]}")
        for slot in slots:
            seen, want = self.observed[slot], expected[slot]
            for index, (a, b) in enumerate(zip(seen, want)):
                if a != b:
                    problems.append(f"slot {slot} event {index} at cycle "
                                    f"{self.observed_cycles[slot][index]}: expected "
                                    f"{describe(b)}, seen {describe(a)}")
                    break
            else:
                if len(seen) != len(want):
                    problems.append(f"slot {slot}: {len(want)} events expected, {len(seen)} seen")
        return problems


def describe(event):
    if event[0] == "teardown":
        return "teardown"
    _, data, sof, err = event
    return f"block sof={sof} err={err} data={data:065x}"
