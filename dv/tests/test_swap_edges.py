# Table swap edge cases

from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    DEVICE_LATENCY_MAX,
    LOOKUP_EXTRA,
    RESP_OKAY,
    RESP_SLVERR,
    Descriptor,
    Reason,
    RegionCsr,
    Status,
    region_csr,
)
from command_bench import (
    CommandBench,
    RegionSpec,
    chain,
    chain_rule,
    delete_lowest,
    exchange,
    expect_plan,
    insert_all,
    search_coverage,
    swap,
)
from env.records import PoolEntry, TcamOp, region_cfg_value
from env.swap_faults import (
    LIVE_WIDE,
    SPARE_ACL,
    SPARE_ROUTE,
    SPARE_WIDE,
    SwapBench,
    classify,
    acl_version,
    random_acl_fields,
    random_prefixes,
    random_wide_fields,
    route_version,
    wide_version,
)

# Cycles from a SWAP's swap point to the earliest hand-over of its completion
COMPLETION_HOLD = DEVICE_LATENCY_MAX + 6

# Latest swap point after the SWAP enters the execute stage
COMMIT_BUDGET = 8


def region(number, base, size, key_width=32, acl=False):
    return RegionSpec(number, base=base, size=size, key_width=key_width, acl=acl,
                      default_action=0xD0000000 | number, fail_action=0xF0000000 | number)


def probes(rules, table):
    return [PoolEntry(rule.probe_key, table) for rule in rules]


def split_by_map(bench, batch, index, tables):
    """Issue cycles of the searches of `tables` that only the map before the
    SWAP at ring index `index` explains, and of those only the map after it
    explains."""
    after = bench.swap_version(index)
    if after is None:
        bench.fail([f"the model holds no commit of the SWAP at ring index {index}"])
        return [], []
    return classify(bench, batch, after - 1, after, tables)


def swap_point(bench, batch, index, tables, label, completion_cycle):
    """Bounds (last old-map search, first new-map search) of a SWAP's swap
    point, with both maps seen on every table and every old-map result
    returned before the completion was written."""
    old, new = split_by_map(bench, batch, index, tables)
    for table in tables:
        bench.expect(any(t == table for _, t in old) and any(t == table for _, t in new),
                     f"{label}: table {table} has searches on only one side of the swap "
                     f"({sum(t == table for _, t in old)} old, {sum(t == table for _, t in new)} new)")
    if not old or not new:
        raise AssertionError(f"{label}: no swap point seen ({len(old)} old, {len(new)} new)")
    last_old, first_new = old[-1][0], new[0][0]
    bench.expect(last_old < first_new,
                 f"{label}: a search at {last_old} saw the old map after one at {first_new} saw the new")
    returned = last_old + bench.env.latency + LOOKUP_EXTRA
    bench.expect(completion_cycle >= returned,
                 f"{label}: SWAP completion written at {completion_cycle}, before the old-map result "
                 f"of the search issued at {last_old} returned at {returned}")
    bench.log.info("%s: last old-map search at %d, first new-map search at %d, completion written at %d",
                   label, last_old, first_new, completion_cycle)
    return last_old, first_new


def completion_write(bench, index, since):
    """Cycle of the completion write of ring index `index` seen at or after `since`, or None."""
    address = bench.env.cpl_entry_address(index)
    for cycle, written in bench.write_log:
        if written == address and cycle >= since:
            return cycle
    return None


def written_at(bench, position):
    """Cycle of the completion write of one command of the last run."""
    return bench.last_windows[position][1] - 2


def check_reasons(bench, label, completions, reasons):
    seen = [Reason(cpl.reason).name for cpl in completions]
    want = [reason.name for reason in reasons]
    bench.expect(seen == want, f"{label}: completions {seen}, the case was built for {want}")


# ----------------------------------------------------------------------------
# Batch-error flag of a wide command


