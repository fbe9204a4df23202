import numpy as np

from .format import (
    BLOCK_BITS,
    MARKER_BITS,
    SYMBOL_BITS,
    SYNC,
    bits_to_int,
    blocks_per_frame,
    int_to_bits,
    marker_check,
    marker_bit_errors,
    oh_fields,
    payload_symbols,
    period_bits,
    words_to_bits,
)

SYNC_PATTERN = int_to_bits(SYNC, 64).tobytes()


def collect_streams(driver, n_cycles):
    # rebuild each physical lane's bit stream from the words taken while valid
    words = {}
    while n_cycles > 0:
        count = min(n_cycles, 4096)
        data, valid = driver.chunk_arrays(count)
        for lane in range(driver.lanes):
            words.setdefault(lane, []).append(data[valid[:, lane] == 1, lane])
        n_cycles -= count
    streams = {}
    for lane, parts in words.items():
        taken = np.concatenate(parts)
        if len(taken):
            streams[lane] = words_to_bits(taken)
    return streams


class LaneLock:
    def __init__(self, physical, lane, start, counts):
        self.physical = physical
        self.lane = lane
        self.start = start  # stream bit of the first accepted marker
        self.counts = counts  # marker count of every whole period from `start`


class IdealReceiver:
    def __init__(self, cfg, max_marker_errors=3):
        self.cfg = cfg
        self.max_marker_errors = max_marker_errors
        self.locks = {}

    def hunt(self, physical, bits):
        raw = bits.tobytes()
        nbits = period_bits(self.cfg.m)
        position = raw.find(SYNC_PATTERN)
        while 0 <= position <= len(bits) - MARKER_BITS:
            ok, lane, count = marker_check(bits_to_int(bits[position:position + MARKER_BITS]))
            if ok:
                counts = [count]
                following = position + nbits
                while following + MARKER_BITS <= len(bits):
                    value = bits_to_int(bits[following:following + MARKER_BITS])
                    expected = (counts[-1] + 1) & 255
                    if marker_bit_errors(value, lane, expected) > self.max_marker_errors:
                        break
                    counts.append(expected)
                    following += nbits
                return LaneLock(physical, lane, position, counts)
            position = raw.find(SYNC_PATTERN, position + 1)
        return None

    def receive(self, streams):
        self.locks = {}
        for physical, bits in streams.items():
            lock = self.hunt(physical, bits)
            if lock is not None and lock.lane < self.cfg.lanes:
                self.locks[lock.lane] = (lock, bits)
        members = {}
        for phy in range(self.cfg.nphy):
            for member, entries in self.receive_phy(phy).items():
                members.setdefault(member, []).extend(entries)
        return members

    def receive_phy(self, phy):
        cfg = self.cfg
        size = cfg.lanes_per_phy
        lanes = range(phy * size, phy * size + size)
        if not all(lane in self.locks for lane in lanes):
            return {}
        nbits = period_bits(cfg.m)
        payload_bits = SYMBOL_BITS * payload_symbols(cfg.m)
        payload = {}
        for lane in lanes:
            lock, bits = self.locks[lane]
            payload[lane] = {}
            for index, count in enumerate(lock.counts):
                start = lock.start + index * nbits + MARKER_BITS
                if start + payload_bits <= len(bits):
                    payload[lane][count] = bits[start:start + payload_bits]
        counts = [c for c in self.locks[lanes[0]][0].counts if all(c in payload[l] for l in lanes)]

        out = {}
        for q in range(cfg.k):
            entries = []
            for count in counts:
                symbols = np.empty((payload_symbols(cfg.m), 4, SYMBOL_BITS), dtype=np.uint8)
                for row in range(4):
                    symbols[:, row, :] = payload[cfg.lane_of(phy, q, row)][count].reshape(
                        -1, SYMBOL_BITS)
                blocks = blocks_from_bits(symbols.reshape(-1), blocks_per_frame(cfg.m))
                fields = oh_fields(blocks[0])
                entries.append(dict(phy=phy, q=q, count=count, mfas=fields["mfas"],
                                    fields=fields, blocks=blocks))
            # the member comes from the OH blocks whose CRC holds
            mids = [e["fields"]["mid"] for e in entries if e["fields"]["crc_ok"]]
            if mids:
                out.setdefault(max(set(mids), key=mids.count), []).extend(entries)
        return out


def blocks_from_bits(bits, count):
    rows = np.zeros((count, 264), dtype=np.uint8)
    rows[:, :BLOCK_BITS] = bits.reshape(count, BLOCK_BITS)
    packed = np.packbits(rows, axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]
