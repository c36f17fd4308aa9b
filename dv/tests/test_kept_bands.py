# Kept slots inside the bands of ACL regions

import cocotb

from atc_defs import KEY_MASK, KEY_WIDTH, RESP_OKAY, RESP_SLVERR, Descriptor, Reason
from command_bench import RegionSpec, RuleSpec, acl_rule, slot_of
from env.fault_bench import REGION_DEGRADED, REGION_FAIL_CLOSED, FaultBench, clean_pool
from env.kept_slots import (
    ATTEMPTS,
    WRITES,
    HeldSlotWatch,
    arm_failing_invalidates,
    check_failed_invalidates,
    check_kept_device,
    check_used,
    clean_repairs,
    fail_repairs,
    log_failed_checks,
    narrow_words,
    plant_entry,
    run_with_device_fault,
    search_kept,
    set_up_disabled,
    wide_words,
    write_enable,
)
from env.records import WIDE_KEY_MASK, PoolEntry, TcamOp
from test_wide_commands import WIDE_WIDTH, wide_pool, wide_region, wide_rule

DEGRADED_AND_CLOSED = REGION_DEGRADED | REGION_FAIL_CLOSED

# The region and kept slot of the reported case
BAND_ACL = RegionSpec(5, base=1630, size=16, key_width=KEY_WIDTH, acl=True, default_action=0xD0000005,
                      fail_action=0xF0000005)
BAND_KEPT = 1632

# An ACL_WIDE region of eight pairs whose third pair is kept
BAND_WIDE = wide_region(6, base=1700, size=16)
WIDE_KEPT = (1704, 1705)

# Regions of the degraded cases
DEGRADED_ACL = RegionSpec(3, base=2300, size=12, key_width=104, acl=True, default_action=0xD0000003,
                          fail_action=0xF0000003)
DEGRADED_WIDE = wide_region(4, base=2400, size=12)

# Priorities of the reported case: three rules of band 1, then four of band 0
FIRST_PRIORITIES = (1, 1, 1, 0, 0, 0, 0)


def exact_rule(table, handle, priority, rng, action, width=KEY_WIDTH):
    """An ACL rule that compares every key bit of its width."""
    mask = (1 << width) - 1
    return acl_rule(table, handle, priority, rng.getrandbits(width), action, mask=mask)


def catch_all(table, handle, priority, rng, action, width=KEY_WIDTH):
    return RuleSpec(table, handle, 0, 0, action, priority, probe_key=rng.getrandbits(width))


def rules_of(bench, region, priority):
    return [rule for rule in bench.model.rules[region].values() if rule.priority == priority]


def crossing(moves, kept):
    """Moves whose source and target lie on either side of a kept slot."""
    return [(source, target) for source, target in moves if min(source, target) < kept < max(source, target)]


class MoveLog:
    """Moves of the model's plans that pass the kept slot, by direction."""

    def __init__(self, bench, kept):
        self.bench = bench
        self.kept = kept
        self.up = 0
        self.down = 0

    def take(self, label):
        moves = self.bench.model.last_moves
        passed = crossing(moves, self.kept)
        self.up += sum(1 for source, target in passed if target > source)
        self.down += sum(1 for source, target in passed if target < source)
        self.bench.log.info("%s: moves %s, %d past kept slot %d", label, list(moves), len(passed), self.kept)

    def report(self):
        self.bench.log.info("moves past kept slot %d: %d up, %d down", self.kept, self.up, self.down)
        if not self.up or not self.down:
            self.bench.log.warning("the placements chosen moved no rule past kept slot %d in one "
                                   "direction, so that direction was not exercised", self.kept)


async def insert_one(bench, watch, moves, rule, pool, label):
    """One INSERT (both entries of a wide one), posted after the one before
    completed, under searches checked by the model; the op log must show no
    command touching a kept slot."""
    desc = rule.insert_entries()
    completions = await bench.run(desc, pool=pool, label=label)
    watch.feed(label, commands=True)
    bench.log.info("%s: %s", label, completions[0])
    moves.take(label)
    return completions[0]


