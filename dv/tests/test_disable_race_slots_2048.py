# Region disable against a command of the region, top built with 2,048 slots

import cocotb

from command_bench import CommandBench
from env.races import sweep_delays
from test_disable_race import LATENCY, insert_sweep, wide_insert_sweep

# Every delay across the command's fetch and entry, then coarser ones up to
# past its completion
DELAYS = sweep_delays(47, (56, 64, 80, 96, 112, 128, 144, 159))


@cocotb.test()
async def test_disable_race_insert_slots_2048(dut):
    """The narrow INSERT sweep of test_disable_race at 2,048 slots, without
    and then with random pauses on every AXI channel."""
    bench = CommandBench(dut, "test_disable_race_insert_slots_2048", latency=LATENCY, seed=821,
                         budget=1_500_000)
    await insert_sweep(bench, DELAYS, "narrow INSERT at 2,048 slots", rounds=((0.0, 0.0), (0.2, 0.2)))


@cocotb.test()
async def test_disable_race_wide_insert_slots_2048(dut):
    """The wide INSERT sweep of test_disable_race at 2,048 slots."""
    bench = CommandBench(dut, "test_disable_race_wide_insert_slots_2048", latency=LATENCY, seed=822,
                         budget=1_500_000)
    await wide_insert_sweep(bench, DELAYS, "wide INSERT at 2,048 slots")
