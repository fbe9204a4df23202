from dataclasses import dataclass
from typing import NamedTuple

from .pcd_code import ALPHA_RESET, BETA_RESET
from .pcd_predict import NO_EVENTS

COUNTER_MAX = 0xFFFF_FFFF
WORD_MASK = 0xFFFF_FFFF
ID_VALUE = 0x4B50_4344
VERSION_VALUE = 0x0001_0000
FULL_STROBE = 0xF
IRQ_UNCORR = 1 << 0
IRQ_PROTO = 1 << 1
IRQ_BITS = IRQ_UNCORR | IRQ_PROTO

# REGISTER MAP
# name: (address, access, reset value, writable bits)
REGISTERS = {
    "ID": (0x000, "RO", ID_VALUE, 0),
    "VERSION": (0x004, "RO", VERSION_VALUE, 0),
    "CTRL": (0x008, "RW", 0, 0x1),
    "STATUS": (0x00C, "RO", 0, 0),
    "ALPHA": (0x010, "RW", 0x8765_4320, WORD_MASK),
    "BETA": (0x014, "RW", 0xFEDC_A864, WORD_MASK),
    "CODE": (0x018, "RO", None, 0),
    "IRQ_STATUS": (0x020, "W1C", 0, IRQ_BITS),
    "IRQ_ENABLE": (0x024, "RW", 0, IRQ_BITS),
    "BLOCKS": (0x030, "RC", 0, 0),
    "UNCORR_BLOCKS": (0x034, "RC", 0, 0),
    "CORRECTED_BITS": (0x038, "RC", 0, 0),
    "PROTO_ERRORS": (0x03C, "RC", 0, 0),
}
ADDRESS_MAP = {address: name for name, (address, *_) in REGISTERS.items()}
COUNTERS = ("BLOCKS", "UNCORR_BLOCKS", "CORRECTED_BITS", "PROTO_ERRORS")
STORED = ("CTRL", "ALPHA", "BETA", "IRQ_ENABLE")


def address_of(name):
    return REGISTERS[name][0]


def register_name(address):
    return ADDRESS_MAP.get(address & 0xFFC, "unmapped")


def pack_table(values):
    return sum((int(value) & 0xF) << (4 * m) for m, value in enumerate(values))


def unpack_table(word):
    return tuple(word >> (4 * m) & 0xF for m in range(8))


class ApbInputs(NamedTuple):
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0
    pready: int = None               # pready_o as sampled, used only where the model allows either level


IDLE_BUS = ApbInputs()
UNCHECKED_IDLE = ("pready", "prdata", "pslverr")
UNCHECKED_WAIT = ("prdata", "pslverr")


def bus_inputs(apb):
    """ApbInputs from None, a tuple in port order, or any object with the signal names as attributes."""
    if apb is None:
        return IDLE_BUS
    if isinstance(apb, tuple):
        return ApbInputs(*apb)
    return ApbInputs(*(getattr(apb, name, default) for name, default in zip(ApbInputs._fields, IDLE_BUS)))


@dataclass
class Transfer:
    write: bool
    address: int
    wdata: int
    strobe: int
    accesses: int = 0                # access cycles sampled so far
    held: bool = False               # met the register reset, so its completion is not exact
    released: int = 0                # access cycles since the register domain came out of reset
    rdata: int = None
    slverr: bool = False


@dataclass
class Completion:
    edge: int
    write: bool
    address: int
    wdata: int
    strobe: int
    rdata: int
    slverr: bool
    held: bool


