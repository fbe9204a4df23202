import functools

import cocotb
import pyuvm

from . import cover_points

# Named ahead of a test module in COCOTB_TEST_MODULES, this module makes
# every pyuvm test of that module sample the transmitter's cover points,
# with no change to the tests or to the harness. It defines no test.
_run_test = pyuvm.uvm_root.run_test


@functools.wraps(_run_test)
async def run_test_sampled(self, *args, **kwargs):
    tasks = cover_points.start(cocotb.top)
    try:
        await _run_test(self, *args, **kwargs)
    finally:
        for task in tasks:
            task.cancel()
        cover_points.export()


pyuvm.uvm_root.run_test = run_test_sampled
