# Scrub tests: device readback, repair and the ECC walk

from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import Csr, Descriptor, Reason, prefix_key_mask
from command_bench import RegionSpec, RuleSpec, assign_probes, load_acl_rules, load_route_rules, rule_pool
from env.fault_bench import FaultBench, clean_pool, REGION_DEGRADED, REGION_FAIL_CLOSED, corruption_causes
from env.records import (
    Counter,
    FaultCode,
    PoolEntry,
    RepairOutcome,
    Status,
    TcamField,
    TcamOp,
)
from env import RamAccess

ROUTE = RegionSpec(0, base=0, size=1024, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
ACL = RegionSpec(1, base=1024, size=512, key_width=104, acl=True, default_action=0xD0000001,
                 fail_action=0xF0000001)

# A pass reads 8,192 words; the target is 10 ms at 64 MHz
PASS_TARGET_CYCLES = 640_000
CLOCK_HZ = 64_000_000
UPDATE_RATE_TARGET = 250_000

# Slack on a repair after its detection, and on polling, in cycles
REPAIR_SLACK = 4_000

# Counters that no scrub case may move
COMMAND_COUNTERS = (Counter.COMMANDS_OK, Counter.COMMANDS_REJECTED, Counter.COMMANDS_FAILED,
                    Counter.UPDATE_DEVICE_ERROR, Counter.MISSING_RSP, Counter.EXTRA_RSP,
                    Counter.WRONG_TAG, Counter.ECC_UNCORRECTABLE)


def route_rules(rng):
    return assign_probes(load_route_rules("route_ipv4_nested.txt", ROUTE.region, 32), rng, 32)


def acl_rules_ordered(rng):
    """The ACL rule set in priority order, so no insert needs a move."""
    rules = assign_probes(load_acl_rules("acl_rules.txt", ACL.region), rng, 104)
    return sorted(rules, key=lambda rule: rule.priority)


async def bring_up_rules(bench, with_acl=True, searches=True):
    rng = bench.rng
    routes = route_rules(rng)
    acls = acl_rules_ordered(rng) if with_acl else []
    pool = clean_pool(rule_pool(routes + acls, 32, rng))
    regions = [ROUTE, ACL] if with_acl else [ROUTE]
    await bench.bring_up(regions, pool=pool)
    await bench.enable_interrupts()
    await bench.run([rule.insert() for rule in routes + acls], pool=pool if searches else None,
                    label="rules")
    live = bench.live_slots()
    bench.log.info("%d rules live", len(live))
    await bench.pull_records()
    bench.take_records()
    return routes, acls, pool


async def wait_passes(bench, count, limit, poll=1024):
    """Wait for `count` more SCRUB_PASSES; return the cycle each was first seen."""
    env = bench.env
    start = env.cycle
    seen = []
    last = await env.read_counter(Counter.SCRUB_PASSES)
    while len(seen) < count:
        await ClockCycles(bench.dut.clk, poll)
        value = await env.read_counter(Counter.SCRUB_PASSES)
        for _ in range((value - last) & 0xFFFFFFFF):
            seen.append(env.cycle)
        last = value
        if env.cycle - start > limit:
            raise AssertionError(f"{len(seen)} of {count} scrub passes within {limit} cycles")
    return seen


def pick_corruptions(bench, count, live_share=0.5, silent_share=0.25, fields=None):
    """Distinct slots with one corruption each, half in live slots."""
    rng = bench.rng
    live = bench.live_slots()
    taken = set()
    picks = []
    fields = fields or (TcamField.DATA, TcamField.MASK, TcamField.VALID, TcamField.PARITY)
    while len(picks) < count:
        is_live = rng.random() < live_share and len(taken & set(live)) < len(live)
        slot = rng.choice(live) if is_live else rng.randrange(4096)
        if slot in taken or (not is_live and slot in live):
            continue
        taken.add(slot)
        field = rng.choice(fields)
        bit = rng.randrange(144)
        silent = is_live and field in (TcamField.DATA, TcamField.MASK) and rng.random() < silent_share
        picks.append(dict(slot=slot, live=is_live, field=field, bit=bit, silent=silent))
    return picks


async def inject(bench, pick):
    device = bench.env.device
    await device.flip(pick["slot"], pick["field"], pick["bit"])
    if pick["silent"]:
        await device.flip(pick["slot"], TcamField.PARITY)
    pick["cycle"] = bench.env.cycle
    bench.log.info("corrupted slot %d (%s) %s bit %d%s at cycle %d", pick["slot"],
                   "live" if pick["live"] else "free", pick["field"].name, pick["bit"],
                   ", parity flipped too" if pick["silent"] else "", pick["cycle"])


async def wait_scrub_before(bench, slot, distance=300, limit=400_000):
    """Wait until the scrub's READs are about `distance` slots before `slot`,
    seen in the device op log. Run it with searches off, so that the scrub
    moves fast; once searches run on every cycle it takes about 128 cycles a
    slot, so the slot is compared a while after the caller starts them."""
    target = (slot - distance) % 4096
    now = bench.env.cycle

    # Skip READs logged before the call, which may come from an earlier test
    op = await bench.wait_op(lambda op: op.op == TcamOp.READ and op.cycle >= now
                             and (op.index - target) % 4096 < 64, limit,
                             what=f"a scrub READ near slot {target}")
    bench.take_ops()
    bench.log.info("scrub reading slot %d at cycle %d, %d before slot %d", op.index, op.cycle,
                   (slot - op.index) % 4096, slot)


async def wait_repairs(bench, picks, limit):
    """Poll the fault queue until every picked slot has a SCRUB_REPAIR record;
    record when each was seen."""
    env = bench.env
    start = env.cycle
    waiting = {pick["slot"]: pick for pick in picks}
    while waiting:
        for record in await bench.pull_records():
            if record.code == FaultCode.SCRUB_REPAIR and record.slot in waiting:
                waiting.pop(record.slot)["repaired"] = env.cycle
        if env.cycle - start > limit:
            bench.fail([f"no SCRUB_REPAIR within {limit} cycles for slots {sorted(waiting)}"])
            return False
        if waiting:
            await ClockCycles(bench.dut.clk, 256)
    return True


def check_scrub_records(bench, label, picks, records):
    """One SCRUB_MISMATCH with the right cause bits and one SCRUB_REPAIR with
    the right outcome per corrupted slot, and nothing else."""
    slots = {pick["slot"] for pick in picks}
    for pick in picks:
        slot = pick["slot"]
        where = f"{label}: slot {slot} {pick['field'].name}{' silent' if pick['silent'] else ''}"
        mismatches = [r for r in records if r.code == FaultCode.SCRUB_MISMATCH and r.slot == slot]
        repairs = [r for r in records if r.code == FaultCode.SCRUB_REPAIR and r.slot == slot]
        required, optional = corruption_causes(pick["live"], pick["field"], pick["silent"])
        bench.expect(len(mismatches) == 1, f"{where}: {len(mismatches)} SCRUB_MISMATCH records")
        for record in mismatches[:1]:
            cause = record.detail
            bench.expect(cause & required == required and cause & ~(required | optional) == 0,
                         f"{where}: cause bits 0x{cause:x}, expected 0x{int(required):x} "
                         f"(may add 0x{int(optional):x})")
        outcome = RepairOutcome.REWRITTEN if pick["live"] else RepairOutcome.INVALIDATED
        bench.expect(len(repairs) == 1 and repairs[0].detail == outcome,
                     f"{where}: repair records {[str(r) for r in repairs]}, expected outcome "
                     f"{outcome.name}")
    others = [str(r) for r in records
              if r.code not in (FaultCode.SCRUB_MISMATCH, FaultCode.SCRUB_REPAIR) or r.slot not in slots]
    bench.expect(not others, f"{label}: other fault records {others}")


def repair_windows(ops):
    """Live repairs seen in the device op log: (slot, INVALIDATE cycle,
    WRITE_MASK_VALID cycle) for each INVALIDATE followed by a rewrite."""
    windows = []
    for position, op in enumerate(ops):
        if op.op != TcamOp.INVALIDATE or not op.performed:
            continue
        later = [o for o in ops[position + 1:] if o.index == op.index]
        rewrite = next((o for o in later if o.op == TcamOp.WRITE_MASK_VALID and o.performed), None)
        if rewrite and any(o.op == TcamOp.WRITE_DATA for o in later if o.cycle < rewrite.cycle):
            windows.append((op.index, op.cycle, rewrite.cycle))
    return windows


@dataclass
class LiveRepair:
    """Bus cycles of one live repair, from the device op log, and the cycle
    its SCRUB_REPAIR record was popped."""

    slot: int
    reread: int
    invalidate: int
    rewrite: int
    finished: int
    record: object
    ops: list


async def follow_live_repair(bench, slot, limit):
    """Wait for the WRITE_MASK_VALID of a live repair of `slot`, then pop the
    fault queue back to back until its SCRUB_REPAIR record shows. Records
    popped on the way stay in bench.records. Returns a LiveRepair, whose ops
    are every device op read on the way."""
    env = bench.env
    start = env.cycle

    # Poll coarsely until the slot shows on the bus, then on every cycle
    def rewrite(op):
        return op.index == slot and op.op == TcamOp.WRITE_MASK_VALID and op.performed

    first = len(bench.op_log)
    while not any(op.index == slot for op in bench.op_log[first:]):
        bench.op_log.extend(env.device.read_ops())
        if env.cycle - start > limit:
            raise AssertionError(f"no device op at slot {slot} within {limit} cycles")
        await ClockCycles(bench.dut.clk, 32)
    if not any(rewrite(op) for op in bench.op_log[first:]):
        await bench.wait_op(rewrite, limit, what=f"the repair's WRITE_MASK_VALID of slot {slot}")

    # Pop until the record shows, so its cycle bounds the end of the repair
    start = env.cycle
    record = None
    while record is None:
        for new in await bench.pull_records():
            if new.code == FaultCode.SCRUB_REPAIR and new.slot == slot:
                record = new
        if record is None and env.cycle - start > REPAIR_SLACK:
            raise AssertionError(f"no SCRUB_REPAIR record for slot {slot} within {REPAIR_SLACK} cycles "
                                 "of its WRITE_MASK_VALID")
    finished = env.cycle
    ops = bench.take_ops()
    at_slot = [op for op in ops[first:] if op.index == slot and op.cycle < finished]
    invalidates = [op for op in at_slot if op.op == TcamOp.INVALIDATE]
    reads = [op for op in at_slot if op.op == TcamOp.READ and invalidates and op.cycle < invalidates[0].cycle]
    rewrites = [op for op in at_slot if op.op == TcamOp.WRITE_MASK_VALID and op.performed]
    if not invalidates or not reads or not rewrites:
        raise AssertionError(f"repair of slot {slot}: ops {[(op.cycle, op.op.name) for op in at_slot]}")
    repair = LiveRepair(slot, reads[-1].cycle, invalidates[0].cycle, rewrites[-1].cycle, finished, record,
                        ops)
    bench.log.info("live repair of slot %d: reread READ at %d, INVALIDATE at %d, last WRITE_MASK_VALID "
                   "at %d, record popped at %d", slot, repair.reread, repair.invalidate, repair.rewrite,
                   finished)
    return repair


def push_repair_versions(bench, region, repair):
    """The fail-closed override of a live repair, as far as the ports bound
    it. It is set after the repair's reread is answered (reread + L) and
    before its first INVALIDATE, so a search taken from that INVALIDATE on
    must fail closed. It is cleared once the last WRITE_MASK_VALID response
    is back (rewrite + L) and before the repair's SCRUB_REPAIR record was
    popped. The ordering checker takes each change at one cycle inside its
    window and never lets a later search go back."""
    latency = bench.env.latency
    bench.model.set_region_flags(region, start=repair.reread + latency, end=repair.invalidate - 1,
                                 fail_closed=True)
    bench.model.set_region_flags(region, start=repair.rewrite + latency, end=repair.finished,
                                 fail_closed=False)


def log_fail_closed_span(bench, label, repair, batch, region):
    """Log where the searches of the region first and last failed closed,
    against the bounds the repair's bus cycles give."""
    latency = bench.env.latency
    closed = [request.cycle for request, result in batch.pairs()
              if request.entry.table == region and result.status == Status.FAIL_CLOSED]
    if not closed:
        bench.log.info("%s: no search of region %d failed closed", label, region)
        return
    bench.log.info("%s: searches of region %d failed closed from cycle %d to %d; the override may be "
                   "set from %d (reread + L) and must be by %d (INVALIDATE), may clear from %d "
                   "(WRITE_MASK_VALID + L) and must by %d (record popped)", label, region, closed[0],
                   closed[-1], repair.reread + latency, repair.invalidate, repair.rewrite + latency,
                   repair.finished)


# ----------------------------------------------------------------------------
# Detection and repair


@cocotb.test()
async def test_scrub_repairs_every_kind(dut):
    """Single-slot corruptions of every kind (data, mask, valid or stored
    parity bit, of live and free slots, some silent) at random slots and bits,
    several per pass: each detected with the right cause, repaired within one
    pass, counted, and the slot left clean. No searches, so passes are short."""
    bench = FaultBench(dut, "test_scrub_repairs_every_kind", latency=6, seed=101, budget=6_000_000)
    env = bench.env
    await bring_up_rules(bench, searches=False)
    before = await bench.counters()
    await bench.set_scrub(True)

    # A clean device gives no mismatch in a whole pass
    passes = await wait_passes(bench, 2, 400_000)
    pass_cycles = passes[1] - passes[0]
    await bench.pull_records()
    clean = bench.take_records()
    bench.expect(not clean, f"clean device: fault records {[str(r) for r in clean]}")
    deltas = bench.deltas(before, await bench.counters())
    bench.expect(deltas[Counter.SCRUB_MISMATCHES] == 0 and deltas[Counter.SCRUB_REPAIRS] == 0,
                 f"clean device: SCRUB_MISMATCHES {deltas[Counter.SCRUB_MISMATCHES]}, "
                 f"SCRUB_REPAIRS {deltas[Counter.SCRUB_REPAIRS]}")
    bench.expect(deltas[Counter.SCRUB_READS] >= 2 * 4096,
                 f"SCRUB_READS moved by {deltas[Counter.SCRUB_READS]} over two passes")
    bench.log.info("pass of %d cycles with no searches, %d reads so far", pass_cycles,
                   deltas[Counter.SCRUB_READS])

    # Rounds of corruptions, several in each pass
    total = 0
    for round_index, count in enumerate((1, 12, 12, 12)):
        picks = pick_corruptions(bench, count)
        before = await bench.counters()
        for pick in picks:
            await inject(bench, pick)
        await wait_repairs(bench, picks, 3 * pass_cycles + count * REPAIR_SLACK)
        await ClockCycles(dut.clk, 200)
        await bench.pull_records()
        label = f"round {round_index}"
        check_scrub_records(bench, label, picks, bench.take_records())
        deltas = bench.deltas(before, await bench.counters())
        bench.check_counter_deltas(label, deltas, {Counter.SCRUB_MISMATCHES: count,
                                                   Counter.SCRUB_REPAIRS: count},
                                   quiet=COMMAND_COUNTERS)
        for pick in picks:
            if "repaired" in pick:
                took = pick["repaired"] - pick["cycle"]
                bench.expect(took <= pass_cycles + REPAIR_SLACK,
                             f"{label}: slot {pick['slot']} repaired {took} cycles after the "
                             f"corruption, a pass takes {pass_cycles}")
            await bench.check_slot_clean(label, pick["slot"])
        total += count
        bench.log.info("%s: %d corruptions detected and repaired", label, count)

    # Regions healthy, rules intact
    for spec in (ROUTE, ACL):
        status = await env.region_status(spec.region)
        bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                     f"region {spec.region} status 0x{status:x} after repairs")
    await bench.check_device()
    await bench.check_device_parity()
    await bench.read_all()
    bench.log.info("%d corruptions repaired", total)
    bench.finish()


