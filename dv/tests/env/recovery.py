# Helpers of the recovery and reset tests

from atc_defs import Status
from command_bench import moves_from_ops
from env import clock_edges
from env.records import FaultCode, TcamOp

REGION_DEGRADED = 1 << 0
REGION_FAIL_CLOSED = 1 << 1


def used_of(status):
    return (status >> 16) & 0x1FFF


async def faulted_command(bench, desc, pool, arm, label):
    """Run one command with device faults armed and searches of `pool` on.
    Returns the completion and the device ops other than READ. The model
    checks the completion with device faults allowed."""
    env = bench.env
    env.device.read_ops()
    if arm is not None:
        await arm(env.device)
    if pool:
        await bench.start_searches(pool)
    indices = bench.next_indices(1)
    submit_cycle = env.cycle
    completions = await env.run_commands([desc])
    collect_cycle = env.cycle
    if pool:
        await bench.stop_searches()
    ops = [op for op in env.device.read_ops() if op.op != TcamOp.READ]
    bench.check_completions([desc], indices, completions, submit_cycle, collect_cycle,
                            device_fault=True, moves_seen=moves_from_ops(ops))
    bench.log.info("%s: %s, ops %s", label, completions[0],
                   [(op.op.name, op.index, op.performed) for op in ops][:24])
    return completions[0], ops


def degrade_in_model(bench, region, status, window=None):
    """Mirror REGION_STATUS flags the block set on its own in the model."""
    start, end = window if window else (None, None)
    bench.model.set_region_flags(region, start=start, end=end,
                                 degraded=bool(status & REGION_DEGRADED),
                                 fail_closed=bool(status & REGION_FAIL_CLOSED))


def loose_answer_ok(model, table, key, result, parity_ok=True):
    """A search of a region that may have been degraded by an unattributable
    error: the model's answer under the current table, or the region's fail
    action without a hit. Never another rule."""
    cfg = model.regions[table]
    options = model.expect_lookup(table, key, parity_ok=parity_ok)
    if any(model.answer_matches(option, result.hit, result.action, result.status,
                                      result.slot, False) for option in options):
        return True
    return not result.hit and result.action == cfg.fail_action and result.status in (
        Status.FAIL_CLOSED, Status.ECC, Status.OK)


async def search_loose(bench, pool, loose_tables, count, label):
    """Searches with no command running. Tables in loose_tables take the
    model's answer or the fail action; the rest go to the ordering checker.
    Returns the number of fail answers seen in the loose tables."""
    env = bench.env
    await env.lookups.load_pool(pool)
    batch = await env.lookups.run(count=count, random_order=True, seed=bench.rng.getrandbits(31) + 1)
    return check_batch_loose(bench, batch, loose_tables, label)


def check_batch_loose(bench, batch, loose_tables, label):
    """The check of search_loose on a batch already read. No command may have
    changed a loose table while it ran. The fail action is taken only from a
    region the model holds degraded or fail-closed."""
    if batch.lost or batch.orphans or batch.pending:
        bench.fail([f"{label}: {len(batch.lost)} lookups lost, {len(batch.orphans)} orphans, "
                    f"{len(batch.pending)} pending"])
    fails = 0
    wrong = []
    strict = []
    for request, result in batch.pairs():
        entry = request.entry
        if entry.table in loose_tables:
            if not loose_answer_ok(bench.model, entry.table, entry.key, result, not entry.bad_parity):
                options = sorted(bench.model.expect_lookup(entry.table, entry.key))
                wrong.append(f"{label}: table {entry.table} key 0x{entry.key:x} at cycle "
                             f"{request.cycle}: hit {result.hit} action 0x{result.action:08x} "
                             f"status {result.status} slot {result.slot}, expected {options[:3]} "
                             f"or the fail action")
            elif not result.hit and result.action == bench.model.regions[entry.table].fail_action:
                fails += 1
                cfg = bench.model.regions[entry.table]
                if not (cfg.degraded or cfg.fail_closed):
                    wrong.append(f"{label}: table {entry.table} key 0x{entry.key:x} at cycle "
                                 f"{request.cycle}: fail action, but the region is not degraded")
        else:
            strict.append((request, result))
    bench.fail(wrong[:20])
    for request, result in strict:
        entry = request.entry
        bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                                 result.status, result.slot, parity_ok=not entry.bad_parity)
    bench.fail(bench.checker.check())
    bench.log.info("%s: %d searches, %d loose ones answered the fail action", label,
                   len(batch.pairs()), fails)
    return fails


async def wait_records(bench, predicate, count, limit, poll=512):
    """Poll the fault queue until `count` records satisfy predicate or the
    limit passes; returns the matching records."""
    env = bench.env
    start = env.cycle
    found = [record for record in bench.records if predicate(record)]
    while len(found) < count and env.cycle - start <= limit:
        await clock_edges(bench.dut.clk, poll)
        found += [record for record in await bench.pull_records() if predicate(record)]
    return found


async def flip_together(device, slot, field, bit=0):
    """Invert one stored bit of a slot and its parity bit in the same cycle,
    so searches never meet the slot with a parity error. A second call puts
    the slot back."""
    await device._command(device.KIND_FLIP, slot=slot, field=field, bit=bit, perform=False)


def record_is(code, slot=None):
    return lambda record: record.code == code and (slot is None or record.slot == slot)


__all__ = [
    "FaultCode",
    "REGION_DEGRADED",
    "REGION_FAIL_CLOSED",
    "degrade_in_model",
    "faulted_command",
    "flip_together",
    "check_batch_loose",
    "loose_answer_ok",
    "record_is",
    "search_loose",
    "used_of",
    "wait_records",
]
