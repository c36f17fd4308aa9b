# Table swap tests: failed batches, refused commit sets, the old region and the scrub

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import TABLE_MAP_IDENTITY, Descriptor, Reason, swap_entries
from env.fault_bench import FaultCode, RamAccess, TcamField, TcamOp
from env.records import PoolEntry
from env.swap_faults import (
    LIVE_ACL,
    LIVE_ROUTE,
    LIVE_WIDE,
    OFF_REGION,
    SMALL_ROUTE,
    SPARE_ACL,
    SPARE_ROUTE,
    SPARE_WIDE,
    SwapBench,
    acl_version,
    fail_closed_answers,
    insert_entries,
    map_text,
    narrow_pool,
    random_acl_fields,
    random_prefixes,
    route_version,
)

ROUTE_TABLE = LIVE_ROUTE.region
SPARE_TABLE = SPARE_ROUTE.region
PREFIX_COUNT = 65


class RouteSets:
    """Three versions of one route table over the same prefixes: A live in
    region 0, B for the spare region 6 and C (all 64 prefixes) for region 3,
    each with actions of its own, so every probe shows which version answered."""

    def __init__(self, rng, count=24):
        self.prefixes = random_prefixes(rng, PREFIX_COUNT)
        self.live = route_version(rng, LIVE_ROUTE.region, 100, 0xA0000000, self.prefixes[:count])
        self.new = route_version(rng, SPARE_ROUTE.region, 300, 0xB0000000, self.prefixes[:count])
        self.small = route_version(rng, SMALL_ROUTE.region, 500, 0xC0000000, self.prefixes)
        self.rng = rng

    def pool(self, tables=(ROUTE_TABLE, SPARE_TABLE)):
        """Probes of every version on each table, and misses."""
        entries = []
        for table in tables:
            entries += narrow_pool(table, self.small[:32], self.rng, misses=4)
        return list(dict.fromkeys(entries))


async def route_setup(bench, count=24, tables=(ROUTE_TABLE, SPARE_TABLE)):
    sets = RouteSets(bench.rng, count)
    pool = sets.pool(tables)
    await bench.bring_up_all([])
    bench.use_pool(pool)
    completions = await bench.run(insert_entries(sets.live), pool=pool, label="live route table")
    refused = [str(cpl) for cpl in completions if cpl.reason != Reason.OK]
    bench.expect(not refused, f"live route table: refused {refused}")
    await bench.check_state("after bring-up")
    return sets, pool


def swap_routes(bench, commit=(ROUTE_TABLE,)):
    """SWAP of the route table and the spare table from the current map."""
    return bench.swap_desc(pairs=[(ROUTE_TABLE, SPARE_TABLE)], commit=commit)


async def batch_and_swap(bench, pool, descriptors, label, **faults):
    """Post a batch with its SWAP right behind it in one ring write, with
    searches of both tables at full rate; returns the completions."""
    await bench.start_searches(pool)
    completions = await bench.run_during(descriptors, label=label, **faults)
    await bench.stop_searches()
    bench.fail(bench.checker.check())
    return completions


async def rebuild_and_commit(bench, pool, rules, spare, label):
    """Flush the spare region (its flag clears), refill it and commit it to
    the route table in one ring write; then swap back at once."""
    completions = await bench.run([Descriptor.flush(spare)], pool=pool, label=f"{label}: flush")
    bench.expect_reason(f"{label}: flush", completions[0], Reason.OK)
    await bench.check_state(f"{label}: after the flush")
    pairs = [(ROUTE_TABLE, bench.model.table_map.index(spare))]
    batch = insert_entries(rules) + [bench.swap_desc(pairs=pairs, commit={ROUTE_TABLE})]
    completions = await batch_and_swap(bench, pool, batch, f"{label}: rebuild and SWAP")
    bench.expect_reason(f"{label}: rebuilt SWAP", completions[-1], Reason.OK)
    await bench.check_state(f"{label}: committed")
    back = bench.swap_desc(pairs=pairs, commit={ROUTE_TABLE})
    completions = await batch_and_swap(bench, pool, [back], f"{label}: swap back")
    bench.expect_reason(f"{label}: swap back", completions[0], Reason.OK)
    await bench.check_state(f"{label}: swapped back")


