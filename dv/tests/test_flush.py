# FLUSH_REGION tests

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import RESP_OKAY, RESP_SLVERR, Csr, Descriptor, Reason, prefix_key_mask, region_cfg_word, region_csr
from command_bench import RegionSpec, RuleSpec, assign_probes, load_acl_rules, load_route_rules, rule_pool
from env import RamAccess
from env.fault_bench import FaultBench, clean_pool, REGION_DEGRADED, REGION_FAIL_CLOSED, REGION_FLUSH_ACTIVE
from env.records import Counter, FaultCode, Status, TcamOp

ROUTE = RegionSpec(0, base=0, size=1024, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
ACL = RegionSpec(1, base=1024, size=512, key_width=104, acl=True, default_action=0xD0000001,
                 fail_action=0xF0000001)
V6 = RegionSpec(2, base=1536, size=256, key_width=128, default_action=0xD0000002,
                fail_action=0xF0000002)

ECC_CODES = (FaultCode.ECC_ACTION, FaultCode.ECC_SHADOW, FaultCode.ECC_HANDLE, FaultCode.ECC_TRIE,
             FaultCode.ECC_BAND)


def route_rules(rng, region=ROUTE):
    return assign_probes(load_route_rules("route_ipv4_nested.txt", region.region, 32), rng, 32)


def acl_rules(rng):
    rules = assign_probes(load_acl_rules("acl_rules.txt", ACL.region), rng, 104)
    return sorted(rules, key=lambda rule: rule.priority)


def v6_rules(rng):
    return assign_probes(load_route_rules("route_ipv6_nested.txt", V6.region, 128), rng, 128)


async def setup(bench, regions=(ROUTE, ACL), searches=True):
    rng = bench.rng
    rules = {ROUTE.region: route_rules(rng), ACL.region: acl_rules(rng), V6.region: v6_rules(rng)}
    rules = {spec.region: rules[spec.region] for spec in regions}
    every = [rule for group in rules.values() for rule in group]
    pool = clean_pool(rule_pool(every, 32, rng))
    await bench.bring_up(list(regions), pool=pool)
    await bench.enable_interrupts()
    await bench.run([rule.insert() for rule in every], pool=pool if searches else None, label="rules")
    await bench.pull_records()
    bench.take_records()
    return rules, pool


def check_flush_ops(bench, label, ops, spec, attempts=None):
    """Every slot of the region is invalidated, first attempts from the highest
    slot down, and the flush writes nothing."""
    inside = [op for op in ops if spec.base <= op.index < spec.base + spec.size]
    writes = [op for op in inside if op.op in (TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID)]
    invalidates = [op for op in inside if op.op == TcamOp.INVALIDATE]
    first = []
    seen = set()
    for op in invalidates:
        if op.index not in seen:
            seen.add(op.index)
            first.append(op.index)
    bench.expect(not writes, f"{label}: writes during the flush {writes[:4]}")
    bench.expect(seen == set(range(spec.base, spec.base + spec.size)),
                 f"{label}: {len(seen)} of {spec.size} slots invalidated, missing "
                 f"{sorted(set(range(spec.base, spec.base + spec.size)) - seen)[:8]}")
    bench.expect(first == sorted(first, reverse=True), f"{label}: INVALIDATEs not from the highest slot down")
    outside = [op for op in ops if not spec.base <= op.index < spec.base + spec.size and op.op != TcamOp.READ]
    bench.expect(not outside, f"{label}: ops outside the region {outside[:4]}")
    if attempts is not None:
        bench.expect(len(invalidates) == attempts, f"{label}: {len(invalidates)} INVALIDATEs, expected {attempts}")
    if invalidates:
        return invalidates[-1].cycle - invalidates[0].cycle
    return 0


async def check_region_status(bench, label, spec, degraded=False, fail_closed=False):
    status = await bench.env.region_status(spec.region)
    used = (status >> 16) & 0x1FFF
    expected_used = bench.model.region_used(spec.region)
    want = (REGION_DEGRADED if degraded else 0) | (REGION_FAIL_CLOSED if fail_closed else 0)
    bench.expect(status & 0x7 == want and used == expected_used,
                 f"{label}: region {spec.region} status 0x{status:x}, expected flags 0x{want:x} "
                 f"and USED {expected_used}")
    return status


async def run_flush(bench, spec, pool, label, device_fault=False):
    """FLUSH_REGION under searches, checked by the model; returns the
    completion and the device ops it made."""
    env = bench.env
    env.device.read_ops()
    if device_fault:
        bench.log.info("%s: FLUSH_REGION with a device fault armed", label)
        await bench.start_searches(pool)
        indices = bench.next_indices(1)
        submit_cycle = env.cycle
        completions = await env.run_commands([Descriptor.flush(spec.region)])
        collect_cycle = env.cycle
        await bench.stop_searches()
        bench.check_completions([Descriptor.flush(spec.region)], indices, completions, submit_cycle,
                                collect_cycle, device_fault=True)
        bench.fail(bench.checker.check())
    else:
        completions = await bench.run([Descriptor.flush(spec.region)], pool=pool, label=label)
    completion = completions[0]
    bench.expect(completion.slot == 0 and completion.moves == 0, f"{label}: completion {completion}")
    return completion, env.device.read_ops()


# ----------------------------------------------------------------------------


@cocotb.test()
async def test_flush_under_full_search_traffic(dut):
    """FLUSH_REGION of a route, an ACL and an IPv6 region with searches of
    every region on every cycle, each checked by the model: the region misses
    from the flush on, every slot is invalidated from the highest down, the
    handles are gone, the others regions are untouched, and the same rules go
    in again (ACL rules out of priority order too)."""
    bench = FaultBench(dut, "test_flush_under_full_search_traffic", latency=12, seed=201,
                       budget=8_000_000)
    env = bench.env
    rules, pool = await setup(bench, regions=(ROUTE, ACL, V6))
    for spec in (ROUTE, ACL, V6):
        label = f"flush of region {spec.region}"
        before = await bench.counters()
        start = env.cycle
        completion, ops = await run_flush(bench, spec, pool, label)
        bench.expect(completion.reason == Reason.OK, f"{label}: {completion}")
        span = check_flush_ops(bench, label, ops, spec, attempts=spec.size)
        deltas = bench.deltas(before, await bench.counters())
        bench.check_counter_deltas(label, deltas, {Counter.COMMANDS_OK: 1, Counter.COMMANDS_FAILED: 0,
                                                   Counter.UPDATE_DEVICE_ERROR: 0, Counter.MOVES: 0})
        await check_region_status(bench, label, spec)
        await bench.pull_records()
        records = bench.take_records()
        bench.expect(not records, f"{label}: fault records {[str(r) for r in records]}")
        bench.log.info("%s: %d slots in %d cycles (INVALIDATEs over %d cycles), whole command %d cycles",
                       label, spec.size, span, span, env.cycle - start)
        await bench.read_all(label=f"{label}: READ of every handle left")
        await bench.run([rule.read() for rule in rules[spec.region][:6]], pool=pool,
                        label=f"{label}: READ of flushed handles")
        await bench.check_device()

    # Everything goes in again, the ACL rules in reverse priority order
    again = rules[ROUTE.region] + rules[ACL.region][::-1] + rules[V6.region]
    await bench.run([rule.insert() for rule in again], pool=pool, label="rules again")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_flush_degraded_by_move_source(dut):
    """Design review S5: the INVALIDATE of a move's source fails four times,
    so both copies stay valid and the region is degraded and fail-closed. A
    FLUSH_REGION invalidates every slot of the range, the move's target
    included, whatever the free map says, and recovers the region."""
    bench = FaultBench(dut, "test_flush_degraded_by_move_source", latency=8, seed=202,
                       budget=3_000_000)
    env = bench.env
    rng = bench.rng
    tiny = RegionSpec(3, base=2000, size=5, key_width=32, default_action=0xD0000003,
                      fail_action=0xF0000003)
    chain = []
    for number, length in enumerate((8, 12, 16, 20, 24)):
        key, mask = prefix_key_mask(32, 0x0A0B0C0D >> (32 - length), length)
        chain.append(RuleSpec(tiny.region, 300 + number, key, mask, 0x30000000 | number, 0, length))
    key, mask = prefix_key_mask(32, 0x0A0B0C0D >> 4, 28)
    longest = RuleSpec(tiny.region, 310, key, mask, 0x31000000, 0, 28)
    assign_probes(chain + [longest], rng, 32)
    pool = clean_pool(rule_pool(chain + [longest], 32, rng))
    await bench.bring_up([tiny], pool=pool)
    await bench.enable_interrupts()
    await bench.run([rule.insert() for rule in chain], pool=pool, label="chain /8 to /24")
    await bench.run([chain[0].delete()], pool=pool, label="free the top slot")
    await bench.pull_records()
    bench.take_records()

    # The /28 must move the chain up; the first source INVALIDATE fails four times
    env.device.read_ops()
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4)
    desc = longest.insert()
    await bench.start_searches(pool)
    indices = bench.next_indices(1)
    submit_cycle = env.cycle
    completions = await env.run_commands([desc])
    collect_cycle = env.cycle
    await bench.stop_searches()
    completion = completions[0]
    bench.expect(completion.reason == Reason.DEVICE_ERROR, f"insert with a failing source INVALIDATE: {completion}")
    bench.check_completions([desc], indices, completions, submit_cycle, collect_cycle, device_fault=True)
    start, end = bench.last_windows[0]
    bench.model.set_region_flags(tiny.region, start=start, end=end, degraded=True, fail_closed=True)
    bench.fail(bench.checker.check())
    ops = env.device.read_ops()
    failed = [op for op in ops if op.op == TcamOp.INVALIDATE and not op.performed]
    targets = [op.index for op in ops if op.op == TcamOp.WRITE_MASK_VALID and op.performed]
    bench.expect(len(failed) == 4 and len({op.index for op in failed}) == 1,
                 f"failed INVALIDATEs {failed}")
    source = failed[0].index if failed else None
    target = targets[0] if targets else None
    bench.log.info("move source %s left valid, target %s", source, target)
    for slot in (source, target):
        if slot is not None:
            entry = await env.device.peek(slot)
            bench.expect(entry.valid, f"slot {slot} of the failed move is not valid in the device")
    status = await env.region_status(tiny.region)
    bench.expect(status & 0x3 == 0x3, f"region status 0x{status:x} after the failed move")
    await bench.pull_records()
    codes = [r.code for r in bench.take_records()]
    bench.expect(FaultCode.INVALIDATE_FAILED in codes, f"fault records {codes}")
    await bench.search(pool, count=600)

    # The flush invalidates both copies and recovers the region
    completion, ops = await run_flush(bench, tiny, pool, "flush of the degraded region")
    bench.expect(completion.reason == Reason.OK, f"flush: {completion}")
    check_flush_ops(bench, "flush of the degraded region", ops, tiny, attempts=tiny.size)
    await check_region_status(bench, "after the flush", tiny)
    for slot in range(tiny.base, tiny.base + tiny.size):
        entry = await env.device.peek(slot)
        bench.expect(not entry.valid, f"slot {slot} still valid after the flush")
    await bench.run([rule.insert() for rule in chain[1:] + [longest]], pool=pool, label="rules again")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_flush_failing_invalidate(dut):
    """A FLUSH_REGION whose INVALIDATE of one slot fails four times completes
    DEVICE_ERROR and leaves the region empty but degraded and fail-closed; a
    second flush with a clean device recovers it."""
    bench = FaultBench(dut, "test_flush_failing_invalidate", latency=5, seed=203, budget=3_000_000)
    env = bench.env
    small = RegionSpec(4, base=3000, size=48, key_width=32, default_action=0xD0000004,
                       fail_action=0xF0000004)
    rules = route_rules(bench.rng, small)[:30]
    pool = clean_pool(rule_pool(rules, 32, bench.rng))
    await bench.bring_up([small], pool=pool)
    await bench.enable_interrupts()
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    await bench.pull_records()
    bench.take_records()
    victim = small.base + 17
    victim_held = bench.slot_owner(victim) is not None
    bench.log.info("slot %d, %s, will fail every INVALIDATE", victim, "used" if victim_held else "free")
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4, index=victim)
    before = await bench.counters()
    completion, ops = await run_flush(bench, small, pool, "flush with a failing slot", device_fault=True)
    bench.expect(completion.reason == Reason.DEVICE_ERROR, f"flush: {completion}")
    check_flush_ops(bench, "flush with a failing slot", ops, small, attempts=small.size + 3)
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas("failed flush", deltas, {Counter.COMMANDS_FAILED: 1, Counter.COMMANDS_OK: 0,
                                                        Counter.UPDATE_DEVICE_ERROR: 4})
    await bench.pull_records()
    bench.check_record_codes("failed flush", bench.take_records(),
                             {FaultCode.INVALIDATE_FAILED: 1, FaultCode.UPDATE_DEVICE_ERROR: 4})
    # The slot that could not be invalidated stays counted as used, whether or
    # not it held a rule, since the device may still hold it valid
    bench.model.hold_slot(victim)
    status = await env.region_status(small.region)
    used = (status >> 16) & 0x1FFF
    bench.expect(status & 0x7 == REGION_DEGRADED | REGION_FAIL_CLOSED and used == 1,
                 f"after the failed flush: region status 0x{status:x}, expected degraded, "
                 f"fail-closed and USED 1")
    await bench.search(pool, count=400)
    completion, ops = await run_flush(bench, small, pool, "second flush")
    bench.expect(completion.reason == Reason.OK, f"second flush: {completion}")
    await check_region_status(bench, "after the second flush", small)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules again")
    await bench.check_device()
    bench.finish()


