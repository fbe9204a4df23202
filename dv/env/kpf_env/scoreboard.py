from dataclasses import dataclass, field

import pyuvm
from cocotb.triggers import Event

from .monitors import PORTS, BLOCK_BITS, BlockCycle
from .report import ErrorLog

LATENCY_MAX = 64


def mfas_of(block):
    return block >> 32 & 0xFF


@dataclass
class ExpectedMember:
    """Blocks that one member of a group was sent with, in order."""

    data: list
    sof: list
    err_of: object = None            # position -> expected blk_err_o
    _index: dict = None

    def err_at(self, position):
        return bool(self.err_of(position)) if self.err_of is not None else False

    def positions_of(self, block):
        if self._index is None:
            self._index = {}
            for position, value in enumerate(self.data):
                self._index.setdefault(value, []).append(position)
        return self._index.get(block, [])

    def oh_positions(self, mfas):
        return [p for p, sof in enumerate(self.sof) if sof and mfas_of(self.data[p]) == mfas]


@dataclass
class GroupCheck:
    name: str
    ports: list                      # member j leaves on ports[j]
    expected: list                   # ExpectedMember per member
    target_blocks: int
    input_cycle: object = None       # (member, position) -> cycle of the block's last bit
    dec_latency: int = 0
    mask: int = 0
    started: bool = False
    start_cycle: int = None
    start_mfas: int = None
    position: list = field(default_factory=list)
    compared: list = field(default_factory=list)
    lost: int = 0
    duplicated: int = 0
    out_of_order: int = 0
    corrupt: int = 0
    flag_errors: int = 0
    latency_min: int = None
    latency_max: int = None
    latency_over: int = 0


