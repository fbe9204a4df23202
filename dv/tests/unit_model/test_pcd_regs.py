import random

import pytest

from kpf_model.pcd_code import ALPHA_RESET, BETA_RESET
from kpf_model.pcd_predict import PcdEvents
from kpf_model.pcd_regs import (
    ADDRESS_MAP,
    COUNTER_MAX,
    COUNTERS,
    ID_VALUE,
    REGISTERS,
    ApbInputs,
    PcdRegs,
    address_of,
    pack_table,
    unpack_table,
)
from kpf_model.reset_sync import ResetSync

PROTO = PcdEvents(proto=True)
UNCORR = PcdEvents(delivered=True, uncorr=True, corrected=37)
CLEAN = PcdEvents(delivered=True, corrected=5)


class Bench:
    """Steps the model with a one-wait-state master that waits on the model's own pready.

    The register reset's synchronizer runs here, as in the testbench, and
    starts as at power-on with preset_ni low.
    """

    def __init__(self, released=True):
        self.regs = PcdRegs()
        self.sync = ResetSync()
        self.events = {}                 # edge -> PcdEvents reaching the registers
        self.dp_block = set()
        self.status = {}                 # edge -> (receiving, busy)
        self.preset = {}                 # edge -> preset_ni level, 1 elsewhere
        self.irq = {}                    # edge -> irq_o in the cycle after it
        self.ready = {}                  # edge -> expected pready_o in the cycle after it
        if released:
            self.idle(4)

    @property
    def next_edge(self):
        return self.regs.edge + 1

    def step(self, bus=None):
        t = self.next_edge
        level = self.preset.get(t, 1)
        done = None
        in_reset = self.sync.internal
        change = self.sync.edge(level)
        if in_reset:
            self.regs.reset()
            self.regs.edge += 1
        else:
            done = self.regs.step(bus, self.events.get(t), t in self.dp_block, self.status.get(t, (0, 0)),
                                  self.sync.flag)
        if change == "asserted":
            self.regs.reset()
        self.irq[t] = self.regs.expected_irq()
        self.ready[t] = self.regs.expected_apb()[0]
        return done

    def idle(self, edges):
        for _ in range(edges):
            self.step()

    def until(self, edge):
        while self.next_edge < edge:
            self.step()

    def transfer(self, address, value=None, strobe=0xF, tolerant_ready=1):
        """Run one transfer from the next edge and return (completion, setup edge, expected prdata)."""
        write = value is not None
        setup = ApbInputs(1, 0, int(write), address, value or 0, strobe)
        setup_edge = self.next_edge
        self.step(setup)
        for _ in range(64):
            ready, rdata, slverr = self.regs.expected_apb()
            unchecked = self.regs.apb_unchecked()
            if "pready" in unchecked:
                ready = tolerant_ready
            if "prdata" in unchecked:
                rdata = None
            done = self.step(setup._replace(penable=1, pready=ready))
            if ready:
                assert done is not None
                assert done.slverr == slverr
                return done, setup_edge, rdata
        raise AssertionError("transfer never completed")

    def read(self, name):
        done, _, rdata = self.transfer(address_of(name))
        assert not done.slverr
        assert rdata == done.rdata
        return done.rdata

    def write(self, name, value, strobe=0xF):
        done, _, _ = self.transfer(address_of(name), value, strobe)
        return done


# RESET VALUES AND ACCESS
def test_reset_values():
    bench = Bench()
    expected = {name: spec[2] for name, spec in REGISTERS.items()}
    expected["CODE"] = 7
    for name, value in expected.items():
        assert bench.read(name) == value, name
    assert bench.regs.alpha_table == ALPHA_RESET
    assert bench.regs.beta_table == BETA_RESET
    assert bench.regs.en == 0
    assert ID_VALUE == 0x4B50_4344


def test_table_layout():
    assert unpack_table(0x8765_4320) == ALPHA_RESET
    assert unpack_table(0xFEDC_A864) == BETA_RESET
    assert pack_table(BETA_RESET) == 0xFEDC_A864


def test_one_wait_state():
    bench = Bench()
    done, setup, rdata = bench.transfer(address_of("ID"))
    assert done.edge == setup + 2
    assert bench.ready[setup] == 0
    assert bench.ready[setup + 1] == 1
    assert rdata == ID_VALUE


