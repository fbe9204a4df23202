import os
from contextlib import contextmanager
from pathlib import Path

import cocotb
import numpy as np
from cocotb_coverage.coverage import CoverPoint, coverage_db

from kpf_model import pcd_code
from kpf_model.pcd_code import R_PRIME_MAX, W_MAX, decode_block
from kpf_model.pcd_predict import ARRAYS, DECODE_EDGES, LOAD_SPACING

from . import lockstep

EXPORT_NAME = "cover_points.yml"
WAIT_BOUND = ARRAYS * LOAD_SPACING   # longest wait for a load edge, in edges

WAITS = ["1 edge", "2 to 23 edges", "24 edges"]
OUTPUT_STARTS = ["200 edges after its load edge", "held behind the block before"]
CANDIDATE_COUNTS = list(range(8, 17))
COMPETITOR_POSITIONS = [0, 4, 8, 12]
R_PRIME_CLAMPS = [f"above {R_PRIME_MAX}", f"below -{R_PRIME_MAX}"]
W_CLAMPS = [f"above {W_MAX}", f"below -{W_MAX}"]
OUTCOMES = ["correctable", "uncorrectable"]
PROTOCOL_ERRORS = ["start while receiving", "beat without start while idle"]
RESETS = ["rst_ni alone under traffic", "preset_ni alone under traffic"]


# COVER POINTS
@CoverPoint("kpf_pcd.schedule.array", bins=list(range(ARRAYS)))
def sample_array(array):
    pass


@CoverPoint("kpf_pcd.schedule.window", bins=list(range(LOAD_SPACING)))
def sample_window(phase):
    pass


@CoverPoint("kpf_pcd.schedule.wait", bins=WAITS)
def sample_wait(label):
    pass


@CoverPoint("kpf_pcd.schedule.output_start", bins=OUTPUT_STARTS)
def sample_output_start(label):
    pass


@CoverPoint("kpf_pcd.lines.valid_candidates", bins=CANDIDATE_COUNTS)
def sample_candidates(count):
    pass


@CoverPoint("kpf_pcd.lines.competitor_positions", bins=COMPETITOR_POSITIONS)
def sample_competitors(count):
    pass


@CoverPoint("kpf_pcd.lines.r_prime_clamp", bins=R_PRIME_CLAMPS)
def sample_r_prime_clamp(label):
    pass


@CoverPoint("kpf_pcd.lines.w_clamp", bins=W_CLAMPS)
def sample_w_clamp(label):
    pass


@CoverPoint("kpf_pcd.output.block", bins=OUTCOMES)
def sample_outcome(label):
    pass


@CoverPoint("kpf_pcd.input.protocol_error", bins=PROTOCOL_ERRORS)
def sample_protocol_error(label):
    pass


@CoverPoint("kpf_pcd.resets.pulse", bins=RESETS)
def sample_reset(label):
    pass


def wait_bin(wait):
    """The bin of a wait, or the wait itself, which is no bin, when it is out of range."""
    if wait == 1:
        return WAITS[0]
    if 1 < wait < WAIT_BOUND:
        return WAITS[1]
    return WAITS[2] if wait == WAIT_BOUND else wait


# LINE FIGURES
class LineFigures:
    """What the lines of one block's decoding reached, over all eight half-iterations."""

    def __init__(self):
        self.candidates = set()
        self.competitors = set()
        self.r_prime = set()
        self.w = set()

    def __call__(self, result, raw_input, raw_ext, corrected_at):
        self.candidates.update(np.unique(result.valid_count).tolist())
        self.competitors.update(np.unique(result.competitor.sum(axis=1)).tolist())
        if np.any(raw_input > R_PRIME_MAX):
            self.r_prime.add(R_PRIME_CLAMPS[0])
        if np.any(raw_input < -R_PRIME_MAX):
            self.r_prime.add(R_PRIME_CLAMPS[1])
        # only positions with a competitor take F - R'
        raw_ext = raw_ext[result.competitor]
        if np.any(raw_ext > W_MAX):
            self.w.add(W_CLAMPS[0])
        if np.any(raw_ext < -W_MAX):
            self.w.add(W_CLAMPS[1])

    def sample(self):
        for count in sorted(self.candidates):
            sample_candidates(count)
        for count in sorted(self.competitors):
            sample_competitors(count)
        for label in sorted(self.r_prime):
            sample_r_prime_clamp(label)
        for label in sorted(self.w):
            sample_w_clamp(label)


