import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge
from kpf_model.line import LineDriver, group_plans
from kpf_model.tx import GroupConfig, TxGroup
from reset_bench import GRP_CFG, GRP_STATUS, ID, IDLE_CYCLES, TRAFFIC_CYCLES, ResetBench, known

DEC_LATENCY = 16  # reset value of the register
RUN_LIMIT = 8000
SEED = 5301
FRAMES = 120

# Registers
ID_VALUE = 0x4B50_4652
IRQ_ENABLES = (0x024, 0x02C, 0x034)
STATE_RUN = 3


class Bench(ResetBench):
    watched = ("blk_valid_o", "blk_sof_o", "blk_err_o", "dec_valid_o", "pready_o", "pslverr_o", "irq_o")

    def __init__(self, dut):
        super().__init__(dut)
        self.line = None
        self.echo = False

    # INPUTS
    def drive_idle(self):
        dut = self.dut
        dut.lane_data_i.value = 0
        dut.lane_valid_i.value = 0
        dut.dec_data_i.value = 0
        dut.dec_valid_i.value = 0
        dut.dec_uncorr_i.value = 0

    # EVERY CYCLE
    async def run_cycles(self):
        dut = self.dut
        history = deque()
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.watching:
                self.check_outputs()
            if self.line is not None:
                data, valid = self.line.next_values()
                dut.lane_data_i.value = data
                dut.lane_valid_i.value = valid
            if self.echo:
                history.append((dut.dec_data_o.value, dut.dec_valid_o.value))
                if len(history) > DEC_LATENCY:
                    data, valid = history.popleft()
                    dut.dec_data_i.value = data
                    dut.dec_valid_i.value = valid

    def check_outputs(self):
        values = self.sample_outputs()
        if self.in_rst:
            for name in ("blk_valid_o", "dec_valid_o"):
                if known(values[name]) and int(values[name]) != 0:
                    self.error(f"{name} = {values[name]} during a reset")
        if self.in_preset and known(values["pready_o"]) and int(values["pready_o"]) != 0:
            self.error("pready_o high during preset_ni")
        if known(values["blk_valid_o"]):
            self.blocks += bin(int(values["blk_valid_o"])).count("1")

    async def wait_run(self):
        start = self.cycle
        while self.cycle - start < RUN_LIMIT:
            status = await self.read(GRP_STATUS)
            if status is not None and status & 3 == STATE_RUN:
                self.dut._log.info(f"group 0 in RUN at cycle {self.cycle}, {self.cycle - start} cycles")
                return True
        self.error(f"group 0 not in RUN within {RUN_LIMIT} cycles")
        return False

    async def expect_blocks(self):
        before = self.blocks
        await self.cycles(TRAFFIC_CYCLES)
        sent = self.blocks - before
        self.dut._log.info(f"{sent} blocks in {TRAFFIC_CYCLES} cycles")
        if sent == 0:
            self.error(f"no block sent in {TRAFFIC_CYCLES} cycles of RUN")


@cocotb.test()
async def reset_from_x(dut):
    bench = Bench(dut)
    await bench.power_up()

    # (a) both resets from X
    await bench.reset(("rst_ni", "preset_ni"))
    bench.phase = "after both resets"
    await bench.cycles(IDLE_CYCLES)
    if await bench.read(ID) != ID_VALUE:
        bench.error("ID does not read 0x4B504652")
    for address in IRQ_ENABLES:
        await bench.write(address, 0xFFFF_FFFF)
    await bench.wait_drained()

    # Traffic on group 0
    rng = random.Random(SEED)
    config = GroupConfig(0, 0, 1, 0, 4, 0x05)
    tx = TxGroup(config, rng).generate(FRAMES)
    bench.line = LineDriver(group_plans(tx, rng, shuffle=True, max_offset=59, max_delay=32))
    bench.echo = True
    await bench.write(GRP_CFG, config.register)
    bench.phase = "traffic"
    if await bench.wait_run():
        await bench.expect_blocks()

    # (b) rst_ni alone
    bench.phase = "rst_ni pulse"
    await bench.reset(("rst_ni",))
    bench.phase = "after rst_ni"
    await bench.cycles(TRAFFIC_CYCLES)

    # (c) preset_ni alone, with a read waiting through it
    await bench.preset_with_read(ID_VALUE)
    await bench.wait_drained()
    if await bench.read(GRP_CFG) != 0:
        bench.error("GRP_CFG not cleared by preset_ni")
    before = bench.blocks
    await bench.cycles(TRAFFIC_CYCLES)
    if bench.blocks != before:
        bench.error("blocks sent after the group was disabled and drained")

    dut._log.info(f"{bench.cycle} cycles, {bench.unknown_count} unknown output samples")
    bench.report()