def test_read_write_types():
    bench = Bench()
    for name in ("CTRL", "ALPHA", "BETA", "IRQ_ENABLE"):
        bench.write(name, 0xFFFF_FFFF)
    assert bench.read("CTRL") == 1
    assert bench.read("ALPHA") == 0xFFFF_FFFF
    assert bench.read("BETA") == 0xFFFF_FFFF
    assert bench.read("IRQ_ENABLE") == 3
    for name in ("ID", "VERSION", "STATUS", "CODE") + COUNTERS:
        done = bench.write(name, 0x1234_5678)
        assert not done.slverr, name
    assert bench.read("ID") == ID_VALUE
    assert bench.read("VERSION") == 0x0001_0000
    assert bench.read("CODE") == 7
    for name in COUNTERS:
        assert bench.read(name) == 0


def test_unmapped_and_strobes():
    bench = Bench()
    mapped = set(ADDRESS_MAP)
    for address in (0x01C, 0x028, 0x02C, 0x040, 0x100, 0xFFC):
        assert address not in mapped
        done, _, rdata = bench.transfer(address)
        assert done.slverr and rdata is None
        done, _, _ = bench.transfer(address, 0xFFFF_FFFF)
        assert done.slverr
    for strobe in (0x0, 0x1, 0x7, 0xE):
        done = bench.write("ALPHA", 0x1111_1111, strobe)
        assert done.slverr
    assert bench.read("ALPHA") == 0x8765_4320
    bench.write("CTRL", 1)
    done, _, rdata = bench.transfer(0x00B)
    assert rdata == 1 and not done.slverr
    done, _, _ = bench.transfer(0x009, 0)
    assert bench.read("CTRL") == 0
    done, _, rdata = bench.transfer(address_of("CTRL"), None, strobe=0x3)
    assert not done.slverr


def test_write_effect_edge():
    bench = Bench()
    before = []
    write = ApbInputs(1, 0, 1, address_of("ALPHA"), 0x1111_1111, 0xF)
    bench.step(write)
    before.append(bench.regs.alpha_table)
    bench.step(write._replace(penable=1, pready=0))
    before.append(bench.regs.alpha_table)
    bench.step(write._replace(penable=1, pready=1))
    assert before == [ALPHA_RESET, ALPHA_RESET]
    assert bench.regs.alpha_table == (1,) * 8
    bench.write("CTRL", 1)
    assert bench.regs.en == 1


# COUNTERS
def test_counters_count_events():
    bench = Bench()
    for edge, events in zip(range(10, 40, 3), [PROTO, UNCORR, CLEAN, PROTO, UNCORR]):
        bench.events[edge] = events
    bench.until(50)
    assert bench.read("PROTO_ERRORS") == 2
    assert bench.read("BLOCKS") == 3
    assert bench.read("UNCORR_BLOCKS") == 2
    assert bench.read("CORRECTED_BITS") == 2 * 37 + 5
    for name in COUNTERS:
        assert bench.read(name) == 0


def test_clear_on_read_with_event_at_reading_edge():
    bench = Bench()
    bench.events[10] = PROTO
    bench.until(20)
    # the first access cycle ends at edge 21
    bench.events[21] = PROTO
    done, setup, rdata = bench.transfer(address_of("PROTO_ERRORS"))
    assert setup == 20 and rdata == 1
    assert bench.read("PROTO_ERRORS") == 1
    assert bench.read("PROTO_ERRORS") == 0

    # an event at the completing edge is counted after the clear
    bench.events[bench.next_edge + 2] = PROTO
    assert bench.read("PROTO_ERRORS") == 0
    assert bench.read("PROTO_ERRORS") == 1


def test_counter_saturation():
    bench = Bench()
    regs = bench.regs
    regs.counters.update({name: COUNTER_MAX - 1 for name in COUNTERS})
    for edge in range(10, 20, 2):
        bench.events[edge] = UNCORR
        bench.events[edge + 1] = PROTO
    bench.until(30)
    for name in COUNTERS:
        assert bench.read(name) == COUNTER_MAX, name
        assert bench.read(name) == 0, name
    regs.counters["CORRECTED_BITS"] = COUNTER_MAX - 100
    bench.events[bench.next_edge] = PcdEvents(delivered=True, corrected=16384)
    bench.step()
    assert bench.read("CORRECTED_BITS") == COUNTER_MAX


