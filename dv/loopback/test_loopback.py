import logging
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Lock, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from kpf_env.apb import SIGNALS, ApbMonitor
from kpf_env.base_test import mixed_seed, run_seed
from kpf_env.decoder import DecoderFront
from kpf_env.regs import GroupStatus, LaneStatus, SlotStatus, address_of, grp_cfg
from kpf_env.report import ErrorLog
from kpf_env.signals import CLOCK_PERIOD_PS, read_packed, timebase
from kpf_model import format as fmt
from kpf_model.decoder import DecoderModel

LANES = 32
SLOTS = 8
OFFSET_BITS = 6
DELAY_BITS = 10
DRAIN_CYCLES = 256
RX_DEC_LATENCY_RESET = 16
REPLACEMENT = fmt.BLOCK_MASK

# Transmitter registers as (address, stride)
TX_REGISTERS = {
    "DRAINING": (0x01C, 0),
    "IRQ_STATUS": (0x020, 0),
    "GRP_CFG": (0x100, 16),
    "GRP_STATUS": (0x104, 16),
    "GRP_MISMATCH_CNT": (0x108, 16),
    "GRP_SLIP_CNT": (0x10C, 16),
    "SLOT_DIAG": (0x408, 32),
    "SLOT_OH_CNT": (0x410, 32),
    "SLOT_UNDERRUN_CNT": (0x414, 32),
}


def tx_address(name, index=0):
    address, stride = TX_REGISTERS[name]
    return address + stride * index


@dataclass
class Setup:
    index: int
    kind: int
    nphy: int
    base: int
    m: int
    gid: int
    diag: list = field(default_factory=list)  # SLOT_DIAG per member

    @property
    def k(self):
        return fmt.KINDS[self.kind].k

    @property
    def lanes_per_phy(self):
        return fmt.KINDS[self.kind].lanes

    @property
    def slots(self):
        return range(self.base, self.base + self.k * self.nphy)

    @property
    def blocks_per_frame(self):
        return fmt.blocks_per_frame(self.m)

    def phy_lanes(self, phy):
        home = self.base + phy * self.k
        return range(4 * home, 4 * home + self.lanes_per_phy)

    def register(self, enable=True):
        return grp_cfg(enable, self.kind, self.nphy, self.base, self.m, self.gid)

    def describe(self):
        name = fmt.KINDS[self.kind].name
        return f"group {self.index}: {self.nphy} x {name} at slice {self.base}, M {self.m}, GID 0x{self.gid:02x}"


# APB
class PrefixedPort:
    """One prefixed APB port of the testbench under the port names of a single block."""

    def __init__(self, dut, prefix):
        self.dut = dut
        self.prefix = prefix

    def __getattr__(self, name):
        if name == "clk_i":
            return self.dut.clk_i
        return getattr(self.dut, f"{self.prefix}_{name}")


class ApbPort:
    """cocotbext-apb master on one prefixed port, with the environment's transfer monitor."""

    def __init__(self, dut, prefix, errors):
        self.dut = dut
        self.name = prefix
        self.errors = errors
        self.lock = Lock()
        bus = Apb4Bus(dut, prefix, signals=SIGNALS, optional_signals={})
        # The master logs a banner at INFO while it is built.
        host_log = logging.getLogger("cocotb.apb_host")
        host_log.disabled = True
        self.master = ApbMaster(bus, dut.clk_i, timeout_max=2000)
        host_log.disabled = False
        self.master.log.setLevel(logging.WARNING)
        self.monitor = ApbMonitor(PrefixedPort(dut, prefix), errors)

    def start(self):
        cocotb.start_soon(self.monitor.run())

    async def transfer(self, address, value=None):
        """One transfer, a write when value is given. Returns (rdata, slverr)."""
        async with self.lock:
            count_before = len(self.monitor.transfers)
            if value is None:
                await self.master.read(address)
            else:
                await self.master.write(address, value)
            while len(self.monitor.transfers) <= count_before:
                await FallingEdge(self.dut.clk_i)
            done = self.monitor.transfers[count_before]
        return done.rdata, done.slverr

    async def read(self, address):
        rdata, slverr = await self.transfer(address)
        if slverr:
            self.errors(f"{self.name}: read of 0x{address:03x} completed with pslverr")
        return rdata

    async def write(self, address, value):
        _, slverr = await self.transfer(address, value)
        if slverr:
            self.errors(f"{self.name}: write of 0x{value:08x} to 0x{address:03x} completed with pslverr")
        return not slverr


