import pyuvm

from kpf_model.tx_framer import FIFO_DEPTH
from kpf_tx_env.base_test import TxBaseTest, group

BOUND = 32


class Latency(TxBaseTest):
    """Every block from its acceptance to the edge at which lane 0 takes the word with its last bit.

    Ready and valid are high throughout. A block accepted before the start
    edge S counts from S. Both kinds are held to the same bound and logged
    apart.
    """

    configs = ()
    frames = 4
    bound = 8000

    async def body(self):
        configs = self.configs
        if not await self.run_periods(configs, self.frames):
            return
        for cfg in configs:
            low, high, count = self.latency_range(cfg)
            early_low, early_high, early_count = self.latency_range(cfg, before_start=True)
            self.logger.info(f"group {cfg.index}: latency {low} to {high} cycles over {count} blocks accepted "
                             f"from S on, {early_low} to {early_high} cycles from S over {early_count} blocks "
                             f"accepted before S")
            self.check(count >= self.frames * 150 * cfg.instances, f"group {cfg.index}: only {count} blocks measured")
            self.check(early_count >= FIFO_DEPTH * cfg.instances,
                       f"group {cfg.index}: only {early_count} blocks accepted before S")
            self.check(high is not None and high <= BOUND, f"group {cfg.index}: latency up to {high} cycles")
            self.check(early_high is not None and early_high <= BOUND,
                       f"group {cfg.index}: blocks accepted before S wait up to {early_high} cycles from S")
        await self.finish(configs)


@pyuvm.test()
class Latency100G(Latency):
    seed = 7901
    configs = (group(0, 0, 1, 0),)


@pyuvm.test()
class Latency2x200G(Latency):
    seed = 7902
    configs = (group(1, 1, 2, 0),)


@pyuvm.test()
class Latency800G(Latency):
    seed = 7903
    configs = (group(2, 3, 1, 0),)


@pyuvm.test()
class Latency100GM255(Latency):
    """A long frame, where blocks keep their latency across the marker."""

    seed = 7904
    configs = (group(3, 0, 1, 5, m=255),)
    frames = 1
    bound = 14000
