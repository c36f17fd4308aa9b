# Top built with 2,048 TCAM slots

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    KEY_MASK,
    KEY_WIDTH,
    RESP_OKAY,
    RESP_SLVERR,
    Reason,
    RegionCsr,
    Status,
    region_cfg_word,
    region_csr,
)
import test_device_errors as device_errors
from command_bench import RegionSpec, RuleSpec, assign_probes, load_route_rules, rule_pool
from env import RamAccess
from env.fault_bench import FaultBench, clean_pool
from env.records import Counter, PoolEntry, TcamOp
from env.recovery import used_of

# run_cocotb.py builds this module at the slot count its name ends in
SLOTS = 2048
SLOT_BITS = 11

# Handles 0 to 4,095 are legal at every slot count, so the handle map keeps 4,096 rows
HANDLE_ROWS = 4096

# ACL rules take handles near the top of the range, whose handle map rows lie past the slot count
ACL_FIRST_HANDLE = 4070

GLOBAL_FAIL = 0xEEEE0000

# Regions at the top of the slot range: a route region, and above it an ACL region that ends
# at the last slot
ROUTE = RegionSpec(4, base=SLOTS - 64, size=48, key_width=32, default_action=0xD0000004,
                   fail_action=0xF0000004)
ACL = RegionSpec(5, base=SLOTS - 16, size=16, key_width=KEY_WIDTH, acl=True, default_action=0xD0000005,
                 fail_action=0xF0000005)

# Region used to try the enable rules
PROBE = 6

# Enables tried, as base, size, response and what the range does. Base + size over the slot
# count is refused.
ENABLE_CASES = (
    (SLOTS - 8, 16, RESP_SLVERR, "ends eight slots past the last slot"),
    (SLOTS - 16, 16, RESP_OKAY, "ends at the last slot"),
    (0, SLOTS, RESP_OKAY, "holds every slot"),
    (0, SLOTS + 1, RESP_SLVERR, "holds one slot more than the build has"),
    (SLOTS - 1, 1, RESP_OKAY, "holds the last slot alone"),
    (SLOTS - 1, 2, RESP_SLVERR, "ends one slot past the last slot"),
    (SLOTS, 1, RESP_SLVERR, "starts at the first slot past the build"),
    (4095, 1, RESP_SLVERR, "holds the last slot of the full-size build"),
)

# Scrub READs a slot takes (data word and mask word)
READS_PER_SLOT = 2

# Cycles allowed for one turn of the ECC walk over every RAM, and the polling step. The interface
# specification gives no time for a turn, so the limit is the one the full-size walk tests use.
WALK_LIMIT = 1_500_000
WALK_POLL = 4096

RESP_NAMES = {RESP_OKAY: "OKAY", RESP_SLVERR: "SLVERR"}


def check_build(bench):
    """The ports have the widths of a 2,048-slot build, so this is not the full-size top."""
    dut = bench.dut
    widths = {"tcam_cmd_index": len(dut.tcam_cmd_index), "tcam_rsp_index": len(dut.tcam_rsp_index),
              "result_slot": len(dut.result_slot)}
    bench.log.info("slot ports: %s", widths)
    wrong = {name: width for name, width in widths.items() if width != SLOT_BITS}
    if wrong:
        raise AssertionError(f"slot ports {wrong} are not {SLOT_BITS} bits wide: the top was not built "
                             f"with {SLOTS} slots")


def acl_rules(rng, count, first_handle):
    """Random 140-bit ACL rules with distinct priorities, in random order."""
    priorities = rng.sample(range(256), count)
    rules = []
    for number, priority in enumerate(priorities):
        mask = rng.getrandbits(KEY_WIDTH) | (0xFF << 40)
        key = rng.getrandbits(KEY_WIDTH) & mask
        rules.append(RuleSpec(ACL.region, first_handle + number, key, mask, 0x50000000 | number, priority))
    return assign_probes(rules, rng, KEY_WIDTH)


async def check_slots(bench, spec, label):
    """Every slot of a region holds what the model places there, read through the backdoor."""
    clean = 0
    for slot in range(spec.base, spec.base + spec.size):
        clean += await bench.check_slot_clean(label, slot)
    bench.log.info("%s: %d of %d slots of region %d as the model holds them", label, clean, spec.size,
                   spec.region)


# ----------------------------------------------------------------------------
# Region registers


