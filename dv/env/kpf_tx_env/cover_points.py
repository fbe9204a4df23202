import os
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db

from kpf_env.signals import read_packed, timebase
from kpf_model.format import KINDS, SYNC, WORD_SYMBOLS, blocks_per_frame
from kpf_model.tx import GroupConfig
from kpf_model.tx_framer import LANES, SLOTS, address_of

LANE_BITS = 60
LANE_MASK = (1 << LANE_BITS) - 1
SYNC_MASK = (1 << 64) - 1
GROUPS = 8
TRAFFIC_WINDOW = 1000            # cycles before a reset in which an accepted block counts as traffic
LONG_READY_RUN = 100
ON_TIME_DELAY = 41               # GRP_CFG completion to the first word on lane 0, for S = Edp + 32
EVENT_PATH = "g_slice[{slot}].u_blk_source.event_q"
EXPORT_NAME = "cover_points.yml"
EVENT_BLK, EVENT_OH, EVENT_UNDERRUN = 4, 2, 1

KIND_NAMES = [KINDS[code].name for code in sorted(KINDS)]
UNDERRUNS = ["payload block right after the OH block", "other payload block", "whole frame"]
READY_RUNS = ["1 cycle", "2 to 99 cycles", "100 cycles or more"]
RESETS = ["rst_ni alone under traffic", "preset_ni alone under traffic"]
IRQ_CAUSES = ["underrun", "ready mismatch", "slip alarm"]

GRP_CFG_ADDRESSES = {address_of("GRP_CFG", index): index for index in range(GROUPS)}
GRP_STATUS_ADDRESSES = {address_of("GRP_STATUS", index) for index in range(GROUPS)}
IRQ_STATUS_ADDRESS = address_of("IRQ_STATUS")


# COVER POINTS
@CoverPoint("kpf_tx.lanes.marker_position", bins=list(range(WORD_SYMBOLS)))
def sample_marker_position(position):
    pass


@CoverPoint("kpf_tx.running.kind", bins=KIND_NAMES)
def sample_kind(name):
    pass


@CoverPoint("kpf_tx.running.nphy", bins=list(range(1, 9)))
def sample_nphy(nphy):
    pass


@CoverPoint("kpf_tx.running.start", bins=["on time", "late"])
def sample_start(label):
    pass


@CoverPoint("kpf_tx.slots.underrun", bins=UNDERRUNS)
def sample_underrun(label):
    pass


@CoverPoint("kpf_tx.lanes.ready_low", bins=READY_RUNS)
def sample_ready_low(label):
    pass


@CoverPoint("kpf_tx.lanes.ready_mismatch", bins=[True])
def sample_mismatch(seen):
    pass


@CoverPoint("kpf_tx.groups.slip_alarm", bins=[True])
def sample_slip_alarm(seen):
    pass


@CoverPoint("kpf_tx.irq.cause", bins=IRQ_CAUSES)
def sample_irq_cause(cause):
    pass


@CoverPoint("kpf_tx.resets.pulse", bins=RESETS)
def sample_reset(label):
    pass


def ready_run_bin(length):
    if length == 1:
        return READY_RUNS[0]
    return READY_RUNS[2] if length >= LONG_READY_RUN else READY_RUNS[1]


# GROUP SHADOW
class Group:
    def __init__(self, cfg, enabled_cycle):
        self.cfg = cfg
        self.enabled_cycle = enabled_cycle
        self.sending = False
        self.phys = []
        for phy in range(cfg.nphy):
            first = 4 * cfg.home_slice(phy)
            mask = ((1 << 4 * cfg.k) - 1) << first
            self.phys.append((first, mask))
        self.low_runs = [0] * cfg.nphy


