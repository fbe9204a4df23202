from collections import defaultdict
from dataclasses import dataclass
from typing import NamedTuple

from .format import BLOCK_MASK, MFAS_FIELD, crc16, field, oh_crc
from .odm_regs import SLOTS, OdmRegs
from .reset_sync import ResetSync

DISABLED, HUNT, ACQ, RUN = range(4)
STATE_NAMES = ("DISABLED", "HUNT", "ACQ", "RUN")
FRAMES = 16
STREAK_LIMIT = 3
PERSISTENCE = 3
SQUELCH_EDGES = 4                # OH block to the first payload block it squelches
WORD_EDGES = 6
EVENT_EDGES = 7
STATUS_EDGES = 6
PRESET_STATUS_EDGES = 5          # register reset edge L to the restart in CHAN_STATUS
CHANNEL_MASK = 0x3F
MAP_VALID = 1 << 8
MAP_JC = 1 << 9

# CLIENT OVERHEAD FIELDS (start, width)
TSO_CHANNEL_FIELD = (56, 6)
TSO_VALID_FIELD = (63, 1)
JC_CM_FIELD = (64, 14)
JC_CRC8_COVER = (64, 16)
JC_CRC8_FIELD = (80, 8)
JC_D_FIELD = (88, 10)
JC_CRC5_FIELD = (98, 5)

# CRCS (width, polynomial, start value)
CRC8_SPEC = (8, 0x0D, 0xFF)
CRC5_SPEC = (5, 0x03, 0x1F)


def crc_value(value, bits, spec):
    width, poly, init = spec
    top, mask = 1 << (width - 1), (1 << width) - 1
    crc = init
    for i in range(bits):
        feedback = bool(crc & top) ^ (value >> i & 1)
        crc = (crc << 1) & mask
        if feedback:
            crc ^= poly
    return crc


def sent_order(register, width):
    """Field value that carries a CRC register, top bit in the lowest field bit."""
    return int(f"{register:0{width}b}"[::-1], 2)


def crc8_of(cm_and_reserved):
    return crc_value(cm_and_reserved, 16, CRC8_SPEC)


def crc5_of(d):
    return crc_value(d, 10, CRC5_SPEC)


def payload_blocks(m):
    return 40 * m - 1


class JcFields(NamedTuple):
    cm: int
    d: int
    crc8_ok: bool
    crc5_ok: bool


def jc_fields(block):
    crc8_ok = sent_order(crc8_of(field(block, JC_CRC8_COVER)), 8) == field(block, JC_CRC8_FIELD)
    crc5_ok = sent_order(crc5_of(field(block, JC_D_FIELD)), 5) == field(block, JC_CRC5_FIELD)
    return JcFields(field(block, JC_CM_FIELD), field(block, JC_D_FIELD), crc8_ok, crc5_ok)


def tso_of(block):
    return bool(field(block, TSO_VALID_FIELD)), field(block, TSO_CHANNEL_FIELD)


def crc16_ok(block):
    return crc16(block) == oh_crc(block)


# LANES
class WordLane(NamedTuple):
    valid: int = 0
    chan: int = 0
    data: int = 0
    err: int = 0


class EventLane(NamedTuple):
    valid: int = 0
    chan: int = 0
    cm: int = 0
    d: int = 0
    status: int = 0


IDLE_WORD = WordLane()
IDLE_EVENT = EventLane()


class OdmOutputs(NamedTuple):
    words: tuple
    events: tuple
    pready: int
    prdata: int
    pslverr: int
    irq: int
    apb_unchecked: tuple


class Block:
    __slots__ = ("valid", "sof", "err", "data", "_good")

    def __init__(self, valid, sof, err, data):
        self.valid, self.sof, self.err, self.data = valid, sof, err, data
        self._good = None

    @property
    def good(self):
        """A good OH block: sof, no err and a matching CRC-16."""
        if self._good is None:
            self._good = bool(self.valid and self.sof and not self.err and crc16_ok(self.data))
        return self._good

    @property
    def mfas(self):
        return field(self.data, MFAS_FIELD)


