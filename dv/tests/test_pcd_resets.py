import cocotb
import pyuvm

from kpf_env.signals import CLOCK_PERIOD_PS
from kpf_model.pcd_regs import COUNTERS, IRQ_PROTO, IRQ_UNCORR, REGISTERS
from kpf_pcd_env import RandomValid
from test_pcd_registers import INPUT_BEATS, LOAD_SPACING, OUTPUT_BEATS, SPEC_RESET, DirectedTest

HALF_PERIOD_PS = CLOCK_PERIOD_PS // 2
EDGE_GUARD_PS = 40
ASSERT_EDGES = 2                 # first low sample to the edge that asserts the internal reset
RELEASE_EDGES = 3                # first high sample to the first edge out of the internal reset
ALPHA_WRITTEN = 0x1111_2222


class ResetTest(DirectedTest):
    """Resets at exact edges and random phases under traffic.

    The lock step drives both reset inputs and steps the models with the
    levels it drives, so the expected outputs, reads and irq_o follow the
    resets. The test places each reset where blocks are partly received,
    waiting, in decoding and leaving, records what the model held at the
    edge the internal reset asserts, and checks its own expectations on top.
    """

    bound = 12000

    def lead(self):
        """A random lead before the rising edge, clear of both clock edges."""
        while True:
            lead = self.rng.randint(EDGE_GUARD_PS, CLOCK_PERIOD_PS - EDGE_GUARD_PS)
            if abs(lead - HALF_PERIOD_PS) > EDGE_GUARD_PS:
                return lead

    def plan_reset(self, name, level, edge=None):
        """Plan a change of a reset input for the edge given, or the earliest, at a random lead, and return the edge."""
        resets = self.env.lockstep.resets
        lead = self.lead()
        if edge is None:
            edge = resets.earliest(name, lead)
        resets.change(name, level, edge, lead)
        self.logger.info(f"{name} to {level} {lead} ps before edge {edge}, the first to sample it")
        return edge

    async def change_reset(self, name, level, edge=None):
        """plan_reset(), then wait for the falling edge before the edge that samples the change."""
        edge = self.plan_reset(name, level, edge)
        await self.until_cycle(edge)
        return edge

    def aligned_start(self, margin=24):
        """A first-beat edge from which back-to-back blocks wait seven edges for their load edges."""
        edge = self.cycle() + margin
        origin = self.predictor.origin
        return edge + (origin + 2 - edge) % LOAD_SPACING

    def in_flight_edge(self, plan, earliest):
        """An edge after `earliest` at which one block waits, one is leaving and one is partly received."""
        for number, (last, load, first) in enumerate(plan[:-1]):
            edge = last + 2
            if edge < earliest or load - edge < 1:
                continue
            leaving = any(start <= edge < start + OUTPUT_BEATS for _, _, start in plan)
            decoding = any(load_edge < edge < start for _, load_edge, start in plan)
            if leaving and decoding:
                return edge
        return None

    def at_edge(self, edge, action):
        """Call action() in the lock step before the inputs of `edge` are driven."""
        def hook(cycle):
            if cycle == edge:
                action()

        self.env.lockstep.hooks.append(hook)

    def snapshot_at(self, edge):
        """Record the model's data path as it stands before `edge`."""
        shot = {}

        def hook(cycle):
            if cycle != edge:
                return
            predictor = self.predictor
            shot.update(state=predictor.state, waiting=len(predictor.waiting),
                        decoding=sum(block.first_edge > cycle for block in predictor.leaving),
                        leaving=sum(block.first_edge < cycle for block in predictor.leaving))

        self.env.lockstep.hooks.append(hook)
        return shot

    def check_in_flight(self, shot, what):
        self.logger.info(f"{what}: {shot}")
        self.check(shot.get("state") == "receiving" and shot.get("waiting") and shot.get("decoding")
                   and shot.get("leaving"), f"{what}: the model held {shot}, not every kind of block")

    async def read_all(self, what, skip=("STATUS", "IRQ_STATUS") + COUNTERS):
        values = {}
        for name in REGISTERS:
            if name in skip:
                continue
            values[name] = (await self.access(name)).rdata
            self.check(values[name] == SPEC_RESET[name], f"{what}: {name} reads 0x{values[name]:08x}, "
                                                          f"reset value 0x{SPEC_RESET[name]:08x}")
        return values