# ----------------------------------------------------------------------------
# Failed batches


@cocotb.test()
async def test_batch_failed_rejected_insert(dut):
    """A batch into the spare region with one INSERT refused (DUPLICATE_HANDLE,
    then REGION_FULL) and the SWAP right behind it: the SWAP is refused with
    BATCH_FAILED and the map stays. The flush clears the flag, and the rebuilt
    batch commits; swapping back at once passes."""
    bench = SwapBench(dut, "test_batch_failed_rejected_insert", latency=9, seed=601, budget=4_000_000)
    sets, pool = await route_setup(bench, tables=(ROUTE_TABLE, SPARE_TABLE, SMALL_ROUTE.region))

    # Reuse a handle of the live table
    label = "DUPLICATE_HANDLE in the batch"
    batch = [Descriptor.flush(SPARE_ROUTE.region)] + insert_entries(sets.new)
    batch[9] = sets.new[8].insert(handle=sets.live[3].handle)
    completions = await batch_and_swap(bench, pool, batch + [swap_routes(bench)], label)
    bench.expect_reason(label, completions[9], Reason.DUPLICATE_HANDLE)
    bench.expect_reason(label, completions[-1], Reason.BATCH_FAILED)
    await bench.check_state(label)
    await rebuild_and_commit(bench, pool, sets.new, SPARE_ROUTE.region, label)

    # Overfill the small region by one rule
    label = "REGION_FULL in the batch"
    batch = [Descriptor.flush(SMALL_ROUTE.region)] + insert_entries(sets.small)
    swap = bench.swap_desc(pairs=[(ROUTE_TABLE, SMALL_ROUTE.region)], commit={ROUTE_TABLE})
    completions = await batch_and_swap(bench, pool, batch + [swap], label)
    reasons = [cpl.reason for cpl in completions[1:-1]]
    bench.expect(reasons.count(Reason.REGION_FULL) == 1,
                 f"{label}: {reasons.count(Reason.REGION_FULL)} REGION_FULL completions, the case "
                 "was built for one")
    bench.expect_reason(label, completions[-1], Reason.BATCH_FAILED)
    await bench.check_state(label)
    await rebuild_and_commit(bench, pool, sets.small[:SMALL_ROUTE.size], SMALL_ROUTE.region, label)
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_batch_failed_device_write(dut):
    """A batch whose INSERT fails on a device write (WRITE_DATA, then
    WRITE_MASK_VALID, each answered with the parity flag and discarded): the
    SWAP behind it is refused with BATCH_FAILED. Flushed, rebuilt and committed."""
    bench = SwapBench(dut, "test_batch_failed_device_write", latency=7, seed=602, budget=4_000_000)
    env = bench.env
    sets, pool = await route_setup(bench)

    for op in (TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID):
        label = f"{op.name} error in the batch"
        first, rest = sets.new[:10], sets.new[10:]
        await bench.run([Descriptor.flush(SPARE_ROUTE.region)] + insert_entries(first), pool=pool,
                        label=f"{label}: first part")

        # Fail the next write of that kind, the first INSERT posted here
        await env.device.force_parity(op=op, perform=False)
        completions = await batch_and_swap(bench, pool, insert_entries(rest) + [swap_routes(bench)],
                                           label, device_fault=True)
        bench.expect(env.device.pending() == 0, f"{label}: the device fault did not fire")
        await env.device.clear_faults()
        failed = [cpl for cpl in completions[:-1] if cpl.reason == Reason.DEVICE_ERROR]
        bench.expect(len(failed) == 1, f"{label}: {len(failed)} DEVICE_ERROR completions, the case was "
                                       "built for one")
        bench.expect_reason(label, completions[-1], Reason.BATCH_FAILED)
        await bench.check_state(label)
    await rebuild_and_commit(bench, pool, sets.new, SPARE_ROUTE.region, "after the write errors")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_batch_failed_degraded(dut):
    """The spare region degrades during its batch: a DELETE of the batch whose
    INVALIDATE fails four times, then (with the roles exchanged) an
    uncorrectable action word met by a search, which fails no command. Each
    SWAP behind it is refused with BATCH_FAILED; the flush recovers the region
    and the rebuilt batch commits."""
    bench = SwapBench(dut, "test_batch_failed_degraded", latency=7, seed=603, budget=5_000_000)
    env = bench.env
    sets, pool = await route_setup(bench)

    # Fail a DELETE's INVALIDATE four times
    label = "DELETE failing in the batch"
    await bench.run([Descriptor.flush(SPARE_ROUTE.region)] + insert_entries(sets.new), pool=pool,
                    label=f"{label}: inserts")
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4)
    completions = await batch_and_swap(bench, pool, [sets.new[5].delete(), swap_routes(bench)], label,
                                       failing_invalidate=True)
    bench.expect(env.device.pending() == 0, f"{label}: the device faults did not all fire")
    bench.expect_reason(label, completions[0], Reason.DEVICE_ERROR)
    bench.expect_reason(label, completions[-1], Reason.BATCH_FAILED)
    closed = fail_closed_answers(bench.last_requests)
    bench.log.info("%s: %d searches answered FAIL_CLOSED", label, closed)
    await bench.check_state(label)
    await bench.pull_records()
    bench.take_records()
    await rebuild_and_commit(bench, pool, sets.new, SPARE_ROUTE.region, label)

    # Commit region 6, so table 6 reaches region 0 as the spare
    swap = swap_routes(bench)
    completions = await batch_and_swap(bench, pool, [swap], "region 6 live")
    bench.expect_reason("region 6 live", completions[0], Reason.OK)

    # Spoil an action word in region 0 and search it through table 6
    label = "uncorrectable action word in the batch"
    third = route_version(bench.rng, LIVE_ROUTE.region, 700, 0x30000000, sets.prefixes[:24])
    await bench.run([Descriptor.flush(LIVE_ROUTE.region)] + insert_entries(third), pool=pool,
                    label=f"{label}: inserts")
    victim = third[4]
    slot = bench.model.rule_by_handle(victim.handle).slot
    await bench.ram_double(RamAccess.ACTION, slot)
    key = victim.probe_key
    expected = bench.model.expect_lookup(SPARE_TABLE, key, ecc=True)
    await env.lookups.load_pool([PoolEntry(key, SPARE_TABLE)])
    batch = await env.lookups.run(count=40)
    seen = {(result.hit, result.action, result.status) for _, result in batch.pairs()}
    want = {(option.hit, option.action, option.status) for option in expected}
    bench.expect(batch.pairs() and seen <= want,
                 f"{label}: searches of the bad word answered {seen}, expected {want}")
    status = await env.region_status(LIVE_ROUTE.region)
    bench.expect(status & 1, f"{label}: region 0 REGION_STATUS 0x{status:x}, not degraded")
    bench.model.set_region_flags(LIVE_ROUTE.region, degraded=True)
    await bench.check_state(f"{label}: degraded")
    others = [entry for entry in pool if not (entry.table == SPARE_TABLE and entry.key == key)]
    swap = swap_routes(bench)
    completions = await batch_and_swap(bench, others, [swap], label)
    bench.expect_reason(label, completions[0], Reason.BATCH_FAILED)
    await bench.check_state(label)
    await bench.pull_records()
    records = bench.take_records()
    bench.expect(any(record.code == FaultCode.ECC_ACTION for record in records),
                 f"{label}: no ECC_ACTION record in {[str(record) for record in records]}")
    await rebuild_and_commit(bench, others, third, LIVE_ROUTE.region, label)
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_batch_failed_fetch_error(dut):
    """A descriptor fetch of the batch answers SLVERR: every region's flag is
    set and the SWAP is refused with BATCH_FAILED. The flush clears the spare
    region's flag alone; the rebuilt batch commits and clears the flags of the
    two regions it moves, and a SWAP of two other regions stays refused until
    its new region is flushed."""
    bench = SwapBench(dut, "test_batch_failed_fetch_error", latency=5, seed=604, budget=4_000_000)
    sets, pool = await route_setup(bench)
    acl_fields = random_acl_fields(bench.rng, 8)
    acl_live = acl_version(bench.rng, LIVE_ACL.region, 900, 0xA1000000, acl_fields)
    acl_new = acl_version(bench.rng, SPARE_ACL.region, 920, 0xB5000000, acl_fields)
    await bench.run(insert_entries(acl_live) + insert_entries(acl_new), label="ACL versions")

    label = "fetch error in the batch"
    batch = [Descriptor.flush(SPARE_ROUTE.region)] + insert_entries(sets.new) + [swap_routes(bench)]
    await bench.start_searches(pool)
    completions = await bench.run(batch, label=label, plant=(12,))
    await bench.stop_searches()
    bench.fail(bench.checker.check())
    bench.expect_reason(label, completions[12], Reason.FETCH_ERROR)
    bench.expect_reason(label, completions[-1], Reason.BATCH_FAILED)
    await bench.check_state(label)
    await rebuild_and_commit(bench, pool, sets.new, SPARE_ROUTE.region, label)

    # Swap in the ACL spare, still flagged by the fetch error
    label = "ACL spare after the fetch error"
    swap = bench.swap_desc(pairs=[(LIVE_ACL.region, SPARE_ACL.region)], commit={LIVE_ACL.region})
    completions = await bench.run([swap], pool=pool, label=label)
    bench.expect_reason(label, completions[0], Reason.BATCH_FAILED)
    await bench.run([Descriptor.flush(SPARE_ACL.region)] + insert_entries(acl_new), pool=pool,
                    label=f"{label}: flush and refill")
    swap = bench.swap_desc(pairs=[(LIVE_ACL.region, SPARE_ACL.region)], commit={LIVE_ACL.region})
    completions = await bench.run([swap], pool=pool, label=f"{label}: SWAP")
    bench.expect_reason(label, completions[0], Reason.OK)
    await bench.check_state(label)
    bench.finish()


