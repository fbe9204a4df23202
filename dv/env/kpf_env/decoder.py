import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from .report import ErrorLog
from .signals import read_packed, timebase


class DecoderResponder(pyuvm.uvm_component):
    """Answer the decoder port from a decoder model, one packed read and write per cycle.

    The model needs step(dec_data_o, dec_valid_o, dec_mtag_o), which returns
    (dec_data_i, dec_valid_i, dec_uncorr_i) for the same cycle and keeps the
    decoder latency itself.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.model = None
        self.errors = ErrorLog()
        self.words_sent = 0
        self.active = False

    def start_of_simulation_phase(self):
        self.dut.dec_data_i.value = 0
        self.dut.dec_valid_i.value = 0
        self.dut.dec_uncorr_i.value = 0

    def start(self, model):
        self.model = model
        cocotb.start_soon(self._respond())

    async def _respond(self):
        dut = self.dut
        clock = timebase()
        out_data = dut.dec_data_o
        out_valid = dut.dec_valid_o
        out_mtag = dut.dec_mtag_o
        in_data = dut.dec_data_i
        in_valid = dut.dec_valid_i
        in_uncorr = dut.dec_uncorr_i
        last = (None, None, None)
        while self.model is not None:
            await FallingEdge(dut.clk_i)
            valid, valid_x = read_packed(out_valid)
            if valid:
                data, _ = read_packed(out_data)
                mtag, mtag_x = read_packed(out_mtag)
                if mtag_x and self.active:
                    self.errors.append(f"cycle {clock.cycle()}: dec_mtag_o holds X")
                self.words_sent += valid.bit_count()
            else:
                data = mtag = 0
            if valid_x and self.active:
                self.errors.append(f"cycle {clock.cycle()}: dec_valid_o holds X")
            data_in, valid_in, uncorr_in = self.model.step(data, valid, mtag)
            if data_in != last[0]:
                in_data.value = data_in
            if valid_in != last[1]:
                in_valid.value = valid_in
            if uncorr_in != last[2]:
                in_uncorr.value = uncorr_in
            last = (data_in, valid_in, uncorr_in)

    def check_phase(self):
        self.errors.dump(self.logger, "decoder port errors")
        assert not self.errors, f"{len(self.errors)} decoder port errors"
