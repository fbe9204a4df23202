import random
from dataclasses import dataclass

from kpf_model import format as fmt
from kpf_model.decoder import DecoderModel
from kpf_model.line import LanePlan, LineDriver, group_plans, lane_lag_range, set_lane_lag
from kpf_model.predict import Predictor
from kpf_model.timing import block_time
from kpf_model.tx import GroupConfig, TxGroup

from .scoreboard import ExpectedMember

IDLE_PRBS_BITS = 1 << 20


@dataclass
class GroupSetup:
    index: int = 0
    kind: int = 0
    nphy: int = 1
    base: int = 0
    m: int = 4
    gid: int = 0x05


def period_cycles(m):
    return fmt.period_bits(m) / fmt.WORD_BITS


class AlignedDecoder:
    """Decoder model answered one cycle later than it is stepped.

    The model returns the word of DEC_LATENCY - 1 steps before, for a caller
    that samples at the rising edge and drives after it. The responder samples
    and drives at the falling edge of the same cycle, so each answer is held
    for one cycle to return the word exactly DEC_LATENCY cycles after it left.
    """

    def __init__(self, model, on_records=None):
        self.model = model
        self.held = (0, 0, 0)
        self.on_records = on_records
        self.records_seen = 0

    def step(self, data, valid, mtag):
        answer = self.held
        self.held = self.model.step(data, valid, mtag)
        if self.on_records is not None and len(self.model.records) != self.records_seen:
            self.on_records(self.model.records[self.records_seen:])
            self.records_seen = len(self.model.records)
        return answer


class GroupScenario:
    """One group's transmitter, line, decoder and predictions, all from the reference model."""

    def __init__(self, setup, seed, frames, dec_latency=16, max_offset=59, max_skew=126,
                 shuffle=True, decoder_gaps=0.5, idle_traffic=True, lane_lag=None):
        self.setup = setup
        self.seed = seed
        self.rng = random.Random(seed)
        self.cfg = GroupConfig(setup.index, setup.kind, setup.nphy, setup.base, setup.m, setup.gid)
        if not self.cfg.valid():
            raise ValueError(f"group configuration {setup} is not valid")
        self.tx = TxGroup(self.cfg, self.rng).generate(frames)
        self.max_skew = max_skew
        self.plans = self._draw_plans(max_offset, max_skew, shuffle)
        if lane_lag is not None:
            for phy in range(self.cfg.nphy):
                set_lane_lag(self.plans, self.tx, phy, lane_lag, self.rng)
            self.lane_lags = [lane_lag_range(self.plans, self.tx, phy)[1] for phy in range(self.cfg.nphy)]
            self.max_skew = max(self.lane_lags)
        self.idle_plans = []
        if idle_traffic:
            used = set(self.cfg.physical_lanes)
            for physical in range(32):
                if physical not in used:
                    self.idle_plans.append(LanePlan(
                        physical=physical, prbs=True, prbs_bits=IDLE_PRBS_BITS, seed=seed * 64 + physical))
        self.line = LineDriver(self.plans + self.idle_plans)
        self.dec_latency = dec_latency
        self.decoder_model = DecoderModel(dec_latency, self.rng.getrandbits(32),
                                          gap_marker_only=decoder_gaps > 0, gap_probability=decoder_gaps)
        self.predictor = Predictor(self.tx, self.plans)
        self.pending_records = []
        self.decoder = AlignedDecoder(self.decoder_model, self._records)
        self.driver_start = lambda: None
        self.members = self.predictor.members(self.tx)

    def _draw_plans(self, max_offset, max_skew, shuffle):
        for _ in range(100):
            plans = group_plans(self.tx, self.rng, shuffle=shuffle, max_offset=max_offset,
                                max_delay=max_skew, seed=self.rng.getrandbits(16))
            lags = [lane_lag_range(plans, self.tx, phy)[1] for phy in range(self.cfg.nphy)]
            if max(lags) <= max_skew:
                self.lane_lags = lags
                return plans
        raise ValueError("no lane placement within the skew limit")

    # DECODER RECORDS
    def _records(self, records):
        self.pending_records.extend(records)
        still_pending = []
        for record in self.pending_records:
            if not record.payload:
                continue
            if record.count is None:
                still_pending.append(record)
                continue
            self.predictor.add_errored_word(record.lane, record.count, record.offset)
        self.pending_records = still_pending

    # GROUP FACTS
    @property
    def ports(self):
        return [self.cfg.base + member for member in sorted(self.members)]

    @property
    def blocks_per_frame(self):
        return self.tx.blocks_per_frame

    @property
    def period_cycles(self):
        return period_cycles(self.cfg.m)

    def physical_lanes(self):
        return [plan.physical for plan in self.plans]

    def lane_map(self):
        """Logical lane number carried on each physical lane."""
        return {plan.physical: plan.lane for plan in self.plans}

    # EXPECTED BLOCKS
    def expected(self):
        errored = self.predictor.errored[id(self.tx)]
        result = []
        total = self.tx.frames * self.tx.blocks_per_frame
        for member in sorted(self.members):
            instance = self.members[member]
            data = []
            sof = []
            for index in range(total):
                block, is_oh, _, _ = self.predictor.received(self.tx, instance, index)
                data.append(block)
                sof.append(is_oh)
            result.append(ExpectedMember(
                data=data, sof=sof, err_of=lambda position, instance=instance: (instance, position) in errored))
        return result

    def input_cycle(self, member, position):
        """Cycle in which the latest lane of the member's PHY presents the block's last bit."""
        start = self.driver_start()
        if start is None:
            return None
        frame, within = divmod(position, self.tx.blocks_per_frame)
        return start + block_time(self.plans, self.tx, self.members[member], frame, within)
