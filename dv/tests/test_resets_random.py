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


@cocotb.test()
async def test_random_long_wide_seed408(dut):
    """The long random run with the ACL_WIDE region of test_random_long's
    wide seed, on seed 408: wide commands and two-beat searches among the
    narrow traffic, and a reset under traffic at the end of each epoch, with
    wide INSERTs in flight and a wide search possibly cut between its beats."""
    await random_long(dut, "test_random_long_wide_seed408", 408, wide=True)
