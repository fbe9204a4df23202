import pyuvm

from kpf_tx_env.base_test import TxBaseTest, group


class Markers(TxBaseTest):
    """Groups at several M, so that markers start at every symbol position of a word."""

    configs = ()
    periods = 7
    bound = 12000

    async def body(self):
        configs = self.configs
        if not await self.run_periods(configs, self.periods, extra=20):
            return
        for cfg in configs:
            period = 257 * cfg.m + 12
            run = self.run_of(cfg)
            words = min(phy.taken for phy in run.phys)
            frames = [frame for frame in range(words * 6 // period + 1) if frame * period < words * 6]
            positions = sorted({frame * period % 6 for frame in frames})
            self.logger.info(f"group {cfg.index}, M {cfg.m}: markers of frames 0 to {frames[-1]} start at "
                             f"symbols {positions} of a word")
            self.check(len(frames) >= min(self.periods, 2), f"group {cfg.index}: only {len(frames)} markers sent")
        await self.finish(configs)


@pyuvm.test()
class MarkersM4To7(Markers):
    """M = 4, 5, 6 and 7 side by side: M = 5 and 7 each visit all six positions in six periods."""

    seed = 7301
    configs = (group(0, 0, 1, 0, m=4), group(1, 0, 1, 1, m=5), group(2, 1, 1, 2, m=6), group(3, 2, 1, 4, m=7))


@pyuvm.test()
class MarkersM5Bonded(Markers):
    seed = 7302
    configs = (group(4, 0, 4, 0, m=5), group(5, 1, 2, 4, m=7))


@pyuvm.test()
class MarkersM254(Markers):
    seed = 7303
    configs = (group(6, 0, 1, 3, m=254),)
    periods = 2
    bound = 26000


@pyuvm.test()
class MarkersM255(Markers):
    seed = 7304
    configs = (group(7, 0, 1, 6, m=255),)
    periods = 2
    bound = 26000
