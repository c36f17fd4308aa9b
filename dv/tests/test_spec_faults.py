# Fault record field tests

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import Descriptor, Reason
from command_bench import RegionSpec, chain, rule_pool
from env import RamAccess
from env.fault_bench import REGION_DEGRADED, REGION_FAIL_CLOSED, FaultBench, clean_pool
from env.records import Counter, FaultCode, PoolEntry, Status, TcamOp

ROUTE = RegionSpec(0, base=0, size=64, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
GLOBAL_FAIL = 0xEEEE0000
NO_TABLE = 6

# Detail bits of SEARCH_DEVICE_ERROR
DETAIL_MISSING = 1 << 16
DETAIL_PARITY = 1 << 17


def route_rules():
    rules = chain(ROUTE.region, 32, 0x0A0B0C0D, (8, 16, 24), 1, 0x11000000)
    rules += chain(ROUTE.region, 32, 0xC0A80101, (12, 20, 28), 10, 0x12000000)
    rules += chain(ROUTE.region, 32, 0x64400001, (10, 18), 20, 0x13000000)
    return rules


def op_code(record):
    return (record.detail >> 16) & 0x7


def show(records):
    return [str(record) for record in records]


async def searches_with(bench, pool, inject, before=150, after=400, on_search=True):
    """Full-rate searches with inject() in the middle. Returns the batch and
    the bus cycles at which device faults fired. on_search: the fault hits
    the SEARCH on the bus in its cycle (not so for an extra response)."""
    env = bench.env
    fired = []
    env.device.read_fired()
    await env.lookups.load_pool(pool)
    await env.lookups.start(seed=bench.rng.getrandbits(31) + 1)
    await ClockCycles(bench.dut.clk, before)
    if inject is not None:
        await inject()
        await env.device.wait_fired()
    await ClockCycles(bench.dut.clk, after)
    await env.lookups.stop()
    await env.lookups.drain()
    fired = [item.cycle for item in env.device.read_fired()]
    batch = await env.lookups.read()
    bench.expect(not batch.lost and not batch.orphans and not batch.pending,
                 f"lookups lost {len(batch.lost)}, orphans {len(batch.orphans)}")
    for request, result in batch.pairs():
        entry = request.entry
        bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                                 result.status, result.slot, parity_ok=not entry.bad_parity,
                                 device_error=on_search and request.cycle + 1 in fired)
    bench.fail(bench.checker.check())
    return batch, fired


def victim_of(bench, batch, fired, label):
    """The one request whose SEARCH met the fault."""
    hit = [(request, result) for request, result in batch.pairs() if request.cycle + 1 in fired]
    bench.expect(len(hit) == 1, f"{label}: {len(hit)} searches met the fault (fired at {fired})")
    return hit[0] if hit else (None, None)


