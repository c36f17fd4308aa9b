# Fault-path tests: fetch protocol, error table rows, TRIE_FULL, ECC_ERROR, AXI errors and reset

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    DESC_BYTES,
    ERR_CPL_WRITE_ERROR,
    ERR_FETCH_ERROR,
    IRQ_COMPLETION,
    IRQ_FAULT,
    NODE_COUNT,
    STATUS_CPL_HALTED,
    Completion,
    Csr,
    Descriptor,
    Reason,
    prefix_key_mask,
)
from command_bench import RegionSpec, RuleSpec, assign_probes, load_acl_rules, load_route_rules, rule_pool
from env import RamAccess
from env.fault_bench import FaultBench, clean_pool, REGION_DEGRADED, REGION_FAIL_CLOSED
from env.records import (
    CTRL_CMD_ENABLE,
    CTRL_CPL_ENABLE,
    CTRL_START,
    Counter,
    FaultCode,
    PoolEntry,
    Status,
    TcamOp,
)

ROUTE = RegionSpec(0, base=0, size=1024, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
ACL = RegionSpec(1, base=1024, size=512, key_width=104, acl=True, default_action=0xD0000001,
                 fail_action=0xF0000001)
TINY = RegionSpec(2, base=2000, size=12, key_width=32, default_action=0xD0000002,
                  fail_action=0xF0000002)
GLOBAL_FAIL = 0xEEEE0000

# Every counter that reports an error; a case names the ones it moves
ERROR_COUNTERS = (Counter.KEY_PARITY, Counter.SEARCH_DEVICE_ERROR, Counter.NO_TABLE,
                  Counter.ACTION_ECC, Counter.FAIL_CLOSED_RESULTS, Counter.MISSING_RSP,
                  Counter.EXTRA_RSP, Counter.WRONG_TAG, Counter.ECC_CORRECTED,
                  Counter.ECC_UNCORRECTABLE, Counter.COMMANDS_REJECTED, Counter.COMMANDS_FAILED,
                  Counter.UPDATE_DEVICE_ERROR, Counter.INDEX_ILLEGAL, Counter.FETCH_ERRORS,
                  Counter.SCRUB_MISMATCHES, Counter.SCRUB_REPAIRS)


def route_rules(rng, spec=ROUTE):
    return assign_probes(load_route_rules("route_ipv4_nested.txt", spec.region, 32), rng, 32)


def acl_rules(rng):
    rules = assign_probes(load_acl_rules("acl_rules.txt", ACL.region), rng, 104)
    return sorted(rules, key=lambda rule: rule.priority)


CHAIN_TOP = 0x0A0B0C0D


def tiny_chain(rng, first_handle=500):
    """A nested chain /8 to /30 that fills the twelve-slot region."""
    rules = []
    for number, length in enumerate(range(8, 31, 2)):
        key, mask = prefix_key_mask(32, CHAIN_TOP >> (32 - length), length)
        rules.append(RuleSpec(TINY.region, first_handle + number, key, mask, 0x50000000 | number, 0, length))
    return assign_probes(rules, rng, 32)


def tiny_leaves(rng, first_handle=540):
    """Prefixes under the chain's /30: both /31 and a /32 under each. With the
    region full and only its top slot free, each goes in by moving the chain up."""
    specs = [(CHAIN_TOP >> 1, 31), ((CHAIN_TOP >> 1) ^ 1, 31), (CHAIN_TOP, 32), (CHAIN_TOP ^ 2, 32)]
    rules = []
    for number, (prefix, length) in enumerate(specs):
        key, mask = prefix_key_mask(32, prefix, length)
        rules.append(RuleSpec(TINY.region, first_handle + number, key, mask, 0x54000000 | number, 0, length))
    return assign_probes(rules, rng, 32)


async def setup(bench, regions=(ROUTE, ACL), searches=True, rule_count=None):
    rng = bench.rng
    rules = []
    if ROUTE in regions:
        rules += route_rules(rng)[:rule_count]
    if ACL in regions:
        rules += acl_rules(rng)[:rule_count]
    pool = clean_pool(rule_pool(rules, 32, rng, extra_tables=()))
    await bench.bring_up(list(regions), pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.enable_interrupts()
    await bench.run([rule.insert() for rule in rules], pool=pool if searches else None, label="rules")
    await bench.pull_records()
    bench.take_records()
    return rules, pool


class Row:
    """Counters, fault records and interrupts around one case."""

    def __init__(self, bench, label):
        self.bench = bench
        self.label = label

    async def __aenter__(self):
        bench = self.bench
        await bench.pull_records()
        bench.take_records()
        await bench.clear_irq()
        await bench.env.csr_write(Csr.ERR_STATUS, 0xF)
        await bench.env.csr_write(Csr.FAULT_OVERFLOW, 0)
        self.before = await bench.counters()
        return self

    async def __aexit__(self, *exc):
        return False

    async def check(self, counters, records, allowed_records=(), irq_fault=None):
        """counters: {Counter: exact delta}, every other error counter must stay.
        records: {FaultCode: count}. irq_fault defaults to 'any record'."""
        bench = self.bench
        await ClockCycles(bench.dut.clk, 40)
        deltas = bench.deltas(self.before, await bench.counters())
        bench.check_counter_deltas(self.label, deltas, counters, quiet=ERROR_COUNTERS)
        await bench.pull_records()
        taken = bench.take_records()
        bench.check_record_codes(self.label, taken, records, allowed_records)
        irq = await bench.env.csr_read(Csr.IRQ_STATUS)
        want = bool(records) if irq_fault is None else irq_fault
        bench.expect(bool(irq & IRQ_FAULT) == want,
                     f"{self.label}: IRQ_STATUS 0x{irq:x}, FAULT expected {int(want)}")
        pin = bench.irq_pins()[1]
        bench.expect(pin == int(bool(irq & IRQ_FAULT)),
                     f"{self.label}: irq_fault pin {pin} with IRQ_STATUS 0x{irq:x} and both enabled")
        bench.log.info("%s: counters %s, records %s, IRQ_STATUS 0x%x", self.label,
                       {c.name: deltas[c] for c in counters}, [str(r) for r in taken], irq)
        return deltas, taken


async def searches_around(bench, pool, inject, before=200, after=600):
    """Searches at full rate with inject() in the middle; returns the batch
    (not yet given to the checker)."""
    env = bench.env
    await env.lookups.load_pool(pool)
    await env.lookups.start(seed=bench.rng.getrandbits(31) + 1)
    await ClockCycles(bench.dut.clk, before)
    await inject()
    await ClockCycles(bench.dut.clk, after)
    await env.lookups.stop()
    await env.lookups.drain()
    return await env.lookups.read()


def add_batch(bench, batch, device_error_cycles=()):
    """Give a batch to the checker, marking searches whose bus cycle met a device fault."""
    bench.expect(not batch.lost and not batch.orphans and not batch.pending,
                 f"lookups lost {len(batch.lost)}, orphans {len(batch.orphans)}")
    for request, result in batch.pairs():
        entry = request.entry
        bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                                 result.status, result.slot, parity_ok=not entry.bad_parity,
                                 device_error=request.cycle + 1 in device_error_cycles)
    bench.fail(bench.checker.check())


# ----------------------------------------------------------------------------
# Descriptor fetch protocol


@cocotb.test()
async def test_fetch_protocol_errors(dut):
    """A beat with the wrong RID, an early RLAST (the burst ends there) and a
    missing RLAST each make that descriptor a fetch error: it completes
    FETCH_ERROR and changes nothing, and the others run normally. An R beat
    with no read outstanding is reported as a fetch error too."""
    bench = FaultBench(dut, "test_fetch_protocol_errors", latency=5, seed=301, budget=3_000_000)
    env = bench.env
    rules, pool = await setup(bench, regions=(ROUTE,), rule_count=10)
    more = route_rules(bench.rng)[10:20]
    descriptors = [rule.insert() for rule in more[:4]] + [rules[0].read(), rules[1].delete()]
    descriptors += [rule.insert() for rule in more[4:8]] + [rules[2].read()]
    indices = bench.next_indices(len(descriptors))
    faults = {1: ("wrong_id", 3), 4: ("early_last", 2), 7: ("no_last", 7)}
    for position, (action, beat) in faults.items():
        bench.mark_read_beat(env.cmd_entry_address(indices[position]) + 8 * beat, action)
    async with Row(bench, "RID and RLAST errors") as row:
        await bench.start_searches(pool)
        submit_cycle = env.cycle
        completions = await env.run_commands(descriptors)
        collect_cycle = env.cycle
        await bench.stop_searches()
        bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle,
                                fetch_errors=set(faults))
        bench.fail(bench.checker.check())
        await row.check({Counter.FETCH_ERRORS: 3, Counter.COMMANDS_REJECTED: 3},
                        {FaultCode.FETCH_ERROR: 3})
    err = await env.csr_read(Csr.ERR_STATUS)
    bench.expect(err & ERR_FETCH_ERROR, f"ERR_STATUS 0x{err:x} without FETCH_ERROR")

    # A beat with nothing outstanding, then more commands
    await ClockCycles(dut.clk, 200)
    async with Row(bench, "R beat with no read outstanding") as row:
        await bench.send_stray_beat()
        await ClockCycles(dut.clk, 50)
        descriptors = [rule.insert() for rule in more[8:10]] + [rules[3].read()]
        indices = bench.next_indices(len(descriptors))
        submit_cycle = env.cycle
        completions = await env.run_commands(descriptors)
        # No descriptor is charged with the stray beat
        bench.check_completions(descriptors, indices, completions, submit_cycle, env.cycle,
                                fetch_errors=set())
        await row.check({Counter.FETCH_ERRORS: 1, Counter.COMMANDS_REJECTED: 0},
                        {FaultCode.FETCH_ERROR: 1})
    await bench.read_all()
    await bench.check_device()
    bench.finish()


