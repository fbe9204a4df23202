import random

import numpy as np
import pyuvm

from kpf_model.predict import SlotModel
from kpf_model.tx import BLOCK_BYTES
from kpf_env.base_test import KpfBaseTest
from kpf_env.scenario import GroupSetup, aligned_group

LOF = 16


def overrides(tx, member, frames, fields):
    """Send the OH blocks of these frames with other fields, and rebuild them in the payload."""
    instance = tx.instance_of(member)
    for frame in frames:
        values = fields(frame) if callable(fields) else dict(fields)
        tx.overrides[(member, frame)] = values
        block = tx.oh(instance, frame)
        tx.payload[instance][frame][0] = np.frombuffer(block.to_bytes(BLOCK_BYTES, "little"), dtype=np.uint8)


@pyuvm.test()
class OhFieldFaults(KpfBaseTest):
    """Bad FAW, CRC and MFAS in the OH blocks of a running group, below and at the limits of the state machines.

    Four bad FAWs, two CRC errors and four wrong MFAS values leave the slot
    in frame and in multiframe. Five bad FAWs take it out of frame, a bad FAW
    between good ones restarts the count back into frame, and five CRC-good
    wrong MFAS values take it out of multiframe. Each loss stops the group,
    which aligns again by itself.
    """

    seed = 6701
    setup = GroupSetup(index=5, kind=0, nphy=1, base=6, m=4, gid=0x6E)
    frames = 92
    bad_faw = 0x3E5A_C17A
    held = {"faw": range(20, 24), "crc": (25, 27), "mfas": range(29, 33)}
    out_of_frame = range(35, 40)
    restart = 41
    out_of_multiframe = range(60, 65)

    def make_scenario(self):
        self.rng = random.Random(self.seed)
        part = aligned_group(self.setup, self.rng, self.frames, offset=self.rng.randrange(60))
        tx = part.tx
        member = 0

        def wrong_mfas(frame):
            return {"mfas": tx.mfas(frame) ^ 0x5A}

        overrides(tx, member, self.held["faw"], {"faw": self.bad_faw})
        overrides(tx, member, self.held["crc"], {"crc_error": True})
        overrides(tx, member, self.held["mfas"], wrong_mfas)
        overrides(tx, member, self.out_of_frame, {"faw": self.bad_faw})
        overrides(tx, member, [self.restart], {"faw": self.bad_faw})
        overrides(tx, member, self.out_of_multiframe, wrong_mfas)
        self.slot_states(part)
        return self.scenario_of([part])

    def slot_states(self, part):
        """Frames in which the model's slot leaves IF or IM, and its CRC errors."""
        model = SlotModel()
        tx = part.tx
        instance = tx.instance_of(0)
        self.losses = []
        aligned = False
        for frame in range(tx.frames):
            model.oh(tx.block(instance, frame, 0))
            now = model.in_frame and model.in_multiframe
            if aligned and not now:
                self.losses.append(frame)
            aligned = now
        self.crc_errors = model.crc_errors
        self.logger.info(f"model slot leaves IF or IM at frames {self.losses}, {self.crc_errors} CRC errors")

    async def body(self):
        env = self.env
        scenario = self.make_scenario()
        await self.start(scenario)
        part = scenario.groups[0]
        watch = self.watches[0]
        port = part.ports[0]
        per_frame = part.blocks_per_frame
        self.check(self.losses == [self.out_of_frame[-1], self.out_of_multiframe[-1]],
                   f"the model leaves alignment at frames {self.losses}")

        if not await self.wait_blocks(watch, 1, int(20 * part.period_cycles)):
            return
        first = watch.runs[0]
        self.check(first.start_frame < self.held["faw"][0] - 2,
                   f"the group started at frame {first.start_frame}, too late for the first faults")
        await self.clear_interrupts()
        limit = int((self.out_of_multiframe[-1] + 16 - first.start_frame) * part.period_cycles)
        if not await self.wait_blocks(watch, 4 * per_frame, limit, runs=3):
            return

        runs = watch.runs
        self.logger.info(env.scoreboard.summary(watch))
        self.check(len(runs) == 3, f"{len(runs)} runs, three expected")
        ends = [min(run.next) for run in runs[:2]]
        for run, end, loss in zip(runs[1:], ends, self.losses):
            self.check(end <= loss * per_frame + 1,
                       f"a run ran to block {end}, the slot left alignment at the OH block of frame {loss}")
            self.check(end > (loss - 2) * per_frame, f"a run stopped at block {end}, before the faults of "
                                                     f"frames up to {loss}")
            self.check(run.start_frame > loss, f"a run restarted at frame {run.start_frame}, before {loss}")
        self.check(runs[1].start_frame < self.out_of_multiframe[0],
                   f"the second run started at frame {runs[1].start_frame}, after the wrong MFAS values")
        crc = await self.read_counter("SLOT_CRC_ERR_CNT", port)
        self.check(crc == self.crc_errors, f"SLOT_CRC_ERR_CNT[{port}] reads {crc}, expected {self.crc_errors}")
        status1 = await self.read_counter("IRQ_STATUS1")
        self.check(status1 >> (LOF + port) & 1, f"IRQ_STATUS1 reads 0x{status1:08x}, no LOF on slot {port} "
                                                 f"after five bad FAWs")
        await self.clear_interrupts()
        await self.check_running(part)
        for name in ("GRP_SKEW_CNT", "GRP_DEC_ERR_CNT"):
            value = await self.read_counter(name, part.setup.index)
            self.check(value == 0, f"{name}[{part.setup.index}] reads {value}")
        await self.disable_all()
        env.watchdog.disarm()