@cocotb.test()
async def test_scrub_parity_bit_alone(dut):
    """A flipped stored parity bit alone, in a live and a free slot: the READs
    report a parity error while the words agree, which is a mismatch with only
    the parity cause, and the slot is rewritten or invalidated. Searches of the
    other rules run at full rate and are checked, with the repaired region's
    fail-closed window taken from the device ops."""
    bench = FaultBench(dut, "test_scrub_parity_bit_alone", latency=9, seed=102, budget=4_000_000)
    routes, acls, pool = await bring_up_rules(bench)
    victim = routes[5]
    slot = bench.model.rule_by_handle(victim.handle).slot
    free_slot = next(s for s in range(slot + 1, 4096) if bench.slot_owner(s) is None)
    others = [entry for entry in pool
              if not any(option.slot == slot for option in bench.model.expect_lookup(entry.table, entry.key))]
    await bench.set_scrub(True)
    await wait_scrub_before(bench, slot)

    before = await bench.counters()
    await bench.start_searches(others)
    picks = [dict(slot=slot, live=True, field=TcamField.PARITY, bit=0, silent=False),
             dict(slot=free_slot, live=False, field=TcamField.PARITY, bit=0, silent=False)]
    for pick in picks:
        await inject(bench, pick)
    repair = await follow_live_repair(bench, slot, 300_000)
    if not any(r.code == FaultCode.SCRUB_REPAIR and r.slot == free_slot for r in bench.records):
        await wait_repairs(bench, picks[1:], 300_000)
    await ClockCycles(dut.clk, 400)
    ops = repair.ops + bench.take_ops()
    windows = repair_windows(ops)
    bench.expect([w[0] for w in windows] == [slot],
                 f"live repairs at slots {[w[0] for w in windows]}, expected [{slot}]")
    push_repair_versions(bench, ROUTE.region, repair)
    batch = await bench.stop_searches()
    log_fail_closed_span(bench, "parity bit alone", repair, batch, ROUTE.region)
    bench.fail(bench.checker.check())
    fail_closed = sum(1 for _, result in batch.pairs() if result.status == Status.FAIL_CLOSED)
    await bench.pull_records()
    check_scrub_records(bench, "parity bit alone", picks, bench.take_records())
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas("parity bit alone", deltas,
                               {Counter.SCRUB_MISMATCHES: 2, Counter.SCRUB_REPAIRS: 2,
                                Counter.FAIL_CLOSED_RESULTS: fail_closed},
                               quiet=COMMAND_COUNTERS)
    for pick in picks:
        await bench.check_slot_clean("parity bit alone", pick["slot"])
    bench.log.info("%d searches checked, %d answered FAIL_CLOSED during the repair",
                   len(batch.pairs()), fail_closed)

    # The repaired rule answers again
    await bench.search([victim.entry()] + others[:8], count=600)
    bench.finish()


