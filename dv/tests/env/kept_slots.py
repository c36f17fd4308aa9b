# Helpers of the held slot tests

from atc_defs import KEY_MASK, KEY_WIDTH, Csr, RepairOutcome, Status
from command_bench import acl_rule, moves_from_ops
from env.records import (
    Counter,
    FaultCode,
    RegionCsr,
    TcamField,
    TcamOp,
    region_cfg_value,
    region_csr,
    search_word,
    tcam_mask_word,
)
from env.recovery import flip_together, record_is, used_of, wait_records

# Attempts of the retry rule of device errors
ATTEMPTS = 4

WRITES = (TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID)


def outcome_name(value):
    try:
        return RepairOutcome(value).name
    except ValueError:
        return str(value)


class HeldSlotWatch:
    """Every device op of a test, read from the testbench's op log, against
    the rule that a slot whose INVALIDATE failed every retry is written by no
    command until an INVALIDATE of it has been performed.

    The watch must see every op, so the test reads the log through feed()
    alone (FaultBench.wait_op keeps what it reads for take_ops).
    """

    def __init__(self, bench):
        self.bench = bench
        self.failed = {}
        self.held = {}
        self.ops = []
        self.violations = []

    def hold(self, slot, label):
        """Take a slot as held from now on, whatever its INVALIDATEs showed: a
        slot that the block keeps after a missing response, or after a single
        failure in the last pass of the start-up sweep."""
        self.held[slot] = self.ops[-1].cycle if self.ops else 0
        self.bench.log.info("%s: slot %d held", label, slot)

    def feed(self, label, commands=False):
        """Read the ops logged since the last call and check them; returns them.
        commands tells that only commands other than FLUSH_REGION ran, so an
        INVALIDATE of a held slot, which no repair issued, means that a command
        moved or deleted a slot that holds no rule."""
        ops = self.bench.take_ops()
        for op in ops:
            self.ops.append(op)
            if commands and op.op == TcamOp.INVALIDATE and op.index in self.held:
                message = (f"{label}: INVALIDATE {op.index} at cycle {op.cycle} by a command, while "
                           "the block keeps the slot with no rule in it")
                self.violations.append(message)
                self.bench.fail([message])
            if op.op == TcamOp.INVALIDATE and op.performed:
                self.failed.pop(op.index, None)
                if self.held.pop(op.index, None) is not None:
                    self.bench.log.info("%s: slot %d invalidated at cycle %d", label, op.index, op.cycle)
            elif op.op == TcamOp.INVALIDATE:
                count = self.failed.get(op.index, 0) + 1
                self.failed[op.index] = count
                if count >= ATTEMPTS:
                    self.held[op.index] = op.cycle
            elif op.op in WRITES and op.index in self.held:
                message = (f"{label}: {op.op.name} {op.index} at cycle {op.cycle} while the device may "
                           f"hold the slot valid: its INVALIDATE failed {ATTEMPTS} times up to cycle "
                           f"{self.held[op.index]} and none was performed since")
                self.violations.append(message)
                self.bench.fail([message])
        return ops

    def report(self):
        """Read the last ops and log the writes of held slots, which the
        bench's error log may have cut off behind earlier mismatches."""
        self.feed("end of test")
        if self.violations:
            self.bench.log.error("%d writes of slots that may be valid, first %s", len(self.violations),
                                 self.violations[:4])
        else:
            self.bench.log.info("no write of a slot before its INVALIDATE was performed (%d ops read)",
                                len(self.ops))

    def ops_at(self, slot, kinds, since=0):
        return [op for op in self.ops if op.index == slot and op.op in kinds and op.cycle >= since]


async def make_valid(bench, slot):
    """Set the device's valid bit of a free slot, with its parity bit, so the
    device holds a valid entry of stale words that the block does not know."""
    await flip_together(bench.env.device, slot, TcamField.VALID)
    entry = await bench.env.device.peek(slot)
    if not entry.valid or not entry.parity_ok:
        raise AssertionError(f"slot {slot} not made valid with good parity: {entry}")
    bench.log.info("device slot %d made valid behind the block's back", slot)