# ----------------------------------------------------------------------------
# Rows of the error table


@cocotb.test()
async def test_error_rows_lookup(dut):
    """Error table rows seen by searches: bad key parity, a device parity error,
    a missing and a wrong-tag response on a search, a disabled table, a miss
    and an extra response. Each checks the results, counters, fault records,
    IRQ_STATUS and the irq_fault pin."""
    bench = FaultBench(dut, "test_error_rows_lookup", latency=6, seed=302, budget=3_000_000)
    env = bench.env
    rules, pool = await setup(bench, rule_count=12)
    device = env.device
    good = [entry for entry in pool if entry.table in (ROUTE.region, ACL.region) and not entry.bad_parity]

    # Key parity
    bad = [PoolEntry(entry.key, entry.table, True) for entry in good[:6]]
    async with Row(bench, "key parity") as row:
        batch = await searches_around(bench, bad + good, lambda: ClockCycles(dut.clk, 1))
        add_batch(bench, batch)
        count = sum(1 for request, _ in batch.pairs() if request.entry.bad_parity)
        statuses = {result.status for request, result in batch.pairs() if request.entry.bad_parity}
        bench.expect(statuses == {Status.KEY_PARITY}, f"bad-parity statuses {statuses}")
        overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
        deltas, taken = await row.check({Counter.KEY_PARITY: count}, {}, allowed_records=(FaultCode.KEY_PARITY,),
                                        irq_fault=True)
        queued = sum(1 for r in taken if r.code == FaultCode.KEY_PARITY)
        bench.expect(queued + overflow == count, f"key parity: {queued} records and {overflow} dropped "
                                                 f"for {count} errors")

    # Device parity flag, missing response and wrong tag on one search each
    cases = (
        ("device parity on a search", lambda: device.force_parity(TcamOp.SEARCH),
         {Counter.SEARCH_DEVICE_ERROR: 1}, {FaultCode.SEARCH_DEVICE_ERROR: 1}),
        ("missing response on a search", lambda: device.drop_response(TcamOp.SEARCH),
         {Counter.SEARCH_DEVICE_ERROR: 1, Counter.MISSING_RSP: 1},
         {FaultCode.SEARCH_DEVICE_ERROR: 1, FaultCode.MISSING_RSP: 1}),
        ("wrong tag on a search", lambda: device.corrupt_tag(TcamOp.SEARCH, xor=0x5),
         {Counter.SEARCH_DEVICE_ERROR: 1, Counter.WRONG_TAG: 1},
         {FaultCode.SEARCH_DEVICE_ERROR: 1, FaultCode.WRONG_TAG: 1}),
    )
    for label, arm, counters, records in cases:
        async with Row(bench, label) as row:
            fired = []

            async def inject(arm=arm, fired=fired):
                device.read_fired()
                await arm()
                await device.wait_fired()
                fired.extend(item.cycle for item in device.read_fired())

            batch = await searches_around(bench, good, inject)
            add_batch(bench, batch, device_error_cycles=set(fired))
            errors = [result for _, result in batch.pairs() if result.status == Status.DEVICE_ERROR]
            bench.expect(len(errors) == 1, f"{label}: {len(errors)} DEVICE_ERROR results")
            await row.check(counters, records)

    # Disabled table and misses: NO_TABLE is counted but queues no record
    misses = [PoolEntry(0x7F000001 + n, ROUTE.region) for n in range(4)]
    off = [PoolEntry(0x1234 + n, 7) for n in range(4)]
    async with Row(bench, "no table and misses") as row:
        batch = await searches_around(bench, misses + off, lambda: ClockCycles(dut.clk, 1))
        add_batch(bench, batch)
        no_table = [result for request, result in batch.pairs() if request.entry.table == 7]
        bench.expect(all((r.hit, r.action, r.status) == (0, GLOBAL_FAIL, Status.NO_TABLE) for r in no_table),
                     "NO_TABLE results wrong")
        await row.check({Counter.NO_TABLE: len(no_table)}, {})

    # Extra response: dropped and reported, no result changes
    async with Row(bench, "extra response") as row:
        async def extra():
            await device.extra_response(tag=0x13)
            await device.wait_fired()
        batch = await searches_around(bench, good, extra)
        add_batch(bench, batch)
        await row.check({Counter.EXTRA_RSP: 1}, {FaultCode.EXTRA_RSP: 1})
    bench.finish()


