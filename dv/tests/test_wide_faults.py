# Device faults on pair writes and pair invalidates

from dataclasses import dataclass

import cocotb

from atc_defs import KEY_WIDTH, Descriptor, Reason, Status
from command_bench import moves_from_ops
from env import TcamDevice
from env.fault_bench import REGION_DEGRADED, REGION_FAIL_CLOSED, FaultBench
from env.records import WIDE_KEY_MASK, Counter, FaultCode, TcamOp
from test_wide_commands import (
    WIDE_WIDTH,
    check_lookup_counters,
    check_pair_completions,
    deltas,
    flat,
    pair_invalidate,
    pair_write,
    wide_command,
    wide_misses,
    wide_pool,
    wide_region,
    wide_rule,
    wide_search,
)

# Counters that no case here may move
QUIET_COUNTERS = (Counter.KEY_PARITY, Counter.SEARCH_DEVICE_ERROR, Counter.MISSING_RSP,
                  Counter.EXTRA_RSP, Counter.WRONG_TAG, Counter.ECC_UNCORRECTABLE,
                  Counter.COMMANDS_REJECTED, Counter.COMMANDS_OK, Counter.FRAMING)

DEGRADED_AND_CLOSED = REGION_DEGRADED | REGION_FAIL_CLOSED

ATTEMPTS = 4


def op_name(item):
    op, slot = item[:2]
    return f"{TcamOp(op).name} {slot}"


@dataclass
class WideCase:
    """One region of four pairs with a rule of priority 1 to 4 in each, and
    two rules to insert: priority 0, which moves a pair of every band, and
    priority 5, which goes in with no move."""

    spec: object
    rules: list
    top: object
    low: object
    misses: list

    def keys(self):
        return ([(rule.table, rule.probe_key) for rule in self.rules + [self.top, self.low]] +
                [(self.spec.region, key) for key in self.misses])

    def pool(self, rng):
        """Searches for every rule of the case and a miss, some with a gap
        between the beats."""
        return wide_pool(self.rules + [self.top, self.low], self.misses, self.spec.region,
                         gaps=(0, 0, 1, 3), rng=rng)


def make_cases(bench, count, handle_base, action_base):
    rng = bench.rng
    cases = []
    for number in range(count):
        spec = wide_region(number + 1, base=64 * (number + 1), size=8)
        handles = handle_base + 10 * spec.region
        actions = action_base + 0x100 * spec.region
        rules = [wide_rule(spec.region, handles + p, p, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK,
                           actions + p, rng) for p in range(1, 5)]
        top = wide_rule(spec.region, handles, 0, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, actions, rng)
        low = wide_rule(spec.region, handles + 5, 5, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK,
                        actions + 5, rng)
        cases.append(WideCase(spec, rules, top, low, wide_misses(rng, spec.region, 1)))
    return cases


async def bring_up_cases(bench, cases):
    """Fill every region to its last pair, then free the top pair, so that a
    priority 0 insert moves three pairs up and a priority 5 insert moves none."""
    await bench.bring_up([case.spec for case in cases])
    bench.model.set_key_pool(flat(case.keys() for case in cases))
    bench.enable_op_checks()
    pool = wide_pool(flat(case.rules for case in cases), rng=bench.rng)
    cpls = await bench.run(flat(rule.insert_entries() for case in cases for rule in case.rules),
                           pool=pool, label="fill every region")
    bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
    bench.expect(not bad, f"fill: inserts refused {bad}")
    await bench.run([case.rules[3].delete() for case in cases], pool=pool, label="free each top pair")
    await bench.check_device()
    await bench.pull_records()
    bench.take_records()


@dataclass
class FaultedRun:
    """What one command with an armed device fault left behind."""

    completions: list
    delta: list
    records: list
    ops: list
    fired: list
    window: tuple
    requests: list

    def seen(self):
        return [(op.op, op.index) for op in self.ops]


