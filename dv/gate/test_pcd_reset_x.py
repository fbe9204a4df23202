from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge
from kpf_model.pcd_code import PcdCode, code_size_of_beat, decode_block, pack_input_beats, unpack_output_beats, with_errors
from kpf_model.pcd_regs import ID_VALUE, IRQ_PROTO, address_of
from reset_bench import ERRORS_KEPT, ID, ResetBench, known

SEED = 5303
BLOCK_EDGES = 64  # complete blocks must end at least this far apart below r = 7
ERRORS = 3  # wrong bits a block, at low reliability
SETTLE_CYCLES = 16
OUTPUT_LIMIT = 320  # last input beat to last output beat, above the latency bound of 256
QUIET_CYCLES = 300


class Bench(ResetBench):
    watched = ("out_valid_o", "out_start_o", "out_end_o", "out_uncorr_o", "pready_o", "pslverr_o", "irq_o")
    flags = ("out_start_o", "out_end_o", "out_uncorr_o")

    def __init__(self, dut):
        super().__init__(dut)
        self.code = PcdCode(code_size_of_beat(len(dut.in_data_i)))
        self.rng = np.random.default_rng(SEED)
        self.beats = deque()  # (start, data) or None for an idle cycle
        self.expected = []  # model results of the blocks whose output is awaited, in order
        self.seen = []  # (information bits, uncorrectable) of every complete output block
        self.leaving = None  # output beats of the block now leaving
        self.leaving_uncorr = set()

    # INPUTS
    def drive_idle(self):
        dut = self.dut
        dut.in_valid_i.value = 0
        dut.in_start_i.value = 0
        dut.in_data_i.value = 0

    def send_block(self):
        """Queue one block with a few wrong bits, followed by idle cycles up to the block spacing."""
        code = self.code
        bits = code.encode_block(code.random_info(self.rng))
        soft, _ = with_errors(bits, ERRORS, self.rng, q_wrong=2, q_right=7)
        beats = pack_input_beats(code, soft)
        self.beats.extend((place == 0, data) for place, data in enumerate(beats))
        self.beats.extend([None] * (BLOCK_EDGES - len(beats)))
        return decode_block(code, soft)

    def send_blocks(self, count):
        self.expected.extend(self.send_block() for _ in range(count))

    def drop_traffic(self):
        self.beats.clear()
        self.expected.clear()
        self.seen.clear()
        self.leaving = None

    # EVERY CYCLE
    async def run_cycles(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.watching:
                self.check_outputs()
            beat = self.beats.popleft() if self.beats else None
            dut.in_valid_i.value = int(beat is not None)
            dut.in_start_i.value = int(beat is not None and beat[0])
            dut.in_data_i.value = beat[1] if beat is not None else 0

    def check_outputs(self):
        dut = self.dut
        values = self.sample_outputs()
        if self.in_rst:
            for name in ("out_valid_o",) + self.flags:
                if known(values[name]) and int(values[name]) != 0:
                    self.error(f"{name} not zero during rst_ni")
        if self.in_preset:
            for name in ("pready_o", "irq_o"):
                if known(values[name]) and int(values[name]) != 0:
                    self.error(f"{name} not zero during preset_ni")
        ready = values["pready_o"]
        if known(ready) and int(ready) == 1 and not known(dut.prdata_o.value):
            self.unknown_count += 1
            if len(self.unknown) < ERRORS_KEPT:
                self.unknown.append(f"cycle {self.cycle} ({self.phase}): prdata_o unknown with pready_o high")
        if all(known(values[name]) for name in ("out_valid_o",) + self.flags):
            self.take_output({name: int(values[name]) for name in ("out_valid_o",) + self.flags})

    def take_output(self, values):
        dut = self.dut
        if not values["out_valid_o"]:
            if any(values[name] for name in self.flags):
                self.error("an output flag is high without out_valid_o")
            return
        if values["out_start_o"]:
            if self.leaving is not None:
                self.error("a block started before the last one ended")
            self.leaving = []
            self.leaving_uncorr = set()
        if self.leaving is None:
            self.error("an output beat outside a block")
            return
        data = dut.out_data_o.value
        if not known(data):
            self.error("out_data_o unknown on an output beat")
            self.leaving = None
            return
        self.leaving.append(int(data))
        self.leaving_uncorr.add(values["out_uncorr_o"])
        if values["out_end_o"]:
            if len(self.leaving) != self.code.k // 2 or len(self.leaving_uncorr) != 1:
                self.error(f"output block of {len(self.leaving)} beats, uncorrectable flags {self.leaving_uncorr}")
            self.seen.append((unpack_output_beats(self.code, self.leaving), self.leaving_uncorr == {1}))
            self.leaving = None

    # CHECKS
    async def expect_outputs(self, what):
        """Wait for the queued input to go out and its blocks to leave, and compare them with the model."""
        while self.beats:
            await self.cycles(1)
        limit = self.cycle + OUTPUT_LIMIT
        while len(self.seen) < len(self.expected) and self.cycle < limit:
            await self.cycles(1)
        await self.cycles(2)
        if len(self.seen) != len(self.expected):
            self.error(f"{what}: {len(self.seen)} blocks left, {len(self.expected)} expected")
        for number, ((info, uncorr), result) in enumerate(zip(self.seen, self.expected)):
            if not np.array_equal(info, result.info) or uncorr != result.uncorr:
                self.error(f"{what}: output block {number} differs from the model's decoding")
        self.dut._log.info(f"{what}: {len(self.seen)} blocks left and compared by cycle {self.cycle}, "
                           f"{sum(result.corrected for result in self.expected)} bits corrected by the model")
        count = len(self.seen)
        self.expected.clear()
        self.seen.clear()
        return count

    async def expect_register(self, name, value):
        read = await self.read(address_of(name))
        if read != value:
            self.error(f"{name} read {read}, expected {value}")

    def expect_irq(self, level):
        irq = self.dut.irq_o.value
        if not known(irq) or int(irq) != level:
            self.error(f"irq_o is {irq}, expected {level}")


@cocotb.test()
async def reset_from_x(dut):
    bench = Bench(dut)
    dut._log.info(f"decoder at r = {bench.code.r}")
    await bench.power_up()

    # (a) both resets from X
    await bench.reset(("rst_ni", "preset_ni"))
    bench.phase = "after both resets"
    await bench.cycles(SETTLE_CYCLES)
    if await bench.read(ID) != ID_VALUE:
        bench.error(f"ID does not read 0x{ID_VALUE:08X}")
    await bench.expect_register("CODE", bench.code.r)
    await bench.write(address_of("IRQ_ENABLE"), IRQ_PROTO)
    await bench.write(address_of("CTRL"), 1)

    # Blocks, with a stray beat after the first for a protocol error
    bench.phase = "traffic"
    bench.send_blocks(1)
    bench.beats.append((False, 0))
    bench.send_blocks(3)
    delivered = await bench.expect_outputs("after both resets")
    await bench.expect_register("BLOCKS", delivered)
    await bench.expect_register("PROTO_ERRORS", 1)
    bench.expect_irq(1)

    # (b) rst_ni alone, in mid-traffic
    bench.send_blocks(3)
    await bench.cycles(BLOCK_EDGES + bench.code.n // 4)
    bench.phase = "rst_ni pulse"
    bench.drop_traffic()
    await bench.reset(("rst_ni",))
    bench.phase = "after rst_ni"
    await bench.cycles(SETTLE_CYCLES)
    bench.expect_irq(1)
    bench.send_blocks(2)
    delivered = await bench.expect_outputs("after rst_ni")
    await bench.expect_register("BLOCKS", delivered)

    # (c) preset_ni alone, with a complete block in flight and a read waiting through it
    bench.send_blocks(1)
    while bench.beats:
        await bench.cycles(1)
    await bench.preset_with_read(ID_VALUE)
    bench.expect_irq(0)
    for name in ("CTRL", "IRQ_STATUS", "IRQ_ENABLE", "BLOCKS"):
        await bench.expect_register(name, 0)
    delivered = await bench.expect_outputs("through preset_ni")
    await bench.expect_register("BLOCKS", delivered)

    # Disabled, then enabled again
    bench.phase = "disabled"
    bench.send_block()
    while bench.beats:
        await bench.cycles(1)
    await bench.cycles(QUIET_CYCLES)
    if bench.seen:
        bench.error(f"{len(bench.seen)} blocks left after a block sent while disabled")
    bench.seen.clear()
    bench.phase = "enabled again"
    await bench.write(address_of("CTRL"), 1)
    bench.send_blocks(1)
    delivered = await bench.expect_outputs("enabled again")
    await bench.expect_register("BLOCKS", delivered)

    dut._log.info(f"{bench.cycle} cycles, {bench.unknown_count} unknown output samples")
    bench.report()