@cocotb.test()
async def test_error_rows_update(dut):
    """Error table rows of update commands: a device error on a write of an
    INSERT (DEVICE_ERROR, rolled back), on a move of an INSERT (the moves done
    stay), and an INVALIDATE failing four times (region degraded and
    fail-closed, recovered by FLUSH_REGION)."""
    bench = FaultBench(dut, "test_error_rows_update", latency=7, seed=303, budget=4_000_000)
    env = bench.env
    rules, pool = await setup(bench, regions=(ROUTE,), rule_count=16)
    await bench.configure(TINY)
    chain = tiny_chain(bench.rng)
    leaves = tiny_leaves(bench.rng)
    pool = pool + clean_pool(rule_pool(chain + leaves, 32, bench.rng, extra_tables=()))
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    extra = route_rules(bench.rng)[16:24]

    async with Row(bench, "WRITE_DATA error on an INSERT") as row:
        await env.device.force_parity(op=TcamOp.WRITE_DATA, perform=False)
        completions = await bench.run_faulty([extra[0].insert()], pool=pool, device_fault=True)
        bench.expect(completions[0].reason == Reason.DEVICE_ERROR, f"{completions[0]}")
        await row.check({Counter.UPDATE_DEVICE_ERROR: 1, Counter.COMMANDS_FAILED: 1},
                        {FaultCode.UPDATE_DEVICE_ERROR: 1})

    # Fill the tiny region with the chain, free its top, then a move fails
    await bench.run([rule.insert() for rule in chain], pool=pool, label="chain in the tiny region")
    await bench.run([chain[0].delete()], pool=pool, label="free the top")
    async with Row(bench, "WRITE_MASK_VALID error on a move") as row:
        await env.device.force_parity(op=TcamOp.WRITE_MASK_VALID, perform=False)
        completions = await bench.run_faulty([leaves[0].insert()], pool=pool, device_fault=True)
        bench.expect(completions[0].reason == Reason.DEVICE_ERROR, f"{completions[0]}")
        await row.check({Counter.UPDATE_DEVICE_ERROR: 1, Counter.COMMANDS_FAILED: 1},
                        {FaultCode.UPDATE_DEVICE_ERROR: 1})
    await bench.check_device()

    async with Row(bench, "INVALIDATE failing four times") as row:
        victim = next(rule for rule in rules if bench.model.rule_by_handle(rule.handle))
        await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4)
        await bench.start_searches(pool)
        indices = bench.next_indices(1)
        submit_cycle = env.cycle
        completions = await env.run_commands([victim.delete()])
        collect_cycle = env.cycle
        bench.check_completions([victim.delete()], indices, completions, submit_cycle, collect_cycle,
                                device_fault=True)
        start, end = bench.last_windows[0]
        bench.model.set_region_flags(ROUTE.region, start=start, end=end, degraded=True, fail_closed=True)
        await ClockCycles(dut.clk, 300)
        batch = await bench.stop_searches()
        bench.fail(bench.checker.check())
        closed = sum(1 for request, result in batch.pairs()
                     if result.status == Status.FAIL_CLOSED)
        await row.check({Counter.UPDATE_DEVICE_ERROR: 4, Counter.COMMANDS_FAILED: 1,
                         Counter.FAIL_CLOSED_RESULTS: closed},
                        {FaultCode.UPDATE_DEVICE_ERROR: 4, FaultCode.INVALIDATE_FAILED: 1})
        status = await env.region_status(ROUTE.region)
        bench.expect(status & 0x3 == 0x3, f"region status 0x{status:x}")
    async with Row(bench, "FLUSH_REGION recovers the degraded region") as row:
        completions = await bench.run([Descriptor.flush(ROUTE.region)], pool=pool)
        bench.expect(completions[0].reason == Reason.OK, f"flush: {completions[0]}")
        closed = sum(1 for _, result in bench.last_batch.pairs() if result.status == Status.FAIL_CLOSED)
        await row.check({Counter.FAIL_CLOSED_RESULTS: closed}, {})
        status = await env.region_status(ROUTE.region)
        bench.expect(status & 0x7 == 0, f"region status 0x{status:x} after the flush")
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules again")
    await bench.check_device()
    bench.finish()


