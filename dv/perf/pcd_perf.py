#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import sys
import time
from dataclasses import dataclass
from pathlib import Path

# Each worker runs single-threaded, because several workers share the cores
# and a threaded matrix library in each would oversubscribe them.
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from kpf_model.pcd_code import (  # noqa: E402
    ALPHA_RESET,
    BETA_RESET,
    PcdCode,
    channel_values,
    decode_blocks,
    noise_sigma,
    quantize,
)
from kpf_model.pcd_float import decode_float_blocks  # noqa: E402

TARGET_BER = 1e-4
TARGET_LOSS_DB = 0.5
MIN_ERRORS = 100
MAX_WORKERS = 4
BATCH_BLOCKS = 8
DECODERS = ("float", "model")


@dataclass
class Point:
    decoder: str
    ebn0: float
    blocks: int = 0
    bits: int = 0
    errors: int = 0
    input_bits: int = 0
    input_errors: int = 0

    @property
    def ber(self):
        return self.errors / self.bits if self.bits else math.nan

    @property
    def input_ber(self):
        return self.input_errors / self.input_bits if self.input_bits else math.nan


@dataclass
class Crossing:
    decoder: str
    ebn0: float = math.nan
    input_ber: float = math.nan
    below: Point = None
    above: Point = None
    problem: str = ""


# MEASUREMENT
def measure(task):
    """Run blocks at one Eb/N0 until MIN_ERRORS information bit errors or the block budget."""
    decoder, r, ebn0, seed, max_blocks, alpha, beta = task
    code = PcdCode(r)
    rng = np.random.default_rng(seed)
    point = Point(decoder, ebn0)
    while point.errors < MIN_ERRORS and point.blocks < max_blocks:
        count = min(BATCH_BLOCKS, max_blocks - point.blocks)
        info = rng.integers(0, 2, size=(count, code.k, code.k), dtype=np.uint8)
        bits = np.stack([code.encode_block(block) for block in info])
        received = channel_values(code, bits, ebn0, rng)
        if decoder == "model":
            decided = decode_blocks(code, quantize(received), alpha, beta)
        else:
            decided = decode_float_blocks(r, received)
        point.blocks += count
        point.bits += info.size
        point.errors += int(np.count_nonzero(code.info_of(decided) != info))
        point.input_bits += bits.size
        point.input_errors += int(np.count_nonzero((received < 0) != bits))
    return point


def point_seed(seed, ebn0):
    # both decoders see the same channel at the same Eb/N0
    return [seed, int(round(ebn0 * 1000))]


