# Slots kept used after an INVALIDATE that failed every retry

import cocotb

from atc_defs import RESP_OKAY, RESP_SLVERR, Descriptor, Reason, RegionCsr, RepairOutcome, Status, region_csr
from atc_model import AtcModel
from atc_ordering import OrderingChecker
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
    clean_repairs,
    fail_repairs,
    fill_rules,
    log_failed_checks,
    make_invalid,
    make_valid,
    narrow_words,
    outcome_name,
    plant_entry,
    run_checked,
    run_with_device_fault,
    set_up_disabled,
    start_records,
    wait_repair,
    write_enable,
)
from env.records import WIDE_KEY_MASK, Counter, FaultCode, PoolEntry, ScrubCause, TcamOp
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
NINTH_KEY = 0x0F0F0F0F
EARLY_ACL = acl_region(6, 1536, key_width=104)
NINTH_OVER = acl_region(5, 992, key_width=104)
ELSEWHERE = acl_region(3, 1792, key_width=104)
STRAY_REGION = acl_region(7, 2048, size=2048, key_width=104)
LATE_REGIONS = (NINTH_OVER, ELSEWHERE, STRAY_REGION)


class NinthCase:
    """Rules and search pools of the ninth stray slot tests. The ninth slot
    holds a word of region 0 for a key that no route matches, so a search
    of that key meets the slot first."""

    def __init__(self):
        self.routes = route_rules(0, 0x0E010203, 3900)
        self.acls = fill_rules(EARLY_ACL.region, 3, 3950, 0x46000000, 0x9000)
        self.pool = pool_of(self.routes + self.acls, (0, EARLY_ACL.region))
        self.ninth_pool = clean_pool(self.pool + [PoolEntry(NINTH_KEY, BASE_ROUTE.region)])
        self.words = narrow_words(NINTH_KEY, BASE_ROUTE.region)

    @property
    def inserts(self):
        return [rule.insert() for rule in self.routes + self.acls]


async def bring_up_ninth_case(bench, watch, case, label):
    """Regions 0 and 6 with their rules, and the regions enabled later set up
    disabled. Returns the USED of regions 0 and 6."""
    await bench.bring_up([BASE_ROUTE, EARLY_ACL], pool=case.ninth_pool)
    await bench.enable_interrupts()
    for spec in LATE_REGIONS:
        await set_up_disabled(bench, spec)
    completions, _ = await run_checked(bench, watch, case.inserts, case.pool, f"{label}: rules")
    bad = [str(cpl) for cpl in completions if cpl.reason != Reason.OK]
    bench.expect(not bad, f"{label}: inserts refused {bad}")
    return {BASE_ROUTE.region: len(case.routes), EARLY_ACL.region: len(case.acls)}


async def keep_eight_strays(bench, watch, case, used):
    """Eight slots outside every enabled region read valid and every
    INVALIDATE of their repairs fails, so the block keeps eight stray slots.
    They then read invalid, so no later repair frees them."""
    for slot in STRAYS:
        await make_valid(bench, slot)
    await fail_repairs(bench, watch, STRAYS, "eight stray slots", limit=2 * PASS_LIMIT)
    bench.expect(sorted(bench.model.stray) == STRAYS and bench.model.stray_full(),
                 f"eight stray slots: the model keeps stray slots {bench.model.stray}")
    for slot in STRAYS:
        await make_invalid(bench, slot)
    await check_early_regions(bench, "eight stray slots", used)
    await bench.search(case.pool, count=300)
    watch.feed("eight stray slots: searches")


async def check_early_regions(bench, label, used):
    """USED of the regions enabled before the ninth slot, and every region's
    flags, against the model."""
    for region, count in used.items():
        await check_used(bench, label, region, count)
    await bench.check_region_flags(label)


