import random
from collections import defaultdict
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from kpf_env.base_test import mixed_seed, run_seed
from kpf_env.regs import address_of as rx_address
from kpf_env.regs import grp_cfg as rx_grp_cfg
from kpf_env.report import ErrorLog
from kpf_env.signals import CLOCK_PERIOD_PS, read_packed, timebase
from kpf_model import format as fmt
from kpf_model.line import LineDriver, group_plans
from kpf_model.odm_mapping import Channel, Mapper, ServerGroup
from kpf_model.odm_predict import RUN, OdmModel, unpack_blocks
from kpf_model.odm_regs import IRQ_LOJ, IRQ_MSIM, address_of, group_config_word, map_word
from kpf_model.pcd_regs import IDLE_BUS, ApbInputs
from kpf_model.tx import GroupConfig, TxGroup
from kpf_odm_env.lockstep import OutputMonitor, describe_event, describe_word
from test_loopback import ApbPort, DecoderAnswer

PORTS = 8
FRAMES = 16
DRAIN_BOUND = 512
RX_STATES = ("WAIT", "ARM", "FILL", "RUN")
SETTLE_EDGES = 3                 # both resets sampled low this often before outputs are compared
RESETS = ("rx_rst_ni", "rx_preset_ni", "odm_rst_ni", "odm_preset_ni")
ODM_APB = ("odm_psel_i", "odm_penable_i", "odm_pwrite_i", "odm_paddr_i", "odm_pwdata_i", "odm_pstrb_i")


# LINE
class MappedLine:
    """One bonded group of the transmitter model whose instances carry GMP-mapped channels.

    The instance blocks come from the mapper's server group, frame by frame,
    and the lanes are striped from them by the transmitter model. Without a
    mapper the OH blocks keep a zero client overhead and the payload stays
    random.
    """

    def __init__(self, kind, nphy, base, m, gid, frames, rng, channels=None, max_delay=40):
        self.cfg = GroupConfig(0, kind, nphy, base, m, gid)
        self.start_mfas = rng.randrange(256)
        self.tx = TxGroup(self.cfg, rng, start_mfas=self.start_mfas).generate(frames)
        self.frames = frames
        self.placed = defaultdict(list)  # channel -> [(frame, position, member, block)] in mapping order
        self.mapper = None
        if channels is not None:
            self.mapper = Mapper(m, self.cfg.instances, channels)
            self.fill(ServerGroup(self.mapper, base, gid=gid, mfas=self.start_mfas))
        plans = group_plans(self.tx, rng, shuffle=True, max_offset=59, max_delay=max_delay,
                            seed=rng.getrandbits(16))
        self.line = LineDriver(plans)
        self.cycles = max(len(source.words) for source in self.line.sources.values())

    def fill(self, server):
        per_frame = fmt.blocks_per_frame(self.cfg.m)
        for frame in range(self.frames):
            for position in range(per_frame):
                beat = server.step(frame * per_frame + position)
                for member, block in enumerate(beat.data):
                    instance = self.tx.instance_of(member)
                    self.tx.payload[instance][frame][position] = list(block.to_bytes(33, "little"))
                    if beat.tags[member] is not None:
                        self.placed[beat.tags[member]].append((frame, position, member, block))

    def mfas(self, frame):
        return self.tx.mfas(frame)

    def frame_of_mfas(self, mfas):
        return (mfas - self.start_mfas) % 256

    def sent(self, member, frame, position):
        return self.tx.block(self.tx.instance_of(member), frame, position)


# DEMAPPER LOCK STEP
class DemapperPorts:
    """The demapper's outputs under the names of its own top, for the shared output monitor."""

    def __init__(self, dut):
        self.dut = dut

    def __getattr__(self, name):
        return getattr(self.dut, "odm_irq_o" if name == "irq_o" else name)


