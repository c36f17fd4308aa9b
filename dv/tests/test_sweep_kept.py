# Slots kept by the start-up sweep

import cocotb

from atc_defs import (
    KEY_WIDTH,
    REGION_STATUS_DEGRADED,
    REGION_STATUS_FAIL_CLOSED,
    RESP_OKAY,
    RESP_SLVERR,
    STATUS_INIT_DONE,
    STATUS_INIT_ERROR,
    STATUS_STARTED,
    CTRL_START,
    Csr,
    Descriptor,
    Reason,
    Status,
)
from command_bench import RegionSpec, RuleSpec, acl_rule
from env.fault_bench import FaultBench, clean_pool
from env.kept_slots import (
    WRITES,
    HeldSlotWatch,
    SweepFaults,
    check_kept_device,
    check_used,
    clean_repairs,
    log_failed_checks,
    narrow_words,
    plant_entry,
    search_kept,
    set_up_disabled,
    start_records,
    sweep_passes,
    write_enable,
)
from env.records import Counter, FaultCode, PoolEntry, RegionCsr, TcamOp, region_cfg_value, region_csr
from env.recovery import used_of

GLOBAL_FAIL = 0xEEEE0000
STARTED = STATUS_INIT_DONE | STATUS_STARTED | STATUS_INIT_ERROR

# Cycles from START to INIT_DONE: four passes over every slot and the memory clear, with margin
START_LIMIT = 60_000

SWEEP_KEPT = 308


def acl_region(region, base, size=16):
    return RegionSpec(region, base=base, size=size, key_width=KEY_WIDTH, acl=True,
                      default_action=0xD0000000 + region, fail_action=0xF0000000 + region)


HELD = acl_region(5, 297)
OUTSIDE = acl_region(6, 1200)
OVER_CLEAN = acl_region(7, 992)
OVER_STRAY = acl_region(2, 592)
LOW = acl_region(0, 48)


def exact_rule(table, handle, priority, rng, action):
    return acl_rule(table, handle, priority, rng.getrandbits(KEY_WIDTH), action, mask=(1 << KEY_WIDTH) - 1)


def fill_rules(table, first_handle, count, rng, action_base, priority=3, catch_at=None):
    """Rules of one priority, so any free slot takes each. The rule at catch_at
    (the last by default) matches every key."""
    catch_at = count - 1 if catch_at is None else catch_at
    rules = [exact_rule(table, first_handle + n, priority, rng, action_base + n) for n in range(count)]
    rules[catch_at] = RuleSpec(table, first_handle + catch_at, 0, 0, action_base + catch_at, priority,
                               probe_key=rng.getrandbits(KEY_WIDTH))
    return rules


def pool_of(rules, keys, rng):
    entries = [rule.entry() for rule in rules] + [PoolEntry(key, table) for table, key in keys]
    tables = sorted({rule.table for rule in rules})
    entries += [PoolEntry(rng.getrandbits(KEY_WIDTH), table) for table in tables]
    return clean_pool(list(dict.fromkeys(entries)))


async def start_with_sweep_faults(bench, watch, plan, before=(), during=None, label="start-up"):
    """START with the planned faults on the sweep's INVALIDATEs, regions of
    `before` enabled ahead of START and `during` awaited while the sweep runs.
    Checks STATUS, the one INIT_SWEEP_ERROR record and the op log, applies
    the sweep to the model and returns the slots kept, the records and the
    counters read."""
    env = bench.env
    for spec in before:
        await bench.configure(spec)
    faults = SweepFaults(bench, plan)
    # Ops of earlier tests in this simulation are still in the log
    bench.take_ops()
    task = cocotb.start_soon(faults.run())
    await bench.csr_write(Csr.DEVICE_LATENCY, env.latency)
    await bench.csr_write(Csr.CTRL, CTRL_START)
    bench.model.begin_sweep()
    if during is not None:
        await during()
    await env.wait_status(STATUS_INIT_DONE, STATUS_INIT_DONE, START_LIMIT)
    await task
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & STARTED == STARTED, f"{label}: STATUS 0x{status:x}, expected INIT_DONE, STARTED "
                 "and INIT_ERROR")
    ops = watch.feed(label)
    last = faults.check(ops, label)
    passes = sweep_passes(ops)
    bench.expect(passes == [4, 4, 4], f"{label}: INVALIDATEs of slots 0, 2047 and 4095: {passes}, "
                 "expected four passes")
    records = await bench.pull_records()
    bench.take_records()
    sweep = [(r.region_valid, r.slot, r.detail) for r in records if r.code == FaultCode.INIT_SWEEP_ERROR]
    bench.expect(sweep == [(False, 0, len(last))], f"{label}: INIT_SWEEP_ERROR records {sweep}, "
                 f"expected one with no region and detail {len(last)}")
    counters = await bench.counters()
    failed_by_pass = [{slot for slot, kinds in plan.items() if kinds[number]} for number in range(4)]
    kept = bench.model.end_sweep(failed_by_pass, start=env.cycle, end=env.cycle)
    bench.log.info("%s: STATUS 0x%x, slots kept %s, records %s", label, status, kept,
                   [str(r) for r in records])
    for slot in kept:
        if slot not in watch.held:
            watch.hold(slot, label)
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL)
    return kept, records, counters


