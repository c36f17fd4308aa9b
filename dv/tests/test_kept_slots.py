# Slots kept used after an INVALIDATE that failed every retry

import cocotb

from atc_defs import RESP_OKAY, RESP_SLVERR, Descriptor, Reason
from command_bench import RegionSpec, chain, with_misses
from env.fault_bench import REGION_DEGRADED, REGION_FAIL_CLOSED, FaultBench, clean_pool
from env.kept_slots import (
    ATTEMPTS,
    WRITES,
    HeldSlotWatch,
    arm_failing_invalidates,
    check_failed_invalidates,
    check_no_overflow,
    check_repair,
    check_update_records,
    check_used,
    fill_rules,
    log_failed_checks,
    make_invalid,
    make_valid,
    run_checked,
    run_with_device_fault,
    set_up_disabled,
    start_records,
    wait_repair,
    write_enable,
)
from env.records import WIDE_KEY_MASK, Counter, FaultCode, TcamOp
from env.recovery import wait_records
from test_wide_commands import WIDE_WIDTH, wide_pool, wide_region, wide_rule

DEGRADED_AND_CLOSED = REGION_DEGRADED | REGION_FAIL_CLOSED

# Scrub waits, in cycles: a pass with no searches, with margin
PASS_LIMIT = 120_000


def route_region(region, base, size=16):
    return RegionSpec(region, base=base, size=size, key_width=32, default_action=0xD0000000 + region,
                      fail_action=0xF0000000 + region)


def acl_region(region, base, size=16, key_width=140):
    return RegionSpec(region, base=base, size=size, key_width=key_width, acl=True,
                      default_action=0xD0000000 + region, fail_action=0xF0000000 + region)


def route_rules(region, address, first_handle):
    return chain(region, 32, address, (8, 16, 24), first_handle, 0x40000000 + (region << 16))


def pool_of(rules, tables):
    entries = [rule.entry() for rule in rules]
    for table in tables:
        entries += with_misses([], table, count=2, seed=table + 11)
    return clean_pool(list(dict.fromkeys(entries)))


def free_slot_near(bench, spec, offset):
    """The free slot of a region nearest to base + offset."""
    used = bench.model.used_slots(spec.region)
    free = [slot for slot in range(spec.base, spec.base + spec.size) if slot not in used]
    if not free:
        raise AssertionError(f"region {spec.region} has no free slot")
    return min(free, key=lambda slot: abs(slot - spec.base - offset))


def reason_name(code):
    try:
        return Reason(code).name
    except ValueError:
        return f"0x{code:02x}"


async def deltas_since(bench, before):
    return bench.deltas(before, await bench.counters())


async def take_new_records(bench):
    await bench.pull_records()
    return bench.take_records()


async def failed_flush(bench, watch, spec, slot, pool, label):
    """FLUSH_REGION whose INVALIDATEs of `slot` fail every retry: it completes
    DEVICE_ERROR, the region stays degraded and fail-closed, and the slot is
    held in the region's USED."""
    env = bench.env
    await start_records(bench)
    before = await bench.counters()
    await arm_failing_invalidates(bench, slot)
    completions, ops = await run_with_device_fault(bench, watch, [Descriptor.flush(spec.region)], pool,
                                                   f"{label}: flush")
    bench.expect(completions[0].reason == Reason.DEVICE_ERROR,
                 f"{label}: flush {completions[0]}, expected DEVICE_ERROR")
    check_failed_invalidates(bench, label, ops, slot)
    pending = env.device.pending()
    bench.expect(not pending, f"{label}: armed INVALIDATE faults never fired (0x{pending:x})")
    await env.device.clear_faults()
    bench.model.hold_slot(slot)
    bench.fail(bench.checker.check())

    deltas = await deltas_since(bench, before)
    bench.check_counter_deltas(f"{label}: failed flush", deltas,
                               {Counter.UPDATE_DEVICE_ERROR: ATTEMPTS, Counter.COMMANDS_FAILED: 1,
                                Counter.COMMANDS_OK: 0})
    records = await take_new_records(bench)
    bench.check_record_codes(f"{label}: failed flush", records,
                             {FaultCode.INVALIDATE_FAILED: 1, FaultCode.UPDATE_DEVICE_ERROR: ATTEMPTS})
    await check_no_overflow(bench, f"{label}: failed flush")
    failed = [r for r in records if r.code == FaultCode.INVALIDATE_FAILED]
    bench.expect(all(r.slot == slot and r.region_valid and r.region == spec.region for r in failed),
                 f"{label}: INVALIDATE_FAILED records {[str(r) for r in failed]}, expected slot {slot} "
                 f"of region {spec.region}")
    status = await check_used(bench, f"{label}: after the failed flush", spec.region, 1)
    bench.expect(status & DEGRADED_AND_CLOSED == DEGRADED_AND_CLOSED,
                 f"{label}: region {spec.region} status 0x{status:x}, expected degraded and fail-closed")
    await bench.check_region_flags(f"{label}: after the failed flush", [spec.region])