@cocotb.test()
async def test_region_enable_at_slot_count(dut):
    """Enabling a region whose base + size is over the build's 2,048 slots
    answers SLVERR and leaves the region disabled, so its table keeps
    answering NO_TABLE. A region that ends exactly at the last slot is
    enabled."""
    bench = FaultBench(dut, "test_region_enable_at_slot_count", latency=5, seed=2048, budget=1_000_000)
    env = bench.env
    check_build(bench)
    probe_pool = [PoolEntry(bench.rng.getrandbits(KEY_WIDTH) & KEY_MASK, PROBE) for _ in range(8)]
    await bench.bring_up([], pool=probe_pool, global_fail_action=GLOBAL_FAIL)

    # The model holds the full-size limit, so these writes bypass it and the expected
    # response comes from the rule at this build's slot count
    cfg_address = region_csr(PROBE, RegionCsr.CFG)
    disabled = region_cfg_word(False, True, KEY_WIDTH)
    enabled = region_cfg_word(True, True, KEY_WIDTH)
    for base, size, expected, text in ENABLE_CASES:
        label = f"base {base} size {size} ({text})"
        await env.csr_write(region_csr(PROBE, RegionCsr.BASE), base)
        await env.csr_write(region_csr(PROBE, RegionCsr.SIZE), size)
        await env.csr_write(cfg_address, disabled)
        resp = await env.csr_write_resp(cfg_address, enabled)
        cfg = await env.csr_read(cfg_address)
        status = await env.region_status(PROBE)
        bench.log.info("%s: enable answered %s, REGION_CFG 0x%08x, REGION_STATUS 0x%08x", label,
                       RESP_NAMES.get(resp, resp), cfg, status)
        bench.expect(resp == expected, f"{label}: enable answered {RESP_NAMES.get(resp, resp)}, expected "
                                       f"{RESP_NAMES[expected]}")
        want_cfg = enabled if expected == RESP_OKAY else disabled
        bench.expect(cfg == want_cfg, f"{label}: REGION_CFG reads 0x{cfg:08x}, expected 0x{want_cfg:08x}")
        bench.expect(status == 0, f"{label}: REGION_STATUS 0x{status:08x}, expected 0")
        base_read = await env.csr_read(region_csr(PROBE, RegionCsr.BASE))
        size_read = await env.csr_read(region_csr(PROBE, RegionCsr.SIZE))
        bench.expect((base_read, size_read) == (base, size),
                     f"{label}: BASE and SIZE read {base_read} and {size_read}")
        if cfg & 1:
            await env.csr_write(cfg_address, disabled)

        # A refused enable leaves the table without a region
        if expected == RESP_SLVERR:
            batch = await bench.search(probe_pool, count=40)
            statuses = {result.status for result in batch.results}
            bench.log.info("%s: %d searches of table %d, statuses %s", label, len(batch.results), PROBE,
                           sorted(statuses))
            bench.expect(statuses == {Status.NO_TABLE},
                         f"{label}: searches of the refused region gave statuses {sorted(statuses)}")
    bench.finish()


# ----------------------------------------------------------------------------
# Rules at the top of the slot range