def check_missing_records(bench, label, records, counters, slots):
    """MISSING_RSP records and counter of the sweep INVALIDATEs whose responses
    were dropped, one for each slot listed (a slot listed twice lost two)."""
    missing = [r for r in records if r.code == FaultCode.MISSING_RSP]
    seen = sorted(r.slot for r in missing if (r.detail >> 16) & 7 == TcamOp.INVALIDATE)
    bench.expect(seen == sorted(slots) and len(missing) == len(slots),
                 f"{label}: MISSING_RSP records {[str(r) for r in missing]}, expected INVALIDATEs of "
                 f"slots {sorted(slots)}")
    bench.expect(counters[Counter.MISSING_RSP] == len(slots),
                 f"{label}: MISSING_RSP counter {counters[Counter.MISSING_RSP]}, expected {len(slots)}")


def kept_is(bench, label, kept, wanted):
    bench.expect(kept == wanted, f"{label}: the model keeps {kept}, the case was built to keep {wanted}")


async def refused_during_sweep(bench, enables=(), disables=()):
    """Region enables and disables written while the sweep runs answer SLVERR."""
    for spec in enables:
        await set_up_disabled(bench, spec)
        await write_enable(bench, spec, True, RESP_SLVERR, "during the sweep")
    for spec in disables:
        await refuse_disable(bench, spec, "during the sweep")
    status = await bench.env.csr_read(Csr.STATUS)
    bench.expect(not status & STATUS_INIT_DONE, f"during the sweep: STATUS 0x{status:x} already shows "
                 "INIT_DONE, so the writes did not fall inside the sweep")


async def insert_each(bench, watch, rules, pool, label):
    """INSERTs posted one after the other completed; returns the reasons."""
    reasons = []
    for rule in rules:
        completions = await bench.run([rule.insert()], pool=pool, label=f"{label}: handle {rule.handle}")
        watch.feed(label, commands=True)
        reasons.append(completions[0].reason)
    return reasons


async def refuse_disable(bench, spec, label):
    """A disable refused while USED is not 0. When the block lets the region go,
    it is enabled again so that the case goes on."""
    resp = await write_enable(bench, spec, False, RESP_SLVERR, label)
    if resp == RESP_OKAY:
        await bench.env.csr_write(region_csr(spec.region, RegionCsr.CFG),
                                  region_cfg_value(True, spec.acl, spec.key_width, spec.wide))


def expect_fill(bench, label, reasons, ok):
    wanted = [Reason.OK] * ok + [Reason.REGION_FULL] * (len(reasons) - ok)
    bench.expect(reasons == wanted, f"{label}: reasons {[Reason(r).name for r in reasons]}, expected {ok} OK "
                 "and then REGION_FULL")