async def delete_one(bench, watch, rule, pool, label):
    completions = await bench.run([rule.delete()], pool=pool, label=label)
    watch.feed(label, commands=True)
    return completions[0]


async def delete_lowest(bench, watch, region, priority, by_handle, pool, label):
    """DELETE the rule of a priority that sits lowest."""
    lowest = min(rules_of(bench, region, priority), key=lambda rule: rule.slot)
    await delete_one(bench, watch, by_handle[lowest.handle], pool,
                     f"{label}: delete handle {lowest.handle} at slot {lowest.slot}")


def narrow_pool(rules, table, extra_keys, rng, width=KEY_WIDTH):
    entries = [rule.entry() for rule in rules]
    entries += [PoolEntry(key, table) for key in extra_keys]
    entries += [PoolEntry(rng.getrandbits(width), table) for _ in range(2)]
    return clean_pool(list(dict.fromkeys(entries)))


@cocotb.test()
async def test_stray_slot_inside_acl_bands(dut):
    """Slot 1632 holds a stale valid entry of region 5 outside every enabled
    region, and every INVALIDATE of its repair fails, so it is kept as a
    stray slot. Region 5 (1630 to 1645, ACL, key width 140) is then enabled
    over it with USED 1, and rules of priorities 1, 1, 1, 0, 0, 0, 0 go in
    one at a time, so that the kept slot ends up at the lower edge of band 1
    and moves pass it upward. Priority 2 rules fill the region, and three
    rounds of a DELETE of the lowest priority 0 rule and a priority 1 INSERT
    move the last rule of band 0 down past the kept slot. No command moves,
    copies, invalidates or writes the kept slot, every search that meets it
    first fails closed, the rules stay in priority order and USED counts it.
    A clean repair then frees it for the last rule."""
    await stray_slot_case(dut, "test_stray_slot_inside_acl_bands", latency=9, seed=701)


async def stray_slot_case(dut, name, latency, seed):
    """The case of test_stray_slot_inside_acl_bands at a latency and seed."""
    bench = FaultBench(dut, name, latency=latency, seed=seed, budget=3_000_000)
    rng = bench.rng
    region = BAND_ACL.region
    watch = HeldSlotWatch(bench)
    moves = MoveLog(bench, BAND_KEPT)
    stray_key = rng.getrandbits(KEY_WIDTH)
    first = [exact_rule(region, 4000 + n, priority, rng, 0x45000000 + n)
             for n, priority in enumerate(FIRST_PRIORITIES)]
    top = [exact_rule(region, 4010 + n, 2, rng, 0x45000010 + n) for n in range(7)]
    top.append(catch_all(region, 4017, 2, rng, 0x4500001F))
    late = [exact_rule(region, 4020 + n, 1, rng, 0x45000020 + n) for n in range(4)]
    rules = first + top + late
    by_handle = {rule.handle: rule for rule in rules}
    pool = narrow_pool(rules, region, [stray_key], rng)
    kept_keys = [(region, stray_key)]
    await bench.bring_up([], pool=pool)
    await bench.enable_interrupts()
    watch.feed("start-up")

    label = "stray slot"
    words = narrow_words(stray_key, region)
    await plant_entry(bench, BAND_KEPT, words, label)
    await fail_repairs(bench, watch, [BAND_KEPT], label)
    bench.model.set_kept_word(BAND_KEPT, *words)

    label = "region 5 over the stray slot"
    await set_up_disabled(bench, BAND_ACL)
    await write_enable(bench, BAND_ACL, True, RESP_OKAY, label)
    await check_used(bench, label, region, 1)
    await search_kept(bench, pool, label, kept_keys)

    # The reported sequence, one INSERT after the other
    for number, rule in enumerate(first):
        await insert_one(bench, watch, moves, rule, pool,
                         f"INSERT {number + 1} (priority {rule.priority}, handle {rule.handle})")
    label = "after the reported sequence"
    await check_used(bench, label, region, len(first) + 1)
    await check_kept_device(bench, label, [(BAND_ACL.base, BAND_ACL.base + BAND_ACL.size)])
    await search_kept(bench, pool, label, kept_keys)

    # Band 2 fills the region
    await bench.run([rule.insert() for rule in top], pool=pool, label="band 2")
    watch.feed("band 2", commands=True)
    await check_used(bench, "region full", region, BAND_ACL.size)

    # The last rule of band 0 moves down past the kept slot
    for number, rule in enumerate(late[:3]):
        label = f"round {number + 1}"
        await delete_lowest(bench, watch, region, 0, by_handle, pool, label)
        await insert_one(bench, watch, moves, rule, pool, f"{label}: INSERT handle {rule.handle} "
                         "(priority 1)")
    label = "after the downward moves"
    await check_used(bench, label, region, BAND_ACL.size)
    await check_kept_device(bench, label, [(BAND_ACL.base, BAND_ACL.base + BAND_ACL.size)])
    await search_kept(bench, pool, label, kept_keys)
    refused = await bench.run([late[3].insert()], pool=pool, label="full region")
    bench.expect(refused[0].reason == Reason.REGION_FULL, f"full region: {refused[0]}, expected REGION_FULL")
    watch.feed("full region", commands=True)
    await write_enable(bench, BAND_ACL, False, RESP_SLVERR, "full region")
    moves.report()

    # A clean repair frees the kept slot for the last rule
    label = "freed slot"
    await clean_repairs(bench, watch, [BAND_KEPT], label)
    await check_used(bench, label, region, BAND_ACL.size - 1)
    freed = bench.env.cycle
    await insert_one(bench, watch, moves, late[3], pool, f"{label}: INSERT handle {late[3].handle}")
    await check_used(bench, label, region, BAND_ACL.size)
    written = watch.ops_at(BAND_KEPT, WRITES, since=freed)
    bench.expect(bool(written), f"{label}: slot {BAND_KEPT} not written after its clean INVALIDATE")
    await check_kept_device(bench, label, [(BAND_ACL.base, BAND_ACL.base + BAND_ACL.size)])
    await search_kept(bench, pool, label)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


