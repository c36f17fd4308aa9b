# Wide (double-slot) rule commands

import random
import time

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import CTRL_SCRUB_ENABLE, DEVICE_LATENCY_MAX, Csr, Descriptor, Reason, Status
from atc_model import AtcModel
from atc_ordering import OrderingChecker
from command_bench import (
    CommandBench,
    RegionSpec,
    RuleSpec,
    acl_rule,
    chain_rule,
    extension,
    moves_from_ops,
    wide_insert,
    wide_read,
    with_misses,
)
from env import EnvTimeout, RamAccess
from env.fault_bench import REGION_DEGRADED, REGION_FAIL_CLOSED, FaultBench
from env.read_log import ReadLog
from env.records import (
    KEY_MASK,
    KEY_WIDTH,
    STATUS_FRAMING,
    WIDE_KEY_MASK,
    Counter,
    FaultCode,
    RepairOutcome,
    TcamField,
    TcamOp,
    wide_beats,
)

CLOCK_HZ = 64_000_000
WIDE_WIDTH = 2 * KEY_WIDTH

# Counters that a clean wide command may not touch
QUIET_COUNTERS = (Counter.KEY_PARITY, Counter.SEARCH_DEVICE_ERROR, Counter.EXTRA_RSP,
                  Counter.WRONG_TAG, Counter.FRAMING)


def wide_region(region, base, size, key_width=WIDE_WIDTH):
    return RegionSpec(region, base=base, size=size, key_width=key_width, acl=True, wide=True,
                      default_action=0xD0000000 + region, fail_action=0xF0000000 + region)


def narrow_acl_region(region, base, size, key_width=104):
    return RegionSpec(region, base=base, size=size, key_width=key_width, acl=True,
                      default_action=0xD0000000 + region, fail_action=0xF0000000 + region)


def route_region(region, base, size, key_width=32):
    return RegionSpec(region, base=base, size=size, key_width=key_width,
                      default_action=0xD0000000 + region, fail_action=0xF0000000 + region)


def wide_rule(table, handle, priority, key, mask, action, rng=None, key_width=WIDE_WIDTH):
    """A wide ACL rule whose probe key sets random bits where the mask is zero."""
    field = (1 << key_width) - 1
    rule = RuleSpec(table, handle, key & mask & field, mask & field, action, priority, wide=True)
    free = ~rule.mask & field
    rule.probe_key = rule.key | ((rng.getrandbits(key_width) if rng else 0) & free)
    return rule


def random_mask(rng, key_width=WIDE_WIDTH, wild_share=0.3):
    """A mask with whole bytes left out at random, in both halves."""
    mask = 0
    for byte in range(0, key_width, 8):
        if rng.random() >= wild_share:
            mask |= 0xFF << byte
    return mask & ((1 << key_width) - 1)


def random_wide_rules(rng, table, first_handle, priorities, key_width=WIDE_WIDTH):
    rules = []
    for number, priority in enumerate(priorities):
        mask = random_mask(rng, key_width)
        rules.append(wide_rule(table, first_handle + number, priority, rng.getrandbits(key_width),
                               mask, 0x50000000 | (table << 20) | (first_handle + number), rng,
                               key_width))
    return rules


def wide_misses(rng, table, count, key_width=WIDE_WIDTH):
    """Wide keys with a fixed top byte that no random rule is likely to hold."""
    return [(rng.getrandbits(key_width) | (0xA5 << (key_width - 8))) & ((1 << key_width) - 1)
            for _ in range(count)]


def wide_pool(rules, misses=(), table=None, gaps=(0,), rng=None):
    """Pool of the two beats of a search for every rule's probe key and every
    miss key, each pair with a gap from gaps between its beats."""
    rng = rng or random.Random(1)
    entries = []
    for rule in rules:
        entries += wide_beats(rule.probe_key, rule.table, gap=rng.choice(gaps))
    for key in misses:
        entries += wide_beats(key, table, gap=rng.choice(gaps))
    return entries


def pool_keys(bench, rules=(), misses=(), table=None, narrow=()):
    """Keep the model's answers for these keys in every table version."""
    keys = [(rule.table, rule.probe_key) for rule in rules]
    keys += [(table, key) for key in misses]
    keys += [(entry.table, entry.key) for entry in narrow]
    bench.model.set_key_pool(keys)


def flat(groups):
    return [item for group in groups for item in group]


def wide_command(command, extension_entry):
    """The model's view of a wide INSERT: one command with a 280-bit key."""
    from atc_model import WideCommand

    return WideCommand.join(command, extension_entry)


async def counters(bench):
    return await bench.env.read_counters()


def deltas(before, after):
    return [(new - old) & 0xFFFFFFFF for new, old in zip(after, before)]


def reason_names(completions):
    names = []
    for cpl in completions:
        try:
            names.append(Reason(cpl.reason).name)
        except ValueError:
            names.append(f"0x{cpl.reason:02x}")
    return names


async def expect_run(bench, descriptors, reasons, label, pool=None, **kwargs):
    """Run a batch and require the given reason for each ring entry, besides
    the model's own checks."""
    cpls = await bench.run(descriptors, pool=pool, label=label, **kwargs)
    wanted = [reason.name for reason in reasons]
    seen = reason_names(cpls)
    bench.expect(seen == wanted, f"{label}: reasons {seen}, expected {wanted}")
    return cpls


def check_pair_completions(bench, label, command, extension_cpl, index):
    """An EXTENSION's completion repeats its command's reason, handle, slot and
    moves, with opcode 7 and its own ring index."""
    seen = (extension_cpl.opcode, extension_cpl.reason, extension_cpl.handle, extension_cpl.slot,
            extension_cpl.moves, extension_cpl.index)
    wanted = (0x07, command.reason, command.handle, command.slot, command.moves, index)
    bench.expect(seen == wanted, f"{label}: EXTENSION completion (opcode, reason, handle, slot, "
                 f"moves, index) {seen}, expected {wanted}")


def check_lookup_counters(bench, label, delta):
    """SEARCHES counts every request, FRAMING every FRAMING result and
    WIDE_SEARCHES every good pair, all against the batch just read."""
    requests = bench.last_requests
    framing = sum(1 for request, _ in requests if request.framing)
    wide = sum(1 for request, _ in requests if request.wide)
    bench.expect(delta[Counter.SEARCHES] == len(requests),
                 f"{label}: SEARCHES moved by {delta[Counter.SEARCHES]}, {len(requests)} requests")
    bench.expect(delta[Counter.FRAMING] == framing,
                 f"{label}: FRAMING moved by {delta[Counter.FRAMING]}, {framing} FRAMING results")
    bench.expect(delta[Counter.WIDE_SEARCHES] == wide,
                 f"{label}: WIDE_SEARCHES moved by {delta[Counter.WIDE_SEARCHES]}, {wide} wide pairs")
    statuses = sum(1 for _, result in requests if result.status == STATUS_FRAMING)
    bench.expect(statuses == framing, f"{label}: {statuses} FRAMING results seen, {framing} expected")
    return len(requests), wide, framing


async def searched_run(bench, descriptors, pool, label, rate=1.0, random_order=True, **kwargs):
    """A batch with searches on, and the lookup counters checked against it."""
    before = await counters(bench)
    device_before = bench.env.device.stats()
    cpls = await bench.run(descriptors, pool=pool, rate=rate, random_order=random_order,
                           label=label, **kwargs)
    delta = deltas(before, await counters(bench))
    device_after = bench.env.device.stats()
    requests, wide, framing = check_lookup_counters(bench, label, delta)
    issued = device_after.search_wide - device_before.search_wide
    bench.expect(issued == wide, f"{label}: device saw {issued} SEARCH_WIDE, {wide} wide pairs")
    bench.log.info("%s: %d requests checked, %d wide, %d FRAMING", label, requests, wide, framing)
    return cpls


async def wide_search(bench, pool, count, label):
    """Searches with no command running, checked like any batch."""
    before = await counters(bench)
    await bench.search(pool, count=count, random_order=True)
    check_lookup_counters(bench, label, deltas(before, await counters(bench)))


# ----------------------------------------------------------------------------
# Every command on a wide region


