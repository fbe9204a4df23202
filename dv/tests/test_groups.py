import pyuvm

from kpf_env.base_test import KpfBaseTest
from kpf_env.scenario import GroupSetup


@pyuvm.test()
class EightGroups100G(KpfBaseTest):
    """Eight 1 x 100G groups on every slice at once, each with its own GID and M."""

    seed = 5201
    frames_compared = 8

    async def body(self):
        bases = list(range(8))
        groups = list(range(8))
        m_values = [4, 5, 6, 7, 8, 9, 10, 11]
        self.rng.shuffle(groups)
        self.rng.shuffle(m_values)
        setups = [GroupSetup(index=group, kind=0, nphy=1, base=base, m=m, gid=0x90 + 7 * base)
                  for base, group, m in zip(bases, groups, m_values)]
        cycles = self.line_cycles_for(setups)
        runs = [self.new_group(setup, min_cycles=cycles) for setup in setups]
        bound = await self.bring_up(runs)
        locks = {run.index: run.lock_window for run in runs}
        self.logger.info(f"lock windows by group, in cycles after the last lane turned valid: {locks}")
        await self.run_to_end(runs, bound)
