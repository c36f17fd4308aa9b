# Atomic batches by table swap

import random

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    LOOKUP_EXTRA,
    TABLE_MAP_IDENTITY,
    TABLE_MAP_IDENTITY_WORD,
    Csr,
    Descriptor,
    Reason,
    RegionCsr,
    prefix_key_mask,
    region_csr,
)
from atc_model import AtcModel
from atc_ordering import OrderingChecker
from command_bench import CommandBench, RegionSpec, RuleSpec, exchange, swap
from env.records import PoolEntry
from env.swap_faults import classify

ROUTE_LIVE = RegionSpec(0, base=0, size=1200, key_width=32, default_action=0xD0000000,
                        fail_action=0xF0000000)
ACL_LIVE = RegionSpec(1, base=2400, size=256, key_width=104, acl=True, default_action=0xD0000001,
                      fail_action=0xF0000001)
ROUTE_SPARE = RegionSpec(2, base=1200, size=1200, key_width=32, default_action=0xD0000002,
                         fail_action=0xF0000002)
ACL_SPARE = RegionSpec(3, base=2656, size=256, key_width=104, acl=True, default_action=0xD0000003,
                       fail_action=0xF0000003)
REGIONS = (ROUTE_LIVE, ACL_LIVE, ROUTE_SPARE, ACL_SPARE)

# Clock period of the testbench, for rates in rules per second
CLOCK_NS = 15.625


def route_rules(table, first_handle, prefixes, action_base, rng, length=24):
    """One route rule per prefix (the top `length` bits of a 32-bit key), each
    with a probe key inside it."""
    rules = []
    for number, prefix in enumerate(prefixes):
        key, mask = prefix_key_mask(32, prefix, length)
        rule = RuleSpec(table, first_handle + number, key, mask, action_base + number, 0, length)
        rule.probe_key = key | (rng.getrandbits(32 - length) if length < 32 else 0)
        rules.append(rule)
    return rules


def acl_rules(table, first_handle, keys, action_base):
    """One ACL rule per 104-bit key, exact match, priorities in key order."""
    full = (1 << 104) - 1
    rules = []
    for number, key in enumerate(keys):
        rule = RuleSpec(table, first_handle + number, key & full, full, action_base + number,
                        number % 200)
        rule.probe_key = key & full
        rules.append(rule)
    return rules


def probes(rules, table=None):
    """Pool entries searching each rule's probe key, on its own table or `table`."""
    return [PoolEntry(rule.probe_key, rule.table if table is None else table) for rule in rules]


def check_swap_point(bench, batch, index, tables, label, completion_cycle):
    """Searches of `tables` that only the map before the SWAP at ring index
    `index` explains all come before those that only the map after it explains,
    both sides are seen, and every old result left before the completion was
    written. Returns (last old cycle, first new cycle)."""
    after = bench.swap_version(index)
    if after is None:
        bench.fail([f"{label}: the model holds no commit of the SWAP at ring index {index}"])
        return None, None
    old, new = classify(bench, batch, after - 1, after, tables)
    for table in tables:
        bench.expect(any(t == table for _, t in old) and any(t == table for _, t in new),
                     f"{label}: table {table} has no search on one side of the swap "
                     f"({sum(t == table for _, t in old)} old, {sum(t == table for _, t in new)} new)")
    if not old or not new:
        return None, None
    last_old, first_new = old[-1][0], new[0][0]
    bench.expect(last_old < first_new,
                 f"{label}: a search at {last_old} saw the old map after one at {first_new} saw the new")
    returned = last_old + bench.env.latency + LOOKUP_EXTRA
    bench.expect(completion_cycle >= returned,
                 f"{label}: SWAP completion written at {completion_cycle}, before the result of the "
                 f"old-map search issued at {last_old} returned at {returned}")
    bench.log.info("%s: last old-map search at %d, first new-map search at %d, completion written "
                   "at %d (%d cycles after the swap point)", label, last_old, first_new,
                   completion_cycle, completion_cycle - first_new)
    return last_old, first_new


def completion_cycle(bench, position):
    """Cycle of the completion write of one command of the last run."""
    _, end = bench.last_windows[position]
    return end - 2


