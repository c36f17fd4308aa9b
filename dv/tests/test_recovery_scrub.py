# Recovery tests of the scrub: repair outcomes, degraded regions, unreadable entries

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import Csr, Descriptor, Reason, Status
from command_bench import RegionSpec, assign_probes, load_route_rules, rule_pool
from env import RamAccess
from env.fault_bench import FaultBench, clean_pool
from env.records import Counter, FaultCode, PoolEntry, RepairOutcome, ScrubCause, TcamField, TcamOp
from env.recovery import (
    REGION_DEGRADED,
    REGION_FAIL_CLOSED,
    flip_together,
    record_is,
    wait_records,
)
from test_scrub import (
    ACL,
    COMMAND_COUNTERS,
    ROUTE,
    bring_up_rules,
    follow_live_repair,
    inject,
    log_fail_closed_span,
    push_repair_versions,
    wait_passes,
    wait_scrub_before,
)

# Attempts of the retry rule of device errors
ATTEMPTS = 4


def outcome_name(value):
    try:
        return RepairOutcome(value).name
    except ValueError:
        return str(value)


async def repair_of(bench, slot, limit):
    """Wait for the SCRUB_REPAIR record of a slot; returns it or None."""
    found = await wait_records(bench, record_is(FaultCode.SCRUB_REPAIR, slot), 1, limit)
    if not found:
        bench.fail([f"no SCRUB_REPAIR record for slot {slot} within {limit} cycles"])
        return None
    bench.log.info("repair of slot %d: %s", slot, outcome_name(found[0].detail))
    return found[0]


async def recover(bench, spec, rules, pool, label):
    """FLUSH_REGION brings a degraded region back; its rules go in again."""
    completions = await bench.run([Descriptor.flush(spec.region)], label=f"{label}: flush")
    bench.expect(completions[0].reason == Reason.OK, f"{label}: flush {completions[0]}")
    status = await bench.env.region_status(spec.region)
    bench.expect(status & 0x3 == 0, f"{label}: region {spec.region} status 0x{status:x} after the flush")
    await bench.run([rule.insert() for rule in rules], label=f"{label}: rules again")
    await bench.check_device()
    await bench.search(pool, count=1500)


def live_rule(bench, rules, index=5, short=False):
    """A live rule and its slot; short picks one whose mask leaves bit 0 out."""
    live = [rule for rule in rules if bench.model.rule_by_handle(rule.handle)
            and not (short and rule.mask & 1)]
    rule = live[index % len(live)]
    return rule, bench.model.rule_by_handle(rule.handle).slot


# ----------------------------------------------------------------------------
# Rewrite retries


@cocotb.test()
async def test_repair_rewrite_retried(dut):
    """A live repair whose WRITE_DATA fails once (parity flag, op discarded)
    is retried under the retry rule and ends REWRITTEN, with the region
    neither degraded nor fail-closed afterwards and the slot clean. Every
    search of the region is checked against the repair's bus cycles: the
    rule until the reread is answered, the fail action from the first
    INVALIDATE until the last WRITE_MASK_VALID is answered, and the rule
    again once the repair's record is out."""
    bench = FaultBench(dut, "test_repair_rewrite_retried", latency=6, seed=311, budget=3_000_000)
    env = bench.env
    routes, acls, pool = await bring_up_rules(bench, searches=False)
    victim, slot = live_rule(bench, routes, short=True)
    await bench.set_scrub(True)
    await wait_scrub_before(bench, slot, distance=200)

    # A data bit that no search compares, with the parity bit, so no result changes
    await env.device.force_parity(op=TcamOp.WRITE_DATA, perform=False, count=1, index=slot)
    await flip_together(env.device, slot, TcamField.DATA, 0)
    await bench.start_searches(pool)
    repair = await follow_live_repair(bench, slot, 400_000)
    record = repair.record
    bench.log.info("repair of slot %d: %s", slot, outcome_name(record.detail))
    await ClockCycles(dut.clk, 200)
    push_repair_versions(bench, ROUTE.region, repair)
    batch = await bench.stop_searches()
    log_fail_closed_span(bench, "searches during the repair", repair, batch, ROUTE.region)
    bench.fail(bench.checker.check())
    every = repair.ops + bench.take_ops()
    bench.log.info("device ops in the repair: %s", [(op.op.name, op.index, op.performed) for op in every
                                                    if op.op != TcamOp.READ or op.index == slot][:40])
    ops = [op for op in every if op.index == slot and op.op != TcamOp.READ]
    writes = [op for op in ops if op.op == TcamOp.WRITE_DATA]
    bench.log.info("repair ops at slot %d: %s", slot, [(op.op.name, op.performed) for op in ops])
    bench.expect(record is not None and record.detail == RepairOutcome.REWRITTEN,
                 f"repair record {record}, expected outcome REWRITTEN after a retry")
    bench.expect(len(writes) == 2 and not writes[0].performed and writes[1].performed,
                 f"WRITE_DATA at slot {slot}: {[(op.cycle, op.performed) for op in writes]}, "
                 "expected a failed one and its retry")
    status = await env.region_status(ROUTE.region)
    bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                 f"region {ROUTE.region} status 0x{status:x} after a repair that a retry finished")
    bench.expect(not env.device.pending(), "the armed WRITE_DATA fault never fired")
    await env.device.clear_faults()
    await bench.check_slot_clean("after the retried repair", slot)
    await bench.pull_records()
    await bench.search(pool, count=1500)
    await bench.read_all()
    bench.finish()


