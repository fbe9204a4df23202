import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from kpf_env.report import ErrorLog
from kpf_env.signals import read_packed, timebase
from kpf_model.format import BLOCK_BITS
from kpf_model.tx_framer import ADDRESS_MAP, LANES, SLOTS, ApbSample

from .stimulus import AllReady, AlwaysValid

LANE_MASK = (1 << 60) - 1
JUNK = int("A5" * 33, 16) & ((1 << BLOCK_BITS) - 1)


class LockStep(pyuvm.uvm_component):
    """Drive the block and lane inputs, and compare the outputs with the model in every cycle.

    At each falling edge the outputs of the cycle are read and compared,
    then the inputs for the rising edge that ends it are driven and the
    model takes that edge with the same inputs and the APB bus as sampled.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.errors = ErrorLog(keep=30)
        self.model = None
        self.valid = [AlwaysValid() for _ in range(SLOTS)]
        self.ready = AllReady()
        self.rst_n = 0
        self.preset_n = 0
        self.hooks = []                  # called with the cycle number before the inputs are driven
        self.transfers = []              # APB transfers the model checked
        self.cycles = 0
        self.lane_errors = 0
        self.ready_errors = 0
        self.irq_errors = 0
        self.driven = {}
        self.task = None

    def start(self, model):
        self.model = model
        self.task = cocotb.start_soon(self.run())

    def drive(self, handle, name, value):
        if self.driven.get(name) != value:
            handle.value = value
            self.driven[name] = value

    async def run(self):
        dut = self.dut
        model = self.model
        clock = timebase()
        lane_handle, ready_handle, irq_handle = dut.lane_data_o, dut.blk_ready_o, dut.irq_o
        data_handle, valid_handle, lane_ready_handle = dut.blk_data_i, dut.blk_valid_i, dut.lane_ready_i
        psel_handle = dut.psel_i
        streams = [slot.stream for slot in model.slots]
        shown = [None] * SLOTS
        parts = [0] * SLOTS
        await FallingEdge(dut.clk_i)
        model.cycle = clock.cycle()
        # the reset synchronizers clear the design at the second edge, so the
        # outputs are unknown before that
        compare_from = model.cycle + 2
        while True:
            t = clock.cycle()
            if t != model.cycle:
                self.errors(f"cycle {t}: the model is at cycle {model.cycle}")
                model.cycle = t

            # OUTPUTS
            lane, lane_x = read_packed(lane_handle)
            ready, ready_x = read_packed(ready_handle)
            irq, irq_x = read_packed(irq_handle)
            expected_lane, expected_ready, must, may = model.outputs()
            if t < compare_from:
                lane = expected_lane
                ready = expected_ready
                irq = must
                lane_x = ready_x = irq_x = False
            if lane_x or ready_x or irq_x:
                self.errors(f"cycle {t}: unknown bits on lane_data_o {lane_x}, blk_ready_o {ready_x}, irq_o {irq_x}")
            if lane != expected_lane:
                self.lane_mismatch(t, lane, expected_lane)
            if ready != expected_ready:
                self.ready_errors += 1
                self.errors(f"cycle {t}: blk_ready_o 0x{ready:02x}, expected 0x{expected_ready:02x}")
            if (must and not irq) or (irq and not may):
                self.irq_errors += 1
                self.errors(f"cycle {t}: irq_o {irq}, expected {'1' if must else '0'}")

            # APB
            sample = None
            if read_packed(psel_handle)[0]:
                sample = ApbSample(
                    1, read_packed(dut.penable_i)[0], read_packed(dut.pwrite_i)[0], read_packed(dut.paddr_i)[0],
                    read_packed(dut.pwdata_i)[0], read_packed(dut.pstrb_i)[0], read_packed(dut.pready_o)[0])
                if sample.penable and sample.pready:
                    sample.prdata = read_packed(dut.prdata_o)[0]
                    sample.pslverr = read_packed(dut.pslverr_o)[0]

            # INPUTS
            for hook in self.hooks:
                hook(t)
            valid = 0
            for slot in range(SLOTS):
                bit = self.valid[slot](t)
                index = model.slots[slot].accepted
                key = index if bit else -1 - index
                if shown[slot] != key:
                    block = streams[slot].value(index)
                    parts[slot] = (block if bit else block ^ JUNK) << (BLOCK_BITS * slot)
                    shown[slot] = key
                valid |= bit << slot
            data = 0
            for part in parts:
                data |= part
            lane_ready = self.ready(t)
            self.drive(data_handle, "data", data)
            self.drive(valid_handle, "valid", valid)
            self.drive(lane_ready_handle, "lane_ready", lane_ready)
            self.drive(dut.rst_ni, "rst_ni", self.rst_n)
            self.drive(dut.preset_ni, "preset_ni", self.preset_n)

            result = model.edge(valid, lane_ready, sample, self.rst_n, self.preset_n)
            if result is not None:
                self.transfers.append(result)
                for message in result.errors:
                    self.errors(message)
            self.cycles += 1
            await FallingEdge(dut.clk_i)

    def lane_mismatch(self, t, seen, expected):
        self.lane_errors += 1
        if self.lane_errors > 8:
            self.errors(f"cycle {t}: lane words differ")
            return
        lanes = []
        for lane in range(LANES):
            a = (seen >> (60 * lane)) & LANE_MASK
            b = (expected >> (60 * lane)) & LANE_MASK
            if a != b:
                lanes.append(f"lane {lane} 0x{a:015x} expected 0x{b:015x}")
        self.errors(f"cycle {t}: " + ", ".join(lanes[:4]) + (f" and {len(lanes) - 4} more lanes" if len(lanes) > 4 else ""))

    def summary(self):
        return (f"{self.cycles} cycles compared, {self.lane_errors} with lane word errors, "
                f"{self.ready_errors} with blk_ready_o errors, {self.irq_errors} with irq_o errors")

    def check_phase(self):
        self.errors.dump(self.logger, "lock step")
        assert not self.errors, f"{len(self.errors)} lock step errors: {self.summary()}"


def register_name(address):
    name, index = ADDRESS_MAP.get(address & 0xFFC, ("unmapped", 0))
    return f"{name}[{index}]"