def unpack_blocks(valid, sof, err, data, num_ports):
    return [Block(valid >> j & 1, sof >> j & 1, err >> j & 1, data >> (257 * j) & BLOCK_MASK)
            for j in range(num_ports)]


# DATA PATH STATE
@dataclass
class ChannelEntry:
    running: bool = False
    cm: int = 0
    cm_next: int = 0
    good_jc: bool = False
    held: bool = False
    acc: int = 0
    streak: int = 0
    loj: bool = False
    msim: bool = False
    loj_seen: bool = False           # as the word rule sees them, SQUELCH_EDGES behind
    msim_seen: bool = False

    def restart(self):
        self.running = self.good_jc = self.held = self.loj = False
        self.cm = self.cm_next = self.acc = self.streak = 0

    def word(self):
        return (self.cm | int(self.running) << 16 | int(self.held) << 17 | int(self.loj) << 18
                | int(self.msim) << 19)


@dataclass
class SlotEntry:
    candidate: tuple = None          # (valid, channel)
    count: int = 0
    accepted: tuple = None
    msim: bool = False

    def word(self):
        if self.accepted is None:
            return int(self.msim) << 9
        valid, channel = self.accepted
        return channel | int(valid) << 7 | 1 << 8 | int(self.msim) << 9


@dataclass
class GroupPath:
    state: int = DISABLED
    ports: range = range(0)
    pm: int = 159
    expected: int = 0                # MFAS of the last OH block
    count: int = 0                   # blocks since the last OH block
    payload: int = 0                 # payload blocks since the multiframe start


def same_owner(accepted, entry):
    valid, channel = accepted
    entry_valid, entry_channel = entry[0], entry[1]
    if not valid and not entry_valid:
        return True
    return valid == entry_valid and channel == entry_channel


class StatusView:
    """Data path status as the registers read it, STATUS_EDGES behind the data path."""

    def __init__(self):
        self.words = {}

    def clear(self):
        self.words.clear()

    def group_word(self, group):
        return self.words.get(("group", group), 0)

    def slot_word(self, index):
        return self.words.get(("slot", index), 0)

    def channel_word(self, channel):
        return self.words.get(("channel", channel), 0)