@cocotb.test()
async def test_repair_rewrite_fails_every_retry(dut):
    """A live repair whose WRITE_DATA fails on every attempt of the retry
    rule ends FAILED with the region degraded and fail-closed, so its
    searches answer the fail action and its commands are refused until
    FLUSH_REGION."""
    bench = FaultBench(dut, "test_repair_rewrite_fails_every_retry", latency=6, seed=312,
                       budget=3_000_000)
    env = bench.env
    routes, acls, pool = await bring_up_rules(bench, searches=False)
    victim, slot = live_rule(bench, routes, 9)
    await bench.set_scrub(True)
    await wait_scrub_before(bench, slot, distance=200)

    await env.device.force_parity(op=TcamOp.WRITE_DATA, perform=False, count=ATTEMPTS, index=slot)
    await inject(bench, dict(slot=slot, live=True, field=TcamField.MASK, bit=7, silent=False))
    record = await repair_of(bench, slot, 300_000)
    await ClockCycles(dut.clk, 400)
    ops = [op for op in bench.take_ops() if op.index == slot and op.op != TcamOp.READ]
    writes = [op for op in ops if op.op == TcamOp.WRITE_DATA]
    bench.log.info("repair ops at slot %d: %s", slot, [(op.op.name, op.performed) for op in ops])
    bench.expect(record is not None and record.detail == RepairOutcome.FAILED,
                 f"repair record {record}, expected outcome FAILED")
    bench.expect(len(writes) == ATTEMPTS, f"{len(writes)} WRITE_DATA attempts at slot {slot}, "
                 f"expected {ATTEMPTS}")
    pending = env.device.pending()
    bench.expect(not pending, f"armed WRITE_DATA faults left unfired (0x{pending:x})")
    await env.device.clear_faults()
    status = await env.region_status(ROUTE.region)
    bench.expect(status & 0x3 == 0x3, f"region status 0x{status:x}, expected degraded and fail-closed")
    bench.model.set_region_flags(ROUTE.region, start=writes[0].cycle if writes else None,
                                 degraded=bool(status & 1), fail_closed=bool(status & 2))
    await bench.search(pool, count=800)
    await bench.run([victim.delete()], label="delete refused in the degraded region")
    await recover(bench, ROUTE, routes, pool, "failed rewrite")
    bench.finish()


# ----------------------------------------------------------------------------
# Outcomes FAILED and SKIPPED


