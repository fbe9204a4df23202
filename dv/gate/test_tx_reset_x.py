import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

CLOCK_PERIOD_PS = 2222
RESET_EDGES = 8
ASSERTED_AFTER_EDGES = 2  # block flag at the first edge, internal reset at the second
IDLE_CYCLES = 300  # longer than the 256-cycle drain after preset_ni
RUN_LIMIT = 2000
TRAFFIC_CYCLES = 300
APB_WAIT_LIMIT = 16
SEED = 5302
ERRORS_KEPT = 20

NUM_SLOTS = 8
NUM_LANES = 32
BLOCK_BITS = 257

WATCHED = ("blk_ready_o", "lane_data_o", "pready_o", "pslverr_o", "irq_o")

# Registers
ID = 0x000
ID_VALUE = 0x4B50_4654
DRAINING = 0x01C
IRQ_ENABLE = 0x024
GRP_CFG = 0x100
GRP_STATUS = 0x104

# Group 0 as one 100G PHY on slice 0, M = 4, GID 0x05
GROUP_CONFIG = 1 | 1 << 4 | 4 << 16 | 0x05 << 24


def known(value):
    return all(bit in "01" for bit in str(value))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(SEED)
        self.cycle = 0
        self.phase = "reset from X"
        self.watching = False
        self.unknown = []
        self.unknown_count = 0
        self.errors = []
        self.blocks = 0
        self.in_rst = False
        self.in_preset = False
        self.traffic = False

    def error(self, message):
        self.dut._log.error(f"cycle {self.cycle}: {message}")
        self.errors.append(f"cycle {self.cycle}: {message}")

    # INPUTS
    def drive_idle(self):
        dut = self.dut
        dut.blk_data_i.value = 0
        dut.blk_valid_i.value = 0
        dut.lane_ready_i.value = 0
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0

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
        values = {name: getattr(dut, name).value for name in WATCHED}
        for name, value in values.items():
            if not known(value):
                self.unknown_count += 1
                if len(self.unknown) < ERRORS_KEPT:
                    shown = value if len(value) <= 32 else f"{str(value).count('x')} bits X, {str(value).count('z')} Z"
                    self.unknown.append(f"cycle {self.cycle} ({self.phase}): {name} = {shown}")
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

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    # APB
    async def apb(self, address, wdata=None, limit=APB_WAIT_LIMIT):
        """One transfer, driven at falling edges. Returns (rdata, slverr) or None on a time-out."""
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(wdata is not None)
        dut.paddr_i.value = address
        dut.pwdata_i.value = wdata or 0
        dut.pstrb_i.value = 0xF
        await FallingEdge(dut.clk_i)
        dut.penable_i.value = 1
        result = None
        for _ in range(limit):
            await ReadOnly()
            ready = dut.pready_o.value
            if known(ready) and int(ready) == 1:
                rdata = dut.prdata_o.value
                slverr = dut.pslverr_o.value
                result = (int(rdata) if known(rdata) else None, not known(slverr) or int(slverr) == 1)
            await FallingEdge(dut.clk_i)
            if result is not None:
                break
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.pstrb_i.value = 0
        if result is None:
            self.error(f"APB transfer to 0x{address:03x} not completed in {limit} cycles")
        return result

    async def read(self, address):
        result = await self.apb(address)
        if result is None:
            return None
        rdata, slverr = result
        if slverr or rdata is None:
            self.error(f"read of 0x{address:03x} gave {rdata} with pslverr {slverr}")
            return None
        return rdata

    async def write(self, address, value):
        result = await self.apb(address, value)
        if result is not None and result[1]:
            self.error(f"write of 0x{value:08x} to 0x{address:03x} refused")

    # STEPS
    async def reset(self, names):
        dut = self.dut
        for name in names:
            getattr(dut, name).value = 0
        await self.cycles(ASSERTED_AFTER_EDGES)
        self.in_rst = "rst_ni" in names
        self.in_preset = "preset_ni" in names
        self.watching = True
        await self.cycles(RESET_EDGES - ASSERTED_AFTER_EDGES)
        for name in names:
            getattr(dut, name).value = 1
        self.in_rst = False
        self.in_preset = False

    async def wait_drained(self):
        start = self.cycle
        while self.cycle - start < IDLE_CYCLES:
            if await self.read(DRAINING) == 0:
                return True
        self.error("groups still draining")
        return False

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
    bench.drive_idle()
    dut.rst_ni.value = 0
    dut.preset_ni.value = 0
    dut.clk_i.value = 0
    await Timer(CLOCK_PERIOD_PS, "ps")
    Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
    cocotb.start_soon(bench.run_cycles())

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
    bench.phase = "preset_ni pulse"
    dut.preset_ni.value = 0
    read = cocotb.start_soon(bench.apb(ID, limit=RESET_EDGES + 8))
    await bench.cycles(ASSERTED_AFTER_EDGES)
    bench.in_preset = True
    await bench.cycles(RESET_EDGES - ASSERTED_AFTER_EDGES)
    dut.preset_ni.value = 1
    bench.in_preset = False
    bench.phase = "after preset_ni"
    result = await read
    if result != (ID_VALUE, False):
        bench.error(f"read of ID waiting through preset_ni gave {result}")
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
    for line in bench.unknown:
        dut._log.error(line)
    assert not bench.unknown_count, f"{bench.unknown_count} samples of a watched output were X or Z"
    assert not bench.errors, f"{len(bench.errors)} failed checks, the first: {bench.errors[0]}"
