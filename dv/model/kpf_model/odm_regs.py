from dataclasses import dataclass, field

from .pcd_regs import COUNTER_MAX, FULL_STROBE, WORD_MASK, Completion, PcdRegs, bus_inputs

SLOTS = 16
ID_VALUE = 0x4B4F_444D
VERSION_VALUE = 0x0001_0000
GRP_CFG_RESET = 0x0004_0100
GRP_CFG_MASK = 0x00FF_0F71
MAP_MASK = 0x13F
MIN_M = 4

IRQ_LOJ = 1 << 16
IRQ_MSIM = 1 << 17

# REGISTER MAP
# name: (first address, stride, access)
SINGLES = {
    0x000: ("ID", "RO"),
    0x004: ("VERSION", "RO"),
    0x008: ("SIZE", "RO"),
    0x010: ("IRQ_STATUS", "W1C"),
    0x014: ("IRQ_ENABLE", "RW"),
    0x020: ("WORDS", "RC"),
    0x024: ("ERR_WORDS", "RC"),
}
GROUP_REGISTERS = ("GRP_CFG", "GRP_COMMIT", "GRP_STATUS", "SYNC_LOSS")
TABLES = {
    "MAP": (0x200, "RW"),
    "ACTIVE": (0x400, "RO"),
    "SLOT_STATUS": (0x600, "RO"),
    "CHAN_STATUS": (0x800, "RO"),
    "JC_FAILS": (0x900, "RC"),
}
ENTRY_TABLES = ("MAP", "ACTIVE", "SLOT_STATUS")
ACCESS = {"GRP_CFG": "RW", "GRP_COMMIT": "W", "GRP_STATUS": "RO", "SYNC_LOSS": "RC"}
ACCESS.update({name: access for name, access in SINGLES.values()})
ACCESS.update({name: access for name, (_, access) in TABLES.items()})


def address_of(name, index=0):
    for address, (single, _) in SINGLES.items():
        if single == name:
            return address
    if name in GROUP_REGISTERS:
        return 0x100 + 16 * index + 4 * GROUP_REGISTERS.index(name)
    return TABLES[name][0] + 4 * index