@cocotb.test()
async def test_sweep_kept_slot_held(dut):
    """Slot 308 is valid in the device before START, and its INVALIDATE answers
    the parity flag and is not performed in all four passes. Region enables
    written during the sweep are refused. Start-up ends with INIT_ERROR and
    one INIT_SWEEP_ERROR, and 308 is kept as a stray slot. Region 5 (297 to
    312) enabled over it counts it in USED, sixteen INSERTs posted one after
    the other fill the other fifteen slots and the last is REGION_FULL, and
    no command writes 308, which searches meet first and fail closed. A
    clean repair then frees 308 for the last rule."""
    bench = FaultBench(dut, "test_sweep_kept_slot_held", latency=8, seed=711, budget=2_000_000)
    env = bench.env
    rng = bench.rng
    watch = HeldSlotWatch(bench)
    kept_key = rng.getrandbits(KEY_WIDTH)
    words = narrow_words(kept_key, HELD.region)
    rules = fill_rules(HELD.region, 3400, 16, rng, 0x55000000, catch_at=11)
    keys = [(HELD.region, kept_key)]
    pool = pool_of(rules, keys, rng)
    await bench.bring_up([], pool=pool, start=False)
    await plant_entry(bench, SWEEP_KEPT, words, "before START")
    kept, _, _ = await start_with_sweep_faults(bench, watch, {SWEEP_KEPT: ["parity"] * 4},
                                               during=lambda: refused_during_sweep(bench, enables=[OUTSIDE]))
    kept_is(bench, "start-up", kept, [SWEEP_KEPT])
    bench.model.set_kept_word(SWEEP_KEPT, *words)
    await bench.setup_rings()
    await bench.enable_interrupts()

    label = "region over the kept slot"
    await set_up_disabled(bench, HELD)
    await write_enable(bench, HELD, True, RESP_OKAY, label)
    await check_used(bench, label, HELD.region, 1)
    await bench.check_region_flags(label)
    await search_kept(bench, pool, label, keys)

    label = "sixteen INSERTs"
    reasons = await insert_each(bench, watch, rules, pool, label)
    expect_fill(bench, label, reasons, HELD.size - 1)
    await check_used(bench, label, HELD.region, HELD.size)
    written = watch.ops_at(SWEEP_KEPT, WRITES)
    bench.expect(not written, f"{label}: slot {SWEEP_KEPT} written: {written}")
    await check_kept_device(bench, label, [(HELD.base, HELD.base + HELD.size)])
    await search_kept(bench, pool, label, keys)
    await refuse_disable(bench, HELD, label)

    label = "freed slot"
    await clean_repairs(bench, watch, [SWEEP_KEPT], label)
    await check_used(bench, label, HELD.region, HELD.size - 1)
    freed = env.cycle
    reasons = await insert_each(bench, watch, rules[-1:], pool, label)
    expect_fill(bench, label, reasons, 1)
    bench.expect(bool(watch.ops_at(SWEEP_KEPT, WRITES, since=freed)),
                 f"{label}: slot {SWEEP_KEPT} not written after its clean INVALIDATE")
    await check_used(bench, label, HELD.region, HELD.size)
    await check_kept_device(bench, label, [(HELD.base, HELD.base + HELD.size)])
    await search_kept(bench, pool, label)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


@cocotb.test()
async def test_sweep_fourth_pass_only(dut):
    """Slot 600 answers the parity flag in all four passes, the responses to
    the INVALIDATEs of slot 1000 are lost in passes 1 to 3, and slot 308
    answers the parity flag in pass 4 alone. Only 600 failed in every pass
    and is kept: its entry of region 6, below region 6's range (1200 to
    1215), makes every search it matches first fail closed, and region 2
    over it counts it. Slots 308 and 1000 each had a clean INVALIDATE, so
    regions 5 and 7 over them fill every slot."""
    bench = FaultBench(dut, "test_sweep_fourth_pass_only", latency=5, seed=712, budget=2_000_000)
    rng = bench.rng
    watch = HeldSlotWatch(bench)
    kept_key = rng.getrandbits(KEY_WIDTH)
    words = narrow_words(kept_key, OUTSIDE.region)
    outside = fill_rules(OUTSIDE.region, 3420, 4, rng, 0x56000000)
    clean = fill_rules(OVER_CLEAN.region, 3430, 16, rng, 0x57000000)
    held = fill_rules(HELD.region, 3450, 16, rng, 0x58000000)
    keys = [(OUTSIDE.region, kept_key)]
    pool = pool_of(outside + clean + held, keys, rng)
    await bench.bring_up([], pool=pool, start=False)
    await plant_entry(bench, 600, words, "before START")
    await plant_entry(bench, SWEEP_KEPT, narrow_words(rng.getrandbits(KEY_WIDTH), HELD.region), "before START")
    await plant_entry(bench, 1000, narrow_words(rng.getrandbits(KEY_WIDTH), OVER_CLEAN.region), "before START")
    plan = {600: ["parity"] * 4, 1000: ["drop", "drop", "drop", None], SWEEP_KEPT: [None, None, None, "parity"]}
    kept, records, counters = await start_with_sweep_faults(bench, watch, plan)
    kept_is(bench, "start-up", kept, [600])
    check_missing_records(bench, "start-up", records, counters, [1000] * 3)
    bench.model.set_kept_word(600, *words)
    await bench.setup_rings()

    label = "hit below the region"
    await bench.configure(OUTSIDE)
    await bench.run([rule.insert() for rule in outside], pool=pool, label=label)
    watch.feed(label, commands=True)
    await search_kept(bench, pool, label, keys)

    for label, spec, rules, slot in (("slot 1000", OVER_CLEAN, clean, 1000), ("slot 308", HELD, held, SWEEP_KEPT)):
        await bench.configure(spec)
        await check_used(bench, label, spec.region, 0)
        reasons = await insert_each(bench, watch, rules, pool, label)
        expect_fill(bench, label, reasons, spec.size)
        bench.expect(bool(watch.ops_at(slot, WRITES)), f"{label}: slot {slot} never written")

    label = "region over the kept slot"
    await bench.configure(OVER_STRAY)
    await check_used(bench, label, OVER_STRAY.region, 1)
    await refuse_disable(bench, OVER_STRAY, label)
    await check_kept_device(bench, label, [(spec.base, spec.base + spec.size)
                                           for spec in (OUTSIDE, OVER_CLEAN, HELD, OVER_STRAY)])
    await search_kept(bench, pool, label, keys)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