@cocotb.test()
async def test_wide_insert_read_modify_delete_flush(dut):
    """Wide INSERT and READ as two ring entries, MODIFY_ACTION and DELETE as
    one, and FLUSH_REGION of the wide region, with wide and narrow searches
    on every cycle. Every completion, the device words of both slots, USED and
    every search are checked against the model."""
    bench = CommandBench(dut, "test_wide_insert_read_modify_delete_flush", latency=7, seed=301)
    rng = bench.rng
    wide = wide_region(2, base=512, size=64)
    narrow = narrow_acl_region(1, base=256, size=64)
    rules = random_wide_rules(rng, wide.region, 3000, [0, 0, 1, 2, 2, 3, 4, 5, 6, 7])
    narrow_rules = [acl_rule(narrow.region, 3100 + n, n, 0x3000 + n, 0x31000000 + n) for n in range(4)]
    misses = wide_misses(rng, wide.region, 4)
    pool = wide_pool(rules, misses, wide.region, gaps=(0, 0, 1, 3), rng=rng)
    pool += [rule.entry() for rule in narrow_rules]
    pool += wide_beats(rules[0].probe_key, wide.region, bad_first=True)
    pool += wide_beats(rules[1].probe_key, wide.region, bad_second=True)
    await bench.bring_up([wide, narrow])
    pool_keys(bench, rules, misses, wide.region, [rule.entry() for rule in narrow_rules])
    bench.enable_op_checks()

    # Inserts, each wide one a command and its EXTENSION
    descriptors = flat(rule.insert_entries() for rule in rules) + [r.insert() for r in narrow_rules]
    cpls = await searched_run(bench, descriptors, pool, "insert 10 wide and 4 narrow rules")
    bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
    bench.expect(not bad, f"inserts refused {bad}")
    for number in range(len(rules)):
        check_pair_completions(bench, f"insert handle {rules[number].handle}", cpls[2 * number],
                               cpls[2 * number + 1], cpls[2 * number].index + 1)
        bench.expect(cpls[2 * number].slot % 2 == 0, f"wide rule at odd slot {cpls[2 * number]}")
    await bench.check_device()
    await bench.check_usage([wide.region, narrow.region])
    await bench.read_all()

    # READ of one rule: the command carries the head halves, the EXTENSION the tails
    cpls = await bench.run(wide_read(wide.region, rules[3].handle), label="wide READ")
    check_pair_completions(bench, "wide READ", cpls[0], cpls[1], cpls[0].index + 1)
    full_key = (cpls[0].key << KEY_WIDTH) | cpls[1].key
    full_mask = (cpls[0].mask << KEY_WIDTH) | cpls[1].mask
    bench.expect((full_key, full_mask) == (rules[3].key, rules[3].mask),
                 f"wide READ key 0x{full_key:x} mask 0x{full_mask:x}, inserted key "
                 f"0x{rules[3].key:x} mask 0x{rules[3].mask:x}")
    bench.expect(cpls[1].priority == 0 and cpls[1].action == 0,
                 f"wide READ EXTENSION priority {cpls[1].priority} action 0x{cpls[1].action:x}")

    # MODIFY_ACTION and DELETE, one entry each
    await searched_run(bench, [Descriptor.modify(wide.region, rule.handle, 0x5A000000 + n)
                               for n, rule in enumerate(rules[:3])], pool, "modify three actions")
    await searched_run(bench, [rule.delete() for rule in rules[3:6]], pool, "delete three rules")
    await bench.check_device()
    await bench.check_usage([wide.region, narrow.region])
    await bench.read_all()

    # FLUSH_REGION empties both slots of every pair
    bench.check_ops = False
    await searched_run(bench, [Descriptor.flush(wide.region)], pool, "flush the wide region")
    flushed = [op for op in bench.env.device.read_ops() if op.op == TcamOp.INVALIDATE]
    region_slots = set(range(wide.base, wide.base + wide.size))
    bench.expect(region_slots <= {op.index for op in flushed},
                 f"flush invalidated {sorted({op.index for op in flushed})}")
    bench.enable_op_checks()
    for op in flushed:
        bench.invalidated_at[op.index] = op.cycle
    await bench.check_device()
    await bench.check_usage([wide.region, narrow.region])
    used = (await bench.env.region_status(wide.region)) >> 16 & 0x1FFF
    bench.expect(used == 0, f"USED {used} after the flush")
    await searched_run(bench, flat(rule.insert_entries() for rule in rules[:4]), pool,
                       "insert again after the flush")
    await bench.check_device()
    await bench.check_usage([wide.region])
    await bench.read_all()
    bench.finish()


@cocotb.test()
async def test_wide_region_full(dut):
    """A wide region of eight pairs filled out of priority order to its last
    free pair: USED counts two slots a rule, the next wide INSERT is
    REGION_FULL on both entries and changes nothing, and a DELETE makes room
    again."""
    bench = CommandBench(dut, "test_wide_region_full", latency=5, seed=302)
    rng = bench.rng
    region = wide_region(3, base=1024, size=16)
    rules = random_wide_rules(rng, region.region, 3200, [5, 1, 7, 3, 0, 6, 2, 4])
    extra = random_wide_rules(rng, region.region, 3220, [3, 0])
    misses = wide_misses(rng, region.region, 2)
    pool = wide_pool(rules + extra, misses, region.region, rng=rng)
    await bench.bring_up([region])
    pool_keys(bench, rules + extra, misses, region.region)
    bench.enable_op_checks()
    for rule in rules:
        await expect_run(bench, rule.insert_entries(), [Reason.OK] * 2,
                         f"insert priority {rule.priority}", pool=pool)
        await bench.check_usage([region.region])
    used = (await bench.env.region_status(region.region)) >> 16 & 0x1FFF
    bench.expect(used == 16, f"USED {used} with eight wide rules, expected 16")

    cpls = await expect_run(bench, extra[0].insert_entries(), [Reason.REGION_FULL] * 2,
                            "insert into the full region", pool=pool)
    check_pair_completions(bench, "REGION_FULL", cpls[0], cpls[1], cpls[0].index + 1)
    await bench.check_device()
    await bench.check_usage([region.region])
    await expect_run(bench, [rules[2].delete()], [Reason.OK], "delete one rule", pool=pool)
    await expect_run(bench, extra[1].insert_entries(), [Reason.OK] * 2, "insert into the freed pair",
                     pool=pool)
    await expect_run(bench, extra[0].insert_entries(), [Reason.REGION_FULL] * 2,
                     "full again", pool=pool)
    await bench.check_device()
    await bench.check_usage([region.region])
    await bench.read_all()
    bench.finish()


# ----------------------------------------------------------------------------
# EXTENSION pairing


async def pad_to_ring_end(bench):
    """FENCEs up to the last entry of the command ring, so the next two
    entries straddle the wrap."""
    env = bench.env
    pad = (env.cmd_size - 1 - env.cmd_prod % env.cmd_size) % env.cmd_size
    if pad:
        await bench.run([Descriptor.fence()] * pad)