async def make_invalid(bench, slot):
    """Clear the device's valid bit of a slot behind the block's back."""
    await flip_together(bench.env.device, slot, TcamField.VALID)
    entry = await bench.env.device.peek(slot)
    if entry.valid or not entry.parity_ok:
        raise AssertionError(f"slot {slot} not made invalid with good parity: {entry}")


async def arm_failing_invalidates(bench, slot=None, count=ATTEMPTS):
    """The next `count` INVALIDATEs (of `slot` when given) answer the parity
    flag and are not executed."""
    await bench.env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=count, index=slot)
    bench.log.info("%d INVALIDATEs%s will fail", count, "" if slot is None else f" of slot {slot}")


def check_failed_invalidates(bench, label, ops, slot):
    """The stimulus took effect: exactly ATTEMPTS INVALIDATEs of the slot, none
    performed. Returns the cycle of the first one."""
    invalidates = [op for op in ops if op.index == slot and op.op == TcamOp.INVALIDATE]
    bench.expect(len(invalidates) == ATTEMPTS and not any(op.performed for op in invalidates),
                 f"{label}: INVALIDATEs of slot {slot}: {[(op.cycle, op.performed) for op in invalidates]}, "
                 f"expected {ATTEMPTS} failed ones")
    return invalidates[0].cycle if invalidates else None


async def run_with_device_fault(bench, watch, descriptors, pool, label):
    """Commands with a device fault armed and searches of `pool` on every
    cycle, checked by the model with DEVICE_ERROR allowed. Returns the
    completions and the device ops."""
    env = bench.env
    watch.feed(f"{label}: before")
    bench.log.info("%s: %d commands with a device fault armed", label, len(descriptors))
    if pool:
        await bench.start_searches(pool)
    indices = bench.next_indices(len(descriptors))
    submit_cycle = env.cycle
    completions = await env.run_commands(descriptors)
    collect_cycle = env.cycle
    if pool:
        await bench.stop_searches()
    bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle,
                            device_fault=True)
    ops = watch.feed(label)
    return completions, ops


async def run_checked(bench, watch, descriptors, pool, label):
    """bench.run, with the device ops fed to the watch."""
    watch.feed(f"{label}: before")
    completions = await bench.run(descriptors, pool=pool, label=label)
    ops = watch.feed(label)
    return completions, ops


async def check_used(bench, label, region, expected):
    """REGION_STATUS.USED against the model and against the count the
    specification gives for the case. Returns the status read."""
    status = await bench.env.region_status(region)
    used = used_of(status)
    modelled = bench.model.region_used(region)
    bench.expect(used == modelled, f"{label}: region {region} USED {used}, the model counts {modelled}")
    bench.expect(modelled == expected, f"{label}: the model counts {modelled} used slots in region "
                 f"{region}, the case gives {expected}")
    bench.log.info("%s: region %d REGION_STATUS 0x%08x, USED %d", label, region, status, used)
    return status


async def write_enable(bench, spec, enable, expected, label):
    """REGION_CFG write that sets or clears ENABLE, checked by the model and
    against the response the case gives. Returns the response."""
    value = region_cfg_value(enable, spec.acl, spec.key_width, spec.wide)
    resp = await bench.csr_write(region_csr(spec.region, RegionCsr.CFG), value)
    name = {0: "OKAY", 2: "SLVERR"}
    bench.expect(resp == expected, f"{label}: {'enable' if enable else 'disable'} of region "
                 f"{spec.region} answered {name.get(resp, resp)}, expected {name[expected]}")
    bench.log.info("%s: %s of region %d answered %s", label, "enable" if enable else "disable",
                   spec.region, name.get(resp, resp))
    return resp


async def set_up_disabled(bench, spec):
    """Write a region's registers with the region disabled."""
    await bench.configure(spec, enable=False)


def fill_rules(table, count, first_handle, action_base, key_base):
    """ACL rules of one priority, so any free slot is a legal place for each."""
    return [acl_rule(table, first_handle + n, 5, key_base + n, action_base + n, mask=0xFFFF)
            for n in range(count)]


