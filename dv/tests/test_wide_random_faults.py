# Wide regions under lookup faults, type changes and unreadable shadow entries

import random
from collections import Counter as Tally

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge

from atc_defs import (FAULT_FRAMING, DeviceOp, Csr, Descriptor, Opcode, Reason, RegionCsr,
                      Status, region_cfg_word, region_csr, split_wide)
from atc_pairing import FRAMING, NARROW, WIDE
from command_bench import RegionSpec, RuleSpec, acl_rule, chain_rule, extension, wide_read
from env import RamAccess
from env.records import Counter, FaultCode, PoolEntry, WIDE_KEY_WIDTH, wide_beats
from test_wide_lookup import (GLOBAL_FAIL_ACTION, WideBench, all_counters, beat_entry, check_counters,
                              counter_deltas, counter_expectations, describe)

ROUTE = RegionSpec(0, base=0, size=64, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
ACL = RegionSpec(1, base=128, size=64, key_width=104, acl=True, default_action=0xD0000001,
                 fail_action=0xF0000001)
WIDE_REGION = RegionSpec(2, base=256, size=64, key_width=WIDE_KEY_WIDTH, acl=True, wide=True,
                         default_action=0xD0000002, fail_action=0xF0000002)
REGIONS = (ROUTE, ACL, WIDE_REGION)
OFF_TABLE = 6
WIDE_MASK = (1 << WIDE_KEY_WIDTH) - 1

# Fill of each region that the random commands keep
LOW_FILL = 0.8
HIGH_FILL = 0.95

# Lookup faults: (kind, op), op None for an extra response
LOOKUP_FAULTS = (("parity", DeviceOp.LOAD_KEY), ("parity, discarded", DeviceOp.LOAD_KEY),
                 ("missing", DeviceOp.LOAD_KEY), ("wrong tag", DeviceOp.LOAD_KEY),
                 ("parity", DeviceOp.SEARCH_WIDE), ("parity, discarded", DeviceOp.SEARCH_WIDE),
                 ("missing", DeviceOp.SEARCH_WIDE), ("wrong tag", DeviceOp.SEARCH_WIDE),
                 ("extra", None))

# Result statuses that queue a record, with its code
STATUS_RECORDS = {Status.FRAMING: FAULT_FRAMING, Status.KEY_PARITY: FaultCode.KEY_PARITY,
                  Status.DEVICE_ERROR: FaultCode.SEARCH_DEVICE_ERROR}


# ----------------------------------------------------------------------------
# Rules and lookup pools


def capacity(spec):
    return spec.size // 2 if spec.wide else spec.size


def flat(groups):
    return [entry for group in groups for entry in group]


def route_candidates(rng, count, first_handle):
    rules = []
    seen = set()
    while len(rules) < count:
        length = rng.randint(8, 32)
        address = rng.getrandbits(32) | 1
        prefix = address >> (32 - length)
        if (prefix, length) in seen:
            continue
        seen.add((prefix, length))
        handle = first_handle + len(rules)
        rules.append(chain_rule(ROUTE.region, handle, address, length, 32, 0x51000000 + handle))
    return rules


def acl_candidates(rng, count, first_handle):
    rules = []
    for number in range(count):
        mask = 0
        for low in range(0, ACL.key_width, 8):
            if rng.random() < 0.5:
                mask |= 0xFF << low
        handle = first_handle + number
        rules.append(acl_rule(ACL.region, handle, rng.randint(0, 20), rng.getrandbits(ACL.key_width),
                              0x52000000 + handle, mask))
    return rules


def wide_candidates(rng, count, first_handle, spec=WIDE_REGION):
    """Wide rules with whole bytes of either half left out of the mask."""
    rules = []
    for number in range(count):
        mask = 0
        for low in range(0, WIDE_KEY_WIDTH, 8):
            if rng.random() < 0.6:
                mask |= 0xFF << low
        mask &= WIDE_MASK
        key = rng.getrandbits(WIDE_KEY_WIDTH) & mask
        handle = first_handle + number
        rule = RuleSpec(spec.region, handle, key, mask, 0x60000000 + handle, rng.randint(0, 20), wide=True)
        rule.probe_key = key | (rng.getrandbits(WIDE_KEY_WIDTH) & ~mask & WIDE_MASK)
        rules.append(rule)
    return rules


def framing_group(rng, wide_keys):
    """One beat sequence that the pairing table ends in FRAMING, with its name.
    A lone first beat is ended by whatever beat the driver sends next."""
    table = WIDE_REGION.region
    key = rng.choice(wide_keys)
    other = rng.choice(wide_keys)
    head, tail = split_wide(key)
    kind = rng.randrange(9)
    if kind == 0:
        return "lost first beat", [beat_entry(tail, table)]
    if kind == 1:
        return "lost second beat", [beat_entry(head, table, more=True)]
    if kind == 2:
        return "two first beats in a row", [beat_entry(head, table, more=True)] + wide_beats(other, table,
                                                                                           follow=True)
    if kind == 3:
        return "table mismatch", wide_beats(key, table, second_table=rng.choice((ACL.region, ROUTE.region)))
    if kind == 4:
        return "table mismatch, second beat on the wide table", wide_beats(key, ACL.region, second_table=table)
    if kind == 5:
        return "tag mismatch", wide_beats(key, table, new_tag=True)
    if kind == 6:
        return "narrow ACL table sent as a pair", wide_beats(key, ACL.region)
    if kind == 7:
        return "route table sent as a pair", wide_beats(key, ROUTE.region)
    return "disabled table sent as a pair", wide_beats(key, OFF_TABLE)


def lookup_pool(rng, rules, framing_groups):
    """Beats of every search the run makes, and the (table, key) list the
    model answers: wide probes and misses (some with bad parity on a beat or
    a gap between the beats), narrow probes and misses of the route and ACL
    regions and of a table with no region, and framing sequences."""
    wide_keys = [rule.probe_key for rule in rules[WIDE_REGION.region]]
    wide_keys += [rng.getrandbits(WIDE_KEY_WIDTH) for _ in range(8)]
    keys = [(WIDE_REGION.region, key) for key in wide_keys]
    narrow = [(ROUTE.region, rule.probe_key) for rule in rules[ROUTE.region]]
    narrow += [(ACL.region, rule.probe_key) for rule in rules[ACL.region]]
    narrow += [(ROUTE.region, rng.getrandbits(32)) for _ in range(6)]
    narrow += [(ACL.region, rng.getrandbits(ACL.key_width)) for _ in range(6)]
    narrow += [(OFF_TABLE, rng.getrandbits(32)) for _ in range(3)]
    keys += narrow
    pool = []
    for _ in range(2):
        for key in wide_keys:
            roll = rng.random()
            gap = rng.choice((0, 0, 0, 1, 3, 9))
            pool += wide_beats(key, WIDE_REGION.region, bad_first=roll < 0.03, bad_second=0.03 <= roll < 0.06,
                               gap=gap)
    pool += [PoolEntry(key, table, rng.random() < 0.03) for table, key in narrow]
    for _ in range(framing_groups):
        pool += framing_group(rng, wide_keys)[1]
    return pool, keys


# ----------------------------------------------------------------------------
# Long random run with lookup faults and framing beats


class Run:
    """State of the run: candidate rules, pool and what it has reached."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.rng = random.Random(seed)
        self.rules = {ROUTE.region: route_candidates(self.rng, 72, 100),
                      ACL.region: acl_candidates(self.rng, 72, 300),
                      WIDE_REGION.region: wide_candidates(self.rng, 40, 500)}
        self.pool, self.keys = lookup_pool(self.rng, self.rules, framing_groups=24)
        self.faults = Tally()
        self.victims = 0
        self.causes = Tally()
        self.statuses = Tally()
        self.pair_moves = 0
        self.records_seen = 0
        self.records_dropped = 0

    def live(self, region):
        return sorted(h for h, r in self.bench.model.handle_region.items() if r == region)


def random_commands(run, count):
    """Commands of every kind that keep each region between LOW_FILL and
    HIGH_FILL, wide ones most often. A few are refused wide commands (a
    missing, mismatched or orphan EXTENSION) or flush the wide region. Each
    command is its list of ring entries."""
    rng = run.rng
    live = {spec.region: set(run.live(spec.region)) for spec in REGIONS}
    batch = []
    for _ in range(count):
        spec = rng.choice((WIDE_REGION, WIDE_REGION, WIDE_REGION, ACL, ROUTE))
        mine = sorted(live[spec.region])
        size = capacity(spec)
        roll = rng.random()
        if roll < 0.015 and spec.wide:
            batch.append([Descriptor.flush(spec.region)])
            live[spec.region] = set()
        elif roll < 0.04:
            batch.append([Descriptor.fence()])
        elif roll < 0.09 and spec.wide:
            rule = rng.choice(run.rules[spec.region])
            entries = rule.insert_entries(handle=900 + rng.randrange(50))
            kind = rng.randrange(3)
            if kind == 0:
                batch.append([entries[0], Descriptor.fence()])
            elif kind == 1:
                batch.append([entries[0], extension(spec.region, entries[0].handle + 1, entries[1].key,
                                                    entries[1].mask)])
            else:
                batch.append([entries[1]])
        elif roll < 0.17 and mine:
            batch.append([Descriptor.modify(spec.region, rng.choice(mine), rng.getrandbits(32))])
        elif roll < 0.23:
            handle = rng.choice(mine) if mine and rng.random() < 0.8 else rng.randrange(950, 1000)
            batch.append(wide_read(spec.region, handle) if spec.wide else [Descriptor.read(spec.region, handle)])
        elif mine and (len(mine) >= size * HIGH_FILL or (roll < 0.6 and len(mine) > size * LOW_FILL)):
            handle = rng.choice(mine)
            live[spec.region].discard(handle)
            batch.append([Descriptor.delete(spec.region, handle)])
        else:
            idle = [rule for rule in run.rules[spec.region] if rule.handle not in live[spec.region]]
            if not idle:
                continue
            rule = rng.choice(idle)
            live[spec.region].add(rule.handle)
            batch.append(rule.insert_entries(action=rng.getrandbits(32)))
    return batch


async def arm_lookup_fault(run):
    """One fault on the next LOAD_KEY or SEARCH_WIDE, or one extra response."""
    device = run.bench.env.device
    kind, op = run.rng.choice(LOOKUP_FAULTS)
    if kind == "parity":
        await device.force_parity(op)
    elif kind == "parity, discarded":
        await device.force_parity(op, perform=False)
    elif kind == "missing":
        await device.drop_response(op)
    elif kind == "wrong tag":
        await device.corrupt_tag(op, xor=run.rng.choice((1, 2, 3, 7)))
    else:
        await device.extra_response(tag=run.rng.randrange(32))
    return kind, op


async def poll_records(bench, stop):
    """Pop fault records while traffic runs, so that fewer are dropped."""
    while not stop[0]:
        await ClockCycles(bench.dut.clk, 150)
        await bench.pull_records()


def expected_records(bench, log, fault, victim, fault_table):
    """Records a stretch of traffic must queue, as (code, region, tag or op):
    one for each FRAMING, KEY_PARITY and DEVICE_ERROR result, and one for a
    missing, wrong-tag or extra response."""
    expected = []
    for item in log.seen:
        result = item.result
        if result is None or result.status not in STATUS_RECORDS:
            continue
        code = STATUS_RECORDS[result.status]
        region = item.request.table
        if result.status == Status.FRAMING:
            cfg = bench.model.config_at(item.request.issue_cycle, region)
            region = region if cfg.enable else None
        flags = None
        if result.status == Status.DEVICE_ERROR:
            kind = fault[0] if item is victim else None
            flags = {"parity": 2, "parity, discarded": 2, "missing": 1, "wrong tag": 1}.get(kind)
        expected.append((int(code), region, item.request.tag, flags))
    if fault is not None:
        kind, op = fault
        if kind == "missing":
            expected.append((int(FaultCode.MISSING_RSP), fault_table, None, int(op)))
        elif kind == "wrong tag":
            expected.append((int(FaultCode.WRONG_TAG), fault_table, None, int(op)))
        elif kind == "extra":
            expected.append((int(FaultCode.EXTRA_RSP), None, None, None))
    return expected


def record_key(record):
    """A fault record in the form of expected_records."""
    if record.code in (FAULT_FRAMING, FaultCode.KEY_PARITY, FaultCode.SEARCH_DEVICE_ERROR):
        region = record.region if record.region_valid or record.code != FAULT_FRAMING else None
        flags = (record.detail >> 16) & 3 if record.code == FaultCode.SEARCH_DEVICE_ERROR else None
        return (record.code, region, record.detail & 0xFFFF, flags)
    if record.code in (FaultCode.MISSING_RSP, FaultCode.WRONG_TAG):
        return (record.code, record.region, None, (record.detail >> 16) & 7)
    if record.code == FaultCode.EXTRA_RSP:
        return (record.code, None, None, None)
    return (record.code, record.region, record.slot, record.detail)


def check_wide_ops(bench, label, log, fault, before, after):
    """LOAD_KEY and SEARCH_WIDE as the device executed them: one LOAD_KEY for
    each first beat and one SEARCH_WIDE for each good pair, none for the
    second beat of a FRAMING result. An op the device discards (a planted
    discard, or bad command parity for a beat with bad parity) is not
    executed, so beats with bad parity give only a lower bound."""
    discarded = fault[1] if fault is not None and fault[0] == "parity, discarded" else None
    firsts = [beat for beat in log.beats if beat.more]
    pairs = log.of_kind(WIDE)
    load_keys = after.load_key - before.load_key
    search_wides = after.search_wide - before.search_wide
    least_loads = sum(beat.parity_ok for beat in firsts) - (discarded == DeviceOp.LOAD_KEY)
    least_searches = sum(item.request.head_parity_ok and item.request.tail_parity_ok for item in pairs)
    least_searches -= discarded == DeviceOp.SEARCH_WIDE
    bench.expect(least_loads <= load_keys <= len(firsts),
                 f"{label}: device executed {load_keys} LOAD_KEY for {len(firsts)} first beats")
    bench.expect(least_searches <= search_wides <= len(pairs),
                 f"{label}: device executed {search_wides} SEARCH_WIDE for {len(pairs)} good pairs")


async def fault_round(run, number):
    """One batch of commands with lookup traffic from the pool in random
    order, and maybe one lookup fault. Every completion and search is
    checked against the model, the lookup counters against the results, and
    the fault records against the results and the fault."""
    bench = run.bench
    env = bench.env
    rng = run.rng
    label = f"round {number}"
    commands = random_commands(run, 8)
    descriptors = flat(commands)
    await bench.pull_records()
    bench.take_records()
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    before = await all_counters(bench)
    device_before = env.device.stats()
    env.device.read_fired()

    # Start traffic, plant a fault once it runs, and run the commands
    rate = rng.choice((1.0, 0.5, 0.25))
    await env.lookups.load_pool(run.pool)
    await env.lookups.start(rate=rate, random_order=True, seed=rng.getrandbits(31) + 1)
    await ClockCycles(bench.dut.clk, rng.randint(20, 200))
    fault = await arm_lookup_fault(run) if rng.random() < 0.75 else None
    stop = [False]
    poller = cocotb.start_soon(poll_records(bench, stop))
    completions = await bench.run(descriptors, label=f"{label}: {len(commands)} commands at rate {rate}")
    await ClockCycles(bench.dut.clk, 100)
    if fault is not None:
        await env.device.wait_fired(limit=20_000)
    fired = env.device.read_fired()
    fired_at = fired[-1].cycle if fired else None
    bench.expect(fault is None or len(fired) == 1, f"{label}: fault {fault} fired {len(fired)} times")

    # Find the request whose beat put the faulted op on the bus a cycle later
    def hit_by_fault(request):
        if fault is None or fault[1] is None or request.kind != WIDE:
            return False
        first, second = request.beat_cycles
        return (first if fault[1] == DeviceOp.LOAD_KEY else second) == fired_at - 1

    log = await bench.stop_traffic(device_errors=hit_by_fault, label=label)
    stop[0] = True
    await poller
    for desc, completion in zip(descriptors, completions):
        if desc.opcode == Opcode.INSERT and desc.table == WIDE_REGION.region and completion.reason == Reason.OK:
            run.pair_moves += completion.moves

    # Check the counters and the request the fault hit
    victims = [item for item in log.seen if item.device_error]
    deltas = counter_deltas(before, await all_counters(bench))
    expected = counter_expectations(log)
    kind = fault[0] if fault else None
    expected[Counter.MISSING_RSP] = int(kind == "missing")
    expected[Counter.WRONG_TAG] = int(kind == "wrong tag")
    expected[Counter.EXTRA_RSP] = int(kind == "extra")
    check_counters(bench, label, deltas, expected)
    if fault is not None and fault[1] == DeviceOp.SEARCH_WIDE:
        bench.expect(len(victims) == 1, f"{label}: {fault} at bus cycle {fired_at} hit {len(victims)} requests")
    else:
        bench.expect(len(victims) <= 1, f"{label}: {fault} at bus cycle {fired_at} hit {len(victims)} requests")
    check_wide_ops(bench, label, log, fault, device_before, env.device.stats())
    if fault is not None and fault[1] == DeviceOp.LOAD_KEY and not victims:
        # A LOAD_KEY of a first beat that ended in FRAMING, or is still held
        ended = [item for item in log.seen if item.request.kind == FRAMING
                 and fired_at - 1 in item.request.beat_cycles]
        held = bench.pairer.held is not None and bench.pairer.held.cycle == fired_at - 1
        bench.expect(len(ended) == 1 or held, f"{label}: {fault} at bus cycle {fired_at} belongs to no request")
    issued = [beat for beat in log.beats if fired_at is not None and beat.cycle == fired_at - 1]
    fault_table = issued[0].table if issued else None

    # Check the fault records, each expected, the rest counted as dropped
    await bench.pull_records()
    records = bench.take_records()
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
    want = Tally(expected_records(bench, log, fault, victims[0] if victims else None, fault_table))
    seen = Tally(record_key(record) for record in records)
    extra = seen - want
    bench.expect(not extra, f"{label}: fault records not expected {sorted(extra.items(), key=str)[:6]}, "
                            f"expected {sorted(want.items(), key=str)[:6]}")
    bench.expect(sum(seen.values()) + overflow == sum(want.values()),
                 f"{label}: {sum(seen.values())} fault records and {overflow} dropped, expected "
                 f"{sum(want.values())}")
    run.records_seen += sum(seen.values())
    run.records_dropped += overflow

    # Tally what the round reached
    if fault is not None:
        run.faults[f"{fault[0]} on {fault[1].name if fault[1] else 'no op'}"] += 1
    run.victims += len(victims)
    for item in log.seen:
        if item.request.kind == FRAMING:
            run.causes[item.request.cause] += 1
        if item.result is not None:
            run.statuses[Status(item.result.status).name] += 1
    wide = len(log.of_kind(WIDE))
    bench.log.info("%s: %s, %d results (%d wide, %d FRAMING), %d records and %d dropped, victim %s",
                   label, fault, len(log.seen), wide, len(log.of_kind(FRAMING)), sum(seen.values()), overflow,
                   describe(victims[0].request) if victims else None)


async def fill(run):
    for spec in REGIONS:
        target = int(capacity(spec) * (LOW_FILL + HIGH_FILL) / 2)
        entries = flat(rule.insert_entries() for rule in run.rules[spec.region][:target])
        for start in range(0, len(entries), 16):
            await run.bench.run(entries[start:start + 16], label=f"fill region {spec.region}")


async def random_wide_faults(dut, name, seed, rounds):
    bench = WideBench(dut, name, latency=3 + seed % 10, seed=seed, budget=30_000_000)
    run = Run(bench, seed)
    bench.log.info("seed %d, L=%d, %d rounds", seed, bench.env.latency, rounds)
    await bench.bring_up(list(REGIONS), global_fail_action=GLOBAL_FAIL_ACTION)
    bench.model.set_key_pool(run.keys)
    await bench.enable_interrupts()
    await bench.set_scrub(True)
    await fill(run)
    for number in range(rounds):
        await fault_round(run, number)
        if number % 8 == 7:
            await bench.check_device()
            await bench.check_usage([spec.region for spec in REGIONS])
            bench.log.info("round %d: faults %s, FRAMING causes %s", number, dict(run.faults), dict(run.causes))
    await bench.read_all()
    await bench.check_device()
    await bench.check_usage([spec.region for spec in REGIONS])
    bench.log.info("faults %s, %d requests failed by them", dict(run.faults), run.victims)
    bench.log.info("FRAMING causes %s", dict(run.causes))
    bench.log.info("result statuses %s, %d pair moves, %d fault records read, %d dropped", dict(run.statuses),
                   run.pair_moves, run.records_seen, run.records_dropped)

    # The run must reach what it is for
    ops = {name.split(" on ")[1] for name in run.faults}
    bench.expect({"LOAD_KEY", "SEARCH_WIDE", "no op"} <= ops, f"faults planted: {dict(run.faults)}")
    bench.expect(len({name.split(" on ")[0] for name in run.faults}) == 5, f"fault kinds: {dict(run.faults)}")
    bench.expect(run.victims > 0, "no request failed by a lookup fault")
    bench.expect(len(run.causes) == 5, f"FRAMING causes met: {dict(run.causes)}")
    bench.expect(run.statuses["OK"] > 0 and run.statuses["KEY_PARITY"] > 0 and run.statuses["NO_TABLE"] > 0,
                 f"result statuses {dict(run.statuses)}")
    bench.expect(run.pair_moves > 0, "no pair moved")
    bench.expect(bench.checker.hits > 0, "no search hit")
    bench.report()
    bench.finish()


@cocotb.test()
async def test_random_long_wide_faults_seed421(dut):
    """Seed 421: a wide ACL region of 32 pairs, a narrow ACL region and a route
    region kept between 80% and 95% full by random commands of every kind,
    wide ones most often, with refused wide commands and flushes of the wide
    region. Lookup traffic in random order mixes wide pairs (some with bad
    parity on a beat or a gap between the beats), narrow searches and every
    framing case, and most rounds plant one fault on a LOAD_KEY or a
    SEARCH_WIDE (the parity flag with the op taken or discarded, a missing
    response, a wrong tag) or an extra response. Every completion and result
    is checked against the model and the ordering check, and in every round
    the lookup counters, FRAMING and WIDE_SEARCHES included, against the
    results, and the fault records against the results and the fault."""
    await random_wide_faults(dut, "test_random_long_wide_faults_seed421", 421, rounds=40)


# ----------------------------------------------------------------------------
# A region changed between wide and narrow while its commands wait


def type_pool(rng, wide_keys, narrow_keys):
    """Pairs and lone beats on the changing table, and route searches."""
    table = WIDE_REGION.region
    pool = [entry for key in wide_keys for entry in wide_beats(key, table, gap=rng.choice((0, 0, 2)))]
    pool += [PoolEntry(key, table) for key in narrow_keys]
    pool += [PoolEntry(rng.getrandbits(32), ROUTE.region) for _ in range(4)]
    return pool


async def type_phase(bench, label, pool, count, want):
    """Searches with no register write or command running. want is the set
    of (request kind, status) that the results on the changing table must
    show; the model checks each result in full."""
    env = bench.env
    await env.lookups.load_pool(pool)
    await env.lookups.start(count=count, rate=0.5, random_order=True, seed=bench.rng.getrandbits(31) + 1)
    await env.lookups.wait_issued(count, limit=count * 8 + 1000)
    log = await bench.stop_traffic(label=label)
    seen = Tally()
    for item in log.seen:
        if item.request.table != WIDE_REGION.region or item.result is None:
            continue
        seen[(item.request.kind, Status(item.result.status).name)] += 1
    bench.expect(set(seen) == set(want), f"{label}: results on the changing table {dict(seen)}, "
                                                 f"expected kinds and statuses {sorted(want)}")
    bench.log.info("%s: results on the changing table %s", label, dict(seen))
    return log


def check_taken(bench, descriptors, indices, completions, submit_cycle, collect_cycle, taken):
    """check_completions with the syntax check's view of each entry given:
    taken[n] True or False when entry n was taken as wide or narrow before
    its region changed type, None to let the region decide."""
    step = bench.model.step
    views = iter(taken)
    bench.model.step = lambda *args, **kwargs: step(*args, taken_wide=next(views), **kwargs)
    try:
        bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)
    finally:
        del bench.model.step


async def wait_fetched(bench, index, limit=20_000):
    """Wait until the last beat of ring entry `index` has been read."""
    env = bench.env
    address = env.cmd_entry_address(index) + 56
    deadline = env.cycle + limit
    while not any(where == address for _, where in bench.read_log):
        if env.cycle > deadline:
            raise AssertionError(f"ring entry {index} not fetched within {limit} cycles")
        await ClockCycles(bench.dut.clk, 8)
    return env.cycle


async def set_type(bench, label, wide):
    """Disable the region, write it as ACL_WIDE or as a narrow ACL region,
    and enable it again, each write checked against the model."""
    cfg = region_csr(WIDE_REGION.region, RegionCsr.CFG)
    held = bench.model.regions[WIDE_REGION.region]
    resp = await bench.csr_write(cfg, region_cfg_word(False, held.acl, held.key_width, held.wide))
    bench.log.info("%s: REGION_CFG disabled, response %d", label, resp)
    width = WIDE_KEY_WIDTH if wide else ACL.key_width
    for enable in (False, True):
        resp = await bench.csr_write(cfg, region_cfg_word(enable, True, width, wide))
        bench.log.info("%s: REGION_CFG %s %s, response %d", label, "ACL_WIDE" if wide else "narrow ACL",
                       "enabled" if enable else "disabled", resp)


@cocotb.test()
async def test_wide_region_type_change(dut):
    """A wide INSERT taken as wide by the syntax check, which waits for its
    EXTENSION while its region is disabled, made a narrow ACL region and
    enabled again: both entries complete TABLE_INVALID. A narrow INSERT taken
    behind a running FLUSH_REGION while its region is narrow, which is then
    made ACL_WIDE: TABLE_INVALID, and the wide INSERT after it succeeds.
    Searches of the table in each state, pairs and lone beats, against the
    model: wide results while ACL_WIDE, FRAMING for a lone beat, FRAMING
    with the global fail action and NO_TABLE while disabled, and narrow
    results with FRAMING for a pair while narrow."""
    bench = WideBench(dut, "test_wide_region_type_change", latency=6, seed=422, budget=4_000_000)
    rng = bench.rng
    env = bench.env
    table = WIDE_REGION.region
    await bench.bring_up(list(REGIONS), global_fail_action=GLOBAL_FAIL_ACTION)
    await bench.enable_interrupts()
    wide_rules = wide_candidates(rng, 4, 700)
    narrow_rule = acl_rule(table, 710, 3, rng.getrandbits(ACL.key_width), 0x71000000, (1 << 64) - 1)
    wide_keys = [rule.probe_key for rule in wide_rules] + [rng.getrandbits(WIDE_KEY_WIDTH)]
    narrow_keys = [narrow_rule.probe_key, rng.getrandbits(ACL.key_width)]
    pool = type_pool(rng, wide_keys, narrow_keys)
    bench.model.set_key_pool([(table, key) for key in wide_keys + narrow_keys]
                             + [(entry.table, entry.key) for entry in pool if entry.table == ROUTE.region])
    routes = route_candidates(rng, 12, 740)
    await bench.run([rule.insert() for rule in routes], label="route rules")

    # Search wide rules, then delete them so that the region can be disabled
    await bench.run(flat(rule.insert_entries() for rule in wide_rules[:3]), label="wide rules")
    await type_phase(bench, "ACL_WIDE with rules", pool, 300, {(WIDE, "OK"), (FRAMING, "FRAMING")})
    await bench.run([rule.delete() for rule in wide_rules[:3]], label="wide rules deleted")

    # Post a wide INSERT, change the region, then post its EXTENSION
    entries = wide_rules[3].insert_entries()
    indices = bench.next_indices(2)
    collector = cocotb.start_soon(env.collect(2))
    submit_cycle = env.cycle
    await env.submit(entries[:1])
    await wait_fetched(bench, indices[0])
    await ClockCycles(dut.clk, 300)
    prod = await env.csr_read(Csr.CPL_PROD)
    bench.expect(prod == env.cpl_cons, f"CPL_PROD {prod} moved before the EXTENSION was posted")
    await bench.csr_write(region_csr(table, RegionCsr.CFG), region_cfg_word(False, True, WIDE_KEY_WIDTH, True))
    await type_phase(bench, "disabled", pool, 200, {(FRAMING, "FRAMING"), (NARROW, "NO_TABLE")})
    await set_type(bench, "wide INSERT waiting", wide=False)
    await type_phase(bench, "narrow ACL, empty", pool, 200, {(NARROW, "OK"), (FRAMING, "FRAMING")})
    await env.submit(entries[1:])
    completions = await collector
    check_taken(bench, entries, indices, completions, submit_cycle, env.cycle, [True, None])
    reasons = [Reason(c.reason).name for c in completions]
    bench.expect(reasons == ["TABLE_INVALID"] * 2, f"wide INSERT taken before the change: {reasons}")
    bench.log.info("wide INSERT taken as wide, region now narrow: %s", reasons)

    # Insert and search a narrow rule in the narrow region
    await bench.run([narrow_rule.insert()], label="narrow rule")
    log = await type_phase(bench, "narrow ACL with a rule", pool, 300, {(NARROW, "OK"), (FRAMING, "FRAMING")})
    bench.expect(any(item.result and item.result.hit for item in log.of_kind(NARROW)),
                 "no narrow search hit the narrow rule")
    await bench.run([narrow_rule.delete()], label="narrow rule deleted")

    # Hold a narrow INSERT behind a flush and make its region wide
    narrow_entry = acl_rule(table, 720, 1, rng.getrandbits(64), 0x72000000).insert()
    wide_entries = wide_rules[0].insert_entries()
    descriptors = [Descriptor.flush(ROUTE.region), narrow_entry] + wide_entries
    indices = bench.next_indices(4)
    collector = cocotb.start_soon(env.collect(4))
    submit_cycle = env.cycle
    await env.submit(descriptors[:2])
    await wait_fetched(bench, indices[1])
    await ClockCycles(dut.clk, 300)
    prod = await env.csr_read(Csr.CPL_PROD)
    bench.expect(prod == env.cpl_cons, "FLUSH_REGION completed before the region changed, so the INSERT "
                                       "behind it was not held across the change")
    await set_type(bench, "narrow INSERT waiting", wide=True)
    await env.submit(wide_entries)
    completions = await collector
    check_taken(bench, descriptors, indices, completions, submit_cycle, env.cycle, [None, False, None, None])
    reasons = [Reason(c.reason).name for c in completions]
    bench.expect(reasons == ["OK", "TABLE_INVALID", "OK", "OK"],
                 f"narrow INSERT taken before the change: {reasons}")
    bench.log.info("FLUSH_REGION, narrow INSERT taken as narrow with the region now wide, wide INSERT: %s",
                   reasons)
    await type_phase(bench, "ACL_WIDE again", pool, 300, {(WIDE, "OK"), (FRAMING, "FRAMING")})
    await bench.read_all()
    await bench.check_device()
    await bench.check_usage([spec.region for spec in REGIONS])
    bench.report()
    bench.finish()


# The syntax check takes a command in the second cycle after the beat that
# ends its fetch, when nothing holds it back, and the type write lands in the
# cycle after that
TAKE_AFTER_FETCH = 2
CHANGE_AFTER_FETCH = TAKE_AFTER_FETCH + 1


def high(signal):
    return str(signal.value) == "1"


class HandshakeLog:
    """Edges of the last beats of descriptor fetches and of CSR writes.

    Each falling edge is sampled for the rising edge that follows it, so an
    edge number names the rising edge at which a handshake is taken. A CSR
    write is placed at the later of its address and data handshakes, before
    which its value cannot have changed a register.
    """

    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.last_beats = []
        self.csr_writes = []
        self._waits = []
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        dut = self.dut
        address = data = None
        while True:
            await FallingEdge(dut.clk)
            self.edge += 1
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and high(dut.m_axi_rlast):
                self.last_beats.append(self.edge)
            if high(dut.s_axil_awvalid) and high(dut.s_axil_awready):
                address = self.edge
            if high(dut.s_axil_wvalid) and high(dut.s_axil_wready):
                data = self.edge
            if address is not None and data is not None:
                self.csr_writes.append(max(address, data))
                address = data = None
            for item in [item for item in self._waits if item[0] <= self.edge]:
                self._waits.remove(item)
                item[1].set()

    async def until(self, edge):
        """Return at the falling edge before rising edge `edge`."""
        if edge <= self.edge:
            return
        event = Event()
        self._waits.append((edge, event))
        await event.wait()

    async def last_beat(self, count, limit=20_000):
        """Edge of the count-th fetch's last beat since the log started."""
        deadline = self.edge + limit
        while len(self.last_beats) < count:
            if self.edge > deadline:
                raise AssertionError(f"{len(self.last_beats)} of {count} descriptor fetches ended "
                                     f"within {limit} cycles")
            await self.until(self.edge + 1)
        return self.last_beats[count - 1]


async def placed_write(bench, log, addr, value, label, edge=None):
    """A CSR write started at the falling edge before rising edge `edge`
    (the next one if None, at once if that falling edge has passed); returns
    the edge of its handshake and how many edges after the start it came."""
    start = log.edge + 1 if edge is None else edge
    await log.until(start)
    writes = len(log.csr_writes)
    resp = await bench.csr_write(addr, value)
    if len(log.csr_writes) != writes + 1:
        raise AssertionError(f"{label}: {len(log.csr_writes) - writes} write handshakes seen")
    landed = log.csr_writes[-1]
    bench.log.info("%s: REGION_CFG 0x%x, response %d, handshake at edge %d, %d after its start",
                   label, value, resp, landed, landed - start)
    return landed, landed - start


async def change_at_take(bench, log, lead, fetches, wide, label):
    """Write the changing region's new type so that its handshake comes in
    the cycle after the syntax check takes the entry whose fetch is the
    `fetches`-th since the log started. lead: edges from a write's start to
    its handshake. Returns the edges from the fetch's last beat to the type
    write's handshake."""
    cfg = region_csr(WIDE_REGION.region, RegionCsr.CFG)
    width = WIDE_KEY_WIDTH if wide else ACL.key_width
    fetched = await log.last_beat(fetches)
    start = max(fetched + CHANGE_AFTER_FETCH - lead, log.edge)
    landed, _ = await placed_write(bench, log, cfg, region_cfg_word(False, True, width, wide),
                                   f"{label}: type", start)
    after = landed - fetched
    bench.log.info("%s: fetch ended at edge %d, taken at %d, type written at %d (%d after the fetch)",
                   label, fetched, fetched + TAKE_AFTER_FETCH, landed, after)
    bench.expect(after > TAKE_AFTER_FETCH,
                 f"{label}: the type write's handshake came {after} cycles after the fetch ended, "
                 f"not after the syntax check took the command in cycle {TAKE_AFTER_FETCH}")
    await placed_write(bench, log, cfg, region_cfg_word(True, True, width, wide), f"{label}: enable")
    return after


@cocotb.test()
async def test_wide_region_type_change_at_take(dut):
    """The region changes type in the cycle after the syntax check takes the
    command, by the timing of the Wide commands section: the second cycle
    after the beat that ends the command's fetch. The region is disabled
    beforehand, so that the type write alone lands then. A wide INSERT that
    waits for its EXTENSION, made a narrow ACL region: both entries complete
    TABLE_INVALID. A narrow INSERT right behind a running FLUSH_REGION of
    another region, made ACL_WIDE: TABLE_INVALID, and the wide INSERT after
    it succeeds. Searches of the table in each state against the model."""
    bench = WideBench(dut, "test_wide_region_type_change_at_take", latency=6, seed=424,
                      budget=2_000_000)
    rng = bench.rng
    env = bench.env
    table = WIDE_REGION.region
    cfg = region_csr(table, RegionCsr.CFG)
    await bench.bring_up(list(REGIONS), global_fail_action=GLOBAL_FAIL_ACTION)
    await bench.enable_interrupts()
    wide_rules = wide_candidates(rng, 2, 760)
    narrow_rule = acl_rule(table, 770, 2, rng.getrandbits(ACL.key_width), 0x77000000, (1 << 64) - 1)
    wide_keys = [rule.probe_key for rule in wide_rules] + [rng.getrandbits(WIDE_KEY_WIDTH)]
    narrow_keys = [narrow_rule.probe_key, rng.getrandbits(ACL.key_width)]
    pool = type_pool(rng, wide_keys, narrow_keys)
    bench.model.set_key_pool([(table, key) for key in wide_keys + narrow_keys]
                             + [(entry.table, entry.key) for entry in pool if entry.table == ROUTE.region])
    routes = route_candidates(rng, 12, 780)
    await bench.run([rule.insert() for rule in routes], label="route rules")

    # Disable the wide region, timing the write's handshake from its start
    log = HandshakeLog(dut)
    _, lead = await placed_write(bench, log, cfg, region_cfg_word(False, True, WIDE_KEY_WIDTH, True),
                                 "wide INSERT: disable")

    # Post a wide INSERT and make the region narrow once it is taken
    label = "wide INSERT"
    entries = wide_rules[0].insert_entries()
    indices = bench.next_indices(2)
    submit_cycle = env.cycle
    fetches = len(log.last_beats)
    await env.submit(entries[:1])
    first = await change_at_take(bench, log, lead, fetches + 1, False, label)
    await type_phase(bench, "narrow ACL, empty", pool, 200, {(NARROW, "OK"), (FRAMING, "FRAMING")})
    prod = await env.csr_read(Csr.CPL_PROD)
    bench.expect(prod == env.cpl_cons, f"{label}: CPL_PROD {prod} moved before the EXTENSION was posted")
    await env.submit(entries[1:])
    completions = await env.collect(2)
    check_taken(bench, entries, indices, completions, submit_cycle, env.cycle, [True, None])
    reasons = [Reason(c.reason).name for c in completions]
    bench.expect(reasons == ["TABLE_INVALID"] * 2, f"{label}: taken as wide, then narrow: {reasons}")
    bench.log.info("%s: taken as wide, region narrow at execution: %s", label, reasons)

    # Disable the narrow region again
    label = "narrow INSERT behind FLUSH_REGION"
    _, lead = await placed_write(bench, log, cfg, region_cfg_word(False, True, ACL.key_width, False),
                                 f"{label}: disable")

    # Post a FLUSH_REGION and a narrow INSERT, and make the region wide once
    # the INSERT is taken, while the flush runs
    narrow_entry = narrow_rule.insert()
    wide_entries = wide_rules[1].insert_entries()
    descriptors = [Descriptor.flush(ROUTE.region), narrow_entry] + wide_entries
    indices = bench.next_indices(4)
    submit_cycle = env.cycle
    fetches = len(log.last_beats)
    await env.submit(descriptors[:2])
    second = await change_at_take(bench, log, lead, fetches + 2, True, label)
    prod = await env.csr_read(Csr.CPL_PROD)
    bench.expect(prod == env.cpl_cons, f"{label}: FLUSH_REGION completed before the region changed")
    log.stop()
    await env.submit(wide_entries)
    completions = await env.collect(4)
    check_taken(bench, descriptors, indices, completions, submit_cycle, env.cycle, [None, False, None, None])
    reasons = [Reason(c.reason).name for c in completions]
    bench.expect(reasons == ["OK", "TABLE_INVALID", "OK", "OK"],
                 f"{label}: taken as narrow, then wide: {reasons}")
    bench.log.info("%s: FLUSH_REGION, narrow INSERT taken as narrow with the region now wide, wide "
                   "INSERT: %s", label, reasons)
    await type_phase(bench, "ACL_WIDE with a rule", pool, 300, {(WIDE, "OK"), (FRAMING, "FRAMING")})
    bench.log.info("type writes came %d and %d cycles after the fetches ended", first, second)
    await bench.read_all()
    await bench.check_device()
    await bench.check_usage([spec.region for spec in REGIONS])
    bench.report()
    bench.finish()


# ----------------------------------------------------------------------------
# Unreadable shadow entries past the eight remembered


async def read_rule(bench, rule, label):
    """A wide READ of one rule; returns its reason and the ECC_SHADOW
    records and ECC_UNCORRECTABLE events it caused."""
    before = await bench.counters()
    completions = await bench.run_faulty(wide_read(rule.table, rule.handle), ecc_fault=True, label=label)
    await ClockCycles(bench.dut.clk, 40)
    deltas = bench.deltas(before, await bench.counters())
    await bench.pull_records()
    records = bench.take_records()
    others = [str(r) for r in records if r.code != FaultCode.ECC_SHADOW]
    bench.expect(not others, f"{label}: other fault records {others}")
    reasons = {Reason(c.reason).name for c in completions}
    bench.expect(len(reasons) == 1, f"{label}: the READ and its EXTENSION completed {reasons}")
    return reasons.pop(), [r for r in records if r.code == FaultCode.ECC_SHADOW], deltas[Counter.ECC_UNCORRECTABLE]


@cocotb.test()
async def test_wide_shadow_unreadable_limit(dut):
    """Ten wide rules with one shadow entry each (heads and tails in turn)
    made uncorrectable, read by wide READs with the scrub off. The first
    eight are reported by one ECC_SHADOW record at their first read only, the
    ninth and tenth by one record at every read while eight are remembered. A remembered entry
    written back clean and read frees a place, which the ninth takes at its
    next read. FLUSH_REGION recovers the region."""
    bench = WideBench(dut, "test_wide_shadow_unreadable_limit", latency=5, seed=423, budget=3_000_000)
    env = bench.env
    await bench.bring_up([ROUTE, WIDE_REGION], global_fail_action=GLOBAL_FAIL_ACTION)
    await bench.enable_interrupts()
    await bench.set_scrub(False)
    rules = wide_candidates(bench.rng, 12, 800)
    await bench.run(flat(rule.insert_entries() for rule in rules), label="wide rules")
    await bench.pull_records()
    bench.take_records()
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    start = await bench.counters()

    # Make one entry of each of ten rules unreadable
    bad = rules[:10]
    rows = {}
    for number, rule in enumerate(bad):
        rows[rule.handle] = bench.model.rule_by_handle(rule.handle).slot + number % 2
        await bench.ram_double(RamAccess.SHADOW, rows[rule.handle], every_word=False)

    def check(label, rule, reason, records, events, reported):
        row = rows.get(rule.handle)
        bench.expect(reason == ("ECC_ERROR" if row is not None and bench_row_bad[row] else "OK"),
                     f"{label}: READ completed {reason}")
        bench.expect(events >= (1 if reason == "ECC_ERROR" else 0) and (reason == "ECC_ERROR" or events == 0),
                     f"{label}: ECC_UNCORRECTABLE moved by {events}")
        # A wide READ reads its unreadable entry once, the tail only after a
        # readable head, so a reported entry gives exactly one record
        count = len(records)
        bench.expect(count == (1 if reported else 0),
                     f"{label}: {count} ECC_SHADOW records, expected {'one' if reported else 'none'}")
        bench.expect(all(r.region_valid and r.region == WIDE_REGION.region and r.slot == row and r.detail & 1
                         for r in records), f"{label}: records {[str(r) for r in records]}")
        bench.log.info("%s: %s, ECC_UNCORRECTABLE +%d, %d ECC_SHADOW records", label, reason, events, count)

    bench_row_bad = {row: True for row in rows.values()}

    # Read each once: eight remembered, the ninth and tenth reported anyway
    for number, rule in enumerate(bad):
        label = f"first READ of rule {number} (slot {rows[rule.handle]})"
        reason, records, events = await read_rule(bench, rule, label)
        check(label, rule, reason, records, events, reported=True)
        if number == 0:
            status = await env.region_status(WIDE_REGION.region)
            bench.expect(status & 1, f"REGION_STATUS 0x{status:x} not degraded after an unreadable entry")
            bench.model.set_region_flags(WIDE_REGION.region, degraded=True)

    # Read each again: only the two without a place are reported
    for number, rule in enumerate(bad):
        label = f"second READ of rule {number}"
        reason, records, events = await read_rule(bench, rule, label)
        check(label, rule, reason, records, events, reported=number >= 8)
    label = "READ of a rule with clean entries"
    reason, records, events = await read_rule(bench, rules[10], label)
    check(label, rules[10], reason, records, events, reported=False)

    # Free a place by making a remembered entry readable and reading it
    first = bad[0]
    await bench.ram_double(RamAccess.SHADOW, rows[first.handle], every_word=False)
    bench_row_bad[rows[first.handle]] = False
    reason, records, events = await read_rule(bench, first, "READ of rule 0 made readable")
    check("READ of rule 0 made readable", first, reason, records, events, reported=False)
    reason, records, events = await read_rule(bench, bad[8], "third READ of rule 8")
    check("third READ of rule 8", bad[8], reason, records, events, reported=True)
    reason, records, events = await read_rule(bench, bad[8], "fourth READ of rule 8")
    check("fourth READ of rule 8, now remembered", bad[8], reason, records, events, reported=False)
    reason, records, events = await read_rule(bench, bad[9], "third READ of rule 9")
    check("third READ of rule 9, no place left", bad[9], reason, records, events, reported=True)
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
    bench.expect(overflow == 0, f"{overflow} fault records dropped")

    # Recover the region with FLUSH_REGION
    await bench.run([Descriptor.flush(WIDE_REGION.region)], label="flush")
    status = await env.region_status(WIDE_REGION.region)
    bench.expect(status & 3 == 0, f"REGION_STATUS 0x{status:x} after the flush")
    await bench.run(flat(rule.insert_entries() for rule in rules[:4]), label="rules again")
    await bench.read_all()
    deltas = bench.deltas(start, await bench.counters())
    bench.log.info("ECC_UNCORRECTABLE +%d over the test", deltas[Counter.ECC_UNCORRECTABLE])
    await bench.check_device()
    bench.finish()