# INTERRUPTS
def test_irq_follows_status_and_enable():
    bench = Bench()
    bench.events[10] = UNCORR
    bench.until(14)
    assert bench.irq[10] == 0 and bench.irq[11] == 0
    done = bench.write("IRQ_ENABLE", 1)
    bench.step()
    assert bench.irq[done.edge] == 0
    assert bench.irq[done.edge + 1] == 1
    done = bench.write("IRQ_STATUS", 1)
    bench.step()
    assert bench.irq[done.edge] == 1
    assert bench.irq[done.edge + 1] == 0

    # an event while enabled raises irq_o one edge later
    edge = bench.next_edge + 3
    bench.events[edge] = UNCORR
    bench.until(edge + 3)
    assert bench.irq[edge] == 0 and bench.irq[edge + 1] == 1

    # the other bit is not enabled
    done = bench.write("IRQ_STATUS", 3)
    bench.events[bench.next_edge] = PROTO
    bench.idle(4)
    assert bench.read("IRQ_STATUS") == 2
    assert bench.irq[bench.regs.edge] == 0


def test_w1c_with_event_at_clearing_edge():
    bench = Bench()
    bench.events[10] = PROTO
    bench.until(20)
    assert bench.read("IRQ_STATUS") == 2
    bench.write("IRQ_STATUS", 0)
    assert bench.read("IRQ_STATUS") == 2
    # the write completes two edges after its setup
    bench.events[bench.next_edge + 2] = PROTO
    done = bench.write("IRQ_STATUS", 2)
    assert bench.regs.irq_status == 2
    assert bench.read("IRQ_STATUS") == 2
    done = bench.write("IRQ_STATUS", 2)
    assert bench.read("IRQ_STATUS") == 0
    assert not done.slverr
    bench.events[bench.next_edge] = UNCORR
    bench.step()
    done = bench.write("IRQ_STATUS", 1, strobe=0x1)
    assert done.slverr and bench.read("IRQ_STATUS") == 1


# DATA PATH SIDE
def test_status_and_block_flag():
    bench = Bench()
    for edge in range(10, 40):
        bench.status[edge] = (1, 1)
    bench.status[21] = (0, 1)
    bench.until(20)
    done, setup, rdata = bench.transfer(address_of("STATUS"))
    assert rdata == 2
    bench.dp_block.update(range(24, 40))
    bench.until(24)
    assert bench.read("STATUS") == 0
    for edge in range(24, 40):
        bench.events[edge] = PROTO
    bench.until(40)
    assert bench.read("PROTO_ERRORS") == 0
    assert bench.read("IRQ_STATUS") == 0
    bench.events[bench.next_edge] = PROTO
    bench.step()
    assert bench.read("PROTO_ERRORS") == 1


# REGISTER RESET
def test_power_on_holds_transfers():
    bench = Bench(released=False)
    assert bench.sync.internal
    done, setup, rdata = bench.transfer(address_of("ID"))
    assert setup == 0
    # setup at edge 0, the internal reset is removed after edge 2 and the master takes pready at once
    assert done.held and done.edge == 4
    assert rdata == ID_VALUE
    bench = Bench(released=False)
    bench.idle(3)
    done, setup, rdata = bench.transfer(address_of("ID"))
    assert setup == 3 and done.edge == 5 and not done.held


def test_transfer_ending_as_the_reset_asserts():
    bench = Bench()
    bench.write("IRQ_ENABLE", 3)
    bench.events[bench.next_edge] = UNCORR
    bench.idle(3)
    low = bench.next_edge
    bench.preset[low] = 0
    # the first access cycle ends at the edge that sets the flag, the transfer at the edge the reset asserts
    done, setup, rdata = bench.transfer(address_of("IRQ_STATUS"))
    assert setup == low and done.edge == low + 2 and not done.held
    assert rdata == 1
    assert bench.regs.irq_status == 0


@pytest.mark.parametrize("tolerant_ready", [0, 1])
def test_preset_in_mid_traffic(tolerant_ready):
    bench = Bench()
    bench.write("CTRL", 1)
    bench.write("ALPHA", 0x1111_1111)
    bench.write("IRQ_ENABLE", 3)
    bench.events[bench.next_edge] = UNCORR
    bench.idle(3)
    assert bench.regs.irq == 1 and bench.regs.en == 1

    low = bench.next_edge
    bench.preset.update({low: 0, low + 1: 0})
    for edge in range(low, low + 5):
        bench.events[edge] = PROTO
    # setup at the edge that sets the flag, so the access phase meets the internal reset
    bench.step()
    done, setup, rdata = bench.transfer(address_of("IRQ_STATUS"), tolerant_ready=tolerant_ready)
    assert setup == low + 1 and done.held
    high4 = low + 5
    assert done.edge == high4 + 1 + (1 - tolerant_ready)
    assert rdata == 0
    assert bench.regs.en == 0 and bench.regs.alpha_table == ALPHA_RESET
    assert bench.irq[low + 1] == 1 and bench.irq[low + 2] == 0
    assert bench.ready[low + 1] == 0
    assert all(bench.ready[edge] == 0 for edge in range(low + 2, high4))
    assert bench.read("PROTO_ERRORS") == 0
    for name in ("CTRL", "ALPHA", "IRQ_ENABLE", "IRQ_STATUS"):
        assert bench.read(name) == REGISTERS[name][2]