@cocotb.test()
async def test_wide_extension_cases(dut):
    """Every EXTENSION case on a ring of 16 entries, each with the command in
    the last entry and the next entry, posted 300 cycles late, in the first:
    pairs that complete, MISSING_EXTENSION (the next entry then executes
    alone), ORPHAN_EXTENSION, EXTENSION_MISMATCH of handle and of table, fetch
    errors on the command and on the EXTENSION (SLVERR and DECERR) and on a
    narrow entry before an EXTENSION (design review R17), reserved fields of
    both EXTENSION kinds, PREFIX_TOO_LONG and KEY_OUTSIDE_MASK in either half,
    and DUPLICATE_HANDLE and UNKNOWN_HANDLE taken by both entries."""
    bench = CommandBench(dut, "test_wide_extension_cases", latency=6, seed=303)
    rng = bench.rng
    wide = wide_region(2, base=512, size=32)
    short = wide_region(4, base=600, size=16, key_width=200)
    narrow = narrow_acl_region(1, base=256, size=32)
    rules = random_wide_rules(rng, wide.region, 3300, [1, 2, 3, 4])
    narrow_rule = acl_rule(narrow.region, 3350, 1, 0x3350, 0x33500000)
    misses = wide_misses(rng, wide.region, 2)
    pool = wide_pool(rules, misses, wide.region, gaps=(0, 2), rng=rng)
    await bench.bring_up([wide, short, narrow], cmd_log2=4, cpl_log2=4)
    pool_keys(bench, rules, misses, wide.region)
    counts = await counters(bench)
    late = {1: 300}

    cases = []

    def case(label, entries, reasons, **kwargs):
        cases.append((label, entries, reasons, kwargs))

    ok = [Reason.OK] * 2
    case("pair across the wrap", rules[0].insert_entries(), ok)
    case("READ pair across the wrap", rules[0].read_entries(), ok)
    case("MISSING_EXTENSION before a narrow INSERT", rules[1].insert_entries()[:1] + [narrow_rule.insert()],
         [Reason.MISSING_EXTENSION, Reason.OK])
    case("MISSING_EXTENSION before a wide INSERT",
         rules[1].insert_entries()[:1] + rules[1].insert_entries(),
         [Reason.MISSING_EXTENSION, Reason.OK, Reason.OK])
    case("MISSING_EXTENSION of a READ before a FENCE",
         rules[1].read_entries()[:1] + [Descriptor.fence()], [Reason.MISSING_EXTENSION, Reason.OK])
    case("ORPHAN_EXTENSION after a FENCE", [Descriptor.fence(), extension(wide.region, 3399)],
         [Reason.OK, Reason.ORPHAN_EXTENSION])
    case("ORPHAN_EXTENSION after a whole pair",
         rules[2].insert_entries() + [rules[2].insert_entries()[1]],
         [Reason.OK, Reason.OK, Reason.ORPHAN_EXTENSION])
    case("ORPHAN_EXTENSION after a narrow DELETE", [narrow_rule.delete(), extension(narrow.region, 3350)],
         [Reason.OK, Reason.ORPHAN_EXTENSION])
    mismatch_handle = rules[3].insert_entries()
    mismatch_handle[1] = extension(wide.region, rules[3].handle + 1, rules[3].key & KEY_MASK,
                                   rules[3].mask & KEY_MASK)
    case("EXTENSION_MISMATCH of handle", mismatch_handle, [Reason.EXTENSION_MISMATCH] * 2)
    mismatch_table = rules[3].insert_entries()
    mismatch_table[1] = extension(narrow.region, rules[3].handle, rules[3].key & KEY_MASK,
                                  rules[3].mask & KEY_MASK)
    case("EXTENSION_MISMATCH of table", mismatch_table, [Reason.EXTENSION_MISMATCH] * 2)
    case("READ EXTENSION_MISMATCH", [Descriptor.read(wide.region, rules[0].handle),
                                     extension(wide.region, rules[1].handle)],
         [Reason.EXTENSION_MISMATCH] * 2)
    case("SLVERR on the command", rules[3].insert_entries(), [Reason.FETCH_ERROR] * 2, plant=(0,))
    case("DECERR on the EXTENSION", rules[3].insert_entries(), [Reason.FETCH_ERROR] * 2, decerr=(1,))
    case("SLVERR on a READ's EXTENSION", rules[0].read_entries(), [Reason.FETCH_ERROR] * 2,
         plant=(1,))
    case("SLVERR on a narrow entry before an EXTENSION",
         [narrow_rule.insert(), extension(wide.region, rules[3].handle)], [Reason.FETCH_ERROR] * 2,
         plant=(0,))
    reserved_priority = rules[3].insert_entries()
    reserved_priority[1] = extension(wide.region, rules[3].handle, rules[3].key & KEY_MASK,
                                     rules[3].mask & KEY_MASK, priority=1)
    case("EXTENSION priority set", reserved_priority, [Reason.RESERVED_BITS] * 2)
    reserved_action = rules[3].insert_entries()
    reserved_action[1] = extension(wide.region, rules[3].handle, rules[3].key & KEY_MASK,
                                   rules[3].mask & KEY_MASK, action=0x10)
    case("EXTENSION action set", reserved_action, [Reason.RESERVED_BITS] * 2)
    case("READ EXTENSION key set", [Descriptor.read(wide.region, rules[0].handle),
                                    extension(wide.region, rules[0].handle, key=1)],
         [Reason.RESERVED_BITS] * 2)
    case("READ EXTENSION mask set", [Descriptor.read(wide.region, rules[0].handle),
                                     extension(wide.region, rules[0].handle, mask=1 << 139)],
         [Reason.RESERVED_BITS] * 2)
    case("EXTENSION word 4 reserved bit", [
        rules[3].insert_entries()[0], rules[3].insert_entries()[1].copy().set_bit(4, 40)],
        [Reason.RESERVED_BITS] * 2)
    top = (1 << 250) | (1 << 150)
    case("PREFIX_TOO_LONG in the head half", wide_insert(short.region, 3360, top, top, 0x33600000),
         [Reason.PREFIX_TOO_LONG] * 2)
    case("mask bit at KEY_WIDTH", wide_insert(short.region, 3361, 0, 1 << 200, 0x33610000),
         [Reason.PREFIX_TOO_LONG] * 2)
    case("key width 200 holds bit 199", wide_insert(short.region, 3362, 1 << 199, 1 << 199, 0x33620000),
         ok)
    case("KEY_OUTSIDE_MASK in the head half",
         wide_insert(wide.region, 3363, 1 << 200, (1 << 201) | 0xFF, 0x33630000),
         [Reason.KEY_OUTSIDE_MASK] * 2)
    case("KEY_OUTSIDE_MASK in the tail half",
         wide_insert(wide.region, 3364, 1 << 20, (1 << 21) | (0xFF << 200), 0x33640000),
         [Reason.KEY_OUTSIDE_MASK] * 2)
    case("DUPLICATE_HANDLE", rules[0].insert_entries(), [Reason.DUPLICATE_HANDLE] * 2)
    case("UNKNOWN_HANDLE READ", wide_read(wide.region, 3398), [Reason.UNKNOWN_HANDLE] * 2)
    case("pair after the errors", rules[3].insert_entries(), ok)

    fetch_errors = 0
    for label, entries, reasons, kwargs in cases:
        await pad_to_ring_end(bench)
        first_index = bench.env.cmd_prod
        cpls = await expect_run(bench, entries, reasons, label, pool=pool, late=late, **kwargs)
        fetch_errors += len(kwargs.get("plant", ())) + len(kwargs.get("decerr", ()))
        bench.log.info("%s: ring indices %d.. -> %s", label, first_index, reason_names(cpls))
        await bench.check_usage([wide.region, short.region, narrow.region])
    await bench.check_device()
    await bench.read_all()
    delta = deltas(counts, await counters(bench))
    bench.expect(delta[Counter.FETCH_ERRORS] == fetch_errors,
                 f"FETCH_ERRORS moved by {delta[Counter.FETCH_ERRORS]}, {fetch_errors} planted")
    bench.finish()


# ----------------------------------------------------------------------------
# Moves of whole pairs


def beat_coverage(bench, requests, ops, rule):
    """Fraction of the cycles from the first to the last device op in which a
    beat of a request for the rule was taken."""
    if not ops:
        return 0.0, 0
    first, last = ops[0].cycle, ops[-1].cycle
    cycles = {cycle for request, _ in requests
              if request.wide and request.key == rule.probe_key
              for cycle in request.beat_cycles if first - 1 <= cycle <= last}
    span = last - first + 1
    return len(cycles) / span, span


@cocotb.test()
async def test_wide_moves_every_band(dut):
    """A wide region of eight pairs full with one rule in each of eight
    bands. With the top pair free a priority 0 insert moves one pair of each
    band up, and with the bottom pair free a lowest-priority insert moves one
    pair of each band down. Throughout, wide searches for a rule being moved
    go on every cycle, some with their beats split by gaps, and every device
    op and search is checked against the model."""
    bench = CommandBench(dut, "test_wide_moves_every_band", latency=12, seed=304)
    rng = bench.rng
    region = wide_region(5, base=1536, size=16)
    rules = [wide_rule(region.region, 3400 + p, p, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK,
                       0x34000000 + p) for p in range(1, 9)]
    newcomer = wide_rule(region.region, 3410, 0, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK,
                         0x34000010)
    lowest = wide_rule(region.region, 3411, 9, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK,
                       0x34000011)
    everything = rules + [newcomer, lowest]
    pool = wide_pool(everything, rng=rng)
    await bench.bring_up([region])
    pool_keys(bench, everything)
    bench.enable_op_checks()
    for first in range(0, len(rules), 4):
        await bench.run(flat(rule.insert_entries() for rule in rules[first:first + 4]), pool=pool,
                        label=f"fill {first}")
    await bench.check_device()
    await bench.run([rules[7].delete()], pool=pool, label="free the top pair")

    for label, rule, moved, direction, gaps in (
            ("up through every band", newcomer, rules[3], "up", (0,)),
            ("down through every band, split beats", lowest, rules[4], "down", (0, 2, 5))):
        if direction == "down":
            await bench.run([newcomer.delete()], pool=pool, label="free the bottom pair")
        command, ext = rule.insert_entries()
        free, plans, _ = bench.model.insert_plans(region.region, wide_command(command, ext))
        shown = [(plan.direction, len(plan.moves), plan.slot) for plan in plans]
        bench.log.info("%s: model plans %s, free in the window %s", label, shown, free[:4])
        bench.expect(not free and any(p.direction == direction and len(p.moves) == 7 for p in plans),
                     f"{label}: the table was not built as planned: {shown}")
        searched = flat(wide_pool([moved], gaps=(gap,)) for gap in gaps)
        cpls = await searched_run(bench, [command, ext], searched, label, random_order=False)
        bench.expect(cpls[0].reason == Reason.OK and cpls[0].moves == 7,
                     f"{label}: {cpls[0]}, expected OK with 7 moves")
        share, span = beat_coverage(bench, bench.last_requests, bench.last_ops, moved)
        bench.log.info("%s: beats for the moved rule in %.3f of the %d cycles of the moves", label,
                       share, span)
        if gaps == (0,):
            bench.expect(share >= 15 / 16 - 0.03,
                         f"{label}: beats in only {share:.3f} of the move cycles")
        await bench.check_device()
        await bench.check_usage([region.region])
    await bench.read_all()
    moves = await bench.env.read_counter(Counter.MOVES)
    bench.expect(moves == bench.model.moves_done,
                 f"MOVES counter {moves}, completions report {bench.model.moves_done}")
    bench.finish()


# ----------------------------------------------------------------------------
# Device errors on pair writes


async def faulted_wide_insert(bench, entries, pool, arm, label, unsettled=None):
    """One wide INSERT with a device fault armed and searches on; returns the
    command's completion, counter deltas, fault records and device ops.
    unsettled, as (region, rule, head), names the pair whose committing head
    WRITE_MASK_VALID may fail, so that searches that hit it before the outcome
    is settled may fail closed."""
    env = bench.env
    await env.drain_faults()
    before = await env.read_counters()
    bench.check_device_ops(f"{label}: before")
    await arm(env.device)
    await bench.start_searches(pool)
    indices = bench.next_indices(len(entries))
    submit_cycle = env.cycle
    completions = await env.run_commands(entries)
    collect_cycle = env.cycle
    await bench.stop_searches()
    ops = [op for op in env.device.read_ops() if op.op != TcamOp.READ]
    if unsettled is not None:
        region, rule, head = unsettled
        bench.settle_failed_write(ops, region, head, rule.key, rule.mask, collect_cycle, wide=True)
    bench.check_completions(entries, indices, completions, submit_cycle, collect_cycle,
                            device_fault=True, moves_seen=moves_from_ops(ops, wide=True))
    bench.expected_ops = []
    bench.fail(bench.checker.check())
    after = await env.read_counters()
    faults = await env.drain_faults()
    pending = env.device.pending()
    if pending:
        bench.fail([f"{label}: injected fault never fired (pending 0x{pending:x})"])
        await env.device.clear_faults()
    for op in ops:
        if op.op == TcamOp.INVALIDATE and op.performed:
            bench.invalidated_at[op.index] = op.cycle
    bench.log.info("%s: %s, faults [%s], ops %s", label, completions[0],
                   ", ".join(str(record) for record in faults),
                   [(op.op.name, op.index, op.performed) for op in ops])
    return completions, deltas(before, after), faults, ops


