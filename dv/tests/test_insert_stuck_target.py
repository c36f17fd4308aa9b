# Stuck targets of failed narrow inserts

import cocotb

from atc_defs import IRQ_FAULT, RESP_OKAY, RESP_SLVERR, Csr, Descriptor, Reason, Status
from command_bench import (
    RegionSpec,
    RuleSpec,
    acl_rule,
    chain_rule,
    insert_all,
    slot_of,
    with_misses,
)
from env import TcamDevice
from env.fault_bench import (
    REGION_DEGRADED,
    REGION_FAIL_CLOSED,
    REGION_FLUSH_ACTIVE,
    FaultBench,
    clean_pool,
)
from env.records import Counter, FaultCode, PoolEntry, RegionCsr, TcamOp, region_cfg_value, region_csr

ATTEMPTS = 4
DEGRADED_AND_CLOSED = REGION_DEGRADED | REGION_FAIL_CLOSED
FLAGS = DEGRADED_AND_CLOSED | REGION_FLUSH_ACTIVE

# Counters that no case here may move
QUIET_COUNTERS = (Counter.KEY_PARITY, Counter.SEARCH_DEVICE_ERROR, Counter.NO_TABLE,
                  Counter.ACTION_ECC, Counter.MISSING_RSP, Counter.EXTRA_RSP, Counter.WRONG_TAG,
                  Counter.ECC_UNCORRECTABLE, Counter.COMMANDS_OK, Counter.COMMANDS_REJECTED,
                  Counter.MOVES, Counter.FRAMING, Counter.WIDE_SEARCHES)

ACL = RegionSpec(2, base=64, size=8, key_width=104, acl=True, default_action=0xD2000000,
                 fail_action=0xF2000000)
LONE = RegionSpec(3, base=200, size=1, key_width=104, acl=True, default_action=0xD3000000,
                  fail_action=0xF3000000)
ROUTE = RegionSpec(1, base=300, size=8, key_width=32, default_action=0xD1000000,
                   fail_action=0xF1000000)

KEY_BITS = 64
EXACT = (1 << KEY_BITS) - 1
UPPER = EXACT ^ ((1 << 32) - 1)


def used_of(status):
    return (status >> 16) & 0x1FFF


def acl_case(rng):
    """Eight rules that fill the region, the priority 2 rule to delete, and a
    new priority 2 rule under a masked priority 3 rule and the catch-all."""
    table = ACL.region
    newcomer = acl_rule(table, 3109, 2, rng.getrandbits(KEY_BITS), 0x32000009)
    keys = [rng.getrandbits(KEY_BITS) for _ in range(5)]
    rules = [
        acl_rule(table, 3101, 1, keys[0], 0x32000001),
        acl_rule(table, 3102, 1, keys[1], 0x32000002),
        acl_rule(table, 3103, 2, keys[2], 0x32000003),
        acl_rule(table, 3104, 2, keys[3], 0x32000004),
        acl_rule(table, 3105, 2, keys[4], 0x32000005),
        acl_rule(table, 3106, 3, newcomer.key, 0x32000006, mask=UPPER),
        acl_rule(table, 3107, 3, rng.getrandbits(KEY_BITS), 0x32000007),
        RuleSpec(table, 3108, 0, 0, 0x32000008, 4, probe_key=rng.getrandbits(KEY_BITS)),
    ]
    # Probe the masked rule away from the newcomer's own key
    rules[5].probe_key = newcomer.key ^ 0x5A5A
    return rules, rules[3], newcomer


def route_case():
    """Two nested chains and a /4 over both fill the region. The /16 of the
    first chain is deleted, and a /20 goes in between its /8 and its /24."""
    table = ROUTE.region
    first, second = 0x0A141E2B, 0x0B3C5D6E
    rules = [
        chain_rule(table, 3201, first, 4, 32, 0x31000001),
        chain_rule(table, 3202, first, 8, 32, 0x31000002),
        chain_rule(table, 3203, first, 16, 32, 0x31000003),
        chain_rule(table, 3204, first, 24, 32, 0x31000004),
        chain_rule(table, 3205, first, 28, 32, 0x31000005),
        chain_rule(table, 3206, second, 8, 32, 0x31000006),
        chain_rule(table, 3207, second, 16, 32, 0x31000007),
        chain_rule(table, 3208, second, 24, 32, 0x31000008),
    ]
    newcomer = chain_rule(table, 3209, first, 20, 32, 0x31000009)
    return rules, rules[2], newcomer