async def refused_while_held(bench, watch, spec, over, fill, pool, label):
    """While the slot is held its region cannot be disabled, so a region over
    the same slots cannot be enabled and its INSERTs are refused."""
    await write_enable(bench, spec, False, RESP_SLVERR, f"{label}: held slot")
    await set_up_disabled(bench, over)
    await write_enable(bench, over, True, RESP_SLVERR, f"{label}: overlapping region")
    await run_checked(bench, watch, [entry for rule in fill for entry in rule.insert_entries()], pool,
                      f"{label}: inserts into region {over.region}")
    await check_used(bench, f"{label}: after the inserts", spec.region, 1)


async def freed_by_clean_flush(bench, watch, spec, over, fill, slot, pool, label, fill_pool=None):
    """A clean FLUSH_REGION invalidates the slot and frees it: USED 0, the
    disable answers OKAY, and the region over the same slots fills to its last
    slot, the freed one included, which is written only after its clean
    INVALIDATE. fill_pool, when given, is searched from the fill on."""
    completions, ops = await run_checked(bench, watch, [Descriptor.flush(spec.region)], pool,
                                         f"{label}: clean flush")
    bench.expect(completions[0].reason == Reason.OK, f"{label}: clean flush {completions[0]}")
    done = [op for op in ops if op.index == slot and op.op == TcamOp.INVALIDATE and op.performed]
    bench.expect(done, f"{label}: the clean flush performed no INVALIDATE of slot {slot}")
    await check_used(bench, f"{label}: after the clean flush", spec.region, 0)
    await bench.check_region_flags(f"{label}: after the clean flush", [spec.region])
    await write_enable(bench, spec, False, RESP_OKAY, f"{label}: freed slot")
    await write_enable(bench, over, True, RESP_OKAY, f"{label}: region over the freed slots")
    completions, ops = await run_checked(bench, watch,
                                         [entry for rule in fill for entry in rule.insert_entries()],
                                         fill_pool or pool, f"{label}: fill of region {over.region}")
    bad = [str(cpl) for cpl in completions if cpl.reason != Reason.OK]
    bench.expect(not bad, f"{label}: inserts refused {bad}")
    await check_used(bench, f"{label}: region {over.region} full", over.region, over.size)
    bench.expect(bench.slot_owner(slot) is not None, f"{label}: slot {slot} holds no rule of the full region")
    written = [op for op in ops if op.index == slot and op.op in WRITES]
    bench.expect(bool(written), f"{label}: no write of slot {slot} in the fill")


# ----------------------------------------------------------------------------
# FLUSH_REGION


FREE_ROUTE = route_region(2, 2048)
FREE_OVER = acl_region(3, 2048)
RULE_ROUTE = route_region(4, 2080)
RULE_OVER = acl_region(5, 2080)


