import numpy as np
import pyuvm

from kpf_pcd_env import IRQ_UNCORR, PcdBaseTest


@pyuvm.test()
class CleanFullReliability(PcdBaseTest):
    """Error-free blocks at reliability 7, back to back at the full input rate.

    Besides the lock step's comparison with the model, every block must come
    out as the information that was encoded, unflagged and with no bit
    corrected, and the counters must say so.
    """

    seed = 8101
    blocks = 100
    bound = 100 * 64 + 3000

    async def body(self):
        sent = [self.maker.clean(q=7) for _ in range(self.blocks)]
        self.send(sent)
        await self.finish()

        model_wrong = [block.index for block in self.predictor.delivered_blocks()
                       if block.result.uncorr or block.result.corrected
                       or not np.array_equal(block.result.info, sent[block.index][0])]
        self.check(not model_wrong, f"the model does not return {len(model_wrong)} of {self.blocks} clean blocks "
                                    f"unchanged, first {model_wrong[:6]}")
        seen = self.observed_blocks()
        self.check(len(seen) == self.blocks, f"{len(seen)} of {self.blocks} blocks seen at the output")
        wrong = [number for number, ((info, uncorr), (sent_info, _)) in enumerate(zip(seen, sent))
                 if uncorr or not np.array_equal(info, sent_info)]
        self.check(not wrong, f"{len(wrong)} output blocks differ from the information sent or are flagged, "
                              f"first {wrong[:6]}")
        blocks = sum(self.counters_read["BLOCKS"])
        corrected = sum(self.counters_read["CORRECTED_BITS"])
        uncorrectable = sum(self.counters_read["UNCORR_BLOCKS"])
        self.check(blocks == self.blocks, f"BLOCKS read {blocks}")
        self.check(corrected == 0, f"CORRECTED_BITS read {corrected}")
        self.check(uncorrectable == 0, f"UNCORR_BLOCKS read {uncorrectable}")
        status = await self.read("IRQ_STATUS")
        self.check(not status & IRQ_UNCORR, f"IRQ_STATUS reads 0x{status:x}")
        self.check_latency()