async def wait_repair(bench, slot, limit, nth=0, poll=128):
    """The SCRUB_REPAIR record number `nth` of a slot among the records pulled
    and not taken, or None after `limit` cycles."""
    found = await wait_records(bench, record_is(FaultCode.SCRUB_REPAIR, slot), nth + 1, limit, poll)
    if len(found) <= nth:
        bench.fail([f"no SCRUB_REPAIR record number {nth + 1} for slot {slot} within {limit} cycles"])
        return None
    record = found[nth]
    bench.log.info("repair of slot %d: %s (%s)", slot, outcome_name(record.detail), record)
    return record


def check_repair(bench, label, record, slot, invalidate_failed, start=None, end=None):
    """Apply the repair of a slot that should be free to the model and
    compare the record's outcome and region with it."""
    region = bench.model.region_holding(slot)
    expected = bench.model.free_slot_repair(slot, invalidate_failed, start=start, end=end)
    if record is None:
        return expected
    bench.expect(record.detail == expected, f"{label}: repair of slot {slot} ended "
                 f"{outcome_name(record.detail)}, expected {expected.name}")
    if region is None:
        bench.expect(not record.region_valid, f"{label}: SCRUB_REPAIR of slot {slot}, which no "
                     f"enabled region holds, names a region: {record}")
    else:
        bench.expect(record.region_valid and record.region == region,
                     f"{label}: SCRUB_REPAIR of slot {slot} should name region {region}: {record}")
    return expected


def check_update_records(bench, label, records, slot, region):
    """The UPDATE_DEVICE_ERROR records of the failed INVALIDATEs of a repair:
    one per attempt, naming the enabled region that holds the slot, or no
    region (FAULT_HEAD0 bit 11 clear)."""
    found = [r for r in records if r.code == FaultCode.UPDATE_DEVICE_ERROR and r.slot == slot]
    bench.expect(len(found) == ATTEMPTS, f"{label}: {len(found)} UPDATE_DEVICE_ERROR records of "
                 f"slot {slot}, expected {ATTEMPTS}")
    for record in found:
        if region is None:
            bench.expect(not record.region_valid, f"{label}: UPDATE_DEVICE_ERROR of slot {slot}, "
                         f"which no enabled region holds, names a region: {record}")
        else:
            bench.expect(record.region_valid and record.region == region,
                         f"{label}: UPDATE_DEVICE_ERROR of slot {slot} should name region "
                         f"{region}: {record}")
        bench.expect(record.detail & 0x7 == TcamOp.INVALIDATE and not record.detail & 0x100,
                     f"{label}: UPDATE_DEVICE_ERROR detail 0x{record.detail:x}, expected an "
                     "INVALIDATE with a response")


def log_failed_checks(bench, limit=60):
    """Log the failed checks other than single search results, which the
    bench's error log may have cut off behind a run of search mismatches."""
    others = [error for error in bench.errors if not error.startswith("search cycle")]
    searches = len(bench.errors) - len(others)
    if not bench.errors:
        return
    bench.log.error("%d failed checks, %d of them search results; the others:", len(bench.errors), searches)
    for error in others[:limit]:
        bench.log.error("  %s", error)


async def start_records(bench):
    """Empty the fault queue and clear FAULT_OVERFLOW before records are checked."""
    await bench.pull_records()
    bench.take_records()
    await bench.env.csr_write(Csr.FAULT_OVERFLOW, 0)


async def check_no_overflow(bench, label):
    """A dropped fault record would leave a check of the records without its
    input, so any drop since start_records fails the test."""
    dropped = await bench.env.csr_read(Csr.FAULT_OVERFLOW)
    bench.expect(dropped == 0, f"{label}: {dropped} fault records dropped, so the records "
                 "cannot be checked")


# ----------------------------------------------------------------------------
# Kept slots inside bands and from the start-up sweep


# Mask word that compares every bit of a narrow entry
FULL_MASK_WORD = tcam_mask_word(KEY_MASK)


def narrow_words(key, region):
    """Data and mask words of a narrow entry that matches one key of a region."""
    return search_word(key, region), FULL_MASK_WORD