@cocotb.test()
async def test_scrub_live_repair_fails_closed(dut):
    """Design review R9: a deny rule above a permit rule is corrupted where no
    search can see it (a data bit under a zero mask bit, parity flipped with
    it). Searches of its keys run every cycle through the repair and must
    answer deny or the fail action, never permit. The same for a /24 route
    over its /8."""
    bench = FaultBench(dut, "test_scrub_live_repair_fails_closed", latency=12, seed=103,
                       budget=5_000_000)
    env = bench.env
    rng = bench.rng
    deny_mask = 0xFF00FF00FF << 40
    deny_key = (0x0A00140028 << 40) & deny_mask
    deny = RuleSpec(ACL.region, 800, deny_key, deny_mask, 0xDE000000, priority=0)
    permit = RuleSpec(ACL.region, 801, deny_key & (0xFF << 72), 0xFF << 72, 0xAC000000, priority=9)
    outer = RuleSpec(ROUTE.region, 802, 0x0A000000, 0xFF000000, 0x0A000008, 0, 8)
    inner = RuleSpec(ROUTE.region, 803, 0x0A0B0C00, 0xFFFFFF00, 0x0A000018, 0, 24)
    assign_probes([deny, permit], rng, 104)
    assign_probes([outer, inner], rng, 32)
    pool = [PoolEntry(deny.probe_key, ACL.region), PoolEntry(deny_key | 0x1234, ACL.region),
            PoolEntry(inner.probe_key, ROUTE.region), PoolEntry(0x0A0B0C77, ROUTE.region),
            PoolEntry(outer.probe_key & 0xFF00FFFF, ROUTE.region)]
    await bench.bring_up([ROUTE, ACL], pool=pool)
    await bench.run([deny.insert(), permit.insert(), outer.insert(), inner.insert()], pool=pool,
                    label="deny over permit, /24 over /8")
    for rule in (deny, permit, inner, outer):
        bench.expect(bench.model.rule_by_handle(rule.handle) is not None, f"handle {rule.handle} not live")
    await bench.set_scrub(True)
    await bench.enable_interrupts()

    for target, lower, spec, free_bit in ((deny, permit, ACL, 3), (inner, outer, ROUTE, 2)):
        label = f"R9 {'ACL deny' if spec.acl else 'route /24'}"
        slot = bench.model.rule_by_handle(target.handle).slot
        bench.expect(not (target.mask >> free_bit) & 1, f"{label}: bit {free_bit} is compared")
        await bench.clear_irq()
        before = await bench.counters()
        await wait_scrub_before(bench, slot)

        # Both bits flip before the searches start, so none sees the half-made corruption
        pick = dict(slot=slot, live=True, field=TcamField.DATA, bit=free_bit, silent=True)
        await inject(bench, pick)
        await bench.start_searches(pool)
        repair = await follow_live_repair(bench, slot, 300_000)
        await ClockCycles(dut.clk, 300)
        ops = repair.ops + bench.take_ops()
        windows = repair_windows(ops)
        bench.expect([w[0] for w in windows] == [slot],
                     f"{label}: live repairs {windows}, expected one at slot {slot}")
        at_slot = [(op.op.name, op.performed) for op in ops if op.index == slot and op.op != TcamOp.READ]
        bench.expect(at_slot == [("INVALIDATE", True), ("WRITE_DATA", True), ("WRITE_MASK_VALID", True)],
                     f"{label}: repair ops at slot {slot} {at_slot}")
        push_repair_versions(bench, spec.region, repair)
        batch = await bench.stop_searches()
        log_fail_closed_span(bench, label, repair, batch, spec.region)
        bench.fail(bench.checker.check())
        results = [(request, result) for request, result in batch.pairs()
                   if request.entry.table == spec.region]
        fallthrough = [(request.cycle, result) for request, result in results
                       if ((request.entry.key ^ target.key) & target.mask) == 0
                       and result.hit and result.action == lower.action]
        closed = sum(1 for _, result in results if result.status == Status.FAIL_CLOSED)
        bench.expect(closed > 0, f"{label}: no search answered FAIL_CLOSED during the repair")
        bench.expect(not fallthrough, f"{label}: searches fell through to a lower rule: {fallthrough[:4]}")
        await bench.pull_records()
        check_scrub_records(bench, label, [pick], bench.take_records())
        deltas = bench.deltas(before, await bench.counters())
        bench.check_counter_deltas(label, deltas, {Counter.SCRUB_MISMATCHES: 1, Counter.SCRUB_REPAIRS: 1,
                                                   Counter.FAIL_CLOSED_RESULTS: closed},
                                   quiet=COMMAND_COUNTERS)
        await bench.check_slot_clean(label, slot)
        irq = await env.csr_read(Csr.IRQ_STATUS)
        bench.expect(irq & 0x2 and bench.irq_pins()[1] == 1, f"{label}: IRQ_STATUS 0x{irq:x}, irq_fault pin "
                                                             f"{bench.irq_pins()[1]}")
        bench.log.info("%s: %d searches of the region, %d FAIL_CLOSED, repair window %s", label,
                       len(results), closed, windows)
    bench.finish()