async def faulted_run(bench, entries, pool, arm, label, after_check=None, unsettled=None):
    """Run one command with a device fault armed and wide searches on every
    cycle, checked against the model. after_check(window) applies the changes
    the block makes on its own (a region degraded) before the searches are
    checked. unsettled, as (rule, head), names the INSERT's pair whose head
    WRITE_MASK_VALID fails, so that searches that may hit it are allowed to
    fail closed while the device may hold it (settle_failed_write)."""
    env = bench.env
    bench.log.info("%s: starting", label)
    await env.drain_faults()
    bench.check_device_ops(f"{label}: before")
    env.device.read_fired()
    before = await env.read_counters()
    await arm(env.device)

    # Run the command under searches
    await bench.start_searches(pool)
    indices = bench.next_indices(len(entries))
    submit_cycle = env.cycle
    completions = await env.run_commands(entries)
    collect_cycle = env.cycle
    await bench.stop_searches()
    requests = list(bench.last_requests)
    ops = env.device.read_ops()
    writes = [op for op in ops if op.op != TcamOp.READ]
    bench.check_completions(entries, indices, completions, submit_cycle, collect_cycle,
                            device_fault=True, moves_seen=moves_from_ops(writes, wide=True))
    bench.expected_ops = []
    window = (bench.last_windows[0][0], max(end for _, end in bench.last_windows))
    if unsettled is not None:
        rule, head = unsettled
        bench.unsettled_window = bench.settle_failed_write(ops, rule.table, head, rule.key, rule.mask,
                                                           window[1], wide=True)
    if after_check is not None:
        after_check(window)
    bench.fail(bench.checker.check())

    # Collect counters, records and fired faults
    after = await env.read_counters()
    records = await env.drain_faults()
    pending = env.device.pending()
    if pending:
        bench.fail([f"{label}: injected fault never fired (pending 0x{pending:x})"])
        await env.device.clear_faults()
    fired = env.device.read_fired()
    delta = deltas(before, after)
    check_lookup_counters(bench, label, delta)
    check_op_spacing(bench, label, ops, fired)
    for op in writes:
        if op.op == TcamOp.INVALIDATE and op.performed:
            bench.invalidated_at[op.index] = op.cycle
    bench.log.info("%s: %s, records [%s], ops %s, %d requests", label, completions[0],
                   ", ".join(str(record) for record in records),
                   [(op.op.name, op.index, op.performed) for op in ops], len(requests))
    return FaultedRun(completions, delta, records, ops, fired, window, requests)


def check_op_spacing(bench, label, ops, fired):
    """An op that met a fault is answered L cycles later, so nothing that
    follows from it (a retry, a rollback) may come before; and no slot is
    written within L + 1 cycles of its INVALIDATE."""
    latency = bench.env.latency
    fired_cycles = {item.cycle for item in fired}
    freed = dict(bench.invalidated_at)
    last_fault = None
    errors = []
    for op in ops:
        if last_fault is not None and op.cycle - last_fault.cycle <= latency:
            errors.append(f"{label}: {op_name((op.op, op.index))} at cycle {op.cycle}, "
                          f"{op.cycle - last_fault.cycle} cycles after the failed "
                          f"{op_name((last_fault.op, last_fault.index))}, before its response")
        if op.op in (TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID) and op.index in freed:
            if op.cycle - freed[op.index] < latency + 1:
                errors.append(f"{label}: {op_name((op.op, op.index))} at cycle {op.cycle}, "
                              f"{op.cycle - freed[op.index]} cycles after its INVALIDATE")
        if op.op == TcamOp.INVALIDATE and op.performed:
            freed[op.index] = op.cycle
        if op.cycle in fired_cycles:
            last_fault = op
    bench.fail(errors)


def check_counters(bench, label, run, exact):
    expected = {counter: 0 for counter in QUIET_COUNTERS}
    expected.update(exact)
    closed = sum(1 for _, result in run.requests if result.status == Status.FAIL_CLOSED)
    expected[Counter.FAIL_CLOSED_RESULTS] = closed
    for counter, value in expected.items():
        bench.expect(run.delta[counter] == value,
                     f"{label}: counter {counter.name} moved by {run.delta[counter]}, expected {value}")
    bench.log.info("%s: counters checked, %d fail-closed results", label, closed)


def check_records(bench, label, run, region, updates, failed_slot=None):
    """updates: (op, slot) of every failed attempt, in order; failed_slot: the
    slot of an INVALIDATE that failed every attempt."""
    shown = [str(record) for record in run.records]
    seen = [(record.region_valid, record.region, record.slot, record.detail & 0x1FF)
            for record in run.records if record.code == FaultCode.UPDATE_DEVICE_ERROR]
    wanted = [(True, region, slot, int(op)) for op, slot in updates]
    bench.expect(seen == wanted, f"{label}: UPDATE_DEVICE_ERROR records {shown}, expected "
                 f"{[op_name(item) for item in updates]} in region {region}")
    failed = [(record.region_valid, record.region, record.slot, record.detail)
              for record in run.records if record.code == FaultCode.INVALIDATE_FAILED]
    wanted = [] if failed_slot is None else [(True, region, failed_slot, ATTEMPTS)]
    bench.expect(failed == wanted, f"{label}: INVALIDATE_FAILED records {shown}, expected "
                 f"{'none' if failed_slot is None else f'slot {failed_slot} with detail 4'}")
    others = [str(record) for record in run.records
              if record.code not in (FaultCode.UPDATE_DEVICE_ERROR, FaultCode.INVALIDATE_FAILED)]
    bench.expect(not others, f"{label}: unexpected fault records {others}")


