# Long random runs near full, with every fault, backpressure and resets

import random

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (CTRL_CPL_ENABLE, CTRL_START, ERR_CPL_WRITE_ERROR, IRQ_FAULT, STATUS_CPL_HALTED, Csr,
                      Descriptor, Opcode, Reason)
from atc_pairing import BeatPairer
from cases.gen_rule_sets import nested_route_set
from command_bench import RegionSpec, RuleSpec, acl_rule, chain_rule, extension, moves_from_ops, wide_read
from env import RamAccess
from env.fault_bench import FaultBench, REGION_DEGRADED, REGION_FAIL_CLOSED
from env.records import Counter, FaultCode, PoolEntry, TcamField, TcamOp, WIDE_KEY_WIDTH, wide_beats

V4 = RegionSpec(0, base=0, size=128, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
V6 = RegionSpec(1, base=256, size=48, key_width=128, default_action=0xD0000001, fail_action=0xF0000001)
ACL = RegionSpec(2, base=384, size=96, key_width=64, acl=True, default_action=0xD0000002,
                 fail_action=0xF0000002)
TINY = RegionSpec(3, base=600, size=12, key_width=32, default_action=0xD0000003, fail_action=0xF0000003)
REGIONS = (V4, V6, ACL, TINY)
ROUTE_REGIONS = (V4.region, V6.region, TINY.region)

# ACL_WIDE region of the wide seeds: 32 pairs below the free slots the scrub repairs
WIDE = RegionSpec(4, base=640, size=64, key_width=WIDE_KEY_WIDTH, acl=True, wide=True,
                  default_action=0xD0000004, fail_action=0xF0000004)
WIDE_REGIONS = REGIONS + (WIDE,)
WIDE_FIRST_HANDLE = 2000

BATCH_SIZE = 16
FILL = 0.9

# Fault records that the injected faults may cause; any other fails the run
EXPECTED_CODES = {FaultCode.UPDATE_DEVICE_ERROR, FaultCode.MISSING_RSP, FaultCode.INVALIDATE_FAILED,
                  FaultCode.FETCH_ERROR, FaultCode.SCRUB_MISMATCH, FaultCode.SCRUB_REPAIR,
                  FaultCode.CPL_WRITE_ERROR, FaultCode.ECC_ACTION, FaultCode.ECC_SHADOW,
                  FaultCode.ECC_HANDLE, FaultCode.ECC_TRIE, FaultCode.ECC_BAND}

# RAM error cases, taken in turn from a place that depends on the seed
ECC_KINDS = ("action double", "shadow", "band", "action single", "trie", "handle")

# Records that the scrub may leave in the queue during an injected case
BACKGROUND_CODES = (FaultCode.SCRUB_MISMATCH, FaultCode.SCRUB_REPAIR)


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


def wide_candidates(rng, count=44, spec=WIDE, first_handle=WIDE_FIRST_HANDLE):
    """Wide rules for an ACL_WIDE region, by default more than the 32 pairs of
    WIDE hold. Whole bytes of either half are left out of the mask at random."""
    rules = []
    for number in range(count):
        handle = first_handle + number
        priority = rng.choice([1, 2, 3, 3, 5, 8, 8, 13, 21, 40, 90, 200])
        mask = 0
        for low in range(0, WIDE_KEY_WIDTH, 8):
            if rng.random() < 0.6:
                mask |= 0xFF << low
        mask &= (1 << WIDE_KEY_WIDTH) - 1
        key = rng.getrandbits(WIDE_KEY_WIDTH) & mask
        rule = RuleSpec(spec.region, handle, key, mask, 0x60000000 + handle, priority, wide=True)
        rule.probe_key = key | (rng.getrandbits(WIDE_KEY_WIDTH) & ~mask & ((1 << WIDE_KEY_WIDTH) - 1))
        rules.append(rule)
    return rules


def search_pool(rules, rng):
    pool = [rule.entry() for spec in REGIONS for rule in rules[spec.region]]
    for spec in REGIONS:
        pool.append(PoolEntry(rng.getrandbits(spec.key_width), spec.region))
    pool.append(PoolEntry(rng.getrandbits(32), 7))
    return list(dict.fromkeys(pool))


def wide_groups(rules, rng, spec=WIDE):
    """Wide searches: the two beats of every wide rule's probe key and of a few
    misses, some with a gap of a few cycles between the beats. Each group is
    (280-bit key, its pool entries)."""
    keys = [rule.probe_key for rule in rules]
    keys += [rng.getrandbits(WIDE_KEY_WIDTH) for _ in range(6)]
    groups = []
    for key in keys:
        gap = rng.choice((0, 0, 0, 1, 3, 9))
        groups.append((key, wide_beats(key, spec.region, gap=gap)))
    return groups


class RandomBench(FaultBench):
    """FaultBench that counts wide searches and their hits, and checks that
    no first beat is left held in the block when the searches stop."""

    def __init__(self, dut, name, **kwargs):
        super().__init__(dut, name, **kwargs)
        self.wide_searches = 0
        self.wide_hits = 0
        self.framing = 0

    def forget_pairing(self):
        """Drop the pairing state of the lookup port and of the commands (the
        block is about to be reset)."""
        self.pairer = None
        self.held_wide = None

    def add_batch(self, batch):
        self.last_requests = []
        super().add_batch(batch)
        for request, result in self.last_requests:
            if request.wide:
                self.wide_searches += 1
                self.wide_hits += result.hit == 1
            elif request.framing:
                self.framing += 1
        self.last_requests = []

    def wide_pool(self):
        return any(entry.more for entry in self.env.lookups.pool)

    async def stop_searches(self):
        env = self.env
        await env.lookups.stop()
        # Stop twice: the first may read the driver's open-request flag before
        # the edge that took a first beat has set it, and let the second beat
        # go out during the drain, after its result was due
        if self.wide_pool():
            await env.lookups.stop()
        await env.lookups.drain()
        batch = await env.lookups.read()
        self.add_batch(batch)
        self.last_batch = batch
        held = getattr(self, "pairer", None) and self.pairer.held
        if held:
            self.fail([f"searches stopped with the first beat at cycle {held.cycle} still held"])
        return batch

    async def stop_after_reset(self):
        """Stop the lookup driver after a reset. A wide request cut by the
        reset cannot be finished while lookup_ready stays low, so the pool is
        loaded again, which drops it."""
        if self.wide_pool():
            await self.env.lookups.load_pool(self.env.lookups.pool)
        await self.env.lookups.stop()


class Run:
    """State of one seed: the candidates, what the run has reached so far."""

    def __init__(self, bench, seed, wide=False):
        self.bench = bench
        self.seed = seed
        self.wide = wide
        self.rng = random.Random(seed)
        self.rules = candidates(self.rng, seed)
        self.pool = search_pool(self.rules, self.rng)
        self.regions = REGIONS
        self.groups = []
        if wide:
            self.regions = WIDE_REGIONS
            self.rules[WIDE.region] = wide_candidates(self.rng)
            self.groups = wide_groups(self.rules[WIDE.region], self.rng)
            # Twice over, so that about one search in six is wide
            self.pool = self.pool + [entry for _ in range(2) for _, beats in self.groups for entry in beats]
        self.pair_moves = 0
        self.wide_inserts = 0
        self.route_inserts = 0
        self.moves = 0
        self.passes = 0
        self.repairs = 0
        self.fetch_errors = 0
        self.device_faults = 0
        self.resets = 0
        self.cpl_errors = 0
        self.ecc_cases = {}
        self.uncorrectable = 0
        self.initial_trie = None
        self.case_number = 0

    def live(self, region):
        return [h for h, r in self.bench.model.handle_region.items() if r == region]

    def absent(self, region):
        live = set(self.bench.model.handle_region)
        return [rule for rule in self.rules[region] if rule.handle not in live]

    def model_keys(self):
        """(table, key) of every search the pool makes, 280 bits for a wide one."""
        keys = [(entry.table, entry.key) for entry in self.pool if entry.table != WIDE.region or not self.wide]
        return keys + [(WIDE.region, key) for key, _ in self.groups]

    def pool_without(self, bad_slot):
        """The pool less every search whose answer is the rule at bad_slot; a
        wide search keeps or loses both its beats."""
        model = self.bench.model

        def reads(table, key):
            return bad_slot is not None and any(option.hit and option.slot == bad_slot
                                                for option in model.expect_lookup(table, key))

        kept = [entry for entry in self.pool
                if (self.wide and entry.table == WIDE.region) or not reads(entry.table, entry.key)]
        if not self.wide:
            return kept
        narrow = [entry for entry in kept if entry.table != WIDE.region]
        return narrow + [entry for _ in range(2) for key, beats in self.groups
                         if not reads(WIDE.region, key) for entry in beats]


def capacity(spec):
    """Rules a region holds: slots, or pairs in a wide region."""
    return spec.size // 2 if spec.wide else spec.size


def flat(groups):
    return [entry for group in groups for entry in group]


def random_batch(run, count):
    """Commands of every kind that keep each region near full; the model gives
    each expected reason. A few are malformed, name unknown handles or another
    region, or flush a region. Returns the ring entries of each command: one,
    or a wide INSERT or READ with its EXTENSION."""
    rng = run.rng
    model = run.bench.model
    live = {spec.region: set(run.live(spec.region)) for spec in run.regions}
    choices = (V4, V4, V6, ACL, ACL, TINY, WIDE, WIDE) if run.wide else (V4, V4, V6, ACL, ACL, TINY)
    batch = []
    for _ in range(count):
        spec = rng.choice(choices)
        mine = sorted(live[spec.region])
        if spec.wide:
            full = len(mine) + len(model.stuck[spec.region]) // 2
        else:
            full = len(mine) + len(model.stuck[spec.region])
        size = capacity(spec)
        roll = rng.random()
        if roll < 0.02:
            batch.append([Descriptor.flush(spec.region)])
            live[spec.region] = set()
        elif roll < 0.05:
            batch.append([Descriptor.fence()])
        elif roll < 0.12 and spec.wide:
            batch.append(malformed_wide(run, mine))
        elif roll < 0.08:
            bad = rng.choice(run.rules[spec.region]).insert(handle=3500 + rng.randrange(100))
            bad.set_bit(rng.choice((0, 1, 4, 7)), rng.choice((45, 50, 60)))
            batch.append([bad])
        elif roll < 0.18 and mine:
            batch.append([Descriptor.modify(spec.region, rng.choice(mine), rng.getrandbits(32))])
        elif roll < 0.24:
            handle = rng.choice(mine) if mine and rng.random() < 0.8 else rng.randrange(100, 1000)
            batch.append(wide_read(spec.region, handle) if spec.wide else [Descriptor.read(spec.region, handle)])
        elif mine and (full >= size * 0.95 or (roll < 0.58 and full > size * FILL)):
            handle = rng.choice(mine)
            live[spec.region].discard(handle)
            batch.append([Descriptor.delete(spec.region, handle)])
        else:
            idle = [rule for rule in run.rules[spec.region] if rule.handle not in live[spec.region]]
            if not idle:
                continue
            rule = rng.choice(idle)
            live[spec.region].add(rule.handle)
            if spec.wide:
                batch.append(rule.insert_entries(action=rng.getrandbits(32)))
            else:
                batch.append([rule.insert(action=rng.getrandbits(32))])
    return batch


def malformed_wide(run, mine):
    """A wide command the check refuses: a reserved bit in the INSERT or its
    EXTENSION, an INSERT whose EXTENSION is missing (a FENCE follows it, which
    then runs on its own), an EXTENSION of another handle, or an orphan
    EXTENSION."""
    rng = run.rng
    rule = rng.choice(run.rules[WIDE.region])
    handle = 3500 + rng.randrange(100)
    entries = rule.insert_entries(handle=handle)
    kind = rng.randrange(4)
    if kind == 0:
        entries[rng.randrange(2)].set_bit(rng.choice((0, 1, 4, 7)), rng.choice((45, 50, 60)))
        return entries
    if kind == 1:
        return [entries[0], Descriptor.fence()]
    if kind == 2:
        other = rng.choice(mine) if mine else handle + 1
        return [entries[0], extension(WIDE.region, other, entries[1].key, entries[1].mask)]
    return [entries[1]]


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


async def run_faulted(run, commands, label):
    """Commands one at a time while a device fault is armed, each checked with
    the moves the device saw, until the fault has fired. Each command is its
    ring entries (a wide INSERT or READ with its EXTENSION)."""
    bench = run.bench
    env = bench.env
    for number, entries in enumerate(commands):
        desc = entries[0]
        env.device.read_ops()
        indices = bench.next_indices(len(entries))
        await bench.start_searches(run.pool, rate=0.5)
        submit_cycle = env.cycle
        completions = await env.run_commands(entries)
        collect_cycle = env.cycle
        await bench.stop_searches()
        # The scrub's repairs of corrupted free slots outside the regions run
        # between these commands, and their INVALIDATEs are no moves
        spec = next((spec for spec in run.regions if spec.region == desc.table), None)
        ops = [op for op in env.device.read_ops() if op.op != TcamOp.READ
               and (spec is None or spec.base <= op.index < spec.base + spec.size)]
        bench.check_completions(entries, indices, completions, submit_cycle, collect_cycle, device_fault=True,
                                moves_seen=moves_from_ops(ops, wide=spec is not None and spec.wide))
        bench.fail(bench.checker.check())
        for entry, completion in zip(entries, completions):
            note_completion(run, entry, completion)
        if completions[0].reason == Reason.DEVICE_ERROR:
            await sync_region_flags(run, f"{label} command {number}", bench.last_windows[0])
        if not env.device.pending():
            return commands[number + 1:]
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
    # An EXTENSION's completion repeats its command's moves
    if desc.opcode == Opcode.EXTENSION:
        return
    run.moves += completion.moves
    if (desc.opcode == Opcode.INSERT and completion.reason == Reason.OK
            and desc.table in ROUTE_REGIONS):
        run.route_inserts += 1
    if run.wide and desc.opcode == Opcode.INSERT and desc.table == WIDE.region and completion.reason == Reason.OK:
        run.wide_inserts += 1
        run.pair_moves += completion.moves


async def sync_region_flags(run, label, window=None):
    """A failed command may degrade its region (an INVALIDATE that failed on
    every attempt). Mirror what REGION_STATUS shows, and refuse a degraded
    region the model cannot explain."""
    bench = run.bench
    for spec in run.regions:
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


async def run_batch_cpl_error(run, descriptors, label):
    """A batch whose completion write of one command answers SLVERR or DECERR.
    The completion ring must halt with the fault reported and write nothing
    more, and once it is enabled again the refused completion comes first, at
    entry 0, and the rest follow. Every completion is checked against the
    model, and the command counters against the reasons."""
    bench = run.bench
    env = bench.env
    rng = run.rng
    position = rng.randrange(len(descriptors))
    address = env.cpl_entry_address(env.cpl_cons + position)
    kind = rng.choice(("SLVERR", "DECERR"))
    if kind == "SLVERR":
        env.inject_write_error(address, length=64, count=1)
    else:
        bench.inject_write_decerr(address, length=64, count=1)
    run.cpl_errors += 1
    bench.log.info("%s: completion write %s on command %d of %d", label, kind, position, len(descriptors))
    await bench.pull_records()
    first_record = len(bench.records)
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    await env.csr_write(Csr.ERR_STATUS, ERR_CPL_WRITE_ERROR)
    before = await bench.counters()

    # Run up to the refused completion and hold the ring halted for a while
    indices = bench.next_indices(len(descriptors))
    await bench.start_searches(run.pool, rate=0.5)
    submit_cycle = env.cycle
    await env.submit(descriptors)
    completions = await env.collect(position)
    await env.wait_status(STATUS_CPL_HALTED, STATUS_CPL_HALTED, 200_000)
    halted_cycle = env.cycle
    cmd_cons = await env.csr_read(Csr.CMD_CONS)
    await ClockCycles(bench.dut.clk, 600)
    prod = await env.csr_read(Csr.CPL_PROD)
    bench.expect(prod == env.cpl_cons, f"{label}: CPL_PROD {prod} moved on a halted ring, expected {env.cpl_cons}")
    later = await env.csr_read(Csr.CMD_CONS)
    bench.expect(later == cmd_cons, f"{label}: CMD_CONS moved from {cmd_cons} to {later} on a halted ring")
    cmd_low = env.cmd_base
    cmd_high = env.cmd_base + 64 * env.cmd_size
    fetched = [cycle for cycle, where in bench.read_log if cycle > halted_cycle + 64 and cmd_low <= where < cmd_high]
    bench.expect(not fetched, f"{label}: {len(fetched)} descriptor beats read on a halted ring, first at cycle "
                              f"{fetched[:1]}, halt seen at {halted_cycle}")
    err = await env.csr_read(Csr.ERR_STATUS)
    bench.expect(err & ERR_CPL_WRITE_ERROR, f"{label}: ERR_STATUS 0x{err:x} without CPL_WRITE_ERROR")
    irq = await env.csr_read(Csr.IRQ_STATUS)
    bench.expect(irq & IRQ_FAULT, f"{label}: IRQ_STATUS 0x{irq:x} without FAULT")

    # The refused write is no completion: drop it from the write log, so the
    # command windows end at the completions that were written
    for number in range(len(bench.write_log) - 1, bench.cpl_write_cursor - 1, -1):
        cycle, where = bench.write_log[number]
        if where == address and cycle <= halted_cycle:
            del bench.write_log[number]
            break

    # Enable the ring again: the refused completion is written at entry 0
    ctrl = await env.csr_read(Csr.CTRL)
    await env.csr_write(Csr.CTRL, (ctrl & ~CTRL_CPL_ENABLE) | CTRL_START)
    await env.csr_write(Csr.CTRL, ctrl | CTRL_START | CTRL_CPL_ENABLE)
    env.cpl_cons = 0
    status = await env.csr_read(Csr.STATUS)
    bench.expect(not status & STATUS_CPL_HALTED, f"{label}: STATUS 0x{status:x} after the ring was enabled again")
    rest = await env.collect(len(descriptors) - position)
    collect_cycle = env.cycle
    await bench.stop_searches()
    bench.expect(rest and rest[0].index == indices[position] and env.cpl_cons == len(rest),
                 f"{label}: after the ring was enabled again completion {rest[0].index if rest else None} "
                 f"came first, expected the refused one {indices[position]}")
    completions += rest
    bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)
    bench.fail(bench.checker.check())
    for desc, completion in zip(descriptors, completions):
        note_completion(run, desc, completion)
    prod = await env.csr_read(Csr.CPL_PROD)
    cons = await env.csr_read(Csr.CMD_CONS)
    bench.expect(prod == len(rest), f"{label}: CPL_PROD {prod}, expected {len(rest)}")
    bench.expect(cons == env.cmd_prod, f"{label}: CMD_CONS {cons}, CMD_PROD {env.cmd_prod}")

    # One record, and every completion counted once
    await ClockCycles(bench.dut.clk, 40)
    deltas = bench.deltas(before, await bench.counters())
    ok = sum(1 for c in completions if c.reason == Reason.OK)
    failed = sum(1 for c in completions if c.reason in (Reason.DEVICE_ERROR, Reason.ECC_ERROR))
    bench.check_counter_deltas(label, deltas, {Counter.COMMANDS_OK: ok, Counter.COMMANDS_FAILED: failed,
                                               Counter.COMMANDS_REJECTED: len(completions) - ok - failed})
    await bench.pull_records()
    new = bench.records[first_record:]
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
    bench.check_record_codes(label, new, {FaultCode.CPL_WRITE_ERROR: 1}, allowed=BACKGROUND_CODES)
    bench.expect(overflow == 0, f"{label}: {overflow} fault records dropped")


