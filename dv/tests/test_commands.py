# Command path tests

import random

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    COUNTER_FETCH_ERRORS,
    COUNTER_INDEX_ILLEGAL,
    CTRL_START,
    DESC_BYTES,
    ERR_CMD_PROD_ILLEGAL,
    ERR_CPL_CONS_ILLEGAL,
    ERR_FETCH_ERROR,
    FAULT_CMD_PROD_ILLEGAL,
    FAULT_CPL_CONS_ILLEGAL,
    FAULT_FETCH_ERROR,
    FAULT_INVALIDATE_FAILED,
    IRQ_COMPLETION,
    IRQ_FAULT,
    RESP_OKAY,
    RESP_SLVERR,
    STATUS_EXEC_BUSY,
    Completion,
    Csr,
    Descriptor,
    Opcode,
    Reason,
    RegionCsr,
    prefix_key_mask,
    region_cfg_word,
    region_csr,
)
from command_bench import (
    CommandBench,
    RegionSpec,
    RuleSpec,
    assign_probes,
    load_acl_rules,
    load_route_rules,
    rule_pool,
)
from env.records import PoolEntry, TcamOp

V4 = RegionSpec(0, base=0, size=512, key_width=32, default_action=0xD0000000,
                fail_action=0xF0000000)
V6 = RegionSpec(1, base=512, size=512, key_width=128, default_action=0xD0000001,
                fail_action=0xF0000001)
ACL = RegionSpec(2, base=1024, size=256, key_width=104, acl=True, default_action=0xD0000002,
                 fail_action=0xF0000002)
SMALL_ACL = RegionSpec(3, base=1280, size=2, key_width=64, acl=True, default_action=0xD0000003,
                       fail_action=0xF0000003)
TINY_ROUTE = RegionSpec(4, base=1300, size=4, key_width=32, default_action=0xD0000004,
                        fail_action=0xF0000004)
OFF_REGION = RegionSpec(5, base=1400, size=64, key_width=32, default_action=0xD0000005,
                        fail_action=0xF0000005)
NO_REGION_TABLE = 7

# Commands run one at a time with searches for their own key only
OWN_KEY_COMMANDS = 12
BATCH = 8


def v4_rules(rng, count=None):
    rules = assign_probes(load_route_rules("route_ipv4_nested.txt", V4.region, 32), rng, 32)
    return rules[:count] if count else rules


def v6_rules(rng, count=None):
    rules = assign_probes(load_route_rules("route_ipv6_nested.txt", V6.region, 128), rng, 128)
    return rules[:count] if count else rules


def acl_rules(rng, count=None):
    """ACL rule set, best priority first apart from every fifth rule.

    Most rules go in in priority order, and the few out of order ones make the
    block move rules to open a slot in their band's window.
    """
    rules = assign_probes(load_acl_rules("acl_rules.txt", ACL.region), rng, 104)
    rules = rules[:count] if count else rules
    ordered = sorted((rule for n, rule in enumerate(rules) if n % 5), key=lambda r: r.priority)
    late = [rule for n, rule in enumerate(rules) if n % 5 == 0]
    return ordered + late


def route_rule(table, handle, prefix, length, action, key_width=32, rng=None):
    key, mask = prefix_key_mask(key_width, prefix, length)
    rule = RuleSpec(table, handle, key, mask, action, 0, length)
    assign_probes([rule], rng or random.Random(handle), key_width)
    return rule


async def insert_delete_scenario(bench, rules, pool, label):
    """Insert a rule set, delete half of it and put it back with new actions,
    with searches at full rate checked after every command."""

    # Insert, the first ones with searches for their own key only
    for rule in rules[:OWN_KEY_COMMANDS]:
        await bench.run([rule.insert()], pool=[rule.entry()],
                        label=f"{label}: insert handle {rule.handle} searching its key")
    for first in range(OWN_KEY_COMMANDS, len(rules), BATCH):
        await bench.run([rule.insert() for rule in rules[first:first + BATCH]], pool=pool,
                        label=f"{label}: insert batch at {first}")
    await bench.search(pool, count=1500)
    await bench.read_all()
    await bench.check_device()

    # Delete every other rule
    victims = rules[::2]
    for rule in victims[:OWN_KEY_COMMANDS]:
        await bench.run([rule.delete()], pool=[rule.entry()],
                        label=f"{label}: delete handle {rule.handle} searching its key")
    for first in range(OWN_KEY_COMMANDS, len(victims), BATCH):
        await bench.run([rule.delete() for rule in victims[first:first + BATCH]], pool=pool,
                        label=f"{label}: delete batch at {first}")
    await bench.search(pool, count=1500)
    await bench.check_device()

    # Insert them again under the same handles with new actions
    for first in range(0, len(victims), BATCH):
        descriptors = [rule.insert(action=rule.action ^ 0x00FF0000)
                       for rule in victims[first:first + BATCH]]
        await bench.run(descriptors, pool=pool, label=f"{label}: re-insert batch at {first}")
    await bench.read_all()
    await bench.check_device()


@cocotb.test()
async def test_route_ipv4_insert_delete(dut):
    """IPv4 nested prefixes inserted and deleted under full-rate searches."""
    bench = CommandBench(dut, "test_route_ipv4_insert_delete", seed=11)
    rules = v4_rules(bench.rng)
    pool = rule_pool(rules, 32, bench.rng)
    await bench.bring_up([V4], pool=pool)
    await insert_delete_scenario(bench, rules, pool, "ipv4")
    bench.finish()


@cocotb.test()
async def test_route_ipv6_insert_delete(dut):
    """IPv6 nested prefixes (key width 128) inserted and deleted under searches."""
    bench = CommandBench(dut, "test_route_ipv6_insert_delete", seed=12)
    rules = v6_rules(bench.rng)
    pool = rule_pool(rules, 128, bench.rng)
    await bench.bring_up([V4, V6], pool=pool)
    await insert_delete_scenario(bench, rules, pool, "ipv6")
    bench.finish()