@cocotb.test()
async def test_sweep_missing_response_in_fourth_pass(dut):
    """Region 5 (297 to 312) is enabled before START, and its disable written
    during the sweep is refused. Slot 308 answers the parity flag in passes
    1 to 3 and its response is lost in pass 4, though the device performed
    it, so it failed in every pass and is kept. Slot 50 loses only its pass 4
    response and is not kept. Region 5 counts 308 in USED once start-up
    ends, sixteen INSERTs fill the other fifteen slots and never write 308,
    and a clean FLUSH_REGION frees it."""
    bench = FaultBench(dut, "test_sweep_missing_response_in_fourth_pass", latency=12, seed=713,
                       budget=2_000_000)
    rng = bench.rng
    watch = HeldSlotWatch(bench)
    rules = fill_rules(HELD.region, 3450, 16, rng, 0x58000000)
    kept_key = rng.getrandbits(KEY_WIDTH)
    pool = pool_of(rules, [(HELD.region, kept_key)], rng)
    await bench.bring_up([], pool=pool, start=False)
    await plant_entry(bench, SWEEP_KEPT, narrow_words(kept_key, HELD.region), "before START")
    await plant_entry(bench, 50, narrow_words(rng.getrandbits(KEY_WIDTH), LOW.region), "before START")
    plan = {SWEEP_KEPT: ["parity", "parity", "parity", "drop"], 50: [None, None, None, "drop"]}
    kept, records, counters = await start_with_sweep_faults(
        bench, watch, plan, before=[HELD], during=lambda: refused_during_sweep(bench, disables=[HELD]))
    kept_is(bench, "start-up", kept, [SWEEP_KEPT])
    check_missing_records(bench, "start-up", records, counters, [50, SWEEP_KEPT])
    await bench.setup_rings()

    label = "region enabled before START"
    await check_used(bench, label, HELD.region, 1)
    await bench.check_region_flags(label)
    await refuse_disable(bench, HELD, label)
    await bench.configure(LOW)
    await check_used(bench, "region over slot 50", LOW.region, 0)
    reasons = await insert_each(bench, watch, rules, pool, label)
    expect_fill(bench, label, reasons, HELD.size - 1)
    await check_used(bench, label, HELD.region, HELD.size)
    await check_kept_device(bench, label, [(HELD.base, HELD.base + HELD.size), (LOW.base, LOW.base + LOW.size)])
    await search_kept(bench, pool, label)

    label = "clean flush"
    watch.feed(f"{label}: before")
    completions = await bench.run([Descriptor.flush(HELD.region)], pool=pool, label=label)
    bench.expect(completions[0].reason == Reason.OK, f"{label}: {completions[0]}")
    ops = watch.feed(label)
    bench.expect(any(op.index == SWEEP_KEPT and op.op == TcamOp.INVALIDATE and op.performed for op in ops),
                 f"{label}: no INVALIDATE of slot {SWEEP_KEPT}")
    await check_used(bench, label, HELD.region, 0)
    freed = bench.env.cycle
    reasons = await insert_each(bench, watch, rules, pool, label)
    expect_fill(bench, label, reasons, HELD.size)
    bench.expect(bool(watch.ops_at(SWEEP_KEPT, WRITES, since=freed)),
                 f"{label}: slot {SWEEP_KEPT} not written after the flush")
    await check_kept_device(bench, label, [(HELD.base, HELD.base + HELD.size)])
    await search_kept(bench, pool, label)
    watch.report()
    log_failed_checks(bench)
    bench.finish()