class Case:
    """Counters and fault records around one injected RAM error, with the
    scrub held off so that nothing but the case reads the word."""

    def __init__(self, run, label):
        self.run = run
        self.bench = run.bench
        self.label = label

    async def __aenter__(self):
        bench = self.bench
        await bench.set_scrub(False)
        await ClockCycles(bench.dut.clk, 200)
        await bench.pull_records()
        self.first_record = len(bench.records)
        await bench.env.csr_write(Csr.FAULT_OVERFLOW, 0)
        self.before = await bench.counters()
        return self

    async def __aexit__(self, *exc):
        if exc[0] is None:
            await self.bench.set_scrub(True)
        return False

    async def deltas(self):
        await ClockCycles(self.bench.dut.clk, 40)
        return self.bench.deltas(self.before, await self.bench.counters())

    async def records(self):
        await self.bench.pull_records()
        return self.bench.records[self.first_record:]

    async def overflow(self):
        return await self.bench.env.csr_read(Csr.FAULT_OVERFLOW)


def sole_hits(run, region):
    """Live rules of a region whose probe key hits them alone, by slot."""
    model = run.bench.model
    probes = {rule.handle: rule for rule in run.rules[region]}
    chosen = []
    for handle in run.live(region):
        rule = model.rule_by_handle(handle)
        key = probes[handle].probe_key
        options = model.expect_lookup(region, key)
        if options and all(option.hit and option.slot == rule.slot for option in options):
            chosen.append((rule, PoolEntry(key, region)))
    return chosen


