# Table swap tests of wide searches: beats across the swap point and a held first beat

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import TABLE_MAP_IDENTITY, Descriptor, Reason, Status, swap_entries
from atc_pairing import FRAMING, WIDE
from env.records import PoolEntry, wide_beats
from env.swap_faults import (
    LIVE_WIDE,
    SPARE_ACL,
    SPARE_WIDE,
    SwapBench,
    acl_version,
    insert_entries,
    random_acl_fields,
    random_wide_fields,
    wide_pool,
    wide_version,
)

WIDE_TABLE = LIVE_WIDE.region
SPARE_TABLE = SPARE_WIDE.region
NARROW_TABLE = SPARE_ACL.region

# Beat gaps of the wide requests: 0 (adjacent, or split by the reserved
# cycle) and gaps that no reserved cycle can make
GAPS = (0, 0, 3, 6)
SWAP_COUNT = 160


def map_of(request, result, old_actions, new_actions):
    """0 when a wide result of table 2 or 4 came from the identity map, 1 from
    the exchanged one, None when it matches neither table."""
    if request.kind != WIDE or result.hit != 1 or result.status != Status.OK:
        return None
    if result.action in old_actions:
        first = 0
    elif result.action in new_actions:
        first = 1
    else:
        return None
    return first if request.table == WIDE_TABLE else 1 - first