@cocotb.test()
async def test_acl_insert_delete(dut):
    """ACL rules with tied and distinct priorities inserted and deleted under searches."""
    bench = CommandBench(dut, "test_acl_insert_delete", seed=13)
    rules = acl_rules(bench.rng)
    pool = rule_pool(rules, 104, bench.rng)
    await bench.bring_up([ACL], pool=pool)
    await insert_delete_scenario(bench, rules, pool, "acl")
    bench.finish()


def reserved_bit_breakers(route, acl_rule):
    """Descriptors that break exactly one reserved-bit rule each."""
    insert = route.insert(handle=900)
    cases = [
        insert.copy().set_bit(0, 40),
        insert.copy().set_bit(0, 63),
        insert.copy().set_bit(1, 32),
        insert.copy().set_bit(4, 12),
        insert.copy().set_bit(7, 63),
        Descriptor.build(Opcode.DELETE, route.table, route.handle, priority=1),
        Descriptor.build(Opcode.DELETE, route.table, route.handle, action=5),
        Descriptor.build(Opcode.DELETE, route.table, route.handle, key=1 << 130),
        Descriptor.build(Opcode.READ, route.table, route.handle, mask=1),
        Descriptor.build(Opcode.MODIFY_ACTION, route.table, route.handle, action=9, priority=3),
        Descriptor.build(Opcode.MODIFY_ACTION, acl_rule.table, acl_rule.handle, action=9, key=2),
        Descriptor.build(Opcode.FLUSH_REGION, route.table, handle=route.handle),
        Descriptor.build(Opcode.FENCE, table=1),
        Descriptor.build(Opcode.FENCE, handle=1),
        Descriptor.build(Opcode.FENCE, action=1),
        Descriptor.build(Opcode.FENCE, mask=1 << 139),
    ]
    return cases


