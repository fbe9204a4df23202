import numpy as np
import pyuvm
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge

from kpf_env.signals import timebase
from kpf_model.pcd_code import pack_input_beats
from kpf_model.pcd_regs import ADDRESS_MAP, COUNTERS, IRQ_PROTO, IRQ_UNCORR, REGISTERS
from kpf_pcd_env import PcdBaseTest, address_of

LOAD_SPACING = 8
ARRAYS = 3
ARRAY_BUSY = 24                  # load edges
DECODE_EDGES = 200
INPUT_BEATS = 64
OUTPUT_BEATS = 60
CODE_R = 7
SATURATION = (1 << 32) - 1
STROBES = tuple(strobe for strobe in range(16) if strobe != 0xF)
RW_REGISTERS = ("CTRL", "ALPHA", "BETA", "IRQ_ENABLE")
RO_REGISTERS = ("ID", "VERSION", "STATUS", "CODE")
SPEC_RESET = {"ID": 0x4B50_4344, "VERSION": 0x0001_0000, "CTRL": 0, "STATUS": 0, "ALPHA": 0x8765_4320,
              "BETA": 0xFEDC_A864, "CODE": CODE_R, "IRQ_STATUS": 0, "IRQ_ENABLE": 0, "BLOCKS": 0,
              "UNCORR_BLOCKS": 0, "CORRECTED_BITS": 0, "PROTO_ERRORS": 0}
SPEC_MASK = {"CTRL": 0x1, "ALPHA": 0xFFFF_FFFF, "BETA": 0xFFFF_FFFF, "IRQ_ENABLE": 0x3}


