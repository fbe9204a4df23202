import pyuvm

from kpf_pcd_env import PcdBaseTest
from kpf_pcd_env.base_test import COUNTED

SATURATED = 0xFFFF_FFFF
COUNTER_UNITS = {"BLOCKS": "u_blocks", "UNCORR_BLOCKS": "u_uncorr_blocks", "CORRECTED_BITS": "u_corrected_bits",
                 "PROTO_ERRORS": "u_proto_errors"}
HEADROOM = {"BLOCKS": 2, "UNCORR_BLOCKS": 1, "CORRECTED_BITS": 100, "PROTO_ERRORS": 1}
BLOCKS = 3
STRAY_BEATS = 2
EBN0_DB = 2.5                    # every block uncorrectable, with many corrected bits


def count_flops(dut, name):
    """The count flops of a counter, found by name because events alone cannot reach the top."""
    path = f"u_csr.{COUNTER_UNITS[name]}.count_q"
    try:
        return getattr(getattr(dut.u_csr, COUNTER_UNITS[name]), "count_q")
    except AttributeError as error:
        raise LookupError(f"{path} not found: {error}") from None


@pyuvm.test()
class CovCounterSaturation(PcdBaseTest):
    """Every counter placed just below the top holds at 32'hFFFF_FFFF and counts again after its read.

    The design's counts and the model's are set to the same values while no
    event is on its way. Three uncorrectable blocks and two beats without a
    start then carry every counter past the top, and the lock step compares
    each read with the register model.
    """

    seed = 8701
    bound = 3000

    async def body(self):
        dut = self.env.dut
        flops = {name: count_flops(dut, name) for name in COUNTER_UNITS}
        regs = self.env.scoreboard.regs
        blocks = [self.maker.awgn(EBN0_DB) for _ in range(BLOCKS + 1)]
        results = [self.decode(soft) for _, soft in blocks]
        corrected = sum(result.corrected for result in results[:BLOCKS])
        self.check(all(result.uncorr for result in results[:BLOCKS]),
                   f"a block at {EBN0_DB} dB is correctable in the model")
        self.check(corrected > HEADROOM["CORRECTED_BITS"],
                   f"the blocks correct {corrected} bits in the model, within the headroom")

        # PLACE NEAR THE TOP
        await self.cycles(4)
        for name, flop in flops.items():
            value = SATURATED - HEADROOM[name]
            flop.value = value
            regs.counters[name] = value

        # EVENTS PAST THE TOP
        self.send(blocks[:BLOCKS])
        await self.wait_sent()
        self.send_beats([8, (0, 0), 8, (0, 0)])
        await self.drain()
        for name in COUNTER_UNITS:
            value = await self.read(name)
            self.check(value == SATURATED, f"{name} reads 0x{value:08x} after more events than the headroom of "
                                           f"{HEADROOM[name]}")
            value = await self.read(name)
            self.check(value == 0, f"{name} reads 0x{value:08x} straight after a saturated read")

        # The events past the top are lost, so the bookkeeping of the reads
        # starts again from here.
        for name, key in COUNTED.items():
            self.counters_read[name] = []
            self.env.scoreboard.counted[key] = 0

        # COUNTING AGAIN
        self.send(blocks[BLOCKS:])
        await self.finish()
        self.check(self.counters_read["BLOCKS"] == [1], f"BLOCKS reads {self.counters_read['BLOCKS']} after "
                                                        f"one more block")

    def decode(self, soft):
        regs = self.env.scoreboard.regs
        return self.env.scoreboard.cached_decode(soft, tuple(regs.alpha_table), tuple(regs.beta_table))