def sweep(args, decoders, pool):
    grid = np.round(np.arange(args.start, args.stop + args.step / 2, args.step), 3)
    points = {decoder: [] for decoder in decoders}
    active = list(decoders)
    while active:
        tasks = []
        share = max(1, args.workers // len(active))
        for decoder in active:
            done = len(points[decoder])
            for ebn0 in grid[done : done + share]:
                tasks.append((decoder, args.r, float(ebn0), point_seed(args.seed, ebn0),
                              args.max_blocks, args.alpha, args.beta))
        for point in pool.map(measure, tasks):
            points[point.decoder].append(point)
            print(f"  {point.decoder:5s} {point.ebn0:5.2f} dB  {point.errors:6d} errors in "
                  f"{point.blocks:5d} blocks  BER {point.ber:.3e}", file=sys.stderr, flush=True)
        active = [decoder for decoder in active
                  if len(points[decoder]) < len(grid)
                  and not any(p.ber < TARGET_BER for p in points[decoder])]
    return points


# INTERPOLATION
def channel_ber(code, ebn0):
    return 0.5 * math.erfc(1.0 / (noise_sigma(code, ebn0) * math.sqrt(2.0)))


def crossing(code, decoder, points):
    result = Crossing(decoder)
    below = next((i for i, p in enumerate(points) if p.ber < TARGET_BER), None)
    if below is None:
        result.problem = f"BER {TARGET_BER:g} not reached up to {points[-1].ebn0:.2f} dB"
        return result
    if below == 0:
        result.problem = f"already below {TARGET_BER:g} at the first point, {points[0].ebn0:.2f} dB"
        return result
    result.above, result.below = points[below - 1], points[below]
    if result.below.errors == 0:
        result.problem = f"no error at {result.below.ebn0:.2f} dB, so no slope to interpolate"
        return result
    nearest = min((result.above, result.below),
                  key=lambda p: abs(math.log10(p.ber) - math.log10(TARGET_BER)))
    if nearest.errors < MIN_ERRORS:
        result.problem = (f"only {nearest.errors} errors at {nearest.ebn0:.2f} dB, "
                          f"the point nearest BER {TARGET_BER:g}")
        return result
    high, low = math.log10(result.above.ber), math.log10(result.below.ber)
    fraction = (high - math.log10(TARGET_BER)) / (high - low)
    result.ebn0 = result.above.ebn0 + fraction * (result.below.ebn0 - result.above.ebn0)
    result.input_ber = channel_ber(code, result.ebn0)
    return result


# REPORT
def describe(point):
    return f"{point.ebn0:.2f} dB {point.errors}/{point.bits:.2e}"


def print_table(crossings):
    reference = crossings.get("float")
    header = (f"{'decoder':8s} {'Eb/N0 (dB)':>10s} {'input BER':>10s} {'loss (dB)':>9s}  "
              f"{'verdict':24s} points around BER {TARGET_BER:g} (errors/bits)")
    print(header)
    print("-" * len(header))
    failed = False
    for decoder, result in crossings.items():
        if result.problem:
            failed = True
            print(f"{decoder:8s} {'-':>10s} {'-':>10s} {'-':>9s}  {'not measured':24s} {result.problem}")
            continue
        loss, verdict = "-", "reference"
        if decoder == "model":
            if reference is None or reference.problem:
                verdict = "no reference"
                failed |= reference is not None
            else:
                difference = result.ebn0 - reference.ebn0
                loss = f"{difference:+.2f}"
                verdict = f"{'pass' if difference <= TARGET_LOSS_DB else 'FAIL'} (at most {TARGET_LOSS_DB} dB)"
                failed |= difference > TARGET_LOSS_DB
        print(f"{decoder:8s} {result.ebn0:10.2f} {result.input_ber:10.2e} {loss:>9s}  {verdict:24s} "
              f"{describe(result.above)}, {describe(result.below)}")
    return failed


def table_argument(text):
    values = tuple(int(v) for v in text.split(","))
    if len(values) != 8 or any(not 0 <= v <= 15 for v in values):
        raise argparse.ArgumentTypeError("a table is 8 values of 0 to 15")
    return values


def main():
    parser = argparse.ArgumentParser(
        description="Eb/N0 at which the bit-exact decoder and the floating-point reference "
        f"reach an information BER of {TARGET_BER:g}.")
    parser.add_argument("--r", type=int, default=7, choices=(3, 5, 7))
    parser.add_argument("--start", type=float, default=3.0, help="first Eb/N0 in dB")
    parser.add_argument("--stop", type=float, default=6.0, help="last Eb/N0 in dB")
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--max-blocks", type=int, default=3000, help="block budget of one point")
    parser.add_argument("--workers", type=int, default=MAX_WORKERS)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--alpha", type=table_argument, default=ALPHA_RESET)
    parser.add_argument("--beta", type=table_argument, default=BETA_RESET)
    parser.add_argument("--decoders", default=",".join(DECODERS))
    args = parser.parse_args()
    decoders = tuple(args.decoders.split(","))
    if not set(decoders) <= set(DECODERS) or not decoders:
        parser.error(f"decoders are {', '.join(DECODERS)}")
    args.workers = max(1, min(args.workers, MAX_WORKERS))

    started = time.monotonic()
    code = PcdCode(args.r)
    with multiprocessing.Pool(args.workers) as pool:
        points = sweep(args, decoders, pool)
    crossings = {decoder: crossing(code, decoder, points[decoder]) for decoder in decoders}

    print(f"r = {args.r}, alpha {','.join(map(str, args.alpha))}, beta {','.join(map(str, args.beta))}, "
          f"at least {MIN_ERRORS} errors at the point nearest BER {TARGET_BER:g}")
    failed = print_table(crossings)
    print(f"run time {time.monotonic() - started:.0f} s on {args.workers} workers")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