async def mirror_degraded(bench, label, spec):
    """After an uncorrectable word: the region it belongs to is degraded, not
    fail-closed. Other regions may be degraded too when the block could not
    tell the region; the model follows REGION_STATUS for them."""
    start, end = bench.last_windows[0]
    for region, cfg in enumerate(bench.model.regions):
        if not cfg.enable:
            continue
        status = await bench.env.region_status(region)
        if region == spec.region:
            bench.expect(status & REGION_DEGRADED and not status & REGION_FAIL_CLOSED,
                         f"{label}: region {region} status 0x{status:x}")
        if status & REGION_DEGRADED and not cfg.degraded:
            bench.model.set_region_flags(region, start=start, end=end, degraded=True)
            bench.log.info("%s: region %d degraded", label, region)


@cocotb.test()
async def test_error_rows_ecc(dut):
    """Error table rows of the protected RAMs from the top level: a correctable
    action word (results unaffected, counted), an uncorrectable action word
    (fail action with status ECC, region degraded), and uncorrectable shadow
    and band words met by commands (ECC_ERROR, nothing changed, region
    degraded); FLUSH_REGION recovers each region."""
    bench = FaultBench(dut, "test_error_rows_ecc", latency=5, seed=304, budget=4_000_000)
    env = bench.env
    rules, pool = await setup(bench, rule_count=16)
    routes = [rule for rule in rules if rule.table == ROUTE.region and bench.model.rule_by_handle(rule.handle)]
    acls = [rule for rule in rules if rule.table == ACL.region and bench.model.rule_by_handle(rule.handle)]

    # Correctable action word: searches unaffected, corrections counted
    target = routes[2]
    slot = bench.model.rule_by_handle(target.handle).slot
    async with Row(bench, "correctable action word") as row:
        await bench.ram_single(RamAccess.ACTION, slot)
        await bench.search([target.entry()], count=200)
        deltas = bench.deltas(row.before, await bench.counters())
        bench.expect(deltas[Counter.ECC_CORRECTED] >= 1, "no correction counted")
        await row.check({Counter.ECC_CORRECTED: deltas[Counter.ECC_CORRECTED]}, {})

    # Uncorrectable action word: ECC results, one record each, region degraded
    target = routes[4]
    slot = bench.model.rule_by_handle(target.handle).slot
    async with Row(bench, "uncorrectable action word") as row:
        await bench.ram_double(RamAccess.ACTION, slot)
        await env.lookups.load_pool([target.entry()])
        batch = await env.lookups.run(count=100)
        results = [result for _, result in batch.pairs()]
        bench.expect(results and all((r.hit, r.action, r.status) == (0, ROUTE.fail_action, Status.ECC)
                                     for r in results),
                     f"results {set((r.hit, r.action, r.status) for r in results)}")
        deltas = bench.deltas(row.before, await bench.counters())
        overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
        _, taken = await row.check({Counter.ACTION_ECC: len(results),
                                    Counter.ECC_UNCORRECTABLE: deltas[Counter.ECC_UNCORRECTABLE]},
                                   {}, allowed_records=(FaultCode.ECC_ACTION,), irq_fault=True)
        queued = sum(1 for r in taken if r.code == FaultCode.ECC_ACTION)
        bench.expect(queued + overflow == len(results),
                     f"{queued} ECC_ACTION records and {overflow} dropped for {len(results)} ECC results")
        status = await env.region_status(ROUTE.region)
        bench.expect(status & REGION_DEGRADED, f"region status 0x{status:x}")
        bench.model.set_region_flags(ROUTE.region, degraded=True)

    # Searches that would read the bad word are left out until the flush
    others = [entry for entry in pool
              if not any(option.slot == slot for option in bench.model.expect_lookup(entry.table, entry.key))]
    completions = await bench.run([Descriptor.flush(ROUTE.region)], pool=others, label="flush")
    bench.expect(completions[0].reason == Reason.OK, f"flush: {completions[0]}")
    await bench.run([rule.insert() for rule in routes], pool=pool, label="routes again")

    # Uncorrectable band word met by an ACL insert of that priority
    band_rule = acls[3]
    newcomer = RuleSpec(ACL.region, 880, band_rule.key, band_rule.mask, 0x88000000, band_rule.priority)
    assign_probes([newcomer], bench.rng, 104)
    async with Row(bench, "uncorrectable band word") as row:
        await bench.ram_double(RamAccess.BAND, ACL.region * 256 + band_rule.priority)
        # The word may be met before the insert changed anything (ECC_ERROR)
        # or while it commits (it completes OK); either way it is counted,
        # queues its record and degrades the region
        completions = await bench.run_faulty([newcomer.insert()], pool=pool, ecc_fault=True)
        failed = int(completions[0].reason == Reason.ECC_ERROR)
        deltas = bench.deltas(row.before, await bench.counters())
        bench.expect(deltas[Counter.ECC_UNCORRECTABLE] >= 1,
                     f"uncorrectable band word: ECC_UNCORRECTABLE moved by {deltas[Counter.ECC_UNCORRECTABLE]}")
        await row.check({Counter.ECC_UNCORRECTABLE: deltas[Counter.ECC_UNCORRECTABLE],
                         Counter.COMMANDS_FAILED: failed},
                        {FaultCode.ECC_BAND: 1})
        await mirror_degraded(bench, "uncorrectable band word", ACL)
        bench.log.info("uncorrectable band word: INSERT %s, ECC_UNCORRECTABLE +%d", completions[0],
                       deltas[Counter.ECC_UNCORRECTABLE])

    # Uncorrectable shadow entry (all six words) met by a MODIFY_ACTION
    target = routes[6]
    slot = bench.model.rule_by_handle(target.handle).slot
    async with Row(bench, "uncorrectable shadow word") as row:
        await bench.ram_double(RamAccess.SHADOW, slot)
        completions = await bench.run_faulty([Descriptor.modify(target.table, target.handle, 0x77)],
                                             pool=pool, ecc_fault=True)
        bench.expect(completions[0].reason == Reason.ECC_ERROR, f"{completions[0]}")
        deltas = bench.deltas(row.before, await bench.counters())
        bench.expect(1 <= deltas[Counter.ECC_UNCORRECTABLE] <= 6,
                     f"ECC_UNCORRECTABLE moved by {deltas[Counter.ECC_UNCORRECTABLE]} for six bad words")
        await row.check({Counter.ECC_UNCORRECTABLE: deltas[Counter.ECC_UNCORRECTABLE],
                         Counter.COMMANDS_FAILED: 1},
                        {FaultCode.ECC_SHADOW: 1})
        await mirror_degraded(bench, "uncorrectable shadow word", ROUTE)
    for spec in (ROUTE, ACL):
        completions = await bench.run([Descriptor.flush(spec.region)], pool=pool, label=f"flush {spec.region}")
        bench.expect(completions[0].reason == Reason.OK, f"flush: {completions[0]}")
    await bench.run([rule.insert() for rule in rules + [newcomer]], pool=pool, label="every rule again")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