# BLOCK SOURCE
class BlockSource:
    """Offer a random block on every slot in every cycle and keep the blocks the transmitter accepted."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.accepted = [[] for _ in range(SLOTS)]
        self.offered = [self.rng.getrandbits(fmt.BLOCK_BITS) for _ in range(SLOTS)]
        self.valid = (1 << SLOTS) - 1
        self.errors = ErrorLog()
        self.active = False

    def packed(self):
        return sum(block << (fmt.BLOCK_BITS * slot) for slot, block in enumerate(self.offered))

    async def run(self):
        dut = self.dut
        dut.blk_data_i.value = self.packed()
        dut.blk_valid_i.value = self.valid
        taken = 0
        while True:
            await FallingEdge(dut.clk_i)
            # blocks accepted at the last edge are replaced before the next
            if taken:
                for slot in range(SLOTS):
                    if taken >> slot & 1:
                        self.offered[slot] = self.rng.getrandbits(fmt.BLOCK_BITS)
                dut.blk_data_i.value = self.packed()
            ready, ready_x = read_packed(dut.blk_ready_o)
            if ready_x and self.active:
                self.errors(f"cycle {timebase().cycle()}: blk_ready_o unknown")
            taken = ready & self.valid
            for slot in range(SLOTS):
                if taken >> slot & 1:
                    self.accepted[slot].append(self.offered[slot])


# DECODER
class DecoderAnswer:
    """Answer the receiver's decoder port from the model's decoder."""

    def __init__(self, dut, latency, seed):
        self.dut = dut
        self.front = DecoderFront(DecoderModel(latency, random.Random(seed)))
        self.errors = ErrorLog()
        self.active = False

    async def run(self):
        dut = self.dut
        dut.dec_data_i.value = 0
        dut.dec_valid_i.value = 0
        dut.dec_uncorr_i.value = 0
        while True:
            await FallingEdge(dut.clk_i)
            valid, valid_x = read_packed(dut.dec_valid_o)
            if valid:
                data, _ = read_packed(dut.dec_data_o)
                mtag, mtag_x = read_packed(dut.dec_mtag_o)
                if mtag_x and self.active:
                    self.errors(f"cycle {timebase().cycle()}: dec_mtag_o unknown")
            else:
                data = mtag = 0
            if valid_x and self.active:
                self.errors(f"cycle {timebase().cycle()}: dec_valid_o unknown")
            data_in, valid_in, uncorr_in = self.front.step(data, valid, mtag)
            dut.dec_data_i.value = data_in
            dut.dec_valid_i.value = valid_in
            dut.dec_uncorr_i.value = uncorr_in


# BLOCK MONITOR
@dataclass
class Delivered:
    cycle: int
    sof: bool
    err: bool
    block: int


class BlockRecorder:
    """Record every block that leaves the receiver, per port."""

    def __init__(self, dut):
        self.dut = dut
        self.ports = [[] for _ in range(SLOTS)]
        self.errors = ErrorLog()
        self.irq_cycles = []
        self.active = False

    async def run(self):
        dut = self.dut
        clock = timebase()
        while True:
            await FallingEdge(dut.clk_i)
            if not self.active:
                continue
            irq, irq_x = read_packed(dut.rx_irq_o)
            tx_irq, tx_irq_x = read_packed(dut.tx_irq_o)
            if irq or tx_irq or irq_x or tx_irq_x:
                self.irq_cycles.append(clock.cycle())
            valid, valid_x = read_packed(dut.blk_valid_o)
            if valid_x:
                self.errors(f"cycle {clock.cycle()}: blk_valid_o unknown")
            if not valid:
                continue
            sof, sof_x = read_packed(dut.blk_sof_o)
            err, err_x = read_packed(dut.blk_err_o)
            data, _ = read_packed(dut.blk_data_o)
            if sof_x or err_x:
                self.errors(f"cycle {clock.cycle()}: blk_sof_o or blk_err_o unknown")
            for port in range(SLOTS):
                if valid >> port & 1:
                    block = data >> (fmt.BLOCK_BITS * port) & fmt.BLOCK_MASK
                    self.ports[port].append(Delivered(clock.cycle(), bool(sof >> port & 1),
                                                      bool(err >> port & 1), block))


# LOOPBACK
class Loopback:
    """Both blocks on one clock, with the lane connection, block source, decoder and monitors."""

    def __init__(self, dut, seed, log):
        self.dut = dut
        self.seed = mixed_seed(seed, run_seed())
        self.rng = random.Random(self.seed)
        self.log = log
        log.info(f"drawing from seed {self.seed}")
        self.checks = ErrorLog(keep=40)
        self.apb_errors = ErrorLog()
        self.tx = ApbPort(dut, "tx", self.apb_errors)
        self.rx = ApbPort(dut, "rx", self.apb_errors)
        self.source = BlockSource(dut, random.Random(self.rng.getrandbits(32)))
        self.recorder = BlockRecorder(dut)
        self.decoder = None
        self.setups = []
        self.offsets = [0] * LANES
        self.delays = [0] * LANES
        self.ready = (1 << LANES) - 1

    def check(self, condition, message):
        if not condition:
            self.checks(message)
        return condition

    def cycle(self):
        return timebase().cycle()

    # LANE CONNECTION
    def draw_lanes(self, setups, lane_skew=100, phy_skew=380):
        """Random bit offsets, lane skew inside each PHY and skew between the PHYs of a group."""
        for setup in setups:
            # one PHY of a bonded group leads by the whole skew and one trails
            phy_delays = [self.rng.randint(0, phy_skew) for _ in range(setup.nphy)]
            if setup.nphy > 1:
                leading, trailing = self.rng.sample(range(setup.nphy), 2)
                phy_delays[leading], phy_delays[trailing] = 0, phy_skew
            else:
                phy_delays = [0]
            for phy in range(setup.nphy):
                for lane in setup.phy_lanes(phy):
                    self.offsets[lane] = self.rng.randrange(fmt.WORD_BITS)
                    self.delays[lane] = phy_delays[phy] + self.rng.randint(0, lane_skew)
        for setup in setups:
            lanes = [lane for phy in range(setup.nphy) for lane in setup.phy_lanes(phy)]
            self.log.info(f"{setup.describe()}: offsets {[self.offsets[lane] for lane in lanes]}, "
                          f"delays {[self.delays[lane] for lane in lanes]}")

    def drive_lane_settings(self):
        self.dut.lane_offset_i.value = sum(value << (OFFSET_BITS * lane) for lane, value in enumerate(self.offsets))
        self.dut.lane_delay_i.value = sum(value << (DELAY_BITS * lane) for lane, value in enumerate(self.delays))

    # BRING-UP
    async def reset(self):
        dut = self.dut
        for name in ("tx_rst_ni", "tx_preset_ni", "rx_rst_ni", "rx_preset_ni"):
            getattr(dut, name).value = 0
        dut.lane_ready_i.value = self.ready
        self.drive_lane_settings()
        dut.blk_valid_i.value = 0
        dut.blk_data_i.value = 0
        dut.dec_data_i.value = 0
        dut.dec_valid_i.value = 0
        dut.dec_uncorr_i.value = 0
        # Both resets are low before the first clock edge, so neither block
        # sees an edge in an unknown state.
        dut.clk_i.value = 0
        await Timer(CLOCK_PERIOD_PS, "ps")
        Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        self.tx.start()
        self.rx.start()
        await ClockCycles(dut.clk_i, 8)
        for name in ("tx_rst_ni", "tx_preset_ni", "rx_rst_ni", "rx_preset_ni"):
            getattr(dut, name).value = 1
        await ClockCycles(dut.clk_i, 4)
        self.reset_done = self.cycle()

    async def wait_drained(self):
        for port, address in ((self.tx, tx_address("DRAINING")), (self.rx, address_of("DRAINING"))):
            start = self.cycle()
            while await port.read(address):
                if self.cycle() - start > DRAIN_CYCLES + 64:
                    raise AssertionError(f"{port.name}: DRAINING not clear after {DRAIN_CYCLES + 64} cycles")

    async def start(self, setups, dec_latency=None, tx_enable=True):
        """Reset both blocks, configure the groups on both sides and start the decoder and monitors."""
        self.setups = setups
        await self.reset()
        latency = RX_DEC_LATENCY_RESET if dec_latency is None else dec_latency
        self.decoder = DecoderAnswer(self.dut, latency, self.rng.getrandbits(32))
        cocotb.start_soon(self.decoder.run())
        cocotb.start_soon(self.source.run())
        cocotb.start_soon(self.recorder.run())
        self.decoder.active = self.source.active = self.recorder.active = True
        await self.wait_drained()
        if dec_latency is not None:
            await self.rx.write(address_of("DEC_LATENCY"), dec_latency)
        self.check(await self.rx.read(address_of("DEC_LATENCY")) == latency, "DEC_LATENCY does not read back")
        for setup in setups:
            await self.rx.write(address_of("GRP_CFG", setup.index), setup.register())
            for member, slot in enumerate(setup.slots):
                await self.tx.write(tx_address("SLOT_DIAG", slot), setup.diag[member])
        if tx_enable:
            await self.enable_tx(setups)

    async def enable_tx(self, setups):
        for setup in setups:
            await self.tx.write(tx_address("GRP_CFG", setup.index), setup.register())
            self.log.info(f"transmitter {setup.describe()} enabled in cycle {self.cycle()}")

    async def wait_running(self, bound):
        """Poll the receiver's GRP_STATUS until every group is in RUN."""
        start = self.cycle()
        pending = list(self.setups)
        while pending:
            if self.cycle() - start > bound:
                for setup in pending:
                    status = GroupStatus.decode(await self.rx.read(address_of("GRP_STATUS", setup.index)))
                    self.checks(f"receiver group {setup.index} not in RUN after {bound} cycles: {status}")
                return False
            for setup in list(pending):
                status = GroupStatus.decode(await self.rx.read(address_of("GRP_STATUS", setup.index)))
                if status.state == "RUN":
                    self.log.info(f"receiver group {setup.index} in RUN by cycle {self.cycle()}")
                    pending.remove(setup)
            await ClockCycles(self.dut.clk_i, 16)
        return True

    async def clear_bring_up_alarms(self):
        """Check that the bring-up raised nothing but LOF and LOM, then clear the receiver's interrupts."""
        status0 = await self.rx.read(address_of("IRQ_STATUS0"))
        status1 = await self.rx.read(address_of("IRQ_STATUS1"))
        status2 = await self.rx.read(address_of("IRQ_STATUS2"))
        self.check(status0 == 0, f"receiver IRQ_STATUS0 reads 0x{status0:08x} after the bring-up")
        self.check(status1 & 0xFFFF == 0, f"receiver IRQ_STATUS1 reads 0x{status1:08x} after the bring-up")
        self.check(status2 == 0, f"receiver IRQ_STATUS2 reads 0x{status2:08x} after the bring-up")
        # LOF and LOM are raised while the slots align after the enable
        for name in ("IRQ_STATUS0", "IRQ_STATUS1", "IRQ_STATUS2"):
            await self.rx.write(address_of(name), 0xFFFF_FFFF)

    async def wait_frames(self, frames, bound):
        """Wait until every member port has delivered the given frames from its first OH block."""
        start = self.cycle()
        while True:
            counts = [self.delivered_after_start(slot) for setup in self.setups for slot in setup.slots]
            needed = [frames * setup.blocks_per_frame for setup in self.setups for _ in setup.slots]
            if all(count >= need for count, need in zip(counts, needed)):
                return True
            if self.cycle() - start > bound:
                self.checks(f"ports delivered {counts} blocks, {needed} needed, within {bound} cycles")
                return False
            await ClockCycles(self.dut.clk_i, 64)

    def delivered_after_start(self, slot):
        blocks = self.recorder.ports[slot]
        first = next((index for index, item in enumerate(blocks) if item.sof), None)
        return 0 if first is None else len(blocks) - first

    # CHECKS
    def expected_block(self, setup, member, slot, frame, position):
        if position == 0:
            return fmt.oh_block(frame & 255, setup.gid, member, rsvd=setup.diag[member])
        index = frame * (setup.blocks_per_frame - 1) + position - 1
        accepted = self.source.accepted[slot]
        return accepted[index] if index < len(accepted) else None

    def compare_blocks(self):
        """Check every delivered block against the block the transmitter must have sent in its place."""
        for setup in self.setups:
            per_frame = setup.blocks_per_frame
            starts = {}
            for member, slot in enumerate(setup.slots):
                blocks = self.recorder.ports[slot]
                if not self.check(blocks, f"port {slot} delivered no block"):
                    continue
                first = blocks[0]
                self.check(first.sof, f"port {slot}: first block in cycle {first.cycle} is not an OH block")
                start_frame = fmt.field(first.block, fmt.MFAS_FIELD)
                starts[slot] = (first.cycle, start_frame)
                wrong = ErrorLog(keep=4)
                for number, item in enumerate(blocks):
                    frame, position = divmod(start_frame * per_frame + number, per_frame)
                    expected = self.expected_block(setup, member, slot, frame, position)
                    where = f"port {slot} cycle {item.cycle} frame {frame} block {position}"
                    if item.sof != (position == 0):
                        wrong(f"{where}: sof {int(item.sof)}")
                    if item.err:
                        wrong(f"{where}: blk_err_o set")
                    if position and item.block == REPLACEMENT:
                        wrong(f"{where}: the replacement block")
                    elif expected is None:
                        wrong(f"{where}: the transmitter had accepted only "
                              f"{len(self.source.accepted[slot])} blocks")
                    elif item.block != expected:
                        wrong(f"{where}: {self.describe_mismatch(setup, slot, item.block, expected, position)}")
                for message in wrong.messages:
                    self.checks(message)
                self.check(not wrong, f"port {slot}: {len(wrong)} of {len(blocks)} blocks differ from what the "
                                      f"transmitter sent")
            self.log.info(f"{setup.describe()}: first OH block per port (cycle, MFAS) {starts}")
            self.check(len({start for start in starts.values()}) <= 1,
                       f"group {setup.index}: member ports started differently {starts}")
            shortest = min(len(self.recorder.ports[slot]) for slot in setup.slots)
            cycles = [[item.cycle for item in self.recorder.ports[slot][:shortest]] for slot in setup.slots]
            self.check(all(series == cycles[0] for series in cycles),
                       f"group {setup.index}: member ports did not present their blocks in the same cycles")

    def describe_mismatch(self, setup, slot, seen, expected, position):
        if position == 0:
            fields = fmt.oh_fields(seen)
            return f"OH block {fields}, expected {fmt.oh_fields(expected)}"
        accepted = self.source.accepted[slot]
        if seen in accepted:
            return f"payload block is accepted block {accepted.index(seen)}, expected {accepted.index(expected)}"
        return f"payload block 0x{seen:065x}, expected 0x{expected:065x}"

    async def check_receiver(self):
        rx = self.rx
        for setup in self.setups:
            status = GroupStatus.decode(await rx.read(address_of("GRP_STATUS", setup.index)))
            homes = sum(1 << (setup.base + phy * setup.k) for phy in range(setup.nphy))
            self.check(status.state == "RUN" and status.all_locked and status.map_committed
                       and not status.map_error and not status.member_error
                       and status.phys_armed == homes and status.phys_released == homes,
                       f"receiver group {setup.index} status {status}, PHYs 0x{homes:02x} expected")
            for name in ("GRP_SKEW_CNT", "GRP_DEC_ERR_CNT"):
                value = await rx.read(address_of(name, setup.index))
                self.check(value == 0, f"receiver {name}[{setup.index}] reads {value}")
            for phy in range(setup.nphy):
                for number, lane in enumerate(setup.phy_lanes(phy)):
                    logical = phy * setup.lanes_per_phy + number
                    lane_status = LaneStatus.decode(await rx.read(address_of("LANE_STATUS", lane)))
                    self.check(lane_status.locked and lane_status.lane == logical,
                               f"receiver lane {lane}: {lane_status}, logical lane {logical} expected")
                    for name in ("LANE_BITERR_CNT", "LANE_LOSS_CNT"):
                        value = await rx.read(address_of(name, lane))
                        self.check(value == 0, f"receiver {name}[{lane}] reads {value}")
            for member, slot in enumerate(setup.slots):
                slot_status = SlotStatus.decode(await rx.read(address_of("SLOT_STATUS", slot)))
                self.check(slot_status.in_frame and slot_status.in_multiframe
                           and not slot_status.lof and not slot_status.lom,
                           f"receiver slot {slot}: {slot_status}")
                captured = await rx.read(address_of("SLOT_OH", slot))
                self.check(captured >> 31 & 1 and captured >> 8 & 0xFF == setup.gid
                           and captured >> 16 & 0xFF == member,
                           f"receiver slot {slot} captured OH 0x{captured:08x}, GID 0x{setup.gid:02x} and "
                           f"MID {member} expected")
                rsvd = await rx.read(address_of("SLOT_RSVD", slot))
                self.check(rsvd == setup.diag[member],
                           f"receiver slot {slot} SLOT_RSVD reads 0x{rsvd:08x}, "
                           f"SLOT_DIAG 0x{setup.diag[member]:08x} was sent")
                for name in ("SLOT_CRC_ERR_CNT", "PORT_ERR_BLK_CNT"):
                    value = await rx.read(address_of(name, slot))
                    self.check(value == 0, f"receiver {name}[{slot}] reads {value}")
        for name in ("IRQ_STATUS0", "IRQ_STATUS1", "IRQ_STATUS2"):
            value = await rx.read(address_of(name))
            self.check(value == 0, f"receiver {name} reads 0x{value:08x} at the end")

    async def check_transmitter(self):
        tx = self.tx
        for setup in self.setups:
            status = await tx.read(tx_address("GRP_STATUS", setup.index))
            self.check(status & 3 == 1, f"transmitter GRP_STATUS[{setup.index}] reads 0x{status:08x}, "
                                        f"running without slip expected")
            for name in ("GRP_MISMATCH_CNT", "GRP_SLIP_CNT"):
                value = await tx.read(tx_address(name, setup.index))
                self.check(value == 0, f"transmitter {name}[{setup.index}] reads {value}")
            for slot in setup.slots:
                underruns = await tx.read(tx_address("SLOT_UNDERRUN_CNT", slot))
                self.check(underruns == 0, f"transmitter SLOT_UNDERRUN_CNT[{slot}] reads {underruns}")
                oh_blocks = await tx.read(tx_address("SLOT_OH_CNT", slot))
                self.check(oh_blocks > 0, f"transmitter SLOT_OH_CNT[{slot}] reads 0")
        value = await tx.read(tx_address("IRQ_STATUS"))
        self.check(value == 0, f"transmitter IRQ_STATUS reads 0x{value:08x} at the end")

    def finish(self):
        for title, log in (("test", self.checks), ("APB", self.apb_errors), ("block source", self.source.errors),
                           ("decoder port", self.decoder.errors), ("block port", self.recorder.errors)):
            log.dump(self.log, title)
        self.check(not self.recorder.irq_cycles,
                   f"irq_o high with every enable clear, from cycle {self.recorder.irq_cycles[:1]}")
        failed = sum(len(log) for log in (self.checks, self.apb_errors, self.source.errors,
                                          self.decoder.errors, self.recorder.errors))
        assert not failed, f"{failed} failed checks"