class OdmDataPath:
    """Groups, calendar, slot overhead, channel table and word rule, one edge at a time."""

    def __init__(self, regs, num_ports=8, num_channels=64):
        self.regs = regs
        self.num_ports = num_ports
        self.num_channels = num_channels
        self.active = [(False, 0, False)] * (SLOTS * num_ports)
        self.words = defaultdict(dict)               # edge -> {port: WordLane}
        self.events = defaultdict(dict)              # edge -> {port: EventLane}
        self.reg_events = defaultdict(list)          # edge -> [(kind, index, amount)]
        self.status = defaultdict(list)              # edge -> [(key, word)]
        self.squelch = defaultdict(list)             # edge -> [(channel, loj, msim)]
        self.delivered = defaultdict(list)           # channel -> [(edge at the lane, data, err)]
        self.jc_events = []                          # (edge at the lane, port, EventLane)
        self.copies = []                             # (group, edge X, channels restarted)
        self.sync_losses = []                        # (group, edge)
        self.edge = -1
        self.commits_dropped = False                 # from edge L of a register reset to its internal reset
        self.configs = {}                            # GRP_CFG value: GroupConfig
        self.clear()

    def clear(self):
        self.groups = [GroupPath() for _ in range(self.num_ports)]
        self.channels = [ChannelEntry() for _ in range(self.num_channels)]
        self.slots = [SlotEntry() for _ in range(SLOTS * self.num_ports)]
        self.shown = {}
        self.dirty = set()
        self.squelch_dirty = set()

    def reset(self, edge):
        """The internal data path reset asserts at this edge: every block in flight is dropped."""
        for queue in (self.words, self.events, self.reg_events, self.status, self.squelch):
            queue.clear()
        self.clear()
        for channels in self.delivered.values():
            while channels and channels[-1][0] > edge:
                channels.pop()
        self.jc_events = [event for event in self.jc_events if event[0] <= edge]

    def clear_maps(self):
        self.active = [(False, 0, False)] * (SLOTS * self.num_ports)

    def preset(self, edge):
        """The register reset sets its block flag at this edge L."""
        self.clear_maps()
        self.commits_dropped = True
        for entry in self.channels:
            entry.restart()
            entry.msim = entry.loj_seen = entry.msim_seen = False
        self.squelch.clear()
        self.squelch_dirty.clear()

        # CHANNEL STATUS
        shown = edge + PRESET_STATUS_EDGES
        for due in [due for due in self.status if due > shown]:
            self.status[due] = [change for change in self.status[due] if change[0][0] != "channel"]
        for channel, entry in enumerate(self.channels):
            key = ("channel", channel)
            self.shown[key] = entry.word()
            self.status[shown].append((key, entry.word()))

    def passed(self, group, edge):
        if self.commits_dropped or not self.regs.passed:
            return False
        return self.regs.passed_before(group, edge)

    def group_config(self, group):
        value = self.regs.grp_cfg[group]
        config = self.configs.get(value)
        if config is None:
            config = self.configs[value] = self.regs.group_config(group)
        return config

    # ONE EDGE
    def step(self, edge, blocks, in_reset, preset_flag):
        self.edge = edge
        for channel, loj, msim in self.squelch.pop(edge, ()):
            entry = self.channels[channel]
            entry.loj_seen, entry.msim_seen = loj, msim
        if in_reset:
            self.copy_disabled(edge)
            return
        for group in range(self.num_ports):
            self.step_group(group, edge, blocks, preset_flag)
        self.flush(edge)

    def copy_disabled(self, edge):
        """Every group counts as DISABLED while the data path is in reset."""
        for group in range(self.num_ports):
            if self.passed(group, edge):
                self.copy(group, edge)
        self.flush(edge)

    def flush(self, edge):
        for key in self.dirty:
            kind, index = key
            if kind == "group":
                word = self.groups[index].state
            elif kind == "channel":
                word = self.channels[index].word()
            else:
                word = self.slots[index].word()
            if self.shown.get(key, 0) != word:
                self.shown[key] = word
                self.status[edge + STATUS_EDGES].append((key, word))
        self.dirty.clear()
        for channel in self.squelch_dirty:
            entry = self.channels[channel]
            self.squelch[edge + SQUELCH_EDGES].append((channel, entry.loj, entry.msim))
        self.squelch_dirty.clear()

    def step_group(self, group, edge, blocks, preset_flag):
        config = self.group_config(group)
        path = self.groups[group]
        passed = self.passed(group, edge)
        if not config.en or preset_flag:
            if path.state != DISABLED:
                self.leave(group, edge, sync_loss=False)
                self.set_state(group, DISABLED)
            if passed:
                self.copy(group, edge)
            return
        if path.state == DISABLED:
            path.ports = config.ports
            path.pm = payload_blocks(config.m)
            self.set_state(group, HUNT)
        members = [blocks[port] for port in path.ports]

        # HUNT
        if path.state == HUNT:
            if self.hunt_ends(members):
                restarted = self.copy(group, edge) if passed else set()
                self.set_state(group, ACQ)
                path.expected = members[0].mfas
                path.count = path.payload = 0
                self.multiframe_start(group, restarted)
                self.take_overhead(group, members, 0, edge)
            elif passed:
                self.copy(group, edge)
            return

        # CHECKS
        present = [block for block in members if block.valid]
        if not present:
            return
        path.count += 1
        frame_blocks = path.pm + 1
        oh = members[0].sof
        fault = len(present) != len(members) or any(block.sof != oh for block in members)
        if not fault:
            fault = path.count != frame_blocks if oh else path.count == frame_blocks
        expected = (path.expected + 1) & 0xFF
        if not fault and oh:
            fault = any(block.good and block.mfas != expected for block in members)
        if fault:
            self.leave(group, edge, sync_loss=True)
            self.set_state(group, HUNT)
            if passed:
                self.copy(group, edge)
            return

        # OH BLOCK
        if oh:
            path.expected = expected
            path.count = 0
            frame = expected % FRAMES
            if frame == 0:
                restarted = self.copy(group, edge) if passed else set()
                if path.state == ACQ:
                    self.set_state(group, RUN)
                self.multiframe_start(group, restarted)
                path.payload = 0
            self.take_overhead(group, members, frame, edge)
            return

        # PAYLOAD BLOCK
        slot = path.payload % SLOTS
        if path.state == RUN:
            for q, block in enumerate(members):
                self.word_rule(path.ports[q], slot, block, edge)
        if slot == SLOTS - 1:
            for channel in self.group_channels(group):
                entry = self.channels[channel]
                entry.acc = (entry.acc + entry.cm) % path.pm
        path.payload += 1

    def set_state(self, group, state):
        self.groups[group].state = state
        self.dirty.add(("group", group))

    @staticmethod
    def hunt_ends(members):
        if not all(block.good for block in members):
            return False
        mfas = {block.mfas for block in members}
        return len(mfas) == 1 and next(iter(mfas)) % FRAMES == 0

    # CHANNELS
    def group_entries(self, group):
        ports = self.groups[group].ports
        return range(SLOTS * ports.start, SLOTS * ports.stop) if ports else range(0)

    def group_channels(self, group):
        return sorted({self.active[index][1] for index in self.group_entries(group) if self.active[index][0]})

    def slot_sets(self, entries):
        sets = defaultdict(set)
        for index in entries:
            valid, channel, _ = self.active[index]
            if valid:
                sets[channel].add(index)
        return sets

    def restart(self, channel):
        entry = self.channels[channel]
        loj = entry.loj
        entry.restart()
        self.dirty.add(("channel", channel))
        if loj:
            self.squelch_dirty.add(channel)

    def multiframe_start(self, group, restarted):
        pm = self.groups[group].pm
        for channel in self.group_channels(group):
            entry = self.channels[channel]
            if channel not in restarted:
                if entry.good_jc:
                    entry.cm = entry.cm_next
                    entry.held = False
                    entry.running = True
                elif entry.running:
                    entry.held = True
            entry.acc = entry.cm % pm
            entry.good_jc = False
            self.dirty.add(("channel", channel))

    def word_rule(self, port, slot, block, edge):
        valid, channel, _ = self.active[SLOTS * port + slot]
        if not valid:
            return
        entry = self.channels[channel]
        if not entry.running or entry.loj_seen or entry.msim_seen or entry.acc >= entry.cm:
            return
        err = int(bool(block.err) or entry.held)
        self.words[edge + WORD_EDGES][port] = WordLane(1, channel, block.data, err)
        self.delivered[channel].append((edge + WORD_EDGES, block.data, err))

    # SLOT OVERHEAD
    def take_overhead(self, group, members, frame, edge):
        path = self.groups[group]
        for q, block in enumerate(members):
            port = path.ports[q]
            index = SLOTS * port + frame
            if block.good:
                self.persist(index, tso_of(block.data), edge)
            valid, channel, jc = self.active[index]
            if valid and jc:
                self.take_jc(channel, block, port, path.pm, edge)

    def persist(self, index, value, edge):
        slot = self.slots[index]
        if slot.candidate == value:
            slot.count = min(slot.count + 1, PERSISTENCE)
        else:
            slot.candidate, slot.count = value, 1
        if slot.count == PERSISTENCE and slot.accepted != value:
            slot.accepted = value
            self.dirty.add(("slot", index))
            self.update_msim(index, edge)

    def update_msim(self, index, edge):
        slot = self.slots[index]
        msim = slot.accepted is not None and not same_owner(slot.accepted, self.active[index])
        if msim != slot.msim:
            slot.msim = msim
            self.dirty.add(("slot", index))
            if msim:
                self.reg_events[edge + STATUS_EDGES].append(("msim", index, 1))
        valid, channel, _ = self.active[index]
        if valid:
            self.update_channel_msim(channel)

    def update_channel_msim(self, channel):
        owned = [index for index, (valid, owner, _) in enumerate(self.active) if valid and owner == channel]
        msim = any(self.slots[index].msim for index in owned)
        entry = self.channels[channel]
        if msim != entry.msim:
            entry.msim = msim
            self.dirty.add(("channel", channel))
            self.squelch_dirty.add(channel)

    def take_jc(self, channel, block, port, pm, edge):
        if not block.good:
            self.jc_failed(channel, edge)
            return
        jc = jc_fields(block.data)
        cm_ok = jc.cm <= pm
        status = int(jc.crc8_ok) | int(jc.crc5_ok) << 1 | int(cm_ok) << 2
        event = EventLane(1, channel, jc.cm, jc.d, status)
        self.events[edge + EVENT_EDGES][port] = event
        self.jc_events.append((edge + EVENT_EDGES, port, event))
        if not (jc.crc8_ok and cm_ok):
            self.jc_failed(channel, edge)
            return
        entry = self.channels[channel]
        entry.cm_next = jc.cm
        entry.good_jc = True
        entry.streak = 0
        if entry.loj:
            entry.loj = False
            self.dirty.add(("channel", channel))
            self.squelch_dirty.add(channel)

    def jc_failed(self, channel, edge):
        entry = self.channels[channel]
        self.reg_events[edge + STATUS_EDGES].append(("jc_fail", channel, 1))
        entry.streak = min(entry.streak + 1, STREAK_LIMIT)
        if entry.streak == STREAK_LIMIT and not entry.loj:
            entry.loj = True
            self.reg_events[edge + STATUS_EDGES].append(("loj", channel, 1))
            self.dirty.add(("channel", channel))
            self.squelch_dirty.add(channel)

    # LEAVING ACQ OR RUN
    def leave(self, group, edge, sync_loss):
        if self.groups[group].state in (ACQ, RUN):
            channels = self.group_channels(group)
            for channel in channels:
                self.restart(channel)
            for index in self.group_entries(group):
                slot = self.slots[index]
                if slot.candidate is not None or slot.accepted is not None or slot.msim:
                    self.slots[index] = SlotEntry()
                    self.dirty.add(("slot", index))
            for channel in channels:
                self.update_channel_msim(channel)
            if sync_loss:
                self.reg_events[edge + STATUS_EDGES].append(("sync_loss", group, 1))
                self.sync_losses.append((group, edge))

    # COMMITS
    def copy(self, group, edge):
        """Apply the passed commit of the group at edge X and return the channels it restarts."""
        words = self.regs.take_commit(group)
        entries = sorted(words)
        old = self.slot_sets(entries)
        seen = set()
        shown = {}
        for index in reversed(entries):
            word = words[index]
            valid, channel = bool(word & MAP_VALID), word & CHANNEL_MASK
            jc = valid and channel not in seen
            if valid:
                seen.add(channel)
            self.active[index] = (valid, channel, jc)
            shown[index] = word | (MAP_JC if jc else 0)
        new = self.slot_sets(entries)
        restarted = {channel for channel in set(old) | set(new) if old.get(channel) != new.get(channel)}
        for channel in sorted(restarted):
            self.restart(channel)
        for index in entries:
            self.update_msim(index, edge)
        for channel in set(old) | set(new):
            self.update_channel_msim(channel)
        self.regs.show_copy(group, edge, shown, sorted(set(old) - set(new)))
        self.copies.append((group, edge, sorted(restarted)))
        return restarted


