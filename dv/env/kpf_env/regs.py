from dataclasses import dataclass


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    access: str
    reset: int
    stride: int = 0
    count: int = 1

    def at(self, index=0):
        if not 0 <= index < self.count:
            raise IndexError(f"{self.name}[{index}] is outside the map")
        return self.address + index * self.stride


REGISTERS = {
    register.name: register
    for register in (
        Register("ID", 0x000, "RO", 0x4B50_4652),
        Register("VERSION", 0x004, "RO", 0x0001_0000),
        Register("MARKER_ERR_MAX", 0x010, "RW", 3),
        Register("UNLOCK_MISSES", 0x014, "RW", 4),
        Register("DEC_LATENCY", 0x018, "RW", 16),
        Register("DRAINING", 0x01C, "RO", 0xFF),
        Register("IRQ_STATUS0", 0x020, "W1C", 0),
        Register("IRQ_ENABLE0", 0x024, "RW", 0),
        Register("IRQ_STATUS1", 0x028, "W1C", 0),
        Register("IRQ_ENABLE1", 0x02C, "RW", 0),
        Register("IRQ_STATUS2", 0x030, "W1C", 0),
        Register("IRQ_ENABLE2", 0x034, "RW", 0),
        Register("GRP_CFG", 0x100, "RW", 0, 16, 8),
        Register("GRP_STATUS", 0x104, "RO", 0, 16, 8),
        Register("GRP_SKEW_CNT", 0x108, "RC", 0, 16, 8),
        Register("GRP_DEC_ERR_CNT", 0x10C, "RC", 0, 16, 8),
        Register("LANE_STATUS", 0x200, "RO", 0, 4, 32),
        Register("LANE_BITERR_CNT", 0x280, "RC", 0, 4, 32),
        Register("LANE_LOSS_CNT", 0x300, "RC", 0, 4, 32),
        Register("SLOT_STATUS", 0x400, "RO", 0, 32, 8),
        Register("SLOT_OH", 0x404, "RO", 0, 32, 8),
        Register("SLOT_RSVD", 0x408, "RO", 0, 32, 8),
        Register("SLOT_CRC_ERR_CNT", 0x40C, "RC", 0, 32, 8),
        Register("PORT_ERR_BLK_CNT", 0x410, "RC", 0, 32, 8),
        Register("PORT_BLK_CNT", 0x414, "RC", 0, 32, 8),
    )
}

GROUP_STATES = ("WAIT", "ARM", "FILL", "RUN")
KINDS = {"100G": 0, "200G": 1, "400G": 2, "800G": 3}


def address_of(name, index=0):
    return REGISTERS[name].at(index)


def in_map(address):
    word = address & ~3
    return any(
        word == register.at(index)
        for register in REGISTERS.values()
        for index in range(register.count)
    )


def grp_cfg(enable, kind, nphy, base, m, gid):
    if isinstance(kind, str):
        kind = KINDS[kind]
    return (
        (int(enable) & 1)
        | (kind & 3) << 1
        | (nphy & 0xF) << 4
        | (base & 7) << 8
        | (m & 0xFF) << 16
        | (gid & 0xFF) << 24
    )


@dataclass(frozen=True)
class GroupStatus:
    state: str
    all_locked: bool
    map_committed: bool
    map_error: bool
    member_error: bool
    phys_armed: int
    phys_released: int

    @classmethod
    def decode(cls, value):
        return cls(
            state=GROUP_STATES[value & 3],
            all_locked=bool(value >> 4 & 1),
            map_committed=bool(value >> 5 & 1),
            map_error=bool(value >> 6 & 1),
            member_error=bool(value >> 7 & 1),
            phys_armed=value >> 8 & 0xFF,
            phys_released=value >> 16 & 0xFF,
        )


@dataclass(frozen=True)
class LaneStatus:
    locked: bool
    lane: int
    phase: int
    count: int

    @classmethod
    def decode(cls, value):
        return cls(
            locked=bool(value & 1),
            lane=value >> 8 & 0x1F,
            phase=value >> 16 & 0xF,
            count=value >> 24 & 0xFF,
        )


@dataclass(frozen=True)
class SlotStatus:
    in_frame: bool
    in_multiframe: bool
    lof: bool
    lom: bool
    expected_mfas: int

    @classmethod
    def decode(cls, value):
        return cls(
            in_frame=bool(value & 1),
            in_multiframe=bool(value >> 1 & 1),
            lof=bool(value >> 2 & 1),
            lom=bool(value >> 3 & 1),
            expected_mfas=value >> 8 & 0xFF,
        )
