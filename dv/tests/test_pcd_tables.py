import numpy as np
import pyuvm

from kpf_model.pcd_regs import unpack_table
from kpf_pcd_env import RandomValid
from test_pcd_registers import SPEC_RESET, DirectedTest

TABLES = ("ALPHA", "BETA")


class TableTest(DirectedTest):
    """ALPHA and BETA written while AWGN blocks flow, each block checked against the tables it must use.

    A block uses the tables as they stand in the cycle before its load edge,
    and a write takes effect at the edge that ends it. The lock step compares
    every output bit with the model, which takes the tables from the
    register model at the load edge. The test also works out each block's
    tables from its own log of writes, and decodes each block in the model
    with the tables it would have used had a write near its load edge, or
    during its decoding, been taken on the other side, to count the blocks
    whose bits tell the cases apart.
    """

    ebn0_db = (3.0, 4.0)

    def build_phase(self):
        super().build_phase()
        self.writes = []                 # (end edge, name, value) of every accepted table write
        self.values = {name: SPEC_RESET[name] for name in TABLES}

    def blocks(self, count):
        return [self.maker.awgn(self.rng.uniform(*self.ebn0_db)) for _ in range(count)]

    def new_value(self, name):
        while True:
            value = self.rng.getrandbits(32)
            if value != self.values[name]:
                return value

    async def table_write(self, name, edge=None, strobe=0xF):
        value = self.new_value(name)
        if edge is None:
            transfer = await self.access(name, value, strobe)
        else:
            transfer = await self.access_at(edge, name, value, strobe)
        self.check(transfer.slverr == (strobe != 0xF), f"write of {name} with pstrb 0x{strobe:x} at edge "
                                                       f"{transfer.end_cycle}: pslverr {int(transfer.slverr)}")
        if not transfer.slverr:
            self.writes.append((transfer.end_cycle, name, value))
            self.values[name] = value
        return transfer

    def tables_before(self, edge, flipped=None):
        """ALPHA and BETA in the cycle before `edge` by the log of writes, with one write taken on the other side."""
        values = {name: SPEC_RESET[name] for name in TABLES}
        for write in self.writes:
            taken = write[0] <= edge - 1
            if write == flipped:
                taken = not taken
            if taken:
                values[write[1]] = write[2]
        return unpack_table(values["ALPHA"]), unpack_table(values["BETA"])

    def check_tables(self):
        """Each block's tables in the model match the log, and count the blocks whose bits depend on a nearby write."""
        blocks = self.predictor.delivered_blocks()
        near = far = near_depends = far_depends = 0
        for block in blocks:
            expected = self.tables_before(block.load_edge)
            if (block.alpha, block.beta) != expected:
                self.checks(f"block {block.index} loaded at edge {block.load_edge} uses tables "
                            f"{block.alpha} {block.beta}, the log of writes gives {expected[0]} {expected[1]}")
            during = []
            for write in self.writes:
                offset = write[0] - block.load_edge
                if -2 <= offset <= 1:
                    near += 1
                    near_depends += self.depends(block, write)
                elif 1 < offset < block.first_edge - block.load_edge:
                    during.append(write)
            # the first and the last write during decoding stand for the rest, to keep the decoding time down
            for write in {during[0], during[-1]} if during else ():
                far += 1
                far_depends += self.depends(block, write)
        self.logger.info(f"{len(blocks)} blocks: {near} writes within two edges of a load edge, of which "
                         f"{near_depends} change the decoded bits if taken on the other side, {far} writes while a "
                         f"block decodes (the first and the last for each block), of which {far_depends} would change "
                         f"that block's bits")
        return near, near_depends, far, far_depends

    def depends(self, block, write):
        alpha, beta = self.tables_before(block.load_edge, flipped=write) if write[0] < block.load_edge else \
            self.tables_before(write[0] + 1)
        if (alpha, beta) == (block.alpha, block.beta):
            return False
        other = self.decoded((None, block.soft), alpha, beta)
        return not np.array_equal(other.info, block.result.info) or other.uncorr != block.result.uncorr


# WRITES AIMED AT LOAD EDGES
@pyuvm.test()
class TablesAroundLoads(TableTest):
    """Back-to-back blocks, one write at two edges before to one edge after each load edge, and two during decoding.

    The offsets from the load edge go round -2, -1, 0 and +1, so every block
    after the first meets one, and the register written is drawn each time.
    """

    seed = 9601
    count = 14
    bound = 14 * 64 + 2000

    async def body(self):
        blocks = self.blocks(self.count)
        start = self.next_block_edge(24)
        plan = self.planned(start, self.count)
        self.send_at(start, blocks=blocks)
        offsets = (-2, -1, 0, 1)
        for number in range(1, self.count):
            previous_load, load = plan[number - 1][1], plan[number][1]
            offset = offsets[(number - 1) % len(offsets)]
            low, high = previous_load + 8, load + offset - 10
            middle = sorted(self.rng.sample(range(low, high), 2))
            if middle[1] - middle[0] < 6:
                middle = [low, high]
            for edge in middle:
                await self.table_write(self.rng.choice(TABLES), edge)
            await self.table_write(self.rng.choice(TABLES), load + offset)
        await self.finish()
        self.check_plan(self.predictor.blocks, plan)
        near, near_depends, far, far_depends = self.check_tables()
        self.check(near_depends >= self.count // 2, f"only {near_depends} of {near} writes near a load edge change "
                                                    f"the decoded bits")
        self.check(far_depends > 0, "no write during decoding would change a block's bits")


# WRITES AT RANDOM TIMES
@pyuvm.test()
class TablesRandomTiming(TableTest):
    """Blocks with random gaps in valid and table writes at random times, some of them with wrong strobes."""

    seed = 9602
    count = 16
    bound = 16 * 90 + 3000

    async def body(self):
        self.set_valid(RandomValid(0.8, self.seed))
        self.send(self.blocks(self.count))
        refused = 0
        while not self.env.lockstep.queue.empty():
            await self.cycles(self.rng.randint(0, 24))
            strobe = 0xF if self.rng.random() < 0.85 else self.rng.choice((0x0, 0x1, 0x7, 0xE))
            refused += strobe != 0xF
            await self.table_write(self.rng.choice(TABLES), strobe=strobe)
        await self.finish()
        near, near_depends, far, far_depends = self.check_tables()
        self.logger.info(f"{len(self.writes)} table writes taken and {refused} refused for their strobes")
        self.check(far_depends > 0, "no write during decoding would change a block's bits")
