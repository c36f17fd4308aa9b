# Searches that hit a stray or kept slot

import cocotb

from atc_defs import KEY_MASK, WIDE_KEY_WIDTH, Descriptor, Reason
from command_bench import RegionSpec, acl_rule, chain
from env.fault_bench import FaultBench, RamAccess
from env.races import (
    check_searches,
    expect_searched,
    fail_repairs,
    log_other_errors,
    plant_narrow,
    plant_pair,
    ForeignSlots,
)
from env.records import PoolEntry, TcamOp, wide_beats
from test_wide_commands import random_wide_rules

ACL = RegionSpec(2, base=2032, size=16, key_width=140, acl=True, default_action=0xD2, fail_action=0xF2)
ROUTE = RegionSpec(5, base=3000, size=16, key_width=32, default_action=0xD5, fail_action=0xF5)
MERGED = RegionSpec(6, base=2464, size=16, key_width=140, acl=True, default_action=0xD6, fail_action=0xF6)

WIDE = RegionSpec(3, base=2080, size=16, key_width=WIDE_KEY_WIDTH, acl=True, wide=True, default_action=0xD3,
                  fail_action=0xF3)
WIDE_MERGED = RegionSpec(4, base=2512, size=16, key_width=WIDE_KEY_WIDTH, acl=True, wide=True,
                         default_action=0xD4, fail_action=0xF4)

# Slots the device holds valid behind the block's back
ABOVE = 2448
SHADOWED = 2452
BELOW = 1000
ROUTE_STRAY = 2456
INSIDE = 2464
INSIDE_HIGH = 2479

PAIR_BELOW = 1500
PAIR_ABOVE = 2500
PAIR_SHADOWED = 2504
PAIR_INSIDE = 2514


def random_acl_rules(rng, table, first_handle, count):
    rules = []
    for number in range(count):
        mask = rng.getrandbits(140) | 1 << 139
        rules.append(acl_rule(table, first_handle + number, number + 1, rng.getrandbits(140), 0x52000000 + number,
                              mask=mask))
    return rules


def key_missing(rng, rules, width=140):
    while True:
        key = rng.getrandbits(width)
        if not any((key ^ rule.key) & rule.mask == 0 for rule in rules):
            return key


def narrow_entries(table, keys):
    return [PoolEntry(key & KEY_MASK, table) for key in keys]


def wide_entries(table, keys):
    return [beat for key in keys for beat in wide_beats(key, table)]