def check_fired(bench, label, run, ops):
    fired = [(item.kind, item.op) for item in run.fired]
    wanted = [(TcamDevice.KIND_FORCE_PARITY, op) for op in ops]
    bench.expect(fired == wanted, f"{label}: faults fired on {[TcamOp(op).name for _, op in fired]}, "
                 f"expected {[TcamOp(op).name for op in ops]}")


def check_never_hit(bench, label, run, head, rule):
    """No search for the rule being written hit the pair whose write failed."""
    hits = [result.cycle for request, result in run.requests
            if request.wide and request.key == rule.probe_key and result.hit and result.slot == head]
    bench.expect(not hits, f"{label}: searches for handle {rule.handle} hit the target pair at {head} "
                 f"at cycles {hits[:4]}")


async def check_status(bench, label, region, flags):
    status = await bench.env.region_status(region)
    bench.expect(status & DEGRADED_AND_CLOSED == flags,
                 f"{label}: REGION_STATUS 0x{status:x}, expected flags 0x{flags:x}")
    await bench.check_usage([region])


def check_rollback(bench, label, rest, head, failed_slot=None):
    """The ops after a failed pair write: the target's tail and then its head
    invalidated, each with the retry rule. A slot whose INVALIDATE fails
    every attempt gets exactly four discarded attempts, and the head's
    INVALIDATE still follows four failed tail attempts."""
    tries = {head + 1: [True], head: [True]}
    if failed_slot is not None:
        tries[failed_slot] = [False] * ATTEMPTS
    wanted = [(TcamOp.INVALIDATE, slot, taken) for slot in (head + 1, head) for taken in tries[slot]]
    seen = [(op.op, op.index, op.performed) for op in rest]
    bench.expect(seen == wanted, f"{label}: rollback ops {seen}, expected {wanted}")
    bench.log.info("%s: rollback ops %s", label, [op_name((op.op, op.index)) for op in rest])


async def flush_and_refill(bench, case, pool, label):
    """FLUSH_REGION clears the region's copies and its flags, and the rules go
    in again."""
    spec = case.spec
    bench.check_device_ops(f"{label}: before the flush")
    bench.check_ops = False
    cpls = await bench.run([Descriptor.flush(spec.region)], pool=pool, label=f"{label}: FLUSH_REGION")
    bench.expect(cpls[0].reason == Reason.OK, f"{label}: flush {cpls[0]}, expected OK")
    flushed = [op for op in bench.env.device.read_ops() if op.op == TcamOp.INVALIDATE and op.performed]
    region_slots = set(range(spec.base, spec.base + spec.size))
    bench.expect(region_slots <= {op.index for op in flushed},
                 f"{label}: flush invalidated {sorted({op.index for op in flushed})}")
    bench.enable_op_checks()
    for op in flushed:
        bench.invalidated_at[op.index] = op.cycle
    await check_status(bench, f"{label}: after the flush", spec.region, 0)
    used = (await bench.env.region_status(spec.region)) >> 16 & 0x1FFF
    bench.expect(used == 0, f"{label}: USED {used} after the flush")
    cpls = await bench.run(flat(rule.insert_entries() for rule in case.rules), pool=pool,
                           label=f"{label}: rules again")
    bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
    bench.expect(not bad, f"{label}: rules refused after the flush {bad}")
    await bench.check_device()
    await check_status(bench, f"{label}: refilled", spec.region, 0)
    await wide_search(bench, pool, 200, f"{label}: searches after the flush")


async def read_named_slot(bench, rule, choices, label):
    """READ of a rule whose move ended with both copies possibly valid. The
    block may name either slot, so the model is told which one it named."""
    env = bench.env
    cpls = await env.run_commands(rule.read_entries())
    bench.read_cursor = len(bench.read_log)
    bench.cpl_write_cursor = len(bench.write_log)
    command, ext = cpls
    key = (command.key << KEY_WIDTH) | ext.key
    mask = (command.mask << KEY_WIDTH) | ext.mask
    good = (command.reason == Reason.OK and ext.reason == Reason.OK and command.slot in choices
            and ext.slot == command.slot and (key, mask) == (rule.key, rule.mask)
            and (command.priority, command.action) == (rule.priority, rule.action))
    bench.expect(good, f"{label}: READ {command} / {ext}, expected OK at slot {choices} with the "
                 f"rule's key, mask, priority {rule.priority} and action 0x{rule.action:x}")
    bench.log.info("%s: READ names slot %d", label, command.slot)
    return command.slot if command.slot in choices else None


def move_plan(bench, case, label):
    entries = case.top.insert_entries()
    free, plans, _ = bench.model.insert_plans(case.spec.region, wide_command(*entries))
    shown = [(plan.direction, len(plan.moves)) for plan in plans]
    if free or len(plans) != 1 or len(plans[0].moves) != 3 or plans[0].direction != "up":
        raise AssertionError(f"{label}: the table was not built as planned: plans {shown}, free {free}")
    return plans[0].moves