class OdmModel:
    """kpf_odu_demapper from the interface specification, one rising edge per step().

    step() takes everything sampled at an edge and returns what the outputs
    show at that edge. Both reset synchronizers run here from the levels
    sampled, and start as at power-on with both inputs low. Readings of the
    interface specification that the model makes:

    - A register or claim that changes at edge t is read with its old value
      by a transfer whose first access cycle ends at t. This holds for the
      claims at W, for ACTIVE, PENDING and the released claims at X + 2, and
      for the status registers at e + 6.
    - A write is refused on the state after the edge ending its first access
      cycle, which a read returns one edge later.
    - The walk checks the claim of each entry at the edge that reads it.
    - TSO persistence compares TSO.VALID and TSO.CHANNEL exactly. The rule
      that unassigned values are equal whatever their channel bits is
      applied to MSIM only.
    - A slot enters MSIM when it goes from not in MSIM to MSIM, and a
      raise of LOJ is a change from clear to set.
    - For the copy, the data path counts as in reset from the edge at which
      its internal reset asserts. The blocks taken at that edge are lost.
    - A register reset empties the data path's maps at edge L, which sets
      its block flag (L0 + 1 for L0 the first low sample), so the blocks
      taken at L see no entry. Those blocks still move the group, the
      calendar and the TSO persistence, and the groups are disabled from the
      blocks taken at L + 1. No passed commit is applied from L on, because
      the register reset drops it at L + 1.
    - Data path events that reach the registers while the internal register
      reset stands are lost. Those at the last edge of the block flag, one
      edge after the release, count.
    - CHAN_STATUS changes to every channel restarted at edge L + 5, read
      as the first reading gives, so a transfer whose first access cycle
      ends at L + 6 or later returns it. The restart overrides the channel
      status of the block taken at L - 1, and that of the blocks taken at
      L and later is never shown.
    - Only valid word and event lanes carry fields.
    """

    def __init__(self, num_ports=8, num_channels=64):
        self.num_ports = num_ports
        self.num_channels = num_channels
        self.rst = ResetSync()
        self.preset = ResetSync()
        self.regs = OdmRegs(num_ports, num_channels)
        self.path = OdmDataPath(self.regs, num_ports, num_channels)
        self.view = StatusView()
        self.edge = -1
        self.words_counted = 0
        self.err_words_counted = 0
        self.idle_words = (IDLE_WORD,) * num_ports
        self.idle_events = (IDLE_EVENT,) * num_ports

    def step(self, valid=0, sof=0, err=0, data=0, apb=None, rst_n=1, preset_n=1, blocks=None):
        edge = self.edge + 1
        self.edge = edge
        path, regs = self.path, self.regs

        # OUTPUTS AT THIS EDGE
        lanes = path.words.pop(edge, None)
        words = self.idle_words if not lanes else tuple(lanes.get(port, IDLE_WORD) for port in range(self.num_ports))
        lanes = path.events.pop(edge, None)
        events = (self.idle_events if not lanes
                  else tuple(lanes.get(port, IDLE_EVENT) for port in range(self.num_ports)))
        pready, prdata, pslverr = regs.expected_apb()
        outputs = OdmOutputs(words, events, pready, prdata, pslverr, regs.expected_irq(), regs.apb_unchecked())

        # DATA PATH
        if blocks is None:
            blocks = unpack_blocks(valid, sof, err, data, self.num_ports)
        if not self.preset.sampled and not self.preset.flag:
            path.preset(edge)
        path.step(edge, blocks, self.rst.internal, self.preset.flag)

        # REGISTERS
        reaching = path.reg_events.pop(edge, [])
        delivered = [] if words is self.idle_words else [word for word in words if word.valid]
        if delivered:
            reaching = reaching + [("words", 0, len(delivered)),
                                   ("err_words", 0, sum(word.err for word in delivered))]
        if self.rst.flag or self.preset.internal:
            reaching = []
        else:
            self.words_counted += len(delivered)
            self.err_words_counted += sum(word.err for word in delivered)
        changes = path.status.pop(edge, [])
        regs.edge = edge - 1
        if self.preset.internal:
            regs.reset()
            regs.edge = edge
        else:
            regs.step(apb, reaching, None if self.rst.flag else self.view)
        for key, word in changes:
            self.view.words[key] = word

        # RESETS
        if self.rst.edge(rst_n) == "asserted":
            path.reset(edge)
            self.view.clear()
            path.copy_disabled(edge)
        if self.preset.edge(preset_n) == "asserted":
            regs.reset()
            path.commits_dropped = False
        regs.blocked = self.preset.flag
        return outputs

    # STATE FOR TESTS
    def group_state(self, group):
        return self.path.groups[group].state

    def channel(self, channel):
        return self.path.channels[channel]

    def slot(self, index):
        return self.path.slots[index]

    def active_entry(self, index):
        return self.path.active[index]

    def expected_words(self, channel):
        return self.path.delivered[channel]

    def counters(self):
        regs = self.regs
        return dict(regs.counters, SYNC_LOSS=list(regs.sync_loss), JC_FAILS=list(regs.jc_fails))