@cocotb.test()
async def test_wide_command_counts_once(dut):
    """A wide INSERT whose EXTENSION names another region sets the flag of its
    command's region only, a refused wide READ sets none, and a lone
    EXTENSION sets the flag of the region it names. REGION_STATUS bit 3 is
    read after every step, and SWAPs committing each table show that every
    flag refuses or passes as the model says."""
    bench = SwapBench(dut, "test_wide_command_counts_once", latency=8, seed=901, budget=2_000_000)
    rng = bench.rng
    pool = [PoolEntry(rng.getrandbits(32), table) for table in (0, 3, 6) for _ in range(3)]
    pool += [PoolEntry(rng.getrandbits(104), table) for table in (1, 5) for _ in range(3)]
    await bench.bring_up_all([])
    bench.use_pool(pool)
    await bench.check_state("after start-up")

    command_region = LIVE_WIDE.region
    other_region = SPARE_ACL.region
    wide_region = SPARE_WIDE.region
    lone_region = SPARE_ROUTE.region
    fields = random_wide_fields(rng, 2)
    first = wide_version(rng, command_region, 40, 0xA2000000, fields[:1])[0]
    second = wide_version(rng, wide_region, 42, 0xA4000000, fields[1:])[0]
    first_command, first_extension = first.insert()
    second_command, second_extension = second.insert()

    steps = [
        ("refused wide READ", Descriptor.wide_read(wide_region, 41),
         [Reason.UNKNOWN_HANDLE] * 2),
        (f"wide INSERT into region {command_region}, EXTENSION naming region {other_region}",
         [first_command, Descriptor.extension(other_region, first.handle, first_extension.key,
                                              first_extension.mask)],
         [Reason.EXTENSION_MISMATCH] * 2),
        (f"wide INSERT into region {wide_region}, EXTENSION with another handle",
         [second_command, Descriptor.extension(wide_region, second.handle + 1, second_extension.key,
                                               second_extension.mask)],
         [Reason.EXTENSION_MISMATCH] * 2),
        (f"lone EXTENSION naming region {lone_region}", [Descriptor.extension(lone_region, 44)],
         [Reason.ORPHAN_EXTENSION]),
        ("lone EXTENSION naming table 9", [Descriptor.extension(9, 45)], [Reason.ORPHAN_EXTENSION]),
    ]
    for label, entries, reasons in steps:
        before = list(bench.model.batch_error)
        completions = await bench.run(entries, pool=pool, label=label)
        check_reasons(bench, label, completions, reasons)
        await bench.check_state(label)
        changed = [number for number in range(8) if bench.model.batch_error[number] != before[number]]
        bench.log.info("%s: flags set in regions %s", label, changed)

    # The cases were built for these flags
    flagged = [number for number in range(8) if bench.model.batch_error[number]]
    bench.expect(flagged == sorted([command_region, wide_region, lone_region]),
                 f"model flags {flagged}: the steps did not flag the regions they were built for")

    # An equal-map SWAP committing each enabled region's table
    for number in range(7):
        table = bench.model.table_map.index(number)
        want = Reason.BATCH_FAILED if bench.model.batch_causes(bench.model.table_map, 1 << table) \
            else Reason.OK
        label = f"equal-map SWAP committing table {table} (region {number})"
        completions = await bench.run([bench.swap_desc(commit={table})], pool=pool, label=label)
        bench.expect_reason(label, completions[0], want)
        await bench.check_state(label)

    # Exchanges: a flagged new region refuses, a clean one commits and clears both
    cases = [
        ((0, lone_region), {0}, Reason.BATCH_FAILED),
        ((command_region, wide_region), {wide_region}, Reason.BATCH_FAILED),
        ((0, lone_region), {lone_region}, Reason.OK),
        ((1, other_region), {1}, Reason.OK),
    ]
    for pair, commit, want in cases:
        label = f"exchange of tables {pair} committing {sorted(commit)}"
        completions = await bench.run([bench.swap_desc(pairs=[pair], commit=commit)], pool=pool,
                                      label=label)
        bench.expect_reason(label, completions[0], want)
        await bench.check_state(label)
    bench.expect(not bench.model.batch_error[lone_region] and not bench.model.batch_error[0],
                 "model: the committed exchange did not clear the moved regions' flags")
    bench.finish()


# ----------------------------------------------------------------------------
# Region disable while a SWAP executes

ROUTE_LIVE = region(0, base=0, size=512)
ROUTE_SPARE = region(2, base=512, size=512)
EMPTY_ROUTE = region(5, base=1024, size=64)

# Cycles between disable writes, and writes made once the SWAP has surely left
DISABLE_GAP = 2
TAIL_WRITES = 4

# Cycles after the SWAP's completion write from which a disable must pass again.
# The specification has the SWAP leave the execute stage after its completion,
# without a bound, so the writes before this are judged either way.
LEAVE_MARGIN = 16


@dataclass
class DisableWrite:
    start: int
    end: int
    resp: int