def insert_target(bench, case, label):
    entries = case.low.insert_entries()
    free, plans, _ = bench.model.insert_plans(case.spec.region, wide_command(*entries))
    if len(free) != 1 or plans:
        raise AssertionError(f"{label}: the table was not built as planned: free pairs {free}")
    return free[0]


# ----------------------------------------------------------------------------
# A failed write of a target pair


PAIR_WRITE_VARIANTS = (
    ("insert, tail WRITE_DATA with the parity flag, discarded", "insert", TcamOp.WRITE_DATA, 1, False),
    ("insert, head WRITE_DATA with the parity flag, performed", "insert", TcamOp.WRITE_DATA, 0, True),
    ("insert, tail WRITE_MASK_VALID with the parity flag, discarded", "insert",
     TcamOp.WRITE_MASK_VALID, 1, False),
    ("insert, tail WRITE_MASK_VALID with the parity flag, performed", "insert",
     TcamOp.WRITE_MASK_VALID, 1, True),
    ("move, tail WRITE_DATA with the parity flag, performed", "move", TcamOp.WRITE_DATA, 1, True),
    ("move, head WRITE_DATA with the parity flag, discarded", "move", TcamOp.WRITE_DATA, 0, False),
)


@cocotb.test()
async def test_wide_pair_write_faults(dut):
    """A parity error on WRITE_DATA of the tail and of the head of a wide
    INSERT's pair and of a pair move's target, and on the tail's
    WRITE_MASK_VALID of an INSERT, taken by the device or not. The pair is
    written in its order up to the failed op, then the target's tail and
    then its head are invalidated with no read-back, the command and its
    EXTENSION complete DEVICE_ERROR (a move keeps the moves finished before
    it, and its source pair stays valid), one UPDATE_DEVICE_ERROR is counted
    and queued, no search ever hits the target pair, the region stays
    healthy and the same INSERT then goes in."""
    bench = FaultBench(dut, "test_wide_pair_write_faults", latency=7, seed=321, budget=4_000_000)
    cases = make_cases(bench, len(PAIR_WRITE_VARIANTS), 2000, 0x52000000)
    await bring_up_cases(bench, cases)

    for case, (label, kind, op, half, perform) in zip(cases, PAIR_WRITE_VARIANTS):
        region = case.spec.region
        if kind == "insert":
            newcomer = case.low
            target = insert_target(bench, case, label)
            written_rule = newcomer
            done = []
            moves = 0
        else:
            newcomer = case.top
            plan = move_plan(bench, case, label)
            (first_source, first_target), (source, target) = plan[0], plan[1]
            written_rule = next(rule for rule in case.rules
                                if bench.model.rule_by_handle(rule.handle) is not None
                                and bench.model.rule_by_handle(rule.handle).slot == source)
            done = pair_write(first_target) + pair_invalidate(first_source)
            moves = 1
        slot = target + half
        pool = case.pool(bench.rng)

        def arm(device, op=op, perform=perform, slot=slot):
            return device.force_parity(op=op, perform=perform, index=slot)

        run = await faulted_run(bench, newcomer.insert_entries(), pool, arm, label)
        command, ext = run.completions
        bench.expect(command.reason == Reason.DEVICE_ERROR and command.moves == moves and command.slot == 0,
                     f"{label}: {command}, expected DEVICE_ERROR with {moves} moves and no slot")
        check_pair_completions(bench, label, command, ext, command.index + 1)

        # Ops: the pair's write order up to the failed op, then the rollback
        written = pair_write(target)
        expected = done + written[:written.index((op, slot)) + 1]
        seen = run.seen()
        bench.expect(seen[:len(expected)] == expected,
                     f"{label}: device ops {[op_name(item) for item in seen]}, expected "
                     f"{[op_name(item) for item in expected]} and then the rollback")
        faulted = [item.performed for item in run.ops[len(done):len(expected)]]
        outcome = "taken" if perform else "discarded"
        bench.expect(faulted[-1:] == [perform] and all(faulted[:-1]),
                     f"{label}: ops taken {faulted}, expected the failed op {outcome}")
        check_rollback(bench, label, run.ops[len(expected):], target)
        check_fired(bench, label, run, [op])

        # One failed op of one failed wide command
        check_counters(bench, label, run, {Counter.COMMANDS_FAILED: 2, Counter.UPDATE_DEVICE_ERROR: 1,
                                           Counter.MOVES: moves})
        check_records(bench, label, run, region, [(op, slot)])
        check_never_hit(bench, label, run, target, written_rule)
        await check_status(bench, label, region, 0)
        await bench.check_device()

        # Nothing of the rule is left, and the same INSERT goes in
        cpls = await bench.run(newcomer.read_entries(), pool=pool, label=f"{label}: READ of the handle")
        bench.expect([cpl.reason for cpl in cpls] == [Reason.UNKNOWN_HANDLE] * 2,
                     f"{label}: READ after the failed INSERT {[str(cpl) for cpl in cpls]}")
        cpls = await bench.run(newcomer.insert_entries(), pool=pool, label=f"{label}: INSERT again")
        bench.expect(cpls[0].reason == Reason.OK and cpls[0].moves == (2 if kind == "move" else 0),
                     f"{label}: INSERT again {cpls[0]}, expected OK with "
                     f"{2 if kind == 'move' else 0} moves")
        await bench.check_device()
        await check_status(bench, f"{label}: after the INSERT again", region, 0)
        await wide_search(bench, pool, 200, f"{label}: searches after")

    await bench.read_all()
    moves = await bench.env.read_counter(Counter.MOVES)
    bench.expect(moves == bench.model.moves_done,
                 f"MOVES counter {moves}, completions report {bench.model.moves_done}")
    bench.finish()