def healthy(run, regions):
    model = run.bench.model
    return [spec for spec in regions if not model.regions[spec.region].degraded and run.live(spec.region)]


async def check_regions(run, label, degraded):
    """REGION_STATUS of every region: degraded (not fail-closed) exactly
    where the case says, and the model told so."""
    bench = run.bench
    for spec in run.regions:
        status = await bench.env.region_status(spec.region)
        cfg = bench.model.regions[spec.region]
        want = spec.region in degraded or cfg.degraded
        bench.expect(bool(status & REGION_DEGRADED) == want and bool(status & REGION_FAIL_CLOSED) == cfg.fail_closed,
                     f"{label}: region {spec.region} status 0x{status:x}, expected degraded {int(want)} "
                     f"fail-closed {int(cfg.fail_closed)}")
        if want and not cfg.degraded:
            bench.model.set_region_flags(spec.region, degraded=True)


async def searches_marked(run, entries, bad_slot, count):
    """Searches of a few keys with no command running; a search whose answer
    is the rule at bad_slot must come back with status ECC and the fail action."""
    bench = run.bench
    env = bench.env
    await env.lookups.load_pool(entries)
    batch = await env.lookups.run(count=count, random_order=True, seed=bench.rng.getrandbits(31) + 1)
    bench.expect(not batch.lost and not batch.orphans and not batch.pending,
                 f"lookups lost {len(batch.lost)}, orphans {len(batch.orphans)}")
    marked = 0
    for request, result in batch.pairs():
        entry = request.entry
        options = bench.model.expect_lookup(entry.table, entry.key)
        ecc = bad_slot is not None and any(option.hit and option.slot == bad_slot for option in options)
        marked += ecc
        bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                                 result.status, result.slot, parity_ok=not entry.bad_parity, ecc=ecc)
    bench.fail(bench.checker.check())
    return batch, marked