def acl_pool(rules, extra, rng, table):
    entries = [rule.entry() for rule in rules + extra]
    entries += [PoolEntry(rng.getrandbits(KEY_BITS), table) for _ in range(2)]
    return list(dict.fromkeys(entries))


async def open_one_slot(bench, rules, victim, newcomer, pool, label):
    """Fill the region, delete the victim and check that its slot is the only
    free one in the newcomer's window, so the INSERT writes exactly there."""
    await insert_all(bench, rules, pool, f"{label}: fill")
    slot = slot_of(bench, victim)
    cpls = await bench.run([victim.delete()], pool=pool, label=f"{label}: delete handle "
                           f"{victim.handle} at slot {slot}")
    bench.expect(cpls[0].reason == Reason.OK, f"{label}: DELETE {cpls[0]}")
    free, plans, _ = bench.model.insert_plans(newcomer.table, newcomer.insert())
    if free != [slot] or plans:
        raise AssertionError(f"{label}: the table was not built as planned: free slots in the "
                             f"window {free}, plans {len(plans)}, wanted only slot {slot}")
    await bench.check_device()
    bench.log.info("%s: slot %d is the only free slot of the window", label, slot)
    return slot


async def check_status(bench, label, spec, flags):
    status = await bench.env.region_status(spec.region)
    used = used_of(status)
    expected = bench.model.region_used(spec.region)
    bench.expect(status & FLAGS == flags and used == expected,
                 f"{label}: REGION_STATUS 0x{status:x}, expected flags 0x{flags:x} and USED {expected}")
    bench.log.info("%s: REGION_STATUS 0x%x, USED %d", label, status, used)
    return used


def check_counters(bench, label, deltas, searches, closed):
    exact = {counter: 0 for counter in QUIET_COUNTERS}
    exact.update({
        Counter.COMMANDS_FAILED: 1,
        Counter.UPDATE_DEVICE_ERROR: 1 + ATTEMPTS,
        Counter.SEARCHES: searches,
        Counter.FAIL_CLOSED_RESULTS: closed,
    })
    bench.check_counter_deltas(label, deltas, exact)


def check_records(bench, label, records, spec, slot):
    """One UPDATE_DEVICE_ERROR for the WRITE_DATA and each INVALIDATE attempt,
    in that order, and one INVALIDATE_FAILED naming the slot."""
    shown = [str(record) for record in records]
    updates = [(record.region_valid, record.region, record.slot, record.detail & 0x1FF)
               for record in records if record.code == FaultCode.UPDATE_DEVICE_ERROR]
    wanted = [(True, spec.region, slot, int(TcamOp.WRITE_DATA))]
    wanted += [(True, spec.region, slot, int(TcamOp.INVALIDATE))] * ATTEMPTS
    bench.expect(updates == wanted, f"{label}: UPDATE_DEVICE_ERROR records {shown}, expected "
                 f"WRITE_DATA then {ATTEMPTS} INVALIDATEs at slot {slot}")
    failed = [(record.region_valid, record.region, record.slot, record.detail)
              for record in records if record.code == FaultCode.INVALIDATE_FAILED]
    bench.expect(failed == [(True, spec.region, slot, ATTEMPTS)],
                 f"{label}: INVALIDATE_FAILED records {shown}, expected one for slot {slot} "
                 f"with detail {ATTEMPTS}")
    others = [str(record) for record in records
              if record.code not in (FaultCode.UPDATE_DEVICE_ERROR, FaultCode.INVALIDATE_FAILED)]
    bench.expect(not others, f"{label}: unexpected fault records {others}")