@cocotb.test()
async def test_reason_codes_change_nothing(dut):
    """Every rejection reason reachable from the ports, each from a descriptor
    that breaks one rule, with searches, READ and the device showing no change."""
    bench = CommandBench(dut, "test_reason_codes_change_nothing", seed=14)
    rng = bench.rng
    routes = [
        route_rule(V4.region, 1, 0x0A, 8, 0x100, rng=rng),
        route_rule(V4.region, 2, 0x0A01, 16, 0x200, rng=rng),
        route_rule(V4.region, 3, 0x0A0102, 24, 0x300, rng=rng),
        route_rule(V4.region, 4, 0xC0A8, 16, 0x400, rng=rng),
    ]
    acls = acl_rules(rng, 6)
    small = [
        RuleSpec(SMALL_ACL.region, 30, 0x11, 0xFF, 0x3000, 1),
        RuleSpec(SMALL_ACL.region, 31, 0x22, 0xFF, 0x3100, 1),
    ]
    assign_probes(small, rng, 64)
    every = routes + acls + small
    pool = rule_pool(every, 32, rng) + [PoolEntry(0x33, SMALL_ACL.region),
                                        PoolEntry(0x0A0000FF, OFF_REGION.region)]
    await bench.bring_up([V4, ACL, SMALL_ACL, TINY_ROUTE], pool=pool)
    await bench.configure(OFF_REGION, enable=False)
    await bench.run([rule.insert() for rule in every], pool=pool, label="base rules")
    await bench.check_device()

    route, acl_rule = routes[1], acls[0]
    key, mask = prefix_key_mask(32, 0x0B00, 16)
    breakers = {
        Reason.RESERVED_BITS: reserved_bit_breakers(route, acl_rule),
        Reason.UNKNOWN_OPCODE: [
            Descriptor.build(0x00, route.table, 900),
            Descriptor.build(0x09, route.table, 900),
            Descriptor.build(0x80),
            Descriptor.build(0xFF, route.table, 900, key=key, mask=mask),
        ],
        Reason.TABLE_INVALID: [
            Descriptor.insert(8, 900, key, mask, 1),
            Descriptor.delete(255, route.handle),
            Descriptor.insert(OFF_REGION.region, 900, key, mask, 1),
            Descriptor.read(6, route.handle),
            Descriptor.modify(NO_REGION_TABLE, route.handle, 5),
        ],
        Reason.HANDLE_RANGE: [
            Descriptor.insert(V4.region, 4096, key, mask, 1),
            Descriptor.delete(V4.region, 0xFFFF),
            Descriptor.read(V4.region, 5000),
            Descriptor.modify(V4.region, 4096, 1),
        ],
        Reason.UNKNOWN_HANDLE: [
            Descriptor.delete(V4.region, 999),
            Descriptor.modify(V4.region, 999, 1),
            Descriptor.read(ACL.region, 999),
        ],
        Reason.DUPLICATE_HANDLE: [
            Descriptor.insert(V4.region, route.handle, key, mask, 1),
            Descriptor.insert(V4.region, acl_rule.handle, key, mask, 1),
        ],
        Reason.PREFIX_TOO_LONG: [
            Descriptor.insert(V4.region, 900, 1 << 32, 0x1FF000000, 1),
            Descriptor.insert(V4.region, 900, 0, mask | (1 << 139), 1),
            Descriptor.insert(ACL.region, 900, 1 << 104, 1 << 104, 1, priority=3),
        ],
        Reason.MASK_NONCONTIG: [
            Descriptor.insert(V4.region, 900, 0, 0xFF00FF00, 1),
            Descriptor.insert(V4.region, 900, 0, 0x0000FFFF, 1),
        ],
        Reason.KEY_OUTSIDE_MASK: [
            Descriptor.insert(V4.region, 900, 0x0A010203, 0xFFFFFF00, 1),
            Descriptor.insert(ACL.region, 900, 0x100, 0xFF, 1, priority=4),
        ],
        Reason.DUPLICATE_PREFIX: [
            Descriptor.insert(V4.region, 900, route.key, route.mask, 0x999),
        ],
        Reason.REGION_FULL: [
            Descriptor.insert(SMALL_ACL.region, 900, 0x33, 0xFF, 1, priority=0),
        ],
    }
    for reason, descriptors in breakers.items():
        for desc in descriptors:
            expected = bench.model.expected_reasons(desc)
            bench.expect(expected == {reason},
                         f"test setup: {desc} should give {reason.name}, model says {expected}")
        await bench.run(descriptors, pool=pool, label=f"{reason.name} breakers")
    await bench.read_all()
    await bench.check_device()

    # Fill a tiny route region with one chain, out of order, until it is full
    chain = [0, 32, 16, 8, 24, 4, 28, 12, 20, 2, 30]
    address = 0x0A010203

    def chain_insert(length, handle):
        prefix = address >> (32 - length) if length else 0
        return route_rule(TINY_ROUTE.region, handle, prefix, length, 0x9500 + length).insert()

    placed = 0
    for length in chain:
        desc = chain_insert(length, 950 + length)
        if bench.model.region_used(TINY_ROUTE.region) >= TINY_ROUTE.size:
            bench.expect(bench.model.expected_reasons(desc) == {Reason.REGION_FULL},
                         f"test setup: /{length} into a full tiny region")
            await bench.run([desc], pool=pool, label=f"REGION_FULL for /{length}")
            break
        await bench.run([desc], pool=pool, label=f"tiny region /{length}")
        placed += 1
    bench.expect(placed == TINY_ROUTE.size,
                 f"tiny region took {placed} rules, expected {TINY_ROUTE.size} before REGION_FULL")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_handle_region(dut):
    """DELETE, MODIFY_ACTION and READ naming a handle of another table."""
    bench = CommandBench(dut, "test_handle_region", seed=15)
    rng = bench.rng
    route = route_rule(V4.region, 1, 0x0A01, 16, 0x111, rng=rng)
    acl_rule = RuleSpec(ACL.region, 20, 0xAB00, 0xFF00, 0x222, 7)
    assign_probes([acl_rule], rng, 104)
    pool = rule_pool([route, acl_rule], 32, rng)
    await bench.bring_up([V4, ACL], pool=pool)
    await bench.configure(OFF_REGION, enable=False)
    await bench.run([route.insert(), acl_rule.insert()], pool=pool, label="rules")
    descriptors = [
        Descriptor.delete(ACL.region, route.handle),
        Descriptor.modify(ACL.region, route.handle, 0xBAD),
        Descriptor.read(ACL.region, route.handle),
        Descriptor.delete(V4.region, acl_rule.handle),
        Descriptor.modify(V4.region, acl_rule.handle, 0xBAD),
        Descriptor.read(V4.region, acl_rule.handle),
        Descriptor.delete(OFF_REGION.region, route.handle),
    ]
    for desc in descriptors[:-1]:
        bench.expect(bench.model.expected_reasons(desc) == {Reason.HANDLE_REGION},
                     f"test setup: {desc} should give HANDLE_REGION")
    await bench.run(descriptors, pool=pool, label="handles of other tables")
    await bench.run([route.read(), acl_rule.read()], pool=pool, label="READ in own tables")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_handle_reuse_after_delete(dut):
    """A handle deleted and inserted again, also back to back in one batch."""
    bench = CommandBench(dut, "test_handle_reuse_after_delete", seed=16)
    rng = bench.rng
    first = route_rule(V4.region, 50, 0x0A0B, 16, 0x5001, rng=rng)
    second = route_rule(V4.region, 50, 0xAC10, 12, 0x5002, rng=rng)
    as_acl = RuleSpec(ACL.region, 50, 0x77, 0xFF, 0x5003, 9)
    other = route_rule(V4.region, 51, 0x0A0C, 16, 0x5101, rng=rng)
    assign_probes([as_acl], rng, 104)
    pool = rule_pool([first, second, as_acl, other], 32, rng)
    await bench.bring_up([V4, ACL], pool=pool)

    await bench.run([first.insert()], pool=pool, label="insert handle 50")
    await bench.run([first.delete()], pool=[first.entry()], label="delete handle 50")
    await bench.run([second.insert()], pool=pool, label="handle 50 with another prefix")
    await bench.run([second.delete(), as_acl.insert()], pool=pool,
                    label="delete and reuse in the ACL table, back to back")
    await bench.run([as_acl.delete(), first.insert(action=0x5004), first.read()], pool=pool,
                    label="back in the route table with a new action")
    await bench.run([other.insert(), other.insert(action=0x5102)], pool=pool,
                    label="second INSERT of one handle in a batch")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_delete_ancestor_then_reinsert(dut):
    """Delete of a chain ancestor immediately followed by its re-insert with a new action."""
    bench = CommandBench(dut, "test_delete_ancestor_then_reinsert", seed=17)
    rng = bench.rng
    outer = route_rule(V4.region, 1, 0x0A, 8, 0x0800, rng=rng)
    middle = route_rule(V4.region, 2, 0x0A01, 16, 0x1600, rng=rng)
    inner = route_rule(V4.region, 3, 0x0A0102, 24, 0x2400, rng=rng)
    only_middle = PoolEntry(0x0A01FF07, V4.region)
    only_outer = PoolEntry(0x0AFE0001, V4.region)
    pool = [only_middle, only_outer, inner.entry()]
    await bench.bring_up([V4], pool=pool + [outer.entry(), middle.entry()])
    await bench.run([outer.insert(), middle.insert(), inner.insert()], pool=pool, label="chain")

    # Same handle, searching only the key that the ancestor decides
    await bench.run([middle.delete(), middle.insert(action=0x1601)], pool=[only_middle],
                    label="delete and re-insert /16, same handle")
    # New handle, searching the three keys of the chain
    renamed = RuleSpec(V4.region, 9, middle.key, middle.mask, 0x1602, 0, 16)
    await bench.run([middle.delete(), renamed.insert()], pool=pool,
                    label="delete and re-insert /16, new handle")
    # Outermost ancestor, several times
    for round_number in range(3):
        await bench.run([outer.delete(), outer.insert(action=0x0801 + round_number)],
                        pool=[only_outer], label=f"delete and re-insert /8, round {round_number}")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_modify_action_own_searches(dut):
    """MODIFY_ACTION with searches for its own rule on every cycle."""
    bench = CommandBench(dut, "test_modify_action_own_searches", latency=12, seed=18)
    rng = bench.rng
    inner = route_rule(V4.region, 1, 0x0A0102, 24, 0x100, rng=rng)
    outer = route_rule(V4.region, 2, 0x0A, 8, 0x200, rng=rng)
    acl_a = RuleSpec(ACL.region, 3, 0x1200, 0xFF00, 0x300, 5)
    acl_b = RuleSpec(ACL.region, 4, 0x0034, 0x00FF, 0x400, 5)
    assign_probes([acl_a, acl_b], rng, 104)
    tie = PoolEntry(0x1234, ACL.region)
    await bench.bring_up([V4, ACL], pool=[inner.entry(), outer.entry(), acl_a.entry(), tie])
    await bench.run([inner.insert(), outer.insert(), acl_a.insert(), acl_b.insert()],
                    pool=[inner.entry()], label="rules")

    # One at a time, so the window starts at the descriptor fetch
    for round_number in range(8):
        action = 0x1000 + round_number
        await bench.run([Descriptor.modify(V4.region, inner.handle, action)],
                        pool=[inner.entry()], label=f"MODIFY /24 round {round_number}")

        # Report how early the new action showed, against the fetch of the command
        start, end = bench.last_windows[0]
        first_new = min((request.cycle for request, result in bench.last_batch.pairs()
                         if result.action == action), default=None)
        bench.expect(first_new is not None, f"no search saw action 0x{action:x}")
        if first_new is not None:
            bench.log.info("new action first seen %d cycles after the fetch window opened, "
                           "completion %d cycles after", first_new - start, end - first_new)
    # MODIFY right behind an INSERT or DELETE of another rule. The MODIFY enters
    # the execute stage only after that command got its device response, L
    # cycles after the bus cycle at which its own key changed answer, so no
    # search issued before then may return the new action.
    latency = bench.env.latency
    for round_number in range(6):
        other = route_rule(V4.region, 10 + round_number, 0x0B00 + round_number, 16,
                           0x7000 + round_number, rng=rng)
        action = 0x1200 + round_number
        first = other.insert() if round_number % 2 == 0 else other.delete()
        if round_number % 2:
            await bench.run([other.insert()], label="rule for the DELETE")
        await bench.run([first, Descriptor.modify(V4.region, inner.handle, action)],
                        pool=[other.entry(), inner.entry()], random_order=False,
                        label=f"{Opcode(first.opcode).name} then MODIFY, round {round_number}")
        pairs = bench.last_batch.pairs()
        inserting = round_number % 2 == 0
        old_cycles = [request.cycle for request, result in pairs
                      if request.entry.key == other.probe_key and bool(result.hit) != inserting]
        new_cycles = [request.cycle for request, result in pairs
                      if request.entry.key == inner.probe_key and result.action == action]
        if not old_cycles or not new_cycles:
            bench.fail([f"round {round_number}: no search saw the old table of the first "
                        f"command or the new action"])
            continue
        bound = max(old_cycles) + 1 + latency
        bench.expect(min(new_cycles) >= bound,
                     f"round {round_number}: new action seen by a search at cycle "
                     f"{min(new_cycles)}, before the MODIFY can have entered (cycle {bound})")
        bench.log.info("new action first seen %d cycles after the earliest MODIFY entry",
                       min(new_cycles) - bound)
    await bench.run([Descriptor.modify(V4.region, outer.handle, 0x2001)],
                    pool=[outer.entry(), inner.entry()], label="MODIFY of the ancestor")
    await bench.run([Descriptor.modify(V4.region, inner.handle, 0x1100 + n) for n in range(4)],
                    pool=[inner.entry()], label="four MODIFY back to back")
    await bench.run([Descriptor.modify(ACL.region, acl_a.handle, 0x3001)],
                    pool=[tie], label="MODIFY of one of two tied ACL rules")
    await bench.read_all()
    bench.finish()