def wide_sole_hits(run):
    """Live wide rules whose probe key hits them alone, with the beats of a
    search for it."""
    model = run.bench.model
    beats = dict(run.groups)
    probes = {rule.handle: rule for rule in run.rules[WIDE.region]}
    chosen = []
    for handle in run.live(WIDE.region):
        rule = model.rule_by_handle(handle)
        key = probes[handle].probe_key
        options = model.expect_lookup(WIDE.region, key)
        if options and all(option.hit and option.slot == rule.slot for option in options):
            chosen.append((rule, beats[key]))
    return chosen


async def wide_searches_marked(run, entries, bad_slot, count):
    """searches_marked for a pool with wide searches: the beats are paired as
    the model pairs them, and each result is found at its issue cycle plus
    L + 4. Returns the (request, result) pairs and the number marked ECC."""
    bench = run.bench
    env = bench.env
    await env.lookups.load_pool(entries)
    await env.lookups.start(count=count, random_order=True, seed=bench.rng.getrandbits(31) + 1)
    await env.lookups.wait_issued(count, count * 4 + 1000)
    await env.lookups.stop()
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    pairer = BeatPairer(lambda cycle, table: bench.model.config_at(cycle, table))
    requests = []
    for item in batch.beat_stream():
        requests += pairer.push(item)
    by_cycle = {result.cycle: result for result in batch.results}
    pairs = []
    marked = 0
    for request in requests:
        result = by_cycle.pop(request.result_cycle(env.latency), None)
        if result is None or result.tag != request.tag:
            bench.fail([f"{request.kind} request issued at {request.issue_cycle} tag {request.tag}: result {result}"])
            continue
        options = bench.model.expect_request(request)
        ecc = bad_slot is not None and any(option.hit and option.slot == bad_slot for option in options)
        marked += ecc
        pairs.append((request, result))
        bench.checker.add_request(request, result.hit, result.action, result.status, result.slot, ecc=ecc)
        bench.wide_searches += request.wide
        bench.wide_hits += request.wide and result.hit == 1
        bench.framing += request.framing
    bench.expect(not by_cycle and pairer.held is None,
                 f"lookups: {len(by_cycle)} results with no request, first beat held {pairer.held}")
    bench.fail(bench.checker.check())
    return pairs, marked


