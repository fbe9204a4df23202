import os
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, ValueChange
from cocotb_coverage.coverage import CoverPoint, coverage_db

from kpf_model.format import KIND_K, KINDS

from .regs import GROUP_STATES, REGISTERS, GroupStatus, LaneStatus, SlotStatus, in_map
from .signals import read_packed, timebase

GROUPS = 8
SLICES = 8
LANES = 32
DRAIN_CYCLES = 256
DRAIN_SLACK = 4
TRAFFIC_WINDOW = 1000            # cycles before a reset in which a block counts as traffic
EARLY_ACCESS_CYCLES = 4          # setup phase at most this many edges after a reset release
EXPORT_NAME = "cover_points.yml"
GROUP_STATE_PATH = "u_inst_align.g_grp[{group}].u_grp.state_q"

REGISTER_NAMES = list(REGISTERS)
COUNTERS = [name for name, register in REGISTERS.items() if register.access == "RC"]
KIND_NAMES = [KINDS[code].name for code in sorted(KINDS)]

IRQ_FIELDS = {
    "IRQ_STATUS0": ("lane skew alarm", "alignment alarm", "map error", "member error"),
    "IRQ_STATUS1": ("instance skew alarm", "decoder error", "LOF raised", "LOM raised"),
}

REFUSALS = [
    "unmapped read",
    "unmapped write",
    "write strobes",
    "MARKER_ERR_MAX over 120",
    "UNLOCK_MISSES zero",
    "DEC_LATENCY out of range",
    "DEC_LATENCY while enabled",
    "DEC_LATENCY while draining",
    "GRP_CFG of an enabled group",
    "GRP_CFG of a draining group",
    "NPHY out of range",
    "BASE not a multiple of k",
    "past slice 7",
    "M below 4",
    "overlap with an enabled group",
    "overlap with a draining group",
]

LIMITS = [
    "MARKER_ERR_MAX 0",
    "MARKER_ERR_MAX 120",
    "UNLOCK_MISSES 1",
    "UNLOCK_MISSES 15",
    "DEC_LATENCY 1",
    "DEC_LATENCY 128",
]

RESETS = [
    "both resets",
    "rst_ni alone under traffic",
    "preset_ni alone under traffic",
    "rst_ni alone while idle",
    "preset_ni alone while idle",
]


def dec_latency_bin(value):
    if value in (1, 2, 127, 128):
        return str(value)
    return "3 to 126"


def m_bin(value):
    if value in (4, 255):
        return str(value)
    return "multiple of 6" if value % 6 == 0 else "other"


# COVER POINTS
# Each sampling function is empty, the decorators do the counting.
@CoverPoint("kpf.decoder.marker_position", bins=list(range(6)))
def sample_marker_position(position):
    pass


@CoverPoint("kpf.blocks.port", bins=list(range(SLICES)))
def sample_block_port(port):
    pass


@CoverPoint("kpf.blocks.oh_port", bins=list(range(SLICES)))
def sample_oh_port(port):
    pass


@CoverPoint("kpf.blocks.errored", bins=["payload block", "OH block"])
def sample_errored_block(kind):
    pass


@CoverPoint("kpf.blocks.groups_at_once", bins=list(range(1, GROUPS + 1)))
def sample_groups_at_once(count):
    pass


@CoverPoint("kpf.running.kind", bins=KIND_NAMES)
def sample_running_kind(name):
    pass


@CoverPoint("kpf.running.nphy", bins=[1, 2, 4, 8])
def sample_running_nphy(nphy):
    pass


@CoverPoint("kpf.running.m", bins=["4", "255", "multiple of 6", "other"])
def sample_running_m(label):
    pass


@CoverPoint("kpf.running.dec_latency", bins=["1", "2", "3 to 126", "127", "128"])
def sample_running_dec_latency(label):
    pass


@CoverPoint("kpf.registers.read", bins=REGISTER_NAMES)
def sample_register_read(name):
    pass


@CoverPoint("kpf.registers.write", bins=REGISTER_NAMES)
def sample_register_write(name):
    pass