# ----------------------------------------------------------------------------
# An INVALIDATE that fails every attempt


def degrade(bench, region):
    def apply(window):
        bench.model.set_region_flags(region, start=window[0], end=window[1], degraded=True,
                                     fail_closed=True)
    return apply


async def source_invalidate_case(bench, case, label, half):
    """The second move's source head (half 0) or tail (half 1) INVALIDATE
    fails four times after the target pair is whole."""
    region = case.spec.region
    plan = move_plan(bench, case, label)
    (first_source, first_target), (source, target) = plan[0], plan[1]
    mover = next(rule for rule in case.rules if bench.model.rule_by_handle(rule.handle) is not None
                 and bench.model.rule_by_handle(rule.handle).slot == source)
    slot = source + half
    pool = case.pool(bench.rng)

    def arm(device):
        return device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=ATTEMPTS, index=slot)

    # Tell the model that a stuck tail after a clean head leaves the move
    # done and counted, with the tail slot used
    if half:
        bench.model.expect_stuck_source_tail(region, source)
    run = await faulted_run(bench, case.top.insert_entries(), pool, arm, label, degrade(bench, region))
    command, ext = run.completions

    # Count the move only when its source head was invalidated
    moves = 1 + half
    bench.expect(command.reason == Reason.DEVICE_ERROR and command.moves == moves,
                 f"{label}: {command}, expected DEVICE_ERROR with {moves} moves")
    check_pair_completions(bench, label, command, ext, command.index + 1)
    expected = pair_write(first_target) + pair_invalidate(first_source) + pair_write(target)
    expected += [(TcamOp.INVALIDATE, source)] * (1 if half else 0)
    expected += [(TcamOp.INVALIDATE, slot)] * ATTEMPTS
    taken = [True] * (len(expected) - ATTEMPTS) + [False] * ATTEMPTS
    seen = [(op.op, op.index, op.performed) for op in run.ops]
    wanted = [item + (flag,) for item, flag in zip(expected, taken)]
    bench.expect(seen == wanted, f"{label}: device ops {seen}, expected {wanted}")
    check_fired(bench, label, run, [TcamOp.INVALIDATE] * ATTEMPTS)
    check_counters(bench, label, run, {Counter.COMMANDS_FAILED: 2, Counter.UPDATE_DEVICE_ERROR: ATTEMPTS,
                                       Counter.MOVES: moves})
    check_records(bench, label, run, region, [(TcamOp.INVALIDATE, slot)] * ATTEMPTS, slot)

    # Read the rule, whole at the target and, with a failed head, still at
    # the source, so that READ may name either
    if half:
        await read_named_slot(bench, mover, (target,), label)
        return pool
    named = await read_named_slot(bench, mover, (source, target), label)
    if named is not None:
        if bench.model.rule_by_handle(mover.handle).slot != named:
            bench.model.set_rule_slot(mover.handle, named)
        bench.model.strand_copy(region, target if named == source else source)
    return pool