async def ecc_action(run, label, double):
    """One or two flipped bits in the action word of a live rule. Corrected:
    every search that hits the rule returns it and counts one correction.
    Uncorrectable: every such search returns the fail action with status ECC
    and counts ACTION_ECC and ECC_UNCORRECTABLE, each queues ECC_ACTION (or is
    counted in FAULT_OVERFLOW), and the region is degraded. In a wide seed
    the rule is a wide rule, searched by wide requests."""
    bench = run.bench
    if run.wide:
        candidates = [(WIDE, pair) for pair in wide_sole_hits(run)] if healthy(run, (WIDE,)) else []
    else:
        candidates = [(spec, pair) for spec in healthy(run, REGIONS) for pair in sole_hits(run, spec.region)]
    if not candidates:
        return
    spec, (rule, entry) = run.rng.choice(candidates)
    others = [PoolEntry(run.rng.getrandbits(s.key_width), s.region) for s in REGIONS]
    async with Case(run, f"{label}: {'uncorrectable' if double else 'corrected'} action word of slot "
                         f"{rule.slot}") as case:
        if double:
            await bench.ram_double(RamAccess.ACTION, rule.slot)
        else:
            await bench.ram_single(RamAccess.ACTION, rule.slot)
        bad_slot = rule.slot if double else None
        if run.wide:
            pairs, marked = await wide_searches_marked(run, entry + others, bad_slot, 300)
        else:
            batch, marked = await searches_marked(run, [entry] + others, bad_slot, 300)
            pairs = batch.pairs()
        hits = sum(1 for _, result in pairs if result.hit and result.slot == rule.slot)
        deltas = await case.deltas()
        records = await case.records()
        if double:
            bench.expect(marked > 0, f"{case.label}: no search read the word")
            bench.check_counter_deltas(case.label, deltas, {Counter.ACTION_ECC: marked, Counter.ECC_CORRECTED: 0,
                                                            Counter.ECC_UNCORRECTABLE: marked})
            bench.check_record_codes(case.label, records, {}, allowed=(FaultCode.ECC_ACTION,) + BACKGROUND_CODES)
            queued = [r for r in records if r.code == FaultCode.ECC_ACTION]
            overflow = await case.overflow()
            bench.expect(len(queued) + overflow == marked,
                         f"{case.label}: {len(queued)} ECC_ACTION records and {overflow} dropped for {marked} "
                         "ECC results")
            bench.expect(all(r.region_valid and r.region == spec.region for r in queued),
                         f"{case.label}: ECC_ACTION records {[str(r) for r in queued[:3]]}")
            await check_regions(run, case.label, {spec.region})
            run.uncorrectable += deltas[Counter.ECC_UNCORRECTABLE]
        else:
            bench.expect(hits > 0, f"{case.label}: no search hit the rule")
            bench.check_counter_deltas(case.label, deltas, {Counter.ECC_CORRECTED: hits,
                                                            Counter.ECC_UNCORRECTABLE: 0,
                                                            Counter.ACTION_ECC: 0})
            bench.check_record_codes(case.label, records, {}, allowed=BACKGROUND_CODES)
            await check_regions(run, case.label, set())
        bench.log.info("%s: %d searches hit the word, counters %s", case.label, hits,
                       {c.name: deltas[c] for c in (Counter.ECC_CORRECTED, Counter.ECC_UNCORRECTABLE,
                                                    Counter.ACTION_ECC)})
    return True, rule.slot


async def command_case(run, label, descriptors, code, degraded, region_of_record):
    """Commands that meet an uncorrectable word: each completes as the model
    says with ECC_ERROR also allowed, the word is counted, its records name
    the region (or none), and exactly the given regions are degraded."""
    bench = run.bench
    async with Case(run, label) as case:
        completions = await bench.run_faulty(descriptors, pool=run.pool, ecc_fault=True)
        deltas = await case.deltas()
        records = await case.records()
        failed = sum(1 for c in completions if c.reason == Reason.ECC_ERROR)
        queued = [r for r in records if r.code == code]
        bench.expect(deltas[Counter.ECC_UNCORRECTABLE] >= 1, f"{label}: ECC_UNCORRECTABLE did not move")
        bench.check_counter_deltas(label, deltas, {Counter.COMMANDS_FAILED: failed, Counter.ECC_CORRECTED: 0})
        bench.check_record_codes(label, records, {}, allowed=(code,) + BACKGROUND_CODES)
        bench.expect(queued, f"{label}: no {code.name} record")
        bench.expect(all(r.region_valid == (region_of_record is not None)
                         and (region_of_record is None or r.region == region_of_record) for r in queued),
                     f"{label}: records {[str(r) for r in queued[:3]]}, expected region {region_of_record}")
        await check_regions(run, label, degraded)
        run.uncorrectable += deltas[Counter.ECC_UNCORRECTABLE]
        bench.log.info("%s: %s, ECC_UNCORRECTABLE +%d, %d %s records", label, [str(c) for c in completions],
                       deltas[Counter.ECC_UNCORRECTABLE], len(queued), code.name)
        return completions


async def ecc_shadow(run, label):
    """Two flipped bits in the first word of a live rule's shadow entry (in a
    wide seed the head or tail entry of a wide rule): a READ of the rule
    completes ECC_ERROR, queues ECC_SHADOW with the region and degrades it. A
    later READ is still allowed and fails the same way."""
    bench = run.bench
    specs = healthy(run, (WIDE,) if run.wide else REGIONS)
    if not specs:
        return
    spec = run.rng.choice(specs)
    handle = run.rng.choice(run.live(spec.region))
    rule = bench.model.rule_by_handle(handle)
    row = rule.slot
    reads = [Descriptor.read(spec.region, handle), Descriptor.read(spec.region, handle)]
    if spec.wide:
        row += run.rng.randrange(2)
        reads = wide_read(spec.region, handle) + wide_read(spec.region, handle)
    await bench.ram_double(RamAccess.SHADOW, row, every_word=False)
    completions = await command_case(run, f"{label}: uncorrectable shadow entry of slot {row}", reads,
                                     FaultCode.ECC_SHADOW, {spec.region}, spec.region)
    bench.expect(all(c.reason == Reason.ECC_ERROR for c in completions),
                 f"{label}: READs of handle {handle} with an unreadable shadow entry: {[str(c) for c in completions]}")
    return handle


