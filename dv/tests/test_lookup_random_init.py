# Lookup path from a random initial state

import cocotb

from env.records import Counter, Csr, FaultCode, STATUS_INIT_DONE, STATUS_INIT_ERROR, RegionCsr, region_csr
from test_lookup import ACL, ROUTE, LookupBench, full_rate_batch

ECC_FAULTS = {FaultCode.ECC_ACTION, FaultCode.ECC_SHADOW, FaultCode.ECC_HANDLE, FaultCode.ECC_TRIE, FaultCode.ECC_BAND}


@cocotb.test()
async def test_start_from_random_state(dut):
    """After reset from random register and RAM contents the sweep leaves a clean block."""
    bench = LookupBench(dut, latency=9, seed=61)
    env = bench.env
    await env.reset()
    await env.device.scramble()
    await bench.bring_up(regions=())
    status = await env.csr_read(Csr.STATUS)
    assert status & STATUS_INIT_DONE and not status & STATUS_INIT_ERROR, f"STATUS 0x{status:x}"
    for region in range(8):
        region_status = await env.csr_read(region_csr(region, RegionCsr.STATUS))
        assert region_status == 0, f"region {region} status 0x{region_status:x} after the sweep"
    counters = await env.read_counters()
    assert counters[Counter.ECC_UNCORRECTABLE] == 0 and counters[Counter.ECC_CORRECTED] == 0, counters
    records = await bench.fault_records()
    assert not [r for r in records if r.code in ECC_FAULTS], [str(r) for r in records]

    # Rules and full-rate searches work as from a clean start
    for region in (ROUTE, ACL):
        await bench.configure(region)
    await bench.run_commands(bench.nested_routes(chains=10, depth=4) + bench.acl_rules_random(10))
    bench.make_pool(2048)
    await env.lookups.load_pool(bench.pool)
    batch, windows = await full_rate_batch(bench, 4000)
    slots = await bench.check_slots(batch)
    bench.log.info("%d results checked (%d hit slots), %d windows", len(batch.pairs()), slots, windows)
    counters = await env.read_counters()
    assert counters[Counter.ECC_UNCORRECTABLE] == 0, counters
    env.assert_no_check_errors()
