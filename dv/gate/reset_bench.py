import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

CLOCK_PERIOD_PS = 2222
RESET_EDGES = 8
ASSERTED_AFTER_EDGES = 3  # block flag at the second low edge, internal reset at the third
IDLE_CYCLES = 300  # longer than the 256-cycle drain after preset_ni
TRAFFIC_CYCLES = 300
APB_WAIT_LIMIT = 16
ERRORS_KEPT = 20

# Registers both blocks hold at the same address
ID = 0x000
DRAINING = 0x01C
GRP_CFG = 0x100
GRP_STATUS = 0x104


def known(value):
    return all(bit in "01" for bit in str(value))


class ResetBench:
    """Reset, APB and unknown-value bookkeeping of a reset check from unknown state."""

    watched = ()

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.phase = "reset from X"
        self.watching = False
        self.unknown = []
        self.unknown_count = 0
        self.errors = []
        self.blocks = 0
        self.in_rst = False
        self.in_preset = False

    def error(self, message):
        self.dut._log.error(f"cycle {self.cycle}: {message}")
        self.errors.append(f"cycle {self.cycle}: {message}")

    def sample_outputs(self):
        """Values of the watched outputs, with every unknown one recorded."""
        values = {name: getattr(self.dut, name).value for name in self.watched}
        for name, value in values.items():
            if not known(value):
                self.unknown_count += 1
                if len(self.unknown) < ERRORS_KEPT:
                    shown = value if len(value) <= 32 else f"{str(value).count('x')} bits X, {str(value).count('z')} Z"
                    self.unknown.append(f"cycle {self.cycle} ({self.phase}): {name} = {shown}")
        return values

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    # APB
    def drive_apb_idle(self):
        dut = self.dut
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0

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
    async def power_up(self):
        """Clock low for one period with both resets low, then the clock and the per-cycle task."""
        dut = self.dut
        self.drive_apb_idle()
        self.drive_idle()
        dut.rst_ni.value = 0
        dut.preset_ni.value = 0
        dut.clk_i.value = 0
        await Timer(CLOCK_PERIOD_PS, "ps")
        Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        cocotb.start_soon(self.run_cycles())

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

    async def preset_with_read(self, id_value):
        """preset_ni alone, with a read of ID started one cycle later and waiting through it."""
        dut = self.dut
        self.phase = "preset_ni pulse"
        dut.preset_ni.value = 0

        # A read set up at the first low edge would still complete before the internal reset.
        await self.cycles(1)
        read = cocotb.start_soon(self.apb(ID, limit=RESET_EDGES + 8))
        await self.cycles(ASSERTED_AFTER_EDGES - 1)
        self.in_preset = True
        await self.cycles(RESET_EDGES - ASSERTED_AFTER_EDGES)
        if read.done():
            self.error("read of ID completed before preset_ni was released")
        dut.preset_ni.value = 1
        self.in_preset = False
        self.phase = "after preset_ni"
        result = await read
        if result != (id_value, False):
            self.error(f"read of ID waiting through preset_ni gave {result}")

    async def wait_drained(self):
        start = self.cycle
        while self.cycle - start < IDLE_CYCLES:
            if await self.read(DRAINING) == 0:
                return True
        self.error("groups still draining")
        return False

    def report(self):
        for line in self.unknown:
            self.dut._log.error(line)
        assert not self.unknown_count, f"{self.unknown_count} samples of a watched output were X or Z"
        assert not self.errors, f"{len(self.errors)} failed checks, the first: {self.errors[0]}"