def plan_schedule(origin, last_edges):
    """Load edge and first output edge of each block, from the edges of the last beats, in order.

    This is the decoding schedule worked out on its own, so that a test can
    aim at edges before they come. The model's own schedule is compared with
    it afterwards.
    """
    free = [0] * ARRAYS
    index = 1
    plan = []
    previous_first = None
    for last in last_edges:
        index = max(index, (last - origin) // LOAD_SPACING + 1)
        while free[index % ARRAYS] > index:
            index += 1
        load = origin + LOAD_SPACING * index
        free[index % ARRAYS] = index + ARRAY_BUSY
        index += 1
        first = load + DECODE_EDGES if previous_first is None else max(load + DECODE_EDGES,
                                                                        previous_first + OUTPUT_BEATS)
        previous_first = first
        plan.append((load, first))
    return plan


class DirectedTest(PcdBaseTest):
    """Register accesses and beats placed at exact edges, and blocks sorted by their outcome in the model.

    A transfer placed with access_at() ends its access phase at the edge
    given. send_at() makes the first beat of a block go in at the edge given,
    which needs an empty input queue there.
    """

    def build_phase(self):
        super().build_phase()
        self.planned_sends = []

    async def drain(self, limit=1000):
        """Wait for the beats planned with send_at() to go out, then drain as the base test does."""
        await self.until(lambda: not any(pending[0] for pending in self.planned_sends), self.bound,
                         "the planned beats to be queued")
        return await super().drain(limit)

    async def bring_up(self):
        # Each test starts its clock afresh, so the phase of the falling
        # edges is taken here rather than assumed.
        await FallingEdge(self.env.dut.clk_i)
        self.falling_phase = get_sim_time("step") % timebase().period_steps
        await super().bring_up()

    # TIME
    def at_falling_edge(self):
        return get_sim_time("step") % timebase().period_steps == self.falling_phase

    async def until_cycle(self, cycle):
        """Wait for the falling edge that starts `cycle`, or return at once when the test stands there."""
        while not (self.cycle() >= cycle and self.at_falling_edge()):
            await FallingEdge(self.env.dut.clk_i)

    # REGISTERS
    async def access(self, name=None, value=None, strobe=0xF, address=None):
        """One transfer by name or byte address, a write when value is given, as the APB monitor saw it."""
        transfer = await self.env.apb.transfer(address_of(name) if address is None else address, value, strobe)
        if value is None and name in COUNTERS:
            self.counters_read[name].append(transfer.rdata)
        return transfer

    async def access_at(self, edge, name, value=None, strobe=0xF):
        """A transfer whose access phase ends at `edge`, so a read's first access cycle ends at edge - 1."""
        what = f"{'write' if value is not None else 'read'} of {name} planned to end at edge {edge}"
        if self.cycle() > edge - 3:
            self.checks(f"{what}: the test reached cycle {self.cycle()} first")
        await self.until_cycle(edge - 3)
        transfer = await self.access(name, value, strobe)
        self.check(transfer.end_cycle == edge, f"{what} ended at edge {transfer.end_cycle}")
        return transfer

    async def expect_read(self, name, expected, what=""):
        value = (await self.access(name)).rdata
        self.check(value == expected, f"{what}{': ' if what else ''}{name} reads 0x{value:08x}, "
                                      f"expected 0x{expected:08x}")
        return value

    # BEATS
    def send_at(self, edge, blocks=(), beats=()):
        """Queue blocks (as send() takes them) or raw beats so that the first goes in at `edge`."""
        lockstep = self.env.lockstep
        pending = [True]
        self.planned_sends.append(pending)

        # The hook stays in the list once it has fired, because the lock
        # step is iterating over the list when it calls it.
        def hook(cycle):
            if cycle < edge or not pending[0]:
                return
            pending[0] = False
            self.check(cycle == edge and lockstep.queue.empty(),
                       f"beats planned for edge {edge} queued at edge {cycle} "
                       f"{'behind other beats' if not lockstep.queue.empty() else ''}")
            if blocks:
                self.send(blocks)
            if beats:
                self.send_beats(beats)

        lockstep.hooks.append(hook)

    def block_beats(self, soft, start=True):
        """A block's beats as raw (start, data) pairs, for blocks the decoder must not take whole."""
        return [(int(start and number == 0), data) for number, data in enumerate(pack_input_beats(self.code, soft))]

    def stray_beats(self, count):
        """Beats without in_start_i, from junk soft values."""
        return [(0, self.rng.getrandbits(8 * self.code.n)) for _ in range(count)]

    # BLOCKS
    def decoded(self, block, alpha=None, beta=None):
        """The model's result for (info, soft) with the tables given, or those in the registers now."""
        regs = self.env.scoreboard.regs
        alpha = regs.alpha_table if alpha is None else alpha
        beta = regs.beta_table if beta is None else beta
        return self.env.scoreboard.cached_decode(block[1], tuple(alpha), tuple(beta))

    def light(self, errors=20):
        """A block with a few weak channel errors, at reliability 1 among values of reliability 4."""
        positions = {(self.rng.randrange(self.code.n), self.rng.randrange(self.code.n)) for _ in range(errors)}
        return self.maker.with_errors(sorted(positions), q_wrong=1, q_right=4)

    def correctable(self, errors=20, tries=8):
        """A light block that the model corrects with the tables in the registers."""
        for _ in range(tries):
            block = self.light(errors)
            if not self.decoded(block).uncorr:
                return block
        self.checks(f"no correctable block found in {tries} tries")
        return block

    def uncorrectable(self, ebn0_db=2.5):
        block = self.maker.awgn(ebn0_db)
        self.check(self.decoded(block).uncorr, f"an AWGN block at {ebn0_db} dB is correctable in the model")
        return block

    def heavy(self):
        """Random hard decisions at reliability 0, which the model changes in thousands of places."""
        soft = np.array([[self.rng.getrandbits(1) << 3 for _ in range(self.code.n)] for _ in range(self.code.n)],
                        dtype=np.uint8)
        return None, soft

    # SCHEDULE
    def planned(self, first_beat, count):
        """(last edge, load edge, first output edge) of `count` blocks sent back to back from `first_beat`."""
        lasts = [first_beat + INPUT_BEATS * number + INPUT_BEATS - 1 for number in range(count)]
        plan = plan_schedule(self.predictor.origin, lasts)
        return [(last, load, first) for last, (load, first) in zip(lasts, plan)]

    def check_plan(self, blocks, plan):
        """The model's schedule of the blocks matches the plan the test aimed at."""
        for block, (last, load, first) in zip(blocks, plan):
            seen = (block.last_edge, block.load_edge, block.first_edge)
            if seen != (last, load, first):
                self.checks(f"block {block.index}: the model has last beat, load and first output at {seen}, "
                            f"the test planned {(last, load, first)}")
                return False
        return True

    def next_block_edge(self, margin=8):
        """An edge at least `margin` edges ahead, for a block's first beat."""
        return self.cycle() + margin

    # INTERRUPT
    def expected_irq(self):
        return self.env.scoreboard.expected_irq

    def trace_irq(self):
        """Keep the changes of the model's irq_o, which the lock step compares in every cycle."""
        self.irq_trace = []

        def hook(cycle):
            level = self.env.scoreboard.expected_irq
            if not self.irq_trace or self.irq_trace[-1][1] != level:
                self.irq_trace.append((cycle, level))

        self.env.lockstep.hooks.append(hook)

    def log_irq(self):
        rises = sum(1 for _, level in self.irq_trace if level)
        high = sum(end - start for (start, level), (end, _) in zip(self.irq_trace, self.irq_trace[1:] + [(self.cycle(), 0)])
                   if level)
        self.logger.info(f"irq_o rose {rises} times and was high in {high} cycles in the model, "
                         f"compared with the design in every cycle")
        return rises


class RegisterTest(DirectedTest):
    enable_on_start = False
    irq_enable = 0


# RESET VALUES AND ACCESS TYPES
@pyuvm.test()
class RegisterAccess(RegisterTest):
    """Reset values, access types, ignored address bits, unmapped words and wrong strobes.

    Every transfer is checked by the lock step against the register model,
    and the APB agent holds every transfer to one wait state. The test also
    checks the values read against the register table of the specification.
    """

    seed = 9801
    bound = 20000

    async def body(self):
        for name in REGISTERS:
            await self.expect_read(name, SPEC_RESET[name], "after power-on")

        # read-write
        for name in RW_REGISTERS:
            for value in (0xFFFF_FFFF, 0, self.rng.getrandbits(32), 0xA5A5_5A5A):
                transfer = await self.access(name, value)
                self.check(not transfer.slverr, f"write of 0x{value:08x} to {name} refused")
                await self.expect_read(name, value & SPEC_MASK[name], f"after writing 0x{value:08x}")
        await self.access("CTRL", 0)

        # read-only and read-clear words ignore writes
        for name in RO_REGISTERS + COUNTERS:
            transfer = await self.access(name, 0xFFFF_FFFF ^ SPEC_RESET[name])
            self.check(not transfer.slverr, f"write to read-only {name} completed with pslverr")
            await self.expect_read(name, SPEC_RESET[name], "after a write")
        transfer = await self.access("IRQ_STATUS", 0xFFFF_FFFF)
        self.check(not transfer.slverr, "W1C of every IRQ_STATUS bit refused")
        await self.expect_read("IRQ_STATUS", 0, "after a W1C with no bit set")

        # address bits 1 and 0
        await self.access("ALPHA", 0x1357_9BDF)
        for offset in (1, 2, 3):
            transfer = await self.access(address=address_of("ALPHA") + offset)
            self.check(transfer.rdata == 0x1357_9BDF and not transfer.slverr,
                       f"read of ALPHA + {offset} gives 0x{transfer.rdata:08x}, pslverr {int(transfer.slverr)}")
            transfer = await self.access(address=address_of("BETA") + offset, value=0x2468_ACE0 + offset)
            self.check(not transfer.slverr, f"write to BETA + {offset} refused")
            await self.expect_read("BETA", 0x2468_ACE0 + offset, f"after a write to BETA + {offset}")

        # every word address, reads and writes
        unmapped = 0
        for word in range(0, 0x1000, 4):
            address = word + self.rng.randrange(4)
            mapped = word in ADDRESS_MAP
            transfer = await self.access(address=address)
            self.check(transfer.slverr != mapped, f"read of 0x{address:03x} completed with pslverr "
                                                  f"{int(transfer.slverr)}")
            if not mapped:
                unmapped += 1
                if word < 0x080 or self.rng.random() < 0.1:
                    transfer = await self.access(address=address, value=self.rng.getrandbits(32))
                    self.check(transfer.slverr, f"write to unmapped 0x{address:03x} completed without pslverr")
        for name in RW_REGISTERS:
            await self.expect_read(name, {"CTRL": 0, "ALPHA": 0x1357_9BDF, "BETA": 0x2468_ACE3,
                                          "IRQ_ENABLE": 0xA5A5_5A5A & 3}[name], "after the unmapped writes")

        # wrong strobes change nothing
        for name in RW_REGISTERS + ("IRQ_STATUS",):
            before = (await self.access(name)).rdata
            for strobe in STROBES:
                transfer = await self.access(name, 0xFFFF_FFFF if before != 0xFFFF_FFFF else 0, strobe)
                self.check(transfer.slverr, f"write to {name} with pstrb 0x{strobe:x} completed without pslverr")
            await self.expect_read(name, before, "after writes with wrong strobes")

        transfers = self.env.apb.monitor.transfers
        waits = {transfer.wait_states for transfer in transfers}
        self.logger.info(f"{len(transfers)} transfers, {unmapped} unmapped words read, wait states seen {sorted(waits)}")
        self.check(waits == {1}, f"wait states {sorted(waits)} seen")


# COUNTERS AND INTERRUPTS
@pyuvm.test()
class CounterEvents(RegisterTest):
    """Clear on read and W1C at the edge an event reaches the registers, and irq_o under its enables.

    Six blocks go back to back. A read of BLOCKS, CORRECTED_BITS and
    UNCORR_BLOCKS has its first access cycle end at the edge at which a
    block's delivery reaches the registers, and so does a read of
    PROTO_ERRORS for a beat without a start while idle. W1C writes of both
    status bits end at their events' edges. Two blocks of random hard
    decisions at reliability 0 then give the rate at which CORRECTED_BITS
    can count.
    """

    seed = 9802
    bound = 5000

    async def body(self):
        self.trace_irq()
        await self.access("CTRL", 1)
        kinds = ("uncorr", "correctable", "uncorr", "uncorr", "correctable", "uncorr")
        blocks = [self.uncorrectable() if kind == "uncorr" else self.correctable() for kind in kinds]
        results = [self.decoded(block) for block in blocks]
        first_beat = self.next_block_edge()
        plan = self.planned(first_beat, len(blocks))
        firsts = [first for _, _, first in plan]
        self.send_at(first_beat, blocks=blocks)

        # a read at the reaching edge returns the count before the event
        read = await self.access_at(firsts[0] + 2, "BLOCKS")
        self.check(read.rdata == 0, f"BLOCKS read at the first delivery gives {read.rdata}")
        await self.expect_read("BLOCKS", 1, "the read after it")
        read = await self.access_at(firsts[1] + 2, "CORRECTED_BITS")
        self.check(read.rdata == results[0].corrected, f"CORRECTED_BITS read at the second delivery gives "
                                                       f"{read.rdata}, block 0 corrected {results[0].corrected}")
        await self.expect_read("CORRECTED_BITS", results[1].corrected, "the read after it")
        read = await self.access_at(firsts[2] + 2, "UNCORR_BLOCKS")
        self.check(read.rdata == 1, f"UNCORR_BLOCKS read at the third delivery gives {read.rdata}")
        await self.expect_read("UNCORR_BLOCKS", 1, "the read after it")

        # W1C at the reaching edge leaves the bit set
        await self.access_at(firsts[3] + 1, "IRQ_STATUS", IRQ_UNCORR)
        await self.expect_read("IRQ_STATUS", IRQ_UNCORR, "after a W1C at the edge of an UNCORR event")
        await self.access("IRQ_STATUS", IRQ_UNCORR)
        await self.expect_read("IRQ_STATUS", 0, "after a W1C with no event")

        # an uncorrectable block with UNCORR enabled raises irq_o
        await self.access("IRQ_ENABLE", IRQ_UNCORR)
        await self.until_cycle(firsts[5] + 3)
        self.check(self.expected_irq() == 1, "the model's irq_o is low after an enabled UNCORR event")
        await self.access("IRQ_ENABLE", IRQ_PROTO)
        await self.cycles(3)
        self.check(self.expected_irq() == 0, "the model's irq_o is high with only PROTO enabled")

        # protocol errors from beats without a start while idle
        stray = firsts[5] + 24
        self.send_at(stray, beats=self.stray_beats(1))
        read = await self.access_at(stray + 2, "PROTO_ERRORS")
        self.check(read.rdata == 0, f"PROTO_ERRORS read at the edge of the error gives {read.rdata}")
        await self.expect_read("PROTO_ERRORS", 1, "the read after it")
        self.check(self.expected_irq() == 1, "the model's irq_o is low after an enabled PROTO event")
        await self.access("IRQ_STATUS", IRQ_PROTO)
        stray = self.cycle() + 8
        self.send_at(stray, beats=self.stray_beats(1))
        await self.access_at(stray + 1, "IRQ_STATUS", IRQ_PROTO)
        await self.expect_read("IRQ_STATUS", IRQ_PROTO | IRQ_UNCORR, "after a W1C of PROTO at the edge of its event")
        await self.access("IRQ_ENABLE", 0)
        await self.access("IRQ_STATUS", IRQ_PROTO | IRQ_UNCORR)
        await self.access("IRQ_ENABLE", IRQ_PROTO | IRQ_UNCORR)
        await self.cycles(3)
        self.check(self.expected_irq() == 0, "the model's irq_o is high with every status bit clear")

        # the rate of CORRECTED_BITS, which sets how long a saturation run would take
        await self.drain()
        await self.access("CORRECTED_BITS")
        heavy = [self.heavy() for _ in range(2)]
        self.send(heavy)
        await self.drain()
        corrected = await self.expect_read("CORRECTED_BITS", sum(self.decoded(block).corrected for block in heavy))
        per_block = corrected / len(heavy)
        blocks_needed = SATURATION / max(per_block, 1)
        self.logger.info(f"CORRECTED_BITS counts {per_block:.0f} per block of random hard decisions at reliability "
                         f"0, so saturating it would take {blocks_needed:.3g} blocks, "
                         f"{blocks_needed * INPUT_BEATS:.3g} cycles at the full input rate")
        await self.finish()
        self.log_irq()


# RANDOM ACCESSES UNDER TRAFFIC
@pyuvm.test()
class RandomAccesses(RegisterTest):
    """Random reads, writes, W1C and wrong strobes at random times while blocks and protocol errors come in.

    CTRL.EN is cleared and set again now and then, which drops partial
    blocks, so only the counters and the lock step judge the blocks here.
    """

    seed = 9803
    count = 20
    bound = 20 * 100 + 4000

    def random_access(self):
        roll = self.rng.random()
        if roll < 0.45:
            return self.rng.choice(list(REGISTERS)), None, 0xF
        if roll < 0.55:
            return "CTRL", int(self.rng.random() < 0.8), 0xF
        if roll < 0.75:
            return self.rng.choice(("ALPHA", "BETA", "IRQ_ENABLE", "IRQ_STATUS")), self.rng.getrandbits(32), 0xF
        if roll < 0.85:
            return self.rng.choice(list(REGISTERS)), self.rng.getrandbits(32), self.rng.choice(STROBES)
        return None, self.rng.getrandbits(32) if self.rng.random() < 0.5 else None, 0xF

    async def body(self):
        self.trace_irq()
        await self.access("CTRL", 1)
        await self.access("IRQ_ENABLE", 3)
        for number in range(self.count):
            if number % 5 == 4:
                self.send_beats(self.stray_beats(self.rng.randint(1, 3)))
            block = self.correctable() if self.rng.random() < 0.5 else self.uncorrectable(self.rng.uniform(1.0, 4.0))
            self.send_beats(self.block_beats(block[1]))
        transfers = 0
        while not self.env.lockstep.queue.empty():
            name, value, strobe = self.random_access()
            if name is None:
                word = self.rng.choice([word for word in range(0, 0x100, 4) if word not in ADDRESS_MAP])
                await self.access(address=word + self.rng.randrange(4), value=value)
            else:
                await self.access(name, value, strobe)
            transfers += 1
            await self.cycles(self.rng.randint(0, 6))
        await self.access("CTRL", 1)
        await self.finish(check_sent=False)
        self.logger.info(f"{transfers} random transfers, {len(self.predictor.blocks)} blocks taken of {self.count} "
                         f"sent, {len(self.predictor.protocol_errors)} protocol errors")
        self.log_irq()