@cocotb.test()
async def test_repair_outcome_failed(dut):
    """A free ACL slot that reads valid is repaired by INVALIDATE, which fails
    on every attempt: the repair ends FAILED, INVALIDATE_FAILED is queued and
    the region is degraded and fail-closed until FLUSH_REGION."""
    bench = FaultBench(dut, "test_repair_outcome_failed", latency=5, seed=313, budget=3_000_000)
    env = bench.env
    routes, acls, pool = await bring_up_rules(bench, searches=False)
    slot = next(s for s in range(ACL.base + ACL.size - 1, ACL.base, -1) if bench.slot_owner(s) is None)
    await bench.set_scrub(True)
    await wait_scrub_before(bench, slot, distance=200)
    before = await bench.counters()
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=ATTEMPTS, index=slot)
    await inject(bench, dict(slot=slot, live=False, field=TcamField.VALID, bit=0, silent=False))
    record = await repair_of(bench, slot, 300_000)
    await ClockCycles(dut.clk, 400)
    await bench.pull_records()
    records = bench.take_records()
    bench.expect(record is not None and record.detail == RepairOutcome.FAILED,
                 f"repair record {record}, expected outcome FAILED")
    bench.expect(any(r.code == FaultCode.INVALIDATE_FAILED for r in records),
                 f"no INVALIDATE_FAILED record: {[str(r) for r in records]}")
    invalidates = [op for op in bench.take_ops() if op.index == slot and op.op == TcamOp.INVALIDATE]
    bench.expect(len(invalidates) == ATTEMPTS, f"{len(invalidates)} INVALIDATEs of slot {slot}")
    deltas = bench.deltas(before, await bench.counters())
    bench.expect(deltas[Counter.SCRUB_REPAIRS] == 0,
                 f"SCRUB_REPAIRS moved by {deltas[Counter.SCRUB_REPAIRS]} for a failed repair")
    status = await env.region_status(ACL.region)
    bench.expect(status & 0x3 == 0x3, f"ACL region status 0x{status:x}, expected degraded and fail-closed")
    bench.model.set_region_flags(ACL.region, start=invalidates[0].cycle if invalidates else None,
                                 degraded=bool(status & 1), fail_closed=bool(status & 2))
    await bench.search(pool, count=800)
    await bench.set_scrub(False)
    await recover(bench, ACL, acls, pool, "failed repair")
    bench.finish()


SMALL = RegionSpec(2, base=0, size=64, key_width=32, default_action=0xD0000002, fail_action=0xF0000002)
LARGE = RegionSpec(3, base=1024, size=2048, key_width=32, default_action=0xD0000003,
                   fail_action=0xF0000003)