@cocotb.test()
async def test_read_and_fence(dut):
    """READ returns the rule as inserted or modified, and FENCE waits for the
    searches accepted before it."""
    bench = CommandBench(dut, "test_read_and_fence", seed=19)
    rng = bench.rng
    rules = acl_rules(rng, 12)
    pool = rule_pool(rules, 104, rng)
    await bench.bring_up([ACL], pool=pool)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="ACL rules")
    await bench.read_all()
    await bench.run([Descriptor.modify(ACL.region, rules[0].handle, 0xABCD0000),
                     rules[0].read()], pool=pool, label="MODIFY then READ")

    # FENCE alone and between commands
    for round_number in range(4):
        await bench.run([Descriptor.fence()], pool=pool, label=f"FENCE alone {round_number}")
        start, end = bench.last_windows[0]
        late = [(request.cycle, result.cycle) for request, result in bench.last_batch.pairs()
                if request.cycle < start and result.cycle >= end]
        bench.expect(not late, f"FENCE completed before searches issued before it returned: {late[:4]}")
    await bench.run([rules[1].delete(), Descriptor.fence(), rules[1].read(), Descriptor.fence(),
                     rules[1].insert(), Descriptor.fence(), rules[1].read()], pool=pool,
                    label="FENCE between commands on one handle")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_region_degraded_refuses_commands(dut):
    """A DELETE whose INVALIDATE fails four times completes DEVICE_ERROR and
    leaves its region degraded and fail-closed: every command but READ is
    refused with REGION_DEGRADED, other regions go on."""
    bench = CommandBench(dut, "test_region_degraded_refuses_commands", seed=27)
    rng = bench.rng
    env = bench.env
    routes = v4_rules(rng, 6)
    acls = acl_rules(rng, 4)
    pool = rule_pool(routes + acls, 32, rng)
    await bench.bring_up([V4, ACL], pool=pool)
    await bench.run([rule.insert() for rule in routes + acls], pool=pool, label="rules")
    victim = next(rule for rule in routes if bench.model.rule_by_handle(rule.handle))
    other = next(rule for rule in routes[::-1] if bench.model.rule_by_handle(rule.handle))
    await env.drain_faults()

    # Four failed INVALIDATEs, none performed by the device
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4)
    await bench.start_searches(pool)
    indices = bench.next_indices(1)
    submit_cycle = env.cycle
    completions = await env.run_commands([victim.delete()])
    collect_cycle = env.cycle
    await bench.stop_searches()
    bench.expect(completions[0].reason == Reason.DEVICE_ERROR,
                 f"DELETE with four failed INVALIDATEs: {completions[0]}")
    bench.check_completions([victim.delete()], indices, completions, submit_cycle,
                            collect_cycle, device_fault=True)
    start, end = bench.last_windows[0]
    bench.model.set_region_flags(V4.region, start=start, end=end, degraded=True,
                                 fail_closed=True)
    bench.fail(bench.checker.check())

    status = await env.region_status(V4.region)
    bench.expect(status & 0x3 == 0x3, f"REGION_STATUS 0x{status:x} after INVALIDATE_FAILED")
    faults = await env.drain_faults()
    bench.expect(FAULT_INVALIDATE_FAILED in [record.code for record in faults],
                 f"fault records {[str(record) for record in faults]}")

    # Commands on the degraded region, and on a healthy one
    key, mask = prefix_key_mask(32, 0x0C0C, 16)
    descriptors = [
        Descriptor.insert(V4.region, 900, key, mask, 0x900),
        Descriptor.insert(V4.region, 901, key, 0x00FF00FF, 0x901),
        other.delete(),
        Descriptor.delete(V4.region, 999),
        Descriptor.modify(V4.region, other.handle, 0x902),
        victim.read(),
        other.read(),
        acls[0].delete(),
        acls[0].insert(action=0x903),
    ]
    await bench.run(descriptors, pool=pool, label="commands on a degraded region")
    resp = await bench.csr_write(region_csr(V4.region, RegionCsr.CFG),
                                 region_cfg_word(False, False, 32))
    bench.expect(resp == RESP_SLVERR, "disable of a degraded region holding rules accepted")
    await bench.search(pool, count=800)
    await bench.check_device()
    bench.finish()