@CoverPoint("kpf.registers.pslverr", bins=REFUSALS)
def sample_refusal(reason):
    pass


@CoverPoint("kpf.registers.limit_accepted", bins=LIMITS)
def sample_limit(label):
    pass


@CoverPoint("kpf.groups.state", bins=list(GROUP_STATES))
def sample_group_state(state):
    pass


@CoverPoint("kpf.groups.flag", bins=["all lanes locked", "map committed", "map error", "member error"])
def sample_group_flag(flag):
    pass


@CoverPoint("kpf.slots.status", bins=["IF", "IM", "LOF", "LOM"])
def sample_slot_status(flag):
    pass


@CoverPoint("kpf.lanes.phase", bins=list(range(10)))
def sample_lane_phase(phase):
    pass


@CoverPoint("kpf.irq.cause", bins=[cause for fields in IRQ_FIELDS.values() for cause in fields]
            + ["loss of lock"])
def sample_irq_cause(cause):
    pass


@CoverPoint("kpf.irq.output", bins=["asserted", "released"])
def sample_irq_output(edge):
    pass


@CoverPoint("kpf.counters.nonzero", bins=COUNTERS)
def sample_counter_nonzero(name):
    pass


@CoverPoint("kpf.counters.saturated", bins=[True])
def sample_counter_saturated(seen):
    pass


@CoverPoint("kpf.resets.pulse", bins=RESETS)
def sample_reset(label):
    pass


@CoverPoint("kpf.resets.early_access", bins=["after rst_ni", "after preset_ni"])
def sample_early_access(label):
    pass


# REGISTER SHADOW
def register_at(address):
    """(name, index) of a mapped word address, or None."""
    word = address & ~3
    for name, register in REGISTERS.items():
        offset = word - register.address
        if register.count == 1:
            if offset == 0:
                return name, 0
        elif offset >= 0 and offset % register.stride == 0 and offset // register.stride < register.count:
            return name, offset // register.stride
    return None


class GroupConfig:
    def __init__(self, value):
        self.value = value
        self.enable = value & 1
        self.kind = value >> 1 & 3
        self.nphy = value >> 4 & 0xF
        self.base = value >> 8 & 7
        self.m = value >> 16 & 0xFF
        self.k = KIND_K[self.kind]
        self.instances = self.k * self.nphy

    def slices(self):
        return set(range(self.base, min(self.base + self.instances, SLICES)))


class RegisterShadow:
    """Enables, drains and DEC_LATENCY as the accepted writes left them."""

    def __init__(self, on_enable=None):
        self.on_enable = on_enable
        self.enabled = {}
        self.drain_end = [None] * GROUPS
        self.last_config = [None] * GROUPS  # fields a disabled group keeps while it drains
        self.dec_latency = 16

    def register_reset(self, release_cycle):
        self.enabled.clear()
        self.drain_end = [release_cycle + DRAIN_CYCLES] * GROUPS
        self.last_config = [None] * GROUPS
        self.dec_latency = 16

    def draining(self, group, cycle):
        end = self.drain_end[group]
        return end is not None and cycle <= end + DRAIN_SLACK

    def owner(self, slice_index):
        for group, config in self.enabled.items():
            if slice_index in config.slices():
                return group
        return None

    def refusals(self, write, address, data, strobe, cycle):
        """Every rule of the register map that refuses this transfer."""
        found = []
        place = register_at(address) if in_map(address) else None
        if place is None:
            return ["unmapped write" if write else "unmapped read"]
        if not write:
            return found
        if strobe != 0xF:
            found.append("write strobes")
        name, index = place
        if name == "MARKER_ERR_MAX" and data & 0x7F > 120:
            found.append("MARKER_ERR_MAX over 120")
        elif name == "UNLOCK_MISSES" and data & 0xF == 0:
            found.append("UNLOCK_MISSES zero")
        elif name == "DEC_LATENCY":
            if not 1 <= data & 0xFF <= 128:
                found.append("DEC_LATENCY out of range")
            if self.enabled:
                found.append("DEC_LATENCY while enabled")
            elif any(self.draining(group, cycle) for group in range(GROUPS)):
                found.append("DEC_LATENCY while draining")
        elif name == "GRP_CFG":
            found += self.config_refusals(index, GroupConfig(data), cycle)
        return found

    def config_refusals(self, group, config, cycle):
        if group in self.enabled:
            return ["GRP_CFG of an enabled group"] if config.enable else []
        if self.draining(group, cycle):
            return ["GRP_CFG of a draining group"]
        if not config.enable:
            return []
        found = []
        if not 1 <= config.nphy <= 8:
            found.append("NPHY out of range")
        if config.base % config.k:
            found.append("BASE not a multiple of k")
        if config.base + config.instances > SLICES:
            found.append("past slice 7")
        if config.m < 4:
            found.append("M below 4")
        slices = config.slices()
        if any(slices & other.slices() for other in self.enabled.values()):
            found.append("overlap with an enabled group")
        for other in range(GROUPS):
            kept = self.last_config[other]
            if other != group and kept is not None and self.draining(other, cycle) and slices & kept.slices():
                found.append("overlap with a draining group")
                break
        return found

    def accept(self, address, data, cycle):
        place = register_at(address)
        if place is None:
            return
        name, index = place
        if name == "DEC_LATENCY":
            self.dec_latency = data & 0xFF
            return
        if name != "GRP_CFG":
            return
        config = GroupConfig(data)
        if config.enable:
            self.enabled[index] = config
            if self.on_enable is not None:
                self.on_enable(index)
        elif index in self.enabled:
            self.last_config[index] = self.enabled.pop(index)
            self.drain_end[index] = cycle + DRAIN_CYCLES


