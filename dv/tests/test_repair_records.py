# Fault records of a scrub repair whose INVALIDATE fails every attempt

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import Descriptor, Reason
from command_bench import RegionSpec, assign_probes, load_route_rules, rule_pool
from env.fault_bench import REGION_DEGRADED, REGION_FAIL_CLOSED, FaultBench, clean_pool, corruption_causes
from env.records import Counter, FaultCode, RepairOutcome, TcamField, TcamOp
from env.recovery import used_of

# Attempts of the retry rule of device errors
ATTEMPTS = 4

GLOBAL_FAIL = 0xEEEE0000

# Region 0 over slots 0 to 15, and a route region further up with a free slot to repair
LOW = RegionSpec(0, base=0, size=16, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
MIDDLE = RegionSpec(2, base=256, size=64, key_width=32, default_action=0xD0000002, fail_action=0xF0000002)

# A free slot that no enabled region holds
OUTSIDE_SLOT = 3000

REPAIR_LIMIT = 400_000

# Counters that a scrub repair never moves
QUIET = (Counter.COMMANDS_OK, Counter.COMMANDS_REJECTED, Counter.COMMANDS_FAILED, Counter.MOVES,
         Counter.MISSING_RSP, Counter.EXTRA_RSP, Counter.WRONG_TAG, Counter.ECC_CORRECTED,
         Counter.ECC_UNCORRECTABLE, Counter.INDEX_ILLEGAL, Counter.FETCH_ERRORS)


def show(records):
    return [str(record) for record in records]


async def bring_up(bench, regions):
    """Start the block with a few route rules in each region; returns them and their key pool."""
    rng = bench.rng
    rules = []
    for number, spec in enumerate(regions):
        chosen = load_route_rules("route_ipv4_nested.txt", spec.region, 32)[10 * number:10 * number + 10]
        rules += assign_probes(chosen, rng, 32)
    pool = clean_pool(rule_pool(rules, 32, rng, extra_tables=()))
    await bench.bring_up(regions, pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    await bench.pull_records()
    bench.take_records()
    return rules, pool


async def scrub_repair(bench, slot, label):
    """Enable the scrub until it has finished the repair of `slot`, then disable it. Returns the
    repair's record, every record queued meanwhile, the device ops and the counter deltas."""
    env = bench.env
    env.device.read_ops()
    bench.take_ops()
    before = await bench.counters()
    await bench.set_scrub(True)
    repair, _ = await bench.wait_record(
        lambda record: record.code == FaultCode.SCRUB_REPAIR and record.slot == slot, REPAIR_LIMIT,
        what=f"SCRUB_REPAIR of slot {slot}")
    await bench.set_scrub(False)
    await ClockCycles(bench.dut.clk, 4 * env.latency + 200)
    await bench.pull_records()
    records = bench.take_records()
    ops = [op for op in bench.take_ops() if op.index == slot and op.op != TcamOp.READ]
    deltas = bench.deltas(before, await bench.counters())
    bench.log.info("%s: records %s", label, show(records))
    bench.log.info("%s: ops at slot %d %s", label, slot, [(op.op.name, op.performed) for op in ops])
    bench.log.info("%s: UPDATE_DEVICE_ERROR +%d, SCRUB_MISMATCHES +%d, SCRUB_REPAIRS +%d", label,
                   deltas[Counter.UPDATE_DEVICE_ERROR], deltas[Counter.SCRUB_MISMATCHES],
                   deltas[Counter.SCRUB_REPAIRS])
    return repair, records, ops, deltas


async def corrupt_free_slot(bench, slot, attempts_failing):
    """Make a free slot read valid, with the parity of its old contents, and arm its next
    INVALIDATEs to answer the parity flag without being executed."""
    env = bench.env
    entry = await env.device.peek(slot)
    bench.expect(not entry.valid, f"slot {slot} is valid before the test sets it")
    if attempts_failing:
        await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=attempts_failing,
                                      index=slot)
    await env.device.flip(slot, TcamField.VALID)
    bench.log.info("slot %d set valid, next %d INVALIDATEs of it fail", slot, attempts_failing)


def check_mismatch(bench, label, record, slot):
    """The scrub's record of a free slot that reads valid: cause bits valid and parity."""
    must, may = corruption_causes(False, TcamField.VALID, False)
    causes = record.detail & 0xF
    causes_ok = causes & must == must and causes & ~(must | may) == 0
    bench.expect(record.code == FaultCode.SCRUB_MISMATCH and record.slot == slot and causes_ok,
                 f"{label}: {record}, expected SCRUB_MISMATCH of slot {slot} with cause bits 0x{must:x}")


def check_update_errors(bench, label, updates, slot, region):
    """Four UPDATE_DEVICE_ERROR records of the INVALIDATE, naming `region`, or no region for None.
    The region field of a record with bit 11 clear carries no meaning, so it is not compared."""
    want = [(region is not None, region, slot, TcamOp.INVALIDATE)] * ATTEMPTS
    seen = [(r.region_valid, r.region if r.region_valid else None, r.slot, r.detail & 0x1FF) for r in updates]
    where = f"region {region}" if region is not None else "no region (FAULT_HEAD0 bit 11 clear)"
    bench.expect(seen == want, f"{label}: UPDATE_DEVICE_ERROR records {show(updates)}, expected "
                               f"{ATTEMPTS} at slot {slot} with op INVALIDATE and {where}")


def check_invalidates(bench, label, ops, performed):
    """The repair's INVALIDATEs of the slot: four discarded ones, then `performed` executed ones."""
    seen = [(op.op, op.performed) for op in ops]
    want = [(TcamOp.INVALIDATE, False)] * ATTEMPTS + [(TcamOp.INVALIDATE, True)] * performed
    bench.expect(seen == want, f"{label}: ops at the slot {[(op.name, done) for op, done in seen]}, "
                               f"expected {ATTEMPTS} discarded INVALIDATEs and {performed} clean ones")


@cocotb.test()
async def test_failed_repair_outside_regions(dut):
    """A free slot that no enabled region holds reads valid, and the
    repair's four INVALIDATEs answer the parity flag and are not executed.
    No record names a region (FAULT_HEAD0 bit 11 clear), the four
    UPDATE_DEVICE_ERROR records among them, SCRUB_REPAIR gives outcome 3
    and no INVALIDATE_FAILED is queued,
    UPDATE_DEVICE_ERROR counts four and no region is degraded. The next
    repair of the slot invalidates it cleanly."""
    bench = FaultBench(dut, "test_failed_repair_outside_regions", latency=6, seed=3101,
                       budget=2_000_000)
    env = bench.env
    rules, pool = await bring_up(bench, [LOW])
    slot = OUTSIDE_SLOT
    label = f"failed repair of slot {slot}"
    await corrupt_free_slot(bench, slot, ATTEMPTS)
    repair, records, ops, deltas = await scrub_repair(bench, slot, label)

    # Records in the order the spec gives them: the mismatch, each attempt, the outcome
    codes = [record.code for record in records]
    want_codes = ([FaultCode.SCRUB_MISMATCH] + [FaultCode.UPDATE_DEVICE_ERROR] * ATTEMPTS
                  + [FaultCode.SCRUB_REPAIR])
    bench.expect(codes == want_codes, f"{label}: records {show(records)}, expected SCRUB_MISMATCH, "
                                      f"{ATTEMPTS} UPDATE_DEVICE_ERROR and SCRUB_REPAIR")
    for record in [r for r in records if r.code == FaultCode.SCRUB_MISMATCH]:
        check_mismatch(bench, label, record, slot)
    updates = [r for r in records if r.code == FaultCode.UPDATE_DEVICE_ERROR]
    check_update_errors(bench, label, updates, slot, None)
    bench.expect(repair.detail & 0x7 == RepairOutcome.FAILED,
                 f"{label}: {repair}, expected outcome 3 (failed)")
    named = [str(r) for r in records if r.region_valid]
    bench.expect(not named, f"{label}: records that name a region for a slot no region holds: {named}")
    check_invalidates(bench, label, ops, 0)
    pending = env.device.pending()
    bench.expect(not pending, f"{label}: armed INVALIDATE faults left unfired (0x{pending:x})")

    bench.check_counter_deltas(label, deltas, {Counter.UPDATE_DEVICE_ERROR: ATTEMPTS,
                                               Counter.SCRUB_MISMATCHES: 1, Counter.SCRUB_REPAIRS: 0},
                               quiet=QUIET)
    for region in range(8):
        status = await env.region_status(region)
        bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                     f"{label}: region {region} REGION_STATUS 0x{status:x}, expected neither degraded nor "
                     f"fail-closed")
    await bench.check_usage([LOW.region])
    await bench.search(pool, count=600)

    # The device still holds the slot valid, so the next pass repairs it again, cleanly
    label = f"second repair of slot {slot}"
    repair, records, ops, deltas = await scrub_repair(bench, slot, label)
    codes = [record.code for record in records]
    bench.expect(codes == [FaultCode.SCRUB_MISMATCH, FaultCode.SCRUB_REPAIR],
                 f"{label}: records {show(records)}, expected SCRUB_MISMATCH and SCRUB_REPAIR")
    bench.expect(repair.detail & 0x7 == RepairOutcome.INVALIDATED,
                 f"{label}: {repair}, expected outcome 1 (invalidated)")
    bench.expect([(op.op, op.performed) for op in ops] == [(TcamOp.INVALIDATE, True)],
                 f"{label}: ops at the slot {[(op.op.name, op.performed) for op in ops]}, expected one "
                 f"INVALIDATE")
    bench.check_counter_deltas(label, deltas, {Counter.UPDATE_DEVICE_ERROR: 0,
                                               Counter.SCRUB_MISMATCHES: 1, Counter.SCRUB_REPAIRS: 1},
                               quiet=QUIET)
    await bench.check_slot_clean(label, slot)
    bench.finish()


