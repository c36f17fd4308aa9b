# Long random runs near full on more seeds, each epoch ending in a reset

import cocotb

from test_random_long import random_long


@cocotb.test()
async def test_random_long_seed403(dut):
    """The long random run of test_random_long on seed 403, in a module of its
    own so that it runs beside the other seeds."""
    await random_long(dut, "test_random_long_seed403", 403)


@cocotb.test()
async def test_random_long_seed404(dut):
    """The same run on seed 404."""
    await random_long(dut, "test_random_long_seed404", 404)