async def trie_rows_of(bench, descriptors, pool=None, label="insert"):
    before = await bench.env.rams.dump(RamAccess.TRIE)
    completions = await bench.run(descriptors, pool=pool, label=label)
    rows, _ = await bench.ram_rows_changed(RamAccess.TRIE, before)
    return rows, completions


async def degraded_after(bench, label, spec, completion, code, all_regions_allowed=True):
    """The command met an uncorrectable word: ECC_ERROR, one fault record of
    `code`, the region degraded. Others regions may be degraded when the word
    does not tell its region; the model follows what REGION_STATUS shows."""
    bench.expect(completion.reason == Reason.ECC_ERROR, f"{label}: {completion}")
    start, end = bench.last_windows[0]
    await bench.pull_records()
    records = bench.take_records()
    bench.check_record_codes(label, records, {code: 1}, allowed=())
    for region, cfg in enumerate(bench.model.regions):
        if not cfg.enable:
            continue
        status = await bench.env.region_status(region)
        if region == spec.region:
            bench.expect(status & REGION_DEGRADED, f"{label}: region {region} status 0x{status:x}")
        elif status & REGION_DEGRADED:
            bench.expect(all_regions_allowed, f"{label}: region {region} degraded too")
        if status & REGION_DEGRADED:
            bench.model.set_region_flags(region, start=start, end=end, degraded=True)
            bench.log.info("%s: region %d degraded", label, region)