# ----------------------------------------------------------------------------
# Commit set


async def swap_case(bench, label, pairs, commit, reason, pool=None):
    """One SWAP from the current map; searches run around it when pool is
    given (only for a SWAP that changes no table's type)."""
    desc = bench.swap_desc(pairs=pairs, commit=commit)
    before = map_text(bench.model.table_map)
    completions = await bench.run([desc], pool=pool, label=label)
    bench.expect_reason(label, completions[0], reason)
    await bench.check_state(label)
    bench.log.info("%s: map %s -> %s, %s", label, before, map_text(bench.model.table_map),
                   completions[0])
    return completions[0]


@cocotb.test()
async def test_swap_degraded_disabled_commit_set(dut):
    """Disabled, degraded and other-type regions in and out of the commit set:
    a committed table whose new region is disabled, degraded or of another
    type (route for ACL, ACL for wide ACL) refuses the SWAP with BATCH_FAILED,
    and the same exchange passes when the table is left out of the set."""
    bench = SwapBench(dut, "test_swap_degraded_disabled_commit_set", latency=6, seed=605,
                      budget=5_000_000)
    env = bench.env
    sets, pool = await route_setup(bench, tables=(ROUTE_TABLE, SPARE_TABLE, SMALL_ROUTE.region,
                                                    OFF_REGION))
    await bench.run(insert_entries(sets.small[:16]), pool=pool, label="small route region")

    # Commit disabled region 7, also onto its own table
    await swap_case(bench, "identity map, disabled table 7 committed", [], {OFF_REGION},
                    Reason.BATCH_FAILED, pool)
    await swap_case(bench, "identity map, tables 0 to 6 committed", [], set(range(7)), Reason.OK, pool)
    pair = [(SMALL_ROUTE.region, OFF_REGION)]
    await swap_case(bench, "disabled region for committed table 3", pair, {SMALL_ROUTE.region},
                    Reason.BATCH_FAILED, pool)
    await swap_case(bench, "disabled region for table 3 outside the set", pair, {OFF_REGION},
                    Reason.OK)
    await bench.search(pool, count=600)
    await swap_case(bench, "table 3 back to its region", pair, {SMALL_ROUTE.region}, Reason.OK)
    await bench.search(pool, count=600)

    # Degrade spare region 6
    label = "degrade region 6"
    await bench.run(insert_entries(sets.new), pool=pool, label=f"{label}: inserts")
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4)
    completions = await bench.run_faulty([sets.new[2].delete()], pool=pool, label=label,
                                         device_fault=True, failing_invalidate=True)
    bench.expect_reason(label, completions[0], Reason.DEVICE_ERROR)
    pair = [(ROUTE_TABLE, SPARE_TABLE)]
    await swap_case(bench, "degraded region for committed table 0", pair, {ROUTE_TABLE},
                    Reason.BATCH_FAILED, pool)
    await swap_case(bench, "degraded region for table 0 outside the set", pair, {SPARE_TABLE},
                    Reason.OK, pool)
    await swap_case(bench, "degraded region back to table 6, committed", pair,
                    {ROUTE_TABLE, SPARE_TABLE}, Reason.BATCH_FAILED, pool)
    await swap_case(bench, "degraded region back to table 6 outside the set", pair, {ROUTE_TABLE},
                    Reason.OK, pool)
    completions = await bench.run([Descriptor.flush(SPARE_ROUTE.region)], pool=pool,
                                  label="flush region 6")
    bench.expect_reason("flush region 6", completions[0], Reason.OK)
    await bench.check_state("region 6 recovered")
    await bench.pull_records()
    bench.take_records()

    # Exchange regions of other types, in and out of the set
    for pair, name in (((LIVE_ACL.region, SPARE_ROUTE.region), "route for ACL"),
                       ((LIVE_WIDE.region, SPARE_ACL.region), "ACL for wide ACL")):
        first, second = pair
        await swap_case(bench, f"{name}, table {first} committed", [pair], {first}, Reason.BATCH_FAILED)
        await swap_case(bench, f"{name}, table {second} committed", [pair], {second},
                        Reason.BATCH_FAILED)
        await swap_case(bench, f"{name}, empty commit set", [pair], set(), Reason.OK)
        await swap_case(bench, f"{name}, back with an empty commit set", [pair], set(), Reason.OK)
    await swap_case(bench, "ACL for ACL, both committed", [(LIVE_ACL.region, SPARE_ACL.region)],
                    {LIVE_ACL.region, SPARE_ACL.region}, Reason.OK)
    await swap_case(bench, "wide ACL for wide ACL, both committed", [(LIVE_WIDE.region, SPARE_WIDE.region)],
                    {LIVE_WIDE.region, SPARE_WIDE.region}, Reason.OK)
    bench.expect(bench.model.table_map != TABLE_MAP_IDENTITY, "the type cases left the identity map")
    await bench.search(pool, count=600)
    bench.finish()