def check_ops(bench, label, ops, slot):
    """The data write and four INVALIDATE attempts at the slot, all discarded,
    nothing else, and each one after the response of the one before."""
    seen = [(op.op, op.index, op.performed) for op in ops]
    wanted = [(TcamOp.WRITE_DATA, slot, False)] + [(TcamOp.INVALIDATE, slot, False)] * ATTEMPTS
    bench.expect(seen == wanted, f"{label}: device ops {seen}, expected {wanted}")
    latency = bench.env.latency
    for before, after in zip(ops, ops[1:]):
        bench.expect(after.cycle - before.cycle > latency,
                     f"{label}: {after.op.name} {after.index} at cycle {after.cycle}, "
                     f"{after.cycle - before.cycle} cycles after {before.op.name} {before.index}, "
                     "before its response")
    bench.log.info("%s: ops %s at cycles %s", label, [op.op.name for op in ops],
                   [op.cycle for op in ops])


async def stuck_insert(bench, spec, rule, slot, pool, label):
    """Run the INSERT with its WRITE_DATA and every INVALIDATE of its target
    discarded with the parity flag, under searches, and check what it left."""
    env = bench.env
    await bench.pull_records()
    bench.take_records()
    await bench.clear_irq()
    env.device.read_ops()
    env.device.read_fired()
    before = await bench.counters()

    # One armed fault on every op at the slot: the write, then each attempt
    await env.device.force_parity(op=None, perform=False, count=1 + ATTEMPTS, index=slot)
    cpls = await bench.run_faulty([rule.insert()], pool=pool, label=label, device_fault=True,
                                  failing_invalidate=True)
    batch = bench.last_batch
    cpl = cpls[0]
    bench.expect(cpl.reason == Reason.DEVICE_ERROR and cpl.slot == 0 and cpl.moves == 0,
                 f"{label}: {cpl}, expected DEVICE_ERROR with no slot and no move")

    # Device ops and fired faults
    check_ops(bench, label, env.device.read_ops(), slot)
    fired = [(item.kind, item.op) for item in env.device.read_fired()]
    wanted = [(TcamDevice.KIND_FORCE_PARITY, TcamOp.WRITE_DATA)]
    wanted += [(TcamDevice.KIND_FORCE_PARITY, TcamOp.INVALIDATE)] * ATTEMPTS
    bench.expect(fired == wanted, f"{label}: faults fired {fired}, expected {wanted}")
    pending = env.device.pending()
    if pending:
        bench.fail([f"{label}: armed faults never fired (0x{pending:x})"])
        await env.device.clear_faults()

    # Counters, records and the fault interrupt
    deltas = bench.deltas(before, await bench.counters())
    results = batch.pairs()
    closed = sum(1 for _, result in results if result.status == Status.FAIL_CLOSED)
    check_counters(bench, label, deltas, len(results), closed)
    irq = await env.csr_read(Csr.IRQ_STATUS)
    bench.expect(bool(irq & IRQ_FAULT), f"{label}: IRQ_STATUS 0x{irq:x} without FAULT")
    await bench.pull_records()
    check_records(bench, label, bench.take_records(), spec, slot)

    # No search ever hit the target
    hits = [result.cycle for _, result in results if result.hit and result.slot == slot]
    bench.expect(not hits, f"{label}: searches hit slot {slot} at cycles {hits[:4]}")
    bench.log.info("%s: %d searches, %d failed closed", label, len(results), closed)

    # The target stays used, its device slot untouched and invalid
    bench.model.strand_copy(spec.region, slot)
    used = await check_status(bench, f"{label}: after the failure", spec, DEGRADED_AND_CLOSED)
    rules = len(bench.model.rules[spec.region])
    bench.expect(used == rules + 1, f"{label}: USED {used}, expected {rules} rules and the target")
    entry = await env.device.peek(slot)
    bench.expect(not entry.valid, f"{label}: device slot {slot} valid after discarded ops")
    await bench.check_device()