@cocotb.test()
async def test_repair_outcome_skipped(dut):
    """A live slot's mismatch is found while a long FLUSH_REGION of another
    region runs, so its repair waits for the command to end. Before it ends,
    a search meets an uncorrectable action word of the slot's region, which
    degrades it. The repair then finds the region degraded and ends SKIPPED,
    leaving the slot as it is, until the region's own flush."""
    bench = FaultBench(dut, "test_repair_outcome_skipped", latency=8, seed=314, budget=4_000_000)
    env = bench.env
    rng = bench.rng
    rules = [rule for rule in load_route_rules("route_ipv4_nested.txt", SMALL.region, 32)
             if rule.length < 32][:24]
    assign_probes(rules, rng, 32)
    pool = clean_pool(rule_pool(rules, 32, rng, extra_tables=()))
    await bench.bring_up([SMALL, LARGE], pool=pool)
    await bench.run([rule.insert() for rule in rules], label="rules")
    live = sorted((bench.model.rule_by_handle(rule.handle).slot, rule) for rule in rules)
    slot, target = live[0][0], live[0][1]
    spoiled_slot, spoiled = live[-1][0], live[-1][1]
    spoiled_keys = [entry for entry in pool
                    if any(option.slot == spoiled_slot
                           for option in bench.model.expect_lookup(entry.table, entry.key))]
    others = [entry for entry in pool if entry not in spoiled_keys]
    bench.log.info("slot %d to be corrupted, action of slot %d to be spoiled", slot, spoiled_slot)
    await bench.pull_records()
    bench.take_records()

    # Searches slow the scrub to about 128 cycles a slot; it starts just before the wrap
    await bench.start_searches(others)
    await bench.set_scrub(True)
    await wait_scrub_before(bench, slot, distance=48, limit=900_000)
    flush = Descriptor.flush(LARGE.region)
    indices = bench.next_indices(1)
    submit_cycle = env.cycle
    await env.submit([flush])
    await bench.wait_op(lambda op: op.op == TcamOp.INVALIDATE and op.index >= LARGE.base, 20_000,
                        what="the flush's first INVALIDATE")
    flush_started = env.cycle

    # A data bit that no search compares, with the parity bit, so no result changes
    await inject(bench, dict(slot=slot, live=True, field=TcamField.DATA, bit=0, silent=True))
    await bench.wait_op(lambda op: op.op == TcamOp.READ and op.index == slot, 100_000,
                        what=f"the scrub READ of slot {slot}")
    bench.log.info("slot %d read by the scrub %d cycles into the flush", slot, env.cycle - flush_started)
    await bench.stop_searches()
    await bench.ram_double(RamAccess.ACTION, spoiled_slot)
    await env.lookups.load_pool(spoiled_keys[:1])
    batch = await env.lookups.run(count=1)
    results = [result for _, result in batch.pairs()]
    bench.expect(len(results) == 1 and results[0].status == Status.ECC
                 and results[0].action == SMALL.fail_action,
                 f"search of the spoiled action: {results}")
    status = await env.region_status(SMALL.region)
    bench.expect(status & REGION_DEGRADED, f"region {SMALL.region} status 0x{status:x} after an ECC result")
    bench.model.set_region_flags(SMALL.region, start=env.cycle - 200, end=env.cycle, degraded=True)
    await bench.start_searches(others)

    # The flush ends, then the repair finds the region degraded
    completions = await env.collect(1)
    flush_done = env.cycle
    record = await repair_of(bench, slot, 200_000)
    await bench.stop_searches()
    bench.check_completions([flush], indices, completions, submit_cycle, flush_done)
    bench.fail(bench.checker.check())
    bench.expect(completions[0].reason == Reason.OK, f"flush of region {LARGE.region}: {completions[0]}")
    bench.expect(record is not None and record.detail == RepairOutcome.SKIPPED,
                 f"repair record {record}, expected outcome SKIPPED")
    entry = await env.device.peek(slot)
    bench.expect(entry.data & 1, f"slot {slot} was rewritten in a degraded region")
    mismatches = [r for r in bench.records if r.code == FaultCode.SCRUB_MISMATCH and r.slot == slot]
    bench.expect(mismatches, f"no SCRUB_MISMATCH for slot {slot}")
    await bench.set_scrub(False)
    await recover(bench, SMALL, rules, pool, "skipped repair")
    bench.finish()


# ----------------------------------------------------------------------------
# Outcome AGREED


