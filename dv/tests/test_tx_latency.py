import pyuvm

from kpf_tx_env.base_test import TxBaseTest, group, period_cycles

BOUND = 32


class Latency(TxBaseTest):
    """Every block from its acceptance to the edge at which lane 0 takes the word with its last bit.

    Ready and valid are high throughout. The bound holds for the blocks
    accepted at or after the start edge S, and those accepted before it
    wait for the start, so they are logged apart.
    """

    configs = ()
    frames = 4
    bound = 8000

    async def body(self):
        configs = self.configs
        await self.drained()
        await self.enable(*configs)
        if not await self.started(*configs):
            return
        longest = max(period_cycles(cfg) for cfg in configs)
        await self.cycles(self.frames * longest)
        for cfg in configs:
            low, high, count = self.latency_range(cfg)
            early = [entry for entry in self.run_of(cfg).latencies if entry[2] < self.run_of(cfg).start]
            self.logger.info(f"group {cfg.index}: latency {low} to {high} cycles over {count} blocks accepted "
                             f"from S on, {len(early)} blocks accepted before S waited "
                             f"{min(e[3] for e in early)} to {max(e[3] for e in early)} cycles")
            self.check(count >= self.frames * 150 * cfg.instances, f"group {cfg.index}: only {count} blocks measured")
            self.check(high is not None and high <= BOUND, f"group {cfg.index}: latency up to {high} cycles")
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
