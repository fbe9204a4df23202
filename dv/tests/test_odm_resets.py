import pyuvm

from kpf_odm_env import ACQ, HUNT, IRQ_MSIM, LATENCY, RUN, OdmBaseTest, chan_status_fields, grp_cfg, map_entry
from kpf_odm_env.registers import GRP_CFG_RESET, ID_VALUE, REGISTERS, every_address
from kpf_odm_env.stimulus import GapValid

WALK_EDGES = 16 * 2 + 2              # commit edge E to the walk end W of a 2-port group
SLOT_TSO_VALID = 1 << 7
SLOT_ACCEPTED = 1 << 8
SLOT_MSIM = 1 << 9


class ResetTest(OdmBaseTest):
    """A 2-member group at m = 4 with two channels, and a third one that a commit adds."""

    def traffic(self, valid=None):
        pm = 159
        self.first = self.channel(4, [(0, 2), (1, 2), (1, 11)], cm=lambda index: 60 + 3 * index)
        self.second = self.channel(8, [(0, 13)], cm=pm)
        self.third = self.channel(12, [(0, 5), (1, 6)], cm=77)
        return self.new_group(0, 0, 2, 4, [self.first, self.second], mfas=0x20, valid=valid)

    def pulse(self, name, low, high):
        resets = self.env.lockstep.resets
        resets.change(name, 0, low)
        resets.change(name, 1, high)
        self.logger.info(f"{name} sampled low from edge {low}, high from edge {high}")

    def check_windows(self, group, channels, low, quiet, rerun, end):
        """Words before the reset, none from edge `quiet` to the multiframe that runs again, and all after."""
        for channel in channels:
            if channel in group.meta.get("before", channels):
                self.check_delivery(channel.number, group.multiframe_edge(1), low - LATENCY - 1)
            words = self.words_of(channel.number, quiet, rerun + LATENCY - 1)
            self.check(not words, f"channel {channel.number} left {len(words)} words from edge {quiet} to the "
                                  f"first multiframe after the reset")
            self.check_delivery(channel.number, rerun, end)

    def mid_frame(self, group, first, position):
        """The first edge from `first` on that takes payload block `position` of a frame, for a feed without gaps."""
        edge = group.server.frame_starts[-1][3] + position
        while edge < first:
            edge += 40 * group.m
        return edge

    async def read_set_up_at(self, edge, name, index=0):
        """A read whose setup phase is sampled at `edge`."""
        self.check(self.cycle() < edge - 1, f"read of {name}[{index}] planned from edge {edge}: the test reached "
                                            f"edge {self.cycle()} first")
        await self.until_edge(edge - 1)
        transfer = await self.access(name, index=index)
        self.check(transfer.setup_cycle == edge, f"read of {name}[{index}] set up at edge {transfer.setup_cycle}, "
                                                 f"not {edge}")
        return transfer

    def run_start_after(self, group, edge):
        """Edge of the second multiframe start after `edge`, where a group that hunts from `edge` runs again."""
        starts = [start for start in group.start_edges() if start > edge]
        return starts[1] if len(starts) > 1 else None