@cocotb.test()
async def test_wide_beats_straddle_swap(dut):
    """Wide searches of two wide tables on every cycle while 160 SWAPs
    exchange their regions back and forth, with beats adjacent, split by the
    reserved cycle, or 3 and 6 cycles apart, so the swap point falls between
    the beats of many pairs. A pair is searched under the map at its second
    beat: every probe hits in both versions, so a result that matches neither
    (a miss or a fail action) is a pair whose halves were searched under
    different regions."""
    bench = SwapBench(dut, "test_wide_beats_straddle_swap", latency=12, seed=621, budget=4_000_000)
    rng = bench.rng
    fields = random_wide_fields(rng, 16)
    old = wide_version(rng, LIVE_WIDE.region, 100, 0xA2000000, fields)
    new = wide_version(rng, SPARE_WIDE.region, 200, 0xB4000000, fields)
    probes = [probe for _, _, probe in fields]
    pool = []
    for table in (WIDE_TABLE, SPARE_TABLE):
        pool += wide_pool(table, [probes[n % len(probes)] for n in range(48)],
                          [GAPS[n % len(GAPS)] for n in range(48)])
    await bench.bring_up_all([])
    bench.use_pool(pool, [(table, probe) for table in (WIDE_TABLE, SPARE_TABLE) for probe in probes])
    completions = await bench.run(insert_entries(old) + insert_entries(new), label="both versions")
    bench.expect(all(cpl.reason == Reason.OK for cpl in completions), "wide versions refused")

    # Post the swaps back and forth in one go
    maps = (TABLE_MAP_IDENTITY, swap_entries(TABLE_MAP_IDENTITY, [(WIDE_TABLE, SPARE_TABLE)]))
    swaps = [Descriptor.swap(maps[(n + 1) % 2], {WIDE_TABLE, SPARE_TABLE}, maps[n % 2])
             for n in range(SWAP_COUNT)]
    await bench.start_searches(pool)
    await ClockCycles(dut.clk, 100)
    completions = await bench.run_during(swaps, label=f"{SWAP_COUNT} SWAPs")
    await ClockCycles(dut.clk, 100)
    await bench.stop_searches()
    bench.fail(bench.checker.check())
    refused = [str(cpl) for cpl in completions if cpl.reason != Reason.OK]
    bench.expect(not refused, f"SWAPs refused: {refused[:4]}")
    await bench.check_state("after the swaps")

    # Find the map that answered each pair
    old_actions = {rule.action for rule in old}
    new_actions = {rule.action for rule in new}
    answered = []
    neither = []
    for request, result in bench.last_requests:
        which = map_of(request, result, old_actions, new_actions)
        if which is None:
            neither.append(f"{request.kind} table {request.table} beats {request.beat_cycles}: hit "
                           f"{result.hit} action 0x{result.action:08x} status {result.status}")
        else:
            answered.append((request.issue_cycle, which, request))
    bench.expect(not neither, f"{len(neither)} wide requests matched neither table, first {neither[:3]}")
    answered.sort(key=lambda item: item[0])

    # A swap point lies after the last request under one map and at or before
    # the first under the next. No beat is taken between the two beats of a
    # pair, so when that first request is a pair, the swap point fell at its
    # first beat or between its beats; the ports do not tell which.
    changes = 0
    adjacent = reserved = gapped = 0
    for (_, before, _), (_, after, request) in zip(answered, answered[1:]):
        if before == after:
            continue
        changes += 1
        first, second = request.beat_cycles
        distance = second - first
        adjacent += distance == 1
        reserved += distance == 2
        gapped += distance > 2
    bench.log.info("%d wide requests checked, %d map changes seen; pairs at a swap point: %d with "
                   "adjacent beats, %d with the reserved cycle between, %d with a gap", len(answered),
                   changes, adjacent, reserved, gapped)
    bench.expect(changes >= SWAP_COUNT // 2, f"only {changes} map changes seen for {SWAP_COUNT} SWAPs")
    bench.expect(adjacent and reserved and gapped,
                 "the stimulus did not put a pair of every kind at a swap point "
                 f"(adjacent {adjacent}, reserved cycle {reserved}, gap {gapped})")
    bench.finish()


async def held_pair(bench, probe, table, commands, label, settle=30):
    """Hold a wide request after its first beat, run `commands`, then let the
    second beat go; returns the completions and the request with its result."""
    env = bench.env
    await env.lookups.load_pool(wide_beats(probe, table, pause=True))
    await env.lookups.start(count=2, random_order=False, seed=bench.rng.getrandbits(31) + 1)
    await env.lookups.wait_paused(limit=2000)
    completions = await bench.run(commands, label=f"{label}: commands")
    await ClockCycles(bench.dut.clk, settle)
    await env.lookups.release()
    await bench.stop_searches()
    bench.fail(bench.checker.check())
    mine = [(request, result) for request, result in bench.last_requests if request.table == table]
    if len(mine) != 1:
        bench.fail([f"{label}: {len(mine)} requests of table {table}, expected the held pair"])
        return completions, None, None
    request, result = mine[0]
    bench.log.info("%s: beats at %s, %s request, hit %d action 0x%08x status %d", label,
                   request.beat_cycles, request.kind, result.hit, result.action, result.status)
    return completions, request, result


@cocotb.test()
async def test_swap_wide_narrow_pair_open(dut):
    """A wide table swapped for a narrow one while a first beat is held, and
    back: the pair is judged by its second beat, so it is FRAMING when the
    table is narrow at the second beat and a wide search when it is wide
    there, whatever it was at the first beat. A SWAP refused for the type
    change leaves the held pair a normal wide search."""
    bench = SwapBench(dut, "test_swap_wide_narrow_pair_open", latency=7, seed=622, budget=3_000_000)
    rng = bench.rng
    fields = random_wide_fields(rng, 8)
    wide_rules = wide_version(rng, LIVE_WIDE.region, 100, 0xA2000000, fields)
    acl_rules = acl_version(rng, SPARE_ACL.region, 300, 0xB5000000, random_acl_fields(rng, 8))
    probe = fields[2][2]
    narrow = [PoolEntry(rule.probe_key, table) for rule in acl_rules for table in (WIDE_TABLE, NARROW_TABLE)]
    mixed = narrow + wide_pool(WIDE_TABLE, [probe] * 4, [0, 3, 0, 5]) + wide_pool(NARROW_TABLE, [probe] * 4,
                                                                                   [0, 3, 0, 5])
    await bench.bring_up_all([])
    bench.use_pool(mixed, [(WIDE_TABLE, probe), (NARROW_TABLE, probe)])
    completions = await bench.run(insert_entries(wide_rules) + insert_entries(acl_rules), label="rules")
    bench.expect(all(cpl.reason == Reason.OK for cpl in completions), "rules refused")
    pair = [(WIDE_TABLE, NARROW_TABLE)]

    # Make the wide table narrow between the beats
    label = "wide table made narrow between the beats"
    completions, request, result = await held_pair(
        bench, probe, WIDE_TABLE, [bench.swap_desc(pairs=pair, commit=())], label)
    bench.expect_reason(label, completions[0], Reason.OK)
    bench.expect(request is not None and request.kind == FRAMING and result.status == Status.FRAMING,
                 f"{label}: the held pair was not answered FRAMING")
    await bench.check_state(label)
    await bench.search(mixed, count=400, random_order=False)

    # Make it wide again between the beats
    label = "narrow table made wide between the beats"
    completions, request, result = await held_pair(
        bench, probe, WIDE_TABLE, [bench.swap_desc(pairs=pair, commit=())], label)
    bench.expect_reason(label, completions[0], Reason.OK)
    bench.expect(request is not None and request.kind == WIDE and result.hit == 1
                 and result.action == wide_rules[2].action,
                 f"{label}: the held pair was not a wide search that hit handle {wide_rules[2].handle}")
    await bench.check_state(label)

    # Commit the wide table, so the type change is refused
    label = "type change refused between the beats"
    completions, request, result = await held_pair(
        bench, probe, WIDE_TABLE, [bench.swap_desc(pairs=pair, commit={WIDE_TABLE})], label)
    bench.expect_reason(label, completions[0], Reason.BATCH_FAILED)
    bench.expect(request is not None and request.kind == WIDE and result.action == wide_rules[2].action,
                 f"{label}: the held pair was not a wide search that hit handle {wide_rules[2].handle}")
    await bench.check_state(label)
    await bench.search(mixed, count=400, random_order=False)
    bench.finish()