# SAMPLER
class PortSampler:
    """Sample the cover points from the top-level ports, once per cycle at the falling edge."""

    def __init__(self, dut, shadow=None):
        self.dut = dut
        self.shadow = RegisterShadow() if shadow is None else shadow
        self.port_reported = 0
        self.last_block_cycle = None
        self.last_valid = 0
        self.last_irq = 0
        self.reset_low = {"rst_ni": None, "preset_ni": None}
        self.reset_overlap = False
        self.released = {"rst_ni": None, "preset_ni": None}

    async def run(self):
        dut = self.dut
        clock = timebase()
        while True:
            await FallingEdge(dut.clk_i)
            cycle = clock.cycle()
            self.resets(cycle)
            self.decoder_port()
            self.block_port(cycle)
            self.apb(cycle)
            irq, _ = read_packed(dut.irq_o)
            if irq != self.last_irq:
                sample_irq_output("asserted" if irq else "released")
                self.last_irq = irq

    # RESETS
    def resets(self, cycle):
        levels = {name: read_packed(getattr(self.dut, name))[0] for name in self.reset_low}
        for name, level in levels.items():
            started = self.reset_low[name]
            if not level and started is None:
                self.reset_low[name] = cycle
                other = "preset_ni" if name == "rst_ni" else "rst_ni"
                self.reset_overlap = self.reset_low[other] is not None
            elif level and started is not None:
                self.reset_low[name] = None
                self.released[name] = cycle
                if name == "preset_ni":
                    self.shadow.register_reset(cycle)
                    self.port_reported = 0
                self.finish_pulse(name, started)

    def finish_pulse(self, name, started):
        other = "preset_ni" if name == "rst_ni" else "rst_ni"
        if self.reset_overlap or self.reset_low[other] is not None:
            sample_reset("both resets")
            return
        traffic = self.last_block_cycle is not None and started - self.last_block_cycle <= TRAFFIC_WINDOW
        sample_reset(f"{name} alone {'under traffic' if traffic else 'while idle'}")

    # DECODER PORT
    def decoder_port(self):
        valid, _ = read_packed(self.dut.dec_valid_o)
        if not valid:
            return
        tags, _ = read_packed(self.dut.dec_mtag_o)
        if not tags:
            return
        for lane in range(LANES):
            if valid >> lane & 1:
                tag = tags >> (4 * lane) & 0xF
                if tag & 8:
                    sample_marker_position(tag & 7)

    # BLOCK PORT
    def block_port(self, cycle):
        dut = self.dut
        valid, _ = read_packed(dut.blk_valid_o)
        if valid:
            self.last_block_cycle = cycle
            sof, _ = read_packed(dut.blk_sof_o)
            err, _ = read_packed(dut.blk_err_o)
            for port in range(SLICES):
                if valid >> port & 1:
                    sample_block_port(port)
                    if sof >> port & 1:
                        sample_oh_port(port)
                    if err >> port & 1:
                        sample_errored_block("OH block" if sof >> port & 1 else "payload block")
            if valid & ~self.port_reported:
                self.running(valid & ~self.port_reported)
        if valid != self.last_valid:
            owners = {self.shadow.owner(port) for port in range(SLICES) if valid >> port & 1}
            owners.discard(None)
            if owners:
                sample_groups_at_once(len(owners))
            self.last_valid = valid

    def running(self, ports):
        """First blocks of a group since its enable."""
        for port in range(SLICES):
            if not ports >> port & 1 or self.port_reported >> port & 1:
                continue
            group = self.shadow.owner(port)
            if group is None:
                continue
            config = self.shadow.enabled[group]
            self.port_reported |= self.port_mask(group)
            sample_running_kind(KIND_NAMES[config.kind])
            if config.nphy in (1, 2, 4, 8):
                sample_running_nphy(config.nphy)
            sample_running_m(m_bin(config.m))
            sample_running_dec_latency(dec_latency_bin(self.shadow.dec_latency))

    # APB
    def apb(self, cycle):
        dut = self.dut
        if not read_packed(dut.psel_i)[0]:
            return
        if not read_packed(dut.penable_i)[0]:
            self.early_access(cycle)
            return
        ready, _ = read_packed(dut.pready_o)
        if not ready:
            return
        write = bool(read_packed(dut.pwrite_i)[0])
        address = read_packed(dut.paddr_i)[0]
        slverr, _ = read_packed(dut.pslverr_o)
        if write:
            data = read_packed(dut.pwdata_i)[0]
            strobe = read_packed(dut.pstrb_i)[0]
            self.write_done(address, data, strobe, bool(slverr), cycle)
        else:
            data, _ = read_packed(dut.prdata_o)
            self.read_done(address, data, bool(slverr))

    def early_access(self, cycle):
        for name, label in (("rst_ni", "after rst_ni"), ("preset_ni", "after preset_ni")):
            released = self.released[name]
            if released is not None and 0 <= cycle - released <= EARLY_ACCESS_CYCLES:
                sample_early_access(label)

    def write_done(self, address, data, strobe, slverr, cycle):
        place = register_at(address)
        if place is not None:
            sample_register_write(place[0])
        reasons = self.shadow.refusals(True, address, data, strobe, cycle)
        if slverr:
            if len(reasons) == 1:
                sample_refusal(reasons[0])
            return
        if place is None:
            return
        name = place[0]
        if name == "MARKER_ERR_MAX" and data & 0x7F in (0, 120):
            sample_limit(f"MARKER_ERR_MAX {data & 0x7F}")
        elif name == "UNLOCK_MISSES" and data & 0xF in (1, 15):
            sample_limit(f"UNLOCK_MISSES {data & 0xF}")
        elif name == "DEC_LATENCY" and data & 0xFF in (1, 128):
            sample_limit(f"DEC_LATENCY {data & 0xFF}")
        self.shadow.accept(address, data, cycle)
        if name == "GRP_CFG" and data & 1:
            self.port_reported &= ~(self.port_mask(place[1]))

    def port_mask(self, group):
        config = self.shadow.enabled.get(group)
        if config is None:
            return 0
        return sum(1 << port for port in config.slices())

    def read_done(self, address, data, slverr):
        if slverr:
            if not in_map(address):
                sample_refusal("unmapped read")
            return
        place = register_at(address)
        if place is None:
            return
        name = place[0]
        sample_register_read(name)
        if name in COUNTERS:
            if data:
                sample_counter_nonzero(name)
            if data == 0xFFFF_FFFF:
                sample_counter_saturated(True)
        elif name == "GRP_STATUS":
            status = GroupStatus.decode(data)
            for flag, seen in (("all lanes locked", status.all_locked), ("map committed", status.map_committed),
                               ("map error", status.map_error), ("member error", status.member_error)):
                if seen:
                    sample_group_flag(flag)
        elif name == "SLOT_STATUS":
            status = SlotStatus.decode(data)
            for flag, seen in (("IF", status.in_frame), ("IM", status.in_multiframe),
                               ("LOF", status.lof), ("LOM", status.lom)):
                if seen:
                    sample_slot_status(flag)
        elif name == "LANE_STATUS":
            status = LaneStatus.decode(data)
            if status.locked and status.phase < 10:
                sample_lane_phase(status.phase)
        elif name in IRQ_FIELDS:
            for position, cause in enumerate(IRQ_FIELDS[name]):
                if data >> (8 * position) & 0xFF:
                    sample_irq_cause(cause)
        elif name == "IRQ_STATUS2" and data:
            sample_irq_cause("loss of lock")