async def degraded_phase(bench, spec, rule, kept, pool, label):
    """The degraded region: READ works and finds no failed rule, INSERT and
    DELETE are refused, searches fail closed, and the disable is refused
    while USED is not 0."""
    cpls = await bench.run([rule.read()], pool=pool, label=f"{label}: READ of the failed handle")
    bench.expect(cpls[0].reason == Reason.UNKNOWN_HANDLE, f"{label}: READ {cpls[0]}")
    commands = [rule.insert()]
    if kept is not None:
        commands = [kept.read(), rule.insert(), kept.delete()]
    cpls = await bench.run(commands, pool=pool, label=f"{label}: commands on the degraded region")
    wanted = [Reason.REGION_DEGRADED] if kept is None else [Reason.OK, Reason.REGION_DEGRADED,
                                                             Reason.REGION_DEGRADED]
    bench.expect([cpl.reason for cpl in cpls] == wanted,
                 f"{label}: {[str(cpl) for cpl in cpls]}, expected {[r.name for r in wanted]}")

    # Every search of the region fails closed
    batch = await bench.search(pool, count=300)
    own = [result for request, result in batch.pairs() if request.entry.table == spec.region]
    closed = sum(1 for result in own if result.status == Status.FAIL_CLOSED)
    bench.expect(own and closed == len(own),
                 f"{label}: {closed} of {len(own)} searches of the region failed closed")

    # The disable is refused and changes nothing
    cfg = region_csr(spec.region, RegionCsr.CFG)
    resp = await bench.csr_write(cfg, region_cfg_value(False, spec.acl, spec.key_width))
    bench.expect(resp == RESP_SLVERR, f"{label}: disable answered {resp} with USED not 0")
    value = await bench.env.csr_read(cfg)
    bench.expect(value & 1, f"{label}: REGION_CFG 0x{value:x} after the refused disable")
    await check_status(bench, f"{label}: after the refused disable", spec, DEGRADED_AND_CLOSED)
    await bench.search(pool, count=200)
    bench.log.info("%s: disable refused, %d searches of the region failed closed", label, closed)


async def flush_and_refill(bench, spec, rules, pool, label):
    """FLUSH_REGION invalidates every slot and recovers the region with USED 0,
    the disable is then allowed, and the rules go in again."""
    env = bench.env
    env.device.read_ops()
    cpls = await bench.run([Descriptor.flush(spec.region)], pool=pool, label=f"{label}: FLUSH_REGION")
    bench.expect(cpls[0].reason == Reason.OK, f"{label}: flush {cpls[0]}, expected OK")
    flushed = {op.index for op in env.device.read_ops() if op.op == TcamOp.INVALIDATE and op.performed}
    missing = sorted(set(range(spec.base, spec.base + spec.size)) - flushed)
    bench.expect(not missing, f"{label}: flush left slots {missing} without a clean INVALIDATE")
    used = await check_status(bench, f"{label}: after the flush", spec, 0)
    bench.expect(used == 0, f"{label}: USED {used} after the flush")
    await bench.pull_records()
    records = [str(record) for record in bench.take_records()]
    bench.expect(not records, f"{label}: fault records after the clean flush {records}")

    # With USED 0 the region can be disabled and enabled again
    cfg = region_csr(spec.region, RegionCsr.CFG)
    resp = await bench.csr_write(cfg, region_cfg_value(False, spec.acl, spec.key_width))
    bench.expect(resp == RESP_OKAY, f"{label}: disable answered {resp} with USED 0")
    resp = await bench.csr_write(cfg, region_cfg_value(True, spec.acl, spec.key_width))
    bench.expect(resp == RESP_OKAY, f"{label}: enable answered {resp}")

    # The rules go in again, the failed one included
    await insert_all(bench, rules, pool, f"{label}: rules again")
    await check_status(bench, f"{label}: refilled", spec, 0)
    await bench.check_device()
    batch = await bench.search(pool, count=400)
    hit = {request.entry for request, result in batch.pairs() if result.hit}
    absent = [rule.handle for rule in rules if rule.entry() not in hit]
    bench.expect(not absent, f"{label}: no search hit handles {absent} after the refill")
    await bench.read_all(label=f"{label}: READ of every handle")