async def wait_cpl_prod(bench, value, limit):
    env = bench.env
    start = env.cycle
    while True:
        prod = await env.csr_read(Csr.CPL_PROD)
        if prod == value:
            return prod
        if env.cycle - start > limit:
            bench.fail([f"CPL_PROD {prod}, expected {value} within {limit} cycles"])
            return prod
        await ClockCycles(bench.dut.clk, 16)


async def slow_collect(bench, count, delay):
    """Read completions one at a time, acknowledging each after `delay` cycles."""
    env = bench.env
    completions = []
    start = env.cycle
    while len(completions) < count:
        prod = await env.csr_read(Csr.CPL_PROD)
        if prod == env.cpl_cons:
            if env.cycle - start > 400000:
                bench.fail([f"{len(completions)} of {count} completions arrived"])
                break
            await ClockCycles(bench.dut.clk, 16)
            continue
        data = env.ram.read(env.cpl_entry_address(env.cpl_cons), DESC_BYTES)
        completions.append(Completion.from_bytes(data))
        await ClockCycles(bench.dut.clk, delay)
        env.cpl_cons = (env.cpl_cons + 1) % (2 * env.cpl_size)
        bench.cons_log.append((env.cycle, len(completions)))
        await env.csr_write(Csr.CPL_CONS, env.cpl_cons)
    return completions


def completion_writes(bench):
    env = bench.env
    low, high = env.cpl_base, env.cpl_base + DESC_BYTES * env.cpl_size
    return [cycle for cycle, address in bench.write_log
            if low <= address < high and (address - low) % DESC_BYTES == 0]


