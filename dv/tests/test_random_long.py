# Long random runs near full, with every fault, backpressure and resets

import random

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import Csr, Descriptor, Opcode, Reason
from cases.gen_rule_sets import nested_route_set
from command_bench import RegionSpec, acl_rule, chain_rule, moves_from_ops
from env.fault_bench import FaultBench, REGION_DEGRADED, REGION_FAIL_CLOSED
from env.records import Counter, FaultCode, PoolEntry, TcamField, TcamOp

V4 = RegionSpec(0, base=0, size=128, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
V6 = RegionSpec(1, base=256, size=48, key_width=128, default_action=0xD0000001, fail_action=0xF0000001)
ACL = RegionSpec(2, base=384, size=96, key_width=64, acl=True, default_action=0xD0000002,
                 fail_action=0xF0000002)
TINY = RegionSpec(3, base=600, size=12, key_width=32, default_action=0xD0000003, fail_action=0xF0000003)
REGIONS = (V4, V6, ACL, TINY)
ROUTE_REGIONS = (V4.region, V6.region, TINY.region)

BATCH_SIZE = 16
FILL = 0.9

# Fault records that the injected faults may cause; any other fails the run
EXPECTED_CODES = {FaultCode.UPDATE_DEVICE_ERROR, FaultCode.MISSING_RSP, FaultCode.INVALIDATE_FAILED,
                  FaultCode.FETCH_ERROR, FaultCode.SCRUB_MISMATCH, FaultCode.SCRUB_REPAIR}


def candidates(rng, seed):
    """Rules each region draws from: more than fit, so the regions stay near full."""
    rules = {spec.region: [] for spec in REGIONS}
    handle = 100
    for spec, width, count in ((V4, 32, 220), (V6, 128, 90), (TINY, 32, 24)):
        for prefix, length in nested_route_set(width, count, seed=seed + spec.region)[:count]:
            address = (prefix << (width - length)) | rng.getrandbits(width - length)
            rules[spec.region].append(chain_rule(spec.region, handle, address, length, width,
                                                 0x50000000 + handle))
            handle += 1
    for _ in range(170):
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
        pool.append(PoolEntry(rng.getrandbits(spec.key_width), spec.region))
    pool.append(PoolEntry(rng.getrandbits(32), 7))
    return list(dict.fromkeys(pool))


class Run:
    """State of one seed: the candidates, what the run has reached so far."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.seed = seed
        self.rng = random.Random(seed)
        self.rules = candidates(self.rng, seed)
        self.pool = search_pool(self.rules, self.rng)
        self.route_inserts = 0
        self.moves = 0
        self.passes = 0
        self.repairs = 0
        self.fetch_errors = 0
        self.device_faults = 0
        self.resets = 0

    def live(self, region):
        return [h for h, r in self.bench.model.handle_region.items() if r == region]

    def absent(self, region):
        live = set(self.bench.model.handle_region)
        return [rule for rule in self.rules[region] if rule.handle not in live]


def random_batch(run, count):
    """Commands of every kind that keep each region near full; the model gives
    each expected reason. A few are malformed, name unknown handles or another
    region, or flush a region."""
    rng = run.rng
    model = run.bench.model
    live = {spec.region: set(run.live(spec.region)) for spec in REGIONS}
    batch = []
    for _ in range(count):
        spec = rng.choice((V4, V4, V6, ACL, ACL, TINY))
        mine = sorted(live[spec.region])
        full = len(mine) + len(model.stuck[spec.region])
        roll = rng.random()
        if roll < 0.02:
            batch.append(Descriptor.flush(spec.region))
            live[spec.region] = set()
        elif roll < 0.05:
            batch.append(Descriptor.fence())
        elif roll < 0.08:
            bad = rng.choice(run.rules[spec.region]).insert(handle=3500 + rng.randrange(100))
            bad.set_bit(rng.choice((0, 1, 4, 7)), rng.choice((45, 50, 60)))
            batch.append(bad)
        elif roll < 0.18 and mine:
            batch.append(Descriptor.modify(spec.region, rng.choice(mine), rng.getrandbits(32)))
        elif roll < 0.24:
            handle = rng.choice(mine) if mine and rng.random() < 0.8 else rng.randrange(100, 1000)
            batch.append(Descriptor.read(spec.region, handle))
        elif mine and (full >= spec.size * 0.95 or (roll < 0.58 and full > spec.size * FILL)):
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


async def arm_device_fault(run):
    """One device fault on an update op of the next commands; returns its label."""
    rng = run.rng
    device = run.bench.env.device
    op = rng.choice((TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID, TcamOp.INVALIDATE))
    if rng.random() < 0.75:
        perform = rng.random() < 0.5
        await device.force_parity(op=op, perform=perform, count=rng.randint(1, 2))
        return f"parity flag on {op.name} (performed {perform})"
    await device.drop_response(op=op)
    return f"dropped response of {op.name}"


async def run_faulted(run, descriptors, label):
    """Commands one at a time while a device fault is armed, each checked with
    the moves the device saw, until the fault has fired."""
    bench = run.bench
    env = bench.env
    for number, desc in enumerate(descriptors):
        env.device.read_ops()
        indices = bench.next_indices(1)
        await bench.start_searches(run.pool, rate=0.5)
        submit_cycle = env.cycle
        completions = await env.run_commands([desc])
        collect_cycle = env.cycle
        await bench.stop_searches()
        ops = [op for op in env.device.read_ops() if op.op != TcamOp.READ]
        bench.check_completions([desc], indices, completions, submit_cycle, collect_cycle,
                                device_fault=True, moves_seen=moves_from_ops(ops))
        bench.fail(bench.checker.check())
        note_completion(run, desc, completions[0])
        if completions[0].reason == Reason.DEVICE_ERROR:
            await sync_region_flags(run, f"{label} command {number}", bench.last_windows[0])
        if not env.device.pending():
            return descriptors[number + 1:]
    return []


async def failing_delete(run, label):
    """A DELETE whose INVALIDATE fails four times degrades its region."""
    bench = run.bench
    model = bench.model
    victims = [handle for handle, region in model.handle_region.items() if not model.regions[region].degraded]
    if not victims:
        return
    handle = run.rng.choice(sorted(victims))
    rule = model.rule_by_handle(handle)
    await bench.env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4, index=rule.slot)
    run.device_faults += 1
    await bench.run_faulty([Descriptor.delete(rule.table, handle)], pool=run.pool, device_fault=True,
                           failing_invalidate=True, label=f"{label}: DELETE with a failing INVALIDATE")
    await bench.env.device.clear_faults()
    await sync_region_flags(run, f"{label}: after the failing INVALIDATE")


def note_completion(run, desc, completion):
    run.moves += completion.moves
    if (desc.opcode == Opcode.INSERT and completion.reason == Reason.OK
            and desc.table in ROUTE_REGIONS):
        run.route_inserts += 1


async def sync_region_flags(run, label, window=None):
    """A failed command may degrade its region (an INVALIDATE that failed on
    every attempt). Mirror what REGION_STATUS shows, and refuse a degraded
    region the model cannot explain."""
    bench = run.bench
    for spec in REGIONS:
        status = await bench.env.region_status(spec.region)
        cfg = bench.model.regions[spec.region]
        seen = (bool(status & REGION_DEGRADED), bool(status & REGION_FAIL_CLOSED))
        if seen == (cfg.degraded, cfg.fail_closed):
            continue
        if window is not None and seen == (True, True) and not cfg.degraded:
            start, end = window
            bench.model.set_region_flags(spec.region, start=start, end=end, degraded=True, fail_closed=True)
            bench.log.info("%s: region %d degraded and fail-closed", label, spec.region)
            continue
        bench.fail([f"{label}: region {spec.region} status 0x{status:x}, model degraded {cfg.degraded} "
                    f"fail-closed {cfg.fail_closed}"])


async def run_batch(run, descriptors, label):
    """A batch with searches on half the cycles; one descriptor may get a fetch
    error (SLVERR or DECERR on one beat)."""
    bench = run.bench
    env = bench.env
    rng = run.rng
    fetch_errors = ()
    if descriptors and rng.random() < 0.15:
        position = rng.randrange(len(descriptors))
        address = env.cmd_entry_address(bench.next_indices(len(descriptors))[position])
        beat = address + 8 * rng.randrange(8)
        if rng.random() < 0.5:
            env.inject_read_error(beat, length=8)
        else:
            bench.inject_decerr(beat, length=8)
        fetch_errors = (position,)
        run.fetch_errors += 1
    indices = bench.next_indices(len(descriptors))
    await bench.start_searches(run.pool, rate=0.5)
    submit_cycle = env.cycle
    completions = await env.run_commands(descriptors)
    collect_cycle = env.cycle
    await bench.stop_searches()
    bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle,
                            fetch_errors=fetch_errors)
    bench.fail(bench.checker.check())
    for desc, completion in zip(descriptors, completions):
        note_completion(run, desc, completion)


async def soft_errors(run, count, used):
    """Single-bit errors in random rows of the protected RAMs, each row once an
    epoch, so no two flips meet in one word: corrected, never seen in a result."""
    bench = run.bench
    for _ in range(count):
        ram = run.rng.randrange(5)
        _, depth = await bench.env.rams.size(ram)
        row = run.rng.randrange(depth)
        if (ram, row) not in used:
            used.add((ram, row))
            await bench.ram_single(ram, row)


async def corrupt_free_slots(run, count):
    """Flip a data bit of free device slots outside every region: the scrub
    finds the parity error and repairs the slot by INVALIDATE. No search can
    see these slots."""
    bench = run.bench
    for _ in range(count):
        slot = run.rng.randrange(1024, 4096)
        await bench.env.device.flip(slot, TcamField.DATA, run.rng.randrange(144))


async def fill(run, label):
    bench = run.bench
    for spec in REGIONS:
        target = int(spec.size * FILL)
        rules = run.rules[spec.region][:target]
        for start in range(0, len(rules), BATCH_SIZE):
            await run_batch(run, [rule.insert() for rule in rules[start:start + BATCH_SIZE]],
                            f"{label}: fill region {spec.region}")


async def epoch(run, number, batches):
    bench = run.bench
    env = bench.env
    rng = run.rng
    label = f"seed {run.seed} epoch {number}"
    pause = rng.choice((0.0, 0.3, 0.6))
    env.set_backpressure(pause, pause / 2)
    bench.model = type(bench.model)()
    bench.checker = type(bench.checker)(bench.model)
    await bench.bring_up(list(REGIONS), pool=run.pool)
    await bench.enable_interrupts()
    await bench.set_scrub(True)
    start_passes = await env.read_counter(Counter.SCRUB_PASSES)
    bench.log.info("%s: AXI pause %.1f, L=%d", label, pause, env.latency)
    await fill(run, label)

    flipped = set()
    for batch_number in range(batches):
        where = f"{label} batch {batch_number}"
        descriptors = random_batch(run, BATCH_SIZE)
        if rng.random() < 0.3:
            await soft_errors(run, rng.randint(1, 3), flipped)
        if rng.random() < 0.2:
            await corrupt_free_slots(run, rng.randint(1, 3))
        if rng.random() < 0.25:
            armed = await arm_device_fault(run)
            run.device_faults += 1
            bench.log.info("%s: %s", where, armed)
            descriptors = await run_faulted(run, descriptors, where)
            await env.device.clear_faults()
        if descriptors:
            await run_batch(run, descriptors, where)

        # Sometimes a DELETE whose INVALIDATE fails on every attempt
        if rng.random() < 0.1:
            await failing_delete(run, where)
        if batch_number % 10 == 9:
            await sync_region_flags(run, where)
            await bench.check_device()
            await bench.check_usage([spec.region for spec in REGIONS])
            bench.log.info("%s: %d route inserts, %d moves so far", where, run.route_inserts, run.moves)

        # A degraded region comes back with a flush
        for spec in REGIONS:
            if bench.model.regions[spec.region].degraded:
                await run_batch(run, [Descriptor.flush(spec.region)], f"{where}: flush of a degraded region")

    await sync_region_flags(run, f"{label} end")
    await bench.read_all(label=f"{label}: READ of every handle")
    await bench.check_device()
    counters = await bench.counters()
    run.passes += (counters[Counter.SCRUB_PASSES] - start_passes) & 0xFFFFFFFF
    run.repairs += counters[Counter.SCRUB_REPAIRS]
    await bench.pull_records()
    records = bench.take_records()
    unexpected = [str(r) for r in records if r.code not in EXPECTED_CODES]
    bench.expect(not unexpected, f"{label}: unexpected fault records {unexpected[:8]}")
    bench.expect(counters[Counter.ECC_UNCORRECTABLE] == 0,
                 f"{label}: ECC_UNCORRECTABLE {counters[Counter.ECC_UNCORRECTABLE]} from single-bit errors")
    bench.log.info("%s: %d commands so far, counters %s", label, bench.commands_checked,
                   {c.name: counters[c] for c in (Counter.COMMANDS_OK, Counter.COMMANDS_REJECTED,
                                                  Counter.COMMANDS_FAILED, Counter.MOVES,
                                                  Counter.UPDATE_DEVICE_ERROR, Counter.ECC_CORRECTED,
                                                  Counter.FETCH_ERRORS, Counter.SCRUB_PASSES,
                                                  Counter.SCRUB_REPAIRS)})

    # End with a reset under traffic and an access in the first cycle after it
    await bench.start_searches(run.pool)
    await env.submit(random_batch(run, BATCH_SIZE))
    await ClockCycles(bench.dut.clk, rng.randint(50, 3000))
    await env.reset(cycles=rng.randint(1, 8), keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"{label}: ID 0x{ident:08x} in the first cycle after reset")
    await env.lookups.stop()
    env.set_backpressure(0.0, 0.0)
    await env.device.clear_faults()
    env.clear_memory_errors()
    bench._decerr_ranges.clear()
    run.resets += 1


async def random_long(dut, name, seed, epochs=2, batches=16):
    bench = FaultBench(dut, name, latency=3 + seed % 10, seed=seed, budget=40_000_000)
    run = Run(bench, seed)
    bench.log.info("seed %d, L=%d, %d epochs of %d batches", seed, bench.env.latency, epochs, batches)
    for number in range(epochs):
        await epoch(run, number, batches)
    bench.log.info("seed %d: %d commands, %d route inserts, %d moves, %d scrub passes, %d repairs, "
                   "%d fetch errors, %d device faults, %d resets", seed, bench.commands_checked,
                   run.route_inserts, run.moves, run.passes, run.repairs, run.fetch_errors,
                   run.device_faults, run.resets)

    # The run must reach what it is for
    bench.expect(run.moves > 0, f"seed {seed}: no rule moved")
    bench.expect(run.passes > 0, f"seed {seed}: no scrub pass finished")
    bench.expect(run.repairs > 0, f"seed {seed}: no scrub repair")
    bench.finish()


@cocotb.test()
async def test_random_long_seed401(dut):
    """Seed 401: all six commands near full in IPv4, IPv6 and ACL regions and a
    twelve-slot route region, device faults on update ops, fetch errors,
    single-bit RAM errors, corrupted free device slots for the scrub, AXI
    backpressure and a reset under traffic at the end of each epoch. Fails
    unless rules moved, the scrub finished passes and repaired slots."""
    await random_long(dut, "test_random_long_seed401", 401)


@cocotb.test()
async def test_random_long_seed402(dut):
    """The same run on seed 402."""
    await random_long(dut, "test_random_long_seed402", 402)