@cocotb.test()
async def test_scrub_disable_and_enable(dut):
    """With the scrub disabled no READ reaches the device and no corruption is
    found; enabled again, it finds and repairs the waiting one within a pass."""
    bench = FaultBench(dut, "test_scrub_disable_and_enable", latency=5, seed=104, budget=3_000_000)
    env = bench.env
    await bring_up_rules(bench, searches=False)
    await bench.set_scrub(True)
    passes = await wait_passes(bench, 2, 400_000)
    pass_cycles = passes[1] - passes[0]
    await bench.set_scrub(False)
    await ClockCycles(dut.clk, 200)
    env.device.read_ops()
    before = await bench.counters()

    pick = pick_corruptions(bench, 1, live_share=1.0, fields=(TcamField.MASK,))[0]
    await inject(bench, pick)
    await ClockCycles(dut.clk, 3 * pass_cycles)
    reads = [op for op in env.device.read_ops() if op.op == TcamOp.READ]
    deltas = bench.deltas(before, await bench.counters())
    await bench.pull_records()
    idle_records = bench.take_records()
    bench.expect(not reads, f"{len(reads)} device READs while the scrub was disabled")
    bench.check_counter_deltas("scrub disabled", deltas,
                               {Counter.SCRUB_READS: 0, Counter.SCRUB_PASSES: 0,
                                Counter.SCRUB_MISMATCHES: 0, Counter.SCRUB_REPAIRS: 0})
    bench.expect(not idle_records, f"fault records while disabled: {[str(r) for r in idle_records]}")

    pick["cycle"] = env.cycle
    await bench.set_scrub(True)
    await wait_repairs(bench, [pick], pass_cycles + REPAIR_SLACK)
    await bench.pull_records()
    check_scrub_records(bench, "enabled again", [pick], bench.take_records())
    await bench.check_slot_clean("enabled again", pick["slot"])
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_scrub_reset_in_repair(dut):
    """Reset in the middle of a live repair with searches at full rate; a CSR
    read and a lookup in the first cycle after reset; after a new start the
    scrub repairs again and every search checks."""
    bench = FaultBench(dut, "test_scrub_reset_in_repair", latency=7, seed=105, budget=5_000_000)
    env = bench.env
    routes, acls, pool = await bring_up_rules(bench)
    await bench.set_scrub(True)
    target = routes[3]
    slot = bench.model.rule_by_handle(target.handle).slot
    others = [entry for entry in pool if entry.table != ROUTE.region]
    await wait_scrub_before(bench, slot)
    await bench.start_searches(others)
    pick = dict(slot=slot, live=True, field=TcamField.DATA, bit=100, silent=False)
    await inject(bench, pick)
    op = await bench.wait_op(lambda op: op.index == slot and op.op in (TcamOp.INVALIDATE, TcamOp.WRITE_DATA),
                             300_000, what=f"repair op at slot {slot}")
    await ClockCycles(dut.clk, bench.rng.randint(0, env.latency + 2))
    bench.log.info("repair %s at slot %d on the bus at %d, reset at %d", op.op.name, slot, op.cycle, env.cycle)
    reset_at = env.cycle
    await env.reset(cycles=5, keep_logs=True)

    # First cycle after reset: a CSR read answers, lookup_ready is low
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"ID 0x{ident:08x} in the first cycle after reset")
    bench.expect(int(dut.lookup_ready.value) == 0, "lookup_ready high right after reset")

    # Start again from scratch with a fresh model; the held request goes in
    # the first cycle lookup_ready rises
    bench.model = type(bench.model)()
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    bench.checker = type(bench.checker)(bench.model)
    bench.take_records()
    await bench.start()
    await ClockCycles(dut.clk, 100)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    bench.expect(len(batch.resets) == 1 and batch.resets[0] >= reset_at, f"resets {batch.resets}")
    reset_cycle = batch.resets[0] if batch.resets else reset_at
    ready = [cycle for cycle in batch.ready_cycles if cycle > reset_cycle]
    after = [(request, result) for request, result in batch.pairs() if request.cycle > reset_cycle]
    bench.expect(len(ready) == 1 and after and after[0][0].cycle == ready[0],
                 f"lookup_ready rose at {ready}, first request after reset at "
                 f"{after[0][0].cycle if after else None}")
    bench.expect(not batch.orphans and not batch.pending, "lookups without a match across the reset")
    for request, result in batch.pairs():
        bench.expect(result.cycle - request.cycle == env.latency + 4, f"latency of {request}")
    for request, result in after:
        bench.checker.add_result(request.cycle, request.entry.table, request.entry.key, result.hit,
                                 result.action, result.status, result.slot)
    bench.fail(bench.checker.check())
    bench.log.info("reset at %d: %d lookups lost in flight, first after reset at %s", reset_cycle,
                   len(batch.lost), ready)
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEEEE0000)
    for spec in (ROUTE, ACL):
        await bench.configure(spec)
    await bench.setup_rings()
    await bench.run([rule.insert() for rule in routes + acls], pool=pool, label="rules after reset")
    await bench.check_device()
    await bench.set_scrub(True)
    picks = pick_corruptions(bench, 3, live_share=0.67)
    for pick in picks:
        await inject(bench, pick)
    await wait_repairs(bench, picks, 400_000)
    await bench.pull_records()
    check_scrub_records(bench, "after reset", picks, bench.take_records())
    for pick in picks:
        await bench.check_slot_clean("after reset", pick["slot"])
    await bench.search(pool, count=2000)
    bench.finish()


