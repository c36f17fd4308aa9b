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
    model = bench.model
    after = bench.swap_version(index)
    if after is None:
        bench.fail([f"the model holds no commit of the SWAP at ring index {index}"])
        return [], []
    old, new = [], []
    for request, result in batch.pairs():
        entry = request.entry
        if entry is None or entry.table not in tables:
            continue
        seen = (result.hit, result.action, result.status)

        def fits(version):
            return any((option.hit, option.action, option.status) == seen
                       for option in model.answer(version, entry.table, entry.key))

        in_old, in_new = fits(after - 1), fits(after)
        if in_old and not in_new:
            old.append((request.cycle, entry.table))
        elif in_new and not in_old:
            new.append((request.cycle, entry.table))
    return sorted(old), sorted(new)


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
