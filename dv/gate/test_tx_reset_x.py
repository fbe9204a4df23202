import random

import cocotb
from cocotb.triggers import FallingEdge
from reset_bench import GRP_CFG, GRP_STATUS, ID, IDLE_CYCLES, TRAFFIC_CYCLES, ResetBench, known

RUN_LIMIT = 2000
SEED = 5302

NUM_SLOTS = 8
NUM_LANES = 32
BLOCK_BITS = 257

# Registers
ID_VALUE = 0x4B50_4654
IRQ_ENABLE = 0x024

# Group 0 as one 100G PHY on slice 0, M = 4, GID 0x05
GROUP_CONFIG = 1 | 1 << 4 | 4 << 16 | 0x05 << 24


class Bench(ResetBench):
    watched = ("blk_ready_o", "lane_data_o", "pready_o", "pslverr_o", "irq_o")

    def __init__(self, dut):
        super().__init__(dut)
        self.rng = random.Random(SEED)
        self.traffic = False

    # INPUTS
    def drive_idle(self):
        dut = self.dut
        dut.blk_data_i.value = 0
        dut.blk_valid_i.value = 0
        dut.lane_ready_i.value = 0

    def start_traffic(self):
        self.dut.blk_valid_i.value = (1 << NUM_SLOTS) - 1
        self.dut.lane_ready_i.value = (1 << NUM_LANES) - 1
        self.traffic = True

    # EVERY CYCLE
    async def run_cycles(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.watching:
                self.check_outputs()
            if self.traffic:
                dut.blk_data_i.value = self.rng.getrandbits(NUM_SLOTS * BLOCK_BITS)

    def check_outputs(self):
        dut = self.dut
        values = self.sample_outputs()
        if self.in_rst:
            for name in ("blk_ready_o", "lane_data_o"):
                if known(values[name]) and int(values[name]) != 0:
                    self.error(f"{name} not zero during rst_ni")
        if self.in_preset:
            for name in ("blk_ready_o", "pready_o", "irq_o"):
                if known(values[name]) and int(values[name]) != 0:
                    self.error(f"{name} not zero during preset_ni")
        if known(values["blk_ready_o"]):
            self.blocks += bin(int(values["blk_ready_o"]) & int(dut.blk_valid_i.value)).count("1")

    async def wait_run(self):
        start = self.cycle
        while self.cycle - start < RUN_LIMIT:
            status = await self.read(GRP_STATUS)
            if status is not None and status & 1:
                self.dut._log.info(f"group 0 running at cycle {self.cycle}, {self.cycle - start} cycles")
                return True
        self.error(f"group 0 not running within {RUN_LIMIT} cycles")
        return False

    async def expect_blocks(self):
        before = self.blocks
        await self.cycles(TRAFFIC_CYCLES)
        taken = self.blocks - before
        self.dut._log.info(f"{taken} blocks accepted in {TRAFFIC_CYCLES} cycles")
        if taken == 0:
            self.error(f"no block accepted in {TRAFFIC_CYCLES} cycles of running")


@cocotb.test()
async def reset_from_x(dut):
    bench = Bench(dut)
    await bench.power_up()

    # (a) both resets from X
    await bench.reset(("rst_ni", "preset_ni"))
    bench.phase = "after both resets"
    await bench.cycles(IDLE_CYCLES)
    if await bench.read(ID) != ID_VALUE:
        bench.error("ID does not read 0x4B504654")
    await bench.write(IRQ_ENABLE, 0x00FF_FFFF)
    await bench.wait_drained()

    # Traffic on group 0
    bench.start_traffic()
    await bench.write(GRP_CFG, GROUP_CONFIG)
    bench.phase = "traffic"
    if await bench.wait_run():
        await bench.expect_blocks()

    # (b) rst_ni alone
    bench.phase = "rst_ni pulse"
    await bench.reset(("rst_ni",))
    bench.phase = "after rst_ni"
    if await bench.wait_run():
        await bench.expect_blocks()

    # (c) preset_ni alone, with a read waiting through it
    await bench.preset_with_read(ID_VALUE)
    await bench.wait_drained()
    if await bench.read(GRP_CFG) != 0:
        bench.error("GRP_CFG not cleared by preset_ni")
    before = bench.blocks
    await bench.cycles(TRAFFIC_CYCLES)
    if bench.blocks != before:
        bench.error("blocks accepted after the group was disabled and drained")
    lanes = dut.lane_data_o.value
    if not known(lanes) or int(lanes) != 0:
        bench.error("lanes not sending zeros after the group was disabled and drained")

    dut._log.info(f"{bench.cycle} cycles, {bench.blocks} blocks accepted, {bench.unknown_count} unknown output samples")
    bench.report()
