# Device error tests

from dataclasses import dataclass

import cocotb

from atc_defs import IRQ_COMPLETION, IRQ_FAULT, Csr, Reason, prefix_key_mask
from command_bench import CommandBench, RegionSpec, RuleSpec, assign_probes
from env import TcamDevice
from env.records import (
    Counter,
    FaultCode,
    PoolEntry,
    TcamOp,
    search_word,
    tcam_mask_word,
)

ROUTE = RegionSpec(0, base=0, size=256, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)

# Counters that no case here may move
QUIET_COUNTERS = (
    Counter.KEY_PARITY,
    Counter.SEARCH_DEVICE_ERROR,
    Counter.FAIL_CLOSED_RESULTS,
    Counter.EXTRA_RSP,
    Counter.WRONG_TAG,
    Counter.COMMANDS_REJECTED,
)

REGION_DEGRADED = 1 << 0
REGION_FAIL_CLOSED = 1 << 1


def route(handle, prefix, length, action, rng):
    key, mask = prefix_key_mask(ROUTE.key_width, prefix, length)
    rule = RuleSpec(ROUTE.region, handle, key, mask, action, 0, length)
    return assign_probes([rule], rng, ROUTE.key_width)[0]


@dataclass
class Case:
    """A /24 rule under its own /8 ancestor; the /24 is the one hit by the fault."""

    ancestor: RuleSpec
    target: RuleSpec

    def pool(self):
        return [self.target.entry(), self.ancestor.entry()]


def make_cases(rng, count):
    cases = []
    for number in range(count):
        top = 0x20 + 0x10 * number
        ancestor = route(200 + 2 * number, top, 8, 0x40000000 + number, rng)
        target = route(201 + 2 * number, (top << 16) | rng.getrandbits(16), 24,
                       0x50000000 + number, rng)
        cases.append(Case(ancestor, target))
    return cases


def full_pool(cases):
    pool = [entry for case in cases for entry in case.pool()]
    pool.append(PoolEntry(0x01020304, ROUTE.region))
    return pool


@dataclass
class FaultRun:
    """What one command with an armed device fault left behind."""

    completion: object
    deltas: list
    faults: list
    ops: list
    fired: list
    irq: int
    batch: object


async def run_faulted(bench, descriptor, pool, arm, expected, label):
    """Run one command with a device fault armed and searches for the affected
    keys at full rate, checked against the model."""
    env = bench.env
    device = env.device
    bench.log.info("%s", label)

    # Start from an empty fault queue and known counters
    await env.drain_faults()
    await env.csr_write(Csr.IRQ_STATUS, IRQ_COMPLETION | IRQ_FAULT)
    before = await env.read_counters()
    device.read_ops()
    device.read_fired()

    # Run the command under searches
    await arm(device)
    await bench.start_searches(pool)
    indices = bench.next_indices(1)
    submit_cycle = env.cycle
    completions = await env.run_commands([descriptor])
    collect_cycle = env.cycle
    batch = await bench.stop_searches()
    bench.check_completions([descriptor], indices, completions, submit_cycle, collect_cycle,
                            device_fault=True)
    bench.fail(bench.checker.check())
    completion = completions[0]
    bench.expect(completion.reason == expected,
                 f"{label}: completion {completion}, expected reason {expected.name}")

    # Collect counters, faults and device ops
    after = await env.read_counters()
    irq = await env.csr_read(Csr.IRQ_STATUS)
    faults = await env.drain_faults()
    pending = device.pending()
    if pending:
        bench.fail([f"{label}: injected fault never fired (pending 0x{pending:x})"])
        await device.clear_faults()
    deltas = [(new - old) & 0xFFFFFFFF for new, old in zip(after, before)]
    run = FaultRun(completion, deltas, faults, device.read_ops(), device.read_fired(), irq, batch)
    bench.log.info("%s: %s, faults [%s], %d searches", label, completion,
                   ", ".join(str(record) for record in faults), len(batch.pairs()))
    return run


def check_counters(bench, label, run, exact, nonzero=()):
    expected = {counter: 0 for counter in QUIET_COUNTERS}
    expected.update(exact)
    for counter, value in expected.items():
        bench.expect(run.deltas[counter] == value,
                     f"{label}: counter {counter.name} moved by {run.deltas[counter]}, "
                     f"expected {value}")
    for counter in nonzero:
        bench.expect(run.deltas[counter] > 0, f"{label}: counter {counter.name} did not move")
        bench.log.info("%s: counter %s moved by %d", label, counter.name, run.deltas[counter])


