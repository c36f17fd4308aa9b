# Long random test: every command with device faults, RAM soft errors, backpressure and resets

import random

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import Csr, Descriptor, Reason, prefix_key_mask
from command_bench import RegionSpec, RuleSpec, assign_probes, load_acl_rules, load_route_rules, rule_pool
from env.fault_bench import FaultBench, clean_pool, REGION_DEGRADED, REGION_FAIL_CLOSED
from env.records import Counter, FaultCode, TcamOp

ROUTE = RegionSpec(0, base=0, size=68, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
ACL = RegionSpec(1, base=256, size=42, key_width=104, acl=True, default_action=0xD0000001,
                 fail_action=0xF0000001)
TINY = RegionSpec(2, base=512, size=12, key_width=32, default_action=0xD0000002, fail_action=0xF0000002)
REGIONS = (ROUTE, ACL, TINY)

SEEDS = (401, 402)
EPOCHS = 2
BATCHES = 5
BATCH_SIZE = 16

# Fault records the armed faults may cause; anything else fails the test
EXPECTED_CODES = {FaultCode.UPDATE_DEVICE_ERROR, FaultCode.MISSING_RSP, FaultCode.INVALIDATE_FAILED,
                  FaultCode.FETCH_ERROR, FaultCode.SCRUB_MISMATCH}


def rule_sets(rng):
    routes = assign_probes(load_route_rules("route_ipv4_nested.txt", ROUTE.region, 32), rng, 32)
    acls = assign_probes(load_acl_rules("acl_rules.txt", ACL.region), rng, 104)
    tiny = []
    for number, length in enumerate(list(range(8, 31, 2)) + [31, 32]):
        key, mask = prefix_key_mask(32, 0x0A0B0C0D >> (32 - length), length)
        tiny.append(RuleSpec(TINY.region, 1500 + number, key, mask, 0x15000000 | number, 0, length))
    assign_probes(tiny, rng, 32)
    return routes + acls + tiny


def random_batch(bench, rules, count):
    """Random commands of all six kinds over the rule sets, with the odd
    malformed descriptor; the model decides each expected reason. Deletes,
    modifies and reads mostly name live rules, inserts mostly absent ones."""
    rng = bench.rng
    live = {rule.handle for rule in rules if bench.model.rule_by_handle(rule.handle)}
    batch = []
    for _ in range(count):
        present = [rule for rule in rules if rule.handle in live]
        absent = [rule for rule in rules if rule.handle not in live]
        known = rng.random() < 0.9
        pick = rng.random()
        if pick < 0.40 and absent:
            rule = rng.choice(absent) if known else rng.choice(rules)
            batch.append(rule.insert(action=rule.action ^ (rng.getrandbits(4) << 20)))
            live.add(rule.handle)
        elif pick < 0.62 and present:
            rule = rng.choice(present) if known else rng.choice(rules)
            batch.append(rule.delete())
            live.discard(rule.handle)
        elif pick < 0.74 and present:
            rule = rng.choice(present) if known else rng.choice(rules)
            batch.append(Descriptor.modify(rule.table, rule.handle, rng.getrandbits(32)))
        elif pick < 0.86:
            rule = rng.choice(present or rules)
            batch.append(rule.read())
        elif pick < 0.90:
            region = rng.choice(REGIONS).region
            batch.append(Descriptor.flush(region))
            live -= {rule.handle for rule in rules if rule.table == region}
        elif pick < 0.96:
            batch.append(Descriptor.fence())
        else:
            bad = rng.choice(rules).insert(handle=3000 + rng.randrange(100))
            bad.set_bit(rng.choice((0, 1, 4, 7)), rng.choice((45, 50, 60)))
            batch.append(bad)
    return batch


async def arm_fault(bench):
    """Arm one device fault on an update op, or none; returns a label."""
    rng = bench.rng
    device = bench.env.device
    pick = rng.random()
    if pick < 0.35:
        return None
    op = rng.choice((TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID, TcamOp.INVALIDATE))
    if pick < 0.8:
        perform = rng.random() < 0.5
        await device.force_parity(op=op, perform=perform, count=rng.randint(1, 2))
        return f"parity flag on {op.name} (performed {perform})"
    await device.drop_response(op=op)
    return f"dropped response of {op.name}"


async def soft_errors(bench, count, used):
    """Single-bit errors in random rows of the protected RAMs: corrected on
    read and written back by the walk, never visible in a result. A row is hit
    once an epoch, so no two flips can meet in one word."""
    for _ in range(count):
        ram = bench.rng.randrange(5)
        _, depth = await bench.env.rams.size(ram)
        row = bench.rng.randrange(depth)
        if (ram, row) not in used:
            used.add((ram, row))
            await bench.ram_single(ram, row)


async def sync_region_flags(bench, label):
    """A region that the block reports degraded or fail-closed must be one the
    model already holds so (from a failed INVALIDATE it applied)."""
    for spec in REGIONS:
        status = await bench.env.region_status(spec.region)
        cfg = bench.model.regions[spec.region]
        seen = (bool(status & REGION_DEGRADED), bool(status & REGION_FAIL_CLOSED))
        bench.expect(seen == (cfg.degraded, cfg.fail_closed),
                     f"{label}: region {spec.region} status 0x{status:x}, model degraded "
                     f"{cfg.degraded} fail-closed {cfg.fail_closed}")


async def epoch(bench, rules, pool, number):
    env = bench.env
    rng = bench.rng
    pause = rng.choice((0.0, 0.3, 0.6))
    env.set_backpressure(pause, pause / 2)
    await bench.bring_up(list(REGIONS), pool=pool)
    await bench.enable_interrupts()
    await bench.set_scrub(True)
    bench.log.info("epoch %s: AXI pause %.1f", number, pause)
    flipped = set()
    for batch_number in range(BATCHES):
        label = f"epoch {number} batch {batch_number}"
        await soft_errors(bench, rng.randint(0, 3), flipped)
        armed = await arm_fault(bench)
        descriptors = random_batch(bench, rules, BATCH_SIZE)
        bench.log.info("%s: %d commands, fault: %s", label, len(descriptors), armed or "none")
        await bench.run_faulty(descriptors, pool=pool, label=label, device_fault=armed is not None)
        await env.device.clear_faults()
        await sync_region_flags(bench, label)

        # Sometimes an INVALIDATE that fails for good, on a DELETE alone
        if rng.random() < 0.2:
            victims = [rule for rule in rules if bench.model.rule_by_handle(rule.handle)
                       and not bench.model.regions[rule.table].degraded]
            if victims:
                victim = rng.choice(victims)
                await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4)
                await bench.run_faulty([victim.delete()], pool=pool, device_fault=True,
                                       failing_invalidate=True,
                                       label=f"{label}: DELETE with a failing INVALIDATE")
                await sync_region_flags(bench, f"{label}: after the failing INVALIDATE")
        await bench.check_device()

    # Every degraded region comes back with a flush
    for spec in REGIONS:
        if bench.model.regions[spec.region].degraded:
            completions = await bench.run([Descriptor.flush(spec.region)], pool=pool,
                                          label=f"epoch {number}: flush of degraded region {spec.region}")
            bench.expect(completions[0].reason == Reason.OK, f"flush: {completions[0]}")
    await sync_region_flags(bench, f"epoch {number} end")
    await bench.read_all(label=f"epoch {number}: READ of every handle")
    await bench.check_device()
    counters = await bench.counters()
    await bench.pull_records()
    records = bench.take_records()
    unexpected = [str(r) for r in records if r.code not in EXPECTED_CODES]
    bench.expect(not unexpected, f"epoch {number}: unexpected fault records {unexpected[:8]}")
    bench.expect(counters[Counter.ECC_UNCORRECTABLE] == 0,
                 f"epoch {number}: ECC_UNCORRECTABLE {counters[Counter.ECC_UNCORRECTABLE]} from single-bit errors")
    bench.log.info("epoch %s: %d commands so far, counters %s", number, bench.commands_checked,
                   {c.name: counters[c] for c in (Counter.COMMANDS_OK, Counter.COMMANDS_REJECTED,
                                                  Counter.COMMANDS_FAILED, Counter.MOVES,
                                                  Counter.UPDATE_DEVICE_ERROR, Counter.ECC_CORRECTED,
                                                  Counter.SCRUB_PASSES)})

    # End the epoch with a reset under traffic and an access right after it
    await bench.start_searches(pool)
    await env.submit(random_batch(bench, rules, BATCH_SIZE))
    await ClockCycles(bench.dut.clk, rng.randint(50, 3000))
    await env.reset(cycles=rng.randint(1, 8), keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"epoch {number}: ID 0x{ident:08x} in the first cycle after reset")
    await env.lookups.stop()
    env.set_backpressure(0.0, 0.0)


@cocotb.test()
async def test_random_long(dut):
    """All six commands at random on fixed seeds, with device faults on update
    ops, single-bit RAM errors, AXI backpressure, the scrub running, searches
    on every cycle checked by the model, and a reset under traffic at the end
    of each epoch. One bench serves every seed, since a second one would put a
    second host memory model on the same AXI port."""
    bench = FaultBench(dut, "test_random_long", latency=3, seed=SEEDS[0], budget=20_000_000)
    for seed in SEEDS:
        bench.rng = random.Random(seed)
        bench.env.set_latency(3 + seed % 10)
        bench.log.info("seed %d, L=%d", seed, bench.env.latency)
        rules = rule_sets(bench.rng)
        # No bad-parity keys: their records would crowd the fault queue
        pool = clean_pool(rule_pool(rules, 32, bench.rng))
        for number in range(EPOCHS):
            bench.model = type(bench.model)()
            bench.checker = type(bench.checker)(bench.model)
            await epoch(bench, rules, pool, f"{seed}.{number}")
    bench.finish()