class DemapperLockStep:
    """Feeds the predictor the receiver's block port as sampled and compares every demapper output at every edge."""

    def __init__(self, dut):
        self.dut = dut
        self.model = OdmModel(PORTS)
        self.monitor = OutputMonitor(DemapperPorts(dut), PORTS)
        self.errors = ErrorLog(keep=40)
        self.listed = {}
        self.levels = dict.fromkeys(RESETS, 0)
        self.changes = {}                # name -> level, driven at the next falling edge
        self.taken = [[] for _ in range(PORTS)]  # (edge, sof, err, data) of every block presented
        self.reset_edges = []            # (name, level, first edge to sample it)
        self.irq_edges = []
        self.compare_from = timebase().cycle() + 1 + SETTLE_EDGES
        self.cycles = self.words_compared = self.events_compared = self.reads_compared = 0
        self.mismatch_cycles = 0

    def set_reset(self, name, level):
        self.changes[name] = level

    def sample_blocks(self, edge):
        dut = self.dut
        valid, valid_x = read_packed(dut.blk_valid_o)
        sof = err = packed = 0
        if valid_x:
            self.error("unknown", f"edge {edge}: blk_valid_o holds unknown bits")
        if valid:
            sof = read_packed(dut.blk_sof_o)[0]
            err = read_packed(dut.blk_err_o)[0]
            packed = read_packed(dut.blk_data_o)[0]
        blocks = unpack_blocks(valid, sof, err, packed, PORTS)
        for port, block in enumerate(blocks):
            if block.valid:
                self.taken[port].append((edge, block.sof, block.err, block.data))
        return blocks

    def step_model(self, blocks, apb, ready):
        bus = ApbInputs(*apb, ready) if apb[0] else IDLE_BUS
        output = self.model.step(apb=bus, rst_n=self.levels["odm_rst_ni"], preset_n=self.levels["odm_preset_ni"],
                                 blocks=blocks)
        words = {lane: (word.chan, word.data, word.err) for lane, word in enumerate(output.words) if word.valid}
        events = {lane: (event.chan, event.cm, event.d, event.status)
                  for lane, event in enumerate(output.events) if event.valid}
        return output, words, events

    async def run(self):
        dut = self.dut
        clock = timebase()
        await FallingEdge(dut.clk_i)
        while True:
            edge = clock.cycle()
            for name, level in self.changes.items():
                getattr(dut, name).value = level
                self.levels[name] = level
                self.reset_edges.append((name, level, edge))
            self.changes = {}
            seen = self.monitor.sample(edge)
            if seen.irq:
                self.irq_edges.append(edge)
            apb = [read_packed(getattr(dut, name))[0] for name in ODM_APB]
            ready, ready_x = read_packed(dut.odm_pready_o)
            prediction = self.step_model(self.sample_blocks(edge), apb, ready)
            if edge >= self.compare_from:
                if seen.unknown:
                    self.error("unknown", f"edge {edge}: unknown bits on {', '.join(seen.unknown)}")
                self.compare(edge, seen, prediction, apb, ready, ready_x)
            self.cycles += 1
            await FallingEdge(dut.clk_i)

    def compare(self, edge, seen, prediction, apb, ready, ready_x):
        expected, words, events = prediction
        wrong = []
        for kind, got, want, describe in (("word", seen.words, words, describe_word),
                                          ("event", seen.events, events, describe_event)):
            if got == want:
                if kind == "word":
                    self.words_compared += len(got)
                else:
                    self.events_compared += len(got)
                continue
            for lane in sorted(set(got) | set(want)):
                if got.get(lane) != want.get(lane):
                    wrong.append((kind, f"{kind} lane {lane}: {describe(got.get(lane))}, "
                                        f"expected {describe(want.get(lane))}"))
        if seen.irq != expected.irq:
            wrong.append(("irq", f"odm_irq_o {seen.irq}, expected {expected.irq}"))
        psel, penable, pwrite, paddr = apb[:4]
        if psel and penable:
            what = f"{'write' if pwrite else 'read'} of 0x{paddr:03x}"
            unchecked = expected.apb_unchecked
            if ready_x or ("pready" not in unchecked and ready != expected.pready):
                wrong.append(("apb", f"{what}: odm_pready_o {ready}, expected {expected.pready}"))
            elif ready:
                slverr, slverr_x = read_packed(self.dut.odm_pslverr_o)
                prdata, prdata_x = read_packed(self.dut.odm_prdata_o)
                if slverr_x or ("pslverr" not in unchecked and slverr != expected.pslverr):
                    wrong.append(("apb", f"{what}: odm_pslverr_o {slverr}, expected {expected.pslverr}"))
                if prdata_x or ("prdata" not in unchecked and prdata != expected.prdata):
                    wrong.append(("apb", f"{what}: odm_prdata_o 0x{prdata:08x}, expected 0x{expected.prdata:08x}"))
                self.reads_compared += int(not pwrite and "prdata" not in unchecked)
        if wrong:
            self.mismatch_cycles += 1
            for kind, message in wrong:
                self.error(kind, f"edge {edge}: {message}")

    def error(self, kind, message, limit=10):
        listed = self.listed.get(kind, 0)
        self.listed[kind] = listed + 1
        if listed < limit:
            self.errors(message)
        else:
            self.errors.count += 1

    def summary(self):
        return (f"{self.cycles} cycles compared, {self.words_compared} words and {self.events_compared} events "
                f"matched, {self.reads_compared} APB reads compared, {self.mismatch_cycles} cycles with mismatches")


