import random
from collections import Counter
from dataclasses import dataclass, field

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from kpf_model.pcd_code import NO_METRIC, PcdCode, decode_lines, soft_from_bits

CLOCK_PERIOD_PS = 2222
SISO_STAGES = 16
TAG_BITS = 16
W_LIMIT = 15
LEAST = 4
MAX_REPORTED = 8


# TAG LAYOUT
# valid, array[1:0], col, last, cycle[2:0], alpha[3:0], beta[3:0], MSB first
def tag_value(valid, array, col, last, cycle, alpha, beta):
    return (int(valid) << 15 | (array & 3) << 13 | int(col) << 12 | int(last) << 11
            | (cycle & 7) << 8 | (alpha & 15) << 4 | beta & 15)


def tag_fields(value):
    return {"valid": value >> 15 & 1, "array": value >> 13 & 3, "col": value >> 12 & 1,
            "last": value >> 11 & 1, "cycle": value >> 8 & 7, "alpha": value >> 4 & 15,
            "beta": value & 15}


# PORT PACKING
def pack_fields(values, width):
    mask = (1 << width) - 1
    result = 0
    for j, value in enumerate(values):
        result |= (int(value) & mask) << (width * j)
    return result


def unpack_signed(value, count, width):
    mask, sign = (1 << width) - 1, 1 << (width - 1)
    fields = [(value >> (width * j)) & mask for j in range(count)]
    return [f - (1 << width) if f & sign else f for f in fields]


def unpack_bits(value, count):
    return [(value >> j) & 1 for j in range(count)]


@dataclass
class Line:
    soft: np.ndarray
    ext: np.ndarray
    alpha: int
    beta: int
    kind: str
    tag: int = 0
    expected: dict = field(default_factory=dict)