@cocotb.test()
async def test_lookup_fault_record_fields(dut):
    """Fault records of the lookup path carry the fields the fault record
    table gives: KEY_PARITY and SEARCH_DEVICE_ERROR the table id and the
    lookup tag, MISSING_RSP and WRONG_TAG the table id, slot 0, the tags and
    the op code, EXTRA_RSP the tag received and no region. Requests with bad
    parity or no table still take their bus cycle."""
    bench = FaultBench(dut, "test_lookup_fault_record_fields", latency=6, seed=611,
                       budget=800_000)
    env = bench.env
    rules = route_rules()
    good = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([ROUTE], pool=good, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=good, label="rules")
    await env.drain_faults()

    bench.log.info("bad parity and a disabled table")
    bad = PoolEntry(rules[4].probe_key, ROUTE.region, True)
    off = PoolEntry(0x01020304, NO_TABLE)
    pool = good + [bad, off]
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    before = await bench.counters()
    searches_before = env.device.stats().search
    batch, _ = await searches_with(bench, pool, None, before=60, after=120)
    searches = env.device.stats().search - searches_before
    deltas = bench.deltas(before, await bench.counters())
    taken = len(batch.pairs())
    bad_requests = [request for request, _ in batch.pairs() if request.entry.bad_parity]
    off_requests = [request for request, _ in batch.pairs() if request.entry.table == NO_TABLE]
    bench.log.info("%d requests, %d with bad parity, %d with no table, %d SEARCH ops", taken,
                   len(bad_requests), len(off_requests), searches)
    bench.expect(0 < len(bad_requests) <= 32 and off_requests, "the batch lacks a bad-parity or "
                 "no-table request, or holds more bad-parity requests than the queue")
    bench.expect(searches == taken, f"{searches} SEARCH ops on the bus for {taken} requests taken")
    bench.expect(deltas[Counter.SEARCHES] == taken, f"SEARCHES moved {deltas[Counter.SEARCHES]}")
    records = await env.drain_faults()
    seen = [(r.code, r.region_valid, r.region, r.slot, r.detail & 0xFFFF) for r in records]
    want = [(FaultCode.KEY_PARITY, True, ROUTE.region, 0, request.tag) for request in bad_requests]
    bench.expect(seen == want, f"KEY_PARITY records {show(records)}, expected tags "
                               f"{[request.tag for request in bad_requests]}")

    bench.log.info("parity flag on a search")
    batch, fired = await searches_with(bench, good, lambda: env.device.force_parity(TcamOp.SEARCH))
    victim, result = victim_of(bench, batch, fired, "parity flag")
    records = await env.drain_faults()
    if victim is not None:
        bench.expect(result.status == Status.DEVICE_ERROR, f"parity flag: result {result}")
        want = [(FaultCode.SEARCH_DEVICE_ERROR, True, victim.entry.table, 0,
                 victim.tag | DETAIL_PARITY)]
        seen = [(r.code, r.region_valid, r.region, r.slot, r.detail & 0x3FFFF) for r in records]
        bench.expect(seen == want, f"parity flag: records {show(records)}, expected tag {victim.tag} "
                                   "with detail bit 17")

    bench.log.info("missing response to a search")
    batch, fired = await searches_with(bench, good, lambda: env.device.drop_response(TcamOp.SEARCH))
    victim, result = victim_of(bench, batch, fired, "missing response")
    records = await env.drain_faults()
    if victim is not None:
        search_errors = [r for r in records if r.code == FaultCode.SEARCH_DEVICE_ERROR]
        missing = [r for r in records if r.code == FaultCode.MISSING_RSP]
        bench.expect(len(records) == 2 and len(search_errors) == 1 and len(missing) == 1,
                     f"missing response: records {show(records)}")
        for record in search_errors:
            bench.expect((record.region_valid, record.region, record.detail & 0x3FFFF)
                         == (True, victim.entry.table, victim.tag | DETAIL_MISSING),
                         f"missing response: {record}, expected tag {victim.tag} with bit 16")
        for record in missing:
            bench.expect((record.region_valid, record.region, record.slot, op_code(record))
                         == (True, victim.entry.table, 0, TcamOp.SEARCH),
                         f"missing response: {record}, expected table {victim.entry.table}, "
                         "slot 0 and op SEARCH")

    bench.log.info("wrong tag on a search response")
    batch, fired = await searches_with(bench, good,
                                       lambda: env.device.corrupt_tag(TcamOp.SEARCH, xor=0x5))
    victim, result = victim_of(bench, batch, fired, "wrong tag")
    records = await env.drain_faults()
    if victim is not None:
        search_errors = [r for r in records if r.code == FaultCode.SEARCH_DEVICE_ERROR]
        wrong = [r for r in records if r.code == FaultCode.WRONG_TAG]
        bench.expect(len(records) == 2 and len(search_errors) == 1 and len(wrong) == 1,
                     f"wrong tag: records {show(records)}")
        for record in search_errors:
            bench.expect((record.region_valid, record.region, record.detail & 0x3FFFF)
                         == (True, victim.entry.table, victim.tag | DETAIL_MISSING),
                         f"wrong tag: {record}, expected tag {victim.tag} with bit 16")
        for record in wrong:
            received = record.detail & 0x1F
            expected = (record.detail >> 8) & 0x1F
            bench.expect((record.region_valid, record.region, record.slot, op_code(record),
                          received ^ expected) == (True, victim.entry.table, 0, TcamOp.SEARCH, 0x5),
                         f"wrong tag: {record}, expected table {victim.entry.table}, slot 0, op "
                         "SEARCH and a received tag that differs from the expected one by 0x5")

    bench.log.info("extra response")
    batch, fired = await searches_with(bench, good, lambda: env.device.extra_response(tag=0x13),
                                       on_search=False)
    records = await env.drain_faults()
    bench.expect([(r.code, r.region_valid, r.detail & 0x1F) for r in records]
                 == [(FaultCode.EXTRA_RSP, False, 0x13)],
                 f"extra response: records {show(records)}, expected one EXTRA_RSP with tag 0x13 "
                 "and no region")
    bench.finish()