def test_preset_views_and_events():
    bench = Bench()
    bench.write("CTRL", 1)
    bench.write("BETA", 0x5555_5555)
    low = bench.next_edge + 1
    bench.preset[low] = 0
    views = {}
    for edge in range(low - 1, low + 6):
        bench.events[edge] = PROTO
    for _ in range(8):
        bench.step()
        views[bench.regs.edge] = (bench.regs.en, bench.regs.beta_table)
    assert views[low - 1] == views[low] == (1, (5,) * 8)
    assert all(views[edge] == (0, BETA_RESET) for edge in range(low + 1, low + 4))
    assert views[low + 4] == (0, BETA_RESET)
    # A one-edge pulse sets the flag after edges L + 1 to L + 3 and holds the
    # internal reset after L + 2 alone. The events of L + 4 and L + 5 count,
    # although the flag still stands at L + 4.
    assert bench.read("PROTO_ERRORS") == 2


def test_setup_at_fourth_high_edge_is_normal():
    bench = Bench()
    low = bench.next_edge
    bench.preset[low] = 0
    bench.until(low + 4)
    done, setup, _ = bench.transfer(address_of("VERSION"))
    assert setup == low + 4 and done.edge == setup + 2 and not done.held

    # set up at the third high sample, the last edge of the internal reset
    low = bench.next_edge
    bench.preset[low] = 0
    bench.until(low + 3)
    done, setup, _ = bench.transfer(address_of("VERSION"))
    assert setup == low + 3 and done.held and done.edge == setup + 2


def test_random_traffic_against_a_plain_count():
    rng = random.Random(5)
    bench = Bench()
    totals = dict.fromkeys(COUNTERS, 0)
    reads = dict.fromkeys(COUNTERS, 0)
    for _ in range(200):
        for _ in range(rng.randint(0, 5)):
            edge = bench.next_edge + rng.randint(0, 6)
            events = rng.choice([PROTO, UNCORR, CLEAN])
            if edge in bench.events:
                continue
            bench.events[edge] = events
            totals["PROTO_ERRORS"] += events.proto
            totals["BLOCKS"] += events.delivered
            totals["UNCORR_BLOCKS"] += events.uncorr
            totals["CORRECTED_BITS"] += events.corrected
        name = rng.choice(COUNTERS)
        reads[name] += bench.read(name)
    bench.idle(10)
    for name in COUNTERS:
        reads[name] += bench.read(name)
    assert reads == totals


def test_unchecked_outputs():
    bench = Bench()
    regs = bench.regs
    assert regs.apb_unchecked() == ("pready", "prdata", "pslverr")
    setup = ApbInputs(1, 0, 0, address_of("ID"), 0, 0xF)
    bench.step(setup)
    assert regs.expected_apb()[0] == 0 and "pready" not in regs.apb_unchecked()
    bench.step(setup._replace(penable=1, pready=0))
    assert regs.expected_apb() == (1, ID_VALUE, 0) and regs.apb_unchecked() == ()
    bench.step(setup._replace(penable=1, pready=1))
    done, _, _ = bench.transfer(address_of("CTRL"), 1)
    assert done.rdata is None
    write = ApbInputs(1, 0, 1, address_of("CTRL"), 0, 0xF)
    bench.step(write)
    bench.step(write._replace(penable=1, pready=0))
    assert regs.expected_apb()[::2] == (1, 0) and regs.apb_unchecked() == ("prdata",)
    bench.step(write._replace(penable=1, pready=1))
    unmapped = ApbInputs(1, 0, 0, 0x040, 0, 0xF)
    bench.step(unmapped)
    bench.step(unmapped._replace(penable=1, pready=0))
    assert regs.expected_apb()[::2] == (1, 1) and regs.apb_unchecked() == ("prdata",)


def test_write_held_by_the_reset_takes_effect_at_completion():
    bench = Bench()
    low = bench.next_edge + 1
    bench.preset[low] = 0
    # setup at edge low + 2, where the internal reset asserts
    bench.idle(3)
    done, setup, _ = bench.transfer(address_of("IRQ_ENABLE"), 3, tolerant_ready=0)
    assert setup == low + 2 and done.held and done.edge == low + 6
    assert bench.read("IRQ_ENABLE") == 3