def pair_write(head):
    return [(TcamOp.WRITE_DATA, head + 1), (TcamOp.WRITE_MASK_VALID, head + 1),
            (TcamOp.WRITE_DATA, head), (TcamOp.WRITE_MASK_VALID, head)]


def pair_invalidate(head):
    return [(TcamOp.INVALIDATE, head), (TcamOp.INVALIDATE, head + 1)]


async def check_one_update_error(bench, region, label, cpls, delta, faults, expected_moves, searched):
    """Check a wide INSERT that met one update device error and left its region healthy: the
    completions, the counters and fault record, the region status, the device, the usage, a
    READ of every handle and searches of the region's rules."""
    if len(cpls) > 1:
        check_pair_completions(bench, label, cpls[0], cpls[1], cpls[0].index + 1)
    bench.expect(delta[Counter.UPDATE_DEVICE_ERROR] == 1 and delta[Counter.MOVES] == expected_moves,
                 f"{label}: UPDATE_DEVICE_ERROR {delta[Counter.UPDATE_DEVICE_ERROR]}, MOVES "
                 f"{delta[Counter.MOVES]}, expected 1 and {expected_moves}")
    codes = [record.code for record in faults]
    bench.expect(codes == [FaultCode.UPDATE_DEVICE_ERROR],
                 f"{label}: fault records {[str(record) for record in faults]}")
    status = await bench.env.region_status(region)
    bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                 f"{label}: REGION_STATUS 0x{status:x}")
    await bench.check_device()
    await bench.check_usage([region])
    await bench.read_all(label=f"{label}: READ of every handle")
    await wide_search(bench, searched, 300, f"{label}: searches after")


@cocotb.test()
async def test_wide_device_errors(dut):
    """Device parity errors on a wide move and insert: the tail's and the
    head's WRITE_MASK_VALID of a duplicate pair (taken or not) roll the move
    back, invalidating the target's tail and then its head, with the source
    pair valid, a failed first INVALIDATE of the source's head or tail is
    reissued, and the insert's own committing head WRITE_MASK_VALID completes
    OK with no further write when the read-back shows it took effect and
    DEVICE_ERROR with the tail and then the head invalidated when it did
    not."""
    bench = CommandBench(dut, "test_wide_device_errors", latency=7, seed=305)
    env = bench.env
    rng = bench.rng
    regions = [wide_region(r, base=64 * r, size=8) for r in range(8)]
    fills = [[wide_rule(spec.region, 3500 + 10 * spec.region + p, p, rng.getrandbits(WIDE_WIDTH),
                        WIDE_KEY_MASK, 0x35000000 + 0x100 * spec.region + p) for p in range(1, 5)]
             for spec in regions]
    tops = [wide_rule(spec.region, 3590 + spec.region, 0, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK,
                      0x35900000 + spec.region) for spec in regions]
    everything = flat(fills) + tops
    pool = wide_pool(everything, rng=rng)
    await bench.bring_up(regions)
    pool_keys(bench, everything)
    bench.enable_op_checks()
    await bench.run(flat(rule.insert_entries() for rule in flat(fills)), pool=pool, label="fill")
    await bench.check_device()
    for spec, rules in zip(regions, fills):
        await bench.run([rules[3].delete()], pool=pool, label=f"region {spec.region}: free the top")

    variants = (
        ("tail WRITE_MASK_VALID of the duplicate, discarded", "tail", False),
        ("tail WRITE_MASK_VALID of the duplicate, performed", "tail", True),
        ("head WRITE_MASK_VALID of the duplicate, discarded", "head", False),
        ("head WRITE_MASK_VALID of the duplicate, performed", "head", True),
        ("source head INVALIDATE, once", "source head", False),
        ("source tail INVALIDATE, once", "source tail", False),
    )
    for spec, rules, top, (label, where, perform) in zip(regions, fills, tops, variants):
        entries = top.insert_entries()
        _, plans, _ = bench.model.insert_plans(spec.region, wide_command(*entries))
        bench.expect(len(plans) == 1 and len(plans[0].moves) == 3 and plans[0].direction == "up",
                     f"{label}: plans {[(p.direction, len(p.moves)) for p in plans]}")
        plan = plans[0]
        (first_source, first_target), (source, target) = plan.moves[0], plan.moves[1]
        keys = [moved for moved in rules[:3] + [top]]
        searched = wide_pool(keys, rng=rng)

        def arm(device, where=where, perform=perform, source=source, target=target):
            if where == "tail":
                return device.force_parity(op=TcamOp.WRITE_MASK_VALID, perform=perform,
                                           index=target + 1)
            if where == "head":
                return device.force_parity(op=TcamOp.WRITE_MASK_VALID, perform=perform, index=target)
            slot = source if where == "source head" else source + 1
            return device.force_parity(op=TcamOp.INVALIDATE, perform=False, index=slot)

        cpls, delta, faults, ops = await faulted_wide_insert(bench, entries, searched, arm, label)
        seen = [(op.op, op.index) for op in ops]
        before_fault = pair_write(first_target) + pair_invalidate(first_source)
        if where in ("tail", "head"):
            bench.expect(cpls[0].reason == Reason.DEVICE_ERROR and cpls[0].moves == 1,
                         f"{label}: {cpls[0]}, expected DEVICE_ERROR with 1 move")
            written = pair_write(target)[:2 if where == "tail" else 4]
            head = before_fault + written
            rest = seen[len(head):]
            bench.expect(seen[:len(head)] == head,
                         f"{label}: device ops {seen[:len(head)]}, expected {head}")
            rollback = [(TcamOp.INVALIDATE, target + 1), (TcamOp.INVALIDATE, target)]
            bench.expect(rest == rollback,
                         f"{label}: rollback ops {rest}, expected INVALIDATE of {target + 1} and "
                         f"then {target}")
            expected_moves = 1
        else:
            bench.expect(cpls[0].reason == Reason.OK and cpls[0].moves == 3,
                         f"{label}: {cpls[0]}, expected OK with 3 moves")
            failed = source if where == "source head" else source + 1
            repeats = [(op.op, op.index) for op in ops if op.op == TcamOp.INVALIDATE and op.index == failed]
            bench.expect(len(repeats) == 2, f"{label}: {len(repeats)} INVALIDATEs of slot {failed}, "
                         "expected a failed one and its reissue")
            expected_moves = 3
        await check_one_update_error(bench, spec.region, label, cpls, delta, faults, expected_moves,
                                     searched)

    # The insert's own committing head write, taken by the device or not
    for spec, rules, perform in ((regions[6], fills[6], True), (regions[7], fills[7], False)):
        label = f"committing head WRITE_MASK_VALID {'taken' if perform else 'not taken'}"
        gone = rules[1]
        await bench.run([gone.delete()], pool=pool, label=f"{label}: free the pair of priority 2")
        head = bench.model.rules[spec.region].get(rules[0].handle).slot + 2
        again = wide_rule(spec.region, gone.handle + 100, 2, rng.getrandbits(WIDE_WIDTH),
                          WIDE_KEY_MASK, 0x35A00000 + spec.region)
        pool_keys(bench, everything + [again])

        def arm_commit(device, perform=perform, head=head):
            return device.force_parity(op=TcamOp.WRITE_MASK_VALID, perform=perform, index=head)

        searched = wide_pool([again, rules[0], rules[2]], rng=rng)
        cpls, delta, faults, ops = await faulted_wide_insert(bench, again.insert_entries(), searched,
                                                             arm_commit, label,
                                                             unsettled=(spec.region, again, head))
        wanted = Reason.OK if perform else Reason.DEVICE_ERROR
        bench.expect(cpls[0].reason == wanted and cpls[0].moves == 0,
                     f"{label}: {cpls[0]}, expected {wanted.name} with no move")
        seen = [(op.op, op.index) for op in ops]
        bench.expect(seen[:4] == pair_write(head), f"{label}: device ops {seen[:4]}, expected "
                     f"{pair_write(head)}")
        # The head reads back invalid and the pair is rolled back, tail first,
        # or it reads back valid and nothing follows
        rollback = [] if perform else [(TcamOp.INVALIDATE, head + 1), (TcamOp.INVALIDATE, head)]
        bench.expect(seen[4:] == rollback,
                     f"{label}: ops after the failed commit {seen[4:]}, expected {rollback}")
        await bench.check_device()
        await bench.check_usage([spec.region])
        await wide_search(bench, searched, 300, f"{label}: searches after")
    bench.finish()


