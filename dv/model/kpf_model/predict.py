from collections.abc import Sequence

from .format import (
    BLOCK_BITS,
    FAW,
    MARKER_SYMBOLS,
    MFAS_FIELD,
    SYMBOL_BITS,
    WORD_SYMBOLS,
    bits_to_words,
    field,
    oh_fields,
    period_bits,
    period_symbols,
)

FRAME_ENTER = 2
FRAME_LEAVE = 5
MULTIFRAME_LEAVE = 5
LOSS_TICKS = 3


# FRAME AND MULTIFRAME ALIGNMENT
class FrameTimer:
    def __init__(self, m, phase=0):
        self.period = period_symbols(m)
        self.symbols = phase

    def advance(self, cycles=1):
        self.symbols += WORD_SYMBOLS * cycles
        ticks, self.symbols = divmod(self.symbols, self.period)
        return ticks


class SlotModel:
    def __init__(self):
        self.in_frame = False
        self.in_multiframe = False
        self.lof = False
        self.lom = False
        self.frame_run = 0
        self.candidate = None
        self.misses = 0
        self.expected_mfas = 0
        self.crc_errors = 0
        self.captured = None
        self.frame_ticks = 0
        self.multiframe_ticks = 0
        self.lof_events = 0
        self.lom_events = 0
        self.tags = []  # (expected MFAS, MID, GID) of every OH block leaving in IM

    def set_frame(self, state):
        if state != self.in_frame:
            self.in_frame, self.frame_run, self.frame_ticks = state, 0, 0
        if not state:
            self.set_multiframe(False)

    def set_multiframe(self, state):
        if state != self.in_multiframe:
            self.in_multiframe, self.misses, self.multiframe_ticks = state, 0, 0
        self.candidate = None

    def teardown(self):
        self.set_frame(False)

    def oh(self, block, err=False):
        was_in_frame = self.in_frame
        if self.in_multiframe:
            self.expected_mfas = (self.expected_mfas + 1) & 255
        if not err:
            self.check(block, was_in_frame)
        if self.in_multiframe and self.captured:
            self.tags.append((self.expected_mfas, self.captured["mid"], self.captured["gid"]))

    def check(self, block, was_in_frame):
        fields = oh_fields(block)
        faw_good = fields["faw"] == FAW
        self.frame_run = self.frame_run + 1 if faw_good != self.in_frame else 0
        leave_frame = self.in_frame and self.frame_run >= FRAME_LEAVE
        enter_frame = not self.in_frame and self.frame_run >= FRAME_ENTER

        if not fields["crc_ok"]:
            self.crc_errors += 1
            if not self.in_multiframe:
                self.candidate = None
        else:
            self.captured = dict(mfas=fields["mfas"], gid=fields["gid"], mid=fields["mid"],
                                 rsvd32=fields["rsvd32"])
            if self.in_multiframe:
                self.misses = self.misses + 1 if fields["mfas"] != self.expected_mfas else 0
                if self.misses >= MULTIFRAME_LEAVE:
                    self.set_multiframe(False)
            elif was_in_frame:
                if self.candidate is not None and fields["mfas"] == (self.candidate + 1) & 255:
                    self.set_multiframe(True)
                    self.expected_mfas = fields["mfas"]
                else:
                    self.candidate = fields["mfas"]

        if leave_frame:
            self.set_frame(False)
        elif enter_frame:
            self.set_frame(True)

    def tick(self, ticks=1):
        for _ in range(ticks):
            self.frame_ticks += 1
            self.multiframe_ticks += 1
            if self.frame_ticks >= LOSS_TICKS:
                if not self.in_frame and not self.lof:
                    self.lof_events += 1
                self.lof = not self.in_frame
            if self.multiframe_ticks >= LOSS_TICKS:
                if not self.in_multiframe and not self.lom:
                    self.lom_events += 1
                self.lom = not self.in_multiframe

    # REGISTER VIEWS
    @property
    def slot_status(self):
        return (int(self.in_frame) | int(self.in_multiframe) << 1 | int(self.lof) << 2
                | int(self.lom) << 3 | self.expected_mfas << 8)

    @property
    def slot_oh(self):
        if self.captured is None:
            return 0
        c = self.captured
        return c["mfas"] | c["gid"] << 8 | c["mid"] << 16 | 1 << 31

    @property
    def slot_rsvd(self):
        return 0 if self.captured is None else self.captured["rsvd32"]


