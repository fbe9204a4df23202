from collections import deque
from typing import NamedTuple

import numpy as np

from kpf_model.pcd_code import channel_awgn, flip_soft, soft_from_bits
from kpf_tx_env.stimulus import AlwaysValid


# INPUT QUEUE
class Beat(NamedTuple):
    start: int
    data: int
    block: int = None                # index of the block in the test's list, for the log


class Idle(NamedTuple):
    cycles: int


class Until(NamedTuple):
    edge: int                        # no beat goes in before this edge


def block_items(beats, gaps=None, block=None, start=True):
    """Queue items of one block: its beats, beat 0 with in_start_i, and gaps[b] idle cycles before beat b."""
    items = []
    for index, data in enumerate(beats):
        if gaps and gaps.get(index):
            items.append(Idle(gaps[index]))
        items.append(Beat(int(start and index == 0), data, block))
    return items


class InputQueue:
    """Beats, exact idle runs and waits for an edge, in the order the input driver sends them.

    A beat goes out in a cycle the valid pattern opens, so the pattern
    adds gaps on top of the idle runs.
    """

    def __init__(self):
        self.items = deque()
        self.valid = AlwaysValid()
        self.sent = 0

    def extend(self, items):
        self.items.extend(items)

    def empty(self):
        return not self.items

    def next(self, cycle):
        items = self.items
        while items:
            item = items[0]
            if isinstance(item, Idle):
                if item.cycles <= 0:
                    items.popleft()
                    continue
                items[0] = Idle(item.cycles - 1)
                return None
            if isinstance(item, Until):
                if cycle < item.edge:
                    return None
                items.popleft()
                continue
            if not self.valid(cycle):
                return None
            items.popleft()
            self.sent += 1
            return item
        return None


# BLOCKS
class BlockMaker:
    """Information and soft blocks drawn from one seed."""

    def __init__(self, code, seed):
        self.code = code
        self.rng = np.random.default_rng(seed)

    def info(self):
        return self.rng.integers(0, 2, size=(self.code.k, self.code.k), dtype=np.uint8)

    def clean(self, q=7):
        info = self.info()
        return info, soft_from_bits(self.code.encode_block(info), q)

    def awgn(self, ebn0_db):
        info = self.info()
        return info, channel_awgn(self.code, self.code.encode_block(info), ebn0_db, self.rng)

    def random_reliability(self, low=0, high=7):
        info = self.info()
        bits = self.code.encode_block(info)
        return info, soft_from_bits(bits, self.rng.integers(low, high + 1, size=bits.shape))

    def with_errors(self, positions, q_wrong=7, q_right=7):
        """A block with the hard decision inverted at the (row, column) positions, given reliability q_wrong."""
        info = self.info()
        soft = soft_from_bits(self.code.encode_block(info), q_right)
        rows, columns = zip(*positions) if positions else ((), ())
        return info, flip_soft(soft, (np.array(rows, dtype=int), np.array(columns, dtype=int)), q_wrong)