# The last row of each RAM the uncorrectable words were in. Each gets one
# correctable flip twice over: the walk must write it back both times, so
# between the two write-backs it has read every row of the RAM once.
SENTINELS = ((RamAccess.TRIE, 8191), (RamAccess.HANDLE, 4095), (RamAccess.SHADOW, 4095),
             (RamAccess.ACTION, 4095))


async def wait_sentinels(bench, label, limit):
    env = bench.env
    good = {(ram, row): (await env.rams.dump(ram))[row] for ram, row in SENTINELS}
    for ram, row in SENTINELS:
        await bench.ram_single(ram, row, bit=5)
    start = env.cycle
    pending = set(SENTINELS)
    while pending and env.cycle - start < limit:
        await ClockCycles(bench.dut.clk, 4096)
        for ram, row in list(pending):
            if (await env.rams.dump(ram))[row] == good[(ram, row)]:
                pending.discard((ram, row))
    bench.expect(not pending, f"{label}: sentinel rows not written back: {sorted(pending)}")
    return env.cycle - start


async def check_walk_clean(bench, label, limit=1_500_000):
    """Enable the scrub and its ECC walk, let it sweep every word of the RAMs
    at least once (two sentinel write-backs apart), and check that it finds
    no error but the sentinels."""
    env = bench.env
    await bench.pull_records()
    bench.take_records()
    before = await bench.counters()
    await bench.set_scrub(True)
    first = await wait_sentinels(bench, f"{label}, first sweep", limit)
    second = await wait_sentinels(bench, f"{label}, second sweep", limit)
    await ClockCycles(bench.dut.clk, 2000)
    deltas = bench.deltas(before, await bench.counters())
    await bench.pull_records()
    records = [str(r) for r in bench.take_records() if r.code in ECC_CODES]
    bench.check_counter_deltas(label, deltas, {Counter.ECC_UNCORRECTABLE: 0})
    bench.expect(deltas[Counter.ECC_CORRECTED] >= 2 * len(SENTINELS),
                 f"{label}: ECC_CORRECTED moved by {deltas[Counter.ECC_CORRECTED]}")
    bench.expect(not records, f"{label}: ECC fault records {records}")
    for spec in (ROUTE, ACL):
        status = await env.region_status(spec.region)
        bench.expect(status & REGION_DEGRADED == 0, f"{label}: region {spec.region} status 0x{status:x}")
    bench.log.info("%s: walk swept the RAMs in %d and %d cycles, nothing found but the sentinels",
                   label, first, second)
    await bench.set_scrub(False)