@cocotb.test()
async def test_repair_outcome_agreed(dut):
    """A live route slot gets a flipped data bit under a zero mask bit, with
    its parity bit in the same cycle, and is put back the same way as soon as
    the scrub's second READ of it is on the TCAM bus, before the repair reads
    it again. The scrub reports the data cause, the repair finds the slot
    agreeing and ends AGREED with nothing written, SCRUB_REPAIRS stays, and
    every search of both regions, the slot's own keys included, answers the
    model's rule, so the region never fails closed."""
    bench = FaultBench(dut, "test_repair_outcome_agreed", latency=8, seed=317, budget=3_000_000)
    env = bench.env
    routes, acls, pool = await bring_up_rules(bench, searches=False)
    victim, slot = live_rule(bench, routes, 7, short=True)
    own_keys = [entry for entry in pool
                if any(option.slot == slot for option in bench.model.expect_lookup(entry.table, entry.key))]
    bench.expect(bool(own_keys), f"no search of the pool hits slot {slot}")
    await bench.set_scrub(True)
    await wait_scrub_before(bench, slot, distance=100)
    before = await bench.counters()

    # Corrupt the slot, then wait for both scrub READs of it
    await flip_together(env.device, slot, TcamField.DATA, 0)
    corrupted = env.cycle
    # Weight the slot's own keys, so that many searches meet it during the repair
    await bench.start_searches(pool + own_keys * 64)
    scrub_reads = []
    while len(scrub_reads) < 2:
        op = await bench.wait_op(lambda op: op.index == slot and op.op == TcamOp.READ, 200_000,
                                 what=f"a scrub READ of slot {slot}")
        scrub_reads.append(op.cycle)

    # Put it back before the repair's own READ
    await flip_together(env.device, slot, TcamField.DATA, 0)
    restored = env.cycle
    bench.log.info("slot %d corrupted at %d, scrub READs at %s, put back by %d", slot, corrupted,
                   scrub_reads, restored)
    record = await repair_of(bench, slot, 100_000)
    await ClockCycles(dut.clk, 200)
    batch = await bench.stop_searches()
    bench.fail(bench.checker.check())

    # The repair read the slot only after it was put back, and wrote nothing
    ops = [op for op in bench.take_ops() if op.index == slot]
    reads = [op.cycle for op in ops if op.op == TcamOp.READ]
    writes = [(op.cycle, op.op.name) for op in ops if op.op != TcamOp.READ]
    bench.log.info("READs of slot %d at %s", slot, reads)
    if len(reads) < 3 or reads[2] <= restored:
        bench.fail([f"the case was not reached: READs of slot {slot} at {reads}, put back by {restored}"])
    bench.expect(not writes, f"ops written to an agreeing slot {slot}: {writes}")
    bench.expect(record is not None and record.detail == RepairOutcome.AGREED,
                 f"repair record {record}, expected outcome AGREED")

    # One mismatch with the data cause, one AGREED repair, nothing else
    await bench.pull_records()
    records = [(r.code, r.slot, r.detail) for r in bench.take_records()]
    expected = [(FaultCode.SCRUB_MISMATCH, slot, ScrubCause.DATA),
                (FaultCode.SCRUB_REPAIR, slot, RepairOutcome.AGREED)]
    bench.expect(records == expected, f"fault records {records}, expected {expected}")
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas("agreed repair", deltas,
                               {Counter.SCRUB_MISMATCHES: 1, Counter.SCRUB_REPAIRS: 0,
                                Counter.FAIL_CLOSED_RESULTS: 0},
                               quiet=COMMAND_COUNTERS)
    own = [request.cycle for request, _ in batch.pairs()
           if request.entry in own_keys and scrub_reads[0] <= request.cycle]
    closed = [request.cycle for request, result in batch.pairs() if result.status == Status.FAIL_CLOSED]
    bench.expect(bool(own), f"no search of slot {slot} after its first scrub READ")
    bench.expect(not closed, f"searches failed closed at {closed[:8]} with no repair writing")
    status = await env.region_status(ROUTE.region)
    bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                 f"region {ROUTE.region} status 0x{status:x} after an agreeing repair")
    await bench.check_slot_clean("after the agreeing repair", slot)
    bench.log.info("%d searches checked, %d of slot %d after its first scrub READ", len(batch.pairs()),
                   len(own), slot)
    bench.finish()


# ----------------------------------------------------------------------------
# Degraded regions and unreadable entries