def wide_words(key, region):
    """Head and tail (data, mask) words of a pair that matches one 280-bit key."""
    head = search_word(key >> KEY_WIDTH, region)
    tail = (1 << (KEY_WIDTH + 3)) | search_word(key, region)
    return (head, FULL_MASK_WORD), (tail, FULL_MASK_WORD)


async def plant_entry(bench, slot, words, label):
    """Make the device hold a slot valid with the given (data, mask) words,
    behind the block's back."""
    data, mask = words
    await bench.env.device.set_entry(slot, data, mask, valid=True)
    bench.log.info("%s: device slot %d valid with data 0x%x mask 0x%x", label, slot, data, mask)


async def fail_repairs(bench, watch, slots, label, limit=120_000):
    """The scrub finds each slot (valid in the device) where it should be
    free, and every INVALIDATE of its repair fails and is not performed. Each
    repair ends FAILED. A slot outside every enabled region is kept as a stray
    slot with no region named, and one inside a region is kept in its USED
    with the region degraded and fail-closed. The device still holds them
    valid."""
    env = bench.env
    regions = {slot: bench.model.region_holding(slot) for slot in slots}
    inside = sum(1 for region in regions.values() if region is not None)
    watch.feed(f"{label}: before the repairs")
    await start_records(bench)
    before = await bench.counters()
    await arm_failing_invalidates(bench, slots[0] if len(slots) == 1 else None, ATTEMPTS * len(slots))
    await bench.set_scrub(True)
    found = await wait_records(bench, lambda r: r.code == FaultCode.SCRUB_REPAIR and r.slot in slots,
                               len(slots), limit, poll=128)
    await bench.set_scrub(False)
    records = bench.take_records()
    ops = watch.feed(f"{label}: repairs")
    bench.expect(sorted(r.slot for r in found) == sorted(slots),
                 f"{label}: SCRUB_REPAIR records {[str(r) for r in found]}, expected one for each of {slots}")
    for record in found:
        first = check_failed_invalidates(bench, f"{label}: slot {record.slot}", ops, record.slot)
        check_repair(bench, f"{label}: slot {record.slot}", record, record.slot, invalidate_failed=True,
                     start=first, end=env.cycle)
        check_update_records(bench, f"{label}: slot {record.slot}", records, record.slot,
                             regions[record.slot])
    bench.check_record_codes(f"{label}: failed repairs", records,
                             {FaultCode.UPDATE_DEVICE_ERROR: ATTEMPTS * len(slots),
                              FaultCode.SCRUB_REPAIR: len(slots), FaultCode.INVALIDATE_FAILED: inside},
                             allowed=(FaultCode.SCRUB_MISMATCH,))
    pending = env.device.pending()
    bench.expect(not pending, f"{label}: armed INVALIDATE faults never fired (0x{pending:x})")
    await env.device.clear_faults()
    await check_no_overflow(bench, f"{label}: failed repairs")
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas(f"{label}: failed repairs", deltas,
                               {Counter.UPDATE_DEVICE_ERROR: ATTEMPTS * len(slots), Counter.SCRUB_REPAIRS: 0},
                               quiet=(Counter.COMMANDS_OK, Counter.COMMANDS_FAILED))
    strays = [slot for slot in slots if regions[slot] is None]
    bench.expect(all(slot in bench.model.stray for slot in strays),
                 f"{label}: the model keeps stray slots {bench.model.stray}, expected {strays} among them")
    for slot in slots:
        entry = await env.device.peek(slot)
        bench.expect(entry.valid, f"{label}: slot {slot} invalid after INVALIDATEs that were not performed")


