import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from kpf_model.line import LineDriver, group_plans
from kpf_model.tx import GroupConfig, TxGroup

CLOCK_PERIOD_PS = 2222
RESET_EDGES = 8
ASSERTED_AFTER_EDGES = 2  # block flag at the first edge, internal reset at the second
IDLE_CYCLES = 300  # longer than the 256-cycle drain after preset_ni
DEC_LATENCY = 16  # reset value of the register
RUN_LIMIT = 8000
TRAFFIC_CYCLES = 300
APB_WAIT_LIMIT = 16
SEED = 5301
FRAMES = 120
ERRORS_KEPT = 20

WATCHED = ("blk_valid_o", "blk_sof_o", "blk_err_o", "dec_valid_o", "pready_o", "pslverr_o", "irq_o")

# Registers
ID = 0x000
ID_VALUE = 0x4B50_4652
DRAINING = 0x01C
IRQ_ENABLES = (0x024, 0x02C, 0x034)
GRP_CFG = 0x100
GRP_STATUS = 0x104
STATE_RUN = 3


def known(value):
    return all(bit in "01" for bit in str(value))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.phase = "reset from X"
        self.watching = False
        self.unknown = []
        self.unknown_count = 0
        self.errors = []
        self.blocks = 0
        self.line = None
        self.echo = False
        self.in_rst = False
        self.in_preset = False

    def error(self, message):
        self.dut._log.error(f"cycle {self.cycle}: {message}")
        self.errors.append(f"cycle {self.cycle}: {message}")

    # INPUTS
    def drive_idle(self):
        dut = self.dut
        dut.lane_data_i.value = 0
        dut.lane_valid_i.value = 0
        dut.dec_data_i.value = 0
        dut.dec_valid_i.value = 0
        dut.dec_uncorr_i.value = 0
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0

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
        dut = self.dut
        values = {name: getattr(dut, name).value for name in WATCHED}
        for name, value in values.items():
            if not known(value):
                self.unknown_count += 1
                if len(self.unknown) < ERRORS_KEPT:
                    self.unknown.append(f"cycle {self.cycle} ({self.phase}): {name} = {value}")
        if self.in_rst:
            for name in ("blk_valid_o", "dec_valid_o"):
                if known(values[name]) and int(values[name]) != 0:
                    self.error(f"{name} = {values[name]} during a reset")
        if self.in_preset and known(values["pready_o"]) and int(values["pready_o"]) != 0:
            self.error("pready_o high during preset_ni")
        if known(values["blk_valid_o"]):
            self.blocks += bin(int(values["blk_valid_o"])).count("1")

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
        bench.error("blocks sent after the group was disabled and drained")

    dut._log.info(f"{bench.cycle} cycles, {bench.unknown_count} unknown output samples")
    for line in bench.unknown:
        dut._log.error(line)
    assert not bench.unknown_count, f"{bench.unknown_count} samples of a watched output were X or Z"
    assert not bench.errors, f"{len(bench.errors)} failed checks, the first: {bench.errors[0]}"