# DATA PATH RESET
@pyuvm.test()
class DataResetInTraffic(ResetTest):
    """rst_ni alone, held for a random time and then for one edge, with every kind of block in flight.

    Every block in flight is dropped, the output goes idle, STATUS reads zero
    while the reset stands and the counters keep their values. After each
    release a block whose first beat is taken at edge 0 is decoded.
    """

    seed = 9701

    async def body(self):
        self.trace_irq()
        self.send_beats(self.block_beats(self.light()[1])[:10])
        self.send([self.light()])
        await self.drain()
        await self.write("ALPHA", 0x9876_5432)

        for pulse in ("long", "one edge"):
            count = 9
            start = self.aligned_start()
            plan = self.planned(start, count)
            self.send_at(start, blocks=[self.light() if number % 3 else self.maker.awgn(2.5)
                                        for number in range(count)])
            low = self.in_flight_edge(plan, plan[4][0]) + 1 - ASSERT_EDGES
            shot = self.snapshot_at(low + ASSERT_EDGES)
            dropped_before = sum(block.dropped_edge is not None for block in self.predictor.blocks)
            if pulse == "long":
                await self.change_reset("rst_ni", 0, low)
                await self.cycles(3)
                await self.expect_read("STATUS", 0, "while rst_ni is low")
                for name in COUNTERS:
                    await self.access(name)
                await self.until(self.env.lockstep.queue.empty, self.bound, "the queue to empty")
                await self.cycles(self.rng.randint(1, 12))
                high = await self.change_reset("rst_ni", 1)
            else:
                # the rest of the traffic is cut, so the input is free at edge 0
                self.at_edge(low + 1, self.env.lockstep.queue.items.clear)
                await self.until_cycle(low - 2)
                self.plan_reset("rst_ni", 0, low)
                high = await self.change_reset("rst_ni", 1, low + 1)
            await self.cycles(ASSERT_EDGES + 1)
            self.check_in_flight(shot, f"{pulse} pulse of rst_ni from edge {low}")
            dropped = sum(block.dropped_edge is not None for block in self.predictor.blocks) - dropped_before
            self.check(dropped >= 5, f"{pulse} pulse: the model dropped {dropped} blocks")

            # the first beat at edge 0
            await self.wait_sent()
            edge_zero = high + RELEASE_EDGES
            self.send_at(edge_zero, blocks=[self.light(), self.light()])
            await self.drain()
            self.check(self.predictor.origin == edge_zero, f"edge 0 is {self.predictor.origin} in the model, "
                                                           f"the test expected {edge_zero}")
            first = self.predictor.blocks[-2]
            self.check(first.last_edge == edge_zero + INPUT_BEATS - 1 and first.first_edge is not None,
                       f"the block from edge 0 was not taken whole and delivered in the model")
            self.logger.info(f"{pulse} pulse: {dropped} blocks dropped, edge 0 at {edge_zero}")
        await self.finish(check_sent=False)
        self.log_irq()