@cocotb.test()
async def test_flush_failed_slot_stays_used(dut):
    """A route region of 16 slots with three rules is flushed while the
    INVALIDATEs of one slot fail every retry, first a free slot that the
    device holds valid, then a slot that held a rule. Either way the flush
    completes DEVICE_ERROR and the slot stays in USED, so the region cannot
    be disabled and an ACL region over the same slots is refused with its
    INSERTs. No write reaches the slot before a clean INVALIDATE of it. A
    clean flush then frees it, and the ACL region fills every slot."""
    bench = FaultBench(dut, "test_flush_failed_slot_stays_used", latency=5, seed=601, budget=2_500_000)
    watch = HeldSlotWatch(bench)
    cases = (
        ("free slot held valid", FREE_ROUTE, FREE_OVER, route_rules(2, 0x0A010203, 3000),
         fill_rules(3, 16, 3100, 0x43000000, 0x5000), False),
        ("slot of a rule", RULE_ROUTE, RULE_OVER, route_rules(4, 0x0B010203, 3010),
         fill_rules(5, 16, 3200, 0x45000000, 0x6000), True),
    )
    everything = [rule for case in cases for rules in case[3:5] for rule in rules]
    pool = pool_of(everything, (2, 3, 4, 5))
    await bench.bring_up([FREE_ROUTE, RULE_ROUTE], pool=pool)
    await bench.enable_interrupts()
    await run_checked(bench, watch, [case[3][n].insert() for case in cases for n in range(3)], pool,
                      "route rules")

    for label, spec, over, rules, fill, held_rule in cases:
        if held_rule:
            slot = bench.model.rule_by_handle(rules[1].handle).slot
        else:
            slot = free_slot_near(bench, spec, 8)
            await make_valid(bench, slot)
        bench.log.info("%s: slot %d of region %d fails every INVALIDATE", label, slot, spec.region)
        await failed_flush(bench, watch, spec, slot, pool, label)
        await refused_while_held(bench, watch, spec, over, fill, pool, label)
        await bench.search(pool, count=300)
        watch.feed(f"{label}: searches")
        await freed_by_clean_flush(bench, watch, spec, over, fill, slot, pool, label)
        await bench.check_device()
        await bench.search(pool, count=300)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


WIDE_HELD = wide_region(2, base=2048, size=16)
WIDE_OVER = wide_region(3, base=2048, size=16)


@cocotb.test()
async def test_flush_failed_slot_of_a_pair_stays_used(dut):
    """An ACL_WIDE region of eight pairs with three wide rules is flushed
    while the INVALIDATEs of the tail slot of a free pair, which the device
    holds valid, fail every retry. The slot alone stays in USED (1), the
    region cannot be disabled, and a wide region over the same slots is
    refused with its INSERTs, until a clean flush frees it and the wide
    region fills every pair."""
    bench = FaultBench(dut, "test_flush_failed_slot_of_a_pair_stays_used", latency=9, seed=602,
                       budget=2_500_000)
    watch = HeldSlotWatch(bench)
    rng = bench.rng
    rules = [wide_rule(2, 3300 + n, 1 + n, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x52000000 + n)
             for n in range(3)]
    fill = [wide_rule(3, 3400 + n, 4, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x53000000 + n)
            for n in range(8)]
    # Wide searches of a table whose region is disabled end in FRAMING, whose
    # records would crowd the fault queue, so each region is searched only
    # while it is enabled
    pool = wide_pool(rules, rng=rng)
    fill_pool = wide_pool(fill, rng=rng)
    await bench.bring_up([WIDE_HELD])
    bench.model.set_key_pool([(rule.table, rule.probe_key) for rule in rules + fill])
    await bench.enable_interrupts()
    await run_checked(bench, watch, [entry for rule in rules for entry in rule.insert_entries()], pool,
                      "wide rules")
    head = free_slot_near(bench, WIDE_HELD, 8)
    head -= (head - WIDE_HELD.base) % 2
    slot = head + 1
    bench.expect(bench.slot_owner(head) is None and bench.slot_owner(slot) is None,
                 f"pair {head} is not free")
    await make_valid(bench, slot)
    label = "tail of a free pair"
    bench.log.info("%s: slot %d of region %d fails every INVALIDATE", label, slot, WIDE_HELD.region)
    await failed_flush(bench, watch, WIDE_HELD, slot, pool, label)
    head_ops = [op for op in watch.ops if op.index == head and op.op == TcamOp.INVALIDATE and op.performed]
    bench.expect(head_ops, f"{label}: the head slot {head} was not invalidated by the flush")
    await refused_while_held(bench, watch, WIDE_HELD, WIDE_OVER, fill, pool, label)
    await bench.search(pool, count=300)
    watch.feed(f"{label}: searches")
    await freed_by_clean_flush(bench, watch, WIDE_HELD, WIDE_OVER, fill, slot, pool, label,
                               fill_pool=fill_pool)
    await bench.check_device()
    await bench.search(fill_pool, count=300)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Scrub repair


