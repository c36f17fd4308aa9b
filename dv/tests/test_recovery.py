# Recovery tests: flush ownership and failed move targets

import cocotb

from atc_defs import Descriptor, Reason
from cases.gen_rule_sets import nested_route_set
from command_bench import (
    RegionSpec,
    assign_probes,
    chain,
    chain_rule,
    delete_lowest,
    expect_plan,
    insert_all,
    load_route_rules,
    rule_pool,
    slot_of,
    with_misses,
)
from env import RamAccess
from env.fault_bench import FaultBench, clean_pool
from env.records import Counter, FaultCode, TcamOp
from env.recovery import (
    REGION_DEGRADED,
    REGION_FAIL_CLOSED,
    degrade_in_model,
    faulted_command,
    search_loose,
    used_of,
)

ADDRESS = 0x5A3C9E71
FLUSHED = RegionSpec(0, base=0, size=512, key_width=32, default_action=0xD0000000,
                     fail_action=0xF0000000)
OWNER = RegionSpec(1, base=1024, size=256, key_width=32, default_action=0xD0000001,
                   fail_action=0xF0000001)


def flushed_rules(rng, count=180, first_handle=2000):
    rules = []
    for number, (prefix, length) in enumerate(nested_route_set(32, count, seed=31)[:count]):
        address = (prefix << (32 - length)) | rng.getrandbits(32 - length)
        rules.append(chain_rule(FLUSHED.region, first_handle + number, address, length, 32,
                                0x20000000 | number))
    return rules


async def region_flags(bench, spec):
    status = await bench.env.region_status(spec.region)
    return status, status & (REGION_DEGRADED | REGION_FAIL_CLOSED)


# ----------------------------------------------------------------------------
# Flush ownership