async def ecc_handle(run, label):
    """Two flipped bits in every word of a live handle's map row: a READ of
    the handle completes ECC_ERROR, queues ECC_HANDLE without a region, and
    every enabled region is degraded, since the word does not tell its own."""
    bench = run.bench
    if not bench.model.handle_region or any(bench.model.regions[s.region].degraded for s in run.regions):
        return
    handle = run.rng.choice(sorted(bench.model.handle_region))
    region = bench.model.handle_region[handle]
    await bench.ram_double(RamAccess.HANDLE, handle)
    reads = wide_read(region, handle) if region == WIDE.region and run.wide else [Descriptor.read(region, handle)]
    completions = await command_case(run, f"{label}: uncorrectable handle map word of handle {handle}",
                                     reads, FaultCode.ECC_HANDLE, {s.region for s in run.regions}, None)
    bench.expect(completions[0].reason == Reason.ECC_ERROR,
                 f"{label}: READ of handle {handle} with an unreadable map word: {completions[0]}")
    return handle


async def ecc_band(run, label):
    """Two flipped bits in the band table word of a priority that the ACL
    region holds: an ACL INSERT of that priority meets it, before it changed
    anything (ECC_ERROR) or while it commits (it completes with its device
    writes), queues ECC_BAND with the region and degrades the region."""
    bench = run.bench
    if bench.model.regions[ACL.region].degraded or not run.live(ACL.region):
        return
    held = {bench.model.rule_by_handle(h).priority for h in run.live(ACL.region)}
    newcomers = [rule for rule in run.absent(ACL.region) if rule.priority in held]
    if not newcomers or bench.model.region_used(ACL.region) >= ACL.size:
        return
    rule = run.rng.choice(newcomers)
    await bench.ram_double(RamAccess.BAND, ACL.region * 256 + rule.priority)
    await command_case(run, f"{label}: uncorrectable band word of priority {rule.priority}", [rule.insert()],
                       FaultCode.ECC_BAND, {ACL.region}, ACL.region)
    return True


async def ecc_trie(run, label):
    """Two flipped bits in the first word of a trie row that a route rule has
    used. Which node sits there is the block's business, so route commands
    run one at a time: each completes as the model says or ECC_ERROR, any
    ECC_TRIE record names a route region or none, no ACL region is degraded,
    and a route INSERT that failed while no region was degraded met the free
    list, which the model then sets aside."""
    bench = run.bench
    if run.initial_trie is None:
        return
    rows = await bench.env.rams.dump(RamAccess.TRIE)
    used = [row for row, (old, new) in enumerate(zip(run.initial_trie, rows)) if old != new]
    specs = healthy(run, [V4, V6, TINY])
    if not used or not specs:
        return
    row = run.rng.choice(used)
    case_label = f"{label}: uncorrectable trie row {row}"
    async with Case(run, case_label) as case:
        await bench.ram_double(RamAccess.TRIE, row, every_word=False)
        for number in range(6):
            spec = run.rng.choice(specs)
            mine = run.live(spec.region)
            idle = run.absent(spec.region)
            if number % 2 and mine:
                desc = Descriptor.delete(spec.region, run.rng.choice(mine))
            elif idle:
                desc = run.rng.choice(idle).insert()
            else:
                continue
            completions = await bench.run_faulty([desc], pool=run.pool, ecc_fault=True)
            degraded = set()
            for other in run.regions:
                status = await bench.env.region_status(other.region)
                if status & REGION_DEGRADED and not bench.model.regions[other.region].degraded:
                    degraded.add(other.region)
            bench.expect(ACL.region not in degraded, f"{case_label}: the ACL region was degraded")
            await check_regions(run, case_label, degraded)
            if (completions[0].reason == Reason.ECC_ERROR and desc.opcode == Opcode.INSERT and not degraded):
                bench.model.set_trie_aside()
            specs = [s for s in specs if not bench.model.regions[s.region].degraded]
            if not specs:
                break
        deltas = await case.deltas()
        records = await case.records()
        bench.check_record_codes(case_label, records, {}, allowed=(FaultCode.ECC_TRIE,) + BACKGROUND_CODES)
        trie = [r for r in records if r.code == FaultCode.ECC_TRIE]
        bench.expect(all(not r.region_valid or r.region in ROUTE_REGIONS for r in trie),
                     f"{case_label}: ECC_TRIE records {[str(r) for r in trie[:3]]}")
        bench.expect(bool(trie) == bool(deltas[Counter.ECC_UNCORRECTABLE]),
                     f"{case_label}: {len(trie)} ECC_TRIE records, ECC_UNCORRECTABLE +{deltas[Counter.ECC_UNCORRECTABLE]}")
        run.uncorrectable += deltas[Counter.ECC_UNCORRECTABLE]
        bench.log.info("%s: ECC_UNCORRECTABLE +%d, records %s", case_label, deltas[Counter.ECC_UNCORRECTABLE],
                       [str(r) for r in trie[:4]])

    # A flush of a route region rebuilds the free list and rewrites the word
    await recover(run, f"{case_label}: recovery", sweep=True)
    return True


async def recover(run, label, sweep=False, bad_slot=None):
    """FLUSH_REGION of every degraded region, and of a route region when the
    node RAM must be swept, until none is degraded; each flush completes OK
    and takes the region back. Searches that would read an unreadable action
    word at bad_slot are left out until its flush has cleared it."""
    bench = run.bench
    pool = run.pool_without(bad_slot)
    for _ in range(len(run.regions) + 1):
        targets = [spec.region for spec in run.regions if bench.model.regions[spec.region].degraded]
        if sweep and not any(region in ROUTE_REGIONS for region in targets):
            targets.append(V4.region)
        sweep = False
        if not targets:
            break
        async with Case(run, f"{label}: flush of regions {targets}") as case:
            completions = await bench.run_faulty([Descriptor.flush(region) for region in targets], pool=pool,
                                                 ecc_fault=True)
            bench.expect(all(c.reason == Reason.OK for c in completions),
                         f"{case.label}: {[str(c) for c in completions]}")
            deltas = await case.deltas()
            records = await case.records()
            bench.check_record_codes(case.label, records, {},
                                     allowed=(FaultCode.ECC_SHADOW, FaultCode.ECC_HANDLE, FaultCode.ECC_TRIE,
                                              FaultCode.ECC_BAND) + BACKGROUND_CODES)
            run.uncorrectable += deltas[Counter.ECC_UNCORRECTABLE]
            degraded = set()
            for spec in run.regions:
                status = await bench.env.region_status(spec.region)
                if status & REGION_DEGRADED and not bench.model.regions[spec.region].degraded:
                    degraded.add(spec.region)
            bench.expect(not degraded & set(targets), f"{case.label}: regions {degraded} still degraded")
            bench.expect(ACL.region not in degraded, f"{case.label}: the ACL region degraded by a flush")
            await check_regions(run, case.label, degraded)
    leftover = [spec.region for spec in run.regions if bench.model.regions[spec.region].degraded]
    bench.expect(not leftover, f"{label}: regions {leftover} still degraded after the flushes")