BASE_ROUTE = route_region(0, 0, size=64)
REPAIR_ACL = acl_region(4, 2304, key_width=104)
REPAIR_OVER = acl_region(5, 2304, key_width=104)
STRAY_OVER = acl_region(6, 2560, key_width=104)


async def failed_repair(bench, watch, slot, label):
    """The scrub finds `slot` valid where it should be free, and every
    INVALIDATE of its repair fails. Returns the records pulled."""
    env = bench.env
    await start_records(bench)
    before = await bench.counters()
    await make_valid(bench, slot)
    await arm_failing_invalidates(bench, slot)
    await bench.set_scrub(True)
    record = await wait_repair(bench, slot, PASS_LIMIT)
    await bench.set_scrub(False)
    ops = watch.feed(f"{label}: repair")
    first = check_failed_invalidates(bench, label, ops, slot)
    region = bench.model.region_holding(slot)
    check_repair(bench, label, record, slot, invalidate_failed=True, start=first, end=env.cycle)
    pending = env.device.pending()
    bench.expect(not pending, f"{label}: armed INVALIDATE faults never fired (0x{pending:x})")
    await env.device.clear_faults()

    records = await take_new_records(bench)
    exact = {FaultCode.UPDATE_DEVICE_ERROR: ATTEMPTS, FaultCode.SCRUB_REPAIR: 1,
             FaultCode.INVALIDATE_FAILED: 0 if region is None else 1}
    bench.check_record_codes(f"{label}: failed repair", records, exact, allowed=(FaultCode.SCRUB_MISMATCH,))
    bench.expect(any(r.code == FaultCode.SCRUB_MISMATCH and r.slot == slot for r in records),
                 f"{label}: no SCRUB_MISMATCH record of slot {slot}")
    check_update_records(bench, label, records, slot, region)
    await check_no_overflow(bench, f"{label}: failed repair")
    deltas = await deltas_since(bench, before)
    bench.check_counter_deltas(f"{label}: failed repair", deltas,
                               {Counter.UPDATE_DEVICE_ERROR: ATTEMPTS, Counter.SCRUB_REPAIRS: 0},
                               quiet=(Counter.COMMANDS_OK, Counter.COMMANDS_FAILED))
    return records