# ----------------------------------------------------------------------------
# Scrub against updates


@cocotb.test()
async def test_scrub_no_false_repair(dut):
    """Design review R2: the scrub runs on every idle bus cycle while inserts,
    deletes, re-inserts and moves rewrite slots. A full five-slot chain takes a
    /4 in each round, so rules move. No comparison that overlapped an update
    may be reported or repaired, every search checks, and the test fails
    unless rules moved and a scrub pass finished during the churn."""
    bench = FaultBench(dut, "test_scrub_no_false_repair", latency=4, seed=106, budget=6_000_000)
    rng = bench.rng
    small = RegionSpec(2, base=1600, size=40, key_width=32, default_action=0xD0000002,
                       fail_action=0xF0000002)
    routes = route_rules(rng)
    chain = []
    for length in range(8, 33, 2):
        chain.append(RuleSpec(small.region, 900 + length, 0, 0, 0x90000000 | length, 0, length))
        chain[-1].key, chain[-1].mask = prefix_key_mask(32, 0xC0A80101 >> (32 - length), length)
    assign_probes(chain, rng, 32)

    # A full five-slot chain whose top insert must move the other four down
    tight = RegionSpec(3, base=1700, size=5, key_width=32, default_action=0xD0000003,
                       fail_action=0xF0000003)
    stack = []
    for number, length in enumerate((8, 12, 16, 20, 24, 4)):
        key, mask = prefix_key_mask(32, 0x0A0B0C0D >> (32 - length), length)
        stack.append(RuleSpec(tight.region, 960 + number, key, mask, 0x96000000 | number, 0, length))
    assign_probes(stack, rng, 32)
    pool = clean_pool(rule_pool(routes + chain + stack, 32, rng))
    await bench.bring_up([ROUTE, small, tight], pool=pool)
    await bench.set_scrub(True)
    before = await bench.counters()

    # Churn with searches on a quarter of the cycles, leaving the rest to the scrub
    for round_index in range(2):
        order = routes[:]
        rng.shuffle(order)
        await bench.run([rule.insert() for rule in order], pool=pool, rate=0.25,
                        label=f"round {round_index}: inserts")
        await bench.run([rule.insert() for rule in chain[::-1]], pool=pool, rate=0.25,
                        label=f"round {round_index}: chain, longest first")
        victims = rng.sample(routes, 24)
        await bench.run([rule.delete() for rule in victims] + [rule.insert(action=rule.action ^ 0x100)
                                                               for rule in victims],
                        pool=pool, rate=0.25, label=f"round {round_index}: delete and re-insert")
        await bench.run([rule.insert() for rule in stack[:5]], pool=pool, rate=0.25,
                        label=f"round {round_index}: fill the five-slot region")
        lowest = min(stack[:5], key=lambda rule: bench.model.rule_by_handle(rule.handle).slot)
        await bench.run([lowest.delete(), stack[5].insert()], pool=pool, rate=0.25,
                        label=f"round {round_index}: /4 over a full chain")
        live = [rule for rule in stack if bench.model.rule_by_handle(rule.handle)]
        await bench.run([rule.delete() for rule in routes + chain + live], pool=pool, rate=0.25,
                        label=f"round {round_index}: delete all")
    deltas = bench.deltas(before, await bench.counters())
    await bench.pull_records()
    records = bench.take_records()
    bench.expect(not records, f"fault records during updates: {[str(r) for r in records[:8]]}")
    bench.check_counter_deltas("R2", deltas, {Counter.SCRUB_MISMATCHES: 0, Counter.SCRUB_REPAIRS: 0})
    bench.expect(deltas[Counter.SCRUB_READS] > 4096, f"only {deltas[Counter.SCRUB_READS]} scrub reads")

    # The scrub must have run against moves, not only plain writes
    bench.expect(deltas[Counter.MOVES] > 0 and bench.model.moves_done > 0,
                 f"no rule moved during the scrub (MOVES +{deltas[Counter.MOVES]}, completions "
                 f"report {bench.model.moves_done})")
    bench.expect(deltas[Counter.SCRUB_PASSES] > 0, "no scrub pass finished during the churn")
    bench.log.info("%d scrub reads and %d passes during %d commands with %d moves, no mismatch",
                   deltas[Counter.SCRUB_READS], deltas[Counter.SCRUB_PASSES], bench.commands_checked,
                   deltas[Counter.MOVES])
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_scrub_corrupted_slot_moved(dut):
    """A corrupted rule that the next insert moves: the move copies the rule
    from the shadow, so the copy is clean and the source is invalidated. The
    scrub may have reported the slot, and a repair that follows finds it
    agreeing or rewrites it; nothing else changes."""
    bench = FaultBench(dut, "test_scrub_corrupted_slot_moved", latency=5, seed=107, budget=3_000_000)
    env = bench.env
    rng = bench.rng
    tiny = RegionSpec(2, base=2000, size=5, key_width=32, default_action=0xD0000002,
                      fail_action=0xF0000002)
    rules = []
    for number, length in enumerate((8, 12, 16, 20, 24)):
        key, mask = prefix_key_mask(32, 0x0A0B0C0D >> (32 - length), length)
        rules.append(RuleSpec(tiny.region, 950 + number, key, mask, 0x95000000 | number, 0, length))
    assign_probes(rules, rng, 32)
    pool = clean_pool(rule_pool(rules, 32, rng))
    key, mask = prefix_key_mask(32, 0x0A0B0C0D >> 4, 28)
    longest = RuleSpec(tiny.region, 961, key, mask, 0x96100000, 0, 28)
    assign_probes([longest], rng, 32)
    pool = clean_pool(rule_pool(rules + [longest], 32, rng))
    await bench.bring_up([tiny], pool=pool)
    await bench.set_scrub(True)

    # Fill the region with the chain and free its top: the /28 goes in only by
    # moving the four others up
    await bench.run([rule.insert() for rule in rules], pool=pool, label="chain /8 to /24")
    await bench.run([rules[0].delete()], pool=pool, label="free the /8's slot")
    moved = [bench.model.rule_by_handle(rule.handle) for rule in rules[1:]]
    before = await bench.counters()
    for rule in moved[::2]:
        if rule is not None:
            await env.device.flip(rule.slot, TcamField.DATA, 140)
    completions = await bench.run([longest.insert()], label="insert that moves the chain")
    await ClockCycles(dut.clk, 20_000)
    await bench.pull_records()
    records = bench.take_records()
    repairs = [r for r in records if r.code == FaultCode.SCRUB_REPAIR]
    bench.expect(all(r.detail in (RepairOutcome.AGREED, RepairOutcome.REWRITTEN, RepairOutcome.INVALIDATED)
                     for r in repairs), f"repair outcomes {[str(r) for r in repairs]}")
    others = [str(r) for r in records if r.code not in (FaultCode.SCRUB_MISMATCH, FaultCode.SCRUB_REPAIR)]
    bench.expect(not others, f"other fault records {others}")
    moves = sum(cpl.moves for cpl in completions)
    bench.log.info("inserts moved %d rules; records %s", moves, [str(r) for r in records])
    bench.expect(moves > 0, "no rule moved, so the case was not reached")
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas("moved slot", deltas, {}, quiet=(Counter.UPDATE_DEVICE_ERROR,
                                                                Counter.COMMANDS_FAILED))
    await bench.check_device()
    await bench.check_device_parity()
    await bench.search(pool, count=1000)
    bench.finish()