@cocotb.test()
async def test_wide_write_faults(dut):
    """The parity flag on each device write of a pair that the other device
    error tests leave out: the tail's WRITE_DATA, the tail's WRITE_MASK_VALID
    and the head's WRITE_DATA of an INSERT into a free pair, and the tail's and
    the head's WRITE_DATA of the duplicate pair of a move. Each INSERT
    completes DEVICE_ERROR, the writes stop at the failed one, both slots of
    the target pair are invalidated, the tail first, a move's source pair
    stays valid, and the region is neither degraded nor fail-closed."""
    bench = CommandBench(dut, "test_wide_write_faults", latency=5, seed=306)
    env = bench.env
    rng = bench.rng
    variants = (
        ("tail WRITE_DATA of an insert, discarded", "insert", 0, False),
        ("tail WRITE_MASK_VALID of an insert, performed", "insert", 1, True),
        ("head WRITE_DATA of an insert, performed", "insert", 2, True),
        ("tail WRITE_DATA of the duplicate, performed", "move", 0, True),
        ("head WRITE_DATA of the duplicate, discarded", "move", 2, False),
    )
    regions = [wide_region(r, base=64 * r, size=8) for r in range(len(variants))]
    fills = [[wide_rule(spec.region, 3700 + 10 * spec.region + p, p, rng.getrandbits(WIDE_WIDTH),
                        WIDE_KEY_MASK, 0x37000000 + 0x100 * spec.region + p) for p in range(1, 5)]
             for spec in regions]
    news = [wide_rule(spec.region, 3790 + spec.region, 0 if kind == "move" else 2,
                      rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x37900000 + spec.region)
            for spec, (_, kind, _, _) in zip(regions, variants)]
    everything = flat(fills) + news
    pool = wide_pool(everything, rng=rng)
    await bench.bring_up(regions)
    pool_keys(bench, everything)
    bench.enable_op_checks()
    await bench.run(flat(rule.insert_entries() for rule in flat(fills)), pool=pool, label="fill")
    await bench.check_device()

    # Free the pair of priority 2 for an insert, or the last pair for a move
    for spec, rules, (label, kind, _, _) in zip(regions, fills, variants):
        gone = rules[1] if kind == "insert" else rules[3]
        await bench.run([gone.delete()], pool=pool, label=f"{label}: free a pair")

    for spec, rules, new, (label, kind, step, perform) in zip(regions, fills, news, variants):
        entries = new.insert_entries()
        free, plans, _ = bench.model.insert_plans(spec.region, wide_command(*entries))
        if kind == "insert":
            bench.expect(len(free) == 1 and not plans, f"{label}: free {free}, plans {plans}")
            target = free[0] if free else 0
            before_fault = []
            expected_moves = 0
        else:
            bench.expect(len(plans) == 1 and len(plans[0].moves) == 3 and plans[0].direction == "up",
                         f"{label}: plans {[(p.direction, len(p.moves)) for p in plans]}")
            (first_source, first_target), (_, target) = plans[0].moves[0], plans[0].moves[1]
            before_fault = pair_write(first_target) + pair_invalidate(first_source)
            expected_moves = 1
        fault_op, fault_slot = pair_write(target)[step]
        searched = wide_pool(rules + [new], rng=rng)

        def arm(device, fault_op=fault_op, fault_slot=fault_slot, perform=perform):
            return device.force_parity(op=fault_op, perform=perform, index=fault_slot)

        bench.log.info("%s: parity flag on %s of slot %d", label, fault_op.name, fault_slot)
        cpls, delta, faults, ops = await faulted_wide_insert(bench, entries, searched, arm, label)
        seen = [(op.op, op.index) for op in ops]
        bench.expect(cpls[0].reason == Reason.DEVICE_ERROR and cpls[0].moves == expected_moves,
                     f"{label}: {cpls[0]}, expected DEVICE_ERROR with {expected_moves} moves")
        written = before_fault + pair_write(target)[:step + 1]
        rest = seen[len(written):]
        bench.expect(seen[:len(written)] == written,
                     f"{label}: device ops {seen[:len(written)]}, expected {written}")
        rollback = [(TcamOp.INVALIDATE, target + 1), (TcamOp.INVALIDATE, target)]
        bench.expect(rest == rollback,
                     f"{label}: rollback ops {rest}, expected INVALIDATE of {target + 1} and then {target}")
        await check_one_update_error(bench, spec.region, label, cpls, delta, faults, expected_moves,
                                     searched)
    bench.finish()


# ----------------------------------------------------------------------------
# Scrub and shadow soft errors


async def wait_fault_records(bench, predicate, count, limit, poll=512):
    found = []
    start = bench.env.cycle
    while len(found) < count:
        found += [record for record in await bench.pull_records() if predicate(record)]
        if len(found) >= count:
            break
        if bench.env.cycle - start > limit:
            bench.fail([f"{len(found)} of {count} fault records within {limit} cycles"])
            break
        await ClockCycles(bench.dut.clk, poll)
    return found


@cocotb.test()
async def test_wide_scrub_repairs(dut):
    """Corruptions of the head and of the tail of live pairs and of free
    pairs, all made at once: each is found and repaired within one scrub pass,
    a live half by rewriting its pair, and the device is clean after."""
    bench = FaultBench(dut, "test_wide_scrub_repairs", latency=6, seed=306, budget=6_000_000)
    rng = bench.rng
    region = wide_region(2, base=512, size=32)
    rules = random_wide_rules(rng, region.region, 3600, [1, 2, 3, 4, 5, 6])
    await bench.bring_up([region])
    pool_keys(bench, rules)
    await bench.enable_interrupts()
    await bench.run(flat(rule.insert_entries() for rule in rules), label="rules")
    await bench.pull_records()
    bench.take_records()
    await bench.set_scrub(True)
    start = bench.env.cycle
    last = await bench.env.read_counter(Counter.SCRUB_PASSES)
    while (await bench.env.read_counter(Counter.SCRUB_PASSES)) - last < 2:
        await ClockCycles(dut.clk, 1024)
        if bench.env.cycle - start > 400_000:
            raise AssertionError("no two scrub passes within 400,000 cycles")
    pass_cycles = (bench.env.cycle - start) // 2
    await bench.pull_records()
    clean = bench.take_records()
    bench.expect(not clean, f"clean wide table: fault records {[str(r) for r in clean]}")

    heads = sorted(bench.model.rules[region.region][rule.handle].slot for rule in rules)
    free_heads = [slot for slot in range(region.base, region.base + region.size, 2) if slot not in heads]
    picks = [
        dict(slot=heads[0], live=True, field=TcamField.DATA, bit=rng.randrange(140), what="live head data"),
        dict(slot=heads[1] + 1, live=True, field=TcamField.MASK, bit=rng.randrange(140), what="live tail mask"),
        dict(slot=heads[2] + 1, live=True, field=TcamField.PARITY, bit=0, what="live tail parity bit"),
        dict(slot=free_heads[0], live=False, field=TcamField.VALID, bit=0, what="free head valid"),
        dict(slot=free_heads[1] + 1, live=False, field=TcamField.VALID, bit=0, what="free tail valid"),
    ]
    before = await bench.counters()
    corrupted_at = bench.env.cycle
    for pick in picks:
        await bench.env.device.flip(pick["slot"], pick["field"], pick["bit"])
        bench.log.info("corrupted slot %d (%s)", pick["slot"], pick["what"])
    slots = {pick["slot"] for pick in picks}
    repairs = await wait_fault_records(
        bench, lambda r: r.code == FaultCode.SCRUB_REPAIR and (r.slot in slots or r.slot + 1 in slots),
        len(picks), pass_cycles + 20_000)
    took = bench.env.cycle - corrupted_at
    bench.log.info("%d repairs within %d cycles, a pass takes %d", len(repairs), took, pass_cycles)
    bench.expect(took <= pass_cycles + 20_000, f"repairs took {took} cycles, a pass {pass_cycles}")
    await ClockCycles(dut.clk, 500)
    await bench.pull_records()
    records = bench.take_records()
    for pick in picks:
        slot = pick["slot"]
        mismatches = [r for r in records if r.code == FaultCode.SCRUB_MISMATCH and r.slot == slot]
        bench.expect(len(mismatches) == 1, f"{pick['what']}: {len(mismatches)} SCRUB_MISMATCH for "
                     f"slot {slot}")
        outcome = RepairOutcome.REWRITTEN if pick["live"] else RepairOutcome.INVALIDATED
        done = [r for r in repairs if r.slot in (slot, slot - slot % 2)]
        bench.expect(any(r.detail == outcome for r in done),
                     f"{pick['what']}: repair records {[str(r) for r in done]}, expected {outcome.name}")
    delta = bench.deltas(before, await bench.counters())
    bench.expect(delta[Counter.SCRUB_MISMATCHES] == len(picks) and delta[Counter.SCRUB_REPAIRS] == len(picks),
                 f"SCRUB_MISMATCHES {delta[Counter.SCRUB_MISMATCHES]}, SCRUB_REPAIRS "
                 f"{delta[Counter.SCRUB_REPAIRS]}, expected {len(picks)} each")
    for slot in sorted(slots | {slot ^ 1 for slot in slots}):
        await bench.check_slot_clean("after the repairs", slot)
    await bench.check_device()
    await bench.read_all()
    await wide_search(bench, wide_pool(rules, rng=rng), 400, "searches after the repairs")
    bench.finish()