async def disable_repeatedly(bench, spec, done, writes):
    """Disable the region every few cycles, enabling it again after each
    accepted write, until TAIL_WRITES writes have started LEAVE_MARGIN cycles
    or more after the cycle that done() returns (None until then)."""
    env = bench.env
    address = region_csr(spec.region, RegionCsr.CFG)
    off = region_cfg_value(False, spec.acl, spec.key_width)
    on = region_cfg_value(True, spec.acl, spec.key_width)
    while True:
        finished = done()
        if finished is not None:
            late = [write for write in writes if write.start >= finished + LEAVE_MARGIN]
            if len(late) >= TAIL_WRITES:
                return
        start = env.cycle
        resp = await env.csr_write_resp(address, off)
        writes.append(DisableWrite(start, env.cycle, resp))
        if resp == RESP_OKAY:
            again = await env.csr_write_resp(address, on)
            bench.expect(again == RESP_OKAY, f"enable of region {spec.region} after an accepted "
                         f"disable at {start}: response {again}")
        else:
            value = await env.csr_read(address)
            bench.expect(value == on, f"REGION_CFG of region {spec.region} 0x{value:x} after the "
                         f"refused disable at {start}, expected 0x{on:x}")
        await ClockCycles(bench.dut.clk, DISABLE_GAP)


@cocotb.test()
async def test_disable_refused_during_swap(dut):
    """While a SWAP holds the execute stage, a disable of an empty enabled
    region that is not part of the SWAP answers SLVERR and leaves the region
    enabled; before and after it the same write passes. The SWAP is posted
    behind a batch of INSERTs into the spare region, and the disables run from
    the post until after the SWAP's completion.

    A write is judged by its own span, from the cycle the write is started to
    its response, against bounds of the SWAP's time in the execute stage that
    the test can see. The swap point lies after the last search answered from
    the old map and no later than the first answered from the new one. The
    SWAP entered at most COMMIT_BUDGET cycles before the swap point and no
    later than it, and it stays at least COMPLETION_HOLD cycles after it. So a
    write whose span starts after the first new-map search and ends within
    COMPLETION_HOLD - 1 cycles of the last old-map search fell inside and must
    be refused. A write that ends COMMIT_BUDGET cycles before the last old-map
    search, or starts LEAVE_MARGIN cycles after the completion write, fell
    outside and must pass. Other writes may get either answer."""
    bench = CommandBench(dut, "test_disable_refused_during_swap", latency=12, seed=902,
                         budget=3_000_000)
    env = bench.env
    rng = bench.rng
    prefixes = random_prefixes(rng, 64)
    live = route_version(rng, ROUTE_LIVE.region, 100, 0xA0000000, prefixes[:32])
    spare = route_version(rng, ROUTE_SPARE.region, 300, 0xB0000000, prefixes)
    pool = list(dict.fromkeys(probes(live, 0) + probes(live, 2) + probes(spare[32:40], 0)))
    await bench.bring_up([ROUTE_LIVE, ROUTE_SPARE, EMPTY_ROUTE], pool=pool, cmd_log2=7, cpl_log2=7)
    await insert_all(bench, live, pool, "live table", batch=32)

    # Batch, SWAP and disables, with searches of both tables at full rate
    reading = await bench.read_table_map()
    entries = [rule.insert() for rule in spare]
    entries.append(swap(exchange(reading, (0, 2)), {0}, reading))
    await bench.start_searches(pool)
    indices = bench.next_indices(len(entries))
    swap_index = indices[-1]
    submit_cycle = env.cycle
    collector = cocotb.start_soon(env.collect(len(entries)))
    await env.submit(entries)
    writes = []
    await disable_repeatedly(bench, EMPTY_ROUTE,
                             lambda: completion_write(bench, swap_index, submit_cycle),
                             writes)
    completions = await collector
    collect_cycle = env.cycle
    await bench.stop_searches()
    bench.check_completions(entries, indices, completions, submit_cycle, collect_cycle)
    bench.fail(bench.checker.check())
    check_reasons(bench, "batch and SWAP", completions, [Reason.OK] * len(entries))

    # Bounds of the SWAP's time in the execute stage
    written = completion_write(bench, swap_index, submit_cycle)
    last_old, first_new = swap_point(bench, bench.last_batch, swap_index, (0, 2), "SWAP", written)
    inside = (first_new + 1, last_old + COMPLETION_HOLD)
    before = last_old + 1 - COMMIT_BUDGET
    after = written + LEAVE_MARGIN
    bench.log.info("SWAP: refusal certain for writes within [%d, %d], passing for writes ending by "
                   "%d or starting from %d; completion written at %d", *inside, before, after, written)

    # Judge each write; the model gives the answer outside the SWAP
    model_answers = bench.model.csr_write_responses(region_csr(EMPTY_ROUTE.region, RegionCsr.CFG),
                                                    region_cfg_value(False, False, EMPTY_ROUTE.key_width))
    tally = {"inside": 0, "outside": 0, "either": 0}
    refused = accepted = 0
    for write in writes:
        if inside[0] <= write.start and write.end <= inside[1]:
            kind, allowed = "inside", {RESP_SLVERR}
        elif write.end <= before or write.start >= after:
            kind, allowed = "outside", model_answers
        else:
            kind, allowed = "either", model_answers | {RESP_SLVERR}
        tally[kind] += 1
        refused += write.resp == RESP_SLVERR
        accepted += write.resp == RESP_OKAY
        bench.expect(write.resp in allowed,
                     f"disable written from {write.start} to {write.end} ({kind} the SWAP): response "
                     f"{write.resp}, expected one of {sorted(allowed)}")
        if kind != "outside" or write.resp != RESP_OKAY:
            bench.log.info("disable from %d to %d, %s the SWAP: response %d", write.start, write.end,
                           kind, write.resp)
    bench.log.info("%d disables: %d refused, %d accepted; %s", len(writes), refused, accepted, tally)
    bench.expect(refused >= 1 and accepted >= 1,
                 f"{refused} refused and {accepted} accepted disables, the case needs both")
    bench.expect(tally["inside"] >= 1 and tally["outside"] >= 1,
                 f"writes inside and outside the SWAP's known window: {tally}, the case needs both")

    # The region ends enabled and empty, and the swapped tables answer
    value = await env.csr_read(region_csr(EMPTY_ROUTE.region, RegionCsr.CFG))
    bench.expect(value & 1, f"region {EMPTY_ROUTE.region} REGION_CFG 0x{value:x} at the end")
    await bench.check_table_map("after the SWAP")
    await bench.check_region_flags("after the SWAP")
    await bench.search(pool, count=1000)
    bench.finish()