@cocotb.test()
async def test_completion_ring_full_slow_host(dut):
    """A full completion ring stalls the block: nothing dropped or overwritten,
    every completion in order once the host catches up."""
    bench = CommandBench(dut, "test_completion_ring_full_slow_host", seed=20)
    rng = bench.rng
    rules = v4_rules(rng, 30)
    pool = rule_pool(rules, 32, rng)
    await bench.bring_up([V4], pool=pool, cmd_log2=6, cpl_log2=4)
    env = bench.env
    size = env.cpl_size
    descriptors = [rule.insert() for rule in rules] + [Descriptor.fence()] * 4
    descriptors += [rule.read() for rule in rules[:6]]
    await bench.start_searches(pool)
    indices = bench.next_indices(len(descriptors))
    submit_cycle = env.cycle
    await env.submit(descriptors)

    # Host does not acknowledge: the ring fills and stays full
    await wait_cpl_prod(bench, size, 40000)
    await ClockCycles(dut.clk, 600)
    prod = await env.csr_read(Csr.CPL_PROD)
    cons = await env.csr_read(Csr.CMD_CONS)
    status = await env.csr_read(Csr.STATUS)
    irq = await env.csr_read(Csr.IRQ_STATUS)
    bench.expect(prod == size, f"CPL_PROD {prod} with a full ring of {size}")
    bench.expect(cons == size, f"CMD_CONS {cons} while {size} completions are written")
    bench.expect(status & STATUS_EXEC_BUSY, f"STATUS 0x{status:x}: execute stage not held")
    bench.expect(irq & IRQ_COMPLETION, f"IRQ_STATUS 0x{irq:x} without COMPLETION")
    bench.log.info("ring full: CPL_PROD %d CMD_CONS %d STATUS 0x%x", prod, cons, status)

    completions = await slow_collect(bench, len(descriptors), delay=150)
    collect_cycle = env.cycle
    await bench.stop_searches()
    bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)

    # Completion n may be written only once the host has freed its entry
    writes = completion_writes(bench)
    bench.expect(len(writes) == len(descriptors),
                 f"{len(writes)} completion writes for {len(descriptors)} commands")
    for number, cycle in enumerate(writes):
        if number < size:
            continue
        freed = [ack_cycle for ack_cycle, acked in bench.cons_log if acked >= number - size + 1]
        bench.expect(freed and cycle > freed[0],
                     f"completion {number} written at cycle {cycle} before its entry was freed")
    bench.fail(bench.checker.check())
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_axi_backpressure_all_channels(dut):
    """Random pauses on every AXI and AXI-Lite channel during commands and searches."""
    bench = CommandBench(dut, "test_axi_backpressure_all_channels", seed=21, axi_pause=0.5,
                         axil_pause=0.4)
    rng = bench.rng
    rules = v4_rules(rng, 40)
    pool = rule_pool(rules, 32, rng)
    await bench.bring_up([V4], pool=pool)
    for pause in (0.5, 0.9, 0.2):
        bench.env.set_backpressure(axi_pause=pause, axil_pause=pause / 2)
        share = rules[:20] if pause != 0.9 else rules[20:]
        await bench.run([rule.insert() for rule in share if not bench.model.rule_by_handle(rule.handle)],
                        pool=pool, label=f"inserts, pause {pause}")
        await bench.read_all(label=f"READ all, pause {pause}")
        await bench.run([rule.delete() for rule in share[::3]], pool=pool,
                        label=f"deletes, pause {pause}")
    bench.env.set_backpressure(0.0, 0.0)
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_fetch_error_slverr_decerr(dut):
    """SLVERR and DECERR on descriptor fetches: FETCH_ERROR, nothing changed,
    later commands unaffected."""
    bench = CommandBench(dut, "test_fetch_error_slverr_decerr", seed=22)
    rng = bench.rng
    rules = v4_rules(rng, 8)
    pool = rule_pool(rules, 32, rng)
    await bench.bring_up([V4], pool=pool)
    env = bench.env
    await bench.run([rules[0].insert(), rules[1].insert()], pool=pool, label="base rules")
    await env.drain_faults()
    await env.csr_write(Csr.ERR_STATUS, 0xF)
    await env.csr_write(Csr.IRQ_STATUS, 0x3)
    fetch_before = await env.read_counter(COUNTER_FETCH_ERRORS)

    descriptors = [
        rules[2].insert(),
        rules[3].insert(),
        rules[0].delete(),
        rules[4].insert(),
        rules[0].read(),
        rules[3].read(),
        rules[5].insert(),
    ]
    indices = bench.next_indices(len(descriptors))
    env.inject_read_error(env.cmd_entry_address(indices[1]), length=8, count=1)
    bench.inject_decerr(env.cmd_entry_address(indices[2]) + DESC_BYTES - 8, length=8, count=1)
    env.inject_read_error(env.cmd_entry_address(indices[3]), length=DESC_BYTES, count=8)
    await bench.start_searches(pool)
    submit_cycle = env.cycle
    completions = await env.run_commands(descriptors)
    collect_cycle = env.cycle
    await bench.stop_searches()
    bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle,
                            fetch_errors={1, 2, 3})
    bench.fail(bench.checker.check())

    err = await env.csr_read(Csr.ERR_STATUS)
    irq = await env.csr_read(Csr.IRQ_STATUS)
    fetch_after = await env.read_counter(COUNTER_FETCH_ERRORS)
    faults = await env.drain_faults()
    bench.expect(err & ERR_FETCH_ERROR, f"ERR_STATUS 0x{err:x} without FETCH_ERROR")
    bench.expect(irq & IRQ_FAULT, f"IRQ_STATUS 0x{irq:x} without FAULT")
    bench.expect(fetch_after - fetch_before == 3, f"FETCH_ERRORS counter moved by {fetch_after - fetch_before}")
    codes = [record.code for record in faults]
    bench.expect(codes.count(FAULT_FETCH_ERROR) == 3,
                 f"fault records {[str(record) for record in faults]}, expected three FETCH_ERROR")
    await bench.run([rules[3].insert(), rules[6].insert()], pool=pool, label="after the errors")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_malformed_descriptor_mid_ring(dut):
    """Malformed descriptors in the middle of a ring of good ones."""
    bench = CommandBench(dut, "test_malformed_descriptor_mid_ring", seed=23)
    rng = bench.rng
    rules = v4_rules(rng, 24)
    pool = rule_pool(rules, 32, rng)
    await bench.bring_up([V4, ACL], pool=pool)
    descriptors = [rule.insert() for rule in rules]
    garbage = [Descriptor([rng.getrandbits(64) for _ in range(8)]) for _ in range(3)]
    bad_insert = rules[0].insert(handle=990).set_bit(7, 40)
    malformed = [bad_insert, Descriptor.build(0x7F, 0, 990), Descriptor.insert(200, 990, 0, 0, 1)]
    malformed += garbage
    for position, desc in zip((6, 7, 8, 13, 14, 20), malformed):
        descriptors.insert(position, desc)
    await bench.run(descriptors, pool=pool, label="ring with malformed entries")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


