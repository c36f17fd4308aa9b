# Helpers of the stray slot hit and region disable race tests

from dataclasses import dataclass, field

from cocotb.triggers import ClockCycles

from atc_defs import (
    RESP_OKAY,
    RESP_SLVERR,
    Csr,
    Descriptor,
    Opcode,
    Reason,
    RepairOutcome,
    Status,
)
from atc_model import Answer
from env import clock_edges
from env.records import (
    KEY_WIDTH,
    Counter,
    FaultCode,
    RegionCsr,
    TcamField,
    TcamOp,
    region_cfg_value,
    region_csr,
    search_word,
    wide_head_word,
    wide_tail_word,
)
from env.recovery import flip_together, wait_records

# Every bit of a device word compared, bit 143 and the region field included
WORD_BITS = KEY_WIDTH + 4
ALL_ONES = (1 << WORD_BITS) - 1

# Attempts of the retry rule of device errors
ATTEMPTS = 4

# Scrub waits, in cycles: two passes with no searches, with margin
PASS_LIMIT = 240_000

WRITES = (TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID, TcamOp.INVALIDATE)


def reason_name(code):
    try:
        return Reason(code).name
    except ValueError:
        return f"0x{code:02x}"


def status_name(code):
    try:
        return Status(code).name
    except ValueError:
        return str(code)


def resp_name(resp):
    return {RESP_OKAY: "OKAY", RESP_SLVERR: "SLVERR"}.get(resp, str(resp))


# ----------------------------------------------------------------------------
# Device slots that hold no rule of the block


async def plant_word(bench, slot, data, mask):
    """Write a slot's data and mask words behind the block's back and set it
    valid last, each bit flipped with its parity bit, so no search meets the
    slot half written or with a parity error."""
    device = bench.env.device
    entry = await device.peek(slot)
    for field_name, old, new in ((TcamField.DATA, entry.data, data), (TcamField.MASK, entry.mask, mask)):
        changed = old ^ new
        for bit in range(WORD_BITS):
            if changed >> bit & 1:
                await flip_together(device, slot, field_name, bit)
    if not entry.valid:
        await flip_together(device, slot, TcamField.VALID)
    entry = await device.peek(slot)
    if not (entry.valid and entry.parity_ok and entry.data == data and entry.mask == mask):
        raise AssertionError(f"slot {slot} not planted: {entry}")
    bench.log.info("device slot %d made valid with data 0x%036x", slot, data)


async def plant_narrow(bench, slot, region, key, mask=ALL_ONES):
    await plant_word(bench, slot, search_word(key, region), mask)


async def plant_pair(bench, head, region, key):
    """A valid pair at (head, head + 1) that a wide search of `key` in
    `region` matches, tail first."""
    await plant_word(bench, head + 1, wide_tail_word(key, region), ALL_ONES)
    await plant_word(bench, head, wide_head_word(key, region), ALL_ONES)


@dataclass
class ForeignSlots:
    """Device slots that the test made valid and that hold no rule, with their
    contents as the device holds them (read back before each check)."""

    bench: object
    slots: list = field(default_factory=list)
    entries: dict = field(default_factory=dict)

    def add(self, *slots):
        self.slots += [slot for slot in slots if slot not in self.slots]

    async def refresh(self):
        self.entries = {slot: await self.bench.env.device.peek(slot) for slot in self.slots}

    def narrow_hit(self, region, key):
        word = search_word(key, region)
        hits = [slot for slot, entry in self.entries.items() if entry.matches(word)]
        return min(hits) if hits else None

    def wide_hit(self, region, key):
        head_word = wide_head_word(key, region)
        tail_word = wide_tail_word(key, region)
        hits = [slot for slot, entry in self.entries.items()
                if slot % 2 == 0 and slot + 1 in self.entries and entry.matches(head_word)
                and self.entries[slot + 1].matches(tail_word)]
        return min(hits) if hits else None


def lowest_rule(model, region, key):
    slots = [rule.slot for rule in model.rules[region].values() if rule.matches(key)]
    return min(slots) if slots else None