async def ecc_case(run, label):
    """One RAM error case between batches, then the degraded regions flushed."""
    kind = ECC_KINDS[(run.seed + run.case_number) % len(ECC_KINDS)]
    run.case_number += 1
    bad_slot = None
    bad_handle = None
    if kind.startswith("action"):
        found = await ecc_action(run, label, double=kind == "action double")
        done = found is not None
        if kind == "action double" and done:
            bad_slot = found[1]
    elif kind in ("shadow", "handle"):
        bad_handle = await (ecc_shadow(run, label) if kind == "shadow" else ecc_handle(run, label))
        done = bad_handle is not None
    elif kind == "band":
        done = await ecc_band(run, label)
    else:
        done = await ecc_trie(run, label)
    if done:
        run.ecc_cases[kind] = run.ecc_cases.get(kind, 0) + 1
    await degraded_refusals(run, f"{label}: degraded regions", bad_slot, bad_handle)
    await recover(run, f"{label}: recovery", bad_slot=bad_slot)


async def degraded_refusals(run, label, bad_slot, bad_handle):
    """A degraded region refuses every command but READ and FLUSH_REGION:
    a DELETE, a MODIFY_ACTION and an INSERT complete REGION_DEGRADED and a
    READ of a rule whose words are good completes OK."""
    bench = run.bench
    model = bench.model
    descriptors = []
    wanted = []
    for spec in run.regions:
        if not model.regions[spec.region].degraded:
            continue
        handles = [h for h in run.live(spec.region)
                   if h != bad_handle and model.rule_by_handle(h).slot != bad_slot]
        idle = run.absent(spec.region)
        if not handles or not idle:
            continue
        handle = run.rng.choice(handles)
        descriptors += [Descriptor.delete(spec.region, handle), Descriptor.modify(spec.region, handle, 0x12345678)]
        if spec.wide:
            descriptors += run.rng.choice(idle).insert_entries() + wide_read(spec.region, handle)
            wanted += ["REGION_DEGRADED"] * 4 + ["OK"] * 2
        else:
            descriptors += [run.rng.choice(idle).insert(), Descriptor.read(spec.region, handle)]
            wanted += ["REGION_DEGRADED", "REGION_DEGRADED", "REGION_DEGRADED", "OK"]
    if not descriptors:
        return
    pool = run.pool_without(bad_slot)
    completions = await bench.run(descriptors, pool=pool, rate=0.5, label=label)
    reasons = [Reason(c.reason).name for c in completions]
    bench.expect(reasons == wanted, f"{label}: {reasons}, expected {wanted}")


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
    for spec in run.regions:
        target = int(capacity(spec) * FILL)
        entries = flat(rule.insert_entries() for rule in run.rules[spec.region][:target])
        for start in range(0, len(entries), BATCH_SIZE):
            await run_batch(run, entries[start:start + BATCH_SIZE], f"{label}: fill region {spec.region}")


async def epoch(run, number, batches):
    bench = run.bench
    env = bench.env
    rng = run.rng
    label = f"seed {run.seed} epoch {number}"
    pause = rng.choice((0.0, 0.3, 0.6))
    env.set_backpressure(pause, pause / 2)
    bench.model = type(bench.model)()
    bench.checker = type(bench.checker)(bench.model)
    bench.forget_pairing()
    await bench.bring_up(list(run.regions), pool=run.pool)
    if run.wide:
        bench.model.set_key_pool(run.model_keys())
    await bench.enable_interrupts()
    await bench.set_scrub(True)
    start_passes = await env.read_counter(Counter.SCRUB_PASSES)
    bench.log.info("%s: AXI pause %.1f, L=%d", label, pause, env.latency)
    run.initial_trie = await env.rams.dump(RamAccess.TRIE)
    run.uncorrectable = 0
    wide_before = (bench.wide_searches, bench.framing)
    await fill(run, label)

    flipped = set()
    for batch_number in range(batches):
        where = f"{label} batch {batch_number}"
        commands = random_batch(run, BATCH_SIZE)
        if rng.random() < 0.3:
            await soft_errors(run, rng.randint(1, 3), flipped)
        if rng.random() < 0.2:
            await corrupt_free_slots(run, rng.randint(1, 3))
        if rng.random() < 0.25:
            armed = await arm_device_fault(run)
            run.device_faults += 1
            bench.log.info("%s: %s", where, armed)
            commands = await run_faulted(run, commands, where)
            await env.device.clear_faults()
        if commands and rng.random() < 0.12:
            await run_batch_cpl_error(run, flat(commands), where)
        elif commands:
            await run_batch(run, flat(commands), where)

        # Sometimes a DELETE whose INVALIDATE fails on every attempt
        if rng.random() < 0.1:
            await failing_delete(run, where)

        # A RAM word with one or two flipped bits, three times an epoch
        if batch_number % 5 == 2:
            await ecc_case(run, where)
        if batch_number % 10 == 9:
            await sync_region_flags(run, where)
            await bench.check_device()
            await bench.check_usage([spec.region for spec in run.regions])
            bench.log.info("%s: %d route inserts, %d moves so far", where, run.route_inserts, run.moves)
            if run.wide:
                bench.log.info("%s: %d wide inserts, %d pair moves, %d wide searches, %d of them hits so far",
                               where, run.wide_inserts, run.pair_moves, bench.wide_searches, bench.wide_hits)

        # A degraded region comes back with a flush
        for spec in run.regions:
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
    bench.expect(counters[Counter.ECC_UNCORRECTABLE] == run.uncorrectable,
                 f"{label}: ECC_UNCORRECTABLE {counters[Counter.ECC_UNCORRECTABLE]}, expected {run.uncorrectable} "
                 "from the uncorrectable words planted, each recovered by a flush")
    if run.wide:
        # Every wide request of the epoch was a good pair, and each issued one SEARCH_WIDE
        wide = bench.wide_searches - wide_before[0]
        framing = bench.framing - wide_before[1]
        bench.expect(counters[Counter.WIDE_SEARCHES] == wide,
                     f"{label}: WIDE_SEARCHES {counters[Counter.WIDE_SEARCHES]}, expected {wide}")
        bench.expect(counters[Counter.FRAMING] == framing,
                     f"{label}: FRAMING {counters[Counter.FRAMING]}, expected {framing}")
        bench.log.info("%s: %d wide searches, %d FRAMING results", label, wide, framing)
    bench.log.info("%s: %d commands so far, counters %s", label, bench.commands_checked,
                   {c.name: counters[c] for c in (Counter.COMMANDS_OK, Counter.COMMANDS_REJECTED,
                                                  Counter.COMMANDS_FAILED, Counter.MOVES,
                                                  Counter.UPDATE_DEVICE_ERROR, Counter.ECC_CORRECTED,
                                                  Counter.FETCH_ERRORS, Counter.SCRUB_PASSES,
                                                  Counter.SCRUB_REPAIRS)})

    # End with a reset under traffic and an access in the first cycle after it
    await bench.start_searches(run.pool)
    await env.submit(flat(random_batch(run, BATCH_SIZE)))
    await ClockCycles(bench.dut.clk, rng.randint(50, 3000))
    await env.reset(cycles=rng.randint(1, 8), keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"{label}: ID 0x{ident:08x} in the first cycle after reset")
    await bench.stop_after_reset()
    env.set_backpressure(0.0, 0.0)
    await env.device.clear_faults()
    env.clear_memory_errors()
    bench._decerr_ranges.clear()
    run.resets += 1