async def wait_stalled(bench):
    """Wait until the completion ring is full and the execute stage is held."""
    env = bench.env
    await wait_cpl_prod(bench, (env.cpl_cons + env.cpl_size) % (2 * env.cpl_size), 40000)
    await ClockCycles(bench.dut.clk, 400)
    status = await bench.env.csr_read(Csr.STATUS)
    bench.expect(status & STATUS_EXEC_BUSY, f"STATUS 0x{status:x}: execute stage not held")


@cocotb.test()
async def test_region_disable_with_queued_commands(dut):
    """Disable and reconfigure a region with commands for it queued."""
    bench = CommandBench(dut, "test_region_disable_with_queued_commands", seed=24)
    rng = bench.rng
    env = bench.env
    routes = v4_rules(rng, 6)
    moved = RegionSpec(3, base=2048, size=64, key_width=32, default_action=0xD0000033,
                       fail_action=0xF0000033)
    queued = RegionSpec(3, base=1280, size=32, key_width=32, default_action=0xD0000003,
                        fail_action=0xF0000003)
    left_off = RegionSpec(4, base=1400, size=32, key_width=32, default_action=0xD0000004,
                          fail_action=0xF0000004)
    late = [route_rule(3, 300 + n, 0x0A00 + n, 16, 0x3300 + n, rng=rng) for n in range(3)]
    lost = [route_rule(4, 400 + n, 0x0B00 + n, 16, 0x4400 + n, rng=rng) for n in range(2)]
    pool = rule_pool(routes + late + lost, 32, rng)
    await bench.bring_up([V4, queued, left_off], pool=pool, cmd_log2=6, cpl_log2=4)
    await bench.run([rule.insert() for rule in routes], pool=pool, label="route rules")

    # A region holding rules refuses the disable
    cfg = region_csr(V4.region, RegionCsr.CFG)
    resp = await bench.csr_write(cfg, region_cfg_word(False, False, 32))
    bench.expect(resp == RESP_SLVERR, "disable of a region holding rules accepted")

    # Execute stage held on a command for region 3 (completion ring full)
    size = env.cpl_size
    held = [Descriptor.fence()] * size + [Descriptor.read(3, 777)] * 3
    indices = bench.next_indices(len(held))
    submit_cycle = env.cycle
    await env.submit(held)
    await wait_stalled(bench)
    cfg3 = region_csr(3, RegionCsr.CFG)
    resp = await env.csr_write_resp(cfg3, region_cfg_word(False, False, 32))
    bench.expect(resp == RESP_SLVERR, "disable accepted while the execute stage holds its command")
    bench.fail(bench.model.csr_write(cfg3, region_cfg_word(False, False, 32), resp,
                                     exec_may_hold=True))
    completions = await env.collect(len(held))
    bench.check_completions(held, indices, completions, submit_cycle, env.cycle)

    # Execute stage held on another region: regions 3 and 4 go, 3 comes back elsewhere
    held = [Descriptor.fence()] * size + [Descriptor.read(V4.region, routes[0].handle)] * 3
    held += [rule.insert() for rule in late] + [Descriptor.delete(3, late[0].handle)]
    held += [rule.insert() for rule in lost]
    indices = bench.next_indices(len(held))
    await bench.start_searches(pool)
    submit_cycle = env.cycle
    await env.submit(held)
    await wait_stalled(bench)
    resp = await bench.csr_write(cfg3, region_cfg_word(False, False, 32))
    bench.expect(resp == RESP_OKAY, "disable of an empty region refused")
    resp = await bench.csr_write(region_csr(4, RegionCsr.CFG), region_cfg_word(False, False, 32))
    bench.expect(resp == RESP_OKAY, "disable of an empty region refused")
    await bench.configure(moved)
    completions = await env.collect(len(held))
    collect_cycle = env.cycle
    await bench.stop_searches()
    bench.check_completions(held, indices, completions, submit_cycle, collect_cycle)
    bench.fail(bench.checker.check())
    for rule in late:
        placed = bench.model.rule_by_handle(rule.handle)
        if placed is not None:
            bench.expect(moved.base <= placed.slot < moved.base + moved.size,
                         f"handle {rule.handle} placed at {placed.slot}, outside the moved region")
    await bench.read_all()
    await bench.check_device()
    bench.finish()


async def expect_index_refused(bench, register, value, err_bit, fault_code, counter_before):
    """An illegal ring index write: SLVERR, old value kept, error, fault and IRQ."""
    env = bench.env
    old = await env.csr_read(register)
    resp = await env.csr_write_resp(register, value)
    now = await env.csr_read(register)
    err = await env.csr_read(Csr.ERR_STATUS)
    irq = await env.csr_read(Csr.IRQ_STATUS)
    faults = await env.drain_faults()
    counter = await env.read_counter(COUNTER_INDEX_ILLEGAL)
    name = Csr(register).name
    bench.expect(resp == RESP_SLVERR, f"{name} <= {value}: response {resp}, expected SLVERR")
    bench.expect(now == old, f"{name} <= {value}: value {now}, expected {old} kept")
    bench.expect(err & err_bit, f"{name} <= {value}: ERR_STATUS 0x{err:x}")
    bench.expect(irq & IRQ_FAULT, f"{name} <= {value}: IRQ_STATUS 0x{irq:x}")
    bench.expect([record.code for record in faults] == [fault_code],
                 f"{name} <= {value}: fault records {[str(record) for record in faults]}")
    bench.expect(counter == counter_before + 1, f"{name} <= {value}: INDEX_ILLEGAL {counter}")
    await env.csr_write(Csr.ERR_STATUS, err_bit)
    await env.csr_write(Csr.IRQ_STATUS, IRQ_FAULT)
    return counter