@cocotb.test()
async def test_flush_spares_other_region_nodes(dut):
    """The trie nodes that the last insert of route region 1 took (a /32 leaf
    under a chain) are made uncorrectable, then route region 0 is flushed,
    which sweeps the whole node RAM and meets those words without being able
    to tell their region. Region 1 then inserts first, so a node freed by the
    flush would come back to it under a new prefix, and then deletes the
    spoiled leaf and more, one command at a time. Region 0 is filled, emptied
    and filled again. Region 1 may be degraded by the flush or by a command
    that meets a spoiled node (its commands are then refused until its own
    flush and its searches answer the model's rule or the fail action), or
    left as it was. Any other outcome, a misplaced rule, or a search that
    returns another rule fails the test."""
    bench = FaultBench(dut, "test_flush_spares_other_region_nodes", latency=6, seed=301,
                       budget=8_000_000)
    env = bench.env
    rng = bench.rng
    owner_rules = assign_probes(load_route_rules("route_ipv4_nested.txt", OWNER.region, 32), rng, 32)
    leaf = next(rule for rule in owner_rules if rule.length == 32)
    owner_first = [rule for rule in owner_rules if rule is not leaf][:40]
    owner_later = [rule for rule in owner_rules if rule is not leaf][40:]
    region0 = flushed_rules(rng)
    pool = clean_pool(rule_pool(owner_rules + region0, 32, rng))
    flush_pool = [entry for entry in pool if entry.table == FLUSHED.region]
    await bench.bring_up([FLUSHED, OWNER], pool=pool)

    # Fill region 1 first, so that its nodes come first in the node RAM
    trie_empty = await env.rams.dump(RamAccess.TRIE)
    await insert_all(bench, owner_first, pool, "region 1 rules", batch=16)
    first_rows, trie_before = await bench.ram_rows_changed(RamAccess.TRIE, trie_empty)
    await bench.run([leaf.insert()], pool=pool, label="region 1 leaf /32")
    leaf_rows, _ = await bench.ram_rows_changed(RamAccess.TRIE, trie_before)

    # The rows the leaf took from the free list are those no earlier insert wrote
    new_rows = [row for row in leaf_rows if row not in first_rows] or leaf_rows
    await insert_all(bench, region0, pool, "region 0 rules", batch=16)
    await bench.search(pool, count=2000)

    # Spoil the nodes the leaf took
    for row in new_rows:
        await bench.ram_double(RamAccess.TRIE, row)
    bench.log.info("trie rows %s changed by the leaf insert, %s spoiled", leaf_rows, new_rows)
    await bench.pull_records()
    bench.take_records()

    # Flush region 0 with searches of region 0 only
    before = await bench.counters()
    completions = await bench.run([Descriptor.flush(FLUSHED.region)], pool=flush_pool,
                                  label="flush of region 0")
    bench.expect(completions[0].reason == Reason.OK, f"flush of region 0: {completions[0]}")
    window = bench.last_windows[0]
    status, flags = await region_flags(bench, OWNER)
    degraded = bool(flags & REGION_DEGRADED)
    deltas = bench.deltas(before, await bench.counters())
    await bench.pull_records()
    records = bench.take_records()
    bench.log.info("after the flush: region 1 status 0x%x, ECC_UNCORRECTABLE +%d, records %s", status,
                   deltas[Counter.ECC_UNCORRECTABLE], [str(r) for r in records[:6]])
    if degraded:
        degrade_in_model(bench, OWNER.region, status, window)
    status0, flags0 = await region_flags(bench, FLUSHED)
    bench.expect(flags0 == 0, f"region 0 status 0x{status0:x} after its own clean flush")

    # Region 1 inserts first, so the lowest free node goes to its own new
    # prefixes, then works on the spoiled leaf, one command at a time
    before = await bench.counters()
    descriptors = [rule.insert() for rule in owner_later] + [leaf.delete()]
    descriptors += [rule.delete() for rule in rng.sample(owner_first, 12)] + [leaf.insert()]
    for number, desc in enumerate(descriptors):
        words = await env.read_counter(Counter.ECC_UNCORRECTABLE)
        completions = await bench.run_faulty([desc], ecc_fault=True,
                                             label=f"region 1 command {number}" if number % 8 == 0 else None)
        met = (await env.read_counter(Counter.ECC_UNCORRECTABLE) - words) & 0xFFFFFFFF
        if completions[0].reason == Reason.ECC_ERROR:
            bench.log.info("region 1 command %d (%s): ECC_ERROR, ECC_UNCORRECTABLE +%d", number, desc, met)

            # ECC_ERROR means an uncorrectable word was met, and every such read is counted
            bench.expect(met > 0, f"region 1 command {number} ({desc}) completed ECC_ERROR with no "
                         "uncorrectable word counted, so it met a node that the flush of region 0 freed")
        await sync_degraded(bench, OWNER)
    deltas = bench.deltas(before, await bench.counters())
    bench.log.info("region 1 commands: ECC_UNCORRECTABLE +%d, region 1 %s", deltas[Counter.ECC_UNCORRECTABLE],
                   "degraded" if bench.model.regions[OWNER.region].degraded else "healthy")
    await bench.read_all(label="READ of every handle")
    await bench.check_device()
    await search_loose(bench, pool, {OWNER.region}, 3000, "searches after region 1 commands")

    # Region 0 takes nodes from the rebuilt free list
    await insert_all(bench, region0, flush_pool, "region 0 rules again", batch=16)
    await bench.check_usage([FLUSHED.region])
    await search_loose(bench, pool, {OWNER.region}, 3000, "searches after region 0 refill")

    # Region 0 walks its trie again: every rule out and back in
    for number, rule in enumerate(region0):
        await bench.run([rule.delete()], label="region 0 deletes" if number == 0 else None)
    await insert_all(bench, region0, flush_pool, "region 0 rules a third time", batch=16)
    await bench.check_device()
    await search_loose(bench, pool, {OWNER.region}, 3000, "searches after region 0 churn")

    # Its own flush recovers region 1
    completions = await bench.run([Descriptor.flush(OWNER.region)], pool=flush_pool,
                                  label="flush of region 1")
    bench.expect(completions[0].reason == Reason.OK, f"flush of region 1: {completions[0]}")
    status, flags = await region_flags(bench, OWNER)
    bench.expect(flags == 0, f"region 1 status 0x{status:x} after its own flush")
    await insert_all(bench, owner_rules, pool, "region 1 rules again", batch=16)
    await bench.search(pool, count=3000)
    await bench.check_device()
    await bench.check_usage([FLUSHED.region, OWNER.region])
    bench.log.info("region 1 was %s by the flush of region 0, and is %s after its commands",
                   "degraded" if degraded else "left healthy",
                   "degraded" if bench.model.regions[OWNER.region].degraded else "healthy")
    bench.finish()


async def sync_degraded(bench, spec):
    """An ECC_ERROR completion degrades the region; mirror what REGION_STATUS shows."""
    status = await bench.env.region_status(spec.region)
    cfg = bench.model.regions[spec.region]
    if bool(status & REGION_DEGRADED) != cfg.degraded:
        bench.log.info("region %d degraded by a command that met a spoiled node", spec.region)
        window = bench.last_windows[-1] if bench.last_windows else None
        degrade_in_model(bench, spec.region, status, window)


# ----------------------------------------------------------------------------
# Failed move target


def move_region(region):
    return RegionSpec(region, base=600 + 8 * region, size=5, key_width=32,
                      default_action=0xD0000000 + region, fail_action=0xF0000000 + region)