# GROUP STATES
def child(handle, name, index=None):
    """A named child, or one element of a generate array, which simulators name in two ways."""
    if index is None:
        return getattr(handle, name)
    try:
        return getattr(handle, name)[index]
    except (AttributeError, IndexError, KeyError, TypeError):
        return handle._id(f"{name}[{index}]", extended=False)


def group_state_handles(dut):
    """The state register of every group's instance aligner, or an error naming the first one not found."""
    handles = []
    for group in range(GROUPS):
        path = GROUP_STATE_PATH.format(group=group)
        try:
            aligner = child(dut, "u_inst_align")
            handles.append(child(child(child(aligner, "g_grp", group), "u_grp"), "state_q"))
        except (AttributeError, IndexError, KeyError, TypeError) as error:
            raise LookupError(f"group state register {path} not found under {dut._name}: {error}") from None
    return handles


class GroupStateSampler:
    """Sample the state of every enabled group from the design's own state register.

    ARM lasts about a cycle, which register reads can miss, so each register
    is watched for value changes. A group's state is also sampled when its
    enable is accepted, because WAIT is entered before that with no change.
    """

    def __init__(self, dut, shadow):
        self.shadow = shadow
        self.handles = group_state_handles(dut)
        shadow.on_enable = self.sample

    def sample(self, group):
        if group not in self.shadow.enabled:
            return
        value = self.handles[group].value
        if value.is_resolvable:
            sample_group_state(GROUP_STATES[int(value)])

    async def watch(self, group):
        handle = self.handles[group]
        while True:
            await ValueChange(handle)
            self.sample(group)

    def start(self):
        return [cocotb.start_soon(self.watch(group)) for group in range(GROUPS)]