@cocotb.test()
async def test_stray_pair_inside_wide_bands(dut):
    """The head and tail of pair (1704, 1705) hold a stale valid wide entry of
    region 6 outside every enabled region, and their repairs fail, so both
    are kept as stray slots. The ACL_WIDE region 6 (1700 to 1715) is enabled
    over them with USED 2, and wide rules of priorities 1, 1, 1, 0, 0, 0, 0
    fill it one at a time, moving pairs up past the kept pair. Three rounds
    of a DELETE of the lowest priority 0 rule and a priority 1 INSERT then
    move pairs down past it. The kept pair is never moved, copied or
    written, a wide search for its key fails closed, the rules stay in
    priority order, and clean repairs free the pair for the last rule."""
    await stray_pair_case(dut, "test_stray_pair_inside_wide_bands", latency=6, seed=702)


async def stray_pair_case(dut, name, latency, seed):
    """The case of test_stray_pair_inside_wide_bands at a latency and seed."""
    bench = FaultBench(dut, name, latency=latency, seed=seed, budget=3_000_000)
    rng = bench.rng
    region = BAND_WIDE.region
    watch = HeldSlotWatch(bench)
    moves = MoveLog(bench, WIDE_KEPT[0])
    kept_key = rng.getrandbits(WIDE_WIDTH)
    first = [wide_rule(region, 3700 + n, priority, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x46000000 + n)
             for n, priority in enumerate(FIRST_PRIORITIES)]
    late = [wide_rule(region, 3720 + n, 1, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x46000020 + n)
            for n in range(4)]
    rules = first + late
    by_handle = {rule.handle: rule for rule in rules}
    misses = [kept_key, rng.getrandbits(WIDE_WIDTH)]
    pool = wide_pool(rules, misses=misses, table=region, rng=rng)
    kept_keys = [(region, kept_key)]
    await bench.bring_up([])
    bench.model.set_key_pool([(region, rule.probe_key) for rule in rules] + [(region, key) for key in misses])
    await bench.enable_interrupts()

    label = "stray pair"
    head_words, tail_words = wide_words(kept_key, region)
    await plant_entry(bench, WIDE_KEPT[0], head_words, label)
    await plant_entry(bench, WIDE_KEPT[1], tail_words, label)
    await fail_repairs(bench, watch, list(WIDE_KEPT), label)
    bench.model.set_kept_word(WIDE_KEPT[0], *head_words)
    bench.model.set_kept_word(WIDE_KEPT[1], *tail_words)

    label = "region 6 over the stray pair"
    await set_up_disabled(bench, BAND_WIDE)
    await write_enable(bench, BAND_WIDE, True, RESP_OKAY, label)
    await check_used(bench, label, region, 2)
    await search_kept(bench, pool, label, kept_keys)

    for number, rule in enumerate(first):
        await insert_one(bench, watch, moves, rule, pool,
                         f"wide INSERT {number + 1} (priority {rule.priority}, handle {rule.handle})")
    label = "region full"
    await check_used(bench, label, region, BAND_WIDE.size)
    await check_kept_device(bench, label, [(BAND_WIDE.base, BAND_WIDE.base + BAND_WIDE.size)])
    await search_kept(bench, pool, label, kept_keys)

    for number, rule in enumerate(late[:3]):
        label = f"round {number + 1}"
        await delete_lowest(bench, watch, region, 0, by_handle, pool, label)
        await insert_one(bench, watch, moves, rule, pool, f"{label}: wide INSERT handle {rule.handle} "
                         "(priority 1)")
    label = "after the downward moves"
    await check_used(bench, label, region, BAND_WIDE.size)
    await check_kept_device(bench, label, [(BAND_WIDE.base, BAND_WIDE.base + BAND_WIDE.size)])
    await search_kept(bench, pool, label, kept_keys)
    moves.report()

    label = "freed pair"
    await clean_repairs(bench, watch, list(WIDE_KEPT), label)
    await check_used(bench, label, region, BAND_WIDE.size - 2)
    freed = bench.env.cycle
    await insert_one(bench, watch, moves, late[3], pool, f"{label}: wide INSERT handle {late[3].handle}")
    await check_used(bench, label, region, BAND_WIDE.size)
    for slot in WIDE_KEPT:
        written = watch.ops_at(slot, WRITES, since=freed)
        bench.expect(bool(written), f"{label}: slot {slot} not written after its clean INVALIDATE")
    await check_kept_device(bench, label, [(BAND_WIDE.base, BAND_WIDE.base + BAND_WIDE.size)])
    await search_kept(bench, pool, label)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Kept slots that degrade their region