@pyuvm.test()
class DataResetEdges(ResetTest):
    """A one-edge pulse of rst_ni while a block leaves, checked at the ports edge by edge.

    With L0 the low sample, output beats are still presented at L0 + 1 and
    L0 + 2 and the output is idle from L0 + 3. A start beat at L0 + 3, the
    third high sample, is ignored, and a block whose first beat is at
    L0 + 4 (edge 0) is taken without a protocol error and delivered.
    """

    seed = 9704
    bound = 2000

    async def body(self):
        start = self.next_block_edge(16)
        first_output = self.planned(start, 1)[0][2]
        self.send_at(start, blocks=[self.light()])
        low = first_output + self.rng.randint(4, OUTPUT_BEATS - 8)
        edge_zero = low + 1 + RELEASE_EDGES
        await self.until_cycle(low - 3)
        self.plan_reset("rst_ni", 0, low)
        self.plan_reset("rst_ni", 1, low + 1)
        self.send_at(edge_zero - 1, beats=[(1, self.rng.getrandbits(8 * self.code.n))])
        self.send_at(edge_zero, blocks=[self.light()])
        await self.drain()

        beats = set(self.monitor.beat_edges)
        last_edge = low + ASSERT_EDGES
        self.check({low + 1, last_edge} <= beats, f"rst_ni low at edge {low}: output beats seen at "
                                                  f"{sorted(beats & {low + 1, last_edge})} of edges {low + 1} "
                                                  f"and {last_edge}")
        cut = sorted(beats & set(range(last_edge + 1, first_output + OUTPUT_BEATS)))
        self.check(not cut, f"rst_ni low at edge {low}: output beats at edges {cut[:4]} after the reset asserted")
        await self.expect_read("PROTO_ERRORS", 0, "a start beat at the third high sample and a block at edge 0")
        self.check(len(self.monitor.blocks) == 1, f"{len(self.monitor.blocks)} whole blocks seen at the output, "
                                                  f"only the block from edge 0 expected")
        taken = self.predictor.blocks[-1]
        self.check(self.predictor.origin == edge_zero and taken.last_edge == edge_zero + INPUT_BEATS - 1,
                   f"edge 0 is {self.predictor.origin} in the model and the last block ended at "
                   f"{taken.last_edge}, the test expected edge 0 at {edge_zero}")
        await self.finish(check_sent=False)