# EXPECTED BLOCK STREAMS
class PortStream(Sequence):
    def __init__(self, predictor, tx, instance, start_frame=0):
        self.predictor = predictor
        self.tx = tx
        self.instance = instance
        self.start = start_frame * tx.blocks_per_frame

    def __len__(self):
        return self.tx.frames * self.tx.blocks_per_frame - self.start

    def __getitem__(self, index):
        if isinstance(index, slice):
            return [self[i] for i in range(*index.indices(len(self)))]
        if index < 0:
            index += len(self)
        if not 0 <= index < len(self):
            raise IndexError(index)
        return self.predictor.received(self.tx, self.instance, self.start + index)


class Predictor:
    def __init__(self, groups, plans=(), decoder=None):
        self.groups = list(groups) if isinstance(groups, (list, tuple)) else [groups]
        self.errored = {id(tx): set() for tx in self.groups}
        self.flips = {id(tx): {} for tx in self.groups}
        self.decoders = []  # [decoder, records taken]
        self.add_bit_errors(plans)
        if decoder is not None:
            self.add_decoder(decoder)

    def group(self, group=None):
        if group is None:
            if len(self.groups) != 1:
                raise ValueError("name the group")
            return self.groups[0]
        if isinstance(group, int):
            return next(tx for tx in self.groups if tx.cfg.index == group)
        return group

    def group_of_lane(self, lane):
        for tx in self.groups:
            first = 4 * tx.cfg.base
            if first <= lane < first + tx.cfg.lanes:
                return tx, lane - first
        return None, None

    # SYMBOL AND BIT LOCATIONS
    @staticmethod
    def symbol_blocks(tx, group_lane, frame, payload_symbol):
        phy, q, row = tx.cfg.lane_position(group_lane)
        first = SYMBOL_BITS * (4 * payload_symbol + row)
        base = frame * tx.blocks_per_frame
        return phy * tx.cfg.k + q, range(base + first // BLOCK_BITS,
                                         base + (first + SYMBOL_BITS - 1) // BLOCK_BITS + 1)

    def mark_symbols(self, tx, group_lane, frame, first_symbol, n_symbols=WORD_SYMBOLS):
        period = period_symbols(tx.m)
        for symbol in range(first_symbol, first_symbol + n_symbols):
            shift, position = divmod(symbol, period)
            if position < MARKER_SYMBOLS or not 0 <= frame + shift < tx.frames:
                continue
            instance, blocks = self.symbol_blocks(
                tx, group_lane, frame + shift, position - MARKER_SYMBOLS)
            self.errored[id(tx)].update((instance, b) for b in blocks)

    def add_errored_word(self, lane, count, offset, n_symbols=WORD_SYMBOLS):
        tx, group_lane = self.group_of_lane(lane)
        if tx is None or count is None:
            return
        phy = tx.cfg.lane_position(group_lane)[0]
        frame = count - tx.start_count[phy]
        frame += 256 if frame < 0 else 0
        self.mark_symbols(tx, group_lane, frame, offset, n_symbols)

    def add_decoder(self, decoder):
        self.decoders.append([decoder, 0])
        self.update()

    def update(self):
        # take decoder records as their marker counts resolve, so a scoreboard can run online
        for entry in self.decoders:
            decoder, taken = entry
            while taken < len(decoder.records):
                record = decoder.records[taken]
                if record.payload:
                    if record.count is None:
                        break
                    self.add_errored_word(record.lane, record.count, record.offset)
                taken += 1
            entry[1] = taken

    def pending_records(self):
        return [r for decoder, taken in self.decoders for r in decoder.records[taken:]]

    def add_bit_errors(self, plans):
        for plan in plans:
            tx = plan.group
            if tx is None or plan.prbs or id(tx) not in self.flips:
                continue
            for position in plan.bit_errors:
                frame, within = divmod(position, period_bits(tx.m))
                symbol, bit = divmod(within, SYMBOL_BITS)
                if symbol < MARKER_SYMBOLS:
                    continue
                phy, q, row = tx.cfg.lane_position(plan.lane)
                instance_bit = SYMBOL_BITS * (4 * (symbol - MARKER_SYMBOLS) + row) + bit
                block, block_bit = divmod(instance_bit, BLOCK_BITS)
                key = (phy * tx.cfg.k + q, frame * tx.blocks_per_frame + block)
                flips = self.flips[id(tx)]
                flips[key] = flips.get(key, 0) ^ (1 << block_bit)

    # PREDICTIONS
    def received(self, tx, instance, index):
        if self.decoders:
            self.update()
        frame, position = divmod(index, tx.blocks_per_frame)
        block = tx.block(instance, frame, position) ^ self.flips[id(tx)].get((instance, index), 0)
        return block, position == 0, (instance, index) in self.errored[id(tx)], tx.mfas(frame)

    def members(self, tx):
        # member -> instance for the members that own a port
        out = {}
        for instance in range(tx.cfg.instances):
            member = tx.member_of_instance(instance)
            if 0 <= member < tx.cfg.instances:
                out.setdefault(member, instance)
        return out

    def expected_port_blocks(self, group=None, start_frame=0):
        tx = self.group(group)
        return {tx.cfg.base + member: PortStream(self, tx, instance, start_frame)
                for member, instance in sorted(self.members(tx).items())}

    def align_start(self, port_streams, group=None, after=0, strict=True):
        tx = self.group(group)
        ports = {tx.cfg.base + member: instance for member, instance in self.members(tx).items()}
        if strict and set(port_streams) != set(ports):
            raise ValueError(f"first OH blocks on ports {sorted(port_streams)}, "
                             f"members on {sorted(ports)}")
        frames = set(range(after, tx.frames))
        for port, observed in port_streams.items():
            block = observed if isinstance(observed, int) else observed[0]
            instance = ports[port]
            exact = {f for f in frames
                     if self.received(tx, instance, f * tx.blocks_per_frame)[0] == block}
            mfas = field(block, MFAS_FIELD)
            frames = exact or {f for f in frames if tx.mfas(f) == mfas}
        if not frames:
            raise ValueError("first OH blocks match no common frame")
        return min(frames)

    def block_index(self, frame, group=None):
        return frame * self.group(group).blocks_per_frame

    def errored_blocks(self, group=None):
        self.update()
        tx = self.group(group)
        return sorted(self.errored[id(tx)])

    def slot_model(self, instance, first_frame, last_frame=None, group=None, model=None,
                   ticks_per_frame=0):
        tx = self.group(group)
        model = model or SlotModel()
        last_frame = tx.frames if last_frame is None else last_frame
        for frame in range(first_frame, last_frame):
            block, _, err, _ = self.received(tx, instance, frame * tx.blocks_per_frame)
            model.oh(block, err)
            model.tick(ticks_per_frame)
        return model

    def port_counts(self, port, first_frame, last_frame, group=None):
        stream = self.expected_port_blocks(group)[port]
        per_frame = self.group(group).blocks_per_frame
        entries = stream[first_frame * per_frame:last_frame * per_frame]
        return len(entries), sum(1 for entry in entries if entry[2])


def expected_port_blocks(tx, plans=(), decoder=None, start_frame=0):
    return Predictor(tx, plans, decoder).expected_port_blocks(start_frame=start_frame)


# DECODER PORT WORDS
def decoder_words(tx, group_lane, anchor_frame, plan=None):
    bits = tx.lane_array(group_lane)
    for position in (plan.bit_errors if plan is not None else ()):
        bits[position] ^= 1
    period = period_symbols(tx.m)
    start = anchor_frame * period * SYMBOL_BITS
    words = bits_to_words(bits[start:])
    if len(bits[start:]) % (SYMBOL_BITS * WORD_SYMBOLS):
        words = words[:-1]
    tags = [0] * len(words)
    for frame in range(anchor_frame, tx.frames):
        word, position = divmod((frame - anchor_frame) * period, WORD_SYMBOLS)
        if word < len(tags):
            tags[word] = 8 | position
    return [(int(w), t) for w, t in zip(words, tags)]