@cocotb.test()
async def test_move_target_kept_after_failed_invalidate(dut):
    """The first move of a four-move insert fails at its target (WRITE_DATA
    with a parity error and the op discarded, or WRITE_MASK_VALID performed
    with its response missing), and every INVALIDATE retry of the target
    fails too. The target may hold a copy, so it must stay counted used
    (REGION_STATUS.USED) and unwritten while the region is degraded, through
    a flush that fails on it again, until a clean FLUSH_REGION frees it."""
    bench = FaultBench(dut, "test_move_target_kept_after_failed_invalidate", latency=7, seed=302,
                       budget=4_000_000)
    env = bench.env
    regions = [move_region(2), move_region(3)]
    chains = [chain(spec.region, 32, ADDRESS, (8, 12, 16, 20, 24), 1600 + 10 * spec.region,
                    0x46000000 + 0x100 * spec.region) for spec in regions]
    tops = [chain_rule(spec.region, 1690 + spec.region, ADDRESS, 4, 32, 0x47000000 + spec.region)
            for spec in regions]
    everything = [rule for rules in chains for rule in rules] + tops
    pool = with_misses(everything, regions[0].region) + with_misses([], regions[1].region)
    await bench.bring_up(regions, pool=pool)
    await bench.enable_interrupts()
    for spec, rules in zip(regions, chains):
        await insert_all(bench, rules, pool, f"region {spec.region}: fill")
        await delete_lowest(bench, rules[3:], pool, f"region {spec.region}: open the bottom")

    variants = ("WRITE_DATA parity, discarded", "WRITE_MASK_VALID performed, response missing")
    for spec, rules, top, label in zip(regions, chains, tops, variants):
        plan = expect_plan(bench, top.insert(), "down", 4, label)
        source, target = plan.moves[0]
        keys = [rule.entry() for rule in rules if slot_of(bench, rule) is not None] + [top.entry()]
        await bench.pull_records()
        bench.take_records()

        async def arm(device, label=label, target=target):
            if label.startswith("WRITE_DATA"):
                await device.force_parity(op=None, perform=False, count=5, index=target)
            else:
                await device.drop_response(op=TcamOp.WRITE_MASK_VALID, index=target)
                await device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4, index=target)

        before = await bench.counters()
        cpl, ops = await faulted_command(bench, top.insert(), keys, arm, label)
        bench.expect(cpl.reason == Reason.DEVICE_ERROR and cpl.moves == 0,
                     f"{label}: {cpl}, expected DEVICE_ERROR with no move")
        start, end = bench.last_windows[0]
        bench.model.set_region_flags(spec.region, start=start, end=end, degraded=True, fail_closed=True)
        bench.fail(bench.checker.check())
        failed = [op for op in ops if op.op == TcamOp.INVALIDATE and op.index == target]
        bench.expect(len(failed) == 4 and not any(op.performed for op in failed),
                     f"{label}: INVALIDATEs of target {target}: {[(op.cycle, op.performed) for op in failed]}")
        pending = env.device.pending()
        bench.expect(not pending, f"{label}: armed faults never fired (0x{pending:x})")
        await env.device.clear_faults()
        deltas = bench.deltas(before, await bench.counters())
        bench.check_counter_deltas(label, deltas, {Counter.UPDATE_DEVICE_ERROR: 5, Counter.MOVES: 0,
                                                   Counter.COMMANDS_FAILED: 1})
        await bench.pull_records()
        bench.check_record_codes(label, bench.take_records(),
                                 {FaultCode.UPDATE_DEVICE_ERROR: 5, FaultCode.INVALIDATE_FAILED: 1},
                                 allowed=(FaultCode.MISSING_RSP,))

        # The target stays used: four rules and the possible copy fill the region
        bench.model.strand_copy(spec.region, target)
        status = await env.region_status(spec.region)
        bench.expect(status & 0x3 == 0x3 and used_of(status) == spec.size,
                     f"{label}: REGION_STATUS 0x{status:x}, expected degraded, fail-closed and "
                     f"USED {spec.size} with target {target} counted")
        await bench.check_device()
        await bench.run([top.insert()], pool=keys, label=f"{label}: insert refused")
        await bench.read_all(label=f"{label}: READ of every handle")
        await bench.search(pool, count=400)

        # A flush that fails on the target again keeps it counted
        async def arm_flush(device, target=target):
            await device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4, index=target)

        cpl, ops = await faulted_command(bench, Descriptor.flush(spec.region), keys, arm_flush,
                                         f"{label}: flush failing on the target")
        bench.expect(cpl.reason == Reason.DEVICE_ERROR, f"{label}: flush {cpl}, expected DEVICE_ERROR")
        bench.model.strand_copy(spec.region, target)
        writes = [op for op in ops if op.index == target and op.op != TcamOp.INVALIDATE]
        bench.expect(not writes, f"{label}: target {target} written while it may hold a copy: {writes}")
        status = await env.region_status(spec.region)
        bench.expect(status & 0x3 == 0x3 and used_of(status) == 1,
                     f"{label}: after the failed flush REGION_STATUS 0x{status:x}, expected degraded, "
                     "fail-closed and USED 1")
        await bench.search(pool, count=300)

        # A clean flush frees it, and the region fills to its last slot again
        cpl, ops = await faulted_command(bench, Descriptor.flush(spec.region), keys, None,
                                         f"{label}: clean flush")
        bench.expect(cpl.reason == Reason.OK, f"{label}: clean flush {cpl}")
        await bench.check_usage([spec.region])
        await insert_all(bench, rules, keys, f"{label}: the chain again")
        await bench.check_usage([spec.region])
        bench.expect(bench.slot_owner(target) is not None,
                     f"{label}: slot {target} holds no rule of the refilled region")
        await bench.check_device()
        await bench.search(pool, count=300)
    bench.finish()
