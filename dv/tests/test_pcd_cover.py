import pyuvm

from test_pcd_registers import DECODE_EDGES, INPUT_BEATS, LOAD_SPACING, DirectedTest, plan_schedule

LONGEST_WAIT = 24                # edges from a last beat to its load edge, at most


@pyuvm.test()
class ScheduleCorners(DirectedTest):
    """Eleven blocks whose last beats fall in every phase of the load window.

    Block 0 ends the edge before a load edge and starts at the next edge.
    Block 1 goes in one edge late, so it ends on a load edge and waits.
    Blocks 2 and 3 follow back to back: block 2 is held behind block 1 at the
    output, and block 3 finds the next two arrays busy and waits 24 edges.
    Blocks 4 to 10 each go in one edge late, which moves the last beat on by
    one phase per block. The test checks the plan and the model's schedule
    against each other, and the lock step checks the design against both.
    """

    seed = 9901
    bound = 3000
    gaps = (0, 1, 0, 0, 1, 1, 1, 1, 1, 1, 1)  # idle edges before each block

    async def body(self):
        origin = self.predictor.origin
        start = self.next_block_edge(16)
        start += (origin - start) % LOAD_SPACING
        lasts = []
        edge = start
        for gap in self.gaps:
            edge += gap
            lasts.append(edge + INPUT_BEATS - 1)
            edge += INPUT_BEATS
        plan = [(last, load, first) for last, (load, first) in zip(lasts, plan_schedule(origin, lasts))]
        missed = self.misses(origin, plan)
        self.check(missed is None, f"the plan misses its corner: {missed}")

        blocks = [self.light() if number % 3 else self.maker.awgn(2.5) for number in range(len(self.gaps))]
        self.send(blocks, gaps={place: {0: gap} for place, gap in enumerate(self.gaps) if gap}, at=start)
        await self.finish()
        self.check_plan(self.predictor.blocks, plan)
        for last, load, first in plan:
            self.logger.info(f"last beat at edge {last}, phase {(last - origin) % LOAD_SPACING}, load edge {load} "
                             f"(wait {load - last}), first output beat {first - load} edges after the load edge")

    @staticmethod
    def misses(origin, plan):
        """A message when the planned schedule misses a corner, else None."""
        phases = {(last - origin) % LOAD_SPACING for last, _, _ in plan}
        waits = {load - last for last, load, _ in plan}
        if phases != set(range(LOAD_SPACING)):
            return f"last beats in phases {sorted(phases)} only"
        if 1 not in waits or LONGEST_WAIT not in waits:
            return f"waits of {sorted(waits)} edges"
        if not any(first > load + DECODE_EDGES for _, load, first in plan):
            return "no block is held behind the one before"
        return None