async def check_degraded_hold(bench, watch, spec, slot, rules, probe, pool, label):
    """A region degraded with a kept slot inside a band's span: INSERT and
    DELETE are refused, READ still answers, every search fails closed, the
    disable is refused and USED counts the slot. No command touches it."""
    region = spec.region
    status = await check_used(bench, label, region, bench.model.region_used(region))
    bench.expect(status & DEGRADED_AND_CLOSED == DEGRADED_AND_CLOSED,
                 f"{label}: region {region} status 0x{status:x}, expected degraded and fail-closed")
    bench.expect(slot in bench.model.used_slots(region), f"{label}: the model does not hold slot {slot}")
    commands = list(probe.insert_entries())
    live = [rule for rule in rules if slot_of(bench, rule) is not None]
    if live:
        commands += [live[0].delete()] + list(live[-1].read_entries())
    completions = await bench.run(commands, pool=pool, label=f"{label}: commands")
    watch.feed(f"{label}: commands", commands=True)
    bench.expect(completions[0].reason == Reason.REGION_DEGRADED,
                 f"{label}: INSERT {completions[0]}, expected REGION_DEGRADED")
    await search_kept(bench, pool, f"{label}: searches")
    await write_enable(bench, spec, False, RESP_SLVERR, label)


async def recover(bench, watch, spec, slot, refill, pool, label):
    """A clean FLUSH_REGION frees the slot and recovers the region, and the
    rules go in again with the freed slot written only after its INVALIDATE."""
    completions, ops = await run_checked_flush(bench, watch, spec, pool, label)
    bench.expect(completions[0].reason == Reason.OK, f"{label}: flush {completions[0]}")
    done = [op for op in ops if op.index == slot and op.op == TcamOp.INVALIDATE and op.performed]
    bench.expect(done, f"{label}: the flush performed no INVALIDATE of slot {slot}")
    await check_used(bench, f"{label}: after the flush", spec.region, 0)
    await bench.check_region_flags(f"{label}: after the flush", [spec.region])
    for rule in refill:
        await bench.run(rule.insert_entries(), pool=pool, label=f"{label}: INSERT handle {rule.handle}")
        watch.feed(f"{label}: refill", commands=True)
    await check_kept_device(bench, f"{label}: refilled", [(spec.base, spec.base + spec.size)])