# LINE SOURCES
class LineSource:
    """Random and corner lines for one code size, with the model's outcome attached."""

    def __init__(self, code, seed):
        self.code = code
        self.n = code.n
        self.rng = np.random.default_rng(seed)
        self.random = random.Random(seed)

    def tables(self):
        return int(self.rng.integers(0, 16)), int(self.rng.integers(0, 16))

    def random_ext(self, limit=W_LIMIT):
        return self.rng.integers(-limit, limit + 1, size=self.n)

    def codeword(self):
        return self.code.encode_line(self.rng.integers(0, 2, size=self.code.k))

    def line(self, soft, ext, alpha, beta, kind):
        return Line(np.asarray(soft, dtype=np.uint8), np.asarray(ext, dtype=np.int64),
                    int(alpha), int(beta), kind)

    def random_line(self):
        alpha, beta = self.tables()
        return self.line(self.rng.integers(0, 16, size=self.n), self.random_ext(), alpha, beta, "random")

    def reliability_zero(self):
        alpha, beta = self.tables()
        ext = self.random_ext() if self.random.random() < 0.5 else np.zeros(self.n)
        return self.line(self.rng.integers(0, 2, size=self.n) << 3, ext, alpha, beta, "reliability zero")

    def lrp_ties(self):
        # most positions share the least reliability, so the position breaks the ties
        alpha, beta = self.tables()
        q = np.where(self.rng.random(self.n) < 0.7, self.rng.integers(0, 2), self.rng.integers(0, 8, size=self.n))
        soft = soft_from_bits(self.rng.integers(0, 2, size=self.n), q)
        return self.line(soft, np.zeros(self.n), alpha, beta, "lrp ties")

    def metric_ties(self):
        # the four least reliable positions alike on a word with an error
        alpha, beta = self.tables()
        bits = self.codeword()
        q = np.full(self.n, 7)
        least = self.rng.choice(self.n, size=LEAST, replace=False)
        q[least] = self.rng.integers(0, 2)
        for j in self.rng.choice(self.n, size=int(self.rng.integers(1, 3)), replace=False):
            bits[j] ^= 1
        return self.line(soft_from_bits(bits, q), np.zeros(self.n), alpha, beta, "metric ties")

    def full_reliability_errors(self):
        alpha, beta = self.tables()
        bits = self.codeword()
        for j in self.rng.choice(self.n, size=int(self.rng.integers(1, 4)), replace=False):
            bits[j] ^= 1
        ext = self.random_ext() if self.random.random() < 0.5 else np.zeros(self.n)
        return self.line(soft_from_bits(bits, 7), ext, alpha, beta, "wrong bits at full reliability")

    def saturation(self):
        # full-scale R and W with alpha 15 push R' past 31 in both directions
        bits = self.rng.integers(0, 2, size=self.n)
        soft = soft_from_bits(bits, self.rng.choice([0, 7, 7, 7], size=self.n))
        ext = self.rng.choice([-W_LIMIT, W_LIMIT], size=self.n)
        return self.line(soft, ext, 15, int(self.rng.integers(0, 16)), "saturation")

    def codeword_errors(self, errors):
        alpha, beta = self.tables()
        bits = self.codeword()
        for j in self.rng.choice(self.n, size=errors, replace=False):
            bits[j] ^= 1
        soft = soft_from_bits(bits, self.rng.integers(0, 8, size=self.n))
        return self.line(soft, np.zeros(self.n), alpha, beta, f"{errors} errors on a codeword")

    def valid_count_line(self, count):
        """A line whose four least reliable positions and syndrome give `count` valid candidates."""
        for _ in range(1000):
            least = [int(p) for p in self.rng.choice(self.n, size=LEAST, replace=False)]
            mix = least[0] ^ least[1] ^ least[2] ^ least[3]
            if count == 10:
                if mix:
                    continue
                target, parity = self.random.choice([(0, 0), (least[self.random.randrange(LEAST)], 1)])
            elif count == 9:
                if not mix:
                    continue
                target, parity = self.random.choice([(0, 0), (least[0] ^ least[1], 0), (mix, 0),
                                                     (least[2], 1)])
            else:
                target, parity = self.random.randrange(self.n), self.random.getrandbits(1)
            line = self.line_with_syndrome(least, target, parity)
            line.kind = f"{count} valid candidates"
            if self.expect([line])[0].expected["valid_count"] == count:
                return line
        raise RuntimeError(f"no line with {count} valid candidates found")

    def line_with_syndrome(self, least, target, parity):
        # Only the signs set the syndrome and parity, so the reliabilities keep
        # L0 to L3 where they were put.
        bits = self.codeword()
        if target:
            bits[target] ^= 1
        if parity != (target != 0):
            bits[0] ^= 1
        q = np.full(self.n, 7)
        q[least] = self.rng.integers(0, 3, size=LEAST)
        return self.line(soft_from_bits(bits, q), np.zeros(self.n), 0, int(self.rng.integers(0, 16)), "")

    def expect(self, lines):
        """Attach the model's outcome to each line, grouped by alpha and beta."""
        groups = {}
        for index, line in enumerate(lines):
            groups.setdefault((line.alpha, line.beta), []).append(index)
        for (alpha, beta), indices in groups.items():
            soft = np.stack([lines[i].soft for i in indices])
            ext = np.stack([lines[i].ext for i in indices])
            result = decode_lines(soft, ext, alpha, beta)
            for row, i in enumerate(indices):
                lines[i].expected = {
                    "ext": [int(v) for v in result.ext[row]],
                    "dec": [int(v) for v in result.dec[row]],
                    "corrected": int(result.corrected[row]),
                    "valid_count": int(result.valid_count[row]),
                    "competitors": int(result.competitor[row].sum()),
                    "metric_tie": bool((result.competitor_metric[row] == result.metric_dec[row]).any()),
                    "r_prime": [int(v) for v in result.r_prime[row]],
                    "lrp": [int(v) for v in result.lrp[row]],
                    "pattern": int(result.pattern[row]),
                    "metric_dec": int(result.metric_dec[row]),
                    "competitor_metric": [None if m == NO_METRIC else int(m)
                                          for m in result.competitor_metric[row]],
                }
        return lines



def line_statistics(lines):
    stats = Counter()
    for line in lines:
        expected = line.expected
        stats[f"valid candidates {expected['valid_count']}"] += 1
        stats["R' at +31"] += 31 in expected["r_prime"]
        stats["R' at -31"] += -31 in expected["r_prime"]
        stats["W at +15"] += W_LIMIT in expected["ext"]
        stats["W at -15"] += -W_LIMIT in expected["ext"]
        stats["metric tie against the decision"] += expected["metric_tie"]
        stats["no competitor anywhere"] += expected["competitors"] == 0
        stats["decision pattern > 0"] += expected["pattern"] > 0
    return stats