def route(handle, prefix, length, region=0):
    """A route of an IPv4 region from its dotted-quad prefix."""
    value = int.from_bytes(bytes(int(part) for part in prefix.split(".")), "big")
    key, mask = prefix_key_mask(32, value >> (32 - length), length)
    return RuleSpec(region, handle, key, mask, 0x71000000 | handle, 0, length)


async def spoil_free_list(bench, used_rows, count=1):
    """Make the first `count` trie rows above the used ones uncorrectable (two
    flips in the first word of each); returns the rows. Rows below the used
    ones are left alone, since a region's root may sit there. Which free node
    comes next is the block's choice, so a test that finds no word met says
    that the stimulus missed the head of the free list."""
    high = max(used_rows)
    rows = [row for row in range(high + 1, high + 1 + count) if row < NODE_COUNT]
    for row in rows:
        await bench.ram_double(RamAccess.TRIE, row, every_word=False)
    bench.log.info("trie rows up to %d in use, free rows %s made uncorrectable", high, rows)
    return rows


async def check_nothing_degraded(bench, label):
    for region, cfg in enumerate(bench.model.regions):
        if cfg.enable:
            status = await bench.env.region_status(region)
            bench.expect(not status & (REGION_DEGRADED | REGION_FAIL_CLOSED),
                         f"{label}: region {region} status 0x{status:x}, expected neither degraded "
                         f"nor fail-closed")


