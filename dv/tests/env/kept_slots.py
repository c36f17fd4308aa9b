# Helpers of the held slot tests

from atc_defs import Csr, RepairOutcome
from command_bench import acl_rule
from env.records import FaultCode, RegionCsr, TcamField, TcamOp, region_cfg_value, region_csr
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

    def feed(self, label):
        """Read the ops logged since the last call and check them; returns them."""
        ops = self.bench.take_ops()
        for op in ops:
            self.ops.append(op)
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