# BENCH
class SisoBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.n = len(dut.dec_o)
        self.r = self.n.bit_length() - 1
        self.code = PcdCode(self.r)
        self.source = LineSource(self.code, seed)
        self.random = random.Random(seed + 1)
        self.edge = 0
        self.sent = {}
        self.checked = 0
        self.failures = []
        self.mismatches = Counter()

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive_idle()
        Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start()
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.sent.clear()
        self.dut.rst_ni.value = 1
        self.edge = 0

    def drive_idle(self):
        self.dut.tag_i.value = self.random.getrandbits(TAG_BITS - 1)
        self.dut.soft_i.value = self.random.getrandbits(4 * self.n)
        self.dut.ext_i.value = self.random.getrandbits(5 * self.n)

    def drive(self, line):
        line.tag = tag_value(1, self.random.getrandbits(2), self.random.getrandbits(1),
                             self.random.getrandbits(1), self.random.getrandbits(3), line.alpha, line.beta)
        self.dut.tag_i.value = line.tag
        self.dut.soft_i.value = pack_fields(line.soft, 4)
        self.dut.ext_i.value = pack_fields(line.ext, 5)

    async def run(self, lines, gap=0.0, burst=1, drain=True):
        """Send lines one per cycle, with an idle cycle at probability `gap` between bursts."""
        pending = list(lines)
        in_burst = 0
        while pending or (drain and self.sent):
            await self.cycle()
            idle = in_burst == 0 and self.random.random() < gap
            if pending and not idle:
                line = pending.pop(0)
                self.drive(line)
                self.sent[self.edge + 1] = line
                in_burst = (in_burst + 1) % burst
            else:
                self.drive_idle()

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()
            self.drive_idle()

    async def cycle(self):
        await FallingEdge(self.dut.clk_i)
        self.edge += 1
        self.check_outputs()

    def read(self, handle):
        value = handle.value
        return value.to_unsigned() if value.is_resolvable else None

    def check_outputs(self):
        # the outputs seen after edge e belong to the line taken at edge e - 15
        line = self.sent.pop(self.edge - (SISO_STAGES - 1), None)
        tag = self.read(self.dut.tag_o)
        if line is None:
            if tag is None or tag >> 15 & 1:
                self.fail(None, f"edge {self.edge}: tag_o.valid is {'X' if tag is None else 1} "
                          "with no line due")
            return
        self.checked += 1
        got = {"tag": tag, "ext": self.read(self.dut.ext_o), "dec": self.read(self.dut.dec_o),
               "corrected": self.read(self.dut.corrected_o)}
        problems = compare(line, got, self.n)
        if problems:
            self.mismatches.update(kind for kind, _ in problems)
            self.fail(line, f"edge {self.edge}: " + "; ".join(text for _, text in problems))

    def fail(self, line, message):
        self.failures.append((line, message))

    def report(self):
        lines = [f"{len(self.failures)} mismatches in {self.checked} lines"]
        if self.mismatches:
            lines.append("lines with a wrong " + ", ".join(f"{kind} {count}"
                                                         for kind, count in sorted(self.mismatches.items())))
        for line, message in self.failures[:MAX_REPORTED]:
            lines.append(message)
            if line is not None:
                lines.append(describe_line(line))
        return "\n".join(lines)


# COMPARISON
def compare(line, got, n):
    """List (kind, text) for every output of the line that differs from the model."""
    expected = line.expected
    problems = []
    if got["tag"] != line.tag:
        problems.append(("tag", f"tag_o {fmt(got['tag'])} expected {line.tag:#06x}"))
    dec = None if got["dec"] is None else unpack_bits(got["dec"], n)
    if dec != expected["dec"]:
        problems.append(("dec", f"dec_o differs at {differing(dec, expected['dec'])} (step 8, decision)"))
    if got["corrected"] != expected["corrected"]:
        problems.append(("corrected", f"corrected_o {got['corrected']} expected {expected['corrected']} "
                                      "(step 12)"))
    ext = None if got["ext"] is None else unpack_signed(got["ext"], n, 5)
    if ext != expected["ext"]:
        positions = differing(ext, expected["ext"])
        kind, step = ext_step(line, positions)
        text = f"ext_o differs at {positions} ({step})"
        if ext is not None:
            text += ("; ext_o got " + ", ".join(f"{j}: {ext[j]}" for j in positions[:6])
                     + " expected " + ", ".join(f"{j}: {expected['ext'][j]}" for j in positions[:6]))
        problems.append((kind, text))
    return problems


def fmt(value):
    return "X" if value is None else f"{value:#06x}"


def differing(got, expected):
    if got is None:
        return "every position (unknown value)"
    return [j for j, (a, b) in enumerate(zip(got, expected)) if a != b]


def ext_step(line, positions):
    if isinstance(positions, str):
        return "ext", "steps 1 to 11"
    competitor = line.expected["competitor_metric"]
    with_competitor = sum(competitor[j] is not None for j in positions)
    if with_competitor == len(positions):
        return "ext with a competitor", "steps 9 to 11, positions with a competitor"
    if with_competitor == 0:
        return "ext without a competitor", "step 11, positions without a competitor"
    return "ext", "steps 9 to 11"


def describe_line(line):
    expected = line.expected
    soft = "".join(f"{int(v):x}" for v in line.soft[::-1])
    return (f"  {line.kind}: alpha {line.alpha} beta {line.beta} tag {line.tag:#06x}\n"
            f"  soft (position N-1 first) {soft}\n"
            f"  W {[int(v) for v in line.ext]}\n"
            f"  expected: L {expected['lrp']} pattern {expected['pattern']} MD {expected['metric_dec']} "
            f"corrected {expected['corrected']} valid {expected['valid_count']}\n"
            f"  expected W {expected['ext']}")