# ----------------------------------------------------------------------------
# SWAP right behind an INSERT with moves

CHAIN_ADDRESS = 0x5A3C9E71
CHAIN_LENGTHS = (4, 8, 12, 16, 20, 24, 28, 32)
CHAIN_REGION = region(0, base=0, size=len(CHAIN_LENGTHS) + 1)
CHAIN_SPARE = region(2, base=64, size=64)


def chain_version(table, first_handle, action_base):
    """/4 to /32 of one address, a sibling /32 and /0, each with a probe that
    hits it and no longer prefix."""
    rules = chain(table, 32, CHAIN_ADDRESS, CHAIN_LENGTHS, first_handle, action_base)
    sibling = chain_rule(table, first_handle + 20, CHAIN_ADDRESS ^ 1, 32, 32, action_base + 0x20)
    top = chain_rule(table, first_handle + 30, CHAIN_ADDRESS, 0, 32, action_base + 0x30)
    return rules, sibling, top


@cocotb.test()
async def test_swap_waits_for_previous_only(dut):
    """A SWAP posted in one ring write right behind an INSERT of /0 that moves
    the whole chain below it down one slot: the SWAP completes right after
    the INSERT in ring order, and its swap point comes after the response of
    the INSERT's last device write. Every prefix of the chain is searched on
    both tables at full rate across both commands and each search is checked
    against the model."""
    bench = CommandBench(dut, "test_swap_waits_for_previous_only", latency=10, seed=903)
    env = bench.env
    rules, sibling, top = chain_version(CHAIN_REGION.region, 1000, 0x41000000)
    spare_rules, spare_sibling, spare_top = chain_version(CHAIN_SPARE.region, 2000, 0x42000000)
    pool = [PoolEntry(rule.probe_key, table) for rule in rules + [sibling, top] for table in (0, 2)]
    pool.append(PoolEntry(CHAIN_ADDRESS ^ 0x0F000000, 0))
    await bench.bring_up([CHAIN_REGION, CHAIN_SPARE], pool=pool)

    # Fill the chain region, open its bottom slot, and build the spare version
    await insert_all(bench, rules + [sibling], pool, "chain")
    await delete_lowest(bench, [rules[-1], sibling], pool, "open the bottom slot")
    await insert_all(bench, spare_rules + [spare_sibling, spare_top], pool, "spare version")
    plan = expect_plan(bench, top.insert(), "down", len(CHAIN_LENGTHS), "insert /0")

    # INSERT and SWAP in one ring write
    reading = await bench.read_table_map()
    bench.enable_op_checks()
    completions = await bench.run([top.insert(), swap(exchange(reading, (0, 2)), {0}, reading)],
                                  pool=pool, label="INSERT /0 and SWAP")
    check_reasons(bench, "INSERT /0 and SWAP", completions, [Reason.OK, Reason.OK])
    insert, swapped = completions
    bench.expect(insert.moves == len(plan.moves),
                 f"INSERT /0: {insert.moves} moves, the plan has {len(plan.moves)}")
    bench.expect(swapped.index == (insert.index + 1) % (2 * env.cmd_size),
                 f"SWAP completion index {swapped.index} after INSERT {insert.index}")
    insert_written, swap_written = written_at(bench, 0), written_at(bench, 1)
    bench.expect(insert_written < swap_written,
                 f"SWAP completion written at {swap_written}, INSERT completion at {insert_written}")

    # The swap point follows the response of the INSERT's last write
    ops = bench.last_ops
    if not ops:
        raise AssertionError("no device op of the INSERT was logged")
    last = ops[-1]
    bench.expect(last.op == TcamOp.WRITE_MASK_VALID and last.index == insert.slot,
                 f"last device op {last.op.name} {last.index}, expected WRITE_MASK_VALID {insert.slot}")
    response = last.cycle + env.latency
    last_old, first_new = swap_point(bench, bench.last_batch, swapped.index, (0, 2),
                                     "SWAP behind the INSERT", swap_written)
    bench.expect(first_new >= response,
                 f"a search issued at {first_new} saw the new map, before the response of the "
                 f"INSERT's last write at {response}")
    bench.log.info("INSERT: %d ops from %d to %d, last response at %d; swap point within (%d, %d]; "
                   "completions written at %d and %d", len(ops), ops[0].cycle, last.cycle, response,
                   last_old, first_new, insert_written, swap_written)
    share, span = search_coverage(bench, bench.last_batch, ops, set(pool))
    bench.log.info("searches in %.3f of the %d cycles of the moves", share, span)
    bench.expect(share >= 15 / 16 - 0.02, f"searches in only {share:.3f} of the move cycles")

    await bench.check_table_map("after the SWAP")
    await bench.search(pool, count=800)
    await bench.check_device()
    bench.finish()