def expected_answers(bench, foreign, table, key, wide=False):
    """Answers of one clean search, from the specification's result table.
    The device answers the lowest valid matching slot. When that slot holds no
    rule of the region (outside its range, or a kept slot inside it), the
    result is the region's fail action with FAIL_CLOSED, unless an earlier row
    (no table, fail-closed region, flush) decides. Returns (answers, why)."""
    model = bench.model
    options = model.expect_lookup(table, key)
    region = model.table_map[table]
    cfg = model.regions[region]
    if not cfg.enable or cfg.fail_closed or cfg.flush_active:
        return options, "earlier row"
    stray = foreign.wide_hit(region, key) if wide else foreign.narrow_hit(region, key)
    rule = lowest_rule(model, region, key)
    if stray is not None and (rule is None or stray < rule):
        return frozenset({Answer(0, cfg.fail_action, Status.FAIL_CLOSED, 0)}), f"slot {stray}"
    return options, "rule" if rule is not None else "miss"


def request_key(request):
    """(table, key, wide) of a request from LookupBatch.pairs()."""
    beats = request.beats or []
    if len(beats) == 2 and beats[0].more:
        return beats[1].table, beats[0].key_half << KEY_WIDTH | beats[1].key_half, True
    return request.entry.table, request.entry.key, False


async def check_searches(bench, foreign, pool, count, label):
    """Search the pool with no command running and check every result against
    expected_answers, the counters SEARCHES, FAIL_CLOSED_RESULTS, ACTION_ECC
    and WIDE_SEARCHES, and that no fault record was queued. Returns the
    number of results by (table, key, cause)."""
    env = bench.env
    await foreign.refresh()
    await bench.pull_records()
    bench.take_records()
    before = await bench.counters()
    await env.lookups.load_pool(pool)
    batch = await env.lookups.run(count=count, random_order=True, seed=bench.rng.getrandbits(31) + 1)
    after = await bench.counters()
    records = await bench.pull_records()
    bench.take_records()
    if batch.lost or batch.orphans or batch.pending:
        bench.fail([f"{label}: {len(batch.lost)} lookups lost, {len(batch.orphans)} orphans, "
                    f"{len(batch.pending)} pending"])
    tally = {}
    closed = 0
    wide_count = 0
    wrong = []
    for request, result in batch.pairs():
        table, key, wide = request_key(request)
        wide_count += wide
        options, why = expected_answers(bench, foreign, table, key, wide)
        seen = (result.hit, result.action, result.status)
        if not any(bench.model.answer_matches(option, result.hit, result.action, result.status,
                                              result.slot, True) for option in options):
            shown = sorted((o.hit, hex(o.action), status_name(o.status), o.slot) for o in options)
            wrong.append(f"{label}: table {table} key 0x{key:x} at cycle {request.cycle}: hit "
                         f"{seen[0]} slot {result.slot} action 0x{seen[1]:08x} status "
                         f"{status_name(seen[2])}, expected {shown} ({why})")
        closed += any(option.status == Status.FAIL_CLOSED for option in options)
        tally[(table, key, why)] = tally.get((table, key, why), 0) + 1
    bench.fail(wrong[:12])
    if len(wrong) > 12:
        bench.fail([f"{label}: {len(wrong) - 12} more wrong results"])
    deltas = bench.deltas(before, after)
    results = len(batch.pairs())
    bench.check_counter_deltas(label, deltas, {
        Counter.SEARCHES: results,
        Counter.FAIL_CLOSED_RESULTS: closed,
        Counter.ACTION_ECC: 0,
        Counter.WIDE_SEARCHES: wide_count,
        Counter.KEY_PARITY: 0,
        Counter.SEARCH_DEVICE_ERROR: 0,
    })
    bench.check_record_codes(label, records, {FaultCode.ECC_ACTION: 0})
    bench.log.info("%s: %d results, %d of them fail-closed by the specification, %d wrong", label,
                   results, closed, len(wrong))
    return tally


def expect_searched(bench, tally, table, key, cause, label):
    """At least one search of (table, key) met `cause` (a slot, 'rule' or 'miss')."""
    count = sum(number for (t, k, why), number in tally.items() if t == table and k == key and why == cause)
    bench.expect(count > 0, f"{label}: no search of table {table} key 0x{key:x} met {cause}")