async def random_long(dut, name, seed, epochs=2, batches=16, wide=False):
    bench = RandomBench(dut, name, latency=3 + seed % 10, seed=seed, budget=40_000_000)
    if wide and not hasattr(bench, "add_paired_batch"):
        raise AssertionError("the command bench cannot pair wide lookup beats, so wide searches cannot be checked")
    run = Run(bench, seed, wide)
    bench.log.info("seed %d, L=%d, %d epochs of %d batches%s", seed, bench.env.latency, epochs, batches,
                   ", with an ACL_WIDE region" if wide else "")
    for number in range(epochs):
        await epoch(run, number, batches)
    bench.log.info("seed %d: %d commands, %d route inserts, %d moves, %d scrub passes, %d repairs, "
                   "%d fetch errors, %d device faults, %d completion write errors, RAM error cases %s, "
                   "%d resets", seed, bench.commands_checked, run.route_inserts, run.moves, run.passes,
                   run.repairs, run.fetch_errors, run.device_faults, run.cpl_errors, run.ecc_cases,
                   run.resets)

    # The run must reach what it is for
    bench.expect(run.moves > 0, f"seed {seed}: no rule moved")
    bench.expect(run.passes > 0, f"seed {seed}: no scrub pass finished")
    bench.expect(run.repairs > 0, f"seed {seed}: no scrub repair")
    bench.expect(run.cpl_errors > 0, f"seed {seed}: no completion write error")
    bench.expect(len(run.ecc_cases) >= 3, f"seed {seed}: RAM error cases {run.ecc_cases}, wanted three kinds")
    if wide:
        bench.log.info("seed %d: %d wide inserts, %d pair moves, %d wide searches, %d of them hits",
                       seed, run.wide_inserts, run.pair_moves, bench.wide_searches, bench.wide_hits)
        bench.expect(run.pair_moves > 0, f"seed {seed}: no pair moved in the wide region")
        bench.expect(bench.wide_searches > 0, f"seed {seed}: no wide search made")
        bench.expect(bench.wide_hits > 0, f"seed {seed}: no wide search hit")
    bench.finish()


@cocotb.test()
async def test_random_long_seed401(dut):
    """Seed 401: all six commands near full in IPv4, IPv6 and ACL regions and a
    twelve-slot route region, device faults on update ops, fetch errors,
    completion write errors, single-bit RAM errors, RAM error cases with
    their recovery by FLUSH_REGION, corrupted free device slots for the scrub,
    AXI backpressure and a reset under traffic at the end of each epoch. Fails
    unless rules moved, the scrub finished passes and repaired slots, a
    completion write failed and three kinds of RAM error case ran."""
    await random_long(dut, "test_random_long_seed401", 401)


@cocotb.test()
async def test_random_long_seed402(dut):
    """The same run on seed 402."""
    await random_long(dut, "test_random_long_seed402", 402)


@cocotb.test()
async def test_random_long_wide_seed406(dut):
    """Seed 406: the run of seed 401 with an ACL_WIDE region of 32 pairs kept
    near full beside the others, by wide INSERT and READ (each with its
    EXTENSION), DELETE, MODIFY_ACTION and FLUSH_REGION, a few wide commands the
    check refuses (reserved bits, a missing, mismatched or orphan EXTENSION),
    and wide searches of two beats among the narrow ones, some with a gap
    between the beats. Fails also unless pairs moved, wide searches were made
    and hit, and WIDE_SEARCHES and FRAMING count exactly the wide and FRAMING
    results of each epoch."""
    await random_long(dut, "test_random_long_wide_seed406", 406, wide=True)


@cocotb.test()
async def test_search_ecc_counted(dut):
    """An uncorrectable action word read by searches: each search that hits
    the rule returns the fail action with status ECC, and each read counts
    ACTION_ECC and ECC_UNCORRECTABLE, since every uncorrectable word read in
    a protected RAM is counted, the action reads of lookups included."""
    bench = FaultBench(dut, "test_search_ecc_counted", latency=4, seed=405, budget=2_000_000)
    rng = random.Random(405)
    rules = candidates(rng, 405)[V4.region][:12]
    pool = [rule.entry() for rule in rules]
    await bench.bring_up([V4], pool=pool)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    target = bench.model.rule_by_handle(rules[5].handle)
    before = await bench.counters()
    await bench.ram_double(RamAccess.ACTION, target.slot)
    batch = await bench.env.lookups.run(count=200, random_order=True, seed=405)
    marked = 0
    for request, result in batch.pairs():
        entry = request.entry
        ecc = any(option.hit and option.slot == target.slot
                  for option in bench.model.expect_lookup(entry.table, entry.key))
        marked += ecc
        bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                                 result.status, result.slot, ecc=ecc)
    bench.fail(bench.checker.check())
    await ClockCycles(dut.clk, 40)
    deltas = bench.deltas(before, await bench.counters())
    bench.log.info("%d searches read the word: ACTION_ECC +%d, ECC_UNCORRECTABLE +%d", marked,
                   deltas[Counter.ACTION_ECC], deltas[Counter.ECC_UNCORRECTABLE])
    bench.expect(marked > 0, "no search read the word")
    bench.check_counter_deltas("uncorrectable action word", deltas,
                               {Counter.ACTION_ECC: marked, Counter.ECC_UNCORRECTABLE: marked})
    bench.finish()