@cocotb.test()
async def test_stray_hit_narrow(dut):
    """Region 2 (ACL, key width 140, slots 2032 to 2047, default 0xd2, fail
    0xf2) holds four rules with random masks, and route region 5 (slots 3000
    to 3015, fail action 0xf5 as its punt) a /8, /16 and /24 chain. The
    device holds valid, behind the block's back, slot 2448 for a key K of
    region 2 that no rule matches, slot 1000 for the key of a rule of region
    2 (below the region, so the device answers it before the rule), slot
    2452 for the key of another rule (above, so the rule answers), slot 2456
    for a key of region 5 under its /8, and slots 2464 and 2479 for keys of
    region 6, which is disabled. Searches must answer every hit outside the
    region's range with the fail action and FAIL_CLOSED, before the scrub
    finds the slots and after their repairs have failed every INVALIDATE
    (stray slots). A double-bit error in the action word of slot 2448 must
    then give no ECC result and no ECC_ACTION record. Region 6 enabled over
    slots 2464 to 2479 counts both kept slots in USED and fails closed on
    them, also for a key that a rule at a higher slot matches, while a rule
    below slot 2479 answers for its key. A FLUSH_REGION whose INVALIDATEs of
    slot 2464 fail keeps it with the region fail-closed, and a clean one
    frees it."""
    bench = FaultBench(dut, "test_stray_hit_narrow", latency=10, seed=901, budget=3_000_000)
    env = bench.env
    rng = bench.rng
    rules = random_acl_rules(rng, ACL.region, 900, 4)
    routes = chain(ROUTE.region, 32, 0x0A010203, (8, 16, 24), 910, 0x55000000)
    key = key_missing(rng, rules)
    shadowed_key = rules[1].probe_key
    below_key = rules[0].probe_key
    route_key = 0x0A090909
    merged_key = rng.getrandbits(140)
    merged_high_key = rng.getrandbits(140)
    pool = narrow_entries(ACL.region, [key, shadowed_key, below_key] + [r.probe_key for r in rules[2:]]
                          + [key_missing(rng, rules)])
    pool += narrow_entries(ROUTE.region, [route_key, 0xC0A80101] + [r.probe_key for r in routes])
    merged_pool = pool + narrow_entries(MERGED.region, [merged_key, merged_high_key, rng.getrandbits(140)])

    await bench.bring_up([ACL, ROUTE])
    await bench.configure(MERGED, enable=False)
    cpls = await bench.run([rule.insert() for rule in rules + routes], label="rules")
    bench.expect(all(cpl.reason == Reason.OK for cpl in cpls), f"rules: {[str(cpl) for cpl in cpls]}")

    # Plant the slots the block does not know
    foreign = ForeignSlots(bench)
    await plant_narrow(bench, ABOVE, ACL.region, key)
    await plant_narrow(bench, SHADOWED, ACL.region, shadowed_key)
    await plant_narrow(bench, BELOW, ACL.region, below_key)
    await plant_narrow(bench, ROUTE_STRAY, ROUTE.region, route_key)
    await plant_narrow(bench, INSIDE, MERGED.region, merged_key)
    await plant_narrow(bench, INSIDE_HIGH, MERGED.region, merged_high_key)
    foreign.add(ABOVE, SHADOWED, BELOW, ROUTE_STRAY, INSIDE, INSIDE_HIGH)

    async def search_all(label, search_pool=pool):
        tally = await check_searches(bench, foreign, search_pool, 600, label)
        expect_searched(bench, tally, ACL.region, key, f"slot {ABOVE}", label)
        expect_searched(bench, tally, ACL.region, below_key, f"slot {BELOW}", label)
        expect_searched(bench, tally, ACL.region, shadowed_key, "rule", label)
        expect_searched(bench, tally, ROUTE.region, route_key, f"slot {ROUTE_STRAY}", label)
        return tally

    # Search before the scrub has found them
    await search_all("before the scrub")

    # Let every repair fail, so the slots are kept as stray slots
    strays = [BELOW, ABOVE, SHADOWED, ROUTE_STRAY, INSIDE, INSIDE_HIGH]
    await fail_repairs(bench, strays, "failed repairs")
    bench.expect(sorted(bench.model.stray) == sorted(strays),
                 f"the model keeps stray slots {bench.model.stray}")
    await bench.check_usage([ACL.region, ROUTE.region])
    await search_all("stray slots")

    # Spoil the action word at the stray slot, which no search may read
    await bench.ram_double(RamAccess.ACTION, ABOVE)
    await search_all("stray slot with an uncorrectable action word")
    await bench.check_region_flags("after the searches of the spoiled action word", [ACL.region])

    # Enable a region over a stray slot
    await bench.configure(MERGED)
    await bench.check_usage([MERGED.region])
    tally = await search_all("kept slot inside region 6", merged_pool)
    for slot, merged in ((INSIDE, merged_key), (INSIDE_HIGH, merged_high_key)):
        expect_searched(bench, tally, MERGED.region, merged, f"slot {slot}", "kept slots inside region 6")

    # Insert rules for the keys of both kept slots, which lie at the ends of the range
    own = [acl_rule(MERGED.region, 950, 5, merged_key, 0x56000001, mask=KEY_MASK),
           acl_rule(MERGED.region, 951, 5, merged_high_key, 0x56000002, mask=KEY_MASK),
           acl_rule(MERGED.region, 952, 5, rng.getrandbits(140), 0x56000003, mask=KEY_MASK)]
    cpls = await bench.run([rule.insert() for rule in own], label="rules beside the kept slots")
    bench.expect(all(cpl.reason == Reason.OK for cpl in cpls), f"rules of region 6: {[str(c) for c in cpls]}")
    bench.expect(all(cpl.slot not in (INSIDE, INSIDE_HIGH) for cpl in cpls), "a rule was placed at a kept slot")
    bench.log.info("rules of region 6 at slots %s, kept slots %d and %d", [cpl.slot for cpl in cpls], INSIDE,
                   INSIDE_HIGH)
    label = "rules beside the kept slots"
    tally = await search_all(label, merged_pool + [own[2].entry()])
    expect_searched(bench, tally, MERGED.region, merged_key, f"slot {INSIDE}", label)
    expect_searched(bench, tally, MERGED.region, merged_high_key, "rule", label)

    # Flush while the INVALIDATEs of the kept slot fail, which keeps it
    env.device.read_ops()
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4, index=INSIDE)
    cpls = await bench.run_faulty([Descriptor.flush(MERGED.region)], label="failed flush", device_fault=True,
                                  failing_invalidate=True)
    bench.expect(cpls[0].reason == Reason.DEVICE_ERROR, f"failed flush: {cpls[0]}")
    await env.device.clear_faults()
    bench.model.hold_slot(INSIDE)
    await bench.check_usage([MERGED.region])
    await bench.check_region_flags("after the failed flush", [MERGED.region])
    await search_all("kept slot after a failed flush", merged_pool)

    # Free it by a clean flush
    cpls = await bench.run([Descriptor.flush(MERGED.region)], label="clean flush")
    bench.expect(cpls[0].reason == Reason.OK, f"clean flush: {cpls[0]}")
    await bench.check_usage([MERGED.region])
    tally = await search_all("after the clean flush", merged_pool)
    expect_searched(bench, tally, MERGED.region, merged_key, "miss", "after the clean flush")
    log_other_errors(bench)
    bench.finish()