async def expect_index_accepted(bench, register, value):
    env = bench.env
    resp = await env.csr_write_resp(register, value)
    now = await env.csr_read(register)
    name = Csr(register).name
    bench.expect(resp == RESP_OKAY, f"{name} <= {value}: response {resp}, expected OKAY")
    bench.expect(now == value, f"{name} <= {value}: reads {now}")


@cocotb.test()
async def test_ring_index_rules(dut):
    """Illegal CMD_PROD and CPL_CONS writes refused, legal ones accepted, and
    both rings wrapping at several sizes."""
    bench = CommandBench(dut, "test_ring_index_rules", seed=25)
    rng = bench.rng
    env = bench.env
    rules = v4_rules(rng, 40)
    pool = rule_pool(rules, 32, rng)
    await bench.bring_up([V4], pool=pool, cmd_log2=6, cpl_log2=4)
    counter = await env.read_counter(COUNTER_INDEX_ILLEGAL)

    # Hold 8 commands pending behind a full completion ring
    size, cmd_size = env.cpl_size, env.cmd_size
    held = [Descriptor.fence()] * (size + 8)
    indices = bench.next_indices(len(held))
    submit_cycle = env.cycle
    await env.submit(held)
    await wait_stalled(bench)
    prod = env.cmd_prod
    cmd_cons = await env.csr_read(Csr.CMD_CONS)
    bench.log.info("stalled: CMD_PROD %d CMD_CONS %d", prod, cmd_cons)
    for value in (2 * cmd_size, (cmd_cons + cmd_size + 1) % (2 * cmd_size), prod - 1,
                  (cmd_cons - 1) % (2 * cmd_size), 0x1FFF):
        counter = await expect_index_refused(bench, Csr.CMD_PROD, value, ERR_CMD_PROD_ILLEGAL,
                                             FAULT_CMD_PROD_ILLEGAL, counter)
    await expect_index_accepted(bench, Csr.CMD_PROD, prod)

    cpl_prod = await env.csr_read(Csr.CPL_PROD)
    for value in ((cpl_prod + 1) % (2 * size), 2 * size, 0x1FFF):
        counter = await expect_index_refused(bench, Csr.CPL_CONS, value, ERR_CPL_CONS_ILLEGAL,
                                             FAULT_CPL_CONS_ILLEGAL, counter)
    await expect_index_accepted(bench, Csr.CPL_CONS, 0)
    completions = []
    for _ in range(4):
        completions.append(Completion.from_bytes(
            env.ram.read(env.cpl_entry_address(env.cpl_cons), DESC_BYTES)))
        env.cpl_cons += 1
    await expect_index_accepted(bench, Csr.CPL_CONS, env.cpl_cons)
    counter = await expect_index_refused(bench, Csr.CPL_CONS, env.cpl_cons - 2, ERR_CPL_CONS_ILLEGAL,
                                         FAULT_CPL_CONS_ILLEGAL, counter)
    completions += await env.collect(len(held) - 4)
    bench.check_completions(held, indices, completions, submit_cycle, env.cycle)

    # Wrap both rings several times at several sizes
    handles_in = []
    for cmd_log2, cpl_log2 in ((4, 4), (5, 4), (4, 6), (6, 5)):
        await bench.setup_rings(cmd_log2=cmd_log2, cpl_log2=cpl_log2)
        total = 2 * (2 << max(cmd_log2, cpl_log2)) + 5
        descriptors = []
        while len(descriptors) < total:
            rule = rng.choice(rules)
            if rule.handle in handles_in:
                descriptors.append(rule.delete())
                handles_in.remove(rule.handle)
            elif rng.random() < 0.5:
                descriptors.append(rule.insert())
                handles_in.append(rule.handle)
            else:
                descriptors.append(rng.choice([Descriptor.fence(), rule.read()]))
        for first in range(0, total, 13):
            await bench.run(descriptors[first:first + 13], pool=pool,
                            label=f"rings 2^{cmd_log2}/2^{cpl_log2}, commands {first}..")
        cmd_prod = await env.csr_read(Csr.CMD_PROD)
        bench.expect(cmd_prod == env.cmd_prod, f"CMD_PROD reads {cmd_prod}, host wrote {env.cmd_prod}")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_device_latency_after_start(dut):
    """DEVICE_LATENCY takes 2..12 before START only."""
    bench = CommandBench(dut, "test_device_latency_after_start", latency=5, seed=26)
    env = bench.env
    rng = bench.rng
    rules = v4_rules(rng, 8)
    pool = rule_pool(rules, 32, rng)
    await bench.bring_up([V4], pool=pool, start=False)
    for value in (0, 1, 13, 15):
        await bench.csr_write(Csr.DEVICE_LATENCY, value)
    latency = await env.csr_read(Csr.DEVICE_LATENCY)
    bench.expect(latency == 12, f"DEVICE_LATENCY reads {latency} after refused writes, expected 12")
    await bench.csr_write(Csr.DEVICE_LATENCY, 2)
    await bench.csr_write(Csr.DEVICE_LATENCY, 12)
    await bench.start()
    for value in (5, 7, 12, 2):
        await bench.csr_write(Csr.DEVICE_LATENCY, value)
    latency = await env.csr_read(Csr.DEVICE_LATENCY)
    bench.expect(latency == 5, f"DEVICE_LATENCY reads {latency} after START, expected 5")
    ctrl = await env.csr_read(Csr.CTRL)
    bench.expect(ctrl & CTRL_START, f"CTRL 0x{ctrl:x} lost START")
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEEEE0000)
    await bench.configure(V4)
    await bench.setup_rings()
    await bench.run([rule.insert() for rule in rules], pool=pool, label="inserts at L=5")
    await bench.search(pool, count=500)
    bench.finish()