async def fail_repairs(bench, slots, label):
    """The scrub finds every slot of `slots` valid where it should be free,
    and every INVALIDATE of their repairs answers the parity flag and is not
    executed. Each repair ends FAILED and the slot is kept (stray, or counted
    in the enabled region that holds it). Checks the records, counters and
    device ops; returns the records."""
    env = bench.env
    await bench.pull_records()
    bench.take_records()
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    env.device.read_ops()
    before = await bench.counters()
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=ATTEMPTS * len(slots))
    await bench.set_scrub(True)
    found = await wait_records(bench, lambda r: r.code == FaultCode.SCRUB_REPAIR and r.slot in slots,
                               len(slots), PASS_LIMIT, poll=256)
    await bench.set_scrub(False)
    records = bench.take_records()
    ops = env.device.read_ops()
    bench.expect(len(found) == len(slots), f"{label}: {len(found)} of {len(slots)} repairs seen: "
                 f"{[str(r) for r in found]}")
    regions = {slot: bench.model.region_holding(slot) for slot in slots}
    for record in found:
        slot = record.slot
        outcome = bench.model.free_slot_repair(slot, invalidate_failed=True, start=env.cycle, end=env.cycle)
        bench.expect(record.detail == outcome == RepairOutcome.FAILED,
                     f"{label}: repair of slot {slot} ended {record.detail}, expected FAILED")
        invalidates = [op for op in ops if op.index == slot and op.op == TcamOp.INVALIDATE]
        bench.expect(len(invalidates) == ATTEMPTS and not any(op.performed for op in invalidates),
                     f"{label}: INVALIDATEs of slot {slot} {[(op.cycle, op.performed) for op in invalidates]}, "
                     f"expected {ATTEMPTS} failed ones")
        bench.expect(any(r.code == FaultCode.SCRUB_MISMATCH and r.slot == slot for r in records),
                     f"{label}: no SCRUB_MISMATCH record of slot {slot}")
        updates = [r for r in records if r.code == FaultCode.UPDATE_DEVICE_ERROR and r.slot == slot]
        bench.expect(len(updates) == ATTEMPTS, f"{label}: {len(updates)} UPDATE_DEVICE_ERROR records of "
                     f"slot {slot}, expected {ATTEMPTS}")
        if regions[slot] is None:
            bench.expect(not record.region_valid, f"{label}: repair record of stray slot {slot} names a "
                         f"region: {record}")
    others = [op for op in ops if op.index not in slots and op.op in WRITES]
    bench.expect(not others, f"{label}: device writes of other slots during the repairs: {others[:6]}")
    pending = env.device.pending()
    bench.expect(not pending, f"{label}: armed INVALIDATE faults never fired (0x{pending:x})")
    await env.device.clear_faults()
    stray = sum(region is None for region in regions.values())
    bench.check_record_codes(label, records, {
        FaultCode.UPDATE_DEVICE_ERROR: ATTEMPTS * len(slots),
        FaultCode.SCRUB_REPAIR: len(slots),
        FaultCode.INVALIDATE_FAILED: len(slots) - stray,
    }, allowed=(FaultCode.SCRUB_MISMATCH,))
    dropped = await env.csr_read(Csr.FAULT_OVERFLOW)
    bench.expect(dropped == 0, f"{label}: {dropped} fault records dropped")
    deltas = bench.deltas(before, await bench.counters())
    bench.check_counter_deltas(label, deltas, {Counter.UPDATE_DEVICE_ERROR: ATTEMPTS * len(slots),
                                               Counter.SCRUB_REPAIRS: 0})
    bench.log.info("%s: %d repairs failed, stray slots now %s", label, len(found), bench.model.stray)
    return records


def log_other_errors(bench, limit=60):
    """Log the failed checks other than single search results, which the
    bench's error log may have cut off behind a run of search mismatches."""
    others = [error for error in bench.errors if " at cycle " not in error]
    if others:
        bench.log.error("%d failed checks, %d of them not single search results:", len(bench.errors),
                        len(others))
    for error in others[:limit]:
        bench.log.error("  %s", error)


# ----------------------------------------------------------------------------
# A region disable against a command of the region


@dataclass
class RaceOutcome:
    """One run of a command against a disable sent `delay` cycles after the
    CMD_PROD write that posted it."""

    delay: int
    resp: int
    reasons: list
    posted: int
    issued: int
    answered: int
    fetched: int
    written: int
    ops: list
    violation: str = ""


def _cycles_of(log, addresses, since):
    return [cycle for cycle, address in log if address in addresses and cycle >= since]