async def delete_with_fault(bench, rule, arm, label, reason=Reason.OK, failing_invalidate=False):
    """One DELETE with a device fault armed at its slot; returns the slot,
    counter deltas and records."""
    env = bench.env
    slot = bench.model.rule_by_handle(rule.handle).slot
    await env.drain_faults()
    before = await bench.counters()
    await arm(env.device, slot)
    cpls = await bench.run_faulty([rule.delete()], pool=bench.pool, label=label, device_fault=True,
                                  failing_invalidate=failing_invalidate)
    bench.expect(cpls[0].reason == reason, f"{label}: {cpls[0]}, expected {reason.name}")
    await ClockCycles(bench.dut.clk, 20)
    deltas = bench.deltas(before, await bench.counters())
    records = await env.drain_faults()
    bench.log.info("%s: records %s", label, show(records))
    return slot, deltas, records, cpls[0]


@cocotb.test()
async def test_update_fault_record_fields(dut):
    """UPDATE_DEVICE_ERROR counts and queues once per failed attempt, with the
    command's region, the op's slot, its op code and the missing-response
    bit. MISSING_RSP of an update op names the slot and op and no region, and
    INVALIDATE_FAILED names the region, the slot left valid and 4 attempts."""
    bench = FaultBench(dut, "test_update_fault_record_fields", latency=5, seed=612,
                       budget=1_500_000)
    env = bench.env
    rules = route_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    bench.pool = pool
    await bench.bring_up([ROUTE], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")

    for count, rule in ((1, rules[2]), (2, rules[5]), (3, rules[7])):
        label = f"DELETE with {count} failed INVALIDATEs"

        def arm(device, slot, count=count):
            return device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=count, index=slot)

        slot, deltas, records, _ = await delete_with_fault(bench, rule, arm, label)
        want = [(FaultCode.UPDATE_DEVICE_ERROR, True, ROUTE.region, slot, TcamOp.INVALIDATE)] * count
        seen = [(r.code, r.region_valid, r.region, r.slot, r.detail & 0x1FF) for r in records]
        bench.expect(seen == want, f"{label}: records {show(records)}, expected {count} "
                                   f"UPDATE_DEVICE_ERROR at slot {slot} with op INVALIDATE")
        bench.expect(deltas[Counter.UPDATE_DEVICE_ERROR] == count,
                     f"{label}: UPDATE_DEVICE_ERROR moved {deltas[Counter.UPDATE_DEVICE_ERROR]}")

    label = "DELETE whose INVALIDATE response is lost"

    def drop(device, slot):
        return device.drop_response(op=TcamOp.INVALIDATE, index=slot)

    slot, deltas, records, _ = await delete_with_fault(bench, rules[4], drop, label)
    updates = [r for r in records if r.code == FaultCode.UPDATE_DEVICE_ERROR]
    missing = [r for r in records if r.code == FaultCode.MISSING_RSP]
    bench.expect(len(records) == 2 and len(updates) == 1 and len(missing) == 1,
                 f"{label}: records {show(records)}")
    for record in updates:
        bench.expect((record.region_valid, record.region, record.slot, record.detail & 0x1FF)
                     == (True, ROUTE.region, slot, TcamOp.INVALIDATE | 0x100),
                     f"{label}: {record}, expected slot {slot}, op INVALIDATE and bit 8")
    for record in missing:
        bench.expect((record.region_valid, record.slot, op_code(record))
                     == (False, slot, TcamOp.INVALIDATE),
                     f"{label}: {record}, expected slot {slot}, op INVALIDATE and no region")
    bench.expect(deltas[Counter.MISSING_RSP] == 1 and deltas[Counter.UPDATE_DEVICE_ERROR] == 1,
                 f"{label}: MISSING_RSP {deltas[Counter.MISSING_RSP]}, UPDATE_DEVICE_ERROR "
                 f"{deltas[Counter.UPDATE_DEVICE_ERROR]}")

    label = "DELETE whose INVALIDATE response has the wrong tag"

    def wrong(device, slot):
        return device.corrupt_tag(op=TcamOp.INVALIDATE, xor=0x3, index=slot)

    slot, deltas, records, _ = await delete_with_fault(bench, rules[6], wrong, label)
    updates = [r for r in records if r.code == FaultCode.UPDATE_DEVICE_ERROR]
    wrong_tags = [r for r in records if r.code == FaultCode.WRONG_TAG]
    bench.expect(len(records) == 2 and len(updates) == 1 and len(wrong_tags) == 1,
                 f"{label}: records {show(records)}")
    for record in updates:
        bench.expect((record.region_valid, record.region, record.slot, record.detail & 0x1FF)
                     == (True, ROUTE.region, slot, TcamOp.INVALIDATE | 0x100),
                     f"{label}: {record}, expected slot {slot}, op INVALIDATE and bit 8")
    for record in wrong_tags:
        tags = (record.detail & 0x1F) ^ ((record.detail >> 8) & 0x1F)
        bench.expect((record.region_valid, record.slot, op_code(record), tags)
                     == (False, slot, TcamOp.INVALIDATE, 0x3),
                     f"{label}: {record}, expected slot {slot}, op INVALIDATE, no region and tags "
                     "that differ by 0x3")
    bench.expect((deltas[Counter.WRONG_TAG], deltas[Counter.MISSING_RSP], deltas[Counter.EXTRA_RSP],
                  deltas[Counter.UPDATE_DEVICE_ERROR]) == (1, 0, 0, 1),
                 f"{label}: WRONG_TAG, MISSING_RSP, EXTRA_RSP and UPDATE_DEVICE_ERROR moved "
                 f"{deltas[Counter.WRONG_TAG]}, {deltas[Counter.MISSING_RSP]}, "
                 f"{deltas[Counter.EXTRA_RSP]}, {deltas[Counter.UPDATE_DEVICE_ERROR]}")

    label = "INSERT whose WRITE_DATA fails"
    await env.drain_faults()
    env.device.read_ops()
    await env.device.force_parity(op=TcamOp.WRITE_DATA, perform=False)
    cpls = await bench.run_faulty([rules[2].insert()], pool=pool, label=label, device_fault=True)
    bench.expect(cpls[0].reason == Reason.DEVICE_ERROR, f"{label}: {cpls[0]}")
    writes = [op.index for op in env.device.read_ops() if op.op == TcamOp.WRITE_DATA]
    records = await env.drain_faults()
    seen = [(r.code, r.region_valid, r.region, r.slot, r.detail & 0x1FF) for r in records]
    want = [(FaultCode.UPDATE_DEVICE_ERROR, True, ROUTE.region, writes[0] if writes else None,
             TcamOp.WRITE_DATA)]
    bench.expect(seen == want, f"{label}: records {show(records)}, expected one at the WRITE_DATA "
                               f"slot {writes}")

    label = "DELETE whose INVALIDATE fails four times"

    def four(device, slot):
        return device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4, index=slot)

    slot, deltas, records, cpl = await delete_with_fault(bench, rules[0], four, label,
                                                         reason=Reason.DEVICE_ERROR,
                                                         failing_invalidate=True)
    updates = [r for r in records if r.code == FaultCode.UPDATE_DEVICE_ERROR]
    failed = [r for r in records if r.code == FaultCode.INVALIDATE_FAILED]
    bench.expect(len(updates) == 4 and len(failed) == 1 and len(records) == 5,
                 f"{label}: records {show(records)}")
    for record in failed:
        bench.expect((record.region_valid, record.region, record.slot, record.detail)
                     == (True, ROUTE.region, slot, 4),
                     f"{label}: {record}, expected region 0, slot {slot} and detail 4")
    bench.expect(deltas[Counter.UPDATE_DEVICE_ERROR] == 4 and deltas[Counter.COMMANDS_FAILED] == 1,
                 f"{label}: UPDATE_DEVICE_ERROR {deltas[Counter.UPDATE_DEVICE_ERROR]}, "
                 f"COMMANDS_FAILED {deltas[Counter.COMMANDS_FAILED]}")
    status = await env.region_status(ROUTE.region)
    bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == REGION_DEGRADED | REGION_FAIL_CLOSED,
                 f"{label}: REGION_STATUS 0x{status:x}")
    await bench.search(pool, count=200)

    bench.log.info("FLUSH_REGION recovers the region")
    await bench.run_faulty([Descriptor.flush(ROUTE.region)], pool=pool, label="flush")
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules again")
    await bench.check_device()
    bench.finish()