@cocotb.test()
async def test_acl_insert_stuck_target(dut):
    """A narrow ACL INSERT whose WRITE_DATA is discarded with the parity flag
    and whose rollback INVALIDATE of the target then fails all four attempts,
    first in a full region with one slot opened, then in an empty region of
    one slot, where the target alone keeps USED at 1. Each completes
    DEVICE_ERROR, counts and queues five UPDATE_DEVICE_ERROR and one
    INVALIDATE_FAILED, and leaves the region degraded and fail-closed with
    the target counted in USED. The region refuses INSERT and DELETE and the
    disable until FLUSH_REGION recovers it with USED 0, and the rules go in
    again."""
    bench = FaultBench(dut, "test_acl_insert_stuck_target", latency=9, seed=341,
                       budget=2_000_000)
    rng = bench.rng
    rules, victim, newcomer = acl_case(rng)
    lone = acl_rule(LONE.region, 3110, 5, rng.getrandbits(KEY_BITS), 0x33000001)
    pool = clean_pool(acl_pool(rules, [newcomer], rng, ACL.region) + acl_pool([lone], [], rng, LONE.region))
    await bench.bring_up([ACL, LONE], pool=pool)

    # A full region with one slot opened
    label = "ACL region, one free slot"
    slot = await open_one_slot(bench, rules, victim, newcomer, pool, label)
    await stuck_insert(bench, ACL, newcomer, slot, pool, label)
    kept = rules[0]
    await degraded_phase(bench, ACL, newcomer, kept, pool, label)
    await flush_and_refill(bench, ACL, [rule for rule in rules if rule is not victim] + [newcomer],
                           pool, label)

    # An empty region of one slot, held only by the stuck target
    label = "ACL region of one slot"
    await check_status(bench, f"{label}: before", LONE, 0)
    await stuck_insert(bench, LONE, lone, LONE.base, pool, label)
    await degraded_phase(bench, LONE, lone, None, pool, label)
    await flush_and_refill(bench, LONE, [lone], pool, label)

    await bench.check_usage([ACL.region, LONE.region])
    bench.finish()


@cocotb.test()
async def test_route_insert_stuck_target(dut):
    """A /20 route INSERT between its /8 ancestor and its /24 descendant, into
    the one free slot of a full region of nested prefixes, under searches.
    Its WRITE_DATA is discarded with the parity flag and the rollback
    INVALIDATE fails all four attempts: DEVICE_ERROR, five UPDATE_DEVICE_ERROR
    and one INVALIDATE_FAILED, the region degraded and fail-closed with
    the target counted in USED (the region full). INSERT and DELETE and the
    disable are refused until FLUSH_REGION recovers the region with USED 0,
    and the prefixes and the /20 go in again."""
    bench = FaultBench(dut, "test_route_insert_stuck_target", latency=5, seed=342,
                       budget=2_000_000)
    rules, victim, newcomer = route_case()
    pool = clean_pool(with_misses(rules + [newcomer], ROUTE.region, count=3))
    await bench.bring_up([ROUTE], pool=pool)

    label = "route region, one free slot"
    slot = await open_one_slot(bench, rules, victim, newcomer, pool, label)
    await stuck_insert(bench, ROUTE, newcomer, slot, pool, label)
    used = await check_status(bench, f"{label}: full", ROUTE, DEGRADED_AND_CLOSED)
    bench.expect(used == ROUTE.size, f"{label}: USED {used}, expected the region's {ROUTE.size}")
    await degraded_phase(bench, ROUTE, newcomer, rules[1], pool, label)
    await flush_and_refill(bench, ROUTE, [rule for rule in rules if rule is not victim] + [newcomer],
                           pool, label)
    await bench.check_usage([ROUTE.region])
    bench.finish()