# Failing slots for the stray list: one inside region 0, and eight or nine outside every region
INSIDE = acl_region(0, 0)
STRAYS = [600 + 300 * n for n in range(9)]
ELSEWHERE = acl_region(1, 3900)

# Seventeen failing slots, one more than the sweep follows, inside one large region
MANY = [100 * n for n in range(1, 18)]
LARGE = acl_region(0, 0, size=2048)


@cocotb.test()
async def test_eight_sweep_strays_kept(dut):
    """Nine slots fail all four passes, one inside region 0, enabled before
    START, and eight outside every region. Region 0 counts its slot, the
    eight fill the stray list, and later enables are accepted: region 1 away
    from them with USED 0, and region 2 over slot 600 with it in USED."""
    bench = FaultBench(dut, "test_eight_sweep_strays_kept", latency=3, seed=714, budget=1_000_000)
    watch = HeldSlotWatch(bench)
    await bench.bring_up([], start=False)
    plan = {slot: ["parity"] * 4 for slot in [5] + STRAYS[:8]}
    kept, _, _ = await start_with_sweep_faults(bench, watch, plan, before=[INSIDE])
    kept_is(bench, "start-up", kept, [5] + STRAYS[:8])
    await check_used(bench, "slot 5", INSIDE.region, 1)
    await set_up_disabled(bench, ELSEWHERE)
    await write_enable(bench, ELSEWHERE, True, RESP_OKAY, "away from the strays")
    await check_used(bench, "away from the strays", ELSEWHERE.region, 0)
    await set_up_disabled(bench, OVER_STRAY)
    await write_enable(bench, OVER_STRAY, True, RESP_OKAY, "over slot 600")
    await check_used(bench, "over slot 600", OVER_STRAY.region, 1)
    await bench.check_region_flags("eight strays")
    watch.report()
    log_failed_checks(bench)
    bench.finish()


async def enables_refused(bench, specs, label):
    """Each region enable answers SLVERR and leaves the region disabled."""
    for spec in specs:
        where = f"{label}: region {spec.region}"
        await set_up_disabled(bench, spec)
        await write_enable(bench, spec, True, RESP_SLVERR, where)
        value = await bench.env.csr_read(region_csr(spec.region, RegionCsr.CFG))
        bench.expect(not value & 1, f"{where}: REGION_CFG 0x{value:x} enabled after a refused enable")


async def enables_after_clean_start(bench, specs, label):
    """After a reset with a clean sweep the enables are accepted again."""
    env = bench.env
    await env.reset()
    await env.start()
    env.device.read_ops()
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & STARTED == STATUS_INIT_DONE | STATUS_STARTED,
                 f"{label}: STATUS 0x{status:x}, expected INIT_DONE and STARTED alone")
    await start_records(bench)
    for spec in specs:
        for offset, value in ((RegionCsr.BASE, spec.base), (RegionCsr.SIZE, spec.size)):
            await env.csr_write(region_csr(spec.region, offset), value)
        resp = await env.csr_write_resp(region_csr(spec.region, RegionCsr.CFG),
                                        region_cfg_value(True, True, KEY_WIDTH))
        bench.expect(resp == RESP_OKAY, f"{label}: enable of region {spec.region} answered {resp}")


@cocotb.test()
async def test_ninth_sweep_stray_refuses_enables(dut):
    """Nine slots outside every region fail all four passes. The ninth is kept
    but counted in no region, so every later region enable answers SLVERR
    and leaves the region disabled, whether or not its range holds a failing
    slot. After a reset with a clean sweep the same enables are accepted."""
    bench = FaultBench(dut, "test_ninth_sweep_stray_refuses_enables", latency=3, seed=715,
                       budget=1_000_000)
    watch = HeldSlotWatch(bench)
    await bench.bring_up([], start=False)
    kept, _, _ = await start_with_sweep_faults(bench, watch, {slot: ["parity"] * 4 for slot in STRAYS})
    kept_is(bench, "start-up", kept, STRAYS)
    bench.expect(bench.model.enable_refused, "the model does not refuse enables after nine strays")
    await enables_refused(bench, (INSIDE, OVER_STRAY, ELSEWHERE), "nine strays")
    await bench.check_region_flags("nine strays")
    await enables_after_clean_start(bench, (INSIDE, OVER_STRAY, ELSEWHERE), "after a clean start-up")
    log_failed_checks(bench)
    bench.finish()