@cocotb.test()
async def test_degraded_mismatch_reported_once(dut):
    """Eight corrupted slots, live and free, in an ACL region degraded by a
    DELETE whose INVALIDATE failed on every attempt. Over five scrub passes
    with nobody reading the fault queue, each slot is reported exactly once
    and never rewritten, SCRUB_MISMATCHES counts every comparison, and a
    KEY_PARITY record of the lookup unit queued after the passes still gets
    in, with FAULT_OVERFLOW at zero."""
    bench = FaultBench(dut, "test_degraded_mismatch_reported_once", latency=4, seed=315,
                       budget=4_000_000)
    env = bench.env
    routes, acls, pool = await bring_up_rules(bench, searches=False)
    victim, _ = live_rule(bench, acls, 3)
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=ATTEMPTS)
    await bench.run_faulty([victim.delete()], device_fault=True, failing_invalidate=True,
                           label="DELETE whose INVALIDATE fails every attempt")
    status = await env.region_status(ACL.region)
    bench.expect(status & 0x3 == 0x3, f"ACL region status 0x{status:x} after the failed DELETE")

    live = [slot for slot in bench.live_slots() if ACL.base <= slot < ACL.base + ACL.size]
    free = [slot for slot in range(ACL.base, ACL.base + ACL.size) if bench.slot_owner(slot) is None]
    slots = bench.rng.sample(live, 4) + bench.rng.sample(free, 4)
    for number, slot in enumerate(slots):
        field = TcamField.VALID if slot in free else (TcamField.DATA, TcamField.MASK)[number % 2]
        await env.device.flip(slot, field, 3 + number)
    await ClockCycles(dut.clk, 50)
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    await bench.pull_records()
    bench.take_records()
    before = await bench.counters()

    # Passes with the fault queue left alone
    await bench.set_scrub(True)
    passes = await wait_passes(bench, 5, 2_000_000)
    deltas = bench.deltas(before, await bench.counters())
    await env.lookups.load_pool([PoolEntry(0x0A000001, ROUTE.region, True)])
    await env.lookups.run(count=1)
    await ClockCycles(dut.clk, 50)
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
    await bench.set_scrub(False)
    await bench.pull_records()
    records = bench.take_records()
    bench.log.info("%d passes ending at %s, %d records, FAULT_OVERFLOW %d, SCRUB_MISMATCHES +%d",
                   len(passes), passes, len(records), overflow, deltas[Counter.SCRUB_MISMATCHES])
    for slot in slots:
        reported = [r for r in records if r.code == FaultCode.SCRUB_MISMATCH and r.slot == slot]
        bench.expect(len(reported) == 1, f"slot {slot}: {len(reported)} SCRUB_MISMATCH records in 5 passes")
    repairs = [str(r) for r in records if r.code == FaultCode.SCRUB_REPAIR]
    bench.expect(not repairs, f"repairs in a degraded region: {repairs}")
    bench.expect(any(r.code == FaultCode.KEY_PARITY for r in records),
                 f"the KEY_PARITY record did not get into the queue: {[str(r) for r in records[-4:]]}")
    bench.expect(overflow == 0, f"FAULT_OVERFLOW {overflow}")
    low = len(slots) * (len(passes) - 1)
    high = len(slots) * (len(passes) + 1)
    bench.expect(low <= deltas[Counter.SCRUB_MISMATCHES] <= high,
                 f"SCRUB_MISMATCHES +{deltas[Counter.SCRUB_MISMATCHES]}, expected {low} to {high}")
    for slot in slots:
        entry = await env.device.peek(slot)
        bench.expect(not entry.parity_ok, f"slot {slot} was rewritten in a degraded region")
    await recover(bench, ACL, acls, pool, "degraded region")
    bench.finish()


@cocotb.test()
async def test_scrub_unreadable_shadow(dut):
    """Uncorrectable shadow entries of a live and a free route slot: the scrub
    cannot compare them and reports each with SCRUB_UNREADABLE, not with a
    mismatch. The repair it is handed finishes SKIPPED. The region is degraded (ECC_SHADOW) and a flush
    recovers it."""
    bench = FaultBench(dut, "test_scrub_unreadable_shadow", latency=5, seed=316, budget=3_000_000)
    env = bench.env
    routes, acls, pool = await bring_up_rules(bench, searches=False)
    _, live_slot = live_rule(bench, routes, 11)
    free_slot = next(s for s in range(ROUTE.base + 700, ROUTE.base + ROUTE.size)
                     if bench.slot_owner(s) is None)
    for slot in (live_slot, free_slot):
        await bench.ram_double(RamAccess.SHADOW, slot)
    await bench.set_scrub(True)
    await wait_passes(bench, 2, 1_000_000)
    await bench.set_scrub(False)
    await ClockCycles(dut.clk, 200)
    await bench.pull_records()
    records = bench.take_records()
    bench.log.info("records: %s", [str(r) for r in records[:12]])
    for slot in (live_slot, free_slot):
        unreadable = [r for r in records if r.code == FaultCode.SCRUB_UNREADABLE and r.slot == slot]
        bench.expect(unreadable, f"slot {slot}: no SCRUB_UNREADABLE record")
        bench.expect(all(r.region == ROUTE.region for r in unreadable if r.region_valid),
                     f"slot {slot}: SCRUB_UNREADABLE records {[str(r) for r in unreadable]}")
        # The repair that follows reads the entry again and must give up on it
        other = [str(r) for r in records if r.slot == slot and (
            r.code == FaultCode.SCRUB_MISMATCH
            or (r.code == FaultCode.SCRUB_REPAIR and r.detail != RepairOutcome.SKIPPED))]
        bench.expect(not other, f"slot {slot}: compared although unreadable: {other}")
    bench.expect(any(r.code == FaultCode.ECC_SHADOW for r in records), "no ECC_SHADOW record")
    status = await env.region_status(ROUTE.region)
    bench.expect(status & REGION_DEGRADED, f"route region status 0x{status:x}, expected degraded")
    bench.model.set_region_flags(ROUTE.region, degraded=bool(status & 1), fail_closed=bool(status & 2))
    await recover(bench, ROUTE, routes, pool, "unreadable shadow")
    bench.finish()