def check_faults(bench, label, run, exact, nonzero=()):
    codes = [record.code for record in run.faults]
    shown = [str(record) for record in run.faults]
    for code, count in exact.items():
        bench.expect(codes.count(code) == count,
                     f"{label}: {codes.count(code)} {code.name} records, expected {count}: {shown}")
    for code in nonzero:
        bench.expect(codes.count(code) > 0, f"{label}: no {code.name} record: {shown}")
    unexpected = [str(record) for record in run.faults
                  if record.code not in exact and record.code not in nonzero]
    bench.expect(not unexpected, f"{label}: unexpected fault records {unexpected}")
    bench.expect(bool(run.irq & IRQ_FAULT), f"{label}: IRQ_STATUS 0x{run.irq:x} without FAULT")


def check_fired(bench, label, run, expected):
    fired = [(item.kind, item.op) for item in run.fired]
    bench.expect(fired == expected, f"{label}: faults fired {fired}, expected {expected}")


def insert_slot(bench, label, run):
    """Slot the INSERT wrote, from the device's op log."""
    writes = [op for op in run.ops if op.op == TcamOp.WRITE_DATA]
    bench.expect(len(writes) == 1, f"{label}: {len(writes)} WRITE_DATA ops, expected 1")
    return writes[0].index if writes else None


def check_never_hit(bench, label, run, slot):
    hits = [result.cycle for _, result in run.batch.pairs() if result.hit and result.slot == slot]
    bench.expect(not hits, f"{label}: searches hit slot {slot} at cycles {hits[:4]}")


async def check_region_healthy(bench, label):
    status = await bench.env.region_status(ROUTE.region)
    used = (status >> 16) & 0x1FFF
    rules = bench.model.region_used(ROUTE.region)
    bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                 f"{label}: REGION_STATUS 0x{status:x} degraded or fail-closed")
    bench.expect(used == rules, f"{label}: REGION_STATUS.USED {used}, expected {rules}")


async def check_slot(bench, label, slot, rule):
    """Backdoor view of a slot: the rule's words and valid, or invalid."""
    entry = await bench.env.device.peek(slot)
    if rule is None:
        bench.expect(not entry.valid, f"{label}: device slot {slot} left valid")
        return
    data = search_word(rule.key, rule.table)
    mask = tcam_mask_word(rule.mask)
    bench.expect(entry.valid and entry.data == data and entry.mask == mask,
                 f"{label}: device slot {slot} valid {int(entry.valid)} data 0x{entry.data:x} "
                 f"mask 0x{entry.mask:x}, expected data 0x{data:x} mask 0x{mask:x}")


async def check_insert_undone(bench, case, pool, slot, label):
    """A failed INSERT left nothing: slot invalid, handle unknown, and the same
    handle and prefix go in cleanly afterwards."""
    await check_slot(bench, label, slot, None)
    await check_region_healthy(bench, label)
    cpls = await bench.run([case.target.read()], pool=case.pool(),
                           label=f"{label}: READ of the failed handle")
    bench.expect(cpls[0].reason == Reason.UNKNOWN_HANDLE,
                 f"{label}: READ after the failed INSERT gave {cpls[0]}")
    cpls = await bench.run([case.target.insert()], pool=case.pool(),
                           label=f"{label}: INSERT again")
    bench.expect(cpls[0].reason == Reason.OK, f"{label}: second INSERT gave {cpls[0]}")
    await bench.search(pool, count=400)
    await bench.check_device()


async def check_insert_live(bench, case, pool, slot, label):
    """An INSERT that completed OK after a recovered error: its rule is in the
    device, READ returns it and searches find it."""
    rule = bench.model.rule_by_handle(case.target.handle)
    bench.expect(rule is not None and rule.slot == slot,
                 f"{label}: completion slot {None if rule is None else rule.slot}, device wrote "
                 f"slot {slot}")
    await check_slot(bench, label, slot, case.target)
    await check_region_healthy(bench, label)
    cpls = await bench.run([case.target.read()], pool=case.pool(), label=f"{label}: READ")
    bench.expect(cpls[0].reason == Reason.OK, f"{label}: READ gave {cpls[0]}")
    batch = await bench.search(case.pool(), count=400)
    hits = sum(1 for request, result in batch.pairs()
               if request.entry == case.target.entry() and result.hit and result.slot == slot)
    bench.expect(hits > 0, f"{label}: no search hit the inserted rule")
    await bench.check_device()


async def bring_up(bench, cases, with_targets=False):
    pool = full_pool(cases)
    await bench.bring_up([ROUTE], pool=pool)
    rules = [case.ancestor for case in cases]
    if with_targets:
        rules += [case.target for case in cases]
    cpls = await bench.run([rule.insert() for rule in rules], pool=pool, label="base rules")
    bench.expect(all(cpl.reason == Reason.OK for cpl in cpls),
                 f"base rules: {[str(cpl) for cpl in cpls if cpl.reason != Reason.OK]}")

    # Forget the ops of the start-up sweep and the base rules
    bench.env.device.read_ops()
    bench.env.device.read_fired()
    return pool