async def run_checked_flush(bench, watch, spec, pool, label):
    watch.feed(f"{label}: before the flush")
    completions = await bench.run([Descriptor.flush(spec.region)], pool=pool, label=f"{label}: flush")
    return completions, watch.feed(f"{label}: flush")


@cocotb.test()
async def test_kept_slot_in_a_degraded_band(dut):
    """Slots kept inside a band's span of a narrow ACL region in the three
    ways that degrade the region: a FLUSH_REGION whose INVALIDATEs of a rule's
    slot in the middle of band 1 fail every retry, a scrub repair of a free
    slot between two rules of band 1 whose INVALIDATEs fail, and a stuck
    target of an INSERT whose write and every rollback INVALIDATE fail. Each
    time the region refuses INSERT and DELETE, answers READ, fails every
    search closed and counts the slot in USED, no command touches the slot,
    and a clean flush frees it for rules placed with moves."""
    bench = FaultBench(dut, "test_kept_slot_in_a_degraded_band", latency=11, seed=703, budget=3_000_000)
    rng = bench.rng
    region = DEGRADED_ACL.region
    watch = HeldSlotWatch(bench)
    width = 64
    band = [exact_rule(region, 3800 + n, 1 + n // 3, rng, 0x43000000 + n, width) for n in range(6)]
    fill = [exact_rule(region, 3810 + n, 1 + n // 6, rng, 0x43000010 + n, width) for n in range(11)]
    probe = exact_rule(region, 3830, 0, rng, 0x43000030, width)
    pool = narrow_pool(band + fill + [probe], region, [], rng, width)
    await bench.bring_up([DEGRADED_ACL], pool=pool)
    await bench.enable_interrupts()
    for rule in band:
        await bench.run([rule.insert()], pool=pool, label=f"band rule {rule.handle}")
    watch.feed("band rules", commands=True)

    # A failed flush keeps the slot of the middle rule of band 1
    label = "failed flush"
    middle = sorted(rules_of(bench, region, 1), key=lambda rule: rule.slot)[1]
    slot = middle.slot
    words = bench.slot_words(slot)[1:]
    await arm_failing_invalidates(bench, slot)
    completions, ops = await run_with_device_fault(bench, watch, [Descriptor.flush(region)], pool, label)
    bench.expect(completions[0].reason == Reason.DEVICE_ERROR, f"{label}: {completions[0]}")
    check_failed_invalidates(bench, label, ops, slot)
    await bench.env.device.clear_faults()
    bench.model.hold_slot(slot)
    bench.model.set_kept_word(slot, *words)
    await check_degraded_hold(bench, watch, DEGRADED_ACL, slot, band, probe, pool, label)
    await recover(bench, watch, DEGRADED_ACL, slot, band, pool, label)

    # A failed repair keeps a free slot between two rules of band 1
    label = "failed repair"
    ordered = sorted(rules_of(bench, region, 1), key=lambda rule: rule.slot)
    victim = next(rule for rule in band if rule.handle == ordered[1].handle)
    slot = ordered[1].slot
    await delete_one(bench, watch, victim, pool, f"{label}: delete handle {victim.handle} at slot {slot}")
    words = narrow_words(rng.getrandbits(width), region)
    await plant_entry(bench, slot, words, label)
    await fail_repairs(bench, watch, [slot], label)
    bench.model.set_kept_word(slot, *words)
    await check_degraded_hold(bench, watch, DEGRADED_ACL, slot, band, probe, pool, label)
    await recover(bench, watch, DEGRADED_ACL, slot, fill, pool, label)

    # The target of an INSERT whose write and rollback INVALIDATEs fail
    label = "stuck target"
    free, plans, _ = bench.model.insert_plans(region, probe.insert())
    slot = plans[0].moves[0][1] if plans and plans[0].moves else (free[0] if free else plans[0].slot)
    bench.log.info("%s: free slots %s, plans %s, target %d", label, free, plans, slot)
    await bench.env.device.force_parity(op=None, perform=False, count=1 + ATTEMPTS, index=slot)
    completions = await bench.run_faulty([probe.insert()], pool=pool, label=label, device_fault=True,
                                         failing_invalidate=True)
    bench.expect(completions[0].reason == Reason.DEVICE_ERROR and completions[0].moves == 0,
                 f"{label}: {completions[0]}, expected DEVICE_ERROR with no move")
    ops = watch.feed(label)
    bench.expect([(op.op, op.index, op.performed) for op in ops if op.op != TcamOp.READ]
                 == [(TcamOp.WRITE_DATA, slot, False)] + [(TcamOp.INVALIDATE, slot, False)] * ATTEMPTS,
                 f"{label}: device ops {[(op.op.name, op.index, op.performed) for op in ops]}")
    await bench.env.device.clear_faults()
    bench.model.strand_copy(region, slot)
    await check_degraded_hold(bench, watch, DEGRADED_ACL, slot, fill, probe, pool, label)
    await recover(bench, watch, DEGRADED_ACL, slot, [probe] + fill[:8], pool, label)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


@cocotb.test()
async def test_kept_tail_in_a_degraded_wide_band(dut):
    """In an ACL_WIDE region of six pairs holding three rules of one band, the
    middle rule is deleted and the tail of its free pair then reads valid,
    and every INVALIDATE of its repair fails. The region is degraded with the
    tail counted in USED, refuses INSERT and DELETE, answers READ and fails
    every wide search closed, and no command touches the pair until a clean
    flush frees it for the six pairs of the refill."""
    bench = FaultBench(dut, "test_kept_tail_in_a_degraded_wide_band", latency=4, seed=704,
                       budget=2_000_000)
    rng = bench.rng
    region = DEGRADED_WIDE.region
    watch = HeldSlotWatch(bench)
    band = [wide_rule(region, 3900 + n, 2, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x44000000 + n)
            for n in range(3)]
    refill = [wide_rule(region, 3910 + n, n % 3, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x44000010 + n)
              for n in range(6)]
    probe = wide_rule(region, 3930, 1, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x44000030)
    pool = wide_pool(band + refill + [probe], rng=rng)
    await bench.bring_up([DEGRADED_WIDE])
    bench.model.set_key_pool([(region, rule.probe_key) for rule in band + refill + [probe]])
    await bench.enable_interrupts()
    for rule in band:
        await bench.run(rule.insert_entries(), pool=pool, label=f"band rule {rule.handle}")
    watch.feed("band rules", commands=True)

    label = "failed repair of a tail"
    ordered = sorted(bench.model.rules[region].values(), key=lambda rule: rule.slot)
    victim = next(rule for rule in band if rule.handle == ordered[1].handle)
    head = ordered[1].slot
    await delete_one(bench, watch, victim, pool, f"{label}: delete handle {victim.handle} at pair {head}")
    words = wide_words(rng.getrandbits(WIDE_WIDTH), region)[1]
    await plant_entry(bench, head + 1, words, label)
    await fail_repairs(bench, watch, [head + 1], label)
    bench.model.set_kept_word(head + 1, *words)
    await check_used(bench, label, region, 2 * 2 + 1)
    await check_degraded_hold(bench, watch, DEGRADED_WIDE, head + 1, band, probe, pool, label)
    await recover(bench, watch, DEGRADED_WIDE, head + 1, refill, pool, label)
    await check_used(bench, f"{label}: refilled", region, DEGRADED_WIDE.size)
    watch.report()
    log_failed_checks(bench)
    bench.finish()
