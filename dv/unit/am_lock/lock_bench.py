import random
from bisect import bisect_left
from dataclasses import dataclass

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from kpf_model.format import (
    MARKER_BITS,
    SYMBOL_BITS,
    WORD_BITS,
    WORD_MASK,
    bits_to_int,
    bits_to_words,
    int_to_bits,
    marker,
    payload_symbols,
    period_bits,
)

CLOCK_PERIOD_PS = 2222
SLACK = 16  # cycles granted to the unit's pipeline in every timing bound
COUNT_BITS = range(72, 80)
SYNC_BITS = range(0, 64)
UNKNOWN_AS_ZERO = str.maketrans("XZUWLH-xzuwlh", "0000000000000")


def random_bits(rng, count):
    raw = np.frombuffer(rng.randbytes(count // 8 + 1), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:count].copy()


# WORD LAYOUT
def word_fields(value):
    return dict(
        valid=value >> 72 & 1,
        present=value >> 71 & 1,
        pos=value >> 68 & 7,
        count=value >> 60 & 0xFF,
        data=value & WORD_MASK,
    )


def status_fields(value):
    return dict(locked=value >> 17 & 1, lane=value >> 12 & 0x1F, phase=value >> 8 & 0xF,
                count=value & 0xFF)


# LANE STREAM
@dataclass
class Marker:
    position: int  # first bit in the received stream
    count: int


class LaneBits:
    """Received bits of one lane, cut at the lane offset, with every whole marker in them."""

    def __init__(self, m, lane, first_count, periods, rng, lead=0, offset=0):
        self.m = m
        self.lane = lane
        parts = [random_bits(rng, lead * SYMBOL_BITS)]
        markers = []
        position = lead * SYMBOL_BITS - offset
        for index in range(periods):
            count = (first_count + index) & 0xFF
            parts.append(int_to_bits(marker(lane, count), MARKER_BITS))
            parts.append(random_bits(rng, payload_symbols(m) * SYMBOL_BITS))
            markers.append(Marker(position, count))
            position += period_bits(m)
        self.bits = np.concatenate(parts)[offset:]
        self.markers = [item for item in markers if item.position >= 0]
        self.slips = []
        self._value = None

    @property
    def value(self):
        if self._value is None:
            self._value = bits_to_int(self.bits)
        return self._value

    def words(self):
        return bits_to_words(self.bits).tolist()

    def rewrite(self, index, lane, count):
        item = self.markers[index]
        self.bits[item.position:item.position + MARKER_BITS] = int_to_bits(marker(lane, count),
                                                                           MARKER_BITS)
        item.count = count
        self._value = None

    def plant(self, position, lane, count):
        """Put a whole marker into the payload at a bit position, where no marker is expected."""
        self.bits[position:position + MARKER_BITS] = int_to_bits(marker(lane, count), MARKER_BITS)
        self._value = None

    def flip(self, index, count, rng, within=range(MARKER_BITS)):
        item = self.markers[index]
        for bit in rng.sample(list(within), count):
            self.bits[item.position + bit] ^= 1
        self._value = None

    def slip(self, position, insert, rng):
        if insert:
            extra = np.array([rng.getrandbits(1)], dtype=np.uint8)
            self.bits = np.concatenate([self.bits[:position], extra, self.bits[position:]])
        else:
            self.bits = np.concatenate([self.bits[:position], self.bits[position + 1:]])
        for item in self.markers:
            if item.position >= position:
                item.position += 1 if insert else -1
        self.slips.append(position)
        self._value = None

    def between_markers(self, index):
        # a bit position half a period after marker `index`
        return self.markers[index].position + period_bits(self.m) // 2


# BENCH
class LockBench:
    """Drives one lane into the unit and records its outputs at every falling edge.

    Step t of a segment drives the word taken at the next rising edge and reads
    the outputs of the rising edge before it.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.falling = FallingEdge(dut.clk_i)
        self.lane = None

    async def start(self, m=4, marker_err_max=3, unlock_misses=4, enable=1):
        # hold reset before the first clock edge, where a random start state would trip assertions
        dut = self.dut
        dut.rst_ni.value = 0
        dut.enable_i.value = enable
        dut.m_i.value = m
        dut.marker_err_max_i.value = marker_err_max
        dut.unlock_misses_i.value = unlock_misses
        dut.data_i.value = 0
        dut.valid_i.value = 0
        dut.prbs_i.value = 0
        dut.prbs_seed_i.value = 1
        await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
        Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start()
        await self.reset()

    async def reset(self):
        self.dut.rst_ni.value = 0
        self.dut.valid_i.value = 0
        for _ in range(3):
            await self.falling
        self.dut.rst_ni.value = 1
        await self.falling

    def begin(self, lane):
        self.lane = lane
        self.words = lane.words()
        self.next_word = 0
        self.word_step = []
        self.word_out = []
        self.status = []
        self.event = []
        self.enable = []
        self.driven = []  # words driven before each step

    @property
    def step(self):
        return len(self.word_out)

    def _read(self, handle, name, qualifiers):
        """Output value. Bits other than the qualifiers may be unknown while those are low."""
        value = handle.value
        if value.is_resolvable:
            return value.to_unsigned()
        text = str(value)
        top = len(text) - 1
        known = [text[top - bit] in "01" for bit in qualifiers]
        raised = [text[top - bit] == "1" for bit in qualifiers]
        if not all(known) or any(raised):
            raise AssertionError(f"{name} holds unknown bits at step {self.step}: {text}")
        return int(text.translate(UNKNOWN_AS_ZERO), 2)

    async def cycle(self, valid=True):
        await self.falling
        dut = self.dut
        self.driven.append(self.next_word)
        self.word_out.append(self._read(dut.word_o, "word_o", (72,)))
        self.status.append(self._read(dut.status_o, "status_o", (17,)))
        self.event.append(self._read(dut.event_o, "event_o", (8, 7)))
        self.enable.append(int(dut.enable_i.value))
        if valid and self.next_word < len(self.words):
            dut.data_i.value = self.words[self.next_word]
            dut.valid_i.value = 1
            self.word_step.append(self.step - 1)
            self.next_word += 1
        else:
            dut.data_i.value = self.rng.getrandbits(WORD_BITS)
            dut.valid_i.value = 0

    async def run(self, cycles, valid=True):
        for _ in range(cycles):
            await self.cycle(valid)

    async def run_until_word(self, index, gap=0.0, burst=8):
        """Drive words until `index` has been sent, with random valid gaps when gap is set."""
        while self.next_word <= index:
            if gap and self.rng.random() < gap:
                await self.run(self.rng.randint(1, burst), valid=False)
            await self.cycle()

    async def run_until_bit(self, position, gap=0.0):
        await self.run_until_word(position // WORD_BITS, gap)

    async def drain(self, cycles=2 * SLACK):
        await self.run(cycles, valid=False)

    def set_enable(self, value):
        self.dut.enable_i.value = value


# ANALYSIS
@dataclass
class Run:
    first_step: int
    base: int  # received bit held in bit 0 of the first word
    last_step: int = 0
    last_base: int = 0


class Analysis:
    """Checks a recorded segment against the received stream and collects what the tests look at."""

    def __init__(self, bench):
        self.bench = bench
        self.lane = bench.lane
        self.errors = []
        self.runs = []
        self.latency = set()
        self.phase_map = set()
        self.tags = []  # (step, pos, count, marker index)
        self.source = {}  # output step -> step that drove the newest word in it
        self.locks = self._lock_intervals()
        self.losses = [t for t, e in enumerate(bench.event) if e >> 8 & 1]
        self.biterr = [(t, e & 0x7F) for t, e in enumerate(bench.event) if e >> 7 & 1]
        self.valid_steps = [t for t, w in enumerate(bench.word_out) if w >> 72 & 1]
        self._check_words()
        self._check_status()

    def error(self, text):
        self.errors.append(text)

    def _lock_intervals(self):
        intervals = []
        start = None
        for t, value in enumerate(self.bench.status):
            locked = value >> 17 & 1
            if locked and start is None:
                start = t
            elif not locked and start is not None:
                intervals.append((start, t))
                start = None
        if start is not None:
            intervals.append((start, None))
        return intervals

    def locked_near(self, step):
        for start, end in self.locks:
            if start - SLACK <= step and (end is None or step < end + SLACK):
                return True
        return False

    def _find(self, step, data):
        # every 60-bit window of the received stream that the word could come from
        newest = self.bench.driven[step] - 1
        low = max(WORD_BITS * (newest - 40), 0)
        high = min(WORD_BITS * newest, len(self.lane.bits) - WORD_BITS)
        if high < low:
            return None
        count = high - low + 1
        values = np.zeros(count, dtype=np.uint64)
        for bit in range(WORD_BITS):
            window = self.lane.bits[low + bit:low + bit + count].astype(np.uint64)
            values |= window << np.uint64(bit)
        found = np.flatnonzero(values == np.uint64(data))
        return low + int(found[-1]) if len(found) else None

    def _after_slip(self, run, base):
        # a run that started before a slip keeps its old grid until lock is lost
        return any(run.base < slip < base + WORD_BITS for slip in self.lane.slips)

    def _check_words(self):
        bench = self.bench
        value = self.lane.value
        positions = [item.position for item in self.lane.markers]
        run = None
        for step in self.valid_steps:
            word = word_fields(bench.word_out[step])
            if not self.locked_near(step):
                self.error(f"step {step}: word_o.valid while the lane is not locked")
            if run is not None and (value >> run.last_base + WORD_BITS) & WORD_MASK == word["data"]:
                base = run.last_base + WORD_BITS
            else:
                base = self._find(step, word["data"])
                if base is None:
                    self.error(f"step {step}: word_o.data {word['data']:015x} is not in the "
                               f"received stream near word {bench.driven[step] - 1}")
                    run = None
                    continue
                run = Run(step, base)
                self.runs.append(run)
            run.last_step, run.last_base = step, base

            last_word = (base + WORD_BITS - 1) // WORD_BITS
            self.source[step] = bench.word_step[last_word]
            latency = step - self.source[step]
            self.latency.add(latency)
            # the unit may hold its last word until the next valid word pushes it out
            later = bench.word_step[last_word + 1] if last_word + 1 < len(bench.word_step) else step
            gapped = later - self.source[step] > 1
            if latency < 1 or (latency > SLACK and not (gapped and step - later <= SLACK)):
                self.error(f"step {step}: latency of {latency} cycles")

            # expected tag
            index = bisect_left(positions, base)
            expected = None
            if index < len(positions) and positions[index] < base + WORD_BITS:
                item = self.lane.markers[index]
                shift = item.position - base
                if shift % SYMBOL_BITS:
                    expected = "unaligned"
                else:
                    expected = (shift // SYMBOL_BITS, item.count)
            if self._after_slip(run, base):
                continue
            if expected == "unaligned":
                self.error(f"step {step}: word at received bit {base} is off the symbol grid "
                           f"of the marker at {self.lane.markers[index].position}")
            elif expected is None and word["present"]:
                self.error(f"step {step}: tag pos {word['pos']} count {word['count']:#04x} "
                           f"on a word without a marker (received bit {base})")
            elif expected is not None:
                seen = (word["pos"], word["count"]) if word["present"] else None
                if seen != expected:
                    self.error(f"step {step}: marker {index} (count {expected[1]:#04x}) at symbol "
                               f"{expected[0]}, tag seen {seen}")
                self.tags.append((step, expected[0], expected[1], index))

    def _check_status(self):
        status = [status_fields(value) for value in self.bench.status]
        for run in self.runs:
            grid = run.base % SYMBOL_BITS
            for step in range(run.first_step + SLACK, run.last_step - SLACK):
                if status[step]["locked"]:
                    self.phase_map.add((grid, status[step]["phase"]))
        for step, value in enumerate(status):
            if value["locked"] and value["lane"] != self.lane.lane:
                self.error(f"step {step}: status_o.lane {value['lane']}, sent {self.lane.lane}")
                break
        for (first, _, count, index), (second, _, _, following) in zip(self.tags, self.tags[1:]):
            if following != index + 1:
                continue
            for step in range(first + SLACK, second - SLACK):
                if status[step]["locked"] and status[step]["count"] != count:
                    self.error(f"step {step}: status_o.count {status[step]['count']:#04x}, "
                               f"last marker count {count:#04x}")
                    break
        for grid, phase in self.phase_map:
            if phase > 9:
                self.error(f"status_o.phase {phase} out of 0 to 9")
        if len({grid for grid, _ in self.phase_map}) != len(self.phase_map):
            self.error(f"status_o.phase is not constant over a lock: {sorted(self.phase_map)}")

    # LOOK-UPS FOR THE TESTS
    def word_step_of_bit(self, position):
        return self.bench.word_step[position // WORD_BITS]

    def lock_bounds(self, index):
        """Steps within which the lane locks when marker `index` is its second further marker."""
        item = self.lane.markers[index]
        low = self.word_step_of_bit(item.position + 95) + 1
        high = self.word_step_of_bit(item.position + MARKER_BITS - 1) + SLACK
        return low, high

    def expect_lock(self, index, label, latest=None, after=0):
        """The first lock from step `after` on must come at marker `index` (or up to `latest`)."""
        low, _ = self.lock_bounds(index)
        _, high = self.lock_bounds(index if latest is None else latest)
        starts = [start for start, _ in self.locks if start >= after]
        if not starts or not low <= starts[0] <= high:
            seen = starts[0] if starts else None
            self.error(f"{label}: lock expected between steps {low} and {high} (marker {index}), "
                       f"first lock from step {after} on is at {seen}")
            return None
        return starts[0]

    def nonzero_biterr(self):
        return [value for _, value in self.biterr if value]

    def report(self, limit=25):
        head = self.errors[:limit]
        more = len(self.errors) - len(head)
        return "\n".join(head + ([f"... {more} more"] if more > 0 else []))