@cocotb.test()
async def test_sweep_follows_sixteen_slots(dut):
    """Seventeen slots fail in the first pass, one more than the sweep follows,
    so the second pass follows its own failed slots: 100 and 700, which fail
    again in passes 3 and 4 and are kept. The other fifteen, clean from the
    second pass on, are not kept, and regions over them count nothing."""
    bench = FaultBench(dut, "test_sweep_follows_sixteen_slots", latency=6, seed=716, budget=1_000_000)
    watch = HeldSlotWatch(bench)
    await bench.bring_up([], start=False)
    plan = {slot: ["parity"] + (["parity"] * 3 if slot in (100, 700) else [None] * 3) for slot in MANY}
    kept, _, _ = await start_with_sweep_faults(bench, watch, plan)
    kept_is(bench, "start-up", kept, [100, 700])
    for label, spec, used in (("over slot 100", acl_region(1, 96), 1), ("over slot 200", acl_region(2, 192), 0),
                              ("over slots 600 and 700", acl_region(3, 600, size=112), 1)):
        await set_up_disabled(bench, spec)
        await write_enable(bench, spec, True, RESP_OKAY, label)
        await check_used(bench, label, spec.region, used)
    await bench.check_region_flags("followed slots")
    watch.report()
    log_failed_checks(bench)
    bench.finish()