# BENCH
class RxOdmBench:
    """The receiver and the demapper on one clock, with the lanes, the decoder and the lock step."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = mixed_seed(seed, run_seed())
        self.rng = random.Random(self.seed)
        self.log = dut._log
        self.log.info(f"drawing from seed {self.seed}")
        self.checks = ErrorLog(keep=40)
        self.apb_errors = ErrorLog()
        self.rx = ApbPort(dut, "rx", self.apb_errors)
        self.odm = ApbPort(dut, "odm", self.apb_errors)
        self.lockstep = None
        self.decoder = None
        self.line = None

    def check(self, condition, message):
        if not condition:
            self.checks(message)
        return condition

    def cycle(self):
        return timebase().cycle()

    async def start(self):
        dut = self.dut
        for name in RESETS:
            getattr(dut, name).value = 0
        for name in ("lane_data_i", "lane_valid_i", "dec_data_i", "dec_valid_i", "dec_uncorr_i"):
            getattr(dut, name).value = 0
        dut.clk_i.value = 0
        await Timer(CLOCK_PERIOD_PS, "ps")
        Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        self.rx.start()
        self.odm.start()
        self.lockstep = DemapperLockStep(dut)
        cocotb.start_soon(self.lockstep.run())
        self.decoder = DecoderAnswer(dut, 16, self.rng.getrandbits(32))
        cocotb.start_soon(self.decoder.run())
        self.decoder.active = True
        await ClockCycles(dut.clk_i, 8)
        for name in RESETS:
            self.lockstep.set_reset(name, 1)
        await ClockCycles(dut.clk_i, 6)

    # DEMAPPER SET-UP
    async def provision(self, group, base, nport, m, channels):
        odm = self.odm
        await odm.write(address_of("IRQ_ENABLE"), IRQ_LOJ | IRQ_MSIM)
        for channel in channels:
            for q, s in channel.slots:
                await odm.write(address_of("MAP", 16 * (base + q) + s), map_word(channel.number))
        await odm.write(address_of("GRP_CFG", group), group_config_word(0, base, nport, m))
        await odm.write(address_of("GRP_COMMIT", group), 1)
        for _ in range(40):
            if not await odm.read(address_of("GRP_COMMIT", group)) & 1:
                break
        else:
            self.checks(f"the commit of group {group} did not apply")
        await odm.write(address_of("GRP_CFG", group), group_config_word(1, base, nport, m))

    # LANES
    async def drive_lanes(self, line):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        for data, valid in line.line.cycle_values(line.cycles + 8):
            dut.lane_data_i.value = data
            dut.lane_valid_i.value = valid
            await FallingEdge(dut.clk_i)
        dut.lane_data_i.value = 0
        dut.lane_valid_i.value = 0

    async def run_line(self, line):
        """Enable the receiver's group, send the whole line and wait until the last block has left."""
        cfg = line.cfg
        self.line = line
        start = self.cycle()
        while await self.rx.read(rx_address("DRAINING")):
            if self.cycle() - start > DRAIN_BOUND:
                self.checks(f"the receiver still drains {DRAIN_BOUND} cycles after the reset")
                break
        await self.rx.write(rx_address("GRP_CFG", cfg.index),
                            rx_grp_cfg(1, cfg.kind, cfg.nphy, cfg.base, cfg.m, cfg.gid))
        self.log.info(f"{cfg.instances} instances at M {cfg.m} from slice {cfg.base}, first MFAS "
                      f"{line.start_mfas}, {line.frames} frames over {line.cycles} cycles")
        lanes = cocotb.start_soon(self.drive_lanes(line))
        state = None
        while not lanes.done():
            status = await self.rx.read(rx_address("GRP_STATUS", cfg.index))
            if status & 3 != state:
                state = status & 3
                self.log.info(f"receiver group {cfg.index} in state {RX_STATES[state]} (0x{status:08x}) "
                              f"by cycle {self.cycle()}")
            await ClockCycles(self.dut.clk_i, 256)
        await lanes
        await ClockCycles(self.dut.clk_i, 200)

    # RESULTS
    def delivered(self, member):
        """(frame, position, block) of every block the receiver presented on the member's port."""
        blocks = self.lockstep.taken[self.line.cfg.base + member]
        if not blocks:
            return []
        _, sof, _, data = blocks[0]
        self.check(sof, f"member {member}: the first block presented is not an OH block")
        first = self.line.frame_of_mfas(fmt.field(data, fmt.MFAS_FIELD))
        per_frame = fmt.blocks_per_frame(self.line.cfg.m)
        return [(*divmod(first * per_frame + number, per_frame), item[3]) for number, item in enumerate(blocks)]

    def check_receiver(self):
        """Every block presented is the block sent in its place, errors and sof as the line format gives."""
        line = self.line
        starts = []
        for member in range(line.cfg.instances):
            delivered = self.delivered(member)
            self.check(delivered, f"member {member}: the receiver presented no block")
            bad = [(frame, position) for frame, position, block in delivered
                   if block != line.sent(member, frame, position)]
            self.check(not bad, f"member {member}: {len(bad)} blocks differ from those sent, first at "
                                f"(frame, position) {bad[:3]}")
            flagged = [item for item in self.lockstep.taken[line.cfg.base + member] if item[2]]
            self.check(not flagged, f"member {member}: {len(flagged)} blocks came with blk_err_o")
            starts.append(delivered[0][0] if delivered else None)
        self.check(len(set(starts)) == 1, f"members started at different frames {starts}")
        return starts[0]

    def run_start_frame(self, first):
        """Frame of the first RUN multiframe start: the second frame with t = 0 from the first frame presented."""
        if first is None:
            return None
        hunt_end = next(frame for frame in range(first, first + FRAMES) if self.line.mfas(frame) % FRAMES == 0)
        return hunt_end + FRAMES

    def expected_words(self, channel, run_start):
        """The mapper's client blocks of the channel from the first RUN multiframe on, as far as presented."""
        presented = [len(self.delivered(member)) for member in range(self.line.cfg.instances)]
        first = self.delivered(0)[0][0] if presented[0] else 0
        per_frame = fmt.blocks_per_frame(self.line.cfg.m)
        expected = []
        for frame, position, member, block in self.line.placed[channel]:
            if frame < run_start:
                continue
            if (frame - first) * per_frame + position >= presented[member]:
                break
            expected.append((member, block))
        return expected

    def check_end_to_end(self, channels, run_start):
        monitor = self.lockstep.monitor
        base = self.line.cfg.base
        for channel in channels:
            expected = self.expected_words(channel.number, run_start)
            seen = [(word.lane - base, word.data) for word in monitor.by_channel[channel.number]]
            self.check(expected, f"channel {channel.number}: the mapper placed no client block after the first "
                                 f"RUN multiframe start")
            self.check(seen == expected,
                       f"channel {channel.number}: {len(seen)} words seen, {len(expected)} client blocks expected, "
                       f"first difference at word {first_difference(seen, expected)}")
            errored = [word.edge for word in monitor.by_channel[channel.number] if word.err]
            self.check(not errored, f"channel {channel.number}: words with word_err_o at edges {errored[:4]}")
            self.log.info(f"channel {channel.number} on slots {channel.slots}: {len(seen)} words, "
                          f"{len(expected)} client blocks mapped from frame {run_start} on")

    def finish(self):
        lockstep = self.lockstep
        self.log.info(f"demapper lock step: {lockstep.summary()}")
        if lockstep.reset_edges[len(RESETS):]:
            self.log.info(f"reset changes (input, level, first edge sampling it): {lockstep.reset_edges[len(RESETS):]}")
        lockstep.errors.dump(self.log, "demapper lock step")
        self.apb_errors.dump(self.log, "APB")
        self.decoder.errors.dump(self.log, "decoder port")
        self.checks.dump(self.log, "test checks")
        assert not (lockstep.errors or self.apb_errors or self.decoder.errors or self.checks), (
            f"{len(lockstep.errors)} lock step errors, {len(self.apb_errors)} APB errors, "
            f"{len(self.decoder.errors)} decoder port errors, {len(self.checks)} failed checks")