@cocotb.test()
async def test_insert_write_data_errors(dut):
    """INSERT whose WRITE_DATA fails (parity flag with the op discarded or
    performed, response dropped): DEVICE_ERROR, slot invalidated, nothing
    changed."""
    bench = CommandBench(dut, "test_insert_write_data_errors", latency=12, seed=61)
    cases = make_cases(bench.rng, 3)
    pool = await bring_up(bench, cases)

    variants = (
        ("WRITE_DATA parity flag, op discarded",
         lambda device: device.force_parity(op=TcamOp.WRITE_DATA, perform=False),
         TcamDevice.KIND_FORCE_PARITY, False, 0),
        ("WRITE_DATA parity flag, op performed",
         lambda device: device.force_parity(op=TcamOp.WRITE_DATA, perform=True),
         TcamDevice.KIND_FORCE_PARITY, True, 0),
        ("WRITE_DATA response dropped, op performed",
         lambda device: device.drop_response(op=TcamOp.WRITE_DATA),
         TcamDevice.KIND_DROP, True, 1),
    )
    for case, (label, arm, kind, performed, missing) in zip(cases, variants):
        run = await run_faulted(bench, case.target.insert(), case.pool(), arm,
                                Reason.DEVICE_ERROR, label)
        check_fired(bench, label, run, [(kind, TcamOp.WRITE_DATA)])
        slot = insert_slot(bench, label, run)
        if slot is None:
            continue

        # Check the op sequence: data written or discarded, no mask, slot invalidated
        at_slot = [(op.op, op.performed) for op in run.ops if op.index == slot]
        bench.expect(at_slot[:1] == [(TcamOp.WRITE_DATA, performed)],
                     f"{label}: ops at slot {slot} {at_slot}")
        bench.expect((TcamOp.INVALIDATE, True) in at_slot[1:],
                     f"{label}: slot {slot} not invalidated after the failed write: {at_slot}")
        masks = [op for op in run.ops if op.op == TcamOp.WRITE_MASK_VALID]
        bench.expect(not masks, f"{label}: WRITE_MASK_VALID issued after the failed write")

        # A missing response counts MISSING_RSP once; the command is one
        # update that met one device error and failed
        check_counters(bench, label, run, {
            Counter.COMMANDS_FAILED: 1,
            Counter.COMMANDS_OK: 0,
            Counter.UPDATE_DEVICE_ERROR: 1,
            Counter.MISSING_RSP: missing,
        })
        expected_faults = {FaultCode.UPDATE_DEVICE_ERROR: 1}
        if missing:
            expected_faults[FaultCode.MISSING_RSP] = 1
        check_faults(bench, label, run, expected_faults)
        check_never_hit(bench, label, run, slot)
        await check_insert_undone(bench, case, pool, slot, label)
    bench.finish()


@cocotb.test()
async def test_insert_write_mask_valid_errors(dut):
    """INSERT whose WRITE_MASK_VALID fails: the block reads the mask back and
    completes DEVICE_ERROR when the slot is invalid, OK when it holds the
    rule."""
    bench = CommandBench(dut, "test_insert_write_mask_valid_errors", latency=3, seed=62)
    cases = make_cases(bench.rng, 3)
    pool = await bring_up(bench, cases)

    variants = (
        ("WRITE_MASK_VALID parity flag, op discarded",
         lambda device: device.force_parity(op=TcamOp.WRITE_MASK_VALID, perform=False),
         TcamDevice.KIND_FORCE_PARITY, False, 0, Reason.DEVICE_ERROR),
        ("WRITE_MASK_VALID parity flag, op performed",
         lambda device: device.force_parity(op=TcamOp.WRITE_MASK_VALID, perform=True),
         TcamDevice.KIND_FORCE_PARITY, True, 0, Reason.OK),
        ("WRITE_MASK_VALID response dropped, op performed",
         lambda device: device.drop_response(op=TcamOp.WRITE_MASK_VALID),
         TcamDevice.KIND_DROP, True, 1, Reason.OK),
    )
    for case, (label, arm, kind, performed, missing, reason) in zip(cases, variants):
        run = await run_faulted(bench, case.target.insert(), case.pool(), arm, reason, label)
        check_fired(bench, label, run, [(kind, TcamOp.WRITE_MASK_VALID)])
        slot = insert_slot(bench, label, run)
        if slot is None:
            continue

        # Check the op sequence: data, mask with valid, then the read-back
        at_slot = [(op.op, op.performed) for op in run.ops if op.index == slot]
        bench.expect(at_slot[:2] == [(TcamOp.WRITE_DATA, True),
                                     (TcamOp.WRITE_MASK_VALID, performed)],
                     f"{label}: ops at slot {slot} {at_slot}")
        bench.expect((TcamOp.READ, True) in at_slot[2:],
                     f"{label}: slot {slot} not read back after the failed write: {at_slot}")

        # One update that met one device error, failed or recovered
        failed = int(reason != Reason.OK)
        check_counters(bench, label, run, {
            Counter.COMMANDS_FAILED: failed,
            Counter.COMMANDS_OK: 1 - failed,
            Counter.UPDATE_DEVICE_ERROR: 1,
            Counter.MISSING_RSP: missing,
        })
        expected_faults = {FaultCode.UPDATE_DEVICE_ERROR: 1}
        if missing:
            expected_faults[FaultCode.MISSING_RSP] = 1
        check_faults(bench, label, run, expected_faults)
        if failed:
            check_never_hit(bench, label, run, slot)
            await check_insert_undone(bench, case, pool, slot, label)
        else:
            await check_insert_live(bench, case, pool, slot, label)
    bench.finish()