# ----------------------------------------------------------------------------
# SWAPs that change a table's type or enable under traffic

TYPE_ROUTE_LIVE = region(0, base=0, size=256)
TYPE_ACL_LIVE = region(1, base=256, size=128, key_width=104, acl=True)
TYPE_ROUTE_SPARE = region(2, base=512, size=256)
TYPE_ACL_SPARE = region(3, base=768, size=128, key_width=104, acl=True)
TYPE_OFF = region(7, base=1024, size=64)

# Cycles of searches before a SWAP is posted and after its completion
LEAD_CYCLES = 150


async def swap_under_traffic(bench, pool, desc, want, label, tables):
    """One SWAP with searches of every table at full rate around it; returns
    the swap point bounds over `tables` when it commits, else None."""
    await bench.start_searches(pool)
    await ClockCycles(bench.dut.clk, LEAD_CYCLES)
    completions = await bench.run([desc], label=label)
    await ClockCycles(bench.dut.clk, LEAD_CYCLES)
    batch = await bench.stop_searches()
    bench.fail(bench.checker.check())
    check_reasons(bench, label, completions, [want])
    await bench.check_table_map(label)
    await bench.check_region_flags(label)
    if want != Reason.OK:
        return None
    bounds = swap_point(bench, batch, completions[0].index, tables, label, written_at(bench, 0))
    last_old, first_new = bounds
    taken = {request.cycle for request, _ in batch.pairs()}
    span = range(last_old - 32, first_new + 32)
    share = sum(cycle in taken for cycle in span) / len(span)
    bench.log.info("%s: searches on %.3f of the cycles around the swap point", label, share)
    bench.expect(share >= 15 / 16 - 0.05, f"{label}: searches on only {share:.3f} of the cycles "
                 "around the swap point")
    return bounds