# ----------------------------------------------------------------------------
# The old region right after the swap


@cocotb.test()
async def test_swap_old_region_flush_and_modify(dut):
    """MODIFY_ACTION and FLUSH_REGION of the old region posted in the same ring
    write as the SWAP, with searches of both tables on every cycle: searches
    accepted before the swap point see the old table untouched, and the SWAP's
    completion is written only after they returned."""
    bench = SwapBench(dut, "test_swap_old_region_flush_and_modify", latency=12, seed=606,
                      budget=4_000_000)
    sets, pool = await route_setup(bench)
    await bench.run(insert_entries(sets.new), pool=pool, label="new version in region 6")
    third = route_version(bench.rng, LIVE_ROUTE.region, 700, 0x30000000, sets.prefixes[:24])

    for round_number, (old, refill) in enumerate(((LIVE_ROUTE.region, None),
                                                  (SPARE_ROUTE.region, third))):
        label = f"round {round_number + 1}: old region {old}"
        if refill is not None:
            await bench.run(insert_entries(refill), pool=pool, label=f"{label}: refill region 0")
        victim = next(iter(bench.model.rules[old].values()))
        commands = [swap_routes(bench), Descriptor.modify(old, victim.handle, 0x5A5A0000 | old),
                    Descriptor.flush(old)]
        since = len(bench.model.versions)
        writes = len(bench.completion_writes())
        completions = await batch_and_swap(bench, pool, commands, label)
        for completion in completions:
            bench.expect_reason(label, completion, Reason.OK)
        swap_index = bench.committed_version(since)
        written = bench.completion_writes()[writes:]
        if swap_index is None or not written:
            bench.fail([f"{label}: no committed map in the model ({swap_index}) or no completion "
                        f"write seen ({len(written)})"])
            continue
        bench.check_swap_drained(label, swap_index, written[0], bench.last_requests)
        await bench.check_state(label)
    bench.finish()