@cocotb.test()
async def test_stray_hit_wide(dut):
    """ACL_WIDE region 3 (slots 2080 to 2095, fail action 0xf3) holds three
    wide rules. The device holds valid pairs behind the block's back: one
    below the region for a rule's key, one above it for a key that no rule
    matches, one above it for another rule's key, and one at 2514 for a key
    of region 4, which is disabled. Wide searches must answer a pair whose
    head lies outside the region's range with the fail action and
    FAIL_CLOSED, before the scrub and once the pairs are stray slots. ACL_WIDE
    region 4 enabled over the kept pair counts two slots in USED and fails
    closed on it until a FLUSH_REGION frees it."""
    bench = FaultBench(dut, "test_stray_hit_wide", latency=6, seed=902, budget=3_000_000)
    rng = bench.rng
    rules = random_wide_rules(rng, WIDE.region, 960, (1, 2, 3))
    below_key = rules[0].probe_key
    shadowed_key = rules[1].probe_key
    key = key_missing(rng, rules, WIDE_KEY_WIDTH)
    merged_key = rng.getrandbits(WIDE_KEY_WIDTH)
    pool = wide_entries(WIDE.region, [key, below_key, shadowed_key, rules[2].probe_key,
                                      key_missing(rng, rules, WIDE_KEY_WIDTH)])
    merged_pool = pool + wide_entries(WIDE_MERGED.region, [merged_key, rng.getrandbits(WIDE_KEY_WIDTH)])

    await bench.bring_up([WIDE])
    await bench.configure(WIDE_MERGED, enable=False)
    cpls = await bench.run([entry for rule in rules for entry in rule.insert_entries()], label="wide rules")
    bench.expect(all(cpl.reason == Reason.OK for cpl in cpls), f"wide rules: {[str(cpl) for cpl in cpls]}")

    foreign = ForeignSlots(bench)
    await plant_pair(bench, PAIR_BELOW, WIDE.region, below_key)
    await plant_pair(bench, PAIR_ABOVE, WIDE.region, key)
    await plant_pair(bench, PAIR_SHADOWED, WIDE.region, shadowed_key)
    await plant_pair(bench, PAIR_INSIDE, WIDE_MERGED.region, merged_key)
    slots = [slot + half for slot in (PAIR_BELOW, PAIR_ABOVE, PAIR_SHADOWED, PAIR_INSIDE) for half in (0, 1)]
    foreign.add(*slots)

    async def search_all(label, search_pool=pool):
        tally = await check_searches(bench, foreign, search_pool, 400, label)
        expect_searched(bench, tally, WIDE.region, key, f"slot {PAIR_ABOVE}", label)
        expect_searched(bench, tally, WIDE.region, below_key, f"slot {PAIR_BELOW}", label)
        expect_searched(bench, tally, WIDE.region, shadowed_key, "rule", label)
        return tally

    await search_all("wide, before the scrub")
    await fail_repairs(bench, slots, "failed repairs of pairs")
    await bench.check_usage([WIDE.region])
    await search_all("stray pairs")

    # Enable a wide region over the kept pair
    await bench.configure(WIDE_MERGED)
    await bench.check_usage([WIDE_MERGED.region])
    tally = await search_all("kept pair inside region 4", merged_pool)
    expect_searched(bench, tally, WIDE_MERGED.region, merged_key, f"slot {PAIR_INSIDE}", "kept pair")

    # Free the pair by a clean flush
    cpls = await bench.run([Descriptor.flush(WIDE_MERGED.region)], label="clean flush of region 4")
    bench.expect(cpls[0].reason == Reason.OK, f"clean flush: {cpls[0]}")
    await bench.check_usage([WIDE_MERGED.region])
    tally = await search_all("after the clean flush", merged_pool)
    expect_searched(bench, tally, WIDE_MERGED.region, merged_key, "miss", "after the clean flush")
    log_other_errors(bench)
    bench.finish()