# EXPORT
def export_path():
    """The cover point file goes beside the results file of the run."""
    results = os.environ.get("COCOTB_RESULTS_FILE", "results.xml")
    return Path(results).resolve().with_name(EXPORT_NAME)


def export():
    coverage_db.export_to_yaml(str(export_path()))


# ATTACHMENT
class CoverPointMonitor(pyuvm.uvm_component):
    """Passive cover point collection on the top-level ports, for any environment of kpf_rx_framer."""

    def build_phase(self):
        self.sampler = PortSampler(cocotb.top)
        self.states = GroupStateSampler(cocotb.top, self.sampler.shadow)

    async def run_phase(self):
        self.states.start()
        await self.sampler.run()

    def report_phase(self):
        export()


def has_ports(dut):
    return all(hasattr(dut, name) for name in ("dec_mtag_o", "blk_valid_o", "psel_i", "preset_ni"))


def start(dut=None):
    """Start sampling in the running test and return its tasks, or none on a top without these ports.

    A top with the ports but without the group state registers raises, so
    that the run fails instead of leaving the state bins unsampled.
    """
    dut = cocotb.top if dut is None else dut
    if not has_ports(dut):
        return []
    sampler = PortSampler(dut)
    states = GroupStateSampler(dut, sampler.shadow)
    return states.start() + [cocotb.start_soon(sampler.run())]
