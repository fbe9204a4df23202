from dataclasses import dataclass, field

import pyuvm
from cocotb.triggers import Event

from .monitors import BLOCK_BITS, BlockCycle, PORTS
from .report import ErrorLog
from .scoreboard import LATENCY_MAX, mfas_of

# A group that shows no block for this long has stopped, and its next block
# must open a new run with an OH block on every member port. Blocks of a
# running group are never more than a few cycles apart.
STOP_GAP = 100


@dataclass
class Run:
    start_cycle: int
    start_frame: int
    start_mfas: int
    first: list                      # first position per member
    next: list                       # next expected position per member
    compared: list
    last_cycle: int
    end_cycle: int = None


@dataclass
class GroupWatch:
    name: str
    ports: list                      # member j leaves on ports[j]
    streams: list                    # MemberStream per member
    input_cycle: object = None       # (member, position) -> cycle of the block's last bit
    dec_latency: int = 0
    require_output: bool = True
    mask: int = 0
    runs: list = field(default_factory=list)
    running: bool = False
    lost: int = 0
    duplicated: int = 0
    out_of_order: int = 0
    corrupt: int = 0
    flag_errors: int = 0
    split_cycles: int = 0
    errored_blocks: int = 0
    wraps: list = field(default_factory=list)
    latency_min: int = None
    latency_max: int = None
    latency_over: int = 0
    last_exact: list = field(default_factory=list)

    @property
    def run(self):
        return self.runs[-1] if self.runs else None

    def compared(self):
        """Blocks compared per member in the current run."""
        return min(self.run.compared) if self.runs else 0

    def clean(self):
        return not (self.lost or self.duplicated or self.out_of_order or self.corrupt
                    or self.flag_errors or self.split_cycles or self.latency_over)