# ----------------------------------------------------------------------------
# Scrub repair around a swap


async def corrupt_silently(bench, slot, bit=2):
    """Flip a data bit under a zero mask bit, and the stored parity bit with
    it, so no search sees the corruption and only the scrub finds it."""
    await bench.env.device.flip(slot, TcamField.DATA, bit)
    await bench.env.device.flip(slot, TcamField.PARITY)
    bench.log.info("slot %d: data bit %d and the parity bit flipped at cycle %d", slot, bit,
                   bench.env.cycle)


def check_repair_records(bench, label, slot, records):
    mine = [record for record in records if record.slot == slot]
    codes = sorted(record.code for record in mine)
    bench.expect(codes == sorted([FaultCode.SCRUB_MISMATCH, FaultCode.SCRUB_REPAIR]),
                 f"{label}: records of slot {slot}: {[str(record) for record in mine]}")
    others = [str(record) for record in records if record.slot != slot]
    bench.expect(not others, f"{label}: other fault records {others}")


@cocotb.test()
async def test_swap_scrub_repair_around(dut):
    """A live rule repaired by the scrub just before a SWAP (the SWAP is posted
    as the repair's record pops), and a rule corrupted in the shadow region
    and repaired right after the SWAP that made it live. Searches of both
    tables run on every cycle and are checked against the map and the
    repair's fail-closed override of the region."""
    bench = SwapBench(dut, "test_swap_scrub_repair_around", latency=8, seed=607, budget=6_000_000)
    sets, pool = await route_setup(bench)
    await bench.run(insert_entries(sets.new), pool=pool, label="new version in region 6")
    await bench.pull_records()
    bench.take_records()
    await bench.set_scrub(True)

    # Repair live region 0, then swap
    label = "repair before the swap"
    target = next(rule for rule in sets.live if rule.length < 30)
    slot = bench.model.rule_by_handle(target.handle).slot
    await bench.wait_scrub_at(slot, distance=12)
    await corrupt_silently(bench, slot)
    await bench.start_searches(pool)
    cycles = await bench.follow_repair(slot, 300_000)
    bench.push_repair(LIVE_ROUTE.region, cycles)
    completions = await bench.run_during([swap_routes(bench)], label=f"{label}: SWAP")
    bench.expect_reason(label, completions[0], Reason.OK)
    bench.log.info("%s: SWAP posted %d cycles after the repair's record", label,
                   bench.last_windows[0][0] - cycles[3])
    await ClockCycles(dut.clk, 200)
    await bench.stop_searches()
    bench.fail(bench.checker.check())
    bench.log.info("%s: %d searches answered FAIL_CLOSED", label, fail_closed_answers(bench.last_requests))
    await bench.pull_records()
    check_repair_records(bench, label, slot, bench.take_records())
    await bench.check_slot_clean(label, slot)

    # Corrupt shadow region 0, swap it live, then repair
    label = "repair after the swap"
    target = next(rule for rule in sets.live[3:] if rule.length < 30)
    slot = bench.model.rule_by_handle(target.handle).slot
    await bench.wait_scrub_at(slot, distance=40)
    await corrupt_silently(bench, slot)
    await bench.start_searches(pool)
    completions = await bench.run_during([swap_routes(bench)], label=f"{label}: SWAP")
    bench.expect_reason(label, completions[0], Reason.OK)
    swap_end = bench.last_windows[0][1]
    cycles = await bench.follow_repair(slot, 400_000)
    if cycles[0] <= swap_end:
        raise AssertionError(f"{label}: the scrub reread slot {slot} at {cycles[0]}, before the SWAP "
                             f"completed at {swap_end}; the case needs a longer lead")
    bench.push_repair(LIVE_ROUTE.region, cycles)
    bench.log.info("%s: reread %d cycles after the SWAP's completion", label, cycles[0] - swap_end)
    await ClockCycles(dut.clk, 200)
    await bench.stop_searches()
    bench.fail(bench.checker.check())
    closed = fail_closed_answers(bench.last_requests)
    bench.expect(closed > 0, f"{label}: no search answered FAIL_CLOSED during the repair of a live rule")
    await bench.pull_records()
    check_repair_records(bench, label, slot, bench.take_records())
    await bench.check_slot_clean(label, slot)
    await bench.set_scrub(False)
    await bench.check_state("end")
    bench.finish()


