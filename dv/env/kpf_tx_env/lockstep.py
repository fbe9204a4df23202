import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, Timer

from kpf_env.report import ErrorLog
from kpf_env.signals import CLOCK_PERIOD_PS, read_packed, timebase
from kpf_model.format import BLOCK_BITS
from kpf_model.tx_framer import ADDRESS_MAP, LANES, SLOTS, ApbSample

from .stimulus import AllReady, AlwaysValid

LANE_MASK = (1 << 60) - 1
JUNK = int("A5" * 33, 16) & ((1 << BLOCK_BITS) - 1)
HALF_PERIOD_PS = CLOCK_PERIOD_PS // 2
EDGE_GUARD_PS = 40                   # closest a reset change may come to a rising edge
RESETS = ("rst_ni", "preset_ni")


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
        self.levels = dict.fromkeys(RESETS, 0)     # reset levels sampled at the coming rising edge
        self.reset_plan = []             # [edge, name, level, lead in ps, pin driven] not yet sampled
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

    def change_reset(self, name, level, edge, lead_ps=HALF_PERIOD_PS):
        """Set rst_ni or preset_ni to level lead_ps before rising edge `edge`, the first edge to sample it."""
        if name not in RESETS:
            raise ValueError(f"{name} is not a reset input")
        if not EDGE_GUARD_PS <= lead_ps <= CLOCK_PERIOD_PS - EDGE_GUARD_PS:
            raise ValueError(f"a lead of {lead_ps} ps is within {EDGE_GUARD_PS} ps of a rising edge")
        earliest = self.earliest_reset_edge(name, lead_ps)
        if edge < earliest:
            raise ValueError(f"{name} can change {lead_ps} ps before edge {earliest} at the earliest, not {edge}")
        self.reset_plan.append([edge, name, level, lead_ps, False])

    def earliest_reset_edge(self, name, lead_ps=HALF_PERIOD_PS):
        """First edge for which a reset change with this lead can still be planned, after those already planned."""
        edge = timebase().cycle() + (1 if lead_ps <= HALF_PERIOD_PS else 2)
        planned = [change[0] for change in self.reset_plan if change[1] == name]
        return max([edge] + [last + 1 for last in planned])

    def apply_resets(self, t):
        # A change that falls before the next falling edge is driven now
        # after its delay, and the model takes the level from its edge on.
        for change in self.reset_plan:
            edge, name, level, lead, driven = change
            delay = (edge - t) * CLOCK_PERIOD_PS + HALF_PERIOD_PS - lead
            if not driven and delay < CLOCK_PERIOD_PS:
                if delay < 0:
                    self.errors(f"cycle {t}: the change of {name} for edge {edge} came too late to drive")
                cocotb.start_soon(self.set_pin(name, level, max(delay, 0)))
                change[4] = True
            if edge == t:
                self.levels[name] = level
        self.reset_plan = [change for change in self.reset_plan if change[0] > t]

    async def set_pin(self, name, level, delay):
        if delay:
            await Timer(delay, "ps")
        getattr(self.dut, name).value = level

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
        # the reset synchronizers clear the design at the third edge, so the
        # outputs are unknown before that
        compare_from = model.cycle + 3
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
            self.apply_resets(t)

            result = model.edge(valid, lane_ready, sample, self.levels["rst_ni"], self.levels["preset_ni"])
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