async def repair_ninth(bench, watch, case, failing, used):
    """The ninth slot outside every enabled region reads valid with a word
    of region 0, and its repair runs. With failing set, its four INVALIDATEs
    answer the parity flag and are not performed, and the slot is kept as
    used, counted in no region. Otherwise the first INVALIDATE is answered
    cleanly and the slot is free."""
    env = bench.env
    label = "ninth slot"
    expected = RepairOutcome.FAILED if failing else RepairOutcome.INVALIDATED
    await start_records(bench)
    before = await bench.counters()
    watch.feed(f"{label}: before")

    # Plant the word and let the scrub find it
    await plant_entry(bench, NINTH, case.words, label)
    planted = env.cycle
    if failing:
        await arm_failing_invalidates(bench, NINTH)
    await bench.set_scrub(True)
    record = await wait_repair(bench, NINTH, PASS_LIMIT)
    await bench.set_scrub(False)
    ops = watch.feed(f"{label}: repair")
    records = await take_new_records(bench)
    pending = env.device.pending()
    bench.expect(not pending, f"{label}: armed INVALIDATE faults never fired (0x{pending:x})")
    await env.device.clear_faults()

    # Device ops: INVALIDATEs of the ninth slot and READs alone
    others = [op for op in ops if op.cycle >= planted and op.op not in (TcamOp.READ, TcamOp.INVALIDATE)]
    bench.expect(not others, f"{label}: device ops other than READ and INVALIDATE during the repair: "
                 f"{[(op.op.name, op.index, op.cycle) for op in others[:8]]}")
    invalidates = [op for op in ops if op.op == TcamOp.INVALIDATE]
    bench.expect(all(op.index == NINTH for op in invalidates),
                 f"{label}: INVALIDATEs of other slots {[(op.index, op.cycle) for op in invalidates]}")
    if failing:
        first = check_failed_invalidates(bench, label, ops, NINTH)
    else:
        bench.expect(len(invalidates) == 1 and invalidates[0].performed,
                     f"{label}: INVALIDATEs of slot {NINTH} {[(op.cycle, op.performed) for op in invalidates]}, "
                     "expected one performed")
        first = invalidates[0].cycle if invalidates else planted
    bench.log.info("%s: %d INVALIDATEs of slot %d, %d performed", label, len(invalidates), NINTH,
                   sum(1 for op in invalidates if op.performed))

    # Outcome and records
    check_repair(bench, label, record, NINTH, invalidate_failed=failing, start=first, end=env.cycle)
    if record is not None:
        bench.expect(record.detail == expected, f"{label}: SCRUB_REPAIR outcome {outcome_name(record.detail)}, "
                     f"the Scrub section gives {expected.name}")
    bench.check_record_codes(f"{label}: repair", records,
                             {FaultCode.UPDATE_DEVICE_ERROR: ATTEMPTS if failing else 0,
                              FaultCode.SCRUB_REPAIR: 1, FaultCode.INVALIDATE_FAILED: 0},
                             allowed=(FaultCode.SCRUB_MISMATCH,))
    mismatches = [r for r in records if r.code == FaultCode.SCRUB_MISMATCH]
    bench.expect(mismatches and all(r.slot == NINTH and not r.region_valid for r in mismatches),
                 f"{label}: SCRUB_MISMATCH records {[str(r) for r in mismatches]}, expected slot {NINTH} "
                 "with no region")
    bench.expect(mismatches and mismatches[0].detail & ScrubCause.VALID,
                 f"{label}: first SCRUB_MISMATCH {[str(r) for r in mismatches[:1]]} without the valid cause")
    if failing:
        check_update_records(bench, label, records, NINTH, None)
    await check_no_overflow(bench, f"{label}: repair")
    deltas = await deltas_since(bench, before)
    bench.check_counter_deltas(f"{label}: repair", deltas,
                               {Counter.UPDATE_DEVICE_ERROR: ATTEMPTS if failing else 0,
                                Counter.SCRUB_REPAIRS: 0 if failing else 1,
                                Counter.SCRUB_MISMATCHES: len(mismatches)},
                               quiet=(Counter.COMMANDS_OK, Counter.COMMANDS_FAILED, Counter.COMMANDS_REJECTED))

    # Device slot and the model's kept slots
    entry = await env.device.peek(NINTH)
    bench.expect(entry.valid == failing, f"{label}: slot {NINTH} valid {int(entry.valid)} after the repair, "
                 f"expected {int(failing)}")
    bench.expect(sorted(bench.model.stray) == STRAYS, f"{label}: the model keeps stray slots {bench.model.stray}")
    kept = bench.model.kept_slots()
    bench.expect((NINTH in kept) == failing, f"{label}: the model keeps slots {sorted(kept)}")
    if failing:
        bench.model.set_kept_word(NINTH, *case.words, start=env.cycle, end=env.cycle)
    await check_early_regions(bench, f"{label}: after the repair", used)