async def delete_case(bench, case, label, half):
    """DELETE of the priority 2 rule whose head (half 0) or tail (half 1)
    INVALIDATE fails four times."""
    region = case.spec.region
    rule = case.rules[1]
    head = bench.model.rule_by_handle(rule.handle).slot
    slot = head + half
    pool = case.pool(bench.rng)

    def arm(device):
        return device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=ATTEMPTS, index=slot)

    def after(window):
        bench.model.wide_delete_failed(rule.handle, head_invalidated=bool(half), start=window[0],
                                       end=window[1])
        degrade(bench, region)(window)

    run = await faulted_run(bench, [rule.delete()], pool, arm, label, after)
    command = run.completions[0]
    bench.expect(command.reason == Reason.DEVICE_ERROR,
                 f"{label}: {command}, expected DEVICE_ERROR")
    expected = [(TcamOp.INVALIDATE, head, True)] * half
    expected += [(TcamOp.INVALIDATE, slot, False)] * ATTEMPTS
    seen = [(op.op, op.index, op.performed) for op in run.ops]
    bench.expect(seen == expected, f"{label}: device ops {seen}, expected {expected}")
    check_fired(bench, label, run, [TcamOp.INVALIDATE] * ATTEMPTS)
    check_counters(bench, label, run, {Counter.COMMANDS_FAILED: 1, Counter.UPDATE_DEVICE_ERROR: ATTEMPTS,
                                       Counter.MOVES: 0})
    check_records(bench, label, run, region, [(TcamOp.INVALIDATE, slot)] * ATTEMPTS, slot)

    # Read the rule, kept also once its head is invalidated (the model
    # checks the fields, and USED with both slots)
    cpls = await bench.run(rule.read_entries(), pool=pool, label=f"{label}: READ of the handle")
    bench.log.info("%s: READ gives %s", label, [str(cpl) for cpl in cpls])
    bench.expect(all(cpl.reason == Reason.OK and cpl.slot == head for cpl in cpls),
                 f"{label}: READ {[str(cpl) for cpl in cpls]}, expected the rule at slot {head}")
    return pool


async def rollback_case(bench, case, label, kind):
    """A failed pair write whose rollback INVALIDATE fails four times: the
    head of an INSERT's pair (WRITE_DATA discarded), or the tail of the first
    move's target (WRITE_DATA discarded)."""
    region = case.spec.region
    if kind == "insert":
        newcomer = case.low
        written_rule = newcomer
        target = insert_target(bench, case, label)
        slot = target
        writes = pair_write(target)[:3]
    else:
        newcomer = case.top
        source, target = move_plan(bench, case, label)[0]
        written_rule = next(rule for rule in case.rules
                            if bench.model.rule_by_handle(rule.handle) is not None
                            and bench.model.rule_by_handle(rule.handle).slot == source)
        slot = target + 1
        writes = pair_write(target)[:1]
    pool = case.pool(bench.rng)

    # One armed fault on every op at the slot: the write, then each attempt
    def arm(device):
        return device.force_parity(op=None, perform=False, count=1 + ATTEMPTS, index=slot)

    run = await faulted_run(bench, newcomer.insert_entries(), pool, arm, label, degrade(bench, region))
    command, ext = run.completions
    bench.expect(command.reason == Reason.DEVICE_ERROR and command.moves == 0 and command.slot == 0,
                 f"{label}: {command}, expected DEVICE_ERROR with no move and no slot")
    check_pair_completions(bench, label, command, ext, command.index + 1)
    expected = writes
    seen = run.seen()
    bench.expect(seen[:len(expected)] == expected,
                 f"{label}: device ops {[op_name(item) for item in seen]}, expected "
                 f"{[op_name(item) for item in expected]} and then the rollback")
    check_rollback(bench, label, run.ops[len(expected):], target, slot)
    check_fired(bench, label, run, [writes[-1][0]] + [TcamOp.INVALIDATE] * ATTEMPTS)
    check_counters(bench, label, run, {Counter.COMMANDS_FAILED: 2,
                                       Counter.UPDATE_DEVICE_ERROR: 1 + ATTEMPTS, Counter.MOVES: 0})
    check_records(bench, label, run, region,
                  [writes[-1]] + [(TcamOp.INVALIDATE, slot)] * ATTEMPTS, slot)
    check_never_hit(bench, label, run, target, written_rule)

    # The whole target pair stays counted as used
    bench.model.strand_copy(region, target)
    return pool


async def degraded_until_flush(bench, case, pool, label):
    """The degraded region refuses inserts and fails its searches closed,
    and FLUSH_REGION recovers it."""
    region = case.spec.region
    await check_status(bench, label, region, DEGRADED_AND_CLOSED)
    await bench.check_device()
    cpls = await bench.run(case.low.insert_entries(), pool=pool,
                           label=f"{label}: INSERT into the degraded region")
    bench.expect([cpl.reason for cpl in cpls] == [Reason.REGION_DEGRADED] * 2,
                 f"{label}: INSERT {[str(cpl) for cpl in cpls]}, expected REGION_DEGRADED")
    await bench.search(pool, count=200)
    closed = sum(1 for _, result in bench.last_requests if result.status == Status.FAIL_CLOSED)
    bench.expect(closed == len(bench.last_requests),
                 f"{label}: {closed} of {len(bench.last_requests)} searches failed closed")
    bench.log.info("%s: %d of %d searches after the fault failed closed", label, closed,
                   len(bench.last_requests))
    await flush_and_refill(bench, case, pool, label)


