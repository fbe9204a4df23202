import functools

import cocotb
import pyuvm

from . import cover_points

# Named ahead of a test module in COCOTB_TEST_MODULES, this module makes
# every pyuvm test of that module sample the decoder's cover points, with no
# change to the tests or to the harness. It defines no test.
_run_test = pyuvm.uvm_root.run_test


@functools.wraps(_run_test)
async def run_test_sampled(self, *args, **kwargs):
    sampler = cover_points.start(cocotb.top)
    try:
        await _run_test(self, *args, **kwargs)
    finally:
        cover_points.stop(sampler)
        cover_points.export()
    # a decoder test whose lock step never ran sampled nothing, so it fails here
    if sampler is not None and not sampler.steps:
        raise RuntimeError("the decoder's lock step took no edge, so no cover point was sampled")


pyuvm.uvm_root.run_test = run_test_sampled