class PortSampler:
    """Sample the transmitter's cover points at every falling edge, from its ports and its slot events."""

    def __init__(self, dut):
        self.dut = dut
        self.events = event_handles(dut)
        self.groups = {}
        self.last_word = [0] * LANES
        self.last_block_cycle = None
        self.reset_low = {"rst_ni": None, "preset_ni": None}
        self.reset_overlap = False
        self.frames = [None] * SLOTS     # (payload blocks, underruns) of the frame in progress

    async def run(self):
        clock = timebase()
        while True:
            await FallingEdge(self.dut.clk_i)
            cycle = clock.cycle()
            self.resets(cycle)
            self.blocks(cycle)
            self.lanes(cycle)
            self.slot_events()
            self.apb(cycle)

    # RESETS
    def resets(self, cycle):
        for name in self.reset_low:
            level = read_packed(getattr(self.dut, name))[0]
            started = self.reset_low[name]
            other = "preset_ni" if name == "rst_ni" else "rst_ni"
            if not level and started is None:
                self.reset_low[name] = cycle
                self.reset_overlap = self.reset_low[other] is not None
                self.frames = [None] * SLOTS
                if name == "preset_ni":
                    self.groups.clear()
                else:
                    for group in self.groups.values():
                        group.sending = True      # a restart after the data path reset is not a late start
            elif level and started is not None:
                self.reset_low[name] = None
                if self.reset_overlap or self.reset_low[other] is not None:
                    continue
                last = self.last_block_cycle
                if last is not None and started - last <= TRAFFIC_WINDOW:
                    sample_reset(f"{name} alone under traffic")

    # SLOT SIDE
    def blocks(self, cycle):
        valid = read_packed(self.dut.blk_valid_i)[0]
        ready = read_packed(self.dut.blk_ready_o)[0]
        if valid & ready:
            self.last_block_cycle = cycle

    def slot_events(self):
        for slot, handle in enumerate(self.events):
            value = handle.value
            if not value.is_resolvable:
                continue
            event = int(value)
            frame = self.frames[slot]
            if event & EVENT_OH:
                payload = self.payload_blocks(slot)
                if frame is not None and frame[0] == payload and frame[1] == payload:
                    sample_underrun("whole frame")
                self.frames[slot] = [0, 0]
            elif event & (EVENT_BLK | EVENT_UNDERRUN) and frame is not None:
                if event & EVENT_UNDERRUN:
                    sample_underrun(UNDERRUNS[0] if frame[0] == 0 else UNDERRUNS[1])
                    frame[1] += 1
                frame[0] += 1

    def payload_blocks(self, slot):
        """Payload blocks in a frame of the slot's group, or None for a slot no enabled group owns."""
        for group in self.groups.values():
            if slot in group.cfg.slices:
                return blocks_per_frame(group.cfg.m) - 1
        return None

    # LANE SIDE
    def lanes(self, cycle):
        lane_data = read_packed(self.dut.lane_data_o)[0]
        ready = read_packed(self.dut.lane_ready_i)[0]
        for lane in range(LANES):
            word = lane_data >> (LANE_BITS * lane) & LANE_MASK
            previous = self.last_word[lane]
            if word == previous:
                continue
            # A marker starts in the word before the first one that changes
            # after it. Repeated words are held words, and a marker word is
            # never equal to its neighbours.
            if previous:
                pair = previous | word << LANE_BITS
                for position in range(WORD_SYMBOLS):
                    if pair >> (10 * position) & SYNC_MASK == SYNC:
                        sample_marker_position(position)
            self.last_word[lane] = word
        for group in self.groups.values():
            self.group_lanes(group, lane_data, ready, cycle)

    def group_lanes(self, group, lane_data, ready, cycle):
        cfg = group.cfg
        if not group.sending:
            first = group.phys[0][0]
            if lane_data >> (LANE_BITS * first) & LANE_MASK:
                group.sending = True
                sample_kind(KIND_NAMES[cfg.kind])
                sample_nphy(cfg.nphy)
                delay = cycle - group.enabled_cycle
                if delay >= ON_TIME_DELAY:
                    sample_start("late" if delay > ON_TIME_DELAY else "on time")
        for phy, (first, mask) in enumerate(group.phys):
            lane_zero = ready >> first & 1
            if lane_zero:
                if group.low_runs[phy]:
                    sample_ready_low(ready_run_bin(group.low_runs[phy]))
                group.low_runs[phy] = 0
            else:
                group.low_runs[phy] += 1
            if group.sending and ready & mask not in (0, mask):
                sample_mismatch(True)

    # APB
    def apb(self, cycle):
        dut = self.dut
        if not (read_packed(dut.psel_i)[0] and read_packed(dut.penable_i)[0] and read_packed(dut.pready_o)[0]):
            return
        if read_packed(dut.pslverr_o)[0]:
            return
        address = read_packed(dut.paddr_i)[0] & ~3
        if read_packed(dut.pwrite_i)[0]:
            index = GRP_CFG_ADDRESSES.get(address)
            if index is not None:
                self.group_write(index, read_packed(dut.pwdata_i)[0], cycle)
            return
        data = read_packed(dut.prdata_o)[0]
        if address in GRP_STATUS_ADDRESSES and data & 2:
            sample_slip_alarm(True)
        elif address == IRQ_STATUS_ADDRESS:
            for position, cause in enumerate(IRQ_CAUSES):
                if data >> (8 * position) & 0xFF:
                    sample_irq_cause(cause)
            if data >> 16 & 0xFF:
                sample_slip_alarm(True)

    def group_write(self, index, value, cycle):
        cfg = GroupConfig.from_register(index, value)
        if cfg.en and index not in self.groups:
            self.groups[index] = Group(cfg, cycle)
        elif not cfg.en:
            self.groups.pop(index, None)


# SLOT EVENTS
def child(handle, name, index=None):
    """A named child, or one element of a generate array, which simulators name in two ways."""
    if index is None:
        return getattr(handle, name)
    try:
        return getattr(handle, name)[index]
    except (AttributeError, IndexError, KeyError, TypeError):
        return handle._id(f"{name}[{index}]", extended=False)


def event_handles(dut):
    """The event register of every slot's block source, or an error naming the first one not found."""
    handles = []
    for slot in range(SLOTS):
        try:
            source = child(child(dut, "g_slice", slot), "u_blk_source")
            handles.append(child(source, "event_q"))
        except (AttributeError, IndexError, KeyError, TypeError) as error:
            path = EVENT_PATH.format(slot=slot)
            raise LookupError(f"slot event register {path} not found under {dut._name}: {error}") from None
    return handles


# EXPORT
def export():
    """Write the cover points beside the results file of the run."""
    results = os.environ.get("COCOTB_RESULTS_FILE", "results.xml")
    coverage_db.export_to_yaml(str(Path(results).resolve().with_name(EXPORT_NAME)))


# ATTACHMENT
def has_ports(dut):
    return all(hasattr(dut, name) for name in ("lane_data_o", "lane_ready_i", "blk_ready_o", "preset_ni"))


def start(dut=None):
    """Start sampling in the running test and return its tasks, or none on a top without these ports.

    A top with the ports but without the slot event registers raises, so
    that the run fails instead of leaving the underrun bins unsampled.
    """
    dut = cocotb.top if dut is None else dut
    if not has_ports(dut):
        return []
    return [cocotb.start_soon(PortSampler(dut).run())]