async def clean_repairs(bench, watch, slots, label, limit=120_000):
    """The scrub finds each kept slot valid in the device where it should be
    free, and its repair INVALIDATE is answered cleanly: outcome INVALIDATED,
    and the slot is free again."""
    env = bench.env
    watch.feed(f"{label}: before the repairs")
    await start_records(bench)
    before = await bench.counters()
    await bench.set_scrub(True)
    found = await wait_records(bench, lambda r: r.code == FaultCode.SCRUB_REPAIR and r.slot in slots,
                               len(slots), limit, poll=128)
    await bench.set_scrub(False)
    bench.take_records()
    ops = watch.feed(f"{label}: repairs")
    bench.expect(sorted(r.slot for r in found) == sorted(slots),
                 f"{label}: SCRUB_REPAIR records {[str(r) for r in found]}, expected one for each of {slots}")
    for record in found:
        check_repair(bench, f"{label}: slot {record.slot}", record, record.slot, invalidate_failed=False,
                     start=env.cycle, end=env.cycle)
        done = [op for op in ops if op.index == record.slot and op.op == TcamOp.INVALIDATE and op.performed]
        bench.expect(done, f"{label}: no INVALIDATE of slot {record.slot} performed by its repair")
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas(f"{label}: clean repairs", deltas, {Counter.SCRUB_REPAIRS: len(slots)},
                               quiet=(Counter.UPDATE_DEVICE_ERROR, Counter.COMMANDS_OK))


def kept_answer_is_closed(bench, table, key):
    """True when the model's only answer for the key is the fail-closed one of
    a hit at a kept slot."""
    options = bench.model.expect_lookup(table, key)
    return bool(options) and all(option.status == Status.FAIL_CLOSED for option in options)


async def search_kept(bench, pool, label, keys=(), count=300):
    """Searches with no command running, checked by the model, with the
    FAIL_CLOSED_RESULTS and SEARCHES counters. keys lists (table, key) pairs
    that the model expects to fail closed at a kept slot: each must have been
    searched and answered FAIL_CLOSED at least once."""
    closed_keys = [(table, key) for table, key in keys if kept_answer_is_closed(bench, table, key)]
    before = await bench.counters()
    batch = await bench.search(pool, count=count)
    deltas = bench.deltas(before, await bench.counters())
    results = [result for _, result in batch.pairs()]
    closed = sum(1 for result in results if result.status == Status.FAIL_CLOSED)
    bench.check_counter_deltas(label, deltas, {Counter.FAIL_CLOSED_RESULTS: closed,
                                               Counter.SEARCHES: len(results)})
    requests = bench.last_requests if bench.pairer is not None else [
        (request, result) for request, result in batch.pairs()]
    for table, key in closed_keys:
        seen = [result.status for request, result in requests if _request_key(request) == (table, key)]
        bench.expect(Status.FAIL_CLOSED in seen,
                     f"{label}: key 0x{key:x} of table {table}, whose lowest match is a kept slot, "
                     f"answered {sorted(set(seen))} in {len(seen)} searches")
    bench.log.info("%s: %d searches, %d failed closed, %d keys meet a kept slot first", label,
                   len(results), closed, len(closed_keys))
    return batch


def _request_key(request):
    """(table, key) of a narrow request from the batch, or of a paired wide one."""
    if hasattr(request, "issue_cycle"):
        return request.table, request.key
    entry = request.entry
    return (entry.table, entry.key) if entry is not None else (None, None)


async def check_kept_device(bench, label, ranges):
    """Device slots of the given (first, end) ranges and every kept slot
    against the model: a rule's words, valid, at its slot; a kept slot's
    planted words, still valid; every other slot invalid. A kept slot whose
    words the model does not know is not compared."""
    entries = await bench.env.device.dump()
    model = bench.model
    kept = model.kept_slots()
    slots = set(kept)
    for first, end in ranges:
        slots.update(range(first, end))
    wrong = []
    for slot in sorted(slots):
        entry = entries[slot]
        found = bench.slot_words(slot)
        if found is not None:
            rule, data, mask = found
            if not entry.valid or (entry.data, entry.mask) != (data, mask):
                wrong.append(f"slot {slot}: valid {int(entry.valid)} data 0x{entry.data:x} mask "
                             f"0x{entry.mask:x}, expected handle {rule.handle}")
        elif slot in kept:
            words = model.kept_words.get(slot, ())
            if words is None:
                continue
            if words and (not entry.valid or (entry.data, entry.mask) != words):
                wrong.append(f"kept slot {slot}: valid {int(entry.valid)} data 0x{entry.data:x} mask "
                             f"0x{entry.mask:x}, expected its planted words untouched")
        elif entry.valid:
            wrong.append(f"slot {slot}: valid with data 0x{entry.data:x} mask 0x{entry.mask:x}, but it "
                         "holds no rule and is not kept")
    bench.fail([f"{label}: device {text}" for text in wrong[:16]])
    for region in range(len(model.rules)):
        bench.fail([f"{label}: {text}" for text in model.ordering_errors(region)])
    bench.log.info("%s: %d device slots compared, %d wrong", label, len(slots), len(wrong))


