from collections import deque
from dataclasses import dataclass, field
from typing import NamedTuple

import numpy as np

from .pcd_code import ALPHA_RESET, BETA_RESET, PcdCode, decode_block, pack_output_beats

LOAD_SPACING = 8                 # edges between load edges
ARRAYS = 3
ARRAY_BUSY = 24                  # load edges an array stays busy
DECODE_EDGES = 200               # load edge to the earliest first output beat
WAITING_LIMIT = 2
HUNTING, IDLE, RECEIVING = "hunting", "idle", "receiving"


class PcdEvents(NamedTuple):
    proto: bool = False
    delivered: bool = False
    uncorr: bool = False
    corrected: int = 0

    def __bool__(self):
        return self.proto or self.delivered


NO_EVENTS = PcdEvents()


class PcdOutput(NamedTuple):
    valid: int = 0
    start: int = 0
    end: int = 0
    uncorr: int = 0
    data: int = 0


IDLE_OUTPUT = PcdOutput()


@dataclass
class PcdBlock:
    index: int                       # order of completion since the predictor was made
    soft: np.ndarray
    last_edge: int                   # edge that took the last input beat
    load_edge: int = None
    first_edge: int = None           # edge of the first output beat
    array: int = None
    alpha: tuple = None
    beta: tuple = None
    dropped_edge: int = None         # first edge held in data path reset while it was pending
    result: object = field(default=None, repr=False)
    beats: list = field(default=None, repr=False)

    @property
    def latency(self):
        return None if self.first_edge is None else self.first_edge - self.last_edge

    @property
    def wait(self):
        return None if self.load_edge is None else self.load_edge - self.last_edge