# REGISTER RESET
@pyuvm.test()
class RegisterResetInTraffic(ResetTest):
    """preset_ni alone under traffic, with a read set up as it falls, and a short pulse after it.

    The registers return to their reset values and CTRL.EN to 0, so a
    partial block is dropped while the complete ones are decoded with the
    tables they latched and delivered, and their events are lost while the
    internal reset stands. The read waits and completes. Around the short
    pulse a read ends at the edge the internal reset asserts and returns the
    old value, and a transfer set up at the fourth edge that samples
    preset_ni high completes with one wait state.
    """

    seed = 9702

    async def body(self):
        self.trace_irq()
        await self.write("ALPHA", 0x5555_5555)
        await self.write("BETA", 0x3333_3333)
        self.send_beats(self.stray_beats(1))
        count = 9
        start = self.aligned_start()
        plan = self.planned(start, count)
        self.send_at(start, blocks=[self.light() if number % 3 else self.maker.awgn(2.5)
                                    for number in range(count)])
        await self.until_cycle(start + 10)
        await self.write("IRQ_STATUS", IRQ_PROTO)
        self.send_beats(self.stray_beats(1))

        # a read set up at the edge that sets the flag, so that its access phase meets the internal reset
        low = self.in_flight_edge(plan, plan[4][0])
        shot = self.snapshot_at(low + 1)
        await self.until_cycle(low - 2)
        self.plan_reset("preset_ni", 0, low)
        await self.until_cycle(low)
        self.env.apb.monitor.expected_wait_states = None
        held = cocotb.start_soon(self.access("ID"))
        await self.until_cycle(low + ASSERT_EDGES + 1)
        self.counters_read = {name: [] for name in COUNTERS}
        # long enough for a block to start leaving while the internal reset stands
        await self.cycles(self.rng.randint(OUTPUT_BEATS + 4, 2 * OUTPUT_BEATS))
        high = await self.change_reset("preset_ni", 1)
        transfer = await held
        lost = [block.index for block in self.predictor.blocks
                if block.first_edge is not None
                and low + ASSERT_EDGES + 1 <= block.first_edge + 1 <= high + RELEASE_EDGES - 1]
        self.logger.info(f"blocks {lost} delivered while the internal reset stood, so their events are lost")
        self.check(lost, "no block was delivered while the internal reset stood")
        self.check_in_flight(shot, f"preset_ni low from edge {low}")
        self.check(transfer.setup_cycle == low + 1
                   and high + RELEASE_EDGES + 1 <= transfer.end_cycle <= high + RELEASE_EDGES + 2,
                   f"the read set up at edge {transfer.setup_cycle} ended at edge {transfer.end_cycle}, "
                   f"preset_ni first sampled high at edge {high}")
        self.env.apb.monitor.expected_wait_states = 1
        self.logger.info(f"the read met preset_ni and took {transfer.wait_states} wait states")
        await self.read_all("after preset_ni")

        # EN is 0, so beats are ignored until it is set again
        self.send([self.light()])
        await self.wait_sent()
        await self.expect_read("PROTO_ERRORS", 0, "beats while disabled")
        await self.drain()
        await self.write("CTRL", 1)
        self.send([self.light()])
        await self.drain()

        # a short pulse, and a transfer set up at the fourth edge that samples preset_ni high
        await self.write("ALPHA", 0x1111_2222)
        start = self.next_block_edge(16)
        self.send_at(start, blocks=[self.light(), self.light()])
        low = start + INPUT_BEATS + self.rng.randint(1, 40)
        await self.until_cycle(low - 3)
        self.plan_reset("preset_ni", 0, low)
        high = self.plan_reset("preset_ni", 1, low + self.rng.randint(1, 3))
        transfer = await self.access_at(low + ASSERT_EDGES, "ALPHA")
        self.check(transfer.rdata == 0x1111_2222, f"ALPHA read as the register reset asserts gives "
                                                  f"0x{transfer.rdata:08x}")
        self.counters_read = {name: [] for name in COUNTERS}
        await self.until_cycle(high + RELEASE_EDGES - 1)
        transfer = await self.access("ALPHA")
        self.check(transfer.setup_cycle == high + RELEASE_EDGES and transfer.wait_states == 1
                   and not transfer.slverr,
                   f"the first read after preset_ni was set up at edge {transfer.setup_cycle} with "
                   f"{transfer.wait_states} wait states, preset_ni first sampled high at edge {high}")
        self.check(transfer.rdata == SPEC_RESET["ALPHA"], f"ALPHA reads 0x{transfer.rdata:08x} after preset_ni")
        await self.drain()
        await self.write("CTRL", 1)
        self.send([self.light(), self.maker.awgn(2.5)])
        await self.finish(check_sent=False)
        self.log_irq()


