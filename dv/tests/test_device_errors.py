# Device error tests

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from atc_defs import IRQ_COMPLETION, IRQ_FAULT, Csr, Reason, Status, prefix_key_mask
from command_bench import CommandBench, RegionSpec, RuleSpec, assign_probes
from env import TcamDevice
from env.records import (
    Counter,
    FaultCode,
    PoolEntry,
    TcamField,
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


async def run_faulted(bench, descriptor, pool, arm, expected, label, unsettled=None):
    """Run one command with a device fault armed and searches for the affected
    keys at full rate, checked against the model. unsettled names the rule of
    an INSERT whose WRITE_MASK_VALID may fail, so that searches that hit it
    before the outcome is settled may fail closed."""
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
    ops = device.read_ops()
    if unsettled is not None:
        head = next((op.index for op in ops if op.op == TcamOp.WRITE_DATA), None)
        if head is not None:
            bench.settle_failed_write(ops, ROUTE.region, head, unsettled.key, unsettled.mask,
                                      collect_cycle)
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
    run = FaultRun(completion, deltas, faults, ops, device.read_fired(), irq, batch)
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
    await insert_base_rules(bench, rules, pool)
    return pool


async def insert_base_rules(bench, rules, pool):
    """Insert the base rules, each OK, and forget the ops of the start-up
    sweep and the base rules."""
    cpls = await bench.run([rule.insert() for rule in rules], pool=pool, label="base rules")
    bench.expect(all(cpl.reason == Reason.OK for cpl in cpls),
                 f"base rules: {[str(cpl) for cpl in cpls if cpl.reason != Reason.OK]}")
    bench.env.device.read_ops()
    bench.env.device.read_fired()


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
        run = await run_faulted(bench, case.target.insert(), case.pool(), arm, reason, label,
                                unsettled=case.target)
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

        # One update that met one device error, failed or recovered. Searches that hit the
        # slot before the read-back settled it fail closed.
        failed = int(reason != Reason.OK)
        closed = sum(1 for _, result in run.batch.pairs() if result.status == Status.FAIL_CLOSED)
        check_counters(bench, label, run, {
            Counter.COMMANDS_FAILED: failed,
            Counter.COMMANDS_OK: 1 - failed,
            Counter.UPDATE_DEVICE_ERROR: 1,
            Counter.MISSING_RSP: missing,
            Counter.FAIL_CLOSED_RESULTS: closed,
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


# ----------------------------------------------------------------------------
# Searches across the rollback of an INSERT whose WRITE_MASK_VALID failed

# A route region high in the slot range, with four rules of other prefixes
ROLLBACK_REGION = RegionSpec(2, base=1600, size=24, key_width=32, default_action=0xD2,
                             fail_action=0xF2)
ROLLBACK_BASE_RULES = ((0x0A, 8, 0x000000A1), (0xAC1, 12, 0x000000A2), (0xC0A8, 16, 0x000000A3),
                       (0x644, 10, 0x000000A4))
ROLLBACK_ACTION = 0xA8D4E6C4
ATTEMPTS = 4

# Mask bit set behind the block's back, above the region's key bits, so the
# slot still matches the rule's own key but reads back with another mask
NARROWED_MASK_BIT = 100


@dataclass
class Rollback:
    """One INSERT of a /32 rule whose WRITE_MASK_VALID the device takes but
    answers with another tag ("tag") or not at all ("drop"), and what its
    read-back meets: the same, the parity flag ("parity") or nothing. outcome
    is "rollback" (a clean INVALIDATE), "stuck" (four failed INVALIDATEs) or
    "kept" (the read-back shows the insert took effect). pool "key" searches
    the new key alone, "mixed" every key of the region. fired lists the
    faults in the order they fire, as (kind, op)."""

    label: str
    write: str
    read: str
    outcome: str = "rollback"
    pool: str = "key"
    under_ancestor: bool = False
    narrow_mask: bool = False
    fired: list = field(default_factory=list)


def _response_fault(kind):
    return {"tag": TcamDevice.KIND_TAG, "drop": TcamDevice.KIND_DROP,
            "parity": TcamDevice.KIND_FORCE_PARITY}[kind]


async def _arm_one(device, kind, op):
    if kind == "tag":
        await device.corrupt_tag(op=op)
    elif kind == "drop":
        await device.drop_response(op=op)
    elif kind == "parity":
        await device.force_parity(op=op, perform=True)
    elif kind is not None:
        raise ValueError(f"no device fault {kind}")


def rollback_variant(label, write, read, **options):
    """A Rollback with the faults that fire listed from write, read and outcome."""
    variant = Rollback(label, write, read, **options)
    variant.fired = [(_response_fault(write), TcamOp.WRITE_MASK_VALID)]
    if read is not None:
        variant.fired.append((_response_fault(read), TcamOp.READ))
    if variant.outcome == "stuck":
        variant.fired += [(TcamDevice.KIND_FORCE_PARITY, TcamOp.INVALIDATE)] * ATTEMPTS
    return variant


ROLLBACK_VARIANTS = {
    "issue": rollback_variant("mask write answered with another tag, read-back lost", "tag", "drop"),
    "issue mixed": rollback_variant("mask write with another tag, read-back lost, mixed keys", "tag",
                                    "drop", pool="mixed"),
    "lost write": rollback_variant("mask write lost, read-back with another tag", "drop", "tag"),
    "lost write parity": rollback_variant("mask write lost, read-back with the parity flag, key under "
                                          "10.0.0.0/8, mixed keys", "drop", "parity",
                                          under_ancestor=True, pool="mixed"),
    "tag parity": rollback_variant("mask write with another tag, read-back with the parity flag",
                                   "tag", "parity"),
    "other mask": rollback_variant("mask write with another tag, read-back valid with another mask",
                                   "tag", None, narrow_mask=True),
    "kept": rollback_variant("mask write with another tag, read-back shows the rule", "tag", None,
                             outcome="kept"),
    "kept mixed": rollback_variant("mask write lost, read-back shows the rule, key under 10.0.0.0/8, "
                                   "mixed keys", "drop",
                                   None, outcome="kept", pool="mixed", under_ancestor=True),
    "stuck": rollback_variant("mask write with another tag, read-back lost, rollback INVALIDATE "
                              "fails four times", "tag", "drop", outcome="stuck", pool="mixed"),
}


@dataclass
class RollbackSetup:
    bench: object
    base: list
    miss: PoolEntry
    handle: int = 300

    def newcomer(self, under_ancestor):
        """A new /32 rule, outside every base prefix or under 10.0.0.0/8."""
        self.handle += 1
        prefix = (0x0A0B0C00 if under_ancestor else 0xC6336400) | (self.handle & 0xFF)
        key, mask = prefix_key_mask(32, prefix, 32)
        rule = RuleSpec(ROLLBACK_REGION.region, self.handle, key, mask, ROLLBACK_ACTION, 0, 32)
        rule.probe_key = key
        return rule

    def pool(self, rule, kind):
        if kind == "key":
            return [rule.entry()]
        return [rule.entry()] + [base.entry() for base in self.base] + [self.miss]


async def rollback_bring_up(bench):
    rng = bench.rng
    base = []
    for number, (prefix, length, action) in enumerate(ROLLBACK_BASE_RULES):
        key, mask = prefix_key_mask(32, prefix, length)
        base.append(RuleSpec(ROLLBACK_REGION.region, 280 + number, key, mask, action, 0, length))
    assign_probes(base, rng, 32)
    miss = PoolEntry(0xDB000000 | rng.getrandbits(16), ROLLBACK_REGION.region)
    setup = RollbackSetup(bench, base, miss)
    pool = [rule.entry() for rule in base] + [miss]
    await bench.bring_up([ROLLBACK_REGION], pool=pool)
    await insert_base_rules(bench, base, pool)
    return setup


async def narrow_mask_after_write(bench, bit):
    """Set one mask bit of the slot that the next WRITE_MASK_VALID writes,
    with its parity kept good, as soon as the write is on the bus."""
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        if int(dut.tcam_cmd_valid.value) and int(dut.tcam_cmd_op.value) == TcamOp.WRITE_MASK_VALID:
            slot = int(dut.tcam_cmd_index.value)
            break
    await bench.env.device.flip_with_parity(slot, TcamField.MASK, bit)
    bench.log.info("mask bit %d of slot %d set at cycle %d", bit, slot, bench.env.cycle)
    return slot


async def run_rollback(bench, setup, variant):
    """Run one INSERT whose WRITE_MASK_VALID fails under searches of its key on
    every free cycle, and check each search, the ops, counters and records."""
    env = bench.env
    device = env.device
    region = ROLLBACK_REGION.region
    label = variant.label
    rule = setup.newcomer(variant.under_ancestor)
    pool = setup.pool(rule, variant.pool)
    bench.log.info("%s: INSERT of handle %d, key 0x%08x", label, rule.handle, rule.key)

    # Start from an empty fault queue and known counters
    await env.drain_faults()
    await env.csr_write(Csr.IRQ_STATUS, IRQ_COMPLETION | IRQ_FAULT)
    before = await env.read_counters()
    device.read_ops()
    device.read_fired()

    # Arm the faults, the write's first and the read-back's second
    await _arm_one(device, variant.write, TcamOp.WRITE_MASK_VALID)
    await _arm_one(device, variant.read, TcamOp.READ)
    if variant.outcome == "stuck":
        await device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=ATTEMPTS)
    flip = None
    if variant.narrow_mask:
        flip = cocotb.start_soon(narrow_mask_after_write(bench, NARROWED_MASK_BIT))

    # Run the INSERT under searches
    descriptor = rule.insert()
    await bench.start_searches(pool)
    indices = bench.next_indices(1)
    submit_cycle = env.cycle
    completions = await env.run_commands([descriptor])
    collect_cycle = env.cycle
    batch = await bench.stop_searches()
    if flip is not None and not flip.done():
        flip.cancel()
        bench.fail([f"{label}: no WRITE_MASK_VALID seen to narrow"])
    ops = device.read_ops()
    fired = device.read_fired()

    # Check the completion, then each search against the model
    bench.check_completions([descriptor], indices, completions, submit_cycle, collect_cycle,
                            device_fault=True)
    completion = completions[0]
    reason = Reason.OK if variant.outcome == "kept" else Reason.DEVICE_ERROR
    bench.expect(completion.reason == reason,
                 f"{label}: completion {completion}, expected reason {reason.name}")
    writes = [op for op in ops if op.op == TcamOp.WRITE_DATA]
    slot = writes[0].index if len(writes) == 1 else None
    bench.expect(slot is not None, f"{label}: {len(writes)} WRITE_DATA ops, expected 1")
    command_end = bench.last_windows[0][1]
    window = None
    if slot is not None:
        window = bench.settle_failed_write(ops, region, slot, rule.key, rule.mask, command_end)
    if variant.outcome == "stuck" and slot is not None:
        bench.model.strand_copy(region, slot)
        bench.model.set_region_flags(region, start=bench.last_windows[0][0], end=command_end,
                                     degraded=True, fail_closed=True)
    bench.fail(bench.checker.check())
    if slot is None or window is None:
        bench.fail([f"{label}: no WRITE_MASK_VALID at the INSERT's slot"])
        return rule, None

    # Ops at the slot: data, mask, read-back, then the rollback
    at_slot = [(op.op, op.performed) for op in ops if op.index == slot]
    expected = [(TcamOp.WRITE_DATA, True), (TcamOp.WRITE_MASK_VALID, True), (TcamOp.READ, True)]
    if variant.outcome == "rollback":
        expected.append((TcamOp.INVALIDATE, True))
    elif variant.outcome == "stuck":
        expected += [(TcamOp.INVALIDATE, False)] * ATTEMPTS
    bench.expect(at_slot == expected, f"{label}: ops at slot {slot} {at_slot}, expected {expected}")
    others = [(op.op.name, op.index) for op in ops if op.index != slot]
    bench.expect(not others, f"{label}: ops at other slots {others}")
    seen_fired = [(item.kind, item.op) for item in fired]
    bench.expect(seen_fired == variant.fired,
                 f"{label}: faults fired {seen_fired}, expected {variant.fired}")
    pending = device.pending()
    if pending:
        bench.fail([f"{label}: injected fault never fired (pending 0x{pending:x})"])
        await device.clear_faults()

    # Searches of the key on every free cycle of the window, none with the rule
    # unless the insert took effect
    ours = [(request, result) for request, result in batch.pairs()
            if request.entry == rule.entry()]
    inside = [(request, result) for request, result in ours
              if window[0] <= request.cycle <= window[1]]
    span = window[1] - window[0] + 1
    closed = sum(1 for _, result in inside if result.status == Status.FAIL_CLOSED)
    bench.log.info("%s: slot %d, window %d..%d, %d of its %d cycles searched the key, %d failed "
                   "closed", label, slot, window[0], window[1], len(inside), span, closed)
    if variant.pool == "key":
        bench.expect(len(inside) >= span * 14 // 16,
                     f"{label}: only {len(inside)} searches of the key in {span} window cycles")
    else:
        bench.expect(inside, f"{label}: no search of the key in the window {window}")
    if variant.outcome != "kept":
        hits = [result.cycle for _, result in ours if result.hit and result.slot == slot]
        bench.expect(not hits, f"{label}: searches answered the rolled-back rule at slot {slot}, "
                     f"results at cycles {hits[:4]}")

    # Counters and fault records: one error per failed op
    after = await env.read_counters()
    irq = await env.csr_read(Csr.IRQ_STATUS)
    records = await env.drain_faults()
    deltas = [(new - old) & 0xFFFFFFFF for new, old in zip(after, before)]
    kinds = [kind for kind, _ in variant.fired]
    failed_ops = len(variant.fired)
    closed_results = sum(1 for _, result in batch.pairs() if result.status == Status.FAIL_CLOSED)
    run = FaultRun(completion, deltas, records, ops, fired, irq, batch)
    check_counters_exact(bench, label, run, {
        Counter.COMMANDS_FAILED: int(reason != Reason.OK),
        Counter.COMMANDS_OK: int(reason == Reason.OK),
        Counter.UPDATE_DEVICE_ERROR: failed_ops,
        Counter.MISSING_RSP: kinds.count(TcamDevice.KIND_DROP),
        Counter.WRONG_TAG: kinds.count(TcamDevice.KIND_TAG),
        Counter.FAIL_CLOSED_RESULTS: closed_results,
        Counter.SEARCH_DEVICE_ERROR: 0,
        Counter.KEY_PARITY: 0,
        Counter.EXTRA_RSP: 0,
        Counter.COMMANDS_REJECTED: 0,
    })
    expected_records = {FaultCode.UPDATE_DEVICE_ERROR: failed_ops}
    if kinds.count(TcamDevice.KIND_DROP):
        expected_records[FaultCode.MISSING_RSP] = kinds.count(TcamDevice.KIND_DROP)
    if kinds.count(TcamDevice.KIND_TAG):
        expected_records[FaultCode.WRONG_TAG] = kinds.count(TcamDevice.KIND_TAG)
    if variant.outcome == "stuck":
        expected_records[FaultCode.INVALIDATE_FAILED] = 1
    check_faults(bench, label, run, expected_records)
    return rule, slot


def check_counters_exact(bench, label, run, exact):
    for counter, value in exact.items():
        bench.expect(run.deltas[counter] == value,
                     f"{label}: counter {counter.name} moved by {run.deltas[counter]}, "
                     f"expected {value}")


async def check_rollback_after(bench, setup, variant, rule, slot):
    """What the INSERT left: nothing after a rollback, the rule after a kept
    insert, and a degraded, fail-closed region after a stuck rollback."""
    label = variant.label
    region = ROLLBACK_REGION.region
    pool = setup.pool(rule, "mixed")
    status = await bench.env.region_status(region)
    used = (status >> 16) & 0x1FFF
    bench.expect(used == bench.model.region_used(region),
                 f"{label}: REGION_STATUS.USED {used}, expected {bench.model.region_used(region)}")
    flags = status & (REGION_DEGRADED | REGION_FAIL_CLOSED)
    if variant.outcome == "stuck":
        bench.expect(flags == REGION_DEGRADED | REGION_FAIL_CLOSED,
                     f"{label}: REGION_STATUS 0x{status:x}, expected degraded and fail-closed")
        batch = await bench.search(pool, count=120)
        statuses = {result.status for _, result in batch.pairs()}
        bench.expect(statuses == {Status.FAIL_CLOSED},
                     f"{label}: searches of the degraded region gave statuses {sorted(statuses)}")
        await bench.check_device()
        return
    bench.expect(flags == 0, f"{label}: REGION_STATUS 0x{status:x} degraded or fail-closed")
    if variant.outcome == "kept":
        await check_slot(bench, label, slot, rule)
        batch = await bench.search(pool, count=150)
        hits = sum(1 for request, result in batch.pairs()
                   if request.entry == rule.entry() and result.hit and result.slot == slot)
        closed = sum(1 for _, result in batch.pairs() if result.status == Status.FAIL_CLOSED)
        bench.expect(hits > 0 and closed == 0,
                     f"{label}: {hits} searches hit the rule and {closed} failed closed afterwards")
    else:
        await check_slot(bench, label, slot, None)
        cpls = await bench.run([rule.read()], pool=pool, label=f"{label}: READ of the handle")
        bench.expect(cpls[0].reason == Reason.UNKNOWN_HANDLE,
                     f"{label}: READ after the failed INSERT gave {cpls[0]}")
        await bench.search(pool, count=100)
    await bench.check_device()


async def rollback_searches(dut, name, latency, seed, names):
    """Run the named Rollback variants, in order, in one region."""
    bench = CommandBench(dut, name, latency=latency, seed=seed)
    setup = await rollback_bring_up(bench)
    for key in names:
        variant = ROLLBACK_VARIANTS[key]
        first_error = len(bench.errors)
        rule, slot = await run_rollback(bench, setup, variant)
        if slot is not None:
            await check_rollback_after(bench, setup, variant, rule, slot)

        # Report each case's mismatches, also past the bench's log limit
        found = bench.errors[first_error:]
        searches = [text for text in found if text.startswith("search cycle")]
        others = [text for text in found if not text.startswith("search cycle")]
        bench.log.info("%s: %d search results and %d other checks mismatched", variant.label,
                       len(searches), len(others))
        if searches:
            bench.log.info("%s: first search mismatch: %s", variant.label, searches[0])
        for text in others:
            bench.log.info("%s", text)
    bench.finish()


@cocotb.test()
async def test_insert_rollback_searches(dut):
    """At a latency of 7, INSERTs of a /32 rule into a route region at slots
    1600 to 1623 whose WRITE_MASK_VALID the device takes but answers with
    another tag or not at all, and whose read-back is lost, flagged, answered
    with another tag or valid with another mask. Every search of the key on
    each free cycle from the write to the rollback INVALIDATE answers the
    table before the INSERT or FAIL_CLOSED with the fail action, and a
    search of any other key answers the table alone. A rollback INVALIDATE
    that fails four times leaves the region degraded and fail-closed without
    a search ever answering the rule."""
    await rollback_searches(dut, "test_insert_rollback_searches", 7, 64,
                            ("issue", "issue mixed", "lost write", "lost write parity", "tag parity",
                             "other mask", "stuck"))


@cocotb.test()
async def test_insert_rollback_searches_latency_2(dut):
    """The rollback cases at a latency of 2: another tag on the mask write
    with the read-back lost or flagged, and a read-back valid with another
    mask."""
    await rollback_searches(dut, "test_insert_rollback_searches_latency_2", 2, 65,
                            ("issue", "tag parity", "other mask"))


@cocotb.test()
async def test_insert_rollback_searches_latency_12(dut):
    """The rollback cases at a latency of 12: the mask write lost or with
    another tag and the read-back failed, and a rollback INVALIDATE that
    fails four times."""
    await rollback_searches(dut, "test_insert_rollback_searches_latency_12", 12, 66,
                            ("issue", "lost write", "stuck"))


@cocotb.test()
async def test_insert_readback_keeps_rule(dut):
    """At a latency of 12, INSERTs whose WRITE_MASK_VALID the device takes but
    answers with another tag or not at all, and whose read-back shows the
    rule. Each completes OK, searches of the key in the meantime answer the
    table before or after the INSERT or FAIL_CLOSED with the fail action,
    and every later search answers the table with the rule, none of them
    fail-closed."""
    await rollback_searches(dut, "test_insert_readback_keeps_rule", 12, 67, ("kept", "kept mixed"))