@pyuvm.test()
class DataResetInTraffic(ResetTest):
    """rst_ni alone while the group runs and a commit waits for its walk.

    The walk ends while the data path is in reset, so the commit is applied
    at once. Status registers read zero while the block flag stands, the
    counters keep their values, and a read ends at the fourth edge that
    samples rst_ni high. The group hunts again from the first block taken
    after the release and runs with the new map.
    """

    seed = 7801
    bound = 14000

    async def body(self):
        group = self.traffic()
        await self.provision(group)
        server = group.server
        await self.until(lambda: server.multiframe >= 1 and server.frame >= server.frame_of(1, 5), self.bound,
                         "multiframe 1")
        group.meta["before"] = [self.first, self.second]
        group.channels = [self.first, self.second, self.third]
        await self.write_map(group)
        commit = await self.commit(group)
        low = commit + 10
        high = low + 40
        self.check(low + 2 < commit + WALK_EDGES + 1 < high, "the walk does not end in the reset")
        self.pulse("rst_ni", low, high)
        index, _ = self.next_start(group, high + 2)
        server.mapper.set_map(index, group.channels)
        await self.until_edge(low + 3)
        for name, entry in (("GRP_STATUS", 0), ("CHAN_STATUS", 4), ("SLOT_STATUS", 2), ("WORDS", 0)):
            value = await self.read(name, entry)
            if name != "WORDS":
                self.check(value == 0, f"{name}[{entry}] reads 0x{value:08x} in the data path reset")
        await self.access_at(high + 3, "GRP_STATUS")
        self.check(await self.wait_commit(group) == 0, "the commit was rejected")
        entry = await self.read("ACTIVE", 16 + 6)
        self.check(entry == map_entry(12) | 1 << 9, f"ACTIVE of slot (1, 6) reads 0x{entry:03x} after the reset")
        await self.until(lambda: server.multiframe >= index + 1 and server.frame >= server.frame_of(index + 1, 3),
                         self.bound, "the group to run again")
        end = self.cycle()
        await self.cycles(LATENCY + 2)
        rerun = group.multiframe_edge(index + 1)
        self.check(rerun == self.run_start_after(group, high + 2), f"the first RUN multiframe after the reset "
                                                                   f"starts at edge {rerun}")
        # the internal reset asserts at low + 2 and drops every block in flight
        self.check_windows(group, group.channels, low, low + 3, rerun, end)


@pyuvm.test()
class RegisterResetInTraffic(ResetTest):
    """preset_ni alone while the group runs, a short pulse and then a long one that a read meets.

    Every register returns to its reset value, so the group is disabled and
    its maps are gone. A transfer set up at the fourth edge that samples
    preset_ni high completes with one wait state, and a read set up one edge
    after preset_ni falls waits and completes once the register reset is over.
    The group is provisioned again and runs from its second multiframe start.
    """

    seed = 7802
    bound = 14000

    async def body(self):
        group = self.traffic()
        await self.provision(group)
        server = group.server
        await self.until(lambda: server.multiframe >= 1 and server.frame >= server.frame_of(1, 6), self.bound,
                         "multiframe 1")

        # short pulse, and a transfer set up at the fourth edge that samples preset_ni high
        low = self.cycle() + 6
        high = low + 3
        self.pulse("preset_ni", low, high)
        first = await self.access_at(high + 5, "GRP_CFG")
        self.check(first.setup_cycle == high + 3 and first.wait_states == 1 and first.rdata == GRP_CFG_RESET,
                   f"the read set up at edge {first.setup_cycle} took {first.wait_states} wait states and gave "
                   f"0x{first.rdata:08x}, preset_ni first sampled high at edge {high}")
        for name, index in (("MAP", 2), ("ACTIVE", 2), ("IRQ_ENABLE", 0), ("CHAN_STATUS", 4), ("GRP_STATUS", 0)):
            value = await self.read(name, index)
            self.check(value == 0, f"{name}[{index}] reads 0x{value:08x} after preset_ni")

        # long pulse met by a read
        second = self.cycle() + 6
        second_high = second + 20
        self.pulse("preset_ni", second, second_high)
        await self.until_edge(second)
        self.env.apb.monitor.expected_wait_states = None
        transfer = await self.access("ID")
        self.env.apb.monitor.expected_wait_states = 1
        self.check(transfer.rdata == ID_VALUE and transfer.setup_cycle == second + 1
                   and transfer.end_cycle >= second_high + 3,
                   f"the read set up at edge {transfer.setup_cycle} ended at edge {transfer.end_cycle} with "
                   f"0x{transfer.rdata:08x}, preset_ni sampled low from edge {second} to {second_high - 1}")
        self.counted = dict.fromkeys(self.counted, 0)
        self.counted_from = second_high + 3

        # the group again
        await self.write("GRP_CFG", grp_cfg(0, group.base, group.nport, group.m), group.number)
        await self.write_map(group)
        await self.commit(group)
        self.check(await self.wait_commit(group) == 0, "the commit after preset_ni was rejected")
        enabled = await self.enable(group)
        await self.until(lambda: self.running_since(group, enabled, 3), self.bound, "the group to run again")
        rerun = self.run_start_after(group, enabled)
        end = self.cycle()
        await self.cycles(LATENCY + 2)
        self.logger.info(f"enabled again at edge {enabled}, runs from edge {rerun}")
        # blocks taken up to the first low sample may still leave as words, those from L = low + 1 on never
        self.check_windows(group, group.channels, low, low + 1 + LATENCY, rerun, end)

    def running_since(self, group, edge, frames):
        start = self.run_start_after(group, edge)
        return start is not None and self.cycle() >= start + frames * 40 * group.m