async def search_ninth_key(bench, case, closed, label):
    """Searches of every rule and of the ninth slot's key, checked by the
    model. The ninth key answers the fail action with FAIL_CLOSED while the
    slot is kept, and the default action once it is free (Results)."""
    before = await bench.counters()
    batch = await bench.search(case.ninth_pool, count=300)
    deltas = await deltas_since(bench, before)
    results = [(request, result) for request, result in batch.pairs()]
    closed_count = sum(1 for _, result in results if result.status == Status.FAIL_CLOSED)
    bench.check_counter_deltas(label, deltas, {Counter.FAIL_CLOSED_RESULTS: closed_count,
                                               Counter.SEARCHES: len(results)})
    seen = [result for request, result in results
            if (request.entry.table, request.entry.key) == (BASE_ROUTE.region, NINTH_KEY)]
    if closed:
        wanted = (0, BASE_ROUTE.fail_action, Status.FAIL_CLOSED)
    else:
        wanted = (0, BASE_ROUTE.default_action, Status.OK)
    wrong = [(result.hit, hex(result.action), result.status) for result in seen
             if (result.hit, result.action, result.status) != wanted]
    bench.expect(seen and not wrong, f"{label}: key 0x{NINTH_KEY:x} of table {BASE_ROUTE.region} searched "
                 f"{len(seen)} times, answers other than (hit, action, status) {wanted}: {wrong[:4]}")
    bench.log.info("%s: %d searches, %d of the ninth slot's key, %d failed closed", label, len(results),
                   len(seen), closed_count)


async def enables_refused(bench, label):
    """Every region enable answers SLVERR and leaves the region disabled."""
    for spec in LATE_REGIONS:
        await write_enable(bench, spec, True, RESP_SLVERR, f"{label}: region {spec.region}")
        cfg = await bench.env.csr_read(region_csr(spec.region, RegionCsr.CFG))
        bench.expect(not cfg & 1, f"{label}: region {spec.region} REGION_CFG 0x{cfg:x} after a refused enable")


@cocotb.test()
async def test_ninth_stray_slot_invalidated(dut):
    """Eight slots outside every enabled region are kept as stray slots after
    their repairs fail every INVALIDATE. A ninth slot outside every region
    (slot 1000) then reads valid with a word of route region 0, and its
    repair's INVALIDATE is answered cleanly: one INVALIDATE, outcome 1 with
    no region, the slot invalid and nothing kept. Regions 0 and 6 keep their
    USED, the ninth key misses, and region enables are still accepted: over
    the ninth slot (USED 0), elsewhere, and over the eight stray slots (USED
    8) until a clean flush frees them."""
    bench = FaultBench(dut, "test_ninth_stray_slot_invalidated", latency=12, seed=605, budget=2_500_000)
    watch = HeldSlotWatch(bench)
    case = NinthCase()
    used = await bring_up_ninth_case(bench, watch, case, "bring-up")
    await keep_eight_strays(bench, watch, case, used)
    await repair_ninth(bench, watch, case, failing=False, used=used)
    await search_ninth_key(bench, case, False, "ninth slot invalidated")

    # Enables accepted over the ninth slot and elsewhere
    label = "after the ninth repair"
    await write_enable(bench, NINTH_OVER, True, RESP_OKAY, f"{label}: region over the ninth slot")
    await check_used(bench, f"{label}: region over the ninth slot", NINTH_OVER.region, 0)
    await write_enable(bench, ELSEWHERE, True, RESP_OKAY, f"{label}: region elsewhere")
    await check_used(bench, f"{label}: region elsewhere", ELSEWHERE.region, 0)

    # A region over the strays counts all eight until a clean flush
    label = "region over the eight stray slots"
    await write_enable(bench, STRAY_REGION, True, RESP_OKAY, label)
    await check_used(bench, label, STRAY_REGION.region, len(STRAYS))
    await write_enable(bench, STRAY_REGION, False, RESP_SLVERR, label)
    completions, _ = await run_checked(bench, watch, [Descriptor.flush(STRAY_REGION.region)], case.pool,
                                       f"{label}: flush")
    bench.expect(completions[0].reason == Reason.OK, f"{label}: flush {completions[0]}")
    await check_used(bench, f"{label}: after the flush", STRAY_REGION.region, 0)
    await write_enable(bench, STRAY_REGION, False, RESP_OKAY, f"{label}: after the flush")
    bench.expect(bench.model.stray == [] and not bench.model.kept_slots(),
                 f"{label}: the model keeps slots {sorted(bench.model.kept_slots())}")
    await check_early_regions(bench, f"{label}: after the flush", used)
    await bench.check_device()
    await search_ninth_key(bench, case, False, "after the flush")
    watch.report()
    log_failed_checks(bench)
    bench.finish()