class PcdPredictor:
    """Cycle prediction of the data path of kpf_pc_decoder.

    step() takes one rising edge with the inputs as the data path sees them
    and returns the output sampled at that edge. The caller joins the
    register side. en, alpha and beta are the values that reach the data path
    in the cycle before the edge, and dp_reset tells that the internal data
    path reset stands asserted in that cycle, which holds the data path clear
    and the outputs idle.

    Readings of the interface specification that the model makes:

    - Edge 0 is the first edge at which the internal reset no longer stands,
      which is the fourth edge that samples rst_ni high.
    - BUSY reads high after edge e when a complete block is waiting or in
      decoding, or when a block's last output beat comes after edge e.
    - A block waiting past the limit of two (which the input rules make
      impossible at r = 7) is kept and noted in overflows.
    """

    def __init__(self, r=7, decoder=None, first_edge=0):
        self.code = PcdCode(r)
        self.n = self.code.n
        self.k = self.code.k
        self.input_beats = self.n // 2
        self.output_beats = self.k // 2
        self.decoder = decoder or self.decode
        self.edge = first_edge - 1       # last edge taken
        self.blocks = []                 # every complete block, in order
        self.protocol_errors = []        # edges of protocol errors
        self.overflows = []              # edges at which more than two blocks waited
        self.delivered = 0
        self.events = NO_EVENTS          # events of the last edge
        self.events_reaching = NO_EVENTS  # events of the edge before, which reach the registers at the last edge
        self.status = (0, 0)             # (receiving, busy) after the last edge
        self.status_before = (0, 0)      # the same before the last edge
        self.waiting = deque()           # complete blocks not started
        self.leaving = deque()           # started blocks whose last output beat is still to come
        self.clear()

    # STATE
    def clear(self):
        for block in self.pending_blocks():
            block.dropped_edge = self.edge
        self.origin = None
        self.state = HUNTING
        self.partial = []
        self.waiting.clear()
        self.leaving.clear()
        self.array_free = [0] * ARRAYS   # first load index at which each array is free
        self.previous_first = None

    def pending_blocks(self):
        return list(self.waiting) + list(self.leaving)

    def pending(self):
        """True while a complete block has not left, or a block is partly received."""
        return bool(self.waiting or self.leaving or self.partial)

    def decode(self, soft, alpha, beta):
        return decode_block(self.code, soft, alpha, beta)

    def block_result(self, block):
        if block.result is None:
            block.result = self.decoder(block.soft, block.alpha, block.beta)
            block.beats = pack_output_beats(self.code, block.result.info)
        return block.result

    def unpack(self, beats):
        raw = np.frombuffer(b"".join(beat.to_bytes(self.n, "little") for beat in beats), dtype=np.uint8)
        soft = np.empty(2 * raw.size, dtype=np.uint8)
        soft[0::2] = raw & 0xF
        soft[1::2] = raw >> 4
        return soft.reshape(self.n, self.n)

    # ONE EDGE
    def step(self, valid, start, data, en, alpha=ALPHA_RESET, beta=BETA_RESET, dp_reset=False):
        edge = self.edge + 1
        self.edge = edge
        self.events_reaching = self.events
        self.events = NO_EVENTS
        self.status_before = self.status
        if dp_reset:
            if self.origin is not None or self.pending():
                self.clear()
            self.status = (0, 0)
            return IDLE_OUTPUT
        if self.origin is None:
            self.origin = edge

        output, delivered = self.output_at(edge)
        self.load(edge, alpha, beta)
        proto = self.take(edge, valid, start, data, en)
        if delivered is not None:
            self.delivered += 1
            result = delivered.result
            self.events = PcdEvents(proto, True, result.uncorr, result.corrected)
        elif proto:
            self.events = PcdEvents(proto=True)
        busy = bool(self.waiting) or any(block.first_edge + self.output_beats - 1 > edge for block in self.leaving)
        self.status = (int(self.state == RECEIVING), int(busy))
        return output

    def output_at(self, edge):
        while self.leaving and self.leaving[0].first_edge + self.output_beats <= edge:
            self.leaving.popleft()
        if not self.leaving or self.leaving[0].first_edge > edge:
            return IDLE_OUTPUT, None
        block = self.leaving[0]
        beat = edge - block.first_edge
        result = self.block_result(block)
        output = PcdOutput(1, int(beat == 0), int(beat == self.output_beats - 1), int(result.uncorr),
                           block.beats[beat])
        return output, (block if beat == 0 else None)

    def load(self, edge, alpha, beta):
        offset = edge - self.origin
        if offset <= 0 or offset % LOAD_SPACING:
            return
        index = offset // LOAD_SPACING
        array = index % ARRAYS
        if self.array_free[array] > index or not self.waiting or self.waiting[0].last_edge >= edge:
            return
        block = self.waiting.popleft()
        block.load_edge = edge
        block.array = array
        block.alpha = tuple(alpha)
        block.beta = tuple(beta)
        self.array_free[array] = index + ARRAY_BUSY
        first = edge + DECODE_EDGES
        if self.previous_first is not None:
            first = max(first, self.previous_first + self.output_beats)
        block.first_edge = first
        self.previous_first = first
        self.leaving.append(block)

    def take(self, edge, valid, start, data, en):
        """Apply the input rules at this edge and return True on a protocol error."""
        if not en:
            self.state = HUNTING
            self.partial = []
            return False
        if not valid:
            return False
        proto = False
        if start:
            proto = self.state == RECEIVING
            self.partial = [data]
            self.state = RECEIVING
        elif self.state == HUNTING:
            return False
        elif self.state == IDLE:
            proto = True
        else:
            self.partial.append(data)
        if len(self.partial) == self.input_beats:
            block = PcdBlock(len(self.blocks), self.unpack(self.partial), edge)
            self.blocks.append(block)
            self.waiting.append(block)
            if len(self.waiting) > WAITING_LIMIT:
                self.overflows.append(edge)
            self.partial = []
            self.state = IDLE
        if proto:
            self.protocol_errors.append(edge)
        return proto

    # RESULTS
    def started_blocks(self):
        return [block for block in self.blocks if block.first_edge is not None and block.dropped_edge is None]

    def delivered_blocks(self):
        """Blocks whose first output beat has been sampled."""
        return [block for block in self.started_blocks() if block.first_edge <= self.edge]

    def latency_range(self):
        values = [block.latency for block in self.delivered_blocks()]
        return (min(values), max(values), len(values)) if values else (None, None, 0)