def statuses(batch, table, first, last):
    """Result statuses of the searches of `table` issued in [first, last]."""
    return {result.status for request, result in batch.pairs()
            if request.entry is not None and request.entry.table == table
            and first <= request.cycle <= last}


@cocotb.test()
async def test_type_change_swap_under_traffic(dut):
    """SWAPs that change what a table searches, with a search taken on every
    accepted cycle (each of the eight tables drawn at random) and every result
    checked against the model. The route table is exchanged with its spare
    while the ACL table is committed in place; then a disabled region takes the
    place of the ACL spare outside the commit set, so its table answers
    NO_TABLE; then a route and an ACL table exchange their regions outside the
    commit set, which refuses the same exchange when it is committed; and one
    SWAP puts every table back."""
    bench = CommandBench(dut, "test_type_change_swap_under_traffic", latency=11, seed=904)
    rng = bench.rng
    prefixes = random_prefixes(rng, 24)
    fields = random_acl_fields(rng, 12)
    route_live = route_version(rng, TYPE_ROUTE_LIVE.region, 100, 0xA0000000, prefixes)
    route_spare = route_version(rng, TYPE_ROUTE_SPARE.region, 200, 0xB0000000, prefixes)
    acl_live = acl_version(rng, TYPE_ACL_LIVE.region, 300, 0xA1000000, fields)
    acl_spare = acl_version(rng, TYPE_ACL_SPARE.region, 400, 0xB1000000, fields)
    pool = []
    for table in range(8):
        pool += probes(route_live[table::3][:8], table) + probes(acl_live[table::2][:6], table)
        pool += [PoolEntry(rng.getrandbits(32), table), PoolEntry(rng.getrandbits(104), table)]
    pool = list(dict.fromkeys(pool))
    await bench.bring_up([TYPE_ROUTE_LIVE, TYPE_ACL_LIVE, TYPE_ROUTE_SPARE, TYPE_ACL_SPARE],
                         pool=pool)
    await bench.configure(TYPE_OFF, enable=False)
    await insert_all(bench, route_live + route_spare + acl_live + acl_spare, pool, "four tables",
                     batch=32)
    await bench.check_region_flags("tables built")

    # Route table to its spare, ACL table committed in place
    reading = await bench.read_table_map()
    await swap_under_traffic(bench, pool, swap(exchange(reading, (0, 2)), {0, 1}, reading), Reason.OK,
                             "route exchange with the ACL table committed", (0, 2))

    # Disabled region in place of the ACL spare, outside the commit set
    reading = await bench.read_table_map()
    label = "disabled region for table 3"
    bounds = await swap_under_traffic(bench, pool, swap(exchange(reading, (3, 7)), {0}, reading),
                                      Reason.OK, label, (3, 7))
    if bounds is not None:
        last_old, first_new = bounds
        batch = bench.last_batch
        before = statuses(batch, 3, 0, last_old)
        after = statuses(batch, 3, first_new, 1 << 62)
        bench.expect(before == {Status.OK} and after == {Status.NO_TABLE},
                     f"{label}: table 3 statuses {sorted(before)} before and {sorted(after)} after "
                     "the swap point")
        bench.expect(statuses(batch, 7, first_new, 1 << 62) == {Status.OK},
                     f"{label}: table 7 does not answer from region 3 after the swap point")

    # Route and ACL regions exchanged: refused when committed, taken outside the set
    reading = await bench.read_table_map()
    changed = exchange(reading, (1, 2))
    await swap_under_traffic(bench, pool, swap(changed, {1}, reading), Reason.BATCH_FAILED,
                             "route and ACL exchange, table 1 committed", (1, 2))
    await swap_under_traffic(bench, pool, swap(changed, {2}, reading), Reason.BATCH_FAILED,
                             "route and ACL exchange, table 2 committed", (1, 2))
    await swap_under_traffic(bench, pool, swap(changed, 0, reading), Reason.OK,
                             "route and ACL exchange outside the commit set", (1, 2))

    # Every table back in one SWAP
    reading = await bench.read_table_map()
    identity = tuple(range(8))
    await swap_under_traffic(bench, pool, swap(identity, {0}, reading), Reason.OK,
                             "back to the identity", (0, 1, 2, 3, 7))
    await bench.check_device()
    bench.finish()