@pyuvm.test()
class RandomInitialState(ResetTest):
    """Power-on from whatever state the simulator starts the design in, then traffic with valid gaps.

    The make target that runs this test starts the demapper's units from
    random two-state values. Every register must read its reset value after
    the power-on reset, and a group must come up and deliver every client
    block as in any other test.
    """

    seed = 7803
    bound = 12000

    async def body(self):
        for name, index, address in every_address():
            register = REGISTERS[name]
            if register.count > 1 and index not in (0, register.count - 1):
                continue
            value = await self.read(name, index)
            reset = 0 if register.access == "W" else register.reset
            self.check(value == reset, f"{name}[{index}] at 0x{address:03x} reads 0x{value:08x} after power-on")
        group = self.traffic(valid=GapValid(high=(30, 300), low=(1, 5), seed=self.seed))
        await self.provision(group)
        server = group.server
        await self.until(lambda: server.multiframe >= 2 and server.frame >= server.frame_of(2, 2), self.bound,
                         "multiframe 2")
        end = self.cycle()
        await self.cycles(LATENCY + 2)
        for channel in group.channels:
            self.check_delivery(channel.number, group.multiframe_edge(1), end)


@pyuvm.test()
class ResetEdges(ResetTest):
    """One-cycle pulses of rst_ni and preset_ni, checked at the edges of the synchronizer.

    With L0 the edge that samples a pulse low, the block flag is set at
    L0 + 1, the internal reset asserts at L0 + 2 and is removed after
    L0 + 3, and the flag clears after L0 + 4. Channel 20 fills member 0, so
    that every payload block of that member is a client block. The data
    path reset is sent twice, with the feed restarted at a multiframe start
    on the third and then on the fourth high sample. The register reset
    meets a read set up at its low sample and a CHAN_STATUS read at L + 5,
    where L = L0 + 1, and ends the test.
    """

    seed = 7804
    bound = 20000

    async def body(self):
        pm = 159
        full = self.channel(20, [(0, s) for s in range(16)], cm=pm)
        other = self.channel(33, [(1, 3), (1, 9)], cm=100)
        group = self.new_group(0, 0, 2, 4, [full, other], mfas=0x20)
        await self.provision(group)
        await self.until_running(group)

        # DATA PATH RESET
        low = self.mid_frame(group, self.cycle() + 8, 60)
        self.pulse("rst_ni", low, low + 1)
        self.at_edge(low + 1, lambda: self.restart_server(group, 0x40, group.channels, low + 3))
        first_run = group.multiframe_edge(1)
        read = await self.read_set_up_at(low, "GRP_STATUS")
        self.check(read.end_cycle == low + 2 and read.rdata == RUN,
                   f"GRP_STATUS read across rst_ni ended at edge {read.end_cycle} with 0x{read.rdata:x}, the flag "
                   f"sets at edge {low + 1}")
        read = await self.access_at(low + 3 + 20, "GRP_STATUS")
        self.check(read.rdata == HUNT, f"GRP_STATUS reads 0x{read.rdata:x} after a multiframe start taken at the "
                                       f"third high sample of rst_ni, edge {low + 3}")

        # the word at L0 + 2 is the last one
        self.check_delivery(full.number, first_run, low + 2 - LATENCY)
        for channel in group.channels:
            words = self.words_of(channel.number, low + 3)
            self.check(not words, f"channel {channel.number} left {len(words)} words from edge {low + 3} on")

        # the feed restarts on the fourth high sample, which the group takes
        second = self.cycle() + 8
        self.pulse("rst_ni", second, second + 1)
        self.at_edge(second + 1, lambda: self.restart_server(group, 0x60, group.channels, second + 4))
        read = await self.access_at(second + 4 + 20, "GRP_STATUS")
        self.check(read.rdata == ACQ, f"GRP_STATUS reads 0x{read.rdata:x} after a multiframe start taken at the "
                                      f"fourth high sample of rst_ni, edge {second + 4}")
        await self.until_running(group)
        rerun = group.multiframe_edge(1)

        # REGISTER RESET
        low = self.mid_frame(group, self.cycle() + 8, 80)
        self.pulse("preset_ni", low, low + 1)
        monitor = self.env.apb.monitor
        monitor.expected_wait_states = None
        read = await self.read_set_up_at(low, "GRP_CFG")
        monitor.expected_wait_states = 1
        enabled = grp_cfg(1, group.base, group.nport, group.m)
        self.check(read.end_cycle == low + 2 and read.wait_states == 1 and read.rdata == enabled,
                   f"GRP_CFG read set up as preset_ni fell ended at edge {read.end_cycle} after {read.wait_states} "
                   f"wait states with 0x{read.rdata:08x}, the internal reset asserts at edge {low + 2}")
        self.counted = dict.fromkeys(self.counted, 0)
        self.counted_from = low + 4

        # the channels restart in CHAN_STATUS at L + 5, after the claims are gone
        read = await self.access_at(low + 7, "CHAN_STATUS", index=full.number)
        fields = chan_status_fields(read.rdata)
        self.check(fields["running"] and not fields["claimed"],
                   f"CHAN_STATUS of channel {full.number} read with its first access cycle at edge {low + 6} gives "
                   f"0x{read.rdata:08x}, running and unclaimed expected")
        read = await self.access("CHAN_STATUS", index=full.number)
        self.check(read.rdata == 0, f"CHAN_STATUS of channel {full.number} reads 0x{read.rdata:08x} once restarted")

        # blocks taken up to L0 leave their words, those from L = L0 + 1 on never
        await self.cycles(LATENCY + 4)
        self.check_delivery(full.number, rerun, low)
        for channel in group.channels:
            words = self.words_of(channel.number, low + 1 + LATENCY)
            self.check(not words, f"channel {channel.number} left {len(words)} words from edge "
                                  f"{low + 1 + LATENCY} on")

    async def until_running(self, group):
        server = group.server
        await self.until(lambda: server.multiframe >= 1 and server.frame >= server.frame_of(1, 3), self.bound,
                         "multiframe 1 of the feed")