async def check_nothing_degraded(bench, label):
    for region, cfg in enumerate(bench.model.regions):
        if cfg.enable:
            status = await bench.env.region_status(region)
            bench.expect(not status & (REGION_DEGRADED | REGION_FAIL_CLOSED),
                         f"{label}: region {region} status 0x{status:x}, expected neither degraded "
                         f"nor fail-closed")


async def ecc_after(bench, label, before, uncorrectable, trie_records, failed=0):
    """Counters and records since `before`: exactly `uncorrectable` words and
    as many ECC_TRIE records, none of which names a region."""
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas(label, deltas, {Counter.ECC_UNCORRECTABLE: uncorrectable,
                                               Counter.COMMANDS_FAILED: failed})
    await bench.pull_records()
    records = bench.take_records()
    bench.check_record_codes(label, records, {FaultCode.ECC_TRIE: trie_records})
    named = [str(record) for record in records if record.region_valid]
    bench.expect(not named, f"{label}: ECC_TRIE records of free nodes name a region: {named}")


@cocotb.test()
async def test_flush_after_uncorrectable_words(dut):
    """Design review S6, as the ECC section has it. An uncorrectable free trie
    node word queues ECC_TRIE without a region and degrades nothing; the route
    INSERT that meets it completes ECC_ERROR and changes nothing; the rest of
    the free list is set aside, so route inserts complete TRIE_FULL while ACL
    inserts go on; a FLUSH_REGION of the empty IPv6 region rebuilds the list
    and rewrites the other spoiled words met by its sweep. An uncorrectable
    node on a route's path degrades its region only, and a handle map word
    every region; FLUSH_REGION recovers them. The scrub stays off until the
    flushes are done, so only the commands meet the words, and the ECC walk
    then finds no error anywhere."""
    bench = FaultBench(dut, "test_flush_after_uncorrectable_words", latency=4, seed=204,
                       budget=4_000_000)
    env = bench.env
    rng = bench.rng
    routes = route_rules(rng)
    acls = acl_rules(rng)[:10]
    fresh = [RuleSpec(ROUTE.region, 620 + n, 0xCB000000 | n << 8, 0xFFFFFF00, 0x62000000 | n, 0, 24)
             for n in range(1, 7)]
    probe = RuleSpec(ROUTE.region, 600, 0xC6336400, 0xFFFFFF00, 0x60000000, 0, 24)
    extra_acl = RuleSpec(ACL.region, 690, 0xAB << 96, 0xFF << 96, 0x69000000, priority=200)
    assign_probes(fresh + [probe], rng, 32)
    assign_probes([extra_acl], rng, 104)
    pool = clean_pool(rule_pool(routes + acls + fresh + [probe, extra_acl], 32, rng))
    await bench.bring_up([ROUTE, ACL, V6], pool=pool)
    await bench.enable_interrupts()
    initial = await env.rams.dump(RamAccess.TRIE)
    await bench.run([rule.insert() for rule in routes + acls], label="rules")
    used_rows, _ = await bench.ram_rows_changed(RamAccess.TRIE, initial)
    await bench.pull_records()
    bench.take_records()

    # Free list: the free rows just above the used ones get one bad word each.
    # Rows below are left alone, since a region's root may sit there.
    high = max(used_rows)
    spoiled = list(range(high + 1, high + 9))
    for row in spoiled:
        await bench.ram_double(RamAccess.TRIE, row, every_word=False)
    bad_words = {row: word for row, word in enumerate(await env.rams.dump(RamAccess.TRIE)) if row in spoiled}
    bench.log.info("trie rows up to %d in use, free rows %s made uncorrectable", high, spoiled)
    before = await bench.counters()
    completions = await bench.run_faulty([probe.insert(), probe.read()], pool=pool,
                                         label="insert that pops the free list", ecc_fault=True)
    bench.expect([c.reason for c in completions] == [Reason.ECC_ERROR, Reason.UNKNOWN_HANDLE],
                 f"INSERT then READ: {[str(c) for c in completions]} (an OK INSERT means that the "
                 f"spoiled rows were not the head of the free list)")
    await ecc_after(bench, "free-list word", before, 1, 1, failed=1)
    await check_nothing_degraded(bench, "free-list word")
    bench.model.set_trie_aside()
    await bench.check_device()

    # The rest of the list is set aside: route inserts are refused, ACL inserts go on
    before = await bench.counters()
    completions = await bench.run([probe.insert(), fresh[0].insert(), extra_acl.insert()], pool=pool,
                                  label="inserts with the free list set aside")
    bench.expect([c.reason for c in completions] == [Reason.TRIE_FULL, Reason.TRIE_FULL, Reason.OK],
                 f"inserts with the free list set aside: {[str(c) for c in completions]}")
    await ecc_after(bench, "inserts with the free list set aside", before, 0, 0)

    # A flush of the empty IPv6 region rebuilds the list; its sweep meets the
    # other spoiled words, rewrites them and degrades nothing
    before = await bench.counters()
    completion, _ = await run_flush(bench, V6, pool, "flush of the empty IPv6 region")
    bench.expect(completion.reason == Reason.OK, f"flush: {completion}")
    left = len(spoiled) - 1
    await ecc_after(bench, "flush of the empty IPv6 region", before, left, left)
    await check_nothing_degraded(bench, "after the IPv6 flush")
    rows = await env.rams.dump(RamAccess.TRIE)
    kept = [row for row in spoiled if rows[row] == bad_words[row]]
    bench.expect(not kept, f"spoiled trie rows {kept} not rewritten by the flush sweep")
    await bench.run([probe.insert()] + [rule.insert() for rule in fresh], pool=pool,
                    label="route inserts after the free list was rebuilt")
    bench.expect(all(bench.model.rule_by_handle(rule.handle) for rule in [probe] + fresh),
                 "route inserts after the rebuild did not all go in")

    # Trie node on a route's path: that region only is degraded
    parent = RuleSpec(ROUTE.region, 601, 0xC6340000, 0xFFFF0000, 0x60100000, 0, 16)
    child = RuleSpec(ROUTE.region, 602, 0xC6341200, 0xFFFFFF00, 0x60200000, 0, 24)
    assign_probes([parent, child], rng, 32)
    rows, _ = await trie_rows_of(bench, [parent.insert()], label="insert whose nodes are corrupted")
    for row in rows:
        await bench.ram_double(RamAccess.TRIE, row)
    completions = await bench.run_faulty([child.insert()], label="insert that walks the corrupted node",
                                         ecc_fault=True)
    await degraded_after(bench, "trie node word", ROUTE, completions[0], FaultCode.ECC_TRIE,
                         all_regions_allowed=False)
    completion, _ = await run_flush(bench, ROUTE, None, "flush region 0")
    bench.expect(completion.reason == Reason.OK, f"flush: {completion}")
    await bench.pull_records()
    bench.take_records()
    await check_region_status(bench, "after the trie flush", ROUTE)
    await bench.run([parent.insert(), child.insert()] + [rule.insert() for rule in routes[:20]],
                    pool=pool, label="inserts after the trie flush")

    # Handle map: the word does not tell its region, so every region is degraded
    victim = next(rule for rule in routes if bench.model.rule_by_handle(rule.handle))
    await bench.ram_double(RamAccess.HANDLE, victim.handle)
    before = await bench.counters()
    completions = await bench.run_faulty([victim.read()], label="READ of the corrupted handle",
                                         ecc_fault=True)
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas("handle word", deltas, {Counter.ECC_UNCORRECTABLE: 1, Counter.COMMANDS_FAILED: 1})
    await degraded_after(bench, "handle word", ROUTE, completions[0], FaultCode.ECC_HANDLE)
    for spec in (ROUTE, ACL, V6):
        status = await env.region_status(spec.region)
        bench.expect(status & REGION_DEGRADED, f"handle word: region {spec.region} status 0x{status:x}, "
                                               f"expected degraded")
        if bench.model.regions[spec.region].degraded:
            completion, _ = await run_flush(bench, spec, None, f"flush region {spec.region}")
            bench.expect(completion.reason == Reason.OK, f"flush: {completion}")
            await check_region_status(bench, f"after the flush of region {spec.region}", spec)
    await bench.run([rule.insert() for rule in routes + acls], pool=pool, label="every rule again")
    await check_walk_clean(bench, "walk after the flushes")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_flush_with_queued_commands(dut):
    """A FLUSH_REGION under full search load with commands queued behind it:
    they complete after it in ring order, a disable of the region is refused
    while the flush runs (FLUSH_ACTIVE shows it), and accepted once it is
    done."""
    bench = FaultBench(dut, "test_flush_with_queued_commands", latency=12, seed=205,
                       budget=4_000_000)
    env = bench.env
    rules, pool = await setup(bench)
    extra = [RuleSpec(ACL.region, 1700 + n, 0xAB << 96 | n << 80, 0xFF << 96 | 0xFF << 80,
                      0x70000000 | n, priority=250) for n in range(3)]
    assign_probes(extra, bench.rng, 104)
    descriptors = [Descriptor.flush(ROUTE.region)] + [rule.insert() for rule in extra]
    descriptors += [Descriptor.fence(), rules[ROUTE.region][0].read(), rules[ACL.region][0].read()]
    indices = bench.next_indices(len(descriptors))
    await bench.start_searches(pool)
    submit_cycle = env.cycle
    collector = cocotb.start_soon(env.run_commands(descriptors))

    # While the flush runs, the region shows FLUSH_ACTIVE and cannot be disabled
    seen_active = False
    refused = None
    for _ in range(2000):
        status = await env.region_status(ROUTE.region)
        if status & REGION_FLUSH_ACTIVE:
            seen_active = True
            resp = await env.csr_write_resp(region_csr(ROUTE.region, 0), region_cfg_word(False, False, 32))
            refused = resp
            break
        await ClockCycles(dut.clk, 32)
    completions = await collector
    collect_cycle = env.cycle
    await bench.stop_searches()
    bench.expect(seen_active, "REGION_STATUS.FLUSH_ACTIVE never seen during the flush")
    bench.expect(refused == RESP_SLVERR, f"disable during the flush answered {refused}")
    bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)
    bench.fail(bench.checker.check())
    bench.expect([c.reason for c in completions[:5]] == [Reason.OK] * 5,
                 f"completions {[str(c) for c in completions]}")
    status = await env.region_status(ROUTE.region)
    bench.expect(status & REGION_FLUSH_ACTIVE == 0, f"FLUSH_ACTIVE still set: 0x{status:x}")

    # Once the flush is done the empty region can be disabled and enabled again
    resp = await bench.csr_write(region_csr(ROUTE.region, 0), region_cfg_word(False, False, 32))
    bench.expect(resp == RESP_OKAY, f"disable after the flush answered {resp}")
    await bench.configure(ROUTE)
    await bench.run([rule.insert() for rule in rules[ROUTE.region]], pool=pool, label="rules again")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_flush_reset_in_flight(dut):
    """Reset in the middle of a FLUSH_REGION with searches at full rate; a CSR
    read in the first cycle after reset and a lookup taken in the first ready
    cycle; after a new start the device is clean and everything works."""
    bench = FaultBench(dut, "test_flush_reset_in_flight", latency=6, seed=206, budget=4_000_000)
    env = bench.env
    rules, pool = await setup(bench)
    await bench.start_searches(pool)
    env.device.read_ops()
    await env.submit([Descriptor.flush(ROUTE.region)] + [rule.insert() for rule in rules[ROUTE.region][:4]])
    first = await bench.wait_op(lambda op: op.op == TcamOp.INVALIDATE and op.index < ROUTE.size, 200_000,
                                what="the flush's first INVALIDATE")
    await ClockCycles(dut.clk, bench.rng.randint(200, 3000))
    reset_at = env.cycle
    bench.log.info("flush started at %d, reset at %d", first.cycle, reset_at)
    await env.reset(cycles=4, keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"ID 0x{ident:08x} in the first cycle after reset")
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & 0x3 == 0, f"STATUS 0x{status:x} right after reset")

    bench.model = type(bench.model)()
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    bench.checker = type(bench.checker)(bench.model)
    await bench.start()
    await ClockCycles(dut.clk, 100)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    reset_cycle = batch.resets[0] if batch.resets else reset_at
    ready = [cycle for cycle in batch.ready_cycles if cycle > reset_cycle]
    after = [(request, result) for request, result in batch.pairs() if request.cycle > reset_cycle]
    bench.expect(len(ready) == 1 and after and after[0][0].cycle == ready[0],
                 f"lookup_ready rose at {ready}, first request after reset at "
                 f"{after[0][0].cycle if after else None}")
    for request, result in batch.pairs():
        bench.expect(result.cycle - request.cycle == env.latency + 4, f"latency of {request}")
    for request, result in after:
        bench.checker.add_result(request.cycle, request.entry.table, request.entry.key, result.hit,
                                 result.action, result.status, result.slot)
    bench.fail(bench.checker.check())
    for region in range(8):
        status = await env.region_status(region)
        bench.expect(status == 0, f"region {region} status 0x{status:x} after reset")
    entries = await env.device.dump()
    bench.expect(not [e.slot for e in entries if e.valid], "device slots valid after the start-up sweep")

    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEEEE0000)
    for spec in (ROUTE, ACL):
        await bench.configure(spec)
    await bench.setup_rings()
    every = rules[ROUTE.region] + rules[ACL.region]
    await bench.run([rule.insert() for rule in every], pool=pool, label="rules after reset")
    completion, ops = await run_flush(bench, ROUTE, pool, "flush after reset")
    bench.expect(completion.reason == Reason.OK, f"flush after reset: {completion}")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_flush_after_uncorrectable_action_word(dut):
    """An uncorrectable action bank word degrades its region through the
    searches that read it. After FLUSH_REGION the region is healthy, and the
    ECC walk must not find the word again and degrade the region anew, even
    though no rule has been written to that slot since."""
    bench = FaultBench(dut, "test_flush_after_uncorrectable_action_word", latency=4, seed=207,
                       budget=4_000_000)
    env = bench.env
    rules, pool = await setup(bench, regions=(ROUTE, ACL), searches=False)
    target = rules[ROUTE.region][9]
    slot = bench.model.rule_by_handle(target.handle).slot
    await bench.ram_double(RamAccess.ACTION, slot)
    await env.lookups.load_pool([target.entry()])
    batch = await env.lookups.run(count=50)
    statuses = {result.status for _, result in batch.pairs()}
    bench.expect(statuses == {Status.ECC}, f"searches of the rule with a bad action word: {statuses}")
    status = await env.region_status(ROUTE.region)
    bench.expect(status & REGION_DEGRADED, f"region status 0x{status:x}")
    bench.model.set_region_flags(ROUTE.region, degraded=True)
    await bench.pull_records()
    bench.take_records()
    others = [entry for entry in pool
              if not any(option.slot == slot for option in bench.model.expect_lookup(entry.table, entry.key))]
    completion, _ = await run_flush(bench, ROUTE, others, "flush of the region")
    bench.expect(completion.reason == Reason.OK, f"flush: {completion}")
    await check_region_status(bench, "after the flush", ROUTE)
    await check_walk_clean(bench, "walk after the flush")
    await bench.run([rule.insert() for rule in rules[ROUTE.region]], pool=pool, label="rules again")
    await bench.check_device()
    bench.finish()