@cocotb.test()
async def test_rules_at_top_slots(dut):
    """A route region and an ACL region that ends at slot 2,047 take
    inserts, moves, deletes and searches as the model says, the ACL rules
    under handles 4,070 and up. The ACL region is filled, its 17th rule is
    refused REGION_FULL, and every slot of both regions holds what the
    model places there."""
    bench = FaultBench(dut, "test_rules_at_top_slots", latency=7, seed=2049, budget=2_000_000)
    env = bench.env
    rng = bench.rng
    check_build(bench)
    routes = load_route_rules("route_ipv4_nested.txt", ROUTE.region, 32)[:40]
    assign_probes(routes, rng, 32)
    acls = acl_rules(rng, ACL.size + 1, ACL_FIRST_HANDLE)
    pool = clean_pool(rule_pool(routes, 32, rng, extra_tables=()) + rule_pool(acls, KEY_WIDTH, rng))
    await bench.bring_up([ROUTE, ACL], pool=pool, global_fail_action=GLOBAL_FAIL)

    await bench.run([rule.insert() for rule in routes], pool=pool, label="route rules")
    completions = await bench.run([rule.insert() for rule in acls], pool=pool, label="ACL rules")
    reasons = [completion.reason for completion in completions]
    bench.log.info("ACL inserts: %s", reasons)
    placed = reasons.count(Reason.OK)
    bench.expect(placed == ACL.size, f"{placed} ACL inserts OK, expected {ACL.size}")
    await bench.check_usage([ROUTE.region, ACL.region])
    used = used_of(await env.region_status(ACL.region))
    bench.expect(used == ACL.size, f"ACL region USED {used}, expected {ACL.size}")
    top = await env.device.peek(SLOTS - 1)
    bench.expect(top.valid, f"slot {SLOTS - 1} is not valid in a full region that ends there")
    await check_slots(bench, ROUTE, "after the inserts")
    await check_slots(bench, ACL, "after the inserts")
    await bench.search(pool, count=3000)
    await bench.read_all()

    placed = [rule for rule in acls if bench.model.rule_by_handle(rule.handle)]
    gone = rng.sample(placed, 6) + [rule for rule in routes[::3] if bench.model.rule_by_handle(rule.handle)]
    await bench.run([rule.delete() for rule in gone], pool=pool, label="deletes")
    await bench.run([rule.insert() for rule in gone if rule.table == ACL.region], pool=pool,
                    label="ACL rules again")
    await bench.check_usage([ROUTE.region, ACL.region])
    await check_slots(bench, ROUTE, "after deletes and inserts")
    await check_slots(bench, ACL, "after deletes and inserts")
    await bench.search(pool, count=3000)
    bench.finish()


# ----------------------------------------------------------------------------
# Scrub and ECC walk


def scrub_reads(bench, reads):
    """Keep the device READs logged since the last call."""
    reads += [op for op in bench.env.device.read_ops() if op.op == TcamOp.READ]


async def write_back_round(bench, sentinels, reads, label):
    """Flip one bit of each sentinel row and wait until the ECC walk has written every one back."""
    env = bench.env
    good = {}
    for ram in sorted({ram for ram, _ in sentinels}):
        rows = await env.rams.dump(ram)
        good.update({(ram, row): rows[row] for sentinel_ram, row in sentinels if sentinel_ram == ram})
    for ram, row in sentinels:
        await bench.ram_single(ram, row, bit=3)
    start = env.cycle
    pending = set(sentinels)
    restored_at = {}
    while pending and env.cycle - start < WALK_LIMIT:
        await ClockCycles(bench.dut.clk, WALK_POLL)
        scrub_reads(bench, reads)
        for ram in sorted({ram for ram, _ in pending}):
            rows = await env.rams.dump(ram)
            for row in [row for pending_ram, row in pending if pending_ram == ram]:
                if rows[row] == good[(ram, row)]:
                    pending.discard((ram, row))
                    restored_at[(ram, row)] = env.cycle - start
    for (ram, row), cycles in sorted(restored_at.items()):
        bench.log.info("%s: %s row %d written back within %d cycles", label, RamAccess.NAMES[ram], row,
                       cycles)
    bench.expect(not pending, f"{label}: rows not written back within {WALK_LIMIT} cycles: "
                              f"{[(RamAccess.NAMES[ram], row) for ram, row in sorted(pending)]}")
    return env.cycle - start