@cocotb.test()
async def test_ecc_action_record_fields(dut):
    """Every search that reads an uncorrectable action word queues ECC_ACTION
    with the table id, the rule's slot and the lookup tag, and the region is
    degraded."""
    bench = FaultBench(dut, "test_ecc_action_record_fields", latency=4, seed=613, budget=1_000_000)
    env = bench.env
    rules = route_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([ROUTE], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    target = rules[2]
    slot = bench.model.rule_by_handle(target.handle).slot
    await env.drain_faults()
    before = await bench.counters()

    bench.log.info("uncorrectable action word at slot %d", slot)
    await bench.ram_double(RamAccess.ACTION, slot)
    await env.lookups.load_pool([target.entry()])
    batch = await env.lookups.run(count=20)
    requests = [request for request, _ in batch.pairs()]
    results = [result for _, result in batch.pairs()]
    bench.expect(len(results) == 20 and all((r.hit, r.slot, r.action, r.status)
                                            == (0, 0, ROUTE.fail_action, Status.ECC) for r in results),
                 f"results {sorted({(r.hit, r.slot, r.action, r.status) for r in results})}")
    await ClockCycles(dut.clk, 20)
    records = await env.drain_faults()
    seen = [(r.code, r.region_valid, r.region, r.slot, r.detail & 0xFFFF) for r in records]
    want = [(FaultCode.ECC_ACTION, True, ROUTE.region, slot, request.tag) for request in requests]
    bench.expect(seen == want, f"records {show(records[:4])}.., expected ECC_ACTION at slot {slot} "
                               "with each search's tag")
    deltas = bench.deltas(before, await bench.counters())
    bench.expect(deltas[Counter.ACTION_ECC] == 20 and deltas[Counter.ECC_UNCORRECTABLE] == 20,
                 f"ACTION_ECC {deltas[Counter.ACTION_ECC]}, ECC_UNCORRECTABLE "
                 f"{deltas[Counter.ECC_UNCORRECTABLE]}")
    status = await env.region_status(ROUTE.region)
    bench.expect(status & REGION_DEGRADED, f"REGION_STATUS 0x{status:x} without DEGRADED")
    bench.model.set_region_flags(ROUTE.region, degraded=True)

    bench.log.info("FLUSH_REGION recovers the region")
    others = [entry for entry in pool if entry != target.entry()]
    await bench.run([Descriptor.flush(ROUTE.region)], pool=others, label="flush")
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules again")
    await bench.check_device()
    bench.finish()



OTHER = RegionSpec(2, base=128, size=32, key_width=32, default_action=0xD0000002,
                   fail_action=0xF0000002)
SPOILED_HANDLE = 700


async def spoiled_handle_bench(dut, name, seed):
    """Two healthy route regions with rules, and an uncorrectable handle map
    word at a handle that has no rule."""
    bench = FaultBench(dut, name, latency=4, seed=seed, budget=1_500_000)
    rules = route_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([ROUTE, OTHER], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    await bench.ram_double(RamAccess.HANDLE, SPOILED_HANDLE)
    await bench.env.drain_faults()
    return bench, rules, pool


async def recover(bench, rules, pool):
    """Take the degraded flags into the model, flush both regions and load
    the rules again."""
    for region in (ROUTE.region, OTHER.region):
        status = await bench.env.region_status(region)
        if status & REGION_DEGRADED:
            bench.model.set_region_flags(region, degraded=True,
                                         fail_closed=bool(status & REGION_FAIL_CLOSED))
    await bench.run([Descriptor.flush(ROUTE.region), Descriptor.flush(OTHER.region)], pool=pool,
                    label="flushes")
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules again")
    await bench.check_device()


@cocotb.test()
async def test_handle_word_ahead_of_unknown_handle(dut):
    """A DELETE of a handle with no rule whose handle map word is
    uncorrectable completes ECC_ERROR, not UNKNOWN_HANDLE, queues ECC_HANDLE
    without a region and degrades every region."""
    bench, rules, pool = await spoiled_handle_bench(dut, "test_handle_word_ahead_of_unknown_handle",
                                                    614)
    env = bench.env
    before = await bench.counters()
    cpls = await bench.run_faulty([Descriptor.delete(ROUTE.region, SPOILED_HANDLE)], pool=pool,
                                  label="DELETE", ecc_fault=True)
    bench.expect(cpls[0].reason == Reason.ECC_ERROR, f"{cpls[0]}, expected ECC_ERROR")
    await ClockCycles(dut.clk, 20)
    records = await env.drain_faults()
    seen = [(r.code, r.region_valid, r.slot) for r in records]
    bench.expect(seen == [(FaultCode.ECC_HANDLE, False, SPOILED_HANDLE)],
                 f"records {show(records)}, expected one ECC_HANDLE at handle {SPOILED_HANDLE}, "
                 "no region")
    deltas = bench.deltas(before, await bench.counters())
    bench.expect(deltas[Counter.ECC_UNCORRECTABLE] >= 1, "ECC_UNCORRECTABLE did not move")
    for region in (ROUTE.region, OTHER.region):
        status = await env.region_status(region)
        bench.expect(status & REGION_DEGRADED, f"region {region}: REGION_STATUS 0x{status:x}, "
                                               "expected DEGRADED")
    await recover(bench, rules, pool)
    bench.finish()


@cocotb.test()
async def test_handle_word_after_key_outside_mask(dut):
    """An INSERT refused with KEY_OUTSIDE_MASK under a handle whose handle map
    word is uncorrectable changes nothing: the word ranks after that check,
    so no region is degraded and no record is queued."""
    bench, rules, pool = await spoiled_handle_bench(dut, "test_handle_word_after_key_outside_mask",
                                                    615)
    env = bench.env
    key, mask = 0x0A0B0C00, 0xFFFFFF00
    cpls = await bench.run([Descriptor.insert(ROUTE.region, SPOILED_HANDLE, key | 1, mask, 5)],
                           pool=pool, label="KEY_OUTSIDE_MASK")
    bench.expect(cpls[0].reason == Reason.KEY_OUTSIDE_MASK, f"{cpls[0]}, expected KEY_OUTSIDE_MASK")
    for region in (ROUTE.region, OTHER.region):
        status = await env.region_status(region)
        bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                     f"region {region}: REGION_STATUS 0x{status:x} after a rejected command")
    records = await env.drain_faults()
    bench.expect(not records, f"records after a rejected command {show(records)}")
    await recover(bench, rules, pool)
    bench.finish()