@cocotb.test()
async def test_trie_full(dut):
    """TRIE_FULL from the top level. 8,192 nodes hold any 4,096 routes, so the
    refusal is reached through the set-aside free list: an uncorrectable free
    trie node word fails the route INSERT that meets it with ECC_ERROR (one
    ECC_TRIE record without a region, nothing degraded, nothing changed), and
    later route inserts use only the nodes that deletes free. With no delete,
    after a prefix with rules on both sides is deleted (it stays as the branch
    node) and after one with rules on one side is deleted, every route INSERT
    completes TRIE_FULL, counts COMMANDS_REJECTED, queues no fault record and
    leaves the trie RAM, the device and USED as they were, while ACL inserts go
    on. Two deleted leaves free two nodes and the refused INSERT goes in."""
    bench = FaultBench(dut, "test_trie_full", latency=3, seed=305, budget=2_000_000)
    env = bench.env
    rng = bench.rng
    small = RegionSpec(0, base=0, size=64, key_width=32, default_action=0xD0000000,
                       fail_action=0xF0000000)
    two_sided = route(800, "10.0.0.0", 8)
    one_sided = route(801, "10.1.0.0", 16)
    leaf_under_one = route(802, "10.1.1.0", 24)
    pair_parent = route(803, "10.200.0.0", 16)
    leaf_a = route(804, "10.200.1.0", 24)
    leaf_b = route(805, "10.200.129.0", 24)
    lone_a = route(806, "172.16.1.0", 24)
    lone_b = route(807, "172.16.2.0", 24)
    routes = [two_sided, one_sided, leaf_under_one, pair_parent, leaf_a, leaf_b, lone_a, lone_b]
    refused = route(810, "10.1.2.0", 24)
    second = route(811, "192.168.7.0", 24)
    assign_probes(routes + [refused, second], rng, 32)
    acls = acl_rules(rng)[:6]
    pool = clean_pool(rule_pool(routes + [refused, second] + acls, 32, rng, extra_tables=()))
    await bench.bring_up([small, ACL], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.enable_interrupts()
    initial = await env.rams.dump(RamAccess.TRIE)
    await bench.run([rule.insert() for rule in routes + acls[:4]], pool=pool, label="rules")
    used_rows, _ = await bench.ram_rows_changed(RamAccess.TRIE, initial)
    await spoil_free_list(bench, used_rows)

    # The route INSERT that meets the word fails and changes nothing
    async with Row(bench, "INSERT meets an uncorrectable free-list word") as row:
        used = (await env.region_status(small.region)) >> 16 & 0x1FFF
        completions = await bench.run_faulty([refused.insert(), refused.read()], pool=pool,
                                             ecc_fault=True)
        bench.expect(completions[0].reason == Reason.ECC_ERROR and completions[1].reason == Reason.UNKNOWN_HANDLE,
                     f"INSERT then READ: {[str(c) for c in completions]} (an OK INSERT means that "
                     f"the spoiled rows were not the head of the free list)")
        _, taken = await row.check({Counter.ECC_UNCORRECTABLE: 1, Counter.COMMANDS_FAILED: 1,
                                    Counter.COMMANDS_REJECTED: 1},
                                   {FaultCode.ECC_TRIE: 1})
        bench.expect(all(not record.region_valid for record in taken),
                     f"ECC_TRIE of a free node names a region: {[str(r) for r in taken]}")
        await check_nothing_degraded(bench, "after the free-list word")
        after = (await env.region_status(small.region)) >> 16 & 0x1FFF
        bench.expect(after == used, f"USED {after} after the failed INSERT, was {used}")
    bench.model.set_trie_aside()
    await bench.check_device()

    # Route inserts are refused while deletes have freed fewer than two nodes
    cases = (("no delete", []), ("prefix with rules on both sides deleted", [two_sided.delete()]),
             ("prefix with rules on one side deleted", [one_sided.delete()]))
    for label, deletes in cases:
        if deletes:
            await bench.run(deletes, pool=pool, label=label)
        async with Row(bench, f"TRIE_FULL, {label}") as row:
            trie = await env.rams.dump(RamAccess.TRIE)
            status = await env.region_status(small.region)
            descriptors = [refused.insert(), second.insert(), refused.read(), acls[4].insert()]
            completions = await bench.run(descriptors, pool=pool, label=f"inserts, {label}")
            reasons = [c.reason for c in completions]
            bench.expect(reasons == [Reason.TRIE_FULL, Reason.TRIE_FULL, Reason.UNKNOWN_HANDLE, Reason.OK],
                         f"{label}: {[str(c) for c in completions]}")
            changed, _ = await bench.ram_rows_changed(RamAccess.TRIE, trie)
            bench.expect(not changed, f"{label}: trie rows {changed[:8]} changed by refused inserts")
            await row.check({Counter.COMMANDS_REJECTED: 3}, {})
            deltas = bench.deltas(row.before, await bench.counters())
            bench.expect(deltas[Counter.COMMANDS_OK] == 1, f"{label}: COMMANDS_OK moved by {deltas[Counter.COMMANDS_OK]}")
            irq = await env.csr_read(Csr.IRQ_STATUS)
            bench.expect(irq & IRQ_COMPLETION, f"{label}: IRQ_STATUS 0x{irq:x} without COMPLETION")
            after = await env.region_status(small.region)
            bench.expect(after == status, f"{label}: REGION_STATUS 0x{after:x}, was 0x{status:x}")
        await bench.run([acls[4].delete()], pool=pool, label="ACL rule out again")
        await bench.check_device()

    # Two deleted leaves free at least two nodes, so the refused INSERT goes in
    completions = await bench.run([leaf_a.delete(), lone_a.delete(), refused.insert()], pool=pool,
                                  label="two leaves out, the refused INSERT again")
    bench.expect([c.reason for c in completions] == [Reason.OK] * 3,
                 f"after two leaves were deleted: {[str(c) for c in completions]}")
    await check_nothing_degraded(bench, "end")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


# ----------------------------------------------------------------------------
# AXI errors during moves


@cocotb.test()
async def test_axi_errors_during_moves(dut):
    """SLVERR and DECERR on descriptor fetches among inserts that move rules,
    and on the completion write of a READ written while the next INSERT moves
    rules: the completion ring halts with the fault reported, and after the
    ring is enabled again the refused completion is written first, at entry 0,
    the held ones follow, all match the model and CMD_CONS reaches CMD_PROD."""
    bench = FaultBench(dut, "test_axi_errors_during_moves", latency=9, seed=306, budget=4_000_000)
    env = bench.env
    rules, pool = await setup(bench, regions=(ROUTE,), rule_count=8)
    await bench.configure(TINY)
    chain = tiny_chain(bench.rng)
    leaves = tiny_leaves(bench.rng)
    pool = pool + clean_pool(rule_pool(chain + leaves, 32, bench.rng, extra_tables=()))
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    await bench.run([rule.insert() for rule in chain], pool=pool, label="chain fills the tiny region")

    # Fetch errors among inserts that move the chain: each freeing DELETE takes
    # the shortest prefix, which sits at the top
    descriptors = [chain[0].delete(), leaves[0].insert(), chain[1].delete(), leaves[1].insert(),
                   chain[2].delete(), leaves[2].insert(), rules[0].read()]
    indices = bench.next_indices(len(descriptors))
    env.inject_read_error(env.cmd_entry_address(indices[2]), length=8, count=1)
    bench.inject_decerr(env.cmd_entry_address(indices[4]) + DESC_BYTES - 8, length=8, count=1)
    async with Row(bench, "fetch errors among moves") as row:
        await bench.start_searches(pool)
        submit_cycle = env.cycle
        completions = await env.run_commands(descriptors)
        collect_cycle = env.cycle
        await bench.stop_searches()
        bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle,
                                fetch_errors={2, 4})
        bench.fail(bench.checker.check())
        moved = sum(c.moves for c in completions)
        bench.expect(moved > 0, "no rule moved around the fetch errors")
        rejected = sum(1 for c in completions if c.reason not in (Reason.OK, Reason.DEVICE_ERROR,
                                                                  Reason.ECC_ERROR))
        await row.check({Counter.FETCH_ERRORS: 2, Counter.COMMANDS_REJECTED: rejected},
                        {FaultCode.FETCH_ERROR: 2})

    # Completion write errors, SLVERR then DECERR
    for kind in ("SLVERR", "DECERR"):
        live = sorted((bench.model.rule_by_handle(rule.handle) for rule in chain + leaves
                       if bench.model.rule_by_handle(rule.handle)), key=lambda rule: -rule.slot)
        top = next(rule for rule in chain + leaves if rule.handle == live[0].handle)
        mover = next((rule for rule in leaves if not bench.model.rule_by_handle(rule.handle)), top)
        descriptors = [top.read(), top.delete(), mover.insert()]
        indices = bench.next_indices(len(descriptors))
        address = env.cpl_entry_address(env.cpl_cons)
        if kind == "SLVERR":
            env.inject_write_error(address, length=DESC_BYTES, count=1)
        else:
            bench.inject_write_decerr(address, length=DESC_BYTES, count=1)
        async with Row(bench, f"completion write {kind} during moves") as row:
            submit_cycle = env.cycle
            await env.submit(descriptors)
            await env.wait_status(STATUS_CPL_HALTED, STATUS_CPL_HALTED, 100_000)
            await ClockCycles(dut.clk, 2000)
            prod = await env.csr_read(Csr.CPL_PROD)
            bench.expect(prod == env.cpl_cons, f"CPL_PROD moved to {prod} on a halted ring")
            err = await env.csr_read(Csr.ERR_STATUS)
            bench.expect(err & ERR_CPL_WRITE_ERROR, f"ERR_STATUS 0x{err:x}")
            await row.check({}, {FaultCode.CPL_WRITE_ERROR: 1})

        # Enable the completion ring again: the refused READ completion is
        # written first, at entry 0, and the other two follow it
        for entry in range(env.cpl_size):
            env.ram.write(env.cpl_entry_address(entry), bytes(DESC_BYTES))
        ctrl = await env.csr_read(Csr.CTRL)
        await env.csr_write(Csr.CTRL, (ctrl & ~CTRL_CPL_ENABLE) | CTRL_START)
        await env.csr_write(Csr.CTRL, ctrl | CTRL_START | CTRL_CPL_ENABLE | CTRL_CMD_ENABLE)
        env.cpl_cons = 0
        status = await env.csr_read(Csr.STATUS)
        bench.expect(not status & STATUS_CPL_HALTED, f"STATUS 0x{status:x} after the ring was enabled again")
        completions = await env.collect(len(descriptors), limit=100_000)
        bench.expect([c.index for c in completions] == indices,
                     f"{kind}: completion indices {[c.index for c in completions]} after the ring was "
                     f"enabled again, expected {indices} with the refused READ first")
        bench.check_completions(descriptors, indices, completions, submit_cycle, env.cycle)
        bench.fail(bench.checker.check())
        prod = await env.csr_read(Csr.CPL_PROD)
        cons = await env.csr_read(Csr.CMD_CONS)
        bench.expect(prod == len(descriptors), f"{kind}: CPL_PROD {prod}, expected {len(descriptors)}")
        bench.expect(cons == env.cmd_prod, f"{kind}: CMD_CONS {cons}, CMD_PROD {env.cmd_prod}")
        bench.log.info("%s: refused READ completion written first after the ring was enabled again, "
                       "CMD_CONS %d", kind, cons)
    await bench.read_all()
    await bench.check_device()
    bench.finish()