@pyuvm.test()
class RegisterResetEdges(ResetTest):
    """Two pulses of preset_ni placed on the first output beats of two uncorrectable blocks.

    In the first pulse a block's last beat is taken at L0 + 1, where the
    flag is set, and a read ends at L0 + 2, where the internal reset
    asserts. A block whose first output beat is at the second high sample
    reaches the counters while the internal reset is asserted, so it is not
    counted, and a read set up at the fourth high sample takes one wait
    state. In the second pulse the first output beat is at the third high
    sample and reaches the counters at the fourth, inside the flag, so it is
    counted, and a read set up at the third high sample completes in the
    first or the second cycle after the fourth.
    """

    seed = 9705
    bound = 3000

    async def body(self):
        await self.write("ALPHA", ALPHA_WRITTEN)
        blocks = [self.uncorrectable(), self.uncorrectable(), self.light()]
        start = self.next_block_edge(16)
        plan = self.planned(start, len(blocks))
        self.send_at(start, blocks=blocks)
        first_lost, first_counted = plan[0][2], plan[1][2]
        low_lost = plan[2][0] - 1
        high_lost = first_lost - 1
        low_counted = first_counted - 12
        high_counted = first_counted - 2
        for level, edge in ((0, low_lost), (1, high_lost), (0, low_counted), (1, high_counted)):
            self.plan_reset("preset_ni", level, edge)

        # FIRST PULSE
        transfer = await self.access_at(low_lost + ASSERT_EDGES, "ALPHA")
        self.check(transfer.rdata == ALPHA_WRITTEN and transfer.wait_states == 1,
                   f"ALPHA read ending where the internal reset asserts gives 0x{transfer.rdata:08x} after "
                   f"{transfer.wait_states} wait states")
        await self.until_cycle(high_lost + RELEASE_EDGES - 1)
        self.counters_read = {name: [] for name in COUNTERS}
        transfer = await self.access("BLOCKS")
        self.check(transfer.setup_cycle == high_lost + RELEASE_EDGES and transfer.wait_states == 1,
                   f"the read of BLOCKS set up at edge {transfer.setup_cycle} took {transfer.wait_states} wait "
                   f"states, preset_ni first sampled high at edge {high_lost}")
        self.check(transfer.rdata == 0, f"BLOCKS reads {transfer.rdata} after a first output beat at the second "
                                        f"high sample")
        await self.expect_read("UNCORR_BLOCKS", 0, "first beat at the second high sample")
        await self.expect_read("IRQ_STATUS", 0, "first beat at the second high sample")

        # SECOND PULSE
        await self.until_cycle(high_counted + RELEASE_EDGES - 2)
        self.env.apb.monitor.expected_wait_states = None
        transfer = await self.access("ALPHA")
        self.env.apb.monitor.expected_wait_states = 1
        fourth_high = high_counted + RELEASE_EDGES
        self.check(transfer.setup_cycle == fourth_high - 1 and fourth_high + 1 <= transfer.end_cycle <= fourth_high + 2,
                   f"the read set up at edge {transfer.setup_cycle} ended at edge {transfer.end_cycle}, "
                   f"preset_ni first sampled high at edge {high_counted}")
        self.logger.info(f"the read set up at the third high sample took {transfer.wait_states} wait states")
        self.check(transfer.rdata == SPEC_RESET["ALPHA"], f"ALPHA reads 0x{transfer.rdata:08x} after preset_ni")
        self.counters_read = {name: [] for name in COUNTERS}
        await self.expect_read("BLOCKS", 1, "first beat at the third high sample")
        await self.expect_read("UNCORR_BLOCKS", 1, "first beat at the third high sample")
        await self.expect_read("IRQ_STATUS", IRQ_UNCORR, "first beat at the third high sample")

        self.check(self.cycle() < plan[2][2], f"the reads ran past edge {plan[2][2]}, where the last block leaves")
        await self.finish()


# RANDOM START
@pyuvm.test()
class RandomInitialState(ResetTest):
    """Power-on from whatever state the simulator starts the design in, then blocks with gaps and protocol errors.

    The make target that runs this test starts the decoder's units from
    random two-state values. Every register must read its reset value after
    the power-on reset, and the blocks must come through as in any other
    test.
    """

    seed = 9703
    enable_on_start = False
    irq_enable = 0

    async def body(self):
        self.trace_irq()
        await self.read_all("after power-on", skip=())
        await self.write("IRQ_ENABLE", IRQ_PROTO)
        await self.write("CTRL", 1)
        self.set_valid(RandomValid(0.9, self.seed))
        blocks = [self.light() if number % 2 else self.maker.awgn(2.5) for number in range(8)]
        self.send(blocks[:4])
        self.send_beats(self.stray_beats(2))
        self.send(blocks[4:])
        await self.finish()
        await self.expect_read("PROTO_ERRORS", 0, "after the counters were read")
        self.check(self.log_irq() > 0, "irq_o never rose for the protocol errors")
