# Kept slots inside ACL bands at 2,048 slots

import cocotb

import test_kept_bands as bands

# run_cocotb.py builds this module at the slot count its name ends in
SLOT_BITS = 11


def check_build(dut):
    width = len(dut.tcam_cmd_index)
    if width != SLOT_BITS:
        raise AssertionError(f"tcam_cmd_index is {width} bits wide: the top was not built with 2,048 slots")


@cocotb.test()
async def test_stray_slot_inside_acl_bands_2048(dut):
    """The narrow case of test_kept_bands at 2,048 slots and a latency of 3:
    a stray slot at 1632 taken by region 5 at its enable, moves up and down
    past it, searches that meet it first fail closed, and a clean repair
    that frees it."""
    check_build(dut)
    await bands.stray_slot_case(dut, "test_stray_slot_inside_acl_bands_2048", latency=3, seed=721)


@cocotb.test()
async def test_stray_pair_inside_wide_bands_2048(dut):
    """The ACL_WIDE case of test_kept_bands at 2,048 slots and a latency of
    12: a stray pair at 1704 taken by region 6, pair moves up and down past
    it, and clean repairs that free it."""
    check_build(dut)
    await bands.stray_pair_case(dut, "test_stray_pair_inside_wide_bands_2048", latency=12, seed=722)
