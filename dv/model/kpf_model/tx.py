import random
from collections.abc import Sequence
from dataclasses import dataclass

import numpy as np

from .format import (
    BLOCK_BITS,
    KINDS,
    MARKER_BITS,
    SYMBOL_BITS,
    blocks_per_frame,
    int_to_bits,
    bits_to_int,
    marker,
    oh_block,
    payload_symbols,
    period_bits,
)

BLOCK_BYTES = 33


def as_random(rng):
    if isinstance(rng, random.Random):
        return rng
    if isinstance(rng, np.random.Generator):
        return random.Random(int(rng.integers(1 << 62)))
    return random.Random(rng)


@dataclass
class GroupConfig:
    index: int
    kind: int
    nphy: int
    base: int
    m: int
    gid: int
    en: bool = True

    @property
    def k(self):
        return KINDS[self.kind].k

    @property
    def lanes_per_phy(self):
        return KINDS[self.kind].lanes

    @property
    def instances(self):
        return self.k * self.nphy

    @property
    def lanes(self):
        return 4 * self.instances

    @property
    def slices(self):
        return range(self.base, self.base + self.instances)

    @property
    def physical_lanes(self):
        return range(4 * self.base, 4 * (self.base + self.instances))

    @property
    def ports(self):
        return self.slices

    def home_slice(self, phy):
        return self.base + phy * self.k

    def valid(self):
        return (
            1 <= self.nphy <= 8
            and self.base % self.k == 0
            and self.base + self.instances <= 8
            and self.m >= 4
        )

    @property
    def register(self):
        return (
            int(self.en)
            | (self.kind & 3) << 1
            | (self.nphy & 15) << 4
            | (self.base & 7) << 8
            | (self.m & 255) << 16
            | (self.gid & 255) << 24
        )

    @classmethod
    def from_register(cls, index, value):
        return cls(index, (value >> 1) & 3, (value >> 4) & 15, (value >> 8) & 7,
                   (value >> 16) & 255, (value >> 24) & 255, bool(value & 1))

    # LANE GEOMETRY
    def lane_position(self, lane):
        phy, local = divmod(lane, self.lanes_per_phy)
        row, q = divmod(local, self.k)
        return phy, q, row

    def lane_of(self, phy, q, row):
        return phy * self.lanes_per_phy + q + self.k * row


class BlockList(Sequence):
    def __init__(self, tx, instance):
        self.tx = tx
        self.instance = instance

    def __len__(self):
        return self.tx.frames * self.tx.blocks_per_frame

    def __getitem__(self, index):
        if isinstance(index, slice):
            return [self[i] for i in range(*index.indices(len(self)))]
        if index < 0:
            index += len(self)
        if not 0 <= index < len(self):
            raise IndexError(index)
        frame, position = divmod(index, self.tx.blocks_per_frame)
        block = self.tx.block(self.instance, frame, position)
        return block, position == 0, frame, self.tx.mfas(frame)


class TxGroup:
    def __init__(self, cfg, rng, member_of=None, start_mfas=None, start_count=None, rsvd=0):
        self.cfg = cfg
        self.rng = as_random(rng)
        k = cfg.k
        self.member_of = {(p, q): p * k + q for p in range(cfg.nphy) for q in range(k)}
        self.member_of.update(member_of or {})
        self.start_mfas = self.rng.randrange(256) if start_mfas is None else start_mfas
        if start_count is None:
            start_count = [self.rng.randrange(256) for _ in range(cfg.nphy)]
        elif isinstance(start_count, int):
            start_count = [start_count] * cfg.nphy
        self.start_count = list(start_count)
        self.rsvd = rsvd
        self.overrides = {}  # (member, frame or None) -> oh_block keyword arguments
        self.frames = 0
        self.blocks_per_frame = blocks_per_frame(cfg.m)
        self.payload = [[] for _ in range(cfg.instances)]
        self.blocks = {}
        for (p, q), member in sorted(self.member_of.items()):
            self.blocks[member] = BlockList(self, p * k + q)

    # NUMBERING
    @property
    def m(self):
        return self.cfg.m

    def mfas(self, frame):
        return (self.start_mfas + frame) & 255

    def count(self, phy, frame):
        return (self.start_count[phy] + frame) & 255

    def instance_of(self, member):
        for (p, q), value in sorted(self.member_of.items()):
            if value == member:
                return p * self.cfg.k + q
        raise KeyError(member)

    def member_of_instance(self, instance):
        return self.member_of[divmod(instance, self.cfg.k)]

    def frame_of_count(self, phy, count):
        frame = count - self.start_count[phy]
        return frame + 256 if frame < 0 else frame

    # GENERATION
    def oh(self, instance, frame):
        member = self.member_of_instance(instance)
        fields = dict(mfas=self.mfas(frame), gid=self.cfg.gid, mid=member, rsvd=self.rsvd)
        fields.update(self.overrides.get((member, None), {}))
        fields.update(self.overrides.get((member, frame), {}))
        crc_error = fields.pop("crc_error", False)
        block = oh_block(**fields)
        return block ^ (1 << 256) if crc_error else block

    def generate(self, n_frames):
        rows = self.blocks_per_frame
        for _ in range(n_frames):
            for instance in range(self.cfg.instances):
                data = np.frombuffer(self.rng.randbytes(rows * BLOCK_BYTES), dtype=np.uint8)
                data = data.reshape(rows, BLOCK_BYTES).copy()
                data[:, BLOCK_BYTES - 1] &= 1
                oh = self.oh(instance, self.frames)
                data[0] = np.frombuffer(oh.to_bytes(BLOCK_BYTES, "little"), dtype=np.uint8)
                self.payload[instance].append(data)
            self.frames += 1
        return self

    def block(self, instance, frame, position):
        return int.from_bytes(self.payload[instance][frame][position].tobytes(), "little")

    # LANE STREAMS
    def instance_frame_bits(self, instance, frame):
        data = self.payload[instance][frame]
        return np.unpackbits(data, axis=1, bitorder="little")[:, :BLOCK_BITS].reshape(-1)

    def lane_arrays(self, lanes=None):
        cfg = self.cfg
        lanes = list(range(cfg.lanes) if lanes is None else lanes)
        nbits = period_bits(cfg.m)
        out = {lane: np.empty(self.frames * nbits, dtype=np.uint8) for lane in lanes}
        by_instance = {}
        for lane in lanes:
            phy, q, row = cfg.lane_position(lane)
            by_instance.setdefault(phy * cfg.k + q, []).append((lane, phy, row))
        for instance, members in by_instance.items():
            for frame in range(self.frames):
                symbols = self.instance_frame_bits(instance, frame)
                symbols = symbols.reshape(payload_symbols(cfg.m), 4, SYMBOL_BITS)
                for lane, phy, row in members:
                    start = frame * nbits
                    out[lane][start:start + MARKER_BITS] = int_to_bits(
                        marker(lane, self.count(phy, frame)), MARKER_BITS)
                    out[lane][start + MARKER_BITS:start + nbits] = symbols[:, row, :].reshape(-1)
        return out

    def lane_array(self, lane):
        return self.lane_arrays([lane])[lane]

    def lane_bits(self, lane):
        bits = self.lane_array(lane)
        return bits_to_int(bits), len(bits)