@cocotb.test()
async def test_sweep_cannot_follow_seventeen_slots(dut):
    """Seventeen slots inside region 0 (0 to 2047, enabled before START) fail
    all four passes, one more than the sweep can follow, so it cannot tell
    which slots are still valid. Every later region enable answers SLVERR,
    though no slot lies outside a region, and every region, enabled or not,
    is degraded and fail-closed: INSERTs into region 0 complete
    REGION_DEGRADED and its searches fail closed. After a reset with a clean
    sweep the enables are accepted."""
    bench = FaultBench(dut, "test_sweep_cannot_follow_seventeen_slots", latency=10, seed=717,
                       budget=1_000_000)
    rng = bench.rng
    watch = HeldSlotWatch(bench)
    rules = [exact_rule(LARGE.region, 3600 + n, 3, rng, 0x5A000000 + n) for n in range(2)]
    pool = pool_of(rules, [], rng)
    await bench.bring_up([], pool=pool, start=False)
    kept, _, _ = await start_with_sweep_faults(bench, watch, {slot: ["parity"] * 4 for slot in MANY},
                                               before=[LARGE])
    bench.expect(bench.model.enable_refused, "the model does not refuse enables")
    kept_is(bench, "start-up", kept, [])
    await bench.setup_rings()
    others = (ELSEWHERE, acl_region(2, 2048))
    await enables_refused(bench, others, "seventeen slots")
    await check_all_closed(bench, "seventeen slots")
    await refused_while_closed(bench, watch, LARGE, rules, pool, "seventeen slots")
    await enables_after_clean_start(bench, others, "after a clean start-up")
    watch.report()
    log_failed_checks(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Regions closed by a sweep that cannot tell which slots are still valid


async def check_all_closed(bench, label, regions=range(8)):
    """Every region shows DEGRADED and FAIL_CLOSED, as the specification
    gives for a lost sweep, and the model agrees with every flag read."""
    bits = REGION_STATUS_DEGRADED | REGION_STATUS_FAIL_CLOSED
    for region in regions:
        status = await bench.env.region_status(region)
        bench.expect(status & bits == bits, f"{label}: region {region} REGION_STATUS 0x{status:08x}, "
                     "expected DEGRADED and FAIL_CLOSED")
        bench.log.info("%s: region %d REGION_STATUS 0x%08x, USED %d", label, region, status, used_of(status))
    await bench.check_region_flags(label, regions)


def expect_closed_results(bench, batches, spec, label):
    """Every search of the region in the batches answered hit 0, its fail
    action and FAIL_CLOSED."""
    results = [result for batch in batches for request, result in batch.pairs()
               if request.entry is not None and request.entry.table == spec.region]
    wrong = [(result.cycle, result.hit, result.slot, f"0x{result.action:x}", Status(result.status).name)
             for result in results
             if (result.hit, result.action, result.status) != (0, spec.fail_action, Status.FAIL_CLOSED)]
    bench.expect(results and not wrong, f"{label}: {len(wrong)} of {len(results)} searches of region "
                 f"{spec.region} did not fail closed with 0x{spec.fail_action:x}, first {wrong[:4]}")
    bench.log.info("%s: %d searches of region %d, %d not fail-closed", label, len(results), spec.region,
                   len(wrong))


async def refused_while_closed(bench, watch, spec, rules, pool, label):
    """With the region closed, searches answer its fail action with
    FAIL_CLOSED, and INSERTs posted one after the other complete
    REGION_DEGRADED with no device write."""
    batch = await search_kept(bench, pool, f"{label}: searches")
    expect_closed_results(bench, [batch], spec, f"{label}: searches")
    before = len(watch.ops)
    reasons = []
    batches = []
    for rule in rules:
        completions = await bench.run([rule.insert()], pool=pool, label=f"{label}: handle {rule.handle}")
        watch.feed(label, commands=True)
        reasons.append(completions[0].reason)
        batches.append(bench.last_batch)
    wanted = [Reason.REGION_DEGRADED] * len(rules)
    bench.expect(reasons == wanted, f"{label}: INSERTs completed {[Reason(r).name for r in reasons]}, "
                 "expected REGION_DEGRADED")
    writes = [(op.op.name, op.index, op.cycle) for op in watch.ops[before:] if op.op in WRITES]
    bench.expect(not writes, f"{label}: device writes while every region is degraded: {writes[:8]}")
    expect_closed_results(bench, batches, spec, f"{label}: searches during the INSERTs")


async def flush_closed(bench, watch, spec, pool, label):
    """A clean FLUSH_REGION invalidates every slot of the range and clears
    DEGRADED and FAIL_CLOSED of its region alone. Returns the cycle after it."""
    watch.feed(f"{label}: before")
    completions = await bench.run([Descriptor.flush(spec.region)], pool=pool, label=label)
    bench.expect(completions[0].reason == Reason.OK, f"{label}: {completions[0]}")
    ops = watch.feed(label)
    done = {op.index for op in ops if op.op == TcamOp.INVALIDATE and op.performed}
    missed = sorted(set(range(spec.base, spec.base + spec.size)) - done)
    bench.expect(not missed, f"{label}: slots of region {spec.region} with no INVALIDATE performed: {missed}")
    status = await bench.env.region_status(spec.region)
    bits = REGION_STATUS_DEGRADED | REGION_STATUS_FAIL_CLOSED
    bench.expect(not status & bits, f"{label}: region {spec.region} REGION_STATUS 0x{status:08x} after a "
                 "clean flush, expected DEGRADED and FAIL_CLOSED clear")
    await bench.check_region_flags(label)
    await check_used(bench, label, spec.region, 0)
    return bench.env.cycle


# Region 3 enabled before START over a slot that the sweep loses, with sixteen more below it
LOST_REGION = acl_region(3, 2240)
LOST_SLOT = 2244
BELOW_LOST = [2240 - 20 * n for n in range(1, 17)]
UNTOUCHED = acl_region(5, 297)


@cocotb.test()
async def test_lost_sweep_closes_region_enabled_before_start(dut):
    """The device holds valid sixteen slots below 2240 and slot 2244, whose
    INVALIDATEs answer the parity flag in all four passes, so the fourth pass
    fails on more slots than the sweep follows. Region 3 (ACL, KEY_WIDTH 140,
    2240 to 2255) was enabled before START. Every region is degraded and
    fail-closed once start-up ends: searches of region 3 answer its fail
    action with FAIL_CLOSED, and sixteen INSERTs posted one after the other
    complete REGION_DEGRADED and write nothing. A FLUSH_REGION invalidates
    2240 to 2255 and clears the flags of region 3 alone. Sixteen INSERTs then
    fill the region, 2244 among its slots once it is invalid, and no command
    writes a slot while the device may hold it valid. Region enables stay
    refused."""
    bench = FaultBench(dut, "test_lost_sweep_closes_region_enabled_before_start", latency=7, seed=718,
                       budget=1_000_000)
    rng = bench.rng
    watch = HeldSlotWatch(bench)
    lost_key = rng.getrandbits(KEY_WIDTH)
    rules = fill_rules(LOST_REGION.region, 3500, 16, rng, 0x59000000)
    keys = [(LOST_REGION.region, lost_key)]
    pool = pool_of(rules, keys, rng)
    await bench.bring_up([], pool=pool, start=False)
    await plant_entry(bench, LOST_SLOT, narrow_words(lost_key, LOST_REGION.region), "before START")
    for slot in BELOW_LOST:
        await plant_entry(bench, slot, narrow_words(rng.getrandbits(KEY_WIDTH), 6), "before START")
    plan = {slot: ["parity"] * 4 for slot in BELOW_LOST + [LOST_SLOT]}
    kept, _, _ = await start_with_sweep_faults(bench, watch, plan, before=[LOST_REGION])
    bench.expect(bench.model.enable_refused, "the model does not refuse enables")
    kept_is(bench, "start-up", kept, [])
    await bench.setup_rings()

    label = "lost sweep"
    await check_all_closed(bench, label)
    await refused_while_closed(bench, watch, LOST_REGION, rules, pool, label)
    written = watch.ops_at(LOST_SLOT, WRITES)
    bench.expect(not written, f"{label}: slot {LOST_SLOT} written while the device holds it valid: {written}")
    await enables_refused(bench, [UNTOUCHED], label)

    label = "flush of region 3"
    freed = await flush_closed(bench, watch, LOST_REGION, pool, label)
    entry = await bench.env.device.peek(LOST_SLOT)
    bench.expect(not entry.valid, f"{label}: slot {LOST_SLOT} still valid in the device after the flush")
    await check_all_closed(bench, label, [region for region in range(8) if region != LOST_REGION.region])

    label = "after the flush"
    reasons = await insert_each(bench, watch, rules, pool, label)
    expect_fill(bench, label, reasons, LOST_REGION.size)
    bench.expect(bool(watch.ops_at(LOST_SLOT, WRITES, since=freed)),
                 f"{label}: slot {LOST_SLOT} not written after the flush")
    await check_used(bench, label, LOST_REGION.region, LOST_REGION.size)
    await check_kept_device(bench, label, [(LOST_REGION.base, LOST_REGION.base + LOST_REGION.size)])
    await search_kept(bench, pool, label)
    await enables_refused(bench, [UNTOUCHED], label)
    watch.report()
    bench.expect(not watch.violations, f"{len(watch.violations)} writes of slots that may be valid")
    log_failed_checks(bench)
    bench.finish()


# Region enabled before START away from seventeen lost slots, and one set up but left disabled
AWAY = acl_region(1, 3900)
LEFT_DISABLED = acl_region(4, 2400)


@cocotb.test()
async def test_lost_sweep_closes_region_without_failed_slot(dut):
    """Seventeen slots outside every region fail all four passes. Region 1
    (3900 to 3915), enabled before START, holds none of them and is still
    degraded and fail-closed, as is region 4, set up before START but not
    enabled, and every other region. Searches of region 1 fail closed and
    its INSERTs complete REGION_DEGRADED until a FLUSH_REGION of region 1,
    after which its INSERTs complete OK and its searches answer its rules.
    Region 4 stays degraded and cannot be enabled."""
    bench = FaultBench(dut, "test_lost_sweep_closes_region_without_failed_slot", latency=4, seed=719,
                       budget=1_000_000)
    rng = bench.rng
    watch = HeldSlotWatch(bench)
    rules = fill_rules(AWAY.region, 3700, 4, rng, 0x5B000000)
    pool = pool_of(rules, [], rng)
    await bench.bring_up([], pool=pool, start=False)
    await set_up_disabled(bench, LEFT_DISABLED)
    kept, _, _ = await start_with_sweep_faults(bench, watch, {slot: ["parity"] * 4 for slot in MANY},
                                               before=[AWAY])
    kept_is(bench, "start-up", kept, [])
    await bench.setup_rings()

    label = "no failed slot in the region"
    await check_all_closed(bench, label)
    await refused_while_closed(bench, watch, AWAY, rules, pool, label)

    label = "flush of region 1"
    await flush_closed(bench, watch, AWAY, pool, label)
    await check_all_closed(bench, label, [region for region in range(8) if region != AWAY.region])

    label = "after the flush"
    reasons = await insert_each(bench, watch, rules, pool, label)
    expect_fill(bench, label, reasons, len(rules))
    await check_used(bench, label, AWAY.region, len(rules))
    await search_kept(bench, pool, label)
    await enables_refused(bench, [LEFT_DISABLED], label)
    await check_all_closed(bench, label, [LEFT_DISABLED.region])
    watch.report()
    bench.expect(not watch.violations, f"{len(watch.violations)} writes of slots that may be valid")
    log_failed_checks(bench)
    bench.finish()