def first_difference(seen, expected):
    for number, (a, b) in enumerate(zip(seen, expected)):
        if a != b:
            return number
    return min(len(seen), len(expected)) if len(seen) != len(expected) else None


# TESTS
@cocotb.test(timeout_time=400, timeout_unit="us")
async def mapped_channels_2x100g(dut):
    """Two 100G PHYs at M 4 carrying four channels end to end through the receiver and the demapper."""
    bench = RxOdmBench(dut, 8101)
    rng = bench.rng
    pm = 40 * 4 - 1
    channels = [
        Channel(5, [(0, 3)], cm=100, d=512),
        Channel(17, [(0, 0), (1, 0), (1, 9)], rate=Fraction(pm * 61, 100) + Fraction(3, 8), seed=rng.getrandbits(16)),
        Channel(40, [(0, s) for s in range(8, 16)], cm=pm),
        Channel(63, [(1, 15)], cm=[3, 150, 1, 77], d=1023),
    ]
    await bench.start()
    await bench.provision(0, 2, 2, 4, channels)
    line = MappedLine(0, 2, 2, 4, 0x3C, 84, rng, channels)
    await bench.run_line(line)

    run_start = bench.run_start_frame(bench.check_receiver())
    if run_start is not None:
        bench.check_end_to_end(channels, run_start)
    model = bench.lockstep.model
    bench.check(model.group_state(0) == RUN, "demapper group 0 is not in RUN at the end")
    for name in ("WORDS", "ERR_WORDS"):
        await bench.odm.read(address_of(name))
    for channel in channels:
        status = await bench.odm.read(address_of("CHAN_STATUS", channel.number))
        bench.check(status >> 16 & 0x1F == 1 and status >> 20 == 0x8,
                    f"channel {channel.number}: CHAN_STATUS 0x{status:08x}, running and claimed by group 0 "
                    f"expected")
        fails = await bench.odm.read(address_of("JC_FAILS", channel.number))
        bench.check(fails == 0, f"channel {channel.number}: JC_FAILS reads {fails}")
    bench.check(await bench.odm.read(address_of("SYNC_LOSS", 0)) == 0, "SYNC_LOSS of group 0 is not zero")
    bench.check(await bench.odm.read(address_of("IRQ_STATUS")) == 0, "IRQ_STATUS is not zero")
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def zero_client_overhead_200g(dut):
    """A 200G PHY whose OH blocks carry no slot overhead: LOJ and MSIM for a provisioned channel, and no word."""
    bench = RxOdmBench(dut, 8102)
    rng = bench.rng
    channel = Channel(9, [(0, 4), (1, 2)], cm=10)
    await bench.start()
    await bench.provision(2, 4, 2, 4, [channel])
    line = MappedLine(1, 1, 4, 4, 0x77, 80, rng)
    await bench.run_line(line)

    run_start = bench.run_start_frame(bench.check_receiver())
    hunt_end = None if run_start is None else run_start - FRAMES
    lockstep = bench.lockstep
    model = lockstep.model
    bench.check(not lockstep.monitor.words, f"{len(lockstep.monitor.words)} words left the demapper")

    # an all-zero overhead block is good, so each JC slot leaves an event with only CM_OK
    events = lockstep.monitor.events
    bench.check(events and all((event.lane, event.chan, event.cm, event.d, event.status) == (5, 9, 0, 0, 4)
                               for event in events), f"JC events {events[:3]}")
    bench.check(len(events) >= 3, f"{len(events)} JC events, at least 3 expected")
    if len(events) >= 3:
        oh_edges = [event.edge - 7 for event in events[:3]]
        taken = {edge for edge, sof, _, _ in lockstep.taken[5] if sof}
        bench.check(set(oh_edges) <= taken, f"JC events at edges {[e.edge for e in events[:3]]} match no OH block")
        # the third failed JC raises LOJ at e + 6, with MSIM of its slot, and irq_o follows one cycle later
        rise = next((edge for edge in lockstep.irq_edges if edge > oh_edges[1]), None)
        bench.check(rise == oh_edges[2] + 8, f"odm_irq_o rose at edge {rise}, the third failed JC was taken at "
                                             f"edge {oh_edges[2]}")
    status = await bench.odm.read(address_of("CHAN_STATUS", 9))
    bench.check(status >> 16 & 0xF == 0b1100, f"CHAN_STATUS of channel 9 reads 0x{status:08x}, LOJ and MSIM "
                                              f"without RUNNING expected")
    bench.check(await bench.odm.read(address_of("IRQ_STATUS")) == IRQ_LOJ | IRQ_MSIM,
                "IRQ_STATUS does not show exactly LOJ and MSIM")
    for index in (16 * 4 + 4, 16 * 5 + 2):
        slot = await bench.odm.read(address_of("SLOT_STATUS", index))
        bench.check(slot == 0x300, f"SLOT_STATUS[{index}] reads 0x{slot:03x}, an accepted unassigned TSO in "
                                   f"MSIM expected")
    fails = await bench.odm.read(address_of("JC_FAILS", 9))
    bench.check(fails >= 3, f"JC_FAILS of channel 9 reads {fails}")
    bench.check(model.channel(9).loj and model.channel(9).msim, "the predictor shows no LOJ and MSIM")
    bench.log.info(f"HUNT ended at frame {hunt_end}, {fails} failed JCs read")
    bench.finish()