# ----------------------------------------------------------------------------
# Long random run


class Family:
    """A live table and its spare table of one type, with the keys of every version."""

    def __init__(self, name, live_table, spare_table, make_version, keys, probes):
        self.name = name
        self.live_table = live_table
        self.spare_table = spare_table
        self.make_version = make_version
        self.keys = keys
        self.probes = probes

    def live_region(self, model):
        return model.table_map[self.live_table]

    def spare_region(self, model):
        return model.table_map[self.spare_table]


class RandomSwaps:
    """One seed's run: batches into the spare regions with the SWAP behind
    them, some with a fault, and stale, bad, back and refused SWAPs, edits of
    the live tables and flushes, all under searches on every cycle."""

    STEPS = ("batch", "batch", "batch", "batch", "stale", "bad", "back", "edit", "edit", "flush")
    # Draw each batch fault once in every round of seven
    FAULTS = (None, None, None, "duplicate", "write", "fetch", "degrade")

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.next_handle = 1000
        self.faults = []
        self.tally = {}
        rng = self.rng
        prefixes = random_prefixes(rng, 40)
        fields = random_acl_fields(rng, 16)
        self.families = [
            Family("route", LIVE_ROUTE.region, SPARE_ROUTE.region,
                   lambda region, first, base, keys: route_version(rng, region, first, base, keys),
                   prefixes, []),
            Family("ACL", LIVE_ACL.region, SPARE_ACL.region,
                   lambda region, first, base, keys: acl_version(rng, region, first, base, keys),
                   fields, []),
        ]
        pool = []
        for family in self.families:
            probes = family.make_version(0, 0, 0, family.keys)
            width = 32 if family.name == "route" else 104
            for table in (family.live_table, family.spare_table):
                pool += narrow_pool(table, probes, rng, misses=3, width=width)
        self.pool = list(dict.fromkeys(pool))

    def handles(self, count):
        first = self.next_handle
        self.next_handle += count
        if self.next_handle >= 4000:
            raise AssertionError("the run used up its handle range")
        return first

    def version(self, family, region, step):
        """A new version: a random share of the family's keys, actions tagged with the step."""
        keys = [key for key in family.keys if self.rng.random() < 0.8]
        base = ((step & 0xFF) << 16) | (0x10000000 if family.name == "route" else 0x20000000)
        return family.make_version(region, self.handles(len(keys)), base, keys)

    def count(self, name, completion):
        try:
            reason = Reason(completion.reason).name
        except ValueError:
            reason = f"0x{completion.reason:02x}"
        key = f"{name} {reason}"
        self.tally[key] = self.tally.get(key, 0) + 1

    async def batch(self, family, step):
        bench = self.bench
        env = bench.env
        model = bench.model
        spare = family.spare_region(model)
        rules = self.version(family, spare, step)
        if not self.faults:
            self.faults = list(self.FAULTS)
            self.rng.shuffle(self.faults)
        fault = self.faults.pop()
        self.tally[f"fault {fault}"] = self.tally.get(f"fault {fault}", 0) + 1
        label = f"step {step}: {family.name} batch of {len(rules)} into region {spare}, fault {fault}"
        entries = [Descriptor.flush(spare)] + insert_entries(rules)
        if fault == "duplicate" and rules:
            live = list(model.rules[family.live_region(model)].values())
            if live:
                position = self.rng.randrange(1, len(entries))
                entries[position] = rules[position - 1].insert(handle=self.rng.choice(live).handle)
        if fault == "degrade":
            # Run the flush before arming, so its INVALIDATEs pass
            await bench.run(entries, pool=self.pool, label=label)
            entries = [rules[self.rng.randrange(len(rules))].delete()] if rules else []
        swap = bench.swap_desc(pairs=[(family.live_table, family.spare_table)], commit={family.live_table})
        entries.append(swap)
        if fault == "write":
            await env.device.force_parity(op=self.rng.choice((TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID)),
                                          perform=False)
            completions = await bench.run_faulty(entries, pool=self.pool, label=label, device_fault=True)
            await env.device.clear_faults()
        elif fault == "degrade":
            await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4)
            completions = await bench.run_faulty(entries, pool=self.pool, label=label, device_fault=True,
                                                 failing_invalidate=True)
            await env.device.clear_faults()
        elif fault == "fetch":
            completions = await bench.run(entries, pool=self.pool, label=label,
                                          plant=(self.rng.randrange(1, len(entries)),))
        else:
            completions = await bench.run(entries, pool=self.pool, label=label)
        self.count(f"{family.name} batch SWAP", completions[-1])

    async def stale(self, family, step):
        bench = self.bench
        other = swap_entries(bench.model.table_map, [(SMALL_ROUTE.region, OFF_REGION)])
        desc = bench.swap_desc(pairs=[(family.live_table, family.spare_table)], commit={family.live_table},
                               expected=other)
        completions = await bench.run([desc], pool=self.pool, label=f"step {step}: stale SWAP")
        self.count("stale SWAP", completions[0])

    async def bad(self, family, step):
        bench = self.bench
        entries = list(bench.model.table_map)
        entries[self.rng.randrange(8)] = entries[self.rng.randrange(8)]
        reserved = self.rng.choice((0, 0, 1 << self.rng.randrange(8)))
        desc = Descriptor.swap(entries, {family.live_table}, bench.model.table_map, reserved)
        completions = await bench.run([desc], pool=self.pool, label=f"step {step}: bad SWAP")
        self.count("bad SWAP", completions[0])

    async def back(self, family, step):
        bench = self.bench
        desc = bench.swap_desc(pairs=[(family.live_table, family.spare_table)], commit={family.live_table})
        completions = await bench.run([desc], pool=self.pool, label=f"step {step}: {family.name} swap back")
        self.count(f"{family.name} swap back", completions[0])

    async def edit(self, family, step):
        """Deletes and inserts in the live region."""
        bench = self.bench
        region = family.live_region(bench.model)
        live = list(bench.model.rules[region].values())
        present = {(rule.key, rule.mask) for rule in live}
        commands = [Descriptor.delete(region, rule.handle) for rule in self.rng.sample(live, min(3, len(live)))]
        fresh = [rule for rule in self.version(family, region, step) if (rule.key, rule.mask) not in present]
        commands += insert_entries(fresh[:3])
        if not commands:
            return
        completions = await bench.run(commands, pool=self.pool, label=f"step {step}: {family.name} edits")
        for completion in completions:
            self.count("edit", completion)

    async def flush(self, family, step):
        bench = self.bench
        spare = family.spare_region(bench.model)
        completions = await bench.run([Descriptor.flush(spare)], pool=self.pool,
                                      label=f"step {step}: flush region {spare}")
        self.count("flush", completions[0])

    async def run(self, steps):
        bench = self.bench
        await bench.bring_up_all([])
        bench.use_pool(self.pool)
        for family in self.families:
            rules = self.version(family, family.live_table, 0)
            await bench.run(insert_entries(rules), pool=self.pool, label=f"{family.name} first version")
        for step in range(1, steps + 1):
            family = self.rng.choice(self.families)
            await getattr(self, self.rng.choice(self.STEPS))(family, step)
            await bench.pull_records()
            bench.take_records()
            if step % 4 == 0:
                await bench.check_state(f"step {step}")
        await bench.check_state("end")
        await bench.check_device()
        bench.log.info("outcomes: %s", ", ".join(f"{name} {count}" for name, count in sorted(self.tally.items())))


@cocotb.test()
async def test_swap_random_long(dut):
    """Random batches and SWAPs on a fixed seed (valid, stale, bad, refused
    after a rejected INSERT, a device write error, a degrade or a fetch
    error), edits of the live tables and flushes, with searches of every
    table on every cycle, each checked against the model."""
    bench = SwapBench(dut, "test_swap_random_long", latency=12, seed=611, budget=8_000_000)
    run = RandomSwaps(bench)
    await run.run(steps=64)
    for wanted in ("route batch SWAP OK", "route batch SWAP BATCH_FAILED", "ACL batch SWAP OK",
                   "ACL batch SWAP BATCH_FAILED", "stale SWAP STALE_TABLE_MAP", "bad SWAP BAD_TABLE_MAP",
                   "fault duplicate", "fault write", "fault fetch", "fault degrade"):
        bench.expect(run.tally.get(wanted, 0) > 0, f"no '{wanted}' outcome in the run")
    bench.finish()