INVALIDATE_VARIANTS = (
    ("move, source head INVALIDATE fails four times", "source", 0),
    ("move, source tail INVALIDATE fails four times", "source", 1),
    ("DELETE, head INVALIDATE fails four times", "delete", 0),
    ("DELETE, tail INVALIDATE fails four times", "delete", 1),
    ("move rollback, tail INVALIDATE fails four times", "move rollback", 1),
)


@cocotb.test()
async def test_wide_invalidate_fails_four_times(dut):
    """An INVALIDATE that fails all four attempts in a wide move (the
    source's head, and its tail after a clean head), a wide DELETE (head, and
    tail after a clean head) and the rollback of a failed pair write of a
    move's target (its tail). Each completes DEVICE_ERROR after exactly four
    attempts, counts and queues UPDATE_DEVICE_ERROR per attempt and one
    INVALIDATE_FAILED naming the slot, and degrades and fail-closes its region
    with USED counting the slots the device may still hold: both pairs for a
    failed source head (the move not counted), the slot for a failed source
    tail (the move done and counted, READ naming the target), the rule's pair
    for a failed DELETE (READ returning the rule), the whole target pair for
    a failed rollback (the head invalidated after the tail's four attempts).
    The region refuses inserts until FLUSH_REGION recovers it."""
    bench = FaultBench(dut, "test_wide_invalidate_fails_four_times", latency=10, seed=322,
                       budget=5_000_000)
    cases = make_cases(bench, len(INVALIDATE_VARIANTS), 2100, 0x53000000)
    await bring_up_cases(bench, cases)

    for case, (label, kind, half) in zip(cases, INVALIDATE_VARIANTS):
        if kind == "source":
            pool = await source_invalidate_case(bench, case, label, half)
        elif kind == "delete":
            pool = await delete_case(bench, case, label, half)
        else:
            pool = await rollback_case(bench, case, label, "move")
        await degraded_until_flush(bench, case, pool, label)

    await bench.read_all()
    bench.finish()


@cocotb.test()
async def test_wide_insert_rollback_invalidate_fails(dut):
    """A wide INSERT whose head WRITE_DATA is discarded with the parity flag,
    and whose rollback INVALIDATE of the head then fails all four attempts.
    The INSERT completes DEVICE_ERROR on both entries, five UPDATE_DEVICE_ERROR
    records and one INVALIDATE_FAILED are queued, and the region is degraded
    and fail-closed with the whole target pair still counted in USED until
    FLUSH_REGION recovers it."""
    bench = FaultBench(dut, "test_wide_insert_rollback_invalidate_fails", latency=10, seed=323,
                       budget=2_000_000)
    cases = make_cases(bench, 1, 2200, 0x54000000)
    await bring_up_cases(bench, cases)
    label = "INSERT rollback, head INVALIDATE fails four times"
    pool = await rollback_case(bench, cases[0], label, "insert")
    await degraded_until_flush(bench, cases[0], pool, label)
    await bench.read_all()
    bench.finish()


# ----------------------------------------------------------------------------
# Searches across the rollback of a head WRITE_MASK_VALID that failed


@dataclass
class HeadRollback:
    """A wide INSERT into a free pair whose head WRITE_MASK_VALID the device
    takes but answers with another tag ("tag") or not at all ("drop"), and
    whose read-back is lost ("drop") or flagged ("parity"). pool "key" searches
    the new rule's key alone, "mixed" every key of the region."""

    label: str
    write: str
    read: str
    pool: str


HEAD_ROLLBACK_VARIANTS = (
    HeadRollback("head mask write with another tag, read-back lost", "tag", "drop", "key"),
    HeadRollback("head mask write lost, read-back with the parity flag", "drop", "parity", "mixed"),
)

RESPONSE_FAULTS = {"tag": TcamDevice.KIND_TAG, "drop": TcamDevice.KIND_DROP,
                   "parity": TcamDevice.KIND_FORCE_PARITY}


async def arm_response_fault(device, kind, op, slot):
    if kind == "tag":
        await device.corrupt_tag(op=op, index=slot)
    elif kind == "drop":
        await device.drop_response(op=op, index=slot)
    else:
        await device.force_parity(op=op, perform=True, index=slot)


