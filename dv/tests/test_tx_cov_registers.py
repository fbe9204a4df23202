import pyuvm
from cocotb.triggers import FallingEdge

from kpf_model.tx_framer import ADDRESS_MAP
from kpf_tx_env.base_test import TxBaseTest, group

GLOBAL_GAP = range(0x040, 0x080, 4)          # upper half of the global page


@pyuvm.test()
class TxCovGlobalGap(TxBaseTest):
    """Reads and writes in the upper half of the global page are refused while a group sends."""

    seed = 8601
    bound = 6000

    async def transfer(self, address, value=None):
        if value is None:
            await self.env.apb.transfer(address)
        else:
            await self.env.apb.transfer(address, value, 0xF)
        await FallingEdge(self.env.dut.clk_i)
        return self.env.lockstep.transfers[-1]

    async def body(self):
        cfg = group(0, 0, 1, 0)
        await self.drained()
        await self.write("IRQ_ENABLE", 0xFF_FFFF)
        await self.enable(cfg)
        await self.started(cfg)

        for address in GLOBAL_GAP:
            self.check(address & 0xFFC not in ADDRESS_MAP, f"0x{address:03x} is in the model's map")
            read = await self.transfer(address)
            self.check(read.expect.slverr, f"the model completes a read of 0x{address:03x} without pslverr")
            write = await self.transfer(address, 0xFFFF_FFFF)
            self.check(write.slverr, f"the model completes a write to 0x{address:03x} without pslverr")

        self.check(await self.read("IRQ_ENABLE") == 0xFF_FFFF, "IRQ_ENABLE changed after refused writes")
        await self.cycles(200)
        await self.finish([cfg])