@cocotb.test()
async def test_repair_failed_slot_stays_used(dut):
    """A free slot of an enabled, empty ACL region reads valid, and every
    INVALIDATE of its repair fails. The repair ends FAILED, the region is
    degraded and fail-closed and counts the slot in USED (1), so with the
    scrub cleared it cannot be disabled and an ACL region over the same
    slots is refused with its INSERTs. No write reaches the slot before a
    clean flush invalidates it, and the other region then fills every slot."""
    bench = FaultBench(dut, "test_repair_failed_slot_stays_used", latency=7, seed=603, budget=2_500_000)
    watch = HeldSlotWatch(bench)
    routes = route_rules(0, 0x0C010203, 3500)
    fill = fill_rules(5, 16, 3600, 0x55000000, 0x7000)
    pool = pool_of(routes + fill, (0, 4, 5))
    await bench.bring_up([BASE_ROUTE, REPAIR_ACL], pool=pool)
    await bench.enable_interrupts()
    await run_checked(bench, watch, [rule.insert() for rule in routes], pool, "route rules")
    slot = REPAIR_ACL.base + 6
    label = "repair in an empty ACL region"
    await failed_repair(bench, watch, slot, label)
    status = await check_used(bench, f"{label}: after the failed repair", REPAIR_ACL.region, 1)
    bench.expect(status & DEGRADED_AND_CLOSED == DEGRADED_AND_CLOSED,
                 f"{label}: region {REPAIR_ACL.region} status 0x{status:x}, expected degraded and fail-closed")
    await bench.check_region_flags(f"{label}: after the failed repair", [REPAIR_ACL.region])
    await refused_while_held(bench, watch, REPAIR_ACL, REPAIR_OVER, fill, pool, label)
    await bench.search(pool, count=300)
    watch.feed(f"{label}: searches")
    await freed_by_clean_flush(bench, watch, REPAIR_ACL, REPAIR_OVER, fill, slot, pool, label)
    await bench.check_device()
    await bench.search(pool, count=300)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


@cocotb.test()
async def test_repair_failed_stray_slot(dut):
    """A slot that no enabled region holds reads valid, and every INVALIDATE
    of its repair fails. The repair ends FAILED with no region named and
    none degraded, and the slot is kept as a stray slot. With the scrub
    cleared, an ACL region enabled over it counts it in USED, cannot be
    disabled, and fills to all of its slots but that one, which no INSERT
    writes. A later clean repair frees it, and the last rule goes there."""
    bench = FaultBench(dut, "test_repair_failed_stray_slot", latency=4, seed=604, budget=2_500_000)
    env = bench.env
    watch = HeldSlotWatch(bench)
    routes = route_rules(0, 0x0D010203, 3700)
    fill = fill_rules(6, 16, 3800, 0x56000000, 0x8000)
    pool = pool_of(routes + fill, (0, 6))
    await bench.bring_up([BASE_ROUTE], pool=pool)
    await bench.enable_interrupts()
    await run_checked(bench, watch, [rule.insert() for rule in routes], pool, "route rules")
    slot = STRAY_OVER.base + 5
    label = "repair of a stray slot"
    await failed_repair(bench, watch, slot, label)
    bench.expect(bench.model.stray == [slot], f"{label}: the model keeps stray slots {bench.model.stray}")
    await bench.check_region_flags(f"{label}: after the failed repair")
    await check_used(bench, f"{label}: after the failed repair", BASE_ROUTE.region, len(routes))

    # A region enabled over the stray slot counts it
    await set_up_disabled(bench, STRAY_OVER)
    await write_enable(bench, STRAY_OVER, True, RESP_OKAY, f"{label}: region over the stray slot")
    await check_used(bench, f"{label}: region enabled over the stray slot", STRAY_OVER.region, 1)
    resp = await write_enable(bench, STRAY_OVER, False, RESP_SLVERR, f"{label}: stray slot counted")
    if resp == RESP_OKAY:
        # The block let the region go; enable it again to go on with the case
        await write_enable(bench, STRAY_OVER, True, RESP_OKAY, f"{label}: enabled again")

    # Filled, it never writes the slot
    completions, ops = await run_checked(bench, watch, [rule.insert() for rule in fill], pool,
                                         f"{label}: fill of region {STRAY_OVER.region}")
    reasons = [reason_name(cpl.reason) for cpl in completions]
    bench.expect(reasons == ["OK"] * (len(fill) - 1) + ["REGION_FULL"],
                 f"{label}: fill reasons {reasons}, expected {len(fill) - 1} OK and REGION_FULL")
    written = [op for op in ops if op.index == slot and op.op in WRITES]
    bench.expect(not written, f"{label}: stray slot {slot} written by the fill: {written}")
    await check_used(bench, f"{label}: region filled", STRAY_OVER.region, STRAY_OVER.size)
    await bench.search(pool, count=300)
    watch.feed(f"{label}: searches")

    # A clean repair frees it
    await take_new_records(bench)
    before = await bench.counters()
    await bench.set_scrub(True)
    record = await wait_repair(bench, slot, PASS_LIMIT)
    await bench.set_scrub(False)
    check_repair(bench, f"{label}: second repair", record, slot, invalidate_failed=False)
    ops = watch.feed(f"{label}: second repair")
    done = [op for op in ops if op.index == slot and op.op == TcamOp.INVALIDATE and op.performed]
    bench.expect(done, f"{label}: the second repair performed no INVALIDATE of slot {slot}")
    deltas = await deltas_since(bench, before)
    bench.check_counter_deltas(f"{label}: second repair", deltas, {Counter.SCRUB_REPAIRS: 1},
                               quiet=(Counter.UPDATE_DEVICE_ERROR,))
    await check_used(bench, f"{label}: after the clean repair", STRAY_OVER.region, STRAY_OVER.size - 1)
    last = fill[-1]
    completions, _ = await run_checked(bench, watch, [last.insert()], pool, f"{label}: last rule")
    bench.expect(completions[0].reason == Reason.OK and completions[0].slot == slot,
                 f"{label}: last rule {completions[0]}, expected OK at slot {slot}")
    await check_used(bench, f"{label}: region full again", STRAY_OVER.region, STRAY_OVER.size)
    await bench.check_device()
    await bench.search(pool, count=300)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