# ----------------------------------------------------------------------------
# ECC walk


async def ecc_targets(bench, routes, acls):
    """One row in use and one row not in use of each protected RAM."""
    env = bench.env
    rule = bench.model.rule_by_handle(routes[7].handle)
    acl = bench.model.rule_by_handle(acls[3].handle)
    trie_before = await env.rams.dump(RamAccess.TRIE)
    extra = RuleSpec(ROUTE.region, 990, 0xC6336400, 0xFFFFFF00, 0x99000000, 0, 24)
    await bench.run([extra.insert()], label="trie rows of one insert")
    trie_rows, _ = await bench.ram_rows_changed(RamAccess.TRIE, trie_before)
    bench.expect(bool(trie_rows), "an insert changed no trie row")
    free_slot = 3500
    return [
        (RamAccess.SHADOW, rule.slot), (RamAccess.SHADOW, free_slot),
        (RamAccess.ACTION, rule.slot), (RamAccess.ACTION, free_slot),
        (RamAccess.HANDLE, rule.handle), (RamAccess.HANDLE, 4000),
        (RamAccess.TRIE, trie_rows[0]), (RamAccess.TRIE, 8000),
        (RamAccess.BAND, ACL.region * 256 + acl.priority), (RamAccess.BAND, 7 * 256 + 255),
    ]