@cocotb.test()
async def test_wide_shadow_soft_errors(dut):
    """Single-bit errors in a head and a tail shadow entry are corrected and
    counted, and READ returns both halves. A double-bit error in a tail entry
    is reported as ECC_SHADOW once while it stays unreadable, degrades the
    region, and FLUSH_REGION recovers it."""
    bench = FaultBench(dut, "test_wide_shadow_soft_errors", latency=5, seed=307, budget=6_000_000)
    env = bench.env
    rng = bench.rng
    region = wide_region(2, base=512, size=32)
    rules = random_wide_rules(rng, region.region, 3700, [1, 2, 3, 4])
    await bench.bring_up([region])
    pool_keys(bench, rules)
    await bench.run(flat(rule.insert_entries() for rule in rules), label="rules")
    await bench.pull_records()
    bench.take_records()
    before = await bench.counters()

    heads = [bench.model.rules[region.region][rule.handle].slot for rule in rules]
    await bench.ram_single(RamAccess.SHADOW, heads[0], bit=3)
    await bench.ram_single(RamAccess.SHADOW, heads[1] + 1, bit=5)
    await bench.read_all(label="READ after single-bit errors")
    await bench.set_scrub(True)
    await ClockCycles(dut.clk, 60_000)
    await bench.set_scrub(False)
    delta = bench.deltas(before, await bench.counters())
    bench.expect(delta[Counter.ECC_CORRECTED] >= 2 and delta[Counter.ECC_UNCORRECTABLE] == 0,
                 f"ECC_CORRECTED {delta[Counter.ECC_CORRECTED]}, ECC_UNCORRECTABLE "
                 f"{delta[Counter.ECC_UNCORRECTABLE]}")
    await bench.pull_records()
    records = bench.take_records()
    bench.expect(not records, f"fault records for single-bit errors: {[str(r) for r in records]}")
    status = await env.region_status(region.region)
    bench.expect(status & REGION_DEGRADED == 0, f"REGION_STATUS 0x{status:x} after corrected errors")

    # An uncorrectable tail entry
    tail = heads[2] + 1
    await bench.ram_double(RamAccess.SHADOW, tail)
    await bench.set_scrub(True)
    found = await wait_fault_records(bench, lambda r: r.code in (FaultCode.ECC_SHADOW,
                                                                 FaultCode.SCRUB_UNREADABLE), 1,
                                     700_000)
    uncorrectable = await env.read_counter(Counter.ECC_UNCORRECTABLE)
    passes = await env.read_counter(Counter.SCRUB_PASSES)
    seen_at = [(bench.env.cycle, str(record)) for record in found]
    for _ in range(20):
        await ClockCycles(dut.clk, 10_000)
        seen_at += [(bench.env.cycle, str(record)) for record in await bench.pull_records()]
    await bench.set_scrub(False)
    passes = (await env.read_counter(Counter.SCRUB_PASSES) - passes) & 0xFFFFFFFF
    uncorrectable = (await env.read_counter(Counter.ECC_UNCORRECTABLE) - uncorrectable) & 0xFFFFFFFF
    bench.log.info("uncorrectable tail entry: %d more scrub passes, ECC_UNCORRECTABLE moved by %d, "
                   "records popped %s", passes, uncorrectable, seen_at)
    records = bench.take_records()
    shadow = [r for r in records if r.code == FaultCode.ECC_SHADOW]
    bench.expect(len(shadow) == 1 and shadow[0].slot == tail,
                 f"ECC_SHADOW records {[str(r) for r in shadow]}, expected one for slot {tail}")

    # The scrub reports the slot once and hands it to a repair that is skipped
    unreadable = [r for r in records if r.code == FaultCode.SCRUB_UNREADABLE]
    skipped = [r for r in records if r.code == FaultCode.SCRUB_REPAIR and r.slot == tail
               and r.detail == RepairOutcome.SKIPPED]
    bench.expect(len(unreadable) == 1 and unreadable[0].slot == tail and skipped,
                 f"SCRUB_UNREADABLE records {[str(r) for r in unreadable]} and SKIPPED repairs "
                 f"{[str(r) for r in skipped]}, expected one SCRUB_UNREADABLE for slot {tail} and "
                 "its repair skipped")
    bench.expect(passes >= 1 and uncorrectable >= 1,
                 f"{passes} scrub passes and {uncorrectable} more uncorrectable reads after the "
                 "first report, expected later detections to be counted")
    status = await env.region_status(region.region)
    bench.expect(status & REGION_DEGRADED, f"REGION_STATUS 0x{status:x}, expected degraded")
    bench.model.set_region_flags(region.region, degraded=True,
                                 fail_closed=bool(status & REGION_FAIL_CLOSED))
    cpls = await bench.run([Descriptor.flush(region.region)], label="FLUSH_REGION recovers")
    status = await env.region_status(region.region)
    bench.expect(cpls[0].reason == Reason.OK and status & 0x3 == 0,
                 f"flush {cpls[0]}, REGION_STATUS 0x{status:x}")
    await bench.run(flat(rule.insert_entries() for rule in rules), label="rules again")
    await bench.check_device()
    await bench.read_all()
    bench.finish()


# ----------------------------------------------------------------------------
# Reset inside a pair move or a pair repair


def check_across_reset(bench, batch, old_model, old_checker, label):
    """Check a batch of searches that a reset cut: requests issued before the
    reset against the old model (those whose result was due after the reset
    may be lost), and the rest against the new one."""
    from atc_pairing import BeatPairer

    latency = bench.env.latency
    resets = batch.resets
    if len(resets) != 1:
        bench.fail([f"{label}: {len(resets)} resets in the search log"])
        return
    reset = resets[0]
    pairer = BeatPairer(lambda cycle, table: (
        old_model if cycle < reset else bench.model).config_at(cycle, table))
    requests = []
    for item in batch.beat_stream():
        requests += pairer.push(item)

    # A first beat held at the end stays held for the next batch
    bench.pairer = BeatPairer(lambda cycle, table: bench.model.config_at(cycle, table))
    bench.pairer.held = pairer.held
    by_cycle = {result.cycle: result for result in batch.results}
    lost = 0
    for request in requests:
        result = by_cycle.pop(request.result_cycle(latency), None)
        before = request.issue_cycle < reset
        if result is None and before and request.result_cycle(latency) >= reset:
            lost += 1
            continue
        if result is None or result.tag != request.tag:
            bench.fail([f"{label}: request issued at {request.issue_cycle} tag {request.tag}: result "
                        f"{result}"])
            continue
        checker = old_checker if before else bench.checker
        checker.add_request(request, result.hit, result.action, result.status, result.slot)
    if by_cycle:
        bench.fail([f"{label}: {len(by_cycle)} results with no request"])
    bench.fail(old_checker.check())
    bench.fail(bench.checker.check())
    bench.log.info("%s: %d requests across the reset, %d lost in flight", label, len(requests), lost)


async def build_wide_table(bench, region, rules, searched, label):
    """Bring the block up from reset under a new model and insert the rules."""
    bench.model = AtcModel()
    bench.checker = OrderingChecker(bench.model)
    bench.pairer = None
    bench.held_wide = None
    await bench.bring_up([region])
    pool_keys(bench, searched)
    cpls = await bench.run(flat(rule.insert_entries() for rule in rules), label=f"{label}: fill")
    bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
    bench.expect(not bad, f"{label}: fill refused {bad}")


async def reset_under_wide_searches(bench, label):
    """Reset now, with the searches still offered. The ID register must answer
    in the first cycle after the reset, with lookup_ready low. Returns the
    cycle of the reset."""
    env = bench.env
    reset_at = env.cycle
    await env.reset(cycles=3, keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"{label}: ID 0x{ident:08x} in the first cycle after reset")
    bench.expect(int(bench.dut.lookup_ready.value) == 0, f"{label}: lookup_ready high right after reset")
    return reset_at


async def restart_and_reload(bench, region, again, searched, pool, reset_at, label):
    """Start again after reset_under_wide_searches and check the searches on
    both sides of the reset, the held beat taken in the first ready cycle.
    Then the rules in again go in with searches on, and the device and more
    searches are checked. Returns the cycle before START was written and the
    search batch that the reset cut."""
    env = bench.env
    old_model, old_checker = bench.model, bench.checker
    bench.model = AtcModel()
    bench.checker = OrderingChecker(bench.model)
    bench.held_wide = None
    bench.model.reset_pairing()
    pool_keys(bench, searched)
    started = env.cycle
    await bench.start()
    await ClockCycles(bench.dut.clk, 100)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    check_across_reset(bench, batch, old_model, old_checker, label)
    ready = [cycle for cycle in batch.ready_cycles if cycle > reset_at]
    after = [beat for beat in batch.beats if beat.cycle > reset_at]
    bench.expect(len(ready) == 1 and after and after[0].cycle == ready[0],
                 f"{label}: lookup_ready rose at {ready}, first beat after reset at "
                 f"{after[0].cycle if after else None}")
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEEEE0000)
    await bench.configure(region)
    await bench.setup_rings()
    await bench.run(flat(rule.insert_entries() for rule in again), pool=pool,
                    label=f"{label}: rules again")
    await bench.check_device()
    await wide_search(bench, pool, 300, f"{label}: searches after")
    bench.fail(bench.checker.check())
    return started, batch


MOVE_OPS = ("WRITE_DATA tail", "WRITE_MASK_VALID tail", "WRITE_DATA head", "WRITE_MASK_VALID head",
            "INVALIDATE head", "INVALIDATE tail")