# ----------------------------------------------------------------------------
# Full fault queue

QUEUE_DEPTH = 32

# Slots between two corrupted slots, so that each repair ends before the
# scrub reaches the next one and the records come in slot order
SPACING = 64


def plan_slots(bench, first, count, taken):
    """count free slots from `first` on in scrub order, SPACING apart, then
    the next live slot; none of them in `taken`."""
    live = set(bench.live_slots())
    free = []
    position = first
    while len(free) < count:
        slot = position % 4096
        if slot not in live and slot not in taken:
            free.append(slot)
            position += SPACING
        else:
            position += 1
    position += SPACING
    while position % 4096 not in live or position % 4096 in taken:
        position += 1
    return free, position % 4096


async def fill_and_repair(bench, label, lookups, taken):
    """With nobody popping, `lookups` KEY_PARITY results and free slots with
    a flipped parity bit (a mismatch and an INVALIDATED repair each) fill the
    fault queue to QUEUE_DEPTH - lookups % 2 records, and a live slot
    corrupted the same way is found after them. Pop the queue and check
    every record in order, FAULT_OVERFLOW, the counters and the slots."""
    env = bench.env
    pairs = (QUEUE_DEPTH - lookups) // 2
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    count = await env.csr_read(Csr.FAULT_COUNT)
    bench.expect(count == 0, f"{label}: FAULT_COUNT {count} before the case")
    bench.take_ops()
    op = await bench.wait_op(lambda op: op.op == TcamOp.READ, 20_000, what="a scrub READ")
    free, victim = plan_slots(bench, op.index + 400, pairs, taken)
    taken.update(free + [victim])
    before = await bench.counters()

    # Fill the queue ahead of the scrub
    for _ in range(lookups):
        await env.lookups.load_pool([PoolEntry(0x0A000001, ROUTE.region, True)])
        batch = await env.lookups.run(count=1)
        bench.expect([result.status for _, result in batch.pairs()] == [Status.KEY_PARITY],
                     f"{label}: bad-parity lookup {batch.pairs()}")
    for slot in free + [victim]:
        await env.device.flip(slot, TcamField.PARITY)
    injected = env.cycle
    bench.log.info("%s: %d KEY_PARITY results, parity flipped in free slots %s and live slot %d by "
                   "cycle %d", label, lookups, free, victim, injected)

    # Wait for the live slot's repair without popping
    await bench.wait_op(lambda op: op.index == victim and op.op == TcamOp.WRITE_MASK_VALID, 100_000,
                        what=f"the rewrite of slot {victim}")
    start = env.cycle
    while (await env.read_counter(Counter.SCRUB_REPAIRS) - before[Counter.SCRUB_REPAIRS]) & 0xFFFFFFFF \
            < pairs + 1:
        if env.cycle - start > 4_000:
            raise AssertionError(f"{label}: SCRUB_REPAIRS did not reach +{pairs + 1}")
    await ClockCycles(bench.dut.clk, 300)
    ops = bench.take_ops()

    # The case is reached only if every slot was read after its corruption, and
    # the queue was full or one short when the scrub read the live slot
    reads = {slot: [op.cycle for op in ops if op.index == slot and op.op == TcamOp.READ]
             for slot in free + [victim]}
    late = [slot for slot, cycles in reads.items() if not cycles or cycles[0] <= injected]
    invalidates = [next((op.cycle for op in ops if op.index == slot and op.op == TcamOp.INVALIDATE), None)
                   for slot in free]
    order_ok = all(done is not None and done + env.latency < reads[after][0]
                   for done, after in zip(invalidates, free[1:] + [victim]))
    if late or not order_ok:
        bench.fail([f"{label}: the case was not reached: slots {late} read before their corruption, "
                    f"INVALIDATEs at {invalidates}, first READs at "
                    f"{[reads[slot][:1] for slot in free + [victim]]}"])

    # Pop every record and compare in order
    count = await env.csr_read(Csr.FAULT_COUNT)
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
    records = await env.drain_faults(limit=QUEUE_DEPTH + 8)
    seen = [(r.code, r.slot, r.detail) for r in records]
    expected = []
    for slot in free:
        expected += [(FaultCode.SCRUB_MISMATCH, slot, ScrubCause.PARITY),
                     (FaultCode.SCRUB_REPAIR, slot, RepairOutcome.INVALIDATED)]
    expected += [(FaultCode.SCRUB_MISMATCH, victim, ScrubCause.PARITY),
                 (FaultCode.SCRUB_REPAIR, victim, RepairOutcome.REWRITTEN)]
    dropped = len(expected) + lookups - QUEUE_DEPTH
    expected = expected[:QUEUE_DEPTH - lookups]
    parity = records[:lookups]
    bench.expect(all(r.code == FaultCode.KEY_PARITY for r in parity) and len(parity) == lookups,
                 f"{label}: first records {[str(r) for r in parity]}, expected {lookups} KEY_PARITY")
    bench.expect(seen[lookups:] == expected,
                 f"{label}: records after the KEY_PARITY ones {seen[lookups:]}, expected {expected}")
    bench.expect(count == QUEUE_DEPTH, f"{label}: FAULT_COUNT {count}, expected {QUEUE_DEPTH}")
    bench.expect(overflow == dropped, f"{label}: FAULT_OVERFLOW {overflow}, expected {dropped}")

    # Nothing held back shows up once there is room
    await ClockCycles(bench.dut.clk, 500)
    late_count = await env.csr_read(Csr.FAULT_COUNT)
    late_records = [str(r) for r in await env.drain_faults(limit=QUEUE_DEPTH + 8)]
    bench.expect(late_count == 0, f"{label}: {late_count} records after the queue was emptied: {late_records}")
    overflow_after = await env.csr_read(Csr.FAULT_OVERFLOW)
    bench.expect(overflow_after == dropped, f"{label}: FAULT_OVERFLOW {overflow_after} after the pops")
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas(label, deltas, {Counter.SCRUB_MISMATCHES: pairs + 1,
                                               Counter.SCRUB_REPAIRS: pairs + 1,
                                               Counter.KEY_PARITY: lookups},
                               quiet=COMMAND_COUNTERS)
    for slot in free + [victim]:
        await bench.check_slot_clean(label, slot)
    bench.log.info("%s: %d records popped in order, %d dropped, FAULT_OVERFLOW %d", label, len(records),
                   dropped, overflow)


@cocotb.test()
async def test_repair_with_fault_queue_full(dut):
    """The host does not pop while free slots with a flipped parity bit fill
    the 32-record fault queue with their mismatch and INVALIDATED repair
    records, and then a live slot is found and rewritten. Once with
    the queue full when the live slot is read (its mismatch and repair
    records dropped), once with one place left, taken by its mismatch. The
    records are then popped and each is compared in order, with
    FAULT_OVERFLOW counting exactly the dropped ones and no record showing up
    after the queue is empty."""
    bench = FaultBench(dut, "test_repair_with_fault_queue_full", latency=5, seed=318, budget=3_000_000)
    await bring_up_rules(bench, searches=False)
    await bench.set_scrub(True)
    taken = set()
    await fill_and_repair(bench, "queue full", 0, taken)
    await fill_and_repair(bench, "one place left", 1, taken)
    await bench.check_device()
    await bench.check_device_parity()
    bench.finish()