STRAYS = [2048 + 200 * n for n in range(8)]
NINTH = 1000
STRAY_REGION = acl_region(7, 2048, size=2048, key_width=104)


@cocotb.test()
async def test_ninth_stray_slot_skipped(dut):
    """Eight slots outside every enabled region read valid and every
    INVALIDATE of their repairs fails, so the block keeps eight stray slots.
    A ninth such slot then reads valid: its repair is skipped (outcome 4)
    with no INVALIDATE of it. Once a clean repair frees one stray slot, the
    ninth slot's repair goes ahead and invalidates it. A region enabled over
    the other seven counts them until a clean flush frees them."""
    bench = FaultBench(dut, "test_ninth_stray_slot_skipped", latency=12, seed=605, budget=2_500_000)
    env = bench.env
    watch = HeldSlotWatch(bench)
    routes = route_rules(0, 0x0E010203, 3900)
    pool = pool_of(routes, (0, 7))
    await bench.bring_up([BASE_ROUTE], pool=pool)
    await bench.enable_interrupts()
    await run_checked(bench, watch, [rule.insert() for rule in routes], pool, "route rules")
    await start_records(bench)
    before = await bench.counters()

    # Eight failed repairs outside every region
    for slot in STRAYS:
        await make_valid(bench, slot)
    await arm_failing_invalidates(bench, None, count=ATTEMPTS * len(STRAYS))
    await bench.set_scrub(True)
    found = await wait_records(bench, lambda r: r.code == FaultCode.SCRUB_REPAIR and r.slot in STRAYS,
                               len(STRAYS), 2 * PASS_LIMIT, poll=128)
    records = bench.take_records()
    ops = watch.feed("eight failed repairs")
    bench.expect(len(found) == len(STRAYS), f"{len(found)} of {len(STRAYS)} stray slots repaired: "
                 f"{[str(r) for r in found]}")
    for record in found:
        check_failed_invalidates(bench, f"stray slot {record.slot}", ops, record.slot)
        check_repair(bench, f"stray slot {record.slot}", record, record.slot, invalidate_failed=True)
        check_update_records(bench, f"stray slot {record.slot}", records, record.slot, None)
    bench.check_record_codes("eight failed repairs", records,
                             {FaultCode.UPDATE_DEVICE_ERROR: ATTEMPTS * len(STRAYS),
                              FaultCode.SCRUB_REPAIR: len(STRAYS)}, allowed=(FaultCode.SCRUB_MISMATCH,))
    pending = env.device.pending()
    bench.expect(not pending, f"armed INVALIDATE faults never fired (0x{pending:x})")
    await env.device.clear_faults()
    bench.expect(bench.model.stray_full(), f"the model keeps stray slots {bench.model.stray}")
    await check_used(bench, "eight stray slots", BASE_ROUTE.region, len(routes))
    await bench.check_region_flags("eight stray slots")

    # Seven stray slots read invalid from now on, so no repair frees them
    for slot in STRAYS[1:]:
        await make_invalid(bench, slot)

    # The ninth slot's repair is skipped before its INVALIDATE
    await make_valid(bench, NINTH)
    flipped = env.cycle
    record = await wait_repair(bench, NINTH, PASS_LIMIT)
    check_repair(bench, "ninth slot", record, NINTH, invalidate_failed=False)
    watch.feed("ninth slot")
    invalidates = watch.ops_at(NINTH, (TcamOp.INVALIDATE,), since=flipped)
    bench.expect(not invalidates, f"ninth slot: INVALIDATEs of slot {NINTH} {invalidates}, expected none")
    entry = await env.device.peek(NINTH)
    bench.expect(entry.valid, f"ninth slot: slot {NINTH} no longer valid after a skipped repair")

    # A clean repair frees the first stray slot, and the ninth is then repaired
    record = await wait_repair(bench, STRAYS[0], PASS_LIMIT)
    check_repair(bench, "first stray slot again", record, STRAYS[0], invalidate_failed=False)
    record = await wait_repair(bench, NINTH, PASS_LIMIT, nth=1)
    check_repair(bench, "ninth slot again", record, NINTH, invalidate_failed=False)
    await bench.set_scrub(False)
    bench.take_records()
    watch.feed("repairs after a stray slot was freed")
    for slot in (STRAYS[0], NINTH):
        done = watch.ops_at(slot, (TcamOp.INVALIDATE,), since=flipped)
        bench.expect(any(op.performed for op in done), f"slot {slot} was not invalidated by its repair")
    deltas = await deltas_since(bench, before)
    bench.check_counter_deltas("stray slots", deltas,
                               {Counter.UPDATE_DEVICE_ERROR: ATTEMPTS * len(STRAYS), Counter.SCRUB_REPAIRS: 2},
                               quiet=(Counter.COMMANDS_OK, Counter.COMMANDS_FAILED))
    await check_no_overflow(bench, "stray slots")

    # A region over the other seven counts them until a clean flush
    label = "region over seven stray slots"
    await set_up_disabled(bench, STRAY_REGION)
    await write_enable(bench, STRAY_REGION, True, RESP_OKAY, label)
    await check_used(bench, label, STRAY_REGION.region, len(STRAYS) - 1)
    await write_enable(bench, STRAY_REGION, False, RESP_SLVERR, label)
    completions, _ = await run_checked(bench, watch, [Descriptor.flush(STRAY_REGION.region)], pool,
                                       f"{label}: flush")
    bench.expect(completions[0].reason == Reason.OK, f"{label}: flush {completions[0]}")
    await check_used(bench, f"{label}: after the flush", STRAY_REGION.region, 0)
    await write_enable(bench, STRAY_REGION, False, RESP_OKAY, f"{label}: after the flush")
    bench.expect(bench.model.stray == [], f"the model keeps stray slots {bench.model.stray}")
    await bench.search(pool, count=300)
    watch.report()
    log_failed_checks(bench)
    bench.finish()