def moves_touching(ops, slots, wide=False):
    """Moves seen in an op log whose source or target is one of the slots."""
    return [move for move in moves_from_ops(ops, wide) if set(move) & set(slots)]


class SweepFaults:
    """Faults on the INVALIDATEs of the start-up sweep, pass by pass.

    plan maps a slot to its four passes, each None (clean), "parity" (the
    parity flag, not performed) or "drop" (performed, response lost). The
    device arms one fault of a kind at a time, so the faults are armed one
    after the other in the order the sweep meets them, each only after the
    sweep has passed its slot in the pass before. run() goes as a task from
    before START until the last fault has fired.
    """

    PASSES = 4

    def __init__(self, bench, plan):
        self.bench = bench
        self.plan = {slot: tuple(kinds) for slot, kinds in plan.items()}
        self.counts = {}
        self.armed = []

    def _count(self, op, slot=None, wanted=None):
        if op.op == TcamOp.INVALIDATE:
            self.counts[op.index] = self.counts.get(op.index, 0) + 1
            return op.index == slot and self.counts[op.index] >= wanted
        return False

    async def _reach(self, slot, wanted, limit):
        """Wait until the sweep has issued `wanted` INVALIDATEs of slot."""
        if self.counts.get(slot, 0) >= wanted:
            return
        await self.bench.wait_op(lambda op: self._count(op, slot, wanted), limit,
                                 what=f"INVALIDATE number {wanted} of slot {slot}")

    async def run(self, limit=60_000):
        bench = self.bench
        device = bench.env.device
        first = await bench.wait_op(lambda op: self._count(op) or op.op == TcamOp.INVALIDATE, limit,
                                    what="first INVALIDATE of the sweep")
        second = await bench.wait_op(lambda op: self._count(op) or op.op == TcamOp.INVALIDATE, limit,
                                     what="second INVALIDATE of the sweep")
        rising = second.index > first.index
        events = sorted(((number, slot, kinds[number]) for slot, kinds in self.plan.items()
                         for number in range(self.PASSES) if kinds[number]),
                        key=lambda item: (item[0], item[1] if rising else -item[1]))
        for number, slot, kind in events:
            await self._reach(slot, number, limit)
            if kind == "parity":
                await device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=1, index=slot)
            else:
                await device.drop_response(op=TcamOp.INVALIDATE, count=1, index=slot)
            self.armed.append((number, slot, kind))
            await self._reach(slot, number + 1, limit)
        await device.wait_fired(limit=100)

    def check(self, ops, label):
        """The stimulus landed: each planned slot met one INVALIDATE a pass,
        performed unless its pass has the parity flag. Returns the slots that
        failed in the last pass."""
        bench = self.bench
        for slot, kinds in self.plan.items():
            seen = [op.performed for op in ops if op.op == TcamOp.INVALIDATE and op.index == slot]
            wanted = [kind != "parity" for kind in kinds]
            bench.expect(seen == wanted, f"{label}: INVALIDATEs of slot {slot} performed {seen}, the "
                         f"plan {list(kinds)} wants {wanted}")
        return sorted(slot for slot, kinds in self.plan.items() if kinds[-1])


def sweep_passes(ops, slots=(0, 2047, 4095)):
    """INVALIDATEs of a few slots that no fault touches: the number of passes."""
    return [sum(1 for op in ops if op.op == TcamOp.INVALIDATE and op.index == slot) for slot in slots]