async def bring_up(bench, pool, cmd_log2=6, cpl_log2=6):
    await bench.bring_up(list(REGIONS), pool=pool, cmd_log2=cmd_log2, cpl_log2=cpl_log2)
    await bench.check_table_map("after start-up")
    await bench.check_region_flags("after start-up")


async def run_one(bench, desc, pool, reason, label):
    cpls = await bench.run([desc], pool=pool, label=label)
    bench.expect(cpls[0].reason == reason, f"{label}: {cpls[0]}, expected {reason.name}")
    await bench.check_table_map(label)
    await bench.check_region_flags(label)
    return cpls[0]


def two_tables(rng, count=48):
    """Live and new versions of a route table and an ACL table: every new rule
    changes the answer of its key (new action, or a hit where the live table
    misses), and the live tables keep some rules the new ones drop."""
    prefixes = rng.sample(range(1 << 24), 2 * count)
    route_old = route_rules(ROUTE_LIVE.region, 100, prefixes[:count], 0xA0000000, rng)
    route_new = route_rules(ROUTE_SPARE.region, 400, prefixes[count // 2:count + count // 2],
                            0xB0000000, rng)
    for old, new in zip(route_old[count // 2:], route_new):
        new.probe_key = old.probe_key
    keys = [rng.getrandbits(104) for _ in range(2 * count)]
    acl_old = acl_rules(ACL_LIVE.region, 700, keys[:count], 0xA1000000)
    acl_new = acl_rules(ACL_SPARE.region, 900, keys[count // 2:count + count // 2], 0xB1000000)
    return route_old, route_new, acl_old, acl_new


# ----------------------------------------------------------------------------


@cocotb.test()
async def test_swap_batch_thousand_rules(dut):
    """A batch of 1,000 route rules built into the spare region under full-rate
    searches, then swapped in, with changed keys searched on every cycle across
    the swap and every search checked against the model."""
    bench = CommandBench(dut, "test_swap_batch_thousand_rules", latency=9, seed=801,
                         budget=6_000_000)
    rng = bench.rng
    prefixes = rng.sample(range(1 << 24), 1200)
    live = route_rules(ROUTE_LIVE.region, 100, prefixes[:300], 0xA0000000, rng)
    batch_rules = route_rules(ROUTE_SPARE.region, 1000, prefixes[100:1100], 0xB0000000, rng)
    # Prefixes of the live table kept in the batch are searched with the live probe
    for old, new in zip(live[100:], batch_rules):
        new.probe_key = old.probe_key

    # Every pool key changes its answer at the swap: table 0 moves from the
    # live rules to the batch, table 2 from the batch to the live rules
    changed_live = live[100:]
    pool = probes(changed_live, table=0) + probes(batch_rules[200:264], table=0)
    pool += probes(changed_live[:64], table=2)
    pool = list(dict.fromkeys(pool))
    await bring_up(bench, pool, cmd_log2=11, cpl_log2=11)
    await bench.run([rule.insert() for rule in live], pool=pool, label="live table")
    await bench.run([Descriptor.flush(ROUTE_SPARE.region)], pool=pool, label="flush the spare")

    # Batch and SWAP posted without waiting, the SWAP in its own CMD_PROD write
    reading = await bench.read_table_map()
    new_map = exchange(reading, (0, 2))
    # Two FENCEs behind the SWAP keep the searches going well past its swap point
    swap_position = len(batch_rules)
    entries = [rule.insert() for rule in batch_rules] + [swap(new_map, {0}, reading)]
    entries += [Descriptor.fence(), Descriptor.fence()]
    first_post = bench.env.cycle
    cpls = await bench.run(entries, pool=pool, label="1,000-rule batch and SWAP",
                           late={swap_position: 1})
    refused = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
    bench.expect(not refused, f"commands refused: {refused[:4]}")

    swap_index = cpls[swap_position].index
    swap_done = completion_cycle(bench, swap_position)
    build_done = completion_cycle(bench, len(batch_rules) - 1)
    build_cycles = build_done - first_post
    rate = len(batch_rules) / (build_cycles * CLOCK_NS * 1e-9)
    posted = bench.env.submitted.get(swap_index, first_post)
    bench.log.info("FIGURE batch build: %d rules in %d cycles, %.0f rules per second at %.0f MHz",
                   len(batch_rules), build_cycles, rate, 1e3 / CLOCK_NS)
    bench.log.info("FIGURE SWAP posted behind the batch: %d cycles from its post to its completion, "
                   "%d after the completion of the last INSERT", swap_done - posted,
                   swap_done - build_done)
    last_old, first_new = check_swap_point(bench, bench.last_batch, swap_index, (0, 2),
                                           "thousand-rule swap", swap_done)

    # Changed keys on every accepted cycle around the swap point
    if last_old is not None:
        cycles = {request.cycle for request, _ in bench.last_batch.pairs()}
        span = range(last_old - 64, first_new + 64)
        taken = sum(cycle in cycles for cycle in span)
        bench.log.info("searches of changed keys on %d of %d cycles around the swap point",
                       taken, len(span))
        bench.expect(taken * 16 >= len(span) * 15 - 16,
                     f"changed keys searched on only {taken} of {len(span)} cycles around the swap")
    await bench.check_table_map("after the swap")
    await bench.check_region_flags("after the swap")

    # Swap back on an idle ring, timed alone
    reading = await bench.read_table_map()
    posted = bench.env.cycle
    cpls = await bench.run([swap(exchange(reading, (0, 2)), {0}, reading)], pool=pool,
                           label="swap back alone")
    bench.expect(cpls[0].reason == Reason.OK, f"swap back: {cpls[0]}")
    bench.log.info("FIGURE SWAP alone: %d cycles from its post to its completion",
                   completion_cycle(bench, 0) - posted)
    check_swap_point(bench, bench.last_batch, cpls[0].index, (0, 2), "swap back",
                     completion_cycle(bench, 0))
    await bench.check_table_map("after the swap back")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_swap_route_and_acl_together(dut):
    """One SWAP replaces a route table and an ACL table at one point, with
    searches of both tables on every cycle, each checked against the model.
    Atomicity is per search: a search of either table after the swap point
    never sees an old table once a search has seen a new one."""
    bench = CommandBench(dut, "test_swap_route_and_acl_together", latency=12, seed=802)
    rng = bench.rng
    route_old, route_new, acl_old, acl_new = two_tables(rng)
    pool = probes(route_old + route_new, table=0) + probes(acl_old + acl_new, table=1)
    pool = list(dict.fromkeys(pool))
    await bring_up(bench, pool)
    await bench.run([rule.insert() for rule in route_old + acl_old], pool=pool, label="live tables")
    await bench.run([rule.insert() for rule in route_new + acl_new], pool=pool, label="new tables")
    await bench.check_region_flags("batches built")

    reading = await bench.read_table_map()
    new_map = exchange(reading, (0, 2), (1, 3))
    cpl = await run_one(bench, swap(new_map, {0, 1}, reading), pool, Reason.OK,
                        "route and ACL SWAP")
    check_swap_point(bench, bench.last_batch, cpl.index, (0, 1), "route and ACL SWAP",
                     completion_cycle(bench, 0))

    # Commands name regions: the old regions change under tables 2 and 3
    await bench.run([rule.delete() for rule in route_old[:8] + acl_old[:8]],
                    pool=pool + probes(route_old[:8], 2) + probes(acl_old[:8], 3),
                    label="delete from the old regions")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_swap_stale_map(dut):
    """Two SWAPs built from one reading of TABLE_MAP: the first commits, the
    second is refused with STALE_TABLE_MAP and changes neither the map nor any
    table, so it cannot undo the first."""
    bench = CommandBench(dut, "test_swap_stale_map", latency=6, seed=803)
    rng = bench.rng
    route_old, route_new, acl_old, acl_new = two_tables(rng, count=24)
    pool = probes(route_old + route_new, table=0) + probes(acl_old + acl_new, table=1)
    pool += probes(route_new, table=2) + probes(acl_new, table=3)
    pool = list(dict.fromkeys(pool))
    await bring_up(bench, pool)
    await bench.run([rule.insert() for rule in route_old + acl_old + route_new + acl_new],
                    pool=pool, label="tables")

    reading = await bench.read_table_map()
    first = swap(exchange(reading, (0, 2)), {0}, reading)
    second = swap(exchange(reading, (1, 3)), {1}, reading)
    cpls = await bench.run([first, second], pool=pool, label="two SWAPs from one reading")
    bench.expect([cpl.reason for cpl in cpls] == [Reason.OK, Reason.STALE_TABLE_MAP],
                 f"SWAPs from one reading: {[str(cpl) for cpl in cpls]}")
    table_map = await bench.check_table_map("after the stale SWAP")
    bench.expect(table_map == exchange(reading, (0, 2)),
                 f"TABLE_MAP {table_map}, expected the first SWAP's map")
    await bench.check_region_flags("after the stale SWAP")

    # The same stale SWAP once more, alone, then rebuilt from a new reading
    await run_one(bench, second, pool, Reason.STALE_TABLE_MAP, "stale SWAP alone")
    reading = await bench.read_table_map()
    await run_one(bench, swap(exchange(reading, (1, 3)), {1}, reading), pool, Reason.OK,
                  "SWAP from a new reading")
    await bench.search(pool, count=2000)
    bench.finish()


@cocotb.test()
async def test_swap_bad_map_and_reserved_bits(dut):
    """SWAPs with a new map that is not a permutation, and with each reserved
    field set, are refused and change nothing; the checks come in the
    specified order."""
    bench = CommandBench(dut, "test_swap_bad_map_and_reserved_bits", latency=4, seed=804)
    rng = bench.rng
    route_old, route_new, acl_old, acl_new = two_tables(rng, count=16)
    pool = probes(route_old + route_new, table=0) + probes(acl_old + acl_new, table=1)
    pool = list(dict.fromkeys(pool))
    await bring_up(bench, pool)
    await bench.run([rule.insert() for rule in route_old + acl_old + route_new + acl_new],
                    pool=pool, label="tables")

    identity = TABLE_MAP_IDENTITY
    good_map = exchange(identity, (0, 2), (1, 3))
    good = swap(good_map, {0, 1}, identity)
    cases = []
    for bad_map in ((0, 0, 2, 3, 4, 5, 6, 7), (0,) * 8, (1, 2, 3, 4, 5, 6, 7, 7),
                    (7, 6, 5, 4, 3, 2, 1, 1)):
        cases.append((f"new map {bad_map}", swap(bad_map, {0, 1}, identity),
                      Reason.BAD_TABLE_MAP))
    cases.append(("bad map and stale expected map", swap((0,) * 8, {0}, (1,) * 8),
                  Reason.BAD_TABLE_MAP))
    cases.append(("expected map not a permutation", swap(good_map, {0, 1}, (0,) * 8),
                  Reason.STALE_TABLE_MAP))
    reserved = {
        "table field": (0, 8), "table field bit 7": (0, 15), "handle": (0, 16),
        "handle bit 15": (0, 31), "priority": (0, 32), "priority bit 7": (0, 39),
        "word 0 bit 40": (0, 40), "word 0 bit 63": (0, 63), "word 1 bit 56": (1, 56),
        "word 1 bit 63": (1, 63),
    }
    for word in range(2, 8):
        name = "key" if word < 5 else "mask"
        for bit in (0, 37, 63):
            reserved[f"{name} word {word - 2 if word < 5 else word - 5} bit {bit}"] = (word, bit)
    for name, (word, bit) in reserved.items():
        cases.append((f"reserved {name}", good.copy().set_bit(word, bit), Reason.RESERVED_BITS))
    cases.append(("reserved bits and a bad map",
                  swap((0,) * 8, {0}, identity).set_bit(0, 20), Reason.RESERVED_BITS))
    cases.append(("reserved byte through the builder", swap(good_map, {0, 1}, identity, 0xA5),
                  Reason.RESERVED_BITS))

    cpls = await bench.run([desc for _, desc, _ in cases], pool=pool, label="refused SWAPs")
    for (name, _, reason), cpl in zip(cases, cpls):
        bench.expect(cpl.reason == reason, f"{name}: {cpl}, expected {reason.name}")
    await bench.check_table_map("after the refused SWAPs")
    flags = await bench.check_region_flags("after the refused SWAPs")
    bench.expect(flags == 0, f"refused SWAPs set batch-error flags 0x{flags:02x}")

    # The good SWAP still commits
    await run_one(bench, good, pool, Reason.OK, "good SWAP after the refused ones")
    await bench.search(pool, count=1500)
    bench.finish()


@cocotb.test()
async def test_swap_back_at_once(dut):
    """A SWAP and the SWAP that undoes it, posted together: the second passes
    although the old region's flag was set before, because a region that
    moves to another table has its flag cleared and has had no command since."""
    bench = CommandBench(dut, "test_swap_back_at_once", latency=12, seed=805)
    rng = bench.rng
    route_old, route_new, _, _ = two_tables(rng, count=32)
    pool = probes(route_old + route_new, table=0) + probes(route_old + route_new, table=2)
    pool = list(dict.fromkeys(pool))
    await bring_up(bench, pool)
    await bench.run([rule.insert() for rule in route_old + route_new], pool=pool, label="tables")

    # A rejected INSERT in the live region sets its flag
    await run_one(bench, route_old[0].insert(), pool, Reason.DUPLICATE_HANDLE,
                  "duplicate INSERT into the live region")
    bench.expect(bench.model.batch_error[ROUTE_LIVE.region], "model: live region flag not set")

    reading = await bench.read_table_map()
    out = exchange(reading, (0, 2))
    back = exchange(out, (0, 2))
    cpls = await bench.run([swap(out, {0}, reading), swap(back, {0}, out)], pool=pool,
                           label="swap and swap back")
    bench.expect([cpl.reason for cpl in cpls] == [Reason.OK, Reason.OK],
                 f"swap and swap back: {[str(cpl) for cpl in cpls]}")
    await bench.check_table_map("after the swap back")
    await bench.check_region_flags("after the swap back")

    # A SWAP that commits table 2 only, whose region keeps its flag, is refused
    reading = await bench.read_table_map()
    await run_one(bench, route_old[1].insert(), pool, Reason.DUPLICATE_HANDLE, "flag region 0")
    await run_one(bench, swap(exchange(reading, (0, 2)), {2}, reading), pool, Reason.BATCH_FAILED,
                  "flagged region into a committed table")
    await run_one(bench, swap(exchange(reading, (0, 2)), {0}, reading), pool, Reason.OK,
                  "flagged region out of the way")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_swap_equal_map(dut):
    """A SWAP whose new map equals the current one completes OK and changes
    nothing: the map, the tables and every batch-error flag stay as they were."""
    bench = CommandBench(dut, "test_swap_equal_map", latency=7, seed=806)
    rng = bench.rng
    route_old, route_new, acl_old, acl_new = two_tables(rng, count=16)
    pool = probes(route_old + route_new, table=0) + probes(acl_old + acl_new, table=1)
    pool += probes(route_new, table=2)
    pool = list(dict.fromkeys(pool))
    await bring_up(bench, pool)
    await bench.run([rule.insert() for rule in route_old + acl_old + route_new + acl_new],
                    pool=pool, label="tables")
    await run_one(bench, Descriptor.modify(ROUTE_SPARE.region, 4095, 1), pool,
                  Reason.UNKNOWN_HANDLE, "flag the spare route region")

    for label in ("identity", "exchanged"):
        reading = await bench.read_table_map()
        flags = await bench.check_region_flags(f"{label}: before")
        versions = len(bench.model.versions)
        await run_one(bench, swap(reading, {0, 1}, reading), pool, Reason.OK,
                      f"{label}: equal map")
        after = await bench.check_region_flags(f"{label}: after")
        bench.expect(after == flags, f"{label}: flags 0x{flags:02x} became 0x{after:02x}")
        bench.expect(len(bench.model.versions) == versions, f"{label}: model changed the table")

        # The same map with the flagged region's table in the commit set
        flagged = bench.model.table_map.index(ROUTE_SPARE.region)
        await run_one(bench, swap(reading, {flagged}, reading), pool, Reason.BATCH_FAILED,
                      f"{label}: equal map committing the flagged region")
        if label == "identity":
            await run_one(bench, swap(exchange(reading, (1, 3)), {1}, reading), pool, Reason.OK,
                          "exchange the ACL tables")
    bench.finish()


@cocotb.test()
async def test_swap_reset_mid_batch(dut):
    """A reset under search traffic in the middle of a batch, after a SWAP has
    committed and a batch-error flag is set: afterwards TABLE_MAP reads the
    identity and every flag is clear, before and after start-up."""
    bench = CommandBench(dut, "test_swap_reset_mid_batch", latency=10, seed=807)
    env = bench.env
    rng = bench.rng
    route_old, route_new, acl_old, _ = two_tables(rng, count=24)
    stable = probes(route_new, table=0) + probes(acl_old, table=1)
    pool = list(dict.fromkeys(stable + probes(route_old, table=2)))
    await bring_up(bench, pool, cmd_log2=8, cpl_log2=8)
    await bench.run([rule.insert() for rule in route_old + route_new + acl_old], pool=pool,
                    label="tables")
    reading = await bench.read_table_map()
    await run_one(bench, swap(exchange(reading, (0, 2)), {0}, reading), pool, Reason.OK,
                  "swap the route tables")
    await run_one(bench, Descriptor.flush(ROUTE_LIVE.region), pool, Reason.OK,
                  "flush the old route region")

    # A batch into the old region, with one rejected INSERT near its start
    prefixes = rng.sample(range(1 << 24), 200)
    batch_rules = route_rules(ROUTE_LIVE.region, 2000, prefixes, 0xC0000000, rng)
    entries = [batch_rules[0].insert(), batch_rules[0].insert()]
    entries += [rule.insert() for rule in batch_rules[1:]]
    await bench.start_searches(stable)
    indices = bench.next_indices(len(entries))
    submit_cycle = env.cycle
    await env.submit(entries)
    done = 0
    while done < 40:
        done = (await env.csr_read(Csr.CPL_PROD) - env.cpl_cons) % (2 * env.cpl_size)
        await ClockCycles(dut.clk, 16)
    bench.expect(done < len(entries), f"the whole batch of {len(entries)} completed before the reset")
    cpls = await env.collect(done)
    bench.check_completions(entries[:done], indices[:done], cpls, submit_cycle, env.cycle)
    await bench.check_region_flags("mid-batch")
    bench.expect(bench.model.batch_error[ROUTE_LIVE.region],
                 "model: the rejected INSERT did not flag its region")

    # Reset with searches running, then the registers before and after start-up
    old_model, old_checker = bench.model, bench.checker
    reset_at = env.cycle
    await env.reset(cycles=rng.randint(1, 6), keep_logs=True)
    bench.read_log.clear()
    bench.write_log.clear()
    bench.model = AtcModel()
    bench.model.set_key_pool([(entry.table, entry.key) for entry in stable])
    bench.checker = OrderingChecker(bench.model)
    bench.reset_pairing()
    word = await env.table_map_word()
    bench.expect(word == TABLE_MAP_IDENTITY_WORD, f"TABLE_MAP 0x{word:08x} right after reset")
    flags = await env.batch_error_flags()
    bench.expect(flags == 0, f"batch-error flags 0x{flags:02x} right after reset")
    await bench.start()
    await ClockCycles(dut.clk, 200)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    reset_cycle = batch.resets[0] if batch.resets else reset_at
    bench.expect(len(batch.resets) == 1, f"resets seen by the testbench {batch.resets}")
    late = [request for request in batch.lost if request.cycle < reset_cycle - env.latency - 8]
    bench.expect(not late, f"{len(late)} searches taken well before the reset got no result")
    bench.expect(not batch.orphans, f"{len(batch.orphans)} results without a request")
    before = after = 0
    for request, result in batch.pairs():
        entry = request.entry
        checker = old_checker if result.cycle < reset_cycle else bench.checker
        checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                           result.status, result.slot)
        before += result.cycle < reset_cycle
        after += result.cycle > reset_cycle
    bench.fail(old_checker.check())
    bench.fail(bench.checker.check())
    bench.log.info("reset at %d: %d searches checked before it, %d after, %d lost in flight",
                   reset_cycle, before, after, len(batch.lost))
    await bench.check_table_map("after reset and start-up")
    await bench.check_region_flags("after reset and start-up")

    # Rebuild: table 0 searches region 0 again
    for spec in REGIONS:
        await bench.configure(spec)
    await bench.setup_rings()
    await bench.run([rule.insert() for rule in route_new[:16] + acl_old[:16]], pool=stable,
                    label="rebuild after reset")
    await bench.check_table_map("after the rebuild")
    await bench.check_region_flags("after the rebuild")
    await bench.search(stable, count=1000)
    bench.finish()


@cocotb.test()
async def test_swap_first_after_reset(dut):
    """A SWAP as the very first command after reset and start-up, on empty
    regions, then rules inserted by region and searched through the new map."""
    bench = CommandBench(dut, "test_swap_first_after_reset", latency=3, seed=808)
    rng = bench.rng
    route_old, route_new, acl_old, acl_new = two_tables(rng, count=16)
    pool = probes(route_old + route_new, table=0) + probes(acl_old + acl_new, table=1)
    pool += probes(route_old, table=2) + probes(acl_old, table=3)
    pool = list(dict.fromkeys(pool))
    await bring_up(bench, pool)

    new_map = exchange(TABLE_MAP_IDENTITY, (0, 2), (1, 3), (4, 7))
    cpl = await run_one(bench, swap(new_map, {0, 1, 2, 3}, TABLE_MAP_IDENTITY), pool, Reason.OK,
                        "first command: SWAP")
    bench.expect(cpl.index == 0, f"first SWAP completed at ring index {cpl.index}")

    # Rules go to the regions the descriptors name, and lookups follow the map
    await bench.run([rule.insert() for rule in route_old + acl_old + route_new + acl_new],
                    pool=pool, label="rules after the SWAP")
    await bench.search(pool, count=1500)
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_swap_table_map_register(dut):
    """TABLE_MAP reads the identity after reset, ignores writes with OKAY and
    reads 0 in bits 31:24; REGION_STATUS bit 3 follows the batch-error flag
    and ignores writes."""
    bench = CommandBench(dut, "test_swap_table_map_register", latency=5, seed=809)
    env = bench.env
    rng = random.Random(809)
    pool = [PoolEntry(rng.getrandbits(32), table) for table in range(4)]
    await bench.bring_up([], pool=pool, start=False)
    word = await env.table_map_word()
    bench.expect(word == TABLE_MAP_IDENTITY_WORD, f"TABLE_MAP 0x{word:08x} after reset")
    await bench.start()
    for spec in REGIONS:
        await bench.configure(spec)
    await bench.setup_rings()
    await bench.check_table_map("after start-up")

    # Writes are ignored with OKAY
    for value in (0, 0xFFFFFFFF, 0x00FAC689, 0x0005C688, rng.getrandbits(32)):
        resp = await env.csr_write_resp(Csr.TABLE_MAP, value)
        bench.expect(resp == 0, f"TABLE_MAP write 0x{value:08x}: response {resp}")
        await bench.check_table_map(f"after writing 0x{value:08x}")

    # A committed map reads back, bits 31:24 zero
    for pairs in (((0, 2), (1, 3)), ((5, 7), (4, 6)), ((0, 2),)):
        reading = await bench.read_table_map()
        await run_one(bench, swap(exchange(reading, *pairs), 0, reading), pool, Reason.OK,
                      f"SWAP exchanging {pairs}")
        word = await env.table_map_word()
        bench.expect(word >> 24 == 0, f"TABLE_MAP 0x{word:08x} has bits 31:24 set")
        resp = await env.csr_write_resp(Csr.TABLE_MAP, TABLE_MAP_IDENTITY_WORD)
        bench.expect(resp == 0, f"TABLE_MAP write: response {resp}")
        await bench.check_table_map("after a write of the identity")

    # REGION_STATUS bit 3: set by a refused command, cleared by FLUSH_REGION,
    # and by a SWAP that moves the region; writes leave it alone
    region = ROUTE_SPARE.region
    await run_one(bench, Descriptor.delete(region, 77), pool, Reason.UNKNOWN_HANDLE,
                  "refused DELETE")
    for value in (0, 0xFFFFFFFF, 0x8):
        await bench.csr_write(region_csr(region, RegionCsr.STATUS), value)
        await bench.check_region_flags(f"after writing 0x{value:x} to REGION_STATUS")
    await run_one(bench, Descriptor.flush(region), pool, Reason.OK, "FLUSH_REGION")
    await bench.csr_write(region_csr(region, RegionCsr.STATUS), 0x8)
    await bench.check_region_flags("after writing 0x8 to a clear REGION_STATUS")
    await run_one(bench, Descriptor.build(0x3F, region, 1), pool, Reason.UNKNOWN_OPCODE,
                  "unknown opcode naming the region")
    reading = await bench.read_table_map()
    table = reading.index(region)
    other = (table + 4) % 8
    await run_one(bench, swap(exchange(reading, (table, other)), 0, reading), pool, Reason.OK,
                  "SWAP moving the flagged region")
    bench.expect(not bench.model.batch_error[region], "model: moved region still flagged")
    bench.finish()