def diag_values(rng, setup):
    setup.diag = [rng.getrandbits(32) for _ in setup.slots]
    return setup


async def run_groups(dut, seed, setups, frames=20, dec_latency=None, bound=12000):
    loop = Loopback(dut, seed, dut._log)
    for setup in setups:
        diag_values(loop.rng, setup)
        dut._log.info(setup.describe())
    loop.draw_lanes(setups)
    await loop.start(setups, dec_latency)
    if await loop.wait_running(bound):
        await loop.clear_bring_up_alarms()
        if await loop.wait_frames(frames, bound):
            await loop.check_receiver()
            await loop.check_transmitter()
            loop.compare_blocks()
    loop.finish()


# TESTS
@cocotb.test(timeout_time=120, timeout_unit="us")
async def bonded_4x200g(dut):
    await run_groups(dut, 3101, [Setup(index=0, kind=1, nphy=4, base=0, m=4, gid=0x5C)])


@cocotb.test(timeout_time=120, timeout_unit="us")
async def mixed_groups(dut):
    setups = [
        Setup(index=0, kind=2, nphy=1, base=0, m=4, gid=0x21),
        Setup(index=1, kind=1, nphy=1, base=4, m=4, gid=0x87),
        Setup(index=2, kind=0, nphy=2, base=6, m=4, gid=0xE3),
    ]
    await run_groups(dut, 3102, setups, dec_latency=37)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def staggered_phy_ready(dut):
    setup = Setup(index=3, kind=0, nphy=4, base=4, m=4, gid=0x4A)
    loop = Loopback(dut, 3103, dut._log)
    diag_values(loop.rng, setup)
    dut._log.info(setup.describe())
    loop.draw_lanes([setup], phy_skew=0)

    # every PHY of the group held not ready until its own rise
    phy_mask = [sum(1 << lane for lane in setup.phy_lanes(phy)) for phy in range(setup.nphy)]
    loop.ready = ((1 << LANES) - 1) & ~sum(phy_mask)
    await loop.start([setup], dec_latency=128)
    order = list(range(setup.nphy))
    loop.rng.shuffle(order)
    gaps = [loop.rng.randint(200, 600) for _ in order]
    await ClockCycles(dut.clk_i, 64)
    for step, (phy, gap) in enumerate(zip(order, gaps)):
        await ClockCycles(dut.clk_i, gap)
        if step == len(order) - 1:
            running = await loop.tx.read(tx_address("GRP_STATUS", setup.index))
            loop.check(running & 1 == 0, f"transmitter running in cycle {loop.cycle()} before the last PHY "
                                         f"was ready")
        await FallingEdge(dut.clk_i)
        loop.ready |= phy_mask[phy]
        dut.lane_ready_i.value = loop.ready
        dut._log.info(f"PHY {phy} ready from cycle {loop.cycle()}")

    if await loop.wait_running(12000):
        await loop.clear_bring_up_alarms()
        if await loop.wait_frames(20, 12000):
            await loop.check_receiver()
            await loop.check_transmitter()
            loop.compare_blocks()
    loop.finish()