@cocotb.test()
async def test_wide_reset_in_move(dut):
    """A reset on each op of a pair move, with wide searches on every cycle:
    the CSRs answer in the first cycle after reset while lookup_ready is low,
    the held beat is taken in the first ready cycle, and after a new start the
    same rules go in again and search right."""
    bench = FaultBench(dut, "test_wide_reset_in_move", latency=9, seed=308, budget=12_000_000)
    env = bench.env
    rng = bench.rng
    region = wide_region(3, base=1024, size=8)
    rules = [wide_rule(region.region, 3800 + p, p, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK,
                       0x38000000 + p) for p in range(1, 5)]
    top = wide_rule(region.region, 3810, 0, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK, 0x38000010)
    pool = wide_pool(rules + [top], rng=rng)
    for step, name in enumerate(MOVE_OPS):
        label = f"reset on {name}"
        await build_wide_table(bench, region, rules, rules + [top], label)
        await bench.run([rules[3].delete()], label=f"{label}: free the top pair")
        _, plans, _ = bench.model.insert_plans(region.region, wide_command(*top.insert_entries()))
        source, target = plans[0].moves[0]
        wanted = [(TcamOp.WRITE_DATA, target + 1), (TcamOp.WRITE_MASK_VALID, target + 1),
                  (TcamOp.WRITE_DATA, target), (TcamOp.WRITE_MASK_VALID, target),
                  (TcamOp.INVALIDATE, source), (TcamOp.INVALIDATE, source + 1)][step]
        env.device.read_ops()
        await bench.start_searches(pool)
        await env.submit(top.insert_entries())
        op = await bench.wait_op(lambda op, wanted=wanted: (op.op, op.index) == wanted, 100_000,
                                 what=f"{label}: {wanted}")
        reset_at = await reset_under_wide_searches(bench, label)
        bench.log.info("%s: op on the bus at %d, reset at %d", label, op.cycle, reset_at)
        await restart_and_reload(bench, region, rules[:3] + [top], rules + [top], pool, reset_at, label)
    bench.finish()


REPAIR_OPS = ("INVALIDATE head", "INVALIDATE tail", "WRITE_DATA tail", "WRITE_MASK_VALID tail",
              "WRITE_DATA head", "WRITE_MASK_VALID head")

# Scrub READs at which the corruption is made, this far before its slot
SCRUB_LEAD = range(32, 65)


@cocotb.test()
async def test_wide_reset_in_repair(dut):
    """A reset on each device op of a scrub repair of a live pair, with wide
    searches on every cycle. One half of a live rule, the head and the tail in
    turn, is corrupted silently just ahead of the scrub. The repair's ops up to
    the reset come in the pair's repair order, and searches before the reset
    see the rule or, under the repair's override, the fail action. The CSRs
    answer in the first cycle after the reset, lookup_ready stays low until
    start-up ends, and after a new start the same rules go in again and
    search right."""
    bench = FaultBench(dut, "test_wide_reset_in_repair", latency=9, seed=311, budget=12_000_000)
    env = bench.env
    rng = bench.rng
    region = wide_region(3, base=1024, size=8)
    rules = [wide_rule(region.region, 3820 + p, p, rng.getrandbits(WIDE_WIDTH), WIDE_KEY_MASK,
                       0x38200000 + p) for p in range(1, 5)]
    victim = rules[1]
    pool = wide_pool(rules, rng=rng)
    for step, name in enumerate(REPAIR_OPS):
        half = step % 2
        label = f"reset on {name}, {'tail' if half else 'head'} corrupted"
        await build_wide_table(bench, region, rules, rules, label)
        head = bench.model.rule_by_handle(victim.handle).slot
        slot = head + half
        wanted = pair_invalidate(head) + pair_write(head)

        # Clear a mask bit, which widens the match so no search changes, and
        # flip the parity bit with it to hide it from the array check
        env.device.read_ops()
        await bench.set_scrub(True)
        await bench.wait_op(lambda op, slot=slot: op.op == TcamOp.READ and slot - op.index in SCRUB_LEAD,
                            100_000, what=f"{label}: a scrub READ just before slot {slot}")
        bench.take_ops()
        bit = rng.randrange(KEY_WIDTH)
        await env.device.flip(slot, TcamField.MASK, bit)
        await env.device.flip(slot, TcamField.PARITY)
        bench.log.info("%s: slot %d of the pair at %d, mask bit %d cleared", label, slot, head, bit)
        await bench.start_searches(pool)
        try:
            op = await bench.wait_op(lambda op, wanted=wanted[step]: (op.op, op.index) == wanted,
                                     100_000, what=f"{label}: {wanted[step]}")
        except EnvTimeout as error:
            bench.fail([f"{label}: {error}"])
            op = None
        ops = bench.take_ops()
        reset_at = await reset_under_wide_searches(bench, label)
        bench.scrub_on = False
        bench.log.info("%s: op on the bus at %s, reset at %d", label, op.cycle if op else None,
                       reset_at)

        # The repair's ops up to the reset, in the pair's repair order
        seen = [(op.op, op.index) for op in ops if op.op != TcamOp.READ]
        bench.expect(seen == wanted[:step + 1], f"{label}: device writes before the reset "
                     f"{[(kind.name, index) for kind, index in seen]}, expected "
                     f"{[(kind.name, index) for kind, index in wanted[:step + 1]]}")

        # The override is set no earlier than 9 cycles after the reread's mask
        # word is answered, and every search taken from the second cycle
        # before the first INVALIDATE on fails closed. No clean response of the
        # head's WRITE_MASK_VALID comes before the reset, so it stays set.
        invalidates = [op for op in ops if (op.op, op.index) == (TcamOp.INVALIDATE, head)]
        rereads = [op for op in ops if op.op == TcamOp.READ and op.index == slot
                   and invalidates and op.cycle < invalidates[0].cycle]
        if invalidates and rereads:
            bench.model.set_region_flags(region.region, start=rereads[-1].cycle + env.latency + 9,
                                         end=invalidates[0].cycle - 3, fail_closed=True)
            bench.log.info("%s: reread READ at %d, first INVALIDATE at %d", label, rereads[-1].cycle,
                           invalidates[0].cycle)
        else:
            bench.fail([f"{label}: no reread of slot {slot} before an INVALIDATE of {head}"])
        started, batch = await restart_and_reload(bench, region, rules, rules, pool, reset_at, label)

        # Start-up: the memory clear from the reset, then the device sweep
        # after START and the wait for stale responses
        ready = [cycle for cycle in batch.ready_cycles if cycle > reset_at]
        earliest = max(reset_at + 8192, started + DEVICE_LATENCY_MAX + 2 + 4096)
        bench.expect(ready and ready[0] >= earliest,
                     f"{label}: lookup_ready rose at {ready}, start-up cannot end before {earliest}")
        closed = [result.cycle for result in batch.results
                  if result.cycle < reset_at and result.status == Status.FAIL_CLOSED]
        bench.log.info("%s: %d fail-closed results before the reset, from %s", label, len(closed),
                       closed[0] if closed else None)
        if step >= 2:
            bench.expect(closed, f"{label}: no search failed closed before the reset")
    bench.finish()


# ----------------------------------------------------------------------------
# Wide and narrow regions side by side


@cocotb.test()
async def test_wide_and_narrow_side_by_side(dut):
    """A route region, a narrow ACL region and two wide regions, searched in
    random order on every cycle (pairs and narrow beats mixed) while inserts,
    deletes and modifies run in all four. Every search, completion and device
    word is checked, and the lookup counters against the requests."""
    bench = CommandBench(dut, "test_wide_and_narrow_side_by_side", latency=12, seed=309)
    rng = bench.rng
    route = route_region(0, base=0, size=128)
    narrow = narrow_acl_region(1, base=256, size=128)
    wide_a = wide_region(2, base=512, size=128)
    wide_b = wide_region(3, base=1024, size=64, key_width=256)
    routes = [chain_rule(route.region, 3900 + n, rng.getrandbits(32), rng.choice((8, 16, 24, 32)), 32,
                         0x39000000 + n) for n in range(24)]
    acls = [acl_rule(narrow.region, 3950 + n, rng.randrange(8), rng.getrandbits(64), 0x39500000 + n)
            for n in range(24)]
    wides_a = random_wide_rules(rng, wide_a.region, 4000, [rng.randrange(8) for _ in range(24)])
    wides_b = random_wide_rules(rng, wide_b.region, 4100, [rng.randrange(8) for _ in range(16)], 256)
    misses = wide_misses(rng, wide_a.region, 4)
    narrow_entries = [rule.entry() for rule in routes + acls]
    pool = wide_pool(wides_a + wides_b, misses, wide_a.region, gaps=(0, 0, 0, 1), rng=rng)
    pool += narrow_entries
    await bench.bring_up([route, narrow, wide_a, wide_b])
    pool_keys(bench, wides_a + wides_b, misses, wide_a.region, narrow_entries)
    bench.enable_op_checks()

    everything = [[rule.insert()] for rule in routes] + [[rule.insert()] for rule in acls]
    everything += [rule.insert_entries() for rule in wides_a + wides_b]
    rng.shuffle(everything)
    for first in range(0, len(everything), 12):
        await searched_run(bench, flat(everything[first:first + 12]), pool, f"inserts {first}")
    await bench.check_device()
    await bench.check_usage([0, 1, 2, 3])

    changes = []
    for rule in rng.sample(wides_a, 6) + rng.sample(acls, 4) + rng.sample(wides_b, 4):
        changes.append([Descriptor.modify(rule.table, rule.handle, rule.action ^ 0x00FF0000)])
    for rule in rng.sample(wides_a, 6) + rng.sample(routes, 4):
        changes.append([rule.delete()])
    rng.shuffle(changes)
    await searched_run(bench, flat(changes), pool, "modifies and deletes")
    await bench.check_device()
    await bench.check_usage([0, 1, 2, 3])
    await bench.read_all()
    bench.finish()