def decode_address(address, num_ports, num_channels):
    """(name, index) of a byte address, or None when it is not in the map."""
    address &= 0xFFC
    if address in SINGLES:
        return SINGLES[address][0], 0
    if 0x100 <= address < 0x200:
        group, offset = divmod(address - 0x100, 16)
        return (GROUP_REGISTERS[offset // 4], group) if group < num_ports else None
    for name, (base, _) in TABLES.items():
        limit = num_channels if name in ("CHAN_STATUS", "JC_FAILS") else SLOTS * num_ports
        if base <= address < base + 4 * limit:
            return name, (address - base) // 4
    return None


@dataclass
class GroupConfig:
    en: int
    base: int
    nport: int
    m: int

    @classmethod
    def of(cls, value):
        return cls(value & 1, value >> 4 & 7, value >> 8 & 0xF, value >> 16 & 0xFF)

    @property
    def ports(self):
        return range(self.base, self.base + self.nport)

    @property
    def entries(self):
        return range(SLOTS * self.base, SLOTS * (self.base + self.nport))


def group_config_word(en=1, base=0, nport=1, m=4):
    return (en & 1) | (base & 7) << 4 | (nport & 0xF) << 8 | (m & 0xFF) << 16


def map_word(channel, valid=True):
    return (channel & 0x3F) | int(bool(valid)) << 8


@dataclass
class Walk:
    group: int
    start: int
    end: int                         # edge W
    entries: range
    rejected: bool = False


@dataclass
class Copy:
    group: int
    shown: int                       # edge X + 2
    entries: dict                    # active entry index -> word
    released: list = field(default_factory=list)


class OdmRegs(PcdRegs):
    """Register side of kpf_odu_demapper, stepped once per rising edge.

    The APB handshake, the held transfers around a register reset and the
    counter reads come from the decoder's register model. The commit walk
    lives here, and the data path calls copy() at the edge it applies a
    passed commit.

    A read takes its value at the edge ending its first access cycle, as it
    was before that edge. A write is refused on the state after that edge,
    which is the state in the cycle before the edge that completes it, so a
    write completing at X + 2 (or W) is the last one refused.
    """

    def __init__(self, num_ports=8, num_channels=64):
        self.num_ports = num_ports
        self.num_channels = num_channels
        self.irq_mask = (1 << num_ports) - 1 | ((1 << num_ports) - 1) << 8 | IRQ_LOJ | IRQ_MSIM
        self.view = None
        self.rejects = self.raised = self.w1c = 0
        self.deciding = None             # write whose first access cycle ends at this edge
        super().__init__()

    # RESET
    def reset(self):
        ports, channels = self.num_ports, self.num_channels
        self.grp_cfg = [GRP_CFG_RESET] * ports
        self.standby = [0] * (SLOTS * ports)
        self.active = [0] * (SLOTS * ports)         # ACTIVE as read, X + 2 behind the data path
        self.irq_status = 0
        self.irq_enable = 0
        self.counters = dict(WORDS=0, ERR_WORDS=0)
        self.sync_loss = [0] * ports
        self.jc_fails = [0] * channels
        self.pending = [False] * ports
        self.rejected = [False] * ports
        self.waiting = {}                # group -> edge E of a commit not yet walked
        self.walk = None
        self.passed = {}                 # group -> edge W of a commit that passed and is not yet copied
        self.copies = []
        self.claims = [None] * channels
        self.irq = 0
        self.walks = []                  # (group, S, W, rejected) of every walk ended
        self.deciding = None
        self.blocked = self.resetting = True
        if getattr(self, "transfer", None) is not None:
            self.transfer.held = True
            self.transfer.released = 0
        self.expect, self.unchecked = self.next_expect()

    # DATA PATH VIEW
    def group_config(self, group):
        return GroupConfig.of(self.grp_cfg[group])

    def passed_before(self, group, edge):
        """True when the group has a passed commit whose walk ended before this edge."""
        end = self.passed.get(group)
        return end is not None and end < edge

    def take_commit(self, group):
        """Standby entries of a passed commit that the data path applies now."""
        del self.passed[group]
        return {index: self.standby[index] for index in self.group_config(group).entries}

    def show_copy(self, group, edge, active_words, released):
        """ACTIVE, PENDING and the claims follow a copy at edge X from X + 2."""
        self.copies.append(Copy(group, edge + 2, dict(active_words), list(released)))

    # ONE EDGE
    def step(self, apb, events=(), view=None):
        """Take one rising edge. events are the data path events reaching the registers at it."""
        self.edge += 1
        self.view = view
        self.last_completion = None
        irq_next = int(bool(self.irq_status & self.irq_enable))

        self.rejects = 0
        self.w1c = 0
        cleared, _ = self.apb_edge(bus_inputs(apb), None)
        for key in cleared:
            self.set_counter(key, 0)
        self.count(events)
        self.step_walk()
        self.show_copies()
        if self.deciding is not None:
            self.deciding.slverr = self.refused(self.deciding)
            self.deciding = None
        self.irq_status = (self.irq_status & ~self.w1c) | self.rejects | self.raised

        self.irq = irq_next
        self.resetting = False
        self.expect, self.unchecked = self.next_expect()
        return self.last_completion

    def count(self, events):
        self.raised = 0
        for kind, index, amount in events:
            if kind == "words":
                self.bump("WORDS", amount)
            elif kind == "err_words":
                self.bump("ERR_WORDS", amount)
            elif kind == "sync_loss":
                self.bump(("SYNC_LOSS", index), 1)
                self.raised |= 1 << index
            elif kind == "jc_fail":
                self.bump(("JC_FAILS", index), 1)
            elif kind == "loj":
                self.raised |= IRQ_LOJ
            elif kind == "msim":
                self.raised |= IRQ_MSIM

    def counter(self, key):
        if isinstance(key, tuple):
            name, index = key
            return (self.sync_loss if name == "SYNC_LOSS" else self.jc_fails)[index]
        return self.counters[key]

    def set_counter(self, key, value):
        if isinstance(key, tuple):
            name, index = key
            (self.sync_loss if name == "SYNC_LOSS" else self.jc_fails)[index] = value
        else:
            self.counters[key] = value

    def bump(self, key, amount):
        self.set_counter(key, min(self.counter(key) + amount, COUNTER_MAX))

    # COMMITS
    def step_walk(self):
        edge = self.edge
        walk = self.walk
        ready = [group for group, written in self.waiting.items() if written < edge]
        if walk is None and ready:
            group = min(ready)
            del self.waiting[group]
            config = self.group_config(group)
            walk = self.walk = Walk(group, edge, edge + SLOTS * config.nport + 1, config.entries)
        if walk is None:
            return
        offset = edge - walk.start
        if offset < len(walk.entries):
            word = self.standby[walk.entries[-1 - offset]]
            claim = self.claims[word & 0x3F] if word & 0x100 else None
            if claim is not None and claim != walk.group:
                walk.rejected = True
        if edge < walk.end:
            return
        group = walk.group
        self.walk = None
        self.walks.append((group, walk.start, walk.end, walk.rejected))
        if walk.rejected:
            self.pending[group] = False
            self.rejected[group] = True
            self.rejects |= 1 << (8 + group)
            return
        for index in walk.entries:
            word = self.standby[index]
            if word & 0x100:
                self.claims[word & 0x3F] = group
        self.passed[group] = edge

    def show_copies(self):
        for copy in [copy for copy in self.copies if copy.shown == self.edge]:
            for index, word in copy.entries.items():
                self.active[index] = word
            for channel in copy.released:
                if self.claims[channel] == copy.group:
                    self.claims[channel] = None
            self.pending[copy.group] = False
            self.copies.remove(copy)

    # APB
    def capture(self, transfer, status_word):
        decoded = decode_address(transfer.address, self.num_ports, self.num_channels)
        transfer.slverr = decoded is None
        if transfer.slverr:
            transfer.rdata = None
            return ()
        name, index = decoded
        transfer.rdata = self.read_value(name, index) & WORD_MASK
        access = ACCESS[name]
        if access != "RC":
            return ()
        return (name,) if name in self.counters else ((name, index),)

    def read_value(self, name, index):
        view = self.view
        if name == "ID":
            return ID_VALUE
        if name == "VERSION":
            return VERSION_VALUE
        if name == "SIZE":
            return self.num_ports | self.num_channels << 8
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name in ("WORDS", "ERR_WORDS"):
            return self.counters[name]
        if name == "GRP_CFG":
            return self.grp_cfg[index]
        if name == "GRP_COMMIT":
            return int(self.pending[index]) | int(self.rejected[index]) << 1
        if name == "SYNC_LOSS":
            return self.sync_loss[index]
        if name == "JC_FAILS":
            return self.jc_fails[index]
        if name == "MAP":
            return self.standby[index]
        if name == "ACTIVE":
            return self.active[index]
        if view is None:
            return 0
        if name == "GRP_STATUS":
            return view.group_word(index)
        if name == "SLOT_STATUS":
            return view.slot_word(index)
        claim = self.claims[index]
        claimed = 0 if claim is None else (claim << 20 | 1 << 23)
        return view.channel_word(index) | claimed

    def claims_of(self, group):
        return any(claim == group for claim in self.claims)

    def write_refused(self, transfer):
        # decided in step() once the walk and the copies have taken this edge
        self.deciding = transfer
        return False

    def refused(self, transfer):
        decoded = decode_address(transfer.address, self.num_ports, self.num_channels)
        if decoded is None or transfer.strobe != FULL_STROBE:
            return True
        name, index = decoded
        value = transfer.wdata
        if name == "GRP_CFG":
            return self.cfg_refused(index, value)
        if name == "GRP_COMMIT":
            return bool(value & 1) and (self.pending[index] or self.shared(index, self.group_config(index)))
        if name == "MAP":
            port = index // SLOTS
            return any(self.pending[group] and port in self.group_config(group).ports
                       for group in range(self.num_ports))
        return False

    def cfg_refused(self, group, value):
        new = GroupConfig.of(value)
        old = self.group_config(group)
        if new.nport == 0 or new.base + new.nport > self.num_ports or new.m < MIN_M:
            return True
        if self.pending[group]:
            return True
        if new.en and old.en and (value & GRP_CFG_MASK) != self.grp_cfg[group]:
            return True
        if new.en and self.shared(group, new):
            return True
        moved = (new.base, new.nport) != (old.base, old.nport)
        return moved and self.claims_of(group)

    def shared(self, group, config):
        """True when config shares a port with another group that is enabled, claims or has a commit pending."""
        for other in range(self.num_ports):
            if other == group:
                continue
            theirs = self.group_config(other)
            busy = theirs.en or self.claims_of(other) or self.pending[other]
            if busy and set(theirs.ports) & set(config.ports):
                return True
        return False

    def complete(self, transfer):
        self.transfer = None
        if transfer.write and not transfer.slverr:
            self.apply_write(transfer)
        done = self.completion(transfer)
        self.last_completion = done
        return (), 0

    def completion(self, transfer):
        return Completion(self.edge, transfer.write, transfer.address, transfer.wdata, transfer.strobe,
                          transfer.rdata, transfer.slverr, transfer.held)

    def apply_write(self, transfer):
        name, index = decode_address(transfer.address, self.num_ports, self.num_channels)
        value = transfer.wdata
        if name == "IRQ_STATUS":
            self.w1c = value & self.irq_mask
        elif name == "IRQ_ENABLE":
            self.irq_enable = value & self.irq_mask
        elif name == "GRP_CFG":
            self.grp_cfg[index] = value & GRP_CFG_MASK
        elif name == "MAP":
            self.standby[index] = value & MAP_MASK
        elif name == "GRP_COMMIT" and value & 1:
            self.pending[index] = True
            self.rejected[index] = False
            self.waiting[index] = self.edge

    def next_expect(self):
        expect, unchecked = super().next_expect()
        transfer = self.transfer
        if transfer is None or not transfer.accesses or self.resetting or "pready" in unchecked:
            return expect, unchecked
        # prdata_o reads zero on writes and refused transfers
        if transfer.write or transfer.slverr:
            return (expect[0], 0, expect[2]), ()
        return expect, unchecked