@cocotb.test()
async def test_failed_repair_inside_region(dut):
    """The same failed repair of a free slot of an enabled route region:
    every record names that region (bit 11 set), the four
    UPDATE_DEVICE_ERROR records among them, INVALIDATE_FAILED gives the
    slot and four attempts, SCRUB_REPAIR gives outcome 3, and the region is
    degraded and fail-closed with the slot counted in its USED.
    FLUSH_REGION invalidates the slot and recovers the region."""
    bench = FaultBench(dut, "test_failed_repair_inside_region", latency=9, seed=3102, budget=2_000_000)
    env = bench.env
    rules, pool = await bring_up(bench, [LOW, MIDDLE])
    top = MIDDLE.base + MIDDLE.size - 1
    slot = next(s for s in range(top, MIDDLE.base, -1) if bench.slot_owner(s) is None)
    live = len(bench.model.rules[MIDDLE.region])
    label = f"failed repair of slot {slot} in region {MIDDLE.region}"
    await corrupt_free_slot(bench, slot, ATTEMPTS)
    repair, records, ops, deltas = await scrub_repair(bench, slot, label)

    codes = [record.code for record in records]
    # The spec gives no order between INVALIDATE_FAILED and SCRUB_REPAIR
    head = [FaultCode.SCRUB_MISMATCH] + [FaultCode.UPDATE_DEVICE_ERROR] * ATTEMPTS
    tail = sorted(codes[len(head):])
    bench.expect(codes[:len(head)] == head and tail == [FaultCode.INVALIDATE_FAILED, FaultCode.SCRUB_REPAIR],
                 f"{label}: records {show(records)}, expected SCRUB_MISMATCH, {ATTEMPTS} "
                 f"UPDATE_DEVICE_ERROR, then INVALIDATE_FAILED and SCRUB_REPAIR")
    for record in [r for r in records if r.code == FaultCode.SCRUB_MISMATCH]:
        check_mismatch(bench, label, record, slot)
    updates = [r for r in records if r.code == FaultCode.UPDATE_DEVICE_ERROR]
    check_update_errors(bench, label, updates, slot, MIDDLE.region)
    for record in [r for r in records if r.code == FaultCode.INVALIDATE_FAILED]:
        bench.expect((record.region_valid, record.region, record.slot, record.detail)
                     == (True, MIDDLE.region, slot, ATTEMPTS),
                     f"{label}: {record}, expected region {MIDDLE.region}, slot {slot} and detail {ATTEMPTS}")
    bench.expect(repair.detail & 0x7 == RepairOutcome.FAILED,
                 f"{label}: {repair}, expected outcome 3 (failed)")
    unnamed = [str(r) for r in records if (r.region_valid, r.region) != (True, MIDDLE.region)]
    bench.expect(not unnamed, f"{label}: records that do not name region {MIDDLE.region}: {unnamed}")
    check_invalidates(bench, label, ops, 0)
    bench.check_counter_deltas(label, deltas, {Counter.UPDATE_DEVICE_ERROR: ATTEMPTS,
                                               Counter.SCRUB_MISMATCHES: 1, Counter.SCRUB_REPAIRS: 0},
                               quiet=QUIET)

    status = await env.region_status(MIDDLE.region)
    bench.log.info("%s: REGION_STATUS 0x%08x", label, status)
    bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == REGION_DEGRADED | REGION_FAIL_CLOSED,
                 f"{label}: REGION_STATUS 0x{status:x}, expected degraded and fail-closed")
    bench.expect(used_of(status) == live + 1, f"{label}: USED {used_of(status)}, expected {live + 1} "
                                              f"({live} rules and the slot left valid)")
    low = await env.region_status(LOW.region)
    bench.expect(low & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                 f"{label}: region {LOW.region} REGION_STATUS 0x{low:x}")
    bench.model.set_region_flags(MIDDLE.region, degraded=True, fail_closed=True)
    await bench.search(pool, count=600)

    label = f"flush of region {MIDDLE.region}"
    env.device.read_ops()
    completions = await bench.run([Descriptor.flush(MIDDLE.region)], pool=pool, label=label)
    bench.expect(completions[0].reason == Reason.OK, f"{label}: {completions[0]}")
    flushed = [op for op in env.device.read_ops() if op.index == slot and op.op == TcamOp.INVALIDATE]
    bench.expect([op.performed for op in flushed] == [True],
                 f"{label}: INVALIDATEs of slot {slot} executed {[op.performed for op in flushed]}, "
                 f"expected one")
    status = await env.region_status(MIDDLE.region)
    bench.expect(status & 0x3 == 0 and used_of(status) == 0, f"{label}: REGION_STATUS 0x{status:x}")
    await bench.check_slot_clean(label, slot)
    await bench.run([rule.insert() for rule in rules if rule.table == MIDDLE.region], pool=pool,
                    label="rules of the flushed region again")
    await bench.check_usage([LOW.region, MIDDLE.region])
    await bench.search(pool, count=600)
    bench.finish()