@cocotb.test()
async def test_ecc_walk_writes_back(dut):
    """Design review R13: a single-bit error in a row in use and in a row not
    in use of each of the five protected RAMs, one at a time, is corrected and
    written back by the ECC walk and counted, with no fault record and no
    region degraded. A word may be counted more than once (the scrub's own
    shadow reads correct it too), so the counter is checked to move."""
    bench = FaultBench(dut, "test_ecc_walk_writes_back", latency=6, seed=108, budget=4_000_000)
    env = bench.env
    routes, acls, pool = await bring_up_rules(bench, searches=False)
    targets = await ecc_targets(bench, routes, acls)
    await bench.set_scrub(True)
    for ram, row in targets:
        label = f"R13 {RamAccess.NAMES[ram]} row {row}"
        good = (await env.rams.dump(ram))[row]
        before = await bench.counters()
        await bench.ram_single(ram, row)
        start = env.cycle
        restored = False
        while not restored and env.cycle - start < 400_000:
            await ClockCycles(dut.clk, 2048)
            restored = (await env.rams.dump(ram))[row] == good
        bench.expect(restored, f"{label}: not written back within {env.cycle - start} cycles")
        await ClockCycles(dut.clk, 100)
        deltas = bench.deltas(before, await bench.counters())
        bench.check_counter_deltas(label, deltas, {Counter.ECC_UNCORRECTABLE: 0})
        bench.expect(deltas[Counter.ECC_CORRECTED] >= 1, f"{label}: ECC_CORRECTED did not move")
        bench.log.info("%s: written back within %d cycles, ECC_CORRECTED +%d", label, env.cycle - start,
                       deltas[Counter.ECC_CORRECTED])
    await bench.pull_records()
    records = [r for r in bench.take_records() if r.code in ECC_CODES]
    bench.expect(not records, f"ECC fault records for correctable errors: {[str(r) for r in records]}")
    for spec in (ROUTE, ACL):
        status = await env.region_status(spec.region)
        bench.expect(status & REGION_DEGRADED == 0, f"region {spec.region} status 0x{status:x}")
    await bench.read_all()
    await bench.search(pool, count=2000)
    bench.finish()


ECC_CODES = (FaultCode.ECC_ACTION, FaultCode.ECC_SHADOW, FaultCode.ECC_HANDLE, FaultCode.ECC_TRIE,
             FaultCode.ECC_BAND)