@cocotb.test()
async def test_route_and_wide_moves(dut):
    """A full route region and a full wide region side by side, searched on
    every cycle with narrow requests and two-beat pairs mixed. In the route
    region a DELETE of an ancestor, an INSERT into its slot and the re-insert
    of the ancestor move two rules down. In the wide region a priority 0
    insert moves two pairs up. Every search, completion, device op and word is
    checked against the model. This is the netlist's top-level test, so it
    needs no RAM backdoor."""
    bench = CommandBench(dut, "test_route_and_wide_moves", latency=12, seed=311)
    rng = bench.rng
    route = route_region(1, base=60, size=4)
    wide = wide_region(2, base=128, size=6)
    address = 0x5A3C9E71
    parent, ancestor, child = [chain_rule(route.region, 2700 + n, address, length, 32, 0x4A000000 + n)
                               for n, length in enumerate((8, 16, 24))]
    twin = chain_rule(route.region, 2703, address ^ (1 << 8), 24, 32, 0x4A000003)
    middle = chain_rule(route.region, 2704, address, 20, 32, 0x4A000004)
    routes = [parent, ancestor, child, twin, middle]
    wides = random_wide_rules(rng, wide.region, 3600, [1, 2, 3])
    newcomer = random_wide_rules(rng, wide.region, 3610, [0])[0]
    misses = wide_misses(rng, wide.region, 2)
    narrow_entries = with_misses(routes, route.region)
    pool = wide_pool(wides + [newcomer], misses, wide.region, gaps=(0, 0, 1), rng=rng)
    pool += narrow_entries
    await bench.bring_up([route, wide])
    pool_keys(bench, wides + [newcomer], misses, wide.region, narrow_entries)
    bench.enable_op_checks()

    # Fill both regions
    fill = [[rule.insert()] for rule in (parent, ancestor, child, twin)]
    fill += [rule.insert_entries() for rule in wides]
    cpls = await searched_run(bench, flat(fill), pool, "fill both regions")
    refused = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
    bench.expect(not refused, f"fill: refused {refused}")
    await bench.check_device()
    await bench.check_usage([route.region, wide.region])

    # Open the bottom route slot and the top wide pair
    lowest = min((child, twin), key=lambda rule: bench.model.rule_by_handle(rule.handle).slot)
    await expect_run(bench, [lowest.delete(), wides[2].delete()], [Reason.OK] * 2,
                     "free a route slot and a wide pair", pool=pool)

    # DELETE /16, INSERT /20 into its slot, INSERT /16 again with a new action
    again = ancestor.insert(action=0x4A0000AA)
    cpls = await searched_run(bench, [ancestor.delete(), middle.insert(), again], pool,
                              "delete /16, insert /20, re-insert /16")
    bench.expect(cpls[2].reason == Reason.OK and cpls[2].moves == 2,
                 f"re-insert /16: {cpls[2]}, expected OK with 2 moves")
    used = bench.model.region_used(route.region)
    bench.expect(used == route.size, f"route region holds {used} rules, expected full")

    # Priority 0 wide INSERT with one pair of each band moved up
    command, ext = newcomer.insert_entries()
    free, plans, _ = bench.model.insert_plans(wide.region, wide_command(command, ext))
    shown = [(plan.direction, len(plan.moves), plan.slot) for plan in plans]
    bench.log.info("wide insert: model plans %s, free in the window %s", shown, free[:4])
    bench.expect(not free and any(p.direction == "up" and len(p.moves) == 2 for p in plans),
                 f"wide insert: the table was not built as planned: {shown}")
    cpls = await searched_run(bench, [command, ext], pool, "wide insert with two pair moves")
    bench.expect(cpls[0].reason == Reason.OK and cpls[0].moves == 2,
                 f"wide insert: {cpls[0]}, expected OK with 2 moves")
    check_pair_completions(bench, "wide insert", cpls[0], cpls[1], cpls[0].index + 1)
    used = bench.model.region_used(wide.region)
    bench.expect(used == wide.size, f"wide region holds {used} slots, expected full")

    await bench.check_device()
    await bench.check_usage([route.region, wide.region])
    await bench.read_all()
    moves = await bench.env.read_counter(Counter.MOVES)
    bench.expect(moves == bench.model.moves_done,
                 f"MOVES counter {moves}, completions report {bench.model.moves_done}")
    bench.finish()


# ----------------------------------------------------------------------------
# Wide insert rate at 90% full

RATE_LATENCY = 12
RATE_REGION = wide_region(0, base=0, size=2048)
RATE_FILL = 922
RATE_PAIRS = 96
RATE_BANDS = 16


@cocotb.test()
async def test_wide_insert_rate(dut):
    """Wide ACL inserts per second into a region 90% full of wide rules (922
    of 1,024 pairs), at L = 12 with searches offered on every cycle, as a mix
    of one insert and one delete, with the scrub off and then on. No target is
    set; the rate and the moves per insert are reported."""
    wall = time.time()
    bench = CommandBench(dut, "test_wide_insert_rate", latency=RATE_LATENCY, seed=310,
                         budget=20_000_000)
    rng = bench.rng
    region = RATE_REGION
    rules = [wide_rule(region.region, n, rng.randrange(RATE_BANDS), rng.getrandbits(WIDE_WIDTH),
                       random_mask(rng), 0x60000000 + n, rng) for n in range(RATE_FILL + 2 * RATE_PAIRS)]
    live = rules[:RATE_FILL]
    idle = rules[RATE_FILL:]
    searched = rng.sample(live, 64)
    pool = wide_pool(searched, wide_misses(rng, region.region, 16), region.region, rng=rng)
    await bench.bring_up([region], cmd_log2=10, cpl_log2=10)
    bench.enable_op_checks()
    start = bench.env.cycle
    for first in range(0, RATE_FILL, 64):
        cpls = await bench.run(flat(rule.insert_entries() for rule in live[first:first + 64]))
        bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
        bench.expect(not bad, f"fill: inserts refused {bad[:4]}")
        bench.model.forget_history()
        bench.checker = OrderingChecker(bench.model)
    inserts, total, worst, _, _ = bench.model.move_stats()
    bench.log.info("fill: %d wide inserts in %d cycles, %.3f moves per insert, worst %d", inserts,
                   bench.env.cycle - start, total / max(inserts, 1), worst)
    used = bench.model.region_used(region.region)
    bench.expect(used >= 0.9 * region.size, f"fill: {used} of {region.size} slots used")
    await bench.check_device()
    await bench.check_usage([region.region])
    pool_keys(bench, searched, [], region.region)
    scrub_log = ReadLog(bench.env.device)

    figures = []
    for scrub in (False, True):
        label = f"mix, scrub {'on' if scrub else 'off'}"
        if scrub:
            ctrl = await bench.env.csr_read(Csr.CTRL)
            await bench.csr_write(Csr.CTRL, ctrl | CTRL_SCRUB_ENABLE)
        descriptors = []
        victims = [rule for rule in live if rule not in searched]
        rng.shuffle(victims)
        for number in range(RATE_PAIRS):
            newcomer = idle.pop(0)
            victim = victims[number]
            descriptors += newcomer.insert_entries() + [victim.delete()]
            live.remove(victim)
            live.append(newcomer)
            idle.append(victim)
        first_record = len(bench.model.inserts)
        await bench.start_searches(pool, rate=1.0)
        await ClockCycles(dut.clk, 64)
        reads_before = await bench.env.read_counter(Counter.SCRUB_READS)
        indices = bench.next_indices(len(descriptors))
        submit_cycle = bench.env.cycle
        completions = await bench.env.run_commands(descriptors, limit=4_000_000)
        collect_cycle = bench.env.cycle
        reads_after = await bench.env.read_counter(Counter.SCRUB_READS)
        await bench.stop_searches()
        bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)
        bench.fail(bench.checker.check())
        bench.check_device_ops(label)
        starts = [start for start, _ in bench.last_windows]
        ends = [end for _, end in bench.last_windows]
        cycles = max(ends) - min(starts) - 4
        records = bench.model.inserts[first_record:]
        moves = sum(record.moves for record in records)
        bad = [str(cpl) for cpl in completions if cpl.reason != Reason.OK]
        bench.expect(not bad, f"{label}: commands not OK {bad[:4]}")
        rate = RATE_PAIRS * CLOCK_HZ / cycles
        updates = 2 * RATE_PAIRS * CLOCK_HZ / cycles
        per_insert = moves / max(len(records), 1)
        figures.append((label, rate, updates, per_insert, len(records), (reads_after - reads_before)))
        bench.log.info("%s: %d wide inserts and %d deletes in %d cycles", label, RATE_PAIRS, RATE_PAIRS,
                       cycles)
        bench.model.forget_history()
        bench.checker = OrderingChecker(bench.model)
    await bench.check_device()
    await bench.check_usage([region.region])
    for label, rate, updates, per_insert, inserts, reads in figures:
        bench.log.info("FIGURE wide %s: %.0f wide inserts per second (%.0f inserts and deletes per "
                       "second), %.3f moves per insert over %d inserts, %d scrub READs in the window",
                       label, rate, updates, per_insert, inserts, reads)
    bench.log.info("FIGURE wide table: %d of %d slots used, wall time %.0f s",
                   bench.model.region_used(region.region), region.size, time.time() - wall)
    bench.finish()