@cocotb.test()
async def test_wide_insert_head_rollback_searches(dut):
    """At a latency of 12, a wide INSERT whose head WRITE_MASK_VALID is taken
    by the device but answered with another tag or not at all, and whose
    read-back of the head is lost or flagged. The tail and then the head are
    invalidated and both entries complete DEVICE_ERROR. Each SEARCH_WIDE
    result from the head write to the tail's INVALIDATE answers the table
    before the INSERT or, for the new rule's key alone, FAIL_CLOSED with the
    fail action, and no result names the new rule."""
    bench = FaultBench(dut, "test_wide_insert_head_rollback_searches", latency=12, seed=324,
                       budget=3_000_000)
    cases = make_cases(bench, len(HEAD_ROLLBACK_VARIANTS), 2300, 0x55000000)
    await bring_up_cases(bench, cases)

    for case, variant in zip(cases, HEAD_ROLLBACK_VARIANTS):
        label = variant.label
        region = case.spec.region
        rule = case.low
        head = insert_target(bench, case, label)
        first_error = len(bench.errors)
        if variant.pool == "key":
            pool = wide_pool([rule], gaps=(0,), rng=bench.rng)
        else:
            pool = case.pool(bench.rng)

        async def arm(device, variant=variant, head=head):
            await arm_response_fault(device, variant.write, TcamOp.WRITE_MASK_VALID, head)
            await arm_response_fault(device, variant.read, TcamOp.READ, head)

        bench.unsettled_window = None
        run = await faulted_run(bench, rule.insert_entries(), pool, arm, label, unsettled=(rule, head))
        window = bench.unsettled_window
        command, ext = run.completions
        bench.expect(command.reason == Reason.DEVICE_ERROR and command.moves == 0 and command.slot == 0,
                     f"{label}: {command}, expected DEVICE_ERROR with no move and no slot")
        check_pair_completions(bench, label, command, ext, command.index + 1)

        # Ops: the pair written, the head read back, the tail and then the head invalidated
        expected = pair_write(head) + [(TcamOp.READ, head)] + [(TcamOp.INVALIDATE, head + 1),
                                                               (TcamOp.INVALIDATE, head)]
        seen = [(op.op, op.index, op.performed) for op in run.ops]
        wanted = [item + (True,) for item in expected]
        bench.expect(seen == wanted, f"{label}: device ops {seen}, expected {wanted}")
        fired = [(item.kind, item.op) for item in run.fired]
        wanted_fired = [(RESPONSE_FAULTS[variant.write], TcamOp.WRITE_MASK_VALID),
                        (RESPONSE_FAULTS[variant.read], TcamOp.READ)]
        bench.expect(fired == wanted_fired, f"{label}: faults fired {fired}, expected {wanted_fired}")

        # Wide searches of the key on every other cycle of the window
        if window is None:
            bench.fail([f"{label}: no head WRITE_MASK_VALID at slot {head}"])
        else:
            inside = [result for request, result in run.requests
                      if request.wide and request.key == rule.probe_key
                      and window[0] <= request.issue_cycle <= window[1]]
            span = window[1] - window[0] + 1
            closed = sum(1 for result in inside if result.status == Status.FAIL_CLOSED)
            answered = sum(1 for result in inside if result.hit and result.slot == head)
            bench.log.info("%s: head %d, window %d..%d, %d wide searches of the key in its %d cycles, "
                           "%d failed closed, %d answered the rule", label, head, window[0], window[1],
                           len(inside), span, closed, answered)
            if variant.pool == "key":
                bench.expect(len(inside) >= span * 14 // 32,
                             f"{label}: only {len(inside)} wide searches of the key in {span} cycles")
            else:
                bench.expect(inside, f"{label}: no wide search of the key in the window {window}")
        check_never_hit(bench, label, run, head, rule)

        # One error per failed op, and a record for each
        drops = [variant.write, variant.read].count("drop")
        tags = [variant.write, variant.read].count("tag")
        check_counters(bench, label, run, {Counter.COMMANDS_FAILED: 2, Counter.UPDATE_DEVICE_ERROR: 2,
                                           Counter.MISSING_RSP: drops, Counter.WRONG_TAG: tags,
                                           Counter.MOVES: 0})
        codes = [record.code for record in run.records]
        wanted_codes = sorted([FaultCode.UPDATE_DEVICE_ERROR] * 2 + [FaultCode.MISSING_RSP] * drops
                              + [FaultCode.WRONG_TAG] * tags)
        bench.expect(sorted(codes) == wanted_codes,
                     f"{label}: fault records {[str(record) for record in run.records]}")

        # Nothing of the rule is left and the region is healthy
        await check_status(bench, label, region, 0)
        await bench.check_device()
        cpls = await bench.run(rule.read_entries(), pool=pool, label=f"{label}: READ of the handle")
        bench.expect([cpl.reason for cpl in cpls] == [Reason.UNKNOWN_HANDLE] * 2,
                     f"{label}: READ after the failed INSERT {[str(cpl) for cpl in cpls]}")
        await wide_search(bench, case.pool(bench.rng), 150, f"{label}: searches after")
        found = bench.errors[first_error:]
        searches = [text for text in found if text.startswith("search cycle")]
        bench.log.info("%s: %d search results and %d other checks mismatched", label, len(searches),
                       len(found) - len(searches))
        if searches:
            bench.log.info("%s: first search mismatch: %s", label, searches[0])
    bench.finish()
