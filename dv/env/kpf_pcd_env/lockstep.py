import hashlib

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, Timer

from kpf_env.report import ErrorLog
from kpf_env.signals import CLOCK_PERIOD_PS, read_packed, timebase
from kpf_model.pcd_predict import NO_EVENTS, PcdOutput, PcdPredictor
from kpf_model.pcd_regs import IDLE_BUS, ApbInputs, PcdRegs, register_name
from kpf_model.reset_sync import ResetSync

from .stimulus import InputQueue

HALF_PERIOD_PS = CLOCK_PERIOD_PS // 2
EDGE_GUARD_PS = 40                   # closest a reset change may come to a rising edge
RESETS = ("rst_ni", "preset_ni")
OUTPUT_FIELDS = ("valid", "start", "end", "uncorr", "data")
JUNK = int("5A" * 128, 16)

# Called as observer(lockstep, cycle, output, valid, start) once the models have
# taken each edge, with the output read from the ports at that edge.
step_observers = []


# RESETS
class ResetPlan:
    """Changes of rst_ni and preset_ni planned for exact edges, and the levels the models take."""

    def __init__(self, dut):
        self.dut = dut
        self.levels = dict.fromkeys(RESETS, 0)     # levels sampled at the coming edge
        self.changes = []                          # [edge, name, level, lead in ps, driven]

    def change(self, name, level, edge, lead_ps=HALF_PERIOD_PS):
        """Drive name to level lead_ps before rising edge `edge`, the first edge to sample it."""
        if name not in RESETS:
            raise ValueError(f"{name} is not a reset input")
        if not EDGE_GUARD_PS <= lead_ps <= CLOCK_PERIOD_PS - EDGE_GUARD_PS:
            raise ValueError(f"a lead of {lead_ps} ps is within {EDGE_GUARD_PS} ps of a rising edge")
        earliest = self.earliest(name, lead_ps)
        if edge < earliest:
            raise ValueError(f"{name} can change {lead_ps} ps before edge {earliest} at the earliest, not {edge}")
        self.changes.append([edge, name, level, lead_ps, False])

    def earliest(self, name, lead_ps=HALF_PERIOD_PS):
        """First edge for which a change with this lead can still be planned, after those already planned."""
        edge = timebase().cycle() + (1 if lead_ps <= HALF_PERIOD_PS else 2)
        planned = [change[0] for change in self.changes if change[1] == name]
        return max([edge] + [last + 1 for last in planned])

    def apply(self, cycle, errors):
        # A change that falls before the next falling edge is driven now
        # after its delay, and the models take the level from its edge on.
        for change in self.changes:
            edge, name, level, lead, driven = change
            delay = (edge - cycle) * CLOCK_PERIOD_PS + HALF_PERIOD_PS - lead
            if not driven and delay < CLOCK_PERIOD_PS:
                if delay < 0:
                    errors(f"cycle {cycle}: the change of {name} for edge {edge} came too late to drive")
                cocotb.start_soon(self.set_pin(name, level, max(delay, 0)))
                change[4] = True
            if edge == cycle:
                self.levels[name] = level
        self.changes = [change for change in self.changes if change[0] > cycle]

    async def set_pin(self, name, level, delay):
        if delay:
            await Timer(delay, "ps")
        getattr(self.dut, name).value = level


# OUTPUTS
class OutputMonitor:
    """Reads the data path outputs and irq_o once per cycle and keeps the edges of the beats seen."""

    def __init__(self, dut):
        self.dut = dut
        self.handles = [dut.out_valid_o, dut.out_start_o, dut.out_end_o, dut.out_uncorr_o, dut.out_data_o]
        self.beat_edges = []
        self.start_edges = []
        self.blocks = []                 # (data of each beat, uncorrectable flag) of every whole block seen
        self.current = None

    def sample(self, cycle):
        values = []
        unknown = []
        for name, handle in zip(OUTPUT_FIELDS, self.handles):
            value, x = read_packed(handle)
            values.append(value)
            if x:
                unknown.append(name)
        output = PcdOutput(*values)
        if output.valid:
            self.beat_edges.append(cycle)
            if output.start:
                self.start_edges.append(cycle)
                self.current = ([], output.uncorr)
            if self.current is not None:
                self.current[0].append(output.data)
                if output.end:
                    self.blocks.append(self.current)
                    self.current = None
        irq, irq_x = read_packed(self.dut.irq_o)
        if irq_x:
            unknown.append("irq")
        return output, irq, unknown


