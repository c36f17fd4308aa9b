# Random runs with RAM soft errors while the scrub runs

import random

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import DEVICE_LATENCY_MAX, PRIORITY_COUNT, SLOT_PERIOD, Csr, Descriptor, Opcode, Reason, Status
from atc_soft_errors import ACTION, BAND, HANDLE, RAM_NAMES, SHADOW, TRIE, SoftErrors
from cases.gen_rule_sets import nested_route_set
from command_bench import RegionSpec, acl_rule, chain_rule, moves_from_ops
from env.fault_bench import REGION_DEGRADED, REGION_FAIL_CLOSED, FaultBench
from env.records import Counter, FaultCode, PoolEntry, RepairOutcome, ScrubCause, TcamField, TcamOp

V4 = RegionSpec(0, base=0, size=64, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
V6 = RegionSpec(1, base=128, size=24, key_width=128, default_action=0xD0000001, fail_action=0xF0000001)
ACL = RegionSpec(2, base=192, size=48, key_width=64, acl=True, default_action=0xD0000002,
                 fail_action=0xF0000002)
TINY = RegionSpec(3, base=300, size=12, key_width=32, default_action=0xD0000003, fail_action=0xF0000003)
REGIONS = (V4, V6, ACL, TINY)
ROUTE_REGIONS = (V4.region, V6.region, TINY.region)

FILL = 0.85
BATCH_SIZE = 12
ROUNDS = 5

# Uncorrectable words, one kind a round, taken in turn from a seed's own start
DOUBLE_KINDS = ("action live", "shadow live", "band", "action free", "shadow free", "trie")

# Seeds whose last round plants a handle map word, which degrades every region
HANDLE_SEEDS = (414,)

# Trie rows from here up stay on the free list in a run of this size, and a
# row there that is as the last rebuild of the list left it holds no node
UNUSED_TRIE_ROW = 6144

# Completion bound. An update op waits at most 2 x SLOT_PERIOD - 1 cycles
# for the bus and L for its response. The block's own steps around each op
# and each command (fetch, check, plan, completion write) have no figure in
# the specification, so they get a fixed allowance.
OP_ALLOWANCE = 16
COMMAND_ALLOWANCE = 1500
FLUSH_SWEEPS = 4100 + 4100
TRIE_SWEEP = 8200

# Scrub repairs that may run between two commands, each two READs and a
# rewrite of three device ops, and the attempts of every op
REPAIRS_BETWEEN_COMMANDS = 2
REPAIR_OPS = 5
ATTEMPTS = 4

# Fault records that the scrub may queue for a corrupted device slot
REPAIR_OUTCOMES = (RepairOutcome.AGREED, RepairOutcome.INVALIDATED, RepairOutcome.SKIPPED)
ECC_RECORDS = (FaultCode.ECC_ACTION, FaultCode.ECC_SHADOW, FaultCode.ECC_HANDLE, FaultCode.ECC_TRIE,
               FaultCode.ECC_BAND)


def candidates(rng, seed):
    """Rules each region draws from, more than fit."""
    rules = {spec.region: [] for spec in REGIONS}
    handle = 100
    for spec, count in ((V4, 100), (V6, 40), (TINY, 24)):
        width = spec.key_width
        for prefix, length in nested_route_set(width, count, seed=seed + spec.region)[:count]:
            address = (prefix << (width - length)) | rng.getrandbits(width - length)
            rules[spec.region].append(chain_rule(spec.region, handle, address, length, width,
                                                 0x50000000 + handle))
            handle += 1
    for _ in range(80):
        priority = rng.choice([1, 2, 3, 3, 5, 8, 8, 13, 21, 40, 90, 200])
        mask = 0
        for low in range(0, 64, 8):
            if rng.random() < 0.5:
                mask |= 0xFF << low
        rules[ACL.region].append(acl_rule(ACL.region, handle, priority, rng.getrandbits(64),
                                          0x50000000 + handle, mask))
        handle += 1
    return rules


def search_pool(rules, rng):
    pool = [rule.entry() for group in rules.values() for rule in group]
    for spec in REGIONS:
        for _ in range(3):
            pool.append(PoolEntry(rng.getrandbits(spec.key_width), spec.region))
    pool.append(PoolEntry(rng.getrandbits(32), 7))
    return list(dict.fromkeys(pool))


def op_cycles(latency):
    return 2 * SLOT_PERIOD - 1 + latency + OP_ALLOWANCE


class Run:
    """State of one seed."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.seed = seed
        self.rng = random.Random(seed)
        self.rules = candidates(self.rng, seed)
        self.pool = search_pool(self.rules, self.rng)
        self.soft = SoftErrors(bench.model)
        self.statuses = {status: 0 for status in Status}
        self.searches = 0
        self.ecc_tags = set()
        self.corrupted = set()
        self.failed_invalidates = set()
        self.device_faults = 0
        self.flushes = 0
        self.recovered = 0
        self.moves = 0
        self.singles = []
        self.worst = {}
        self.trie_baseline = None
        self.reasons_before = {}
        self.uncorrectable_before = 0

        # Hits on a slot whose action word cannot be read answer ECC
        model = bench.model
        answer = model.answer

        def with_soft_errors(version, table, key, *args, **kwargs):
            return self.soft.transform(version, table, answer(version, table, key, *args, **kwargs))

        model.answer = with_soft_errors

    def live(self, region):
        return [h for h, r in self.bench.model.handle_region.items() if r == region]

    def tally(self, batch):
        for request, result in batch.pairs():
            self.searches += 1
            self.statuses[Status(result.status)] += 1
            if result.status == Status.ECC:
                self.ecc_tags.add(result.tag)


def random_batch(run, count):
    """Commands of every kind that keep each region near full. The odd
    malformed descriptor, unknown handle, FENCE and flush are among them."""
    rng = run.rng
    model = run.bench.model
    live = {spec.region: set(run.live(spec.region)) for spec in REGIONS}
    batch = []
    while len(batch) < count:
        spec = rng.choice((V4, V4, V6, ACL, ACL, TINY))
        mine = sorted(live[spec.region])
        full = len(mine) + len(model.stuck[spec.region])
        roll = rng.random()
        if roll < 0.015:
            batch.append(Descriptor.flush(spec.region))
            live[spec.region] = set()
        elif roll < 0.04:
            batch.append(Descriptor.fence())
        elif roll < 0.07:
            bad = rng.choice(run.rules[spec.region]).insert(handle=3500 + rng.randrange(100))
            bad.set_bit(rng.choice((0, 1, 4, 7)), rng.choice((45, 50, 60)))
            batch.append(bad)
        elif roll < 0.19 and mine:
            batch.append(Descriptor.modify(spec.region, rng.choice(mine), rng.getrandbits(32)))
        elif roll < 0.27:
            handle = rng.choice(mine) if mine and rng.random() < 0.8 else rng.randrange(100, 1000)
            batch.append(Descriptor.read(spec.region, handle))
        elif mine and (full >= spec.size * 0.95 or (roll < 0.6 and full > spec.size * FILL)):
            handle = rng.choice(mine)
            live[spec.region].discard(handle)
            batch.append(Descriptor.delete(spec.region, handle))
        else:
            idle = [rule for rule in run.rules[spec.region] if rule.handle not in live[spec.region]]
            if not idle:
                continue
            rule = rng.choice(idle)
            live[spec.region].add(rule.handle)
            batch.append(rule.insert(action=rng.getrandbits(32)))
    return batch


# ----------------------------------------------------------------------------
# Commands against the model and its soft error rules


def command_bound(run, desc, cpl):
    """Cycles one command may take once the command before it completed:
    its device ops and those of the repairs that may run ahead of it, each
    tried four times, and the flush sweeps."""
    op = op_cycles(run.bench.env.latency)
    ops = REPAIR_OPS * REPAIRS_BETWEEN_COMMANDS
    cycles = COMMAND_ALLOWANCE
    if desc.opcode == Opcode.INSERT:
        # Data, mask and source INVALIDATE a move, data and mask of the rule,
        # a read-back and an INVALIDATE of a failed target
        ops += 3 * cpl.moves + 4
    elif desc.opcode == Opcode.DELETE:
        ops += 1
    elif desc.opcode in (Opcode.MODIFY_ACTION, Opcode.FENCE):
        cycles += DEVICE_LATENCY_MAX + 6
    elif desc.opcode == Opcode.FLUSH_REGION:
        spec = next((s for s in REGIONS if s.region == desc.table), None)
        ops += spec.size if spec else 0
        cycles += FLUSH_SWEEPS + TRIE_SWEEP
    return cycles + ops * ATTEMPTS * op


def check_commands(run, descriptors, indices, completions, submit_cycle, collect_cycle, degradable,
                   device_fault=False, moves_seen=None):
    """Check completions against the model with the soft error rules: a
    region that a pending uncorrectable word may degrade may refuse with
    REGION_DEGRADED, and a command that may meet such a word may complete
    ECC_ERROR. The first refusal tells the model the region is degraded.
    Each command's time from the completion before it is checked against
    its bound."""
    bench = run.bench
    model = bench.model
    soft = run.soft
    step = model.step
    expected = model.expected_reasons

    def widened(desc, fetch_error=False, device_fault=False, ecc_fault=False):
        return soft.reasons(desc, expected(desc, fetch_error, device_fault, ecc_fault), degradable)

    def checked_step(desc, cpl, index, **kwargs):
        table = desc.table if desc.table < len(model.rules) else 0
        before = dict(model.rules[table])
        pending = soft.pending()
        errors = step(desc, cpl, index, ecc_fault=soft.may_fail_ecc(desc), **kwargs)
        if cpl.reason == Reason.REGION_DEGRADED and not model.regions[table].degraded:
            model.set_region_flags(table, degraded=True)
            bench.log.info("region %d refused a command as degraded", table)
        if desc.opcode == Opcode.FLUSH_REGION and cpl.reason in (Reason.OK, Reason.DEVICE_ERROR):
            soft.note_flush(table)
            run.flushes += 1
        else:
            soft.note_command(desc, cpl, model.last_moves, model.failed_move, before)
        healed = [str(word) for word in pending if not word.pending]
        if healed:
            bench.log.info("%s rewritten by command %d", ", ".join(healed), index)
        if (desc.opcode == Opcode.INSERT and cpl.reason == Reason.ECC_ERROR and table in ROUTE_REGIONS
                and soft.only_trie_explains(desc)):
            model.set_trie_aside()
            bench.log.info("route INSERT met the trie free list: the rest of the list is set aside")
        return errors

    model.step = checked_step
    model.expected_reasons = widened
    try:
        bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle,
                                device_fault=device_fault, moves_seen=moves_seen)
    finally:
        del model.step
        del model.expected_reasons

    previous = None
    for desc, cpl, (start, end) in zip(descriptors, completions, bench.last_windows):
        begin = start if previous is None else max(start, previous)
        took = end - begin
        bound = command_bound(run, desc, cpl)
        name = Opcode(desc.opcode).name if desc.opcode in set(Opcode) else "malformed"
        run.worst[name] = max(run.worst.get(name, 0), took)
        bench.expect(took <= bound, f"{desc}: completed {took} cycles after the command before it, "
                                    f"bound {bound}")
        previous = end
        run.moves += cpl.moves


async def run_commands(run, descriptors, label, rate, device_fault=False, failing_invalidate=False):
    """A batch with searches at the given rate, checked in full. With
    failing_invalidate an INVALIDATE fails for good, so a command that
    completes DEVICE_ERROR leaves its region degraded and fail-closed."""
    bench = run.bench
    env = bench.env
    degradable = run.soft.may_degrade()
    first_version = len(bench.model.versions) - 1
    indices = bench.next_indices(len(descriptors))
    await bench.start_searches(run.pool, rate=rate)
    submit_cycle = env.cycle
    completions = await env.run_commands(descriptors)
    collect_cycle = env.cycle
    batch = await bench.stop_searches()
    run.tally(batch)
    masked = sum(1 for request, result in batch.pairs() if result.status != Status.ECC and any(
        option.status == Status.ECC for option in bench.model.answer(first_version, request.entry.table,
                                                                     request.entry.key)))
    if masked:
        bench.log.info("%s: %d searches of a rule with an unreadable action word answered without ECC",
                       label, masked)
    moves_seen = None
    if device_fault:
        spec = next((s for s in REGIONS if s.region == descriptors[0].table), None)
        ops = [op for op in env.device.read_ops() if op.op != TcamOp.READ
               and (spec is None or spec.base <= op.index < spec.base + spec.size)]
        moves_seen = moves_from_ops(ops)
        bench.log.info("%s: %s, %s, device ops %s", label, descriptors[0], completions[0],
                       [(op.cycle, op.op.name, op.index, int(op.performed)) for op in ops])
    check_commands(run, descriptors, indices, completions, submit_cycle, collect_cycle, degradable,
                   device_fault=device_fault, moves_seen=moves_seen)
    if failing_invalidate:
        for desc, completion, (start, end) in zip(descriptors, completions, bench.last_windows):
            if completion.reason == Reason.DEVICE_ERROR:
                bench.model.set_region_flags(desc.table, start=start, end=end, degraded=True, fail_closed=True)
    bench.fail(bench.checker.check())

    # A route flush rebuilds the node free list, which rewrites every free row
    if any(desc.opcode == Opcode.FLUSH_REGION and desc.table in ROUTE_REGIONS for desc in descriptors):
        run.trie_baseline = await env.rams.dump(TRIE)
    return completions


async def run_faulted(run, descriptors, label, rate):
    """Commands one at a time while a device fault is armed, each checked
    with the moves the device saw, until the fault has fired."""
    env = run.bench.env
    for number, desc in enumerate(descriptors):
        env.device.read_ops()
        await run_commands(run, [desc], f"{label} command {number}", rate, device_fault=True)
        if not env.device.pending():
            return descriptors[number + 1:]
    return []


async def failing_delete(run, label):
    """A DELETE whose INVALIDATE fails on all four attempts: the region is
    degraded and fail-closed, and its searches answer the fail action with
    status FAIL_CLOSED until a flush recovers it."""
    bench = run.bench
    model = bench.model
    degradable = run.soft.may_degrade()
    victims = [h for h, r in model.handle_region.items() if not model.regions[r].degraded and r not in degradable]
    if not victims:
        return
    handle = run.rng.choice(sorted(victims))
    rule = model.rule_by_handle(handle)
    await bench.env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=ATTEMPTS, index=rule.slot)
    run.device_faults += 1
    run.failed_invalidates.add((rule.table, rule.slot))
    completions = await run_commands(run, [Descriptor.delete(rule.table, handle)],
                                     f"{label}: DELETE with a failing INVALIDATE", rate=1.0, device_fault=True,
                                     failing_invalidate=True)
    await bench.env.device.clear_faults()
    bench.expect(completions[0].reason == Reason.DEVICE_ERROR,
                 f"{label}: DELETE of handle {handle} with its INVALIDATE failing: {completions[0]}")


async def sync_flags(run, label, degradable):
    """REGION_STATUS against the model. A region the model has healthy may
    show degraded, not fail-closed, only where a planted uncorrectable word
    may have degraded it."""
    bench = run.bench
    for spec in REGIONS:
        status = await bench.env.region_status(spec.region)
        cfg = bench.model.regions[spec.region]
        seen = (bool(status & REGION_DEGRADED), bool(status & REGION_FAIL_CLOSED))
        if seen == (cfg.degraded, cfg.fail_closed):
            continue
        if seen == (True, False) and not cfg.degraded and spec.region in degradable:
            bench.model.set_region_flags(spec.region, degraded=True)
            bench.log.info("%s: region %d degraded", label, spec.region)
            continue
        bench.fail([f"{label}: region {spec.region} status 0x{status:x}, model degraded {cfg.degraded} "
                    f"fail-closed {cfg.fail_closed}, a planted word may degrade {sorted(degradable)}"])


async def recover(run, label, sweep=False):
    """FLUSH_REGION of every degraded region, and of a route region when the
    node RAM must be swept, until none is degraded. Every flush completes OK
    and leaves its region empty, healthy and with no slot used."""
    bench = run.bench
    for _ in range(len(REGIONS) + 1):
        degraded = [spec.region for spec in REGIONS if bench.model.regions[spec.region].degraded]
        targets = list(degraded)
        if sweep and not any(region in ROUTE_REGIONS for region in targets):
            targets.append(V4.region)
        sweep = False
        if not targets:
            return
        degradable = run.soft.may_degrade()
        completions = await run_commands(run, [Descriptor.flush(region) for region in targets],
                                         f"{label}: flush of regions {targets}", rate=1.0)
        bench.expect(all(c.reason == Reason.OK for c in completions),
                     f"{label}: flushes {[str(c) for c in completions]}")
        run.recovered += len(degraded)
        await sync_flags(run, f"{label}: after the flushes", degradable)
        for region in targets:
            status = await bench.env.region_status(region)
            bench.expect(not status & (REGION_DEGRADED | REGION_FAIL_CLOSED) or bench.model.regions[region].degraded,
                         f"{label}: region {region} status 0x{status:x} after its flush")
        await bench.check_usage(targets)
    leftover = [spec.region for spec in REGIONS if bench.model.regions[spec.region].degraded]
    bench.expect(not leftover, f"{label}: regions {leftover} still degraded after the flushes")


# ----------------------------------------------------------------------------
# Soft errors


async def plant_double(run, kind, label):
    """One uncorrectable word of the given kind. Returns a short text."""
    bench = run.bench
    model = bench.model
    soft = run.soft
    rng = run.rng
    taken = soft.rows_taken()
    healthy = [spec for spec in REGIONS if not model.regions[spec.region].degraded]
    if kind in ("action live", "shadow live"):
        rules = [model.rule_by_handle(h) for spec in healthy for h in run.live(spec.region)]
        rules = [rule for rule in rules if (SHADOW, rule.slot) not in taken and (ACTION, rule.slot) not in taken]
        if not rules:
            return None
        rule = rng.choice(rules)
        ram, row = (ACTION if kind == "action live" else SHADOW), rule.slot
    elif kind in ("action free", "shadow free"):
        slots = [slot for spec in healthy for slot in range(spec.base, spec.base + spec.size)
                 if bench.slot_owner(slot) is None and slot not in model.stuck[spec.region]
                 and (SHADOW, slot) not in taken and (ACTION, slot) not in taken]
        if not slots:
            return None
        ram, row = (ACTION if kind == "action free" else SHADOW), rng.choice(slots)
    elif kind == "band":
        if model.regions[ACL.region].degraded or not run.live(ACL.region):
            return None
        held = sorted({model.rule_by_handle(h).priority for h in run.live(ACL.region)})
        ram, row = BAND, ACL.region * PRIORITY_COUNT + rng.choice(held)
        if (ram, row) in taken:
            return None
    elif kind == "band unused":
        held = {rule.priority for rule in run.rules[ACL.region]}
        first = ACL.region * PRIORITY_COUNT
        free = [first + p for p in range(PRIORITY_COUNT) if p not in held and (BAND, first + p) not in taken]
        if model.regions[ACL.region].degraded or not free:
            return None
        ram, row = BAND, rng.choice(free)
    elif kind == "trie":
        rows = await bench.env.rams.dump(TRIE)
        unused = [row for row in range(UNUSED_TRIE_ROW, len(rows))
                  if rows[row] == run.trie_baseline[row] and (TRIE, row) not in taken]
        if not unused:
            return None
        ram, row = TRIE, rng.choice(unused)
    else:
        handles = sorted(model.handle_region)
        if not handles:
            return None
        ram, row = HANDLE, rng.choice(handles)
    await bench.ram_double(ram, row, every_word=False)
    cycle = bench.env.cycle
    soft.plant(ram, row, True, cycle, cycle)
    return f"uncorrectable {RAM_NAMES[ram]} row {row}"


async def plant_singles(run, count):
    """Single-bit errors in random rows of the five RAMs, each row once a
    run and never in a row with an uncorrectable word."""
    bench = run.bench
    taken = run.soft.rows_taken()
    for _ in range(count):
        ram = run.rng.randrange(5)
        width, depth = await bench.env.rams.size(ram)
        row = run.rng.randrange(depth)
        if (ram, row) in taken:
            continue
        good = (await bench.env.rams.dump(ram))[row]
        if good is None:
            continue
        bit = run.rng.randrange(width)
        await bench.env.rams.flip(ram, row, [bit])
        run.soft.plant(ram, row, False, bench.env.cycle, bench.env.cycle)
        run.singles.append((ram, row, good, good ^ (1 << bit)))
        taken.add((ram, row))


async def corrupt_device_slots(run, count):
    """Flip a data bit of free device slots outside the regions, and of one
    free slot inside a healthy region: the scrub finds the parity error and
    invalidates the slot."""
    bench = run.bench
    model = bench.model
    slots = [run.rng.randrange(1024, 4096) for _ in range(count)]
    inside = [slot for spec in REGIONS if not model.regions[spec.region].degraded
              for slot in range(spec.base, spec.base + spec.size)
              if bench.slot_owner(slot) is None and slot not in model.stuck[spec.region]
              and (SHADOW, slot) not in run.soft.rows_taken()]
    if inside:
        slots.append(run.rng.choice(inside))
    for slot in slots:
        await bench.env.device.flip(slot, TcamField.DATA, run.rng.randrange(144))
        run.corrupted.add(slot)
    return slots


async def arm_device_fault(run):
    rng = run.rng
    device = run.bench.env.device
    op = rng.choice((TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID, TcamOp.INVALIDATE))
    run.device_faults += 1
    if rng.random() < 0.75:
        perform = rng.random() < 0.5
        await device.force_parity(op=op, perform=perform, count=rng.randint(1, 2))
        return f"parity flag on {op.name} (performed {perform})"
    await device.drop_response(op=op)
    return f"dropped response of {op.name}"


# ----------------------------------------------------------------------------
# Records and counters over the run


def check_records(run, records):
    """Every record is one the planted faults explain, with the fields the
    specification gives."""
    bench = run.bench
    soft = run.soft
    ecc = 0
    for record in records:
        code = record.code
        problem = None
        if code in ECC_RECORDS or code == FaultCode.SCRUB_UNREADABLE:
            problem = soft.explain_record(record, run.ecc_tags)
            ecc += code in ECC_RECORDS
        elif code == FaultCode.SCRUB_MISMATCH:
            unreadable = any(w.double and w.ram == SHADOW and w.row == record.slot for w in soft.words)
            if unreadable:
                problem = "compared although its shadow entry could not be read"
            elif record.slot not in run.corrupted:
                problem = "mismatch at a slot that was not corrupted"
            elif record.detail & ~0xF or not record.detail & ScrubCause.PARITY:
                problem = f"cause bits 0x{record.detail:x}, expected the parity flag"
        elif code == FaultCode.SCRUB_REPAIR:
            unreadable = any(w.double and w.ram == SHADOW and w.row == record.slot for w in soft.words)
            if unreadable:
                if record.detail != RepairOutcome.SKIPPED:
                    problem = "repair of a slot with an unreadable shadow entry not SKIPPED"
            elif record.slot not in run.corrupted:
                problem = "repair of a slot that was not corrupted"
            elif record.detail not in REPAIR_OUTCOMES:
                problem = f"outcome {record.detail}"
        elif code == FaultCode.INVALIDATE_FAILED:
            if not (record.region_valid and (record.region, record.slot) in run.failed_invalidates):
                problem = "no INVALIDATE was made to fail for good there"
            elif record.detail != ATTEMPTS:
                problem = f"detail {record.detail}, expected {ATTEMPTS} attempts"
        elif code in (FaultCode.UPDATE_DEVICE_ERROR, FaultCode.MISSING_RSP):
            if not run.device_faults:
                problem = "no device fault was armed"
            elif code == FaultCode.UPDATE_DEVICE_ERROR and record.detail & 0x7 not in (
                    TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID, TcamOp.INVALIDATE, TcamOp.READ):
                problem = f"op code {record.detail & 0x7}"
        else:
            problem = "no planted fault causes this code"
        if problem:
            bench.fail([f"seed {run.seed}: record {record}: {problem}"])
    return ecc


async def check_counters(run, before, records, overflow):
    """Counters over the run against the results, completions and records."""
    bench = run.bench
    deltas = bench.deltas(before, await bench.counters())
    reasons = {name: count - run.reasons_before.get(name, 0) for name, count in bench.reasons.items()}
    ok = reasons.get("OK", 0)
    failed = reasons.get("DEVICE_ERROR", 0) + reasons.get("ECC_ERROR", 0)
    rejected = sum(reasons.values()) - ok - failed
    bench.check_counter_deltas(f"seed {run.seed}", deltas, {
        Counter.SEARCHES: run.searches,
        Counter.KEY_PARITY: run.statuses[Status.KEY_PARITY],
        Counter.SEARCH_DEVICE_ERROR: run.statuses[Status.DEVICE_ERROR],
        Counter.NO_TABLE: run.statuses[Status.NO_TABLE],
        Counter.ACTION_ECC: run.statuses[Status.ECC],
        Counter.FAIL_CLOSED_RESULTS: run.statuses[Status.FAIL_CLOSED],
        Counter.COMMANDS_OK: ok,
        Counter.COMMANDS_REJECTED: rejected,
        Counter.COMMANDS_FAILED: failed,
        Counter.EXTRA_RSP: 0,
        Counter.WRONG_TAG: 0,
        Counter.INDEX_ILLEGAL: 0,
        Counter.FETCH_ERRORS: 0,
    })
    ecc_records = sum(1 for r in records if r.code in ECC_RECORDS)
    uncorrectable = deltas[Counter.ECC_UNCORRECTABLE]
    # An unreadable shadow entry queues ECC_SHADOW once while it stays unreadable, so later reads
    # of it count without a record
    bench.expect(ecc_records <= uncorrectable,
                 f"seed {run.seed}: ECC_UNCORRECTABLE +{uncorrectable}, {ecc_records} ECC records and "
                 f"{overflow} dropped")
    bench.expect(uncorrectable >= run.statuses[Status.ECC],
                 f"seed {run.seed}: ECC_UNCORRECTABLE +{uncorrectable} under {run.statuses[Status.ECC]} ECC results")
    bench.expect(deltas[Counter.MOVES] >= run.moves, f"seed {run.seed}: MOVES +{deltas[Counter.MOVES]}, "
                                                     f"completions report {run.moves}")
    for counter, code, outcomes in ((Counter.SCRUB_MISMATCHES, FaultCode.SCRUB_MISMATCH, None),
                                    (Counter.SCRUB_REPAIRS, FaultCode.SCRUB_REPAIR,
                                     (RepairOutcome.INVALIDATED, RepairOutcome.REWRITTEN)),
                                    (Counter.UPDATE_DEVICE_ERROR, FaultCode.UPDATE_DEVICE_ERROR, None),
                                    (Counter.MISSING_RSP, FaultCode.MISSING_RSP, None)):
        queued = sum(1 for r in records if r.code == code and (outcomes is None or r.detail in outcomes))
        exact = overflow == 0 and counter != Counter.SCRUB_MISMATCHES
        bench.expect(deltas[counter] == queued if exact else deltas[counter] >= queued,
                     f"seed {run.seed}: {counter.name} +{deltas[counter]}, {queued} {code.name} records, "
                     f"{overflow} dropped")
    return deltas


async def check_singles(run, label):
    """Count the corrected words whose flipped image has left the RAM,
    written back by the walk or replaced by a command's write."""
    bench = run.bench
    dumps = {}
    restored = 0
    for ram, row, good, flipped in run.singles:
        if ram not in dumps:
            dumps[ram] = await bench.env.rams.dump(ram)
        restored += dumps[ram][row] != flipped
    bench.log.info("%s: %d of %d corrected words gone from the RAMs", label, restored, len(run.singles))
    return restored


# ----------------------------------------------------------------------------
# The run


async def fill(run, label):
    bench = run.bench
    for spec in REGIONS:
        rules = run.rules[spec.region][:int(spec.size * FILL)]
        for start in range(0, len(rules), 16):
            await run_commands(run, [rule.insert() for rule in rules[start:start + 16]],
                               f"{label}: fill region {spec.region}", rate=0.5)
    bench.log.info("%s: regions filled, %d rules", label, len(bench.model.handle_region))


async def round_of_errors(run, number):
    bench = run.bench
    env = bench.env
    rng = run.rng
    label = f"seed {run.seed} round {number}"

    # Plant this round's words while nothing runs
    kind = DOUBLE_KINDS[(run.seed + number) % len(DOUBLE_KINDS)]
    if number == ROUNDS - 1 and run.seed in HANDLE_SEEDS:
        kind = "handle"
    planted = await plant_double(run, kind, label)
    if number == 0:
        planted = f"{planted}, {await plant_double(run, 'band unused', label)}"
    await plant_singles(run, rng.randint(2, 4))
    corrupted = 0
    fault = None
    if rng.random() < 0.4:
        fault = await arm_device_fault(run)
    else:
        corrupted = len(await corrupt_device_slots(run, rng.randint(1, 2)))
    bench.log.info("%s: %s, %d corrected words so far, %s", label, planted or f"no room for a {kind} word",
                   len(run.singles), fault or f"{corrupted} device slots corrupted")

    # Two batches with searches on every cycle and on half of them
    for batch_number, rate in enumerate((1.0, 0.5)):
        where = f"{label} batch {batch_number}"
        degradable = run.soft.may_degrade()
        descriptors = random_batch(run, BATCH_SIZE)
        if fault and batch_number == 0:
            descriptors = await run_faulted(run, descriptors, where, rate)
            await env.device.clear_faults()
        if descriptors:
            await run_commands(run, descriptors, where, rate)
        await sync_flags(run, where, degradable)
        await pull_records(run)

    # One DELETE a run whose INVALIDATE never succeeds
    if number == 1:
        await failing_delete(run, label)

    # Flush the degraded regions, and sweep the node RAM after a trie word
    await recover(run, f"{label}: recovery", sweep=kind == "trie")
    await pull_records(run)


async def pull_records(run):
    """Pop the fault queue, and log ECC_UNCORRECTABLE beside the ECC
    records so far, which tells where a difference arose."""
    bench = run.bench
    await bench.pull_records()
    counted = (await bench.env.read_counter(Counter.ECC_UNCORRECTABLE) - run.uncorrectable_before) & 0xFFFFFFFF
    queued = sum(1 for record in bench.records if record.code in ECC_RECORDS)
    bench.log.info("ECC_UNCORRECTABLE +%d so far, %d ECC records", counted, queued)


async def random_scrub(dut, name, seed):
    latency = 2 + seed % 11
    bench = FaultBench(dut, name, latency=latency, seed=seed, budget=1_200_000)
    env = bench.env
    run = Run(bench, seed)
    bench.log.info("seed %d, L=%d, %d rounds", seed, latency, ROUNDS)
    await bench.bring_up(list(REGIONS), pool=run.pool)
    await bench.enable_interrupts()
    run.trie_baseline = await env.rams.dump(TRIE)
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    before = await bench.counters()
    run.uncorrectable_before = before[Counter.ECC_UNCORRECTABLE]
    run.reasons_before = dict(bench.reasons)
    await bench.set_scrub(True)
    await fill(run, f"seed {seed}")

    for number in range(ROUNDS):
        await round_of_errors(run, number)

    # Read every rule and compare the device with the model
    await run_commands(run, [Descriptor.read(r, h) for h, r in sorted(bench.model.handle_region.items())],
                       f"seed {seed}: READ of every handle", rate=0.5)
    await sync_flags(run, f"seed {seed} end", run.soft.may_degrade())
    await recover(run, f"seed {seed} end")
    await bench.check_device()
    await bench.check_usage([spec.region for spec in REGIONS])
    restored = await check_singles(run, f"seed {seed}")

    # Records and counters over the whole run
    await ClockCycles(dut.clk, 100)
    await pull_records(run)
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
    records = bench.take_records()
    ecc = check_records(run, records)
    deltas = await check_counters(run, before, records, overflow)
    met = [str(w) for w in run.soft.words if w.double and w.met]
    unmet = [str(w) for w in run.soft.words if w.double and not w.met]
    walk = [r for r in records if (r.code == FaultCode.ECC_ACTION and r.detail == 0)
            or (r.code == FaultCode.ECC_BAND and (r.detail >> 8) & 0xF == 0)
            or r.code == FaultCode.SCRUB_UNREADABLE]
    bench.log.info("seed %d: %d searches (%s), %d commands, %d moves, %d flushes, %d regions recovered, "
                   "%d device faults, %d records (%d ECC, %d dropped), words met %s, not met %s, "
                   "ECC_CORRECTED +%d, ECC_UNCORRECTABLE +%d, SCRUB_READS +%d, SCRUB_PASSES +%d, "
                   "longest command times %s", seed, run.searches,
                   {s.name: c for s, c in run.statuses.items() if c}, bench.commands_checked, run.moves,
                   run.flushes, run.recovered, run.device_faults, len(records), ecc, overflow, met, unmet,
                   deltas[Counter.ECC_CORRECTED], deltas[Counter.ECC_UNCORRECTABLE],
                   deltas[Counter.SCRUB_READS], deltas[Counter.SCRUB_PASSES], run.worst)

    # The run must reach what it is for
    bench.expect(len(met) >= 3, f"seed {seed}: only {met} of the uncorrectable words were met")
    bench.expect(walk, f"seed {seed}: no uncorrectable word was met by the scrub")
    bench.expect(run.recovered > 0, f"seed {seed}: no degraded region was recovered")
    bench.expect(run.statuses[Status.FAIL_CLOSED] > 0, f"seed {seed}: no search of a fail-closed region")
    bench.expect(restored > 0, f"seed {seed}: no corrected word was written back")
    bench.expect(deltas[Counter.ECC_CORRECTED] > 0, f"seed {seed}: ECC_CORRECTED did not move")
    bench.expect(deltas[Counter.SCRUB_READS] > 0, f"seed {seed}: no scrub READ")
    bench.finish()


@cocotb.test()
async def test_random_scrub_seed411(dut):
    """Seed 411: uncorrectable and corrected words in the five protected RAMs
    while the scrub and its ECC walk run, with inserts, deletes, moves,
    MODIFY_ACTION, READ, FENCE, malformed descriptors, device faults and
    corrupted device slots, and searches on every cycle or on half of them.
    Degraded regions are recovered by FLUSH_REGION."""
    await random_scrub(dut, "test_random_scrub_seed411", 411)


@cocotb.test()
async def test_random_scrub_seed412(dut):
    """The same run on seed 412."""
    await random_scrub(dut, "test_random_scrub_seed412", 412)


@cocotb.test()
async def test_random_scrub_seed414(dut):
    """The same run on seed 414, whose last round plants an uncorrectable
    handle map word, which degrades every region."""
    await random_scrub(dut, "test_random_scrub_seed414", 414)


@cocotb.test()
async def test_flush_search_reads_unreadable_action(dut):
    """Searches of a rule whose action word cannot be read, taken while a
    FLUSH_REGION of its region runs. A search taken before the flush answers
    ECC. One taken under the flush override answers the default action, and
    where its action read still meets the word, the word is counted and so
    must queue ECC_ACTION: ECC_UNCORRECTABLE must equal the ECC_ACTION records
    plus those dropped. The scrub is off, so only searches read the word."""
    bench = FaultBench(dut, "test_flush_search_reads_unreadable_action", latency=4, seed=415,
                       budget=1_000_000)
    env = bench.env
    rules = candidates(random.Random(415), 415)[V4.region][:24]
    await bench.bring_up([V4], pool=[rule.entry() for rule in rules])
    await bench.run([rule.insert() for rule in rules], label="rules")
    model = bench.model
    target = next(rule for rule in rules
                  if all(option.hit and option.slot == model.rule_by_handle(rule.handle).slot
                         for option in model.expect_lookup(V4.region, rule.probe_key)))
    slot = model.rule_by_handle(target.handle).slot
    await bench.ram_double(ACTION, slot)
    await bench.pull_records()
    bench.take_records()
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    before = await bench.counters()

    # Searches of the rule on every cycle, before and during the flush
    await env.lookups.load_pool([target.entry()])
    await env.lookups.start(rate=1.0)
    await ClockCycles(dut.clk, 200)
    completions = await env.run_commands([Descriptor.flush(V4.region)])
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    await ClockCycles(dut.clk, 40)
    deltas = bench.deltas(before, await bench.counters())
    await bench.pull_records()
    records = bench.take_records()
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)

    statuses = [result.status for _, result in batch.pairs()]
    ecc = statuses.count(Status.ECC)
    hits = sum(1 for _, result in batch.pairs() if result.hit)
    queued = sum(1 for record in records if record.code == FaultCode.ECC_ACTION and record.slot == slot)
    bench.log.info("%d searches: %d ECC, %d hits, %d default; ECC_UNCORRECTABLE +%d, ACTION_ECC +%d, "
                   "%d ECC_ACTION records, %d dropped", len(statuses), ecc, hits, len(statuses) - ecc - hits,
                   deltas[Counter.ECC_UNCORRECTABLE], deltas[Counter.ACTION_ECC], queued, overflow)
    bench.expect(completions[0].reason == Reason.OK, f"flush: {completions[0]}")
    bench.expect(ecc > 0 and hits == 0, f"searches before the flush: {ecc} ECC results, {hits} hits")
    bench.check_counter_deltas("searches over the flush", deltas, {Counter.ACTION_ECC: ecc})
    bench.expect(deltas[Counter.ECC_UNCORRECTABLE] == queued + overflow,
                 f"ECC_UNCORRECTABLE +{deltas[Counter.ECC_UNCORRECTABLE]}, but {queued} ECC_ACTION records "
                 f"and {overflow} dropped")
    status = await env.region_status(V4.region)
    bench.expect(not status & (REGION_DEGRADED | REGION_FAIL_CLOSED), f"region status 0x{status:x} after the flush")
    bench.finish()