# SHORT REGISTER RESET AFTER THE FEED STOPS
class RegisterResetAfterFeed(ResetTest):
    """Group 1 on ports 0 and 1 runs with an accepted TSO in 28 of its slots, then its feed stops in mid-frame.

    preset_ni then falls for one to five cycles. The register reset empties
    the maps and disables the group, but it is neither an OH block nor a
    copy, so no slot enters MSIM. IRQ_STATUS is read 30 cycles after the
    release and again later, with SLOT_STATUS of every assigned slot and
    CHAN_STATUS of every channel.
    """

    bound = 16000
    irq_enable = IRQ_MSIM
    low_cycles = 1

    async def body(self):
        pm = 159
        channels = [self.channel(3, [(0, s) for s in range(8)], cm=pm),
                    self.channel(17, [(0, s) for s in range(8, 14)] + [(1, 0), (1, 1)], cm=97),
                    self.channel(40, [(1, s) for s in range(2, 12)], cm=130),
                    self.channel(62, [(1, 12), (1, 13)], cm=25)]
        group = self.new_group(1, 0, 2, 4, channels, mfas=0)
        owners = {16 * (group.base + q) + s: channel.number for channel in channels for q, s in channel.slots}
        await self.provision(group)
        server = group.server
        await self.until(lambda: server.multiframe >= 4, self.bound, "multiframe 4 of the feed")

        # every assigned slot holds its channel as accepted TSO
        model = self.model
        self.check(model.group_state(group.number) == RUN, "group 1 is not in RUN before the reset")
        wrong = [index for index, number in owners.items() if model.slot(index).accepted != (True, number)]
        self.check(not wrong, f"slots {wrong[:6]} hold no accepted TSO of their channel before the reset")
        for index in (min(owners), max(owners)):
            value = await self.read("SLOT_STATUS", index)
            self.check(value == SLOT_ACCEPTED | SLOT_TSO_VALID | owners[index],
                       f"SLOT_STATUS[{index}] reads 0x{value:03x} before the reset")

        # the feed stops between payload blocks 40 and 100, and preset_ni falls a few edges later
        stop = self.mid_frame(group, self.cycle() + 8, self.rng.randint(40, 100))
        self.at_edge(stop, server.stop)
        low = stop + self.rng.randint(1, 6)
        high = low + self.low_cycles
        self.pulse("preset_ni", low, high)
        self.counted = dict.fromkeys(self.counted, 0)
        self.counted_from = high + 3

        # IRQ_ENABLE again, so that irq_o would show MSIM as well
        await self.until_edge(high + 4)
        await self.write("IRQ_ENABLE", IRQ_MSIM)
        status = (await self.access_at(high + 30, "IRQ_STATUS")).rdata
        self.check(status == 0, f"IRQ_STATUS reads 0x{status:05x} 30 cycles after preset_ni, sampled low "
                                f"{self.low_cycles} times from edge {low}")
        await self.check_no_msim(owners, channels, "after the reset")
        await self.cycles(200)
        await self.check_no_msim(owners, channels, "200 cycles later")
        status = await self.read("IRQ_STATUS")
        self.check(status == 0, f"IRQ_STATUS reads 0x{status:05x} at the end")
        self.check(not model.regs.irq_status & IRQ_MSIM and not any(model.slot(index).msim for index in owners),
                   "the model shows MSIM after the reset")

    async def check_no_msim(self, owners, channels, when):
        shown = []
        for index in sorted(owners):
            value = await self.read("SLOT_STATUS", index)
            if value & SLOT_MSIM:
                shown.append(f"SLOT_STATUS[{index}] 0x{value:03x}")
        for channel in channels:
            value = await self.read("CHAN_STATUS", channel.number)
            if chan_status_fields(value)["msim"]:
                shown.append(f"CHAN_STATUS[{channel.number}] 0x{value:08x}")
        self.check(not shown, f"MSIM {when}: {', '.join(shown[:6])}{' and more' if len(shown) > 6 else ''}")


@pyuvm.test()
class NoMsimAfterOneCyclePreset(RegisterResetAfterFeed):
    seed = 7811


@pyuvm.test()
class NoMsimAfterTwoCyclePreset(RegisterResetAfterFeed):
    seed = 7812
    low_cycles = 2


@pyuvm.test()
class NoMsimAfterThreeCyclePreset(RegisterResetAfterFeed):
    seed = 7813
    low_cycles = 3


@pyuvm.test()
class NoMsimAfterFiveCyclePreset(RegisterResetAfterFeed):
    seed = 7815
    low_cycles = 5