# MODELS
class Scoreboard:
    """The data path prediction and the register model, joined as the design joins its two domains.

    Each synchronizer's block flag keeps the other domain's values out. The
    register model folds its own flag into CTRL.EN and the tables it gives
    the data path, and while the data path flag stands the registers see no
    events and STATUS zero. The register flag holds back no events. Only
    the internal register reset loses them.
    """

    def __init__(self, r, start_edge, decode_cache=True):
        self.predictor = PcdPredictor(r, self.cached_decode if decode_cache else None, start_edge)
        self.regs = PcdRegs(r)
        self.rst = ResetSync()
        self.preset = ResetSync()
        self.cache = {}
        self.counted = dict(blocks=0, uncorr=0, corrected=0, proto=0)   # taken since the last register reset
        self.expected_apb = (0, 0, 0)
        self.apb_unchecked = ("pready", "prdata", "pslverr")
        self.expected_irq = 0
        self.register_resets = 0

    def cached_decode(self, soft, alpha, beta):
        key = (hashlib.blake2b(soft.tobytes(), digest_size=16).digest(), tuple(alpha), tuple(beta))
        if key not in self.cache:
            self.cache[key] = self.predictor.decode(soft, alpha, beta)
        return self.cache[key]

    def step(self, valid, start, data, apb, rst_level, preset_level):
        """Take one edge and return the data path output expected at it."""
        regs = self.regs
        output = self.predictor.step(valid, start, data, regs.en, regs.alpha_table, regs.beta_table,
                                     dp_reset=self.rst.internal)

        data_path_blocked = self.rst.flag
        events = NO_EVENTS if data_path_blocked else self.predictor.events_reaching
        status = (0, 0) if data_path_blocked else self.predictor.status_before
        registers_in_reset = self.preset.internal
        self.rst.edge(rst_level)
        change = self.preset.edge(preset_level)
        if registers_in_reset:
            regs.reset()
        else:
            regs.step(apb, events, data_path_blocked, status, blocked=self.preset.flag)
            self.count(events)

        if change == "asserted":
            regs.reset()
            self.register_resets += 1
            self.counted = dict.fromkeys(self.counted, 0)
        self.expected_apb = tuple(int(value) for value in regs.expected_apb())
        self.apb_unchecked = regs.apb_unchecked()
        self.expected_irq = int(regs.expected_irq())
        return output

    def count(self, events):
        if events.proto:
            self.counted["proto"] += 1
        if events.delivered:
            self.counted["blocks"] += 1
            self.counted["uncorr"] += int(events.uncorr)
            self.counted["corrected"] += events.corrected