class Scoreboard(pyuvm.uvm_subscriber):
    """Compare every block of every running group with the blocks its members were sent."""

    def build_phase(self):
        self.groups = []
        self.retired = []
        self.errors = ErrorLog(keep=40)
        self.done = Event()
        self.port_owner = [None] * PORTS
        self.stray_blocks = 0

    # GROUP BOOKKEEPING
    def add_group(self, name, ports, expected, target_blocks, input_cycle=None, dec_latency=0):
        group = GroupCheck(
            name=name,
            ports=list(ports),
            expected=expected,
            target_blocks=target_blocks,
            input_cycle=input_cycle,
            dec_latency=dec_latency,
        )
        group.mask = sum(1 << port for port in group.ports)
        group.position = [None] * len(group.ports)
        group.compared = [0] * len(group.ports)
        for port in group.ports:
            if self.port_owner[port] is not None:
                raise ValueError(f"port {port} is already checked for {self.port_owner[port].name}")
            self.port_owner[port] = group
        self.groups.append(group)
        self.done.clear()
        return group

    def remove_group(self, group):
        for port in group.ports:
            self.port_owner[port] = None
        self.groups.remove(group)
        self.retired.append(group)

    def all_done(self):
        return all(min(group.compared) >= group.target_blocks for group in self.groups)

    # PER CYCLE
    def write(self, sample: BlockCycle):
        valid = sample.valid
        for group in self.groups:
            present = valid & group.mask
            if present:
                self._group_cycle(group, sample, present)
                valid &= ~group.mask
        if valid:
            self.stray_blocks += valid.bit_count()
            ports = [port for port in range(PORTS) if valid >> port & 1]
            self.errors(f"cycle {sample.cycle}: block on port(s) {ports}, which belong to no running group")

    def _group_cycle(self, group, sample, present):
        cycle = sample.cycle
        if present != group.mask:
            missing = [port for port in group.ports if not present >> port & 1]
            self.errors(f"{group.name} cycle {cycle}: member ports {missing} have no block while the others do")
        if not group.started:
            if not sample.sof & present:
                self.errors(f"{group.name} cycle {cycle}: block before the first OH block")
                return
            self._start(group, sample, present)
            if not group.started:
                return
        for member, port in enumerate(group.ports):
            if present >> port & 1:
                self._compare(group, member, sample, port)
        if self.all_done():
            self.done.set()

    def _start(self, group, sample, present):
        cycle = sample.cycle
        group.start_cycle = cycle
        group.started = True
        mfas_seen = set()
        for member, port in enumerate(group.ports):
            block = sample.block(port)
            if not (present >> port & 1 and sample.sof >> port & 1):
                self.errors(f"{group.name} cycle {cycle}: port {port} does not start with the other members")
                continue
            mfas_seen.add(mfas_of(block))
            expected = group.expected[member]
            positions = expected.positions_of(block)
            positions = [p for p in positions if expected.sof[p]]
            if not positions:
                positions = expected.oh_positions(mfas_of(block))
                self.errors(
                    f"{group.name} cycle {cycle}: port {port} starts with OH block "
                    f"0x{block:065x}, which member {member} was never sent"
                )
                group.corrupt += 1
                if not positions:
                    continue
                group.position[member] = positions[0] + 1
                continue
            group.position[member] = positions[0]
        if len(mfas_seen) > 1:
            self.errors(f"{group.name} cycle {cycle}: members start at different MFAS {sorted(mfas_seen)}")
        group.start_mfas = min(mfas_seen) if mfas_seen else None

    def _compare(self, group, member, sample, port):
        position = group.position[member]
        if position is None:
            return
        expected = group.expected[member]
        block = sample.block(port)
        sof = bool(sample.sof >> port & 1)
        err = bool(sample.err >> port & 1)
        cycle = sample.cycle
        if position < len(expected.data) and block == expected.data[position]:
            self._accept(group, member, position, sof, err, cycle, port)
            group.position[member] = position + 1
            return
        if position >= len(expected.data):
            self.errors(f"{group.name} cycle {cycle}: port {port} leaves more blocks than member {member} was sent")
            group.position[member] = None
            return
        candidates = expected.positions_of(block)
        later = [p for p in candidates if p > position]
        earlier = [p for p in candidates if p < position]
        if later:
            found = later[0]
            group.lost += found - position
            self.errors(
                f"{group.name} cycle {cycle}: port {port} lost {found - position} block(s) "
                f"of member {member} from position {position}"
            )
            self._accept(group, member, found, sof, err, cycle, port)
            group.position[member] = found + 1
        elif earlier:
            found = earlier[-1]
            if found == position - 1:
                group.duplicated += 1
                kind = "duplicated"
            else:
                group.out_of_order += 1
                kind = "out of order"
            self.errors(
                f"{group.name} cycle {cycle}: port {port} block of position {found} is {kind}, "
                f"position {position} of member {member} was expected"
            )
        else:
            group.corrupt += 1
            flipped = (block ^ expected.data[position]).bit_count()
            self.errors(
                f"{group.name} cycle {cycle}: port {port} corrupt block at position {position} "
                f"of member {member}, {flipped} of {BLOCK_BITS} bits differ"
            )
            group.position[member] = position + 1
            group.compared[member] += 1

    def _accept(self, group, member, position, sof, err, cycle, port):
        expected = group.expected[member]
        if sof != bool(expected.sof[position]) or err != expected.err_at(position):
            group.flag_errors += 1
            self.errors(
                f"{group.name} cycle {cycle}: port {port} position {position} has sof {int(sof)} err {int(err)}, "
                f"expected sof {int(bool(expected.sof[position]))} err {int(expected.err_at(position))}"
            )
        group.compared[member] += 1
        if group.input_cycle is not None:
            source = group.input_cycle(member, position)
            if source is not None:
                latency = cycle - source - group.dec_latency
                if group.latency_max is None or latency > group.latency_max:
                    group.latency_max = latency
                if group.latency_min is None or latency < group.latency_min:
                    group.latency_min = latency
                if latency > LATENCY_MAX:
                    group.latency_over += 1
                    if group.latency_over == 1:
                        self.errors(
                            f"{group.name} cycle {cycle}: port {port} position {position} "
                            f"left with latency {latency} cycles"
                        )

    # END OF TEST
    def summary(self, group):
        return (
            f"{group.name}: started at cycle {group.start_cycle} MFAS {group.start_mfas}, "
            f"compared {group.compared}, lost {group.lost}, duplicated {group.duplicated}, "
            f"out of order {group.out_of_order}, corrupt {group.corrupt}, flag errors {group.flag_errors}, "
            f"latency {group.latency_min}..{group.latency_max}"
        )

    def check_phase(self):
        for group in self.retired + self.groups:
            self.logger.info(self.summary(group))
            if not group.started:
                self.errors(f"{group.name}: no OH block ever left the member ports")
            elif min(group.compared) < group.target_blocks:
                self.errors(
                    f"{group.name}: only {min(group.compared)} of {group.target_blocks} blocks compared per member"
                )
            if group.latency_over:
                self.errors(f"{group.name}: {group.latency_over} blocks exceeded {LATENCY_MAX} cycles of latency")
        self.errors.dump(self.logger, "scoreboard")
        assert not self.errors, f"{len(self.errors)} scoreboard errors"
