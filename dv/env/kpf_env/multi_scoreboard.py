# MultiScoreboard: the block scoreboard with a done event per group and groups that may stay silent.
from cocotb.triggers import ClockCycles, Event, First

from .scoreboard import LATENCY_MAX, Scoreboard


class MultiScoreboard(Scoreboard):
    """Scoreboard whose groups finish one by one.

    A silent group is one the test expects to be held off (a skew alarm, a
    map error). It needs no output at all, but every block it does send must
    match the model.
    """

    def add_group(self, name, ports, expected, target_blocks, input_cycle=None, dec_latency=0, silent=False):
        group = super().add_group(name, ports, expected, 0 if silent else target_blocks,
                                  input_cycle=input_cycle, dec_latency=dec_latency)
        group.silent = silent
        group.finished = Event()
        if silent:
            group.finished.set()
        return group

    def _group_cycle(self, group, sample, present):
        super()._group_cycle(group, sample, present)
        if group.started and not group.finished.is_set() and min(group.compared) >= group.target_blocks:
            group.finished.set()

    async def wait_group(self, group, clock, cycles):
        """Wait until every member of the group has been compared up to its target, or give up."""
        if not group.finished.is_set():
            await First(group.finished.wait(), ClockCycles(clock, cycles))
        return group.finished.is_set()

    def check_phase(self):
        for group in self.retired + self.groups:
            self.logger.info(self.summary(group))
            if group.silent:
                continue
            if not group.started:
                self.errors(f"{group.name}: no OH block ever left the member ports")
            elif min(group.compared) < group.target_blocks:
                self.errors(
                    f"{group.name}: only {min(group.compared)} of {group.target_blocks} blocks compared per member"
                )
            if group.latency_over:
                self.errors(f"{group.name}: {group.latency_over} blocks exceeded {LATENCY_MAX} cycles of latency")
        if self.stray_blocks:
            self.logger.error(f"scoreboard: {self.stray_blocks} blocks left ports of no running group")
        self.errors.dump(self.logger, "scoreboard")
        assert not self.errors, f"{len(self.errors)} scoreboard errors"