@cocotb.test()
async def test_scrub_and_ecc_walk(dut):
    """With no rules, the scrub reads slots 0 to 2,047 in turn and counts
    its READs and passes, and the ECC walk goes over every row of the five
    protected RAMs, the handle map's 4,096 included, with the checkers
    bound and no assertion failing. A single-bit error planted in handle
    map rows 2,048 and 4,095 and in the last row of every other RAM is
    written back each time, twice over, so the walk went round between the
    two write-backs. Nothing but these corrections is counted or reported."""
    bench = FaultBench(dut, "test_scrub_and_ecc_walk", latency=4, seed=2050, budget=6_000_000)
    env = bench.env
    check_build(bench)
    await bench.bring_up([], global_fail_action=GLOBAL_FAIL)
    await bench.pull_records()
    bench.take_records()

    # Rows of the five RAMs
    sizes = {}
    for ram in range(len(RamAccess.NAMES)):
        sizes[ram] = await env.rams.size(ram)
        bench.log.info("%s RAM: %d rows of %d bits", RamAccess.NAMES[ram], sizes[ram][1], sizes[ram][0])
    bench.expect(sizes[RamAccess.HANDLE][1] == HANDLE_ROWS,
                 f"handle map has {sizes[RamAccess.HANDLE][1]} rows, expected {HANDLE_ROWS}")
    sentinels = [(RamAccess.HANDLE, SLOTS), (RamAccess.HANDLE, HANDLE_ROWS - 1)]
    sentinels += [(ram, sizes[ram][1] - 1) for ram in (RamAccess.SHADOW, RamAccess.ACTION, RamAccess.TRIE,
                                                       RamAccess.BAND)]

    # Scrub on from reset, so its first READ is at slot 0
    env.device.read_ops()
    reads = []
    before = await bench.counters()
    device_before = env.device.stats()
    await bench.set_scrub(True)
    first = await write_back_round(bench, sentinels, reads, "first turn of the walk")
    second = await write_back_round(bench, sentinels, reads, "second turn of the walk")
    await bench.set_scrub(False)
    await ClockCycles(dut.clk, 4 * env.latency + 200)
    scrub_reads(bench, reads)
    deltas = bench.deltas(before, await bench.counters())
    device_reads = env.device.stats().read - device_before.read
    bench.log.info("walk turns of %d and %d cycles, %d scrub READs, SCRUB_READS +%d, SCRUB_PASSES +%d, "
                   "ECC_CORRECTED +%d", first, second, len(reads), deltas[Counter.SCRUB_READS],
                   deltas[Counter.SCRUB_PASSES], deltas[Counter.ECC_CORRECTED])

    # Device READs: slots 0 to 2,047 in turn, two READs each
    slots = [op.index for op in reads]
    expected = [(position // READS_PER_SLOT) % SLOTS for position in range(len(slots))]
    wrong = next((n for n, (seen, want) in enumerate(zip(slots, expected)) if seen != want), None)
    bench.expect(wrong is None, f"scrub READ {wrong} at slot {slots[wrong] if wrong is not None else 0}, "
                                f"expected slot {expected[wrong] if wrong is not None else 0}")
    bench.expect(max(slots, default=0) == SLOTS - 1, f"the scrub read up to slot {max(slots, default=0)}")
    finished = sum(1 for n in range(READS_PER_SLOT - 1, len(slots), READS_PER_SLOT)
                   if slots[n] == SLOTS - 1)
    bench.expect(len(reads) == device_reads,
                 f"{len(reads)} READs in the device log, the device counted {device_reads}")
    bench.expect(deltas[Counter.SCRUB_READS] == len(reads),
                 f"SCRUB_READS moved {deltas[Counter.SCRUB_READS]} for {len(reads)} device READs")
    bench.expect(deltas[Counter.SCRUB_PASSES] == finished,
                 f"SCRUB_PASSES moved {deltas[Counter.SCRUB_PASSES]} for {finished} passes that read slot "
                 f"{SLOTS - 1}")
    bench.expect(finished >= 1, "the scrub did not finish a pass")

    # Only the planted errors are seen
    bench.check_counter_deltas("walk", deltas, {}, quiet=(
        Counter.ECC_UNCORRECTABLE, Counter.SCRUB_MISMATCHES, Counter.SCRUB_REPAIRS,
        Counter.UPDATE_DEVICE_ERROR, Counter.MISSING_RSP, Counter.EXTRA_RSP, Counter.WRONG_TAG))
    bench.expect(deltas[Counter.ECC_CORRECTED] >= 2 * len(sentinels),
                 f"ECC_CORRECTED moved by {deltas[Counter.ECC_CORRECTED]}, expected at least "
                 f"{2 * len(sentinels)}")
    await bench.pull_records()
    records = [str(record) for record in bench.take_records()]
    bench.expect(not records, f"fault records from a walk with only correctable errors: {records}")
    bench.finish()


# ----------------------------------------------------------------------------
# Rollback of an INSERT whose mask write failed


@cocotb.test()
async def test_insert_rollback_searches_2048(dut):
    """The rollback case of test_device_errors at 2,048 slots and a latency
    of 7: a /32 INSERT at slot 1600 whose WRITE_MASK_VALID the device takes
    but answers with another tag, and whose read-back is lost. Every search
    of the key from the write to the rollback INVALIDATE answers the table
    before the INSERT or FAIL_CLOSED with the fail action."""
    width = len(dut.tcam_cmd_index)
    if width != SLOT_BITS:
        raise AssertionError(f"tcam_cmd_index is {width} bits wide: the top was not built with {SLOTS} slots")
    await device_errors.rollback_searches(dut, "test_insert_rollback_searches_2048", 7, 2052, ("issue",))
