# Scrub repairs of free slots between back-to-back commands

import cocotb
from cocotb.triggers import ClockCycles

from command_bench import RegionSpec, assign_probes, load_route_rules, rule_pool
from env.fault_bench import FaultBench, clean_pool
from env.records import Counter, TcamField

ROUTE = RegionSpec(0, base=0, size=256, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)


@cocotb.test()
async def test_repairs_between_commands(dut):
    """Sixty free device slots outside every region are corrupted with the
    scrub running, so a repair (INVALIDATE and quarantine of the slot) comes
    every few hundred cycles. Meanwhile route rules are
    deleted and inserted again, one command at a time and in batches, so that
    repairs keep landing next to the planning of the next INSERT. Searches
    take half the cycles. Every
    command is checked by the model, every slot is repaired, and the device
    matches the model at the end. The free map's own checker assertions must
    stay quiet, which the simulator's exit status reports."""
    bench = FaultBench(dut, "test_repairs_between_commands", latency=4, seed=331, budget=4_000_000)
    env = bench.env
    rng = bench.rng
    rules = assign_probes(load_route_rules("route_ipv4_nested.txt", ROUTE.region, 32), rng, 32)
    pool = clean_pool(rule_pool(rules, 32, rng))
    await bench.bring_up([ROUTE], pool=pool)
    await bench.run([rule.insert() for rule in rules], label="rules")
    await bench.set_scrub(True)
    before = await bench.counters()
    slots = rng.sample(range(1024, 4096), 60)
    for slot in slots:
        await env.device.flip(slot, TcamField.DATA, rng.randrange(144))
    bench.log.info("%d free slots corrupted", len(slots))

    # Churn until the scrub has been round once, with single commands and batches in turn
    start_passes = (await bench.counters())[Counter.SCRUB_PASSES]
    round_number = 0
    while (await env.read_counter(Counter.SCRUB_PASSES)) - start_passes < 2 and round_number < 60:
        victims = rng.sample(rules, 6)
        if round_number % 2:
            for rule in victims:
                await bench.run([rule.delete()], pool=pool, rate=0.5)
                await bench.run([rule.insert(action=rule.action ^ 0x100)], pool=pool, rate=0.5)
        else:
            await bench.run([rule.delete() for rule in victims] + [rule.insert() for rule in victims],
                            pool=pool, rate=0.5, label=f"round {round_number}: batch")
        round_number += 1
    await ClockCycles(dut.clk, 2000)
    deltas = bench.deltas(before, await bench.counters())
    bench.log.info("%d rounds, %d commands, SCRUB_REPAIRS +%d", round_number, bench.commands_checked,
                   deltas[Counter.SCRUB_REPAIRS])
    bench.expect(deltas[Counter.SCRUB_REPAIRS] == len(slots),
                 f"SCRUB_REPAIRS +{deltas[Counter.SCRUB_REPAIRS]}, expected {len(slots)}")
    await bench.check_device()
    await bench.check_device_parity()
    await bench.search(pool, count=1000)
    bench.finish()