@cocotb.test()
async def test_ninth_stray_slot_kept_refuses_enables(dut):
    """Eight slots outside every enabled region are kept as stray slots after
    their repairs fail every INVALIDATE. A ninth slot outside every region
    (slot 1000) then reads valid with a word of route region 0, and its four
    repair INVALIDATEs fail: outcome 3 with no region, four
    UPDATE_DEVICE_ERROR records with no region, no INVALIDATE_FAILED and no
    region degraded. The slot is kept as used and counted in no region, so
    regions 0 and 6 keep their USED, the ninth key fails closed, and every
    later region enable answers SLVERR, over the ninth slot and elsewhere.
    Clean repairs then free the eight strays and the ninth slot, and the
    enables are still refused. After a reset they are accepted again."""
    bench = FaultBench(dut, "test_ninth_stray_slot_kept_refuses_enables", latency=12, seed=606,
                       budget=2_500_000)
    env = bench.env
    watch = HeldSlotWatch(bench)
    case = NinthCase()
    used = await bring_up_ninth_case(bench, watch, case, "bring-up")
    await keep_eight_strays(bench, watch, case, used)
    await repair_ninth(bench, watch, case, failing=True, used=used)
    await search_ninth_key(bench, case, True, "ninth slot kept")
    await enables_refused(bench, "ninth slot kept")
    await check_early_regions(bench, "ninth slot kept: after the refused enables", used)

    # Clean repairs free the strays and the ninth slot
    label = "strays and ninth slot freed"
    for slot in STRAYS:
        await make_valid(bench, slot)
    await clean_repairs(bench, watch, STRAYS + [NINTH], label, limit=2 * PASS_LIMIT)
    bench.expect(bench.model.stray == [] and not bench.model.kept_slots(),
                 f"{label}: the model keeps slots {sorted(bench.model.kept_slots())}")
    for slot in STRAYS + [NINTH]:
        entry = await env.device.peek(slot)
        bench.expect(not entry.valid, f"{label}: slot {slot} still valid after its clean repair")
    await enables_refused(bench, label)
    await check_early_regions(bench, label, used)
    await search_ninth_key(bench, case, False, label)
    watch.feed(f"{label}: searches")

    # A reset clears the refusal
    checks = env.check_errors() - bench.check_errors_before
    bench.expect(checks == 0, f"testbench checks flagged {checks} violations before the reset")
    label = "after reset"
    bench.model = AtcModel()
    bench.checker = OrderingChecker(bench.model)
    used = await bring_up_ninth_case(bench, watch, case, label)
    for spec in LATE_REGIONS:
        await write_enable(bench, spec, True, RESP_OKAY, f"{label}: region {spec.region}")
        await check_used(bench, f"{label}: region {spec.region}", spec.region, 0)
    await check_early_regions(bench, label, used)
    await bench.check_device()
    await search_ninth_key(bench, case, False, label)
    watch.report()
    log_failed_checks(bench)
    bench.finish()