@cocotb.test()
async def test_delete_invalidate_retries(dut):
    """DELETE whose INVALIDATE fails one to three times, or loses its
    response once: reissued until clean, completes OK, region healthy."""
    bench = CommandBench(dut, "test_delete_invalidate_retries", latency=7, seed=63)
    cases = make_cases(bench.rng, 4)
    pool = await bring_up(bench, cases, with_targets=True)

    variants = [(f"INVALIDATE parity flag {count}x, op discarded", count, False)
                for count in (1, 2, 3)]
    variants.append(("INVALIDATE response dropped once, op performed", 1, True))
    for case, (label, count, drop) in zip(cases, variants):
        slot = bench.model.rule_by_handle(case.target.handle).slot
        if drop:
            def arm(device, slot=slot):
                return device.drop_response(op=TcamOp.INVALIDATE, index=slot)
            kind = TcamDevice.KIND_DROP
        else:
            def arm(device, slot=slot, count=count):
                return device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=count,
                                           index=slot)
            kind = TcamDevice.KIND_FORCE_PARITY
        run = await run_faulted(bench, case.target.delete(), case.pool(), arm, Reason.OK, label)
        check_fired(bench, label, run, [(kind, TcamOp.INVALIDATE)] * count)

        # Check the reissues: every failed attempt, then exactly one clean one
        attempts = [op.performed for op in run.ops if op.index == slot]
        expected = [True] * (count + 1) if drop else [False] * count + [True]
        others = [op for op in run.ops if op.index != slot]
        bench.expect(attempts == expected and all(op.op == TcamOp.INVALIDATE for op in run.ops),
                     f"{label}: INVALIDATE attempts at slot {slot} performed {attempts}, "
                     f"expected {expected}")
        bench.expect(not others, f"{label}: ops at other slots {others}")

        # One failed attempt is one error whichever way UPDATE_DEVICE_ERROR is
        # read. With two or three the specification does not settle whether the
        # counter and the fault count the command or every failed attempt, so
        # those are only checked to have moved.
        exact = {
            Counter.COMMANDS_FAILED: 0,
            Counter.COMMANDS_OK: 1,
            Counter.MISSING_RSP: int(drop),
        }
        expected_faults = {}
        nonzero_counters = ()
        nonzero_faults = ()
        if count == 1:
            exact[Counter.UPDATE_DEVICE_ERROR] = 1
            expected_faults[FaultCode.UPDATE_DEVICE_ERROR] = 1
        else:
            nonzero_counters = (Counter.UPDATE_DEVICE_ERROR,)
            nonzero_faults = (FaultCode.UPDATE_DEVICE_ERROR,)
        if drop:
            expected_faults[FaultCode.MISSING_RSP] = 1
        check_counters(bench, label, run, exact, nonzero_counters)
        check_faults(bench, label, run, expected_faults, nonzero_faults)

        # The rule is gone and its handle and prefix can come back
        await check_slot(bench, label, slot, None)
        await check_region_healthy(bench, label)
        cpls = await bench.run([case.target.read()], pool=case.pool(),
                               label=f"{label}: READ of the deleted handle")
        bench.expect(cpls[0].reason == Reason.UNKNOWN_HANDLE,
                     f"{label}: READ after the DELETE gave {cpls[0]}")
        cpls = await bench.run([case.target.insert()], pool=case.pool(),
                               label=f"{label}: INSERT again")
        bench.expect(cpls[0].reason == Reason.OK, f"{label}: INSERT again gave {cpls[0]}")
        await bench.search(pool, count=400)
        await bench.check_device()
    bench.finish()