# LOCK STEP
class LockStep(pyuvm.uvm_component):
    """Drives the data inputs and both resets, and compares every output with the models in every cycle.

    At each falling edge the outputs of the cycle are read, the inputs for
    the coming rising edge are driven, and the models take that edge with
    the same inputs and the APB bus as sampled. The APB master drives after
    the rising edge, so the bus read at the falling edge is the one the
    design samples next.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.errors = ErrorLog(keep=30)
        self.queue = InputQueue()
        self.resets = None
        self.monitor = None
        self.scoreboard = None
        self.hooks = []                  # called with the cycle number before the inputs are driven
        self.waiters = []                # [predicate, event] checked after the models take each edge
        self.listed = {}                 # errors listed by kind
        self.junk = True                 # idle cycles carry changing data and in_start_i
        self.compare_from = None
        self.cycles = 0
        self.beats_compared = 0
        self.output_errors = 0
        self.irq_errors = 0
        self.apb_errors = 0
        self.reads_compared = 0
        self.unknown_errors = 0
        self.driven = {}
        self.task = None

    def start(self, r, settle=3):
        dut = self.dut
        self.resets = ResetPlan(dut)
        self.monitor = OutputMonitor(dut)
        first = timebase().cycle() + 1
        self.scoreboard = Scoreboard(r, first)
        # the synchronizers in the design start unknown, so the outputs are
        # compared once both resets have been sampled low for a few edges
        self.compare_from = first + settle
        self.task = cocotb.start_soon(self.run())

    def drive(self, handle, name, value):
        if self.driven.get(name) != value:
            handle.value = value
            self.driven[name] = value

    def sample_apb(self):
        dut = self.dut
        if not read_packed(dut.psel_i)[0]:
            return IDLE_BUS
        return ApbInputs(1, read_packed(dut.penable_i)[0], read_packed(dut.pwrite_i)[0], read_packed(dut.paddr_i)[0],
                         read_packed(dut.pwdata_i)[0], read_packed(dut.pstrb_i)[0], read_packed(dut.pready_o)[0])

    async def run(self):
        dut = self.dut
        clock = timebase()
        scoreboard = self.scoreboard
        valid_handle, start_handle, data_handle = dut.in_valid_i, dut.in_start_i, dut.in_data_i
        idle_data = JUNK & ((1 << len(data_handle)) - 1)
        await FallingEdge(dut.clk_i)
        while True:
            t = clock.cycle()
            compare = t >= self.compare_from

            # OUTPUTS AND REGISTER SIDE
            seen, irq, unknown = self.monitor.sample(t)
            apb = self.sample_apb()
            if compare:
                if unknown:
                    self.unknown_errors += 1
                    self.error("unknown", f"cycle {t}: unknown bits on {', '.join(unknown)}")
                if irq != scoreboard.expected_irq:
                    self.irq_errors += 1
                    self.error("irq", f"cycle {t}: irq_o {irq}, expected {scoreboard.expected_irq}")
                if apb.psel and apb.penable:
                    self.compare_apb(t, apb)

            # INPUTS
            for hook in self.hooks:
                hook(t)
            beat = self.queue.next(t)
            if beat is not None:
                valid, start, data = 1, beat.start, beat.data
            elif self.junk:
                valid, start, data = 0, (t >> 1) & 1, idle_data if t & 1 else idle_data >> 1
            else:
                valid, start, data = 0, 0, 0
            self.drive(valid_handle, "valid", valid)
            self.drive(start_handle, "start", start)
            self.drive(data_handle, "data", data)
            self.resets.apply(t, self.errors)

            # MODELS
            expected = scoreboard.step(valid, start, data, apb, self.resets.levels["rst_ni"],
                                       self.resets.levels["preset_ni"])
            if compare:
                if seen != expected:
                    self.output_mismatch(t, seen, expected)
                elif expected.valid:
                    self.beats_compared += 1
            self.cycles += 1
            for observer in step_observers:
                observer(self, t, seen, valid, start)
            if self.waiters:
                self.wake()
            await FallingEdge(dut.clk_i)

    def wake(self):
        for waiter in self.waiters:
            if waiter[0]():
                waiter[1].set()
        self.waiters = [waiter for waiter in self.waiters if not waiter[1].is_set()]

    def error(self, kind, message, limit=12):
        """Count an error, and list the first `limit` of each kind."""
        listed = self.listed.get(kind, 0)
        self.listed[kind] = listed + 1
        if listed < limit:
            self.errors(message)
        else:
            self.errors.count += 1
            if listed == limit:
                self.errors.messages.append(f"further {kind} errors are counted, not listed")

    def compare_apb(self, t, apb):
        pready = apb.pready
        prdata, pslverr = read_packed(self.dut.prdata_o)[0], read_packed(self.dut.pslverr_o)[0]
        expected_ready, expected_data, expected_error = self.scoreboard.expected_apb
        unchecked = self.scoreboard.apb_unchecked
        name = register_name(apb.paddr)
        kind = "write" if apb.pwrite else "read"
        if "pready" not in unchecked and pready != expected_ready:
            self.apb_errors += 1
            self.error("apb", f"cycle {t}: {kind} of {name}: pready_o {pready}, expected {expected_ready}")
            return
        if not pready:
            return
        if "pslverr" not in unchecked and pslverr != expected_error:
            self.apb_errors += 1
            self.error("apb", f"cycle {t}: {kind} of {name}: pslverr_o {pslverr}, expected {expected_error}")
        if "prdata" not in unchecked:
            self.reads_compared += int(not apb.pwrite)
            if prdata != expected_data:
                self.apb_errors += 1
                self.error("apb", f"cycle {t}: {kind} of {name}: prdata_o 0x{prdata:08x}, "
                                  f"expected 0x{expected_data:08x}")

    def output_mismatch(self, t, seen, expected):
        self.output_errors += 1
        fields = []
        for name, a, b in zip(OUTPUT_FIELDS, seen, expected):
            if a != b:
                fields.append(f"out_{name}_o 0x{a:x} expected 0x{b:x}" if name == "data" else
                              f"out_{name}_o {a} expected {b}")
        self.error("output", f"cycle {t}: " + ", ".join(fields))

    def summary(self):
        return (f"{self.cycles} cycles compared, {self.beats_compared} output beats matched, "
                f"{self.reads_compared} APB reads compared, {self.output_errors} cycles with output errors, "
                f"{self.irq_errors} with irq_o errors, {self.apb_errors} APB errors")

    def check_phase(self):
        # the base test fails the run, after its own checks are listed too
        self.errors.dump(self.logger, "lock step")
