import random
from collections import deque
from typing import NamedTuple

import numpy as np

from kpf_model.pcd_code import channel_awgn, flip_soft, soft_from_bits

CHUNK = 512


# VALID PATTERNS
class AlwaysValid:
    def __call__(self, cycle):
        return 1


class RandomValid:
    """A beat may go in each cycle with a fixed probability."""

    def __init__(self, probability, seed):
        self.probability = probability
        self.rng = random.Random(seed)
        self.first = 0
        self.values = []

    def __call__(self, cycle):
        while cycle >= self.first + len(self.values):
            self.first += len(self.values)
            self.values = [int(self.rng.random() < self.probability) for _ in range(CHUNK)]
        if cycle < self.first:
            return 1
        return self.values[cycle - self.first]


class BurstValid:
    """Runs of cycles open and closed to beats, each of a length drawn from its own range."""

    def __init__(self, open_run=(1, 80), closed_run=(1, 30), seed=0):
        self.open_run = open_run
        self.closed_run = closed_run
        self.rng = random.Random(seed)
        self.until = 0
        self.level = 0

    def __call__(self, cycle):
        while cycle >= self.until:
            self.level ^= 1
            self.until = max(self.until, cycle) + self.rng.randint(*(self.open_run if self.level else self.closed_run))
        return self.level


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