class InstScoreboard(pyuvm.uvm_subscriber):
    """Compare the blocks of every watched group run by run.

    A group may stop and align again. Each run must start with an OH block
    of one frame on every member port, continue block for block, and start
    after the blocks of the run before it.
    """

    def build_phase(self):
        self.groups = []
        self.retired = []
        self.errors = ErrorLog(keep=40)
        self.done = Event()
        self.port_owner = [None] * PORTS
        self.stray_blocks = 0

    # GROUP BOOKKEEPING
    def add_group(self, name, ports, streams, input_cycle=None, dec_latency=0, require_output=True):
        watch = GroupWatch(name=name, ports=list(ports), streams=list(streams), input_cycle=input_cycle,
                           dec_latency=dec_latency, require_output=require_output)
        watch.mask = sum(1 << port for port in watch.ports)
        watch.wraps = [0] * len(watch.ports)
        watch.last_exact = [None] * len(watch.ports)
        for port in watch.ports:
            if self.port_owner[port] is not None:
                raise ValueError(f"port {port} is already watched for {self.port_owner[port].name}")
            self.port_owner[port] = watch
        self.groups.append(watch)
        return watch

    def remove_group(self, watch):
        for port in watch.ports:
            self.port_owner[port] = None
        self.groups.remove(watch)
        self.retired.append(watch)

    # PER CYCLE
    def write(self, sample: BlockCycle):
        valid = sample.valid
        for watch in self.groups:
            present = valid & watch.mask
            if present:
                self._cycle(watch, sample, present)
                valid &= ~watch.mask
        if valid:
            self.stray_blocks += valid.bit_count()
            ports = [port for port in range(PORTS) if valid >> port & 1]
            self.errors(f"cycle {sample.cycle}: block on port(s) {ports}, which belong to no watched group")

    def _cycle(self, watch, sample, present):
        cycle = sample.cycle
        if watch.running and cycle - watch.run.last_cycle > STOP_GAP:
            watch.running = False
            watch.run.end_cycle = watch.run.last_cycle
        if present != watch.mask:
            watch.split_cycles += 1
            missing = [port for port in watch.ports if not present >> port & 1]
            self.errors(f"{watch.name} cycle {cycle}: member ports {missing} have no block while the others do")
        if not watch.running and not self._start(watch, sample, present):
            return
        watch.run.last_cycle = cycle
        for member, port in enumerate(watch.ports):
            if present >> port & 1:
                self._compare(watch, member, sample, port)

    def _start(self, watch, sample, present):
        cycle = sample.cycle
        previous = watch.run
        frames = set()
        firsts = []
        mfas_seen = set()
        for member, port in enumerate(watch.ports):
            block = sample.block(port)
            stream = watch.streams[member]
            if not (present >> port & 1 and sample.sof >> port & 1):
                self.errors(f"{watch.name} cycle {cycle}: port {port} does not start with an OH block")
                firsts.append(None)
                continue
            mfas_seen.add(mfas_of(block))
            candidates = stream.oh_frames(block)
            if previous is not None and previous.next[member] is not None:
                candidates = [f for f in candidates if f * stream.blocks_per_frame >= previous.next[member]]
            if not candidates:
                watch.corrupt += 1
                self.errors(f"{watch.name} cycle {cycle}: port {port} starts with OH block 0x{block:065x}, "
                            f"which member {member} was not sent after its last run")
                firsts.append(None)
                continue
            frames.add(candidates[0])
            firsts.append(candidates[0])
        if len(mfas_seen) > 1 or len(frames) > 1:
            self.errors(f"{watch.name} cycle {cycle}: members start at different MFAS {sorted(mfas_seen)}")
        if not frames:
            return False
        frame = min(frames)
        positions = [None if f is None else f * watch.streams[m].blocks_per_frame for m, f in enumerate(firsts)]
        watch.runs.append(Run(start_cycle=cycle, start_frame=frame, start_mfas=min(mfas_seen), first=list(positions),
                              next=list(positions), compared=[0] * len(watch.ports), last_cycle=cycle))
        watch.last_exact = [None] * len(watch.ports)
        watch.running = True
        return True

    def _compare(self, watch, member, sample, port):
        run = watch.run
        position = run.next[member]
        if position is None:
            return
        stream = watch.streams[member]
        block = sample.block(port)
        cycle = sample.cycle
        if position >= len(stream):
            self.errors(f"{watch.name} cycle {cycle}: port {port} leaves more blocks than member {member} was sent")
            run.next[member] = None
            return
        if stream.matches(position, block):
            self._accept(watch, member, position, sample, port)
            return
        found = stream.find(block, position)
        if found is not None and found > position:
            watch.lost += found - position
            self.errors(f"{watch.name} cycle {cycle}: port {port} lost {found - position} block(s) "
                        f"of member {member} from position {position}")
            self._accept(watch, member, found, sample, port)
        elif found is not None:
            if found == position - 1:
                watch.duplicated += 1
                kind = "duplicated"
            else:
                watch.out_of_order += 1
                kind = "out of order"
            self.errors(f"{watch.name} cycle {cycle}: port {port} block of position {found} is {kind}, "
                        f"position {position} of member {member} was expected")
        else:
            watch.corrupt += 1
            expected = stream.block(position)
            flipped = ((block ^ expected) & ~stream.mask(position)).bit_count()
            self.errors(f"{watch.name} cycle {cycle}: port {port} corrupt block at position {position} "
                        f"of member {member}, {flipped} of {BLOCK_BITS} bits differ")
            run.next[member] = position + 1
            run.compared[member] += 1
            watch.last_exact[member] = None

    def _accept(self, watch, member, position, sample, port):
        run = watch.run
        stream = watch.streams[member]
        cycle = sample.cycle
        sof = bool(sample.sof >> port & 1)
        err = bool(sample.err >> port & 1)
        want_sof, want_err = stream.flags(position)
        if sof != want_sof or err != want_err:
            watch.flag_errors += 1
            self.errors(f"{watch.name} cycle {cycle}: port {port} position {position} has sof {int(sof)} "
                        f"err {int(err)}, expected sof {int(want_sof)} err {int(want_err)}")
        watch.errored_blocks += err
        if position % stream.blocks_per_frame == 0 and watch.last_exact[member] == position - 1:
            watch.wraps[member] += 1
        watch.last_exact[member] = position
        run.next[member] = position + 1
        run.compared[member] += 1
        if watch.input_cycle is None:
            return
        source = watch.input_cycle(member, position)
        if source is None:
            return
        latency = cycle - source - watch.dec_latency
        watch.latency_min = latency if watch.latency_min is None else min(watch.latency_min, latency)
        watch.latency_max = latency if watch.latency_max is None else max(watch.latency_max, latency)
        if latency > LATENCY_MAX:
            watch.latency_over += 1
            if watch.latency_over == 1:
                self.errors(f"{watch.name} cycle {cycle}: port {port} position {position} "
                            f"left with latency {latency} cycles")

    # END OF TEST
    def summary(self, watch):
        runs = "; ".join(
            f"cycle {run.start_cycle} frame {run.start_frame} MFAS {run.start_mfas} compared {min(run.compared)}"
            for run in watch.runs) or "none"
        return (f"{watch.name}: runs [{runs}], lost {watch.lost}, duplicated {watch.duplicated}, "
                f"out of order {watch.out_of_order}, corrupt {watch.corrupt}, flag errors {watch.flag_errors}, "
                f"split cycles {watch.split_cycles}, errored blocks {watch.errored_blocks}, "
                f"frame wraps {min(watch.wraps) if watch.wraps else 0}, "
                f"latency {watch.latency_min}..{watch.latency_max}")

    def check_phase(self):
        for watch in self.retired + self.groups:
            self.logger.info(self.summary(watch))
            if watch.require_output and not watch.runs:
                self.errors(f"{watch.name}: no OH block ever left the member ports")
            if watch.latency_over:
                self.errors(f"{watch.name}: {watch.latency_over} blocks exceeded {LATENCY_MAX} cycles of latency")
        self.errors.dump(self.logger, "scoreboard")
        assert not self.errors, f"{len(self.errors)} scoreboard errors"