async def until_state(bench, group, state, bound, what):
    model = bench.lockstep.model
    start = bench.cycle()
    while model.group_state(group) != state:
        if bench.cycle() - start > bound:
            bench.checks(f"{what} within {bound} cycles")
            return False
        await ClockCycles(bench.dut.clk_i, 64)
    return True


def check_in_order(bench, channel, resets):
    """Every word of the channel is one of its client blocks, in mapping order, with a break only at a reset."""
    order = {block: number for number, (_, _, _, block) in enumerate(bench.line.placed[channel.number])}
    numbers = [order.get(word.data) for word in bench.lockstep.monitor.by_channel[channel.number]]
    bench.check(numbers and None not in numbers, f"channel {channel.number}: words that the mapper never placed")
    if numbers and None not in numbers:
        breaks = sum(1 for a, b in zip(numbers, numbers[1:]) if b != a + 1)
        bench.check(all(b > a for a, b in zip(numbers, numbers[1:])) and breaks <= resets,
                    f"channel {channel.number}: words out of order or with {breaks} breaks for {resets} resets")
        bench.log.info(f"channel {channel.number}: {len(numbers)} words in order with {breaks} breaks")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def demapper_resets_under_traffic(dut):
    """The demapper's data path reset and then its register reset while the receiver keeps delivering."""
    bench = RxOdmBench(dut, 8103)
    rng = bench.rng
    channels = [Channel(21, [(0, 5), (1, 5)], cm=120), Channel(2, [(1, 0)], cm=159, d=5)]
    await bench.start()
    await bench.provision(1, 0, 2, 4, channels)
    line = MappedLine(0, 2, 0, 4, 0x1D, 170, rng, channels)
    traffic = cocotb.start_soon(bench.run_line(line))
    lockstep = bench.lockstep
    bound = 60 * 173

    # DATA PATH RESET
    if await until_state(bench, 1, RUN, bound, "demapper group 1 did not reach RUN"):
        await ClockCycles(dut.clk_i, rng.randint(200, 2000))
        read = cocotb.start_soon(bench.odm.transfer(address_of("CHAN_STATUS", 21)))
        lockstep.set_reset("odm_rst_ni", 0)
        await ClockCycles(dut.clk_i, rng.randint(1, 6))
        lockstep.set_reset("odm_rst_ni", 1)
        rdata, _ = await read
        bench.check(rdata == 0, f"CHAN_STATUS read 0x{rdata:08x} while the data path block flag was set")
        await ClockCycles(dut.clk_i, 4)
        bench.check(await bench.odm.read(address_of("ACTIVE", 21)) == 0x315, "ACTIVE lost its entry in rst_ni")

    # REGISTER RESET WITH A READ IN FLIGHT
    if await until_state(bench, 1, RUN, bound, "demapper group 1 did not return to RUN after rst_ni"):
        await ClockCycles(dut.clk_i, rng.randint(200, 2000))
        bench.odm.monitor.expected_wait_states = None
        # The read is set up one edge after the first low sample, so that its access phase meets the internal
        # reset. Five low samples hold it until the data path's status of the disable is due.
        read = cocotb.start_soon(bench.odm.transfer(address_of("CHAN_STATUS", 21)))
        lockstep.set_reset("odm_preset_ni", 0)
        await ClockCycles(dut.clk_i, 5)
        lockstep.set_reset("odm_preset_ni", 1)
        rdata, _ = await read
        done = bench.odm.monitor.transfers[-1]
        bench.log.info(f"CHAN_STATUS read across the register reset, set up at edge {done.setup_cycle}, "
                       f"returned 0x{rdata:08x} at edge {done.end_cycle}")
        await ClockCycles(dut.clk_i, 4)
        low = next(edge for name, level, edge in lockstep.reset_edges if name == "odm_preset_ni" and not level)
        bench.check(done.setup_cycle == low + 1 and done.wait_states > 1,
                    f"the CHAN_STATUS read set up at edge {done.setup_cycle} took {done.wait_states} wait states, "
                    f"preset_ni first sampled low at edge {low}")
        last = [word.edge for word in lockstep.monitor.words if low <= word.edge <= low + 8]
        bench.log.info(f"preset_ni sampled low at edge {low}, words at edges {last}")
        bench.odm.monitor.expected_wait_states = 1
        bench.check(await bench.odm.read(address_of("GRP_CFG", 1)) == 0x0004_0100, "GRP_CFG not reset")
        await bench.provision(1, 0, 2, 4, channels)
        await until_state(bench, 1, RUN, bound, "demapper group 1 did not return to RUN after preset_ni")

    await traffic
    bench.check_receiver()
    for channel in channels:
        check_in_order(bench, channel, 2)
    model = lockstep.model
    bench.check(model.group_state(1) == RUN, "demapper group 1 is not in RUN at the end")
    bench.check(model.regs.sync_loss[1] == 0, "the resets counted a sync loss")
    bench.finish()