class DisableRace:
    """Posts one command (or a wide command with its EXTENSION) for a region,
    sends a REGION_CFG write that clears ENABLE and keeps the other fields
    `delay` cycles after the CMD_PROD write, and judges the two by the
    specification: a disable is refused while the execute stage holds a
    command for the region (from the cycle after its entry) or while USED is
    not 0, and one that takes effect at or before the entry cycle makes the
    command complete TABLE_INVALID with nothing changed. The model then
    checks both in the order in which they took effect."""

    def __init__(self, bench, spec, pool=None):
        self.bench = bench
        self.spec = spec
        self.pool = pool
        self.outcomes = []
        self.violations = []

    @property
    def cfg_address(self):
        return region_csr(self.spec.region, RegionCsr.CFG)

    def cfg_value(self, enable):
        spec = self.spec
        return region_cfg_value(enable, spec.acl, spec.key_width, spec.wide)

    def region_slots(self):
        return range(self.spec.base, self.spec.base + self.spec.size)

    # Pre-state

    async def enable(self, label):
        """Enable the region again if the model holds it disabled."""
        if not self.bench.model.regions[self.spec.region].enable:
            resp = await self.bench.csr_write(self.cfg_address, self.cfg_value(True))
            self.bench.expect(resp == RESP_OKAY, f"{label}: enable again answered {resp_name(resp)}")

    async def resync(self, label):
        """After a violation the block and the model hold different tables:
        enable the region and flush it, which empties it in both."""
        bench = self.bench
        await self.enable(label)
        cpls = await bench.run([Descriptor.flush(self.spec.region)], label=f"{label}: flush to resynchronise")
        bench.expect(cpls[0].reason == Reason.OK, f"{label}: flush {cpls[0]}")

    # One race

    async def _post(self, descriptors):
        env = self.bench.env
        for desc in descriptors:
            env.ram.write(env.cmd_entry_address(env.cmd_prod), desc.to_bytes())
            env.submitted[env.cmd_prod] = env.cycle
            env.cmd_prod = (env.cmd_prod + 1) % (2 * env.cmd_size)
        await env.csr_write(Csr.CMD_PROD, env.cmd_prod)

    async def run(self, descriptors, delay, label, searches=True):
        bench = self.bench
        env = bench.env
        spec = self.spec
        descriptors = list(descriptors)
        opcode = descriptors[0].opcode
        env.device.read_ops()
        bench.expected_ops = []
        if searches and self.pool:
            await env.lookups.start(rate=1.0, random_order=True, seed=bench.rng.getrandbits(31) + 1)
        indices = bench.next_indices(len(descriptors))
        submit_cycle = env.cycle
        await self._post(descriptors)
        posted = env.cycle
        if delay:
            await clock_edges(bench.dut.clk, delay)
        issued = env.cycle
        resp = await env.csr_write_resp(self.cfg_address, self.cfg_value(False))
        answered = env.cycle
        completions = await env.collect(len(descriptors))
        collect_cycle = env.cycle
        ops = env.device.read_ops()

        # Find the fetch end of the last entry and the first completion write
        last_beats = {env.cmd_entry_address(index) + 56 for index in indices}
        fetched = max(_cycles_of(bench.read_log, last_beats, submit_cycle), default=submit_cycle)
        first_cpl = {env.cpl_entry_address(completions[0].index)} if completions else set()
        written = min(_cycles_of(bench.write_log, first_cpl, submit_cycle), default=collect_cycle)
        outcome = RaceOutcome(delay, resp, [cpl.reason for cpl in completions], posted, issued, answered,
                              fetched, written, ops)
        self.outcomes.append(outcome)
        bench.log.info("%s: d=%d: disable %s at cycle %d, completions %s", label, delay, resp_name(resp),
                       answered, [reason_name(reason) for reason in outcome.reasons])

        # Judge the pair by the specification
        ok = bool(completions) and completions[0].reason == Reason.OK
        refused_reason = bool(completions) and completions[0].reason == Reason.TABLE_INVALID
        after_completion = issued > written
        region_ops = [op for op in ops if op.index in self.region_slots() and op.op in WRITES]
        last_response = max((op.cycle for op in region_ops), default=None)
        if last_response is not None:
            last_response += env.latency
        command_first = after_completion
        violation = ""
        if resp == RESP_OKAY and ok and not after_completion:
            late = last_response is not None and answered > last_response
            if opcode in (Opcode.DELETE, Opcode.FLUSH_REGION) and late:
                command_first = True
            else:
                violation = (f"disable answered OKAY at cycle {answered} and the "
                             f"{Opcode(opcode).name} completed OK")
        elif resp == RESP_SLVERR and refused_reason:
            violation = "disable refused, yet the command completed TABLE_INVALID"
        elif resp == RESP_OKAY and not command_first:
            late_ops = [op for op in region_ops if op.cycle >= issued]
            if late_ops:
                violation = (f"device ops of the region after the disable was sent at cycle {issued}: "
                             f"{[(op.op.name, op.index, op.cycle) for op in late_ops[:4]]}")
        if violation:
            outcome.violation = violation
            message = (f"{label}: d={delay}: {violation} (disable sent {issued} answered {answered}, "
                       f"CMD_PROD at {posted}, fetch ended {fetched}, completion written {written}, "
                       f"reasons {[reason_name(r) for r in outcome.reasons]}, "
                       f"ops {[(op.op.name, op.index, op.cycle) for op in ops[:6]]})")
            self.violations.append(message)
            bench.fail([message])

        # Apply both to the model in the order in which they took effect
        exec_may_hold = answered >= fetched and issued <= written + 2
        if command_first:
            bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)
        bench.fail(bench.model.csr_write(self.cfg_address, self.cfg_value(False), resp, start=issued,
                                         end=answered, exec_may_hold=exec_may_hold))
        if not command_first:
            bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)
        self._check_ops(label, delay, descriptors, completions, ops)

        # Check the registers, then search the table once it is enabled again
        await bench.check_usage([spec.region])
        await bench.check_region_flags(f"{label}: d={delay}", [spec.region])
        if violation:
            if searches and self.pool:
                await env.lookups.stop()
                await env.lookups.drain()
                await env.lookups.read()
            await self.resync(f"{label}: d={delay}")
            return outcome
        await self.enable(f"{label}: d={delay}")
        if searches and self.pool:
            await ClockCycles(bench.dut.clk, 24)
            await bench.stop_searches()
        bench.fail(bench.checker.check())
        return outcome

    def _check_ops(self, label, delay, descriptors, completions, ops):
        """Device ops of the command: none for a rejected one, the writes of
        its rule for INSERT and DELETE, and an INVALIDATE of every slot of the
        region for FLUSH_REGION."""
        bench = self.bench
        opcode = descriptors[0].opcode
        reason = completions[0].reason if completions else None
        seen = [(op.op, op.index) for op in ops if op.op in WRITES]
        failed = [op for op in ops if not op.performed]
        bench.expect(not failed, f"{label}: d={delay}: ops discarded by the device with no fault armed")
        if reason != Reason.OK:
            bench.expect(not seen, f"{label}: d={delay}: {reason_name(reason)} command issued device ops "
                         f"{seen[:6]}")
            return
        if opcode == Opcode.FLUSH_REGION:
            invalidated = sorted(index for op, index in seen if op == TcamOp.INVALIDATE)
            bench.expect(invalidated == list(self.region_slots()) and len(seen) == len(invalidated),
                         f"{label}: d={delay}: flush ops {seen[:6]}..., expected one INVALIDATE of each "
                         f"slot {self.spec.base} to {self.spec.base + self.spec.size - 1}")
            return
        expected = [(op, slot) for op, slot, _ in bench.expected_ops]
        bench.expect(seen == expected, f"{label}: d={delay}: device ops {seen}, expected {expected}")

    def summary(self, label):
        """Log the outcomes of a sweep by kind; returns them as a dictionary."""
        kinds = {}
        for outcome in self.outcomes:
            key = (resp_name(outcome.resp), tuple(reason_name(r) for r in outcome.reasons))
            kinds.setdefault(key, []).append(outcome.delay)
        for (resp, reasons), delays in sorted(kinds.items()):
            self.bench.log.info("%s: disable %s, completions %s at d in %s", label, resp, list(reasons),
                                _ranges(delays))
        if self.violations:
            self.bench.log.error("%s: %d races broke the specification at d in %s", label,
                                 len(self.violations),
                                 _ranges([outcome.delay for outcome in self.outcomes if outcome.violation]))
        return kinds


def _ranges(values):
    """Compact text of a list of integers: 0-3,7,9-11."""
    values = sorted(set(values))
    parts = []
    start = previous = None
    for value in values:
        if start is None:
            start = previous = value
        elif value == previous + 1:
            previous = value
        else:
            parts.append(f"{start}-{previous}" if previous != start else f"{start}")
            start = previous = value
    if start is not None:
        parts.append(f"{start}-{previous}" if previous != start else f"{start}")
    return ",".join(parts)


def sweep_delays(fine_end, coarse=()):
    """Every delay from 0 to fine_end, then the coarse ones."""
    return list(range(fine_end + 1)) + [delay for delay in coarse if delay > fine_end]


__all__ = [
    "ALL_ONES",
    "ATTEMPTS",
    "DisableRace",
    "ForeignSlots",
    "check_searches",
    "expect_searched",
    "expected_answers",
    "fail_repairs",
    "log_other_errors",
    "plant_narrow",
    "plant_pair",
    "plant_word",
    "reason_name",
    "sweep_delays",
]