class PcdRegs:
    """Register side of kpf_pc_decoder, stepped once per rising edge.

    The caller runs the register reset's synchronizer. It calls reset() at
    every edge at which the internal reset stands, after step() at the edge
    that asserts it or in place of step() at the later ones, and passes the
    block flag as it stands after the edge to step(). Readings of the
    interface specification that the model makes, with L0 the first low
    sample of preset_ni and H3 and H4 the third and fourth high samples:

    - The flag stands after edges L0 + 1 to H3, and while it stands the data
      path sees CTRL.EN as 0 and the reset tables, so en, alpha_table and
      beta_table give those values.
    - Only the internal reset loses events. Those reaching the registers up
      to edge H3 are gone after the release, and those from H4 on count,
      although the flag still stands at H4.
    - The flag keeps the data path from the registers, not the APB port,
      which waits while the register domain is in reset. pready_o is low in
      the cycles after edges L0 + 2 to H3, so a transfer may still complete
      at edge L0 + 2.
    - A transfer that met the internal reset completes with pready_o high
      in the first or the second cycle after H4, and reads what it would
      read if its first access cycle ended at the edge before completion.
    - A write to a counter is ignored without error, as for the read-only
      registers.
    - prdata_o is defined only at the completion of a read without error,
      and pready_o and pslverr_o only in the access phase. Elsewhere
      expected_apb() gives 0 and apb_unchecked() names the output.
    """

    def __init__(self, r=7):
        self.r = r
        self.edge = -1                   # steps taken
        self.transfer = None
        self.last_completion = None
        self.blocked = False             # the register domain's block flag stands after the last edge
        self.resetting = False           # the register domain was in reset at the last edge
        self.reset()
        self.blocked = self.resetting = False

    # RESET
    def reset(self):
        for name in STORED:
            setattr(self, name.lower(), REGISTERS[name][2])
        self.irq_status = 0
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.irq = 0
        self.blocked = self.resetting = True
        if self.transfer is not None:
            self.transfer.held = True
            self.transfer.released = 0
        self.expect, self.unchecked = self.next_expect()

    # DATA PATH VIEW
    @property
    def en(self):
        return 0 if self.blocked else self.ctrl & 1

    @property
    def alpha_table(self):
        return ALPHA_RESET if self.blocked else unpack_table(self.alpha)

    @property
    def beta_table(self):
        return BETA_RESET if self.blocked else unpack_table(self.beta)

    # ONE EDGE
    def step(self, apb, events, dp_block, status, blocked=False):
        """Take one rising edge and return the transfer that completed at it, or None.

        blocked is the register domain's block flag after the edge. reset()
        holds it set until the next step().
        """
        self.edge += 1
        bus = bus_inputs(apb)
        events = NO_EVENTS if events is None else events
        receiving, busy = status if status is not None else (0, 0)
        self.last_completion = None

        irq_next = int(bool(self.irq_status & self.irq_enable))
        status_word = 0 if dp_block else (int(receiving) | int(busy) << 1)
        cleared, w1c = self.apb_edge(bus, status_word)
        self.count(NO_EVENTS if dp_block else events, cleared, w1c)
        self.irq = irq_next

        self.blocked = bool(blocked)
        self.resetting = False
        self.expect, self.unchecked = self.next_expect()
        return self.last_completion

    def count(self, events, cleared, w1c):
        counters = self.counters
        for name in cleared:
            counters[name] = 0
        status = self.irq_status & ~w1c
        if events.proto:
            counters["PROTO_ERRORS"] = min(counters["PROTO_ERRORS"] + 1, COUNTER_MAX)
            status |= IRQ_PROTO
        if events.delivered:
            counters["BLOCKS"] = min(counters["BLOCKS"] + 1, COUNTER_MAX)
            counters["CORRECTED_BITS"] = min(counters["CORRECTED_BITS"] + int(events.corrected), COUNTER_MAX)
            if events.uncorr:
                counters["UNCORR_BLOCKS"] = min(counters["UNCORR_BLOCKS"] + 1, COUNTER_MAX)
                status |= IRQ_UNCORR
        self.irq_status = status

    # APB
    def new_transfer(self, bus):
        return Transfer(bool(bus.pwrite), bus.paddr & 0xFFF, bus.pwdata & WORD_MASK, bus.pstrb & 0xF)

    def apb_edge(self, bus, status_word):
        """Advance the transfer by one edge and return the counters read and the W1C bits of this edge."""
        cleared, w1c = (), 0
        if not bus.psel:
            self.transfer = None
            return cleared, w1c
        if not bus.penable:
            self.transfer = self.new_transfer(bus)
            return cleared, w1c
        transfer = self.transfer
        if transfer is None:
            # an access whose setup the model did not take, as during a register reset
            transfer = self.transfer = self.new_transfer(bus)
            transfer.held = True
        ready = self.expect[0]
        if "pready" in self.unchecked and transfer.accesses:
            ready = 1 if bus.pready is None else bus.pready
        if ready:
            return self.complete(transfer)
        transfer.accesses += 1
        if transfer.write:
            transfer.slverr = self.write_refused(transfer)
        else:
            cleared = self.capture(transfer, status_word)
        return cleared, w1c

    def capture(self, transfer, status_word):
        name = register_name(transfer.address)
        transfer.slverr = name == "unmapped"
        if transfer.slverr:
            transfer.rdata = None
            return ()
        transfer.rdata = self.read_value(name, status_word)
        return (name,) if name in COUNTERS else ()

    def read_value(self, name, status_word):
        if name in COUNTERS:
            return self.counters[name]
        if name == "STATUS":
            return status_word
        if name == "CODE":
            return self.r
        if name == "IRQ_STATUS":
            return self.irq_status
        if name in STORED:
            return getattr(self, name.lower())
        return REGISTERS[name][2]

    @staticmethod
    def write_refused(transfer):
        return register_name(transfer.address) == "unmapped" or transfer.strobe != FULL_STROBE

    def complete(self, transfer):
        self.transfer = None
        w1c = 0
        if transfer.write and not transfer.slverr:
            name = register_name(transfer.address)
            access, writable = REGISTERS[name][1], REGISTERS[name][3]
            if access == "W1C":
                w1c = transfer.wdata & writable
            elif access == "RW":
                setattr(self, name.lower(), transfer.wdata & writable)
        done = Completion(self.edge, transfer.write, transfer.address, transfer.wdata, transfer.strobe,
                          transfer.rdata, transfer.slverr, transfer.held)
        self.last_completion = done
        return (), w1c

    def next_expect(self):
        transfer = self.transfer
        if self.resetting:
            if transfer is not None:
                transfer.held = True
            return (0, 0, 0), UNCHECKED_WAIT
        if transfer is None:
            return (0, 0, 0), UNCHECKED_IDLE
        if not transfer.accesses:
            return (0, 0, 0), UNCHECKED_WAIT
        unchecked = ()
        if transfer.held:
            transfer.released += 1
            if transfer.released == 1:
                unchecked = ("pready",)
        if transfer.write or transfer.slverr:
            unchecked += ("prdata",)
        rdata = transfer.rdata if "prdata" not in unchecked else 0
        return (1, rdata, int(transfer.slverr)), unchecked

    # OUTPUTS
    def expected_apb(self):
        """(pready, prdata, pslverr) in the cycle after the last edge."""
        return self.expect

    def apb_unchecked(self):
        """Names of the APB outputs that may take any value in the cycle after the last edge."""
        return self.unchecked

    def expected_irq(self):
        return self.irq