# ----------------------------------------------------------------------------
# Malformed descriptors and reset


def malformed(rng, rule):
    garbage = [Descriptor([rng.getrandbits(64) for _ in range(8)]) for _ in range(2)]
    return [rule.insert(handle=991).set_bit(7, 40), Descriptor.build(0x7F, 0, 992),
            Descriptor.insert(9, 993, 0, 0, 1)] + garbage


@cocotb.test()
async def test_malformed_ring_reset_with_moves_and_flushes(dut):
    """A ring of good inserts (many of them moving rules), FLUSH_REGIONs,
    deletes and malformed descriptors, with searches at full rate. First the
    ring runs whole and every completion and search is checked. Then the same
    ring runs again and the block is reset in the middle of it: a CSR read in
    the first cycle after reset and a lookup in the first ready cycle, then a
    new start runs the ring to its end and the state matches the model."""
    bench = FaultBench(dut, "test_malformed_ring_reset_with_moves_and_flushes", latency=8, seed=307,
                       budget=6_000_000)
    env = bench.env
    rng = bench.rng
    routes = route_rules(rng)[:24]
    chain = tiny_chain(rng)
    pool = clean_pool(rule_pool(routes + chain, 32, rng))
    regions = [ROUTE, TINY]
    await bench.bring_up(regions, pool=pool, global_fail_action=GLOBAL_FAIL)

    def ring():
        items = [rule.insert() for rule in routes[:12]]
        items += [rule.insert() for rule in chain[::-1]]
        items += malformed(rng, routes[0])
        items += [Descriptor.flush(TINY.region)] + [rule.insert() for rule in chain[:6]]
        items += [rule.delete() for rule in routes[:4]] + [rule.insert() for rule in routes[12:]]
        items += [Descriptor.flush(ROUTE.region), Descriptor.fence()]
        items += [rule.insert() for rule in routes[:6]]
        for position, bad in zip((5, 17, 26, 33, 40), malformed(rng, routes[1])):
            items.insert(position, bad)
        return items

    descriptors = ring()
    completions = await bench.run(descriptors, pool=pool, label="whole ring")
    moved = sum(c.moves for c in completions)
    bench.log.info("ring of %d commands, %d moves", len(descriptors), moved)
    await bench.check_device()

    # The same ring again from a clean start, with a reset in its middle
    completions = await bench.run([Descriptor.flush(ROUTE.region), Descriptor.flush(TINY.region)],
                                  pool=pool, label="flush both")
    descriptors = ring()
    await bench.start_searches(pool)
    await env.submit(descriptors)
    await ClockCycles(dut.clk, rng.randint(3000, 9000))
    reset_at = env.cycle
    await env.reset(cycles=6, keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"ID 0x{ident:08x} in the first cycle after reset")
    bench.expect(int(dut.lookup_ready.value) == 0, "lookup_ready high right after reset")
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
    for request, result in after:
        bench.checker.add_result(request.cycle, request.entry.table, request.entry.key, result.hit,
                                 result.action, result.status, result.slot)
    bench.fail(bench.checker.check())
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL)
    for spec in regions:
        await bench.configure(spec)
    await bench.setup_rings()
    await bench.run(ring(), pool=pool, label="ring after reset")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_completion_fields_after_fault(dut):
    """The completion of a failed command carries its index, opcode and
    handle, no READ fields, and the counters split OK, rejected and failed
    completions exactly."""
    bench = FaultBench(dut, "test_completion_fields_after_fault", latency=4, seed=308, budget=2_000_000)
    env = bench.env
    rules, pool = await setup(bench, regions=(ROUTE,), rule_count=6)
    extra = route_rules(bench.rng)[6:9]
    async with Row(bench, "OK, rejected and failed completions") as row:
        await env.device.force_parity(op=TcamOp.WRITE_DATA, perform=False)
        descriptors = [extra[0].insert(), rules[0].insert(), Descriptor.read(0, 4000), extra[1].insert()]
        completions = await bench.run_faulty(descriptors, pool=pool, device_fault=True)
        reasons = [c.reason for c in completions]
        failed = reasons.count(Reason.DEVICE_ERROR)
        ok = reasons.count(Reason.OK)
        rejected = len(reasons) - failed - ok
        bench.expect(failed == 1, f"reasons {reasons}")
        for cpl in completions:
            bench.expect(isinstance(cpl, Completion) and cpl.spare_bits == 0, f"spare bits in {cpl}")
        await row.check({Counter.COMMANDS_FAILED: failed, Counter.COMMANDS_REJECTED: rejected,
                         Counter.UPDATE_DEVICE_ERROR: 1},
                        {FaultCode.UPDATE_DEVICE_ERROR: 1})
        deltas = bench.deltas(row.before, await bench.counters())
        bench.expect(deltas[Counter.COMMANDS_OK] == ok, f"COMMANDS_OK moved by {deltas[Counter.COMMANDS_OK]}")
    bench.finish()