@cocotb.test()
async def test_ecc_writeback_against_host_write(dut):
    """Design review R3 at the top level: single-bit errors in the shadow and
    action rows of a rule, each followed at once by a MODIFY_ACTION of that
    rule while the walk runs. The newer action must survive in READ and in
    searches. The top level cannot place the command inside the walk's
    read-to-write window on purpose, so the cases spread the command over the
    walk by waiting a different number of cycles each time."""
    bench = FaultBench(dut, "test_ecc_writeback_against_host_write", latency=3, seed=109,
                       budget=4_000_000)
    routes, acls, pool = await bring_up_rules(bench, searches=False)
    await bench.set_scrub(True)
    live = [rule for rule in routes if bench.model.rule_by_handle(rule.handle)]
    before = await bench.counters()
    flips = 0
    for number, rule in enumerate(live[:16]):
        slot = bench.model.rule_by_handle(rule.handle).slot
        await bench.ram_single(RamAccess.SHADOW, slot)
        await bench.ram_single(RamAccess.ACTION, slot)
        flips += 2
        await ClockCycles(dut.clk, number * 37 % 400)
        await bench.run([Descriptor.modify(rule.table, rule.handle, 0x3C000000 | number)],
                        label=f"MODIFY_ACTION {number} over flipped rows")
    await ClockCycles(dut.clk, 80_000)
    deltas = bench.deltas(before, await bench.counters())
    bench.expect(deltas[Counter.ECC_UNCORRECTABLE] == 0,
                 f"ECC_UNCORRECTABLE moved by {deltas[Counter.ECC_UNCORRECTABLE]}")
    bench.log.info("%d flipped words, ECC_CORRECTED +%d", flips, deltas[Counter.ECC_CORRECTED])
    await bench.read_all()
    await bench.search(pool, count=3000)
    bench.finish()


# ----------------------------------------------------------------------------
# Pass time at full search load


async def paced_updates(bench, descriptors, period):
    """Submit one descriptor every `period` cycles on average (in batches of
    eight) and collect every completion; returns (indices, completions,
    submit cycle, collect cycle)."""
    env = bench.env
    batch = 8
    indices = bench.next_indices(len(descriptors))
    submit_cycle = env.cycle
    collector = cocotb.start_soon(env.collect(len(descriptors), limit=4_000_000))
    for position in range(0, len(descriptors), batch):
        due = submit_cycle + position * period
        if env.cycle < due:
            await ClockCycles(bench.dut.clk, due - env.cycle)
        await env.submit(descriptors[position:position + batch])
    completions = await collector
    return indices, completions, submit_cycle, env.cycle


@cocotb.test()
async def test_scrub_pass_time_full_load(dut):
    """A scrub pass with a search offered on every cycle takes at most 10 ms at
    64 MHz (640,000 cycles): measured over one whole pass with no updates, and
    over the next one with route inserts and deletes offered at 250,000 per
    second, which must all complete at that rate. Runs about three passes."""
    bench = FaultBench(dut, "test_scrub_pass_time_full_load", latency=12, seed=110,
                       budget=8_000_000)
    routes, acls, pool = await bring_up_rules(bench)
    rng = bench.rng
    churn = []
    for number in range(200):
        prefix = 0xE0000000 | number << 8 | rng.getrandbits(8)
        churn.append(RuleSpec(ROUTE.region, 1000 + number, prefix, 0xFFFFFFFF, 0xE0000000 | number, 0, 32))
    assign_probes(churn, rng, 32)

    await bench.start_searches(pool)
    bench.take_ops()
    await bench.set_scrub(True)
    enabled = bench.env.cycle

    # A pass that starts at slot 0 when the scrub is enabled is measured from
    # there; otherwise from the end of the first pass
    first = await bench.wait_op(lambda op: op.op == TcamOp.READ, 10_000, what="the first scrub READ")
    count = 1 if first.index == 0 else 2
    passes = await wait_passes(bench, count, 2 * PASS_TARGET_CYCLES)
    quiet_pass = passes[0] - enabled if count == 1 else passes[1] - passes[0]
    quiet_end = passes[-1]
    bench.log.info("first scrub READ at slot %d, the quiet pass is measured %s", first.index,
                   "from the enable" if count == 1 else "between two pass counts")

    # Route updates at 250,000 per second, one every 256 cycles, over the next pass
    period = CLOCK_HZ // UPDATE_RATE_TARGET
    descriptors = []
    while len(descriptors) * period < quiet_pass + 40_000:
        for rule in churn:
            descriptors += [rule.insert(), rule.delete()]
    updates = cocotb.start_soon(paced_updates(bench, descriptors, period))
    passes = await wait_passes(bench, 1, 2 * PASS_TARGET_CYCLES)
    loaded_pass = passes[0] - quiet_end
    indices, completions, submit_cycle, collect_cycle = await updates
    batch = await bench.stop_searches()
    bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)
    bench.fail(bench.checker.check())
    rate = len(completions) * CLOCK_HZ / max(1, collect_cycle - submit_cycle)
    bench.log.info("scrub pass at full search load: %d cycles (%.2f ms) with no updates, %d cycles "
                   "(%.2f ms) with updates offered at %d/s, %d updates done at %.0f/s, %d searches checked",
                   quiet_pass, quiet_pass / CLOCK_HZ * 1e3, loaded_pass, loaded_pass / CLOCK_HZ * 1e3,
                   UPDATE_RATE_TARGET, len(completions), rate, len(batch.pairs()))
    bench.expect(quiet_pass <= PASS_TARGET_CYCLES, f"pass of {quiet_pass} cycles with no updates")
    bench.expect(loaded_pass <= PASS_TARGET_CYCLES, f"pass of {loaded_pass} cycles with updates")
    bench.expect(rate >= UPDATE_RATE_TARGET * 0.99, f"updates completed at {rate:.0f}/s")
    bench.expect(all(cpl.reason == Reason.OK for cpl in completions),
                 f"updates not OK: {[str(c) for c in completions if c.reason != Reason.OK][:4]}")
    await bench.pull_records()
    records = bench.take_records()
    bench.expect(not records, f"fault records: {[str(r) for r in records[:8]]}")
    bench.finish()