@contextmanager
def collecting():
    """Line figures of the decodings done while the context is open."""
    collector = LineFigures()
    pcd_code.line_observers.append(collector)
    try:
        yield collector
    finally:
        pcd_code.line_observers.remove(collector)


def observed(decode, figures):
    """decode with its line figures kept in figures, by the id of its result."""
    def decode_observed(soft, alpha, beta):
        with collecting() as collector:
            result = decode(soft, alpha, beta)
        figures[id(result)] = (result, collector)
        return result

    return decode_observed


# SAMPLER
class ModelSampler:
    """Sample the decoder's cover points after the models of the lock step take each edge.

    The schedule and the line figures come from the models, which the lock
    step compares with every output bit, so a bin is hit only by a case the
    design was checked on. The line figures of a block are sampled when its
    first output beat is compared.
    """

    def __init__(self):
        self.scoreboard = None
        self.figures = {}
        self.internal = {}
        self.steps = 0

    def attach(self, scoreboard):
        self.scoreboard = scoreboard
        self.figures = {}
        self.internal = {"rst_ni": scoreboard.rst.internal, "preset_ni": scoreboard.preset.internal}
        predictor = scoreboard.predictor
        predictor.decode = observed(predictor.decode, self.figures)

    def __call__(self, harness, cycle, output, valid, start):
        scoreboard = harness.scoreboard
        if scoreboard is not self.scoreboard:
            self.attach(scoreboard)
        self.steps += 1
        predictor = scoreboard.predictor
        self.load(predictor)
        self.delivery(predictor)
        if predictor.events.proto:
            sample_protocol_error(PROTOCOL_ERRORS[0] if start else PROTOCOL_ERRORS[1])
        if cycle >= harness.compare_from and output.valid and output.start:
            sample_outcome(OUTCOMES[output.uncorr])
        self.resets(scoreboard)

    def load(self, predictor):
        if not predictor.leaving or predictor.leaving[-1].load_edge != predictor.edge:
            return
        block = predictor.leaving[-1]
        sample_array(block.array)
        sample_window((block.last_edge - predictor.origin) % LOAD_SPACING)
        sample_wait(wait_bin(block.wait))
        sample_output_start(OUTPUT_STARTS[block.first_edge > block.load_edge + DECODE_EDGES])

    def delivery(self, predictor):
        if not predictor.events.delivered:
            return
        block = predictor.leaving[0]
        if block.first_edge != predictor.edge:
            raise LookupError(f"edge {predictor.edge}: a block was delivered, but the first block leaving starts "
                              f"at edge {block.first_edge}")
        self.line_figures(block).sample()

    def line_figures(self, block):
        """The figures kept for the block's result, or those of a fresh decoding when the result came first."""
        kept = self.figures.pop(id(block.result), None)
        if kept is not None and kept[0] is block.result:
            return kept[1]
        with collecting() as collector:
            decode_block(self.scoreboard.predictor.code, block.soft, block.alpha, block.beta)
        return collector

    def resets(self, scoreboard):
        syncs = {"rst_ni": scoreboard.rst, "preset_ni": scoreboard.preset}
        for name, sync in syncs.items():
            other = syncs["preset_ni" if name == "rst_ni" else "rst_ni"]
            asserted = sync.internal and not self.internal[name]
            self.internal[name] = sync.internal
            if asserted and not other.flag and scoreboard.predictor.pending():
                sample_reset(f"{name} alone under traffic")


# EXPORT
def export():
    """Write the cover points beside the results file of the run."""
    results = os.environ.get("COCOTB_RESULTS_FILE", "results.xml")
    coverage_db.export_to_yaml(str(Path(results).resolve().with_name(EXPORT_NAME)))


# ATTACHMENT
def has_ports(dut):
    return all(hasattr(dut, name) for name in ("in_start_i", "out_uncorr_o", "preset_ni"))


def start(dut=None):
    """Sample in the running test, or return None on a top without the decoder's ports."""
    dut = cocotb.top if dut is None else dut
    if not has_ports(dut):
        return None
    sampler = ModelSampler()
    lockstep.step_observers.append(sampler)
    return sampler


def stop(sampler):
    if sampler is not None and sampler in lockstep.step_observers:
        lockstep.step_observers.remove(sampler)
