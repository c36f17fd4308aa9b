# Rule move tests

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from atc_defs import CTRL_SCRUB_ENABLE, Completion, Csr, Descriptor, Reason
from atc_model import AtcModel
from atc_ordering import OrderingChecker
from command_bench import (
    CommandBench,
    RegionSpec,
    acl_rule,
    chain,
    chain_rule,
    delete_highest,
    delete_lowest,
    expect_plan,
    insert_all,
    moves_from_ops,
    one,
    search_coverage,
    slot_of,
    with_misses,
)
from cases.gen_rule_sets import nested_route_set
from env.records import Counter, FaultCode, PoolEntry, TcamOp

ADDRESS = 0x5A3C9E71
ADDRESS6 = 0x2001_0DB8_85A3_0042_1000_8A2E_0370_7334

# Counters a clean move may not touch
QUIET_COUNTERS = (Counter.KEY_PARITY, Counter.SEARCH_DEVICE_ERROR, Counter.EXTRA_RSP,
                  Counter.WRONG_TAG)

REGION_DEGRADED = 1 << 0
REGION_FAIL_CLOSED = 1 << 1


def route_region(region, base, size, key_width=32):
    return RegionSpec(region, base=base, size=size, key_width=key_width,
                      default_action=0xD0000000 + region, fail_action=0xF0000000 + region)


def acl_region(region, base, size):
    return RegionSpec(region, base=base, size=size, key_width=64, acl=True,
                      default_action=0xD0000000 + region, fail_action=0xF0000000 + region)


async def log_moves(bench):
    inserts, total, worst, chain_max, over = bench.model.move_stats()
    bench.log.info("inserts %d, moves %d, worst %d, longest chain %d, over their chain %d",
                   inserts, total, worst, chain_max, len(over))
    bench.expect(not over, f"inserts with more moves than their chain: {over[:4]}")
    counted = await bench.env.read_counter(Counter.MOVES)
    bench.expect(counted == bench.model.moves_done,
                 f"counter MOVES {counted}, completions report {bench.model.moves_done} moves")


def five_chain(table, first_handle, address=ADDRESS):
    """/8, /16, /24 and two sibling /32 of one address: five rules whose order is
    forced once they fill a five-slot region (the two /32 in either order)."""
    rules = chain(table, 32, address, (8, 16, 24, 32), first_handle, 0x40000000 + 0x100 * table)
    rules.append(chain_rule(table, first_handle + 4, address ^ 1, 32, 32,
                            0x40000010 + 0x100 * table))
    return rules


# ----------------------------------------------------------------------------
# Whole-chain shifts


@cocotb.test()
async def test_chain_shift_down_ipv4(dut):
    """/1 to /32 and a sibling /32 fill a 33-slot region, the lower /32 is
    deleted, and /0 goes in: the whole chain shifts down one slot, 32 moves."""
    bench = CommandBench(dut, "test_chain_shift_down_ipv4", seed=71)
    region = route_region(0, base=100, size=33)
    rules = chain(region.region, 32, ADDRESS, range(1, 33), 1000, 0x41000000)
    sibling = chain_rule(region.region, 1040, ADDRESS ^ 1, 32, 32, 0x41000040)
    top = chain_rule(region.region, 1050, ADDRESS, 0, 32, 0x41000050)
    pool = with_misses(rules + [sibling, top], region.region)
    await bench.bring_up([region], pool=pool)
    bench.enable_op_checks()

    # Fill the region; the order of the chain is then forced
    await insert_all(bench, rules + [sibling], pool, "fill /1../32")
    await bench.check_device()
    await delete_lowest(bench, [rules[-1], sibling], pool, "open the bottom slot")

    # Insert /0 with searches for every prefix of the chain
    expect_plan(bench, top.insert(), "down", 32, "insert /0")
    cpl = await one(bench, top.insert(), pool, "insert /0 over the whole chain")
    bench.expect(cpl.moves == 32 and cpl.slot == region.base + 32,
                 f"insert /0: {cpl}, expected 32 moves and slot {region.base + 32}")
    await bench.check_device()
    await bench.check_usage([region.region])
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


@cocotb.test()
async def test_chain_shift_up_ipv4(dut):
    """A /1 to /31 chain shifts its whole length up into the only free slot at
    the top of the region (31 moves), after a downward shift of 31 that builds
    the table. /0 itself cannot shift up in a full region: no rule may sit
    above it, so the highest slot it can leave free is its own."""
    bench = CommandBench(dut, "test_chain_shift_up_ipv4", seed=72)
    region = route_region(1, base=200, size=33)
    rules = chain(region.region, 32, ADDRESS, range(1, 33), 1100, 0x42000000)
    sibling = chain_rule(region.region, 1140, ADDRESS ^ 1, 32, 32, 0x42000040)
    other = chain_rule(region.region, 1150, 0xC0000000, 1, 32, 0x42000050)
    pool = with_misses(rules + [sibling, other], region.region, width=31)
    await bench.bring_up([region], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, rules + [sibling], pool, "fill /1../32")

    # Put an unrelated /1 in the top slot, then open the bottom slot
    await one(bench, rules[0].delete(), pool, "delete /1 from the top")
    cpl = await one(bench, other.insert(), pool, "unrelated /1 into the top slot")
    bench.expect(cpl.slot == region.base + 32, f"unrelated /1 at slot {cpl.slot}")
    bottom = await delete_lowest(bench, [rules[-1], sibling], pool, "open the bottom slot")

    # /1 again: its descendants shift down into the bottom slot
    again = rules[0].insert(action=0x42000099)
    expect_plan(bench, again, "down", 31, "re-insert /1")
    cpl = await one(bench, again, pool, "re-insert /1, chain shifts down")
    bench.expect(cpl.moves == 31, f"re-insert /1: {cpl}, expected 31 moves")

    # Free the top slot; a new /32 pushes its 31 ancestors up into it
    await one(bench, other.delete(), pool, "delete the unrelated /1 at the top")
    leaf = bottom.insert(handle=1160, action=0x42000060)
    expect_plan(bench, leaf, "up", 31, "insert /32 under the chain")
    cpl = await one(bench, leaf, pool, "insert /32, chain shifts up")
    bench.expect(cpl.moves == 31, f"insert /32: {cpl}, expected 31 moves")
    await bench.check_device()
    await bench.check_usage([region.region])
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


@cocotb.test()
async def test_ipv6_chain_129(dut):
    """An IPv6 chain of 129 prefixes: /1 to /128 and a sibling /128 fill a
    129-slot region, the lower /128 goes, and /0 shifts 128 rules down."""
    bench = CommandBench(dut, "test_ipv6_chain_129", seed=73)
    region = route_region(2, base=0, size=129, key_width=128)
    rules = chain(region.region, 128, ADDRESS6, range(1, 129), 1200, 0x43000000)
    sibling = chain_rule(region.region, 1330, ADDRESS6 ^ 1, 128, 128, 0x43000100)
    top = chain_rule(region.region, 1340, ADDRESS6, 0, 128, 0x43000200)
    pool = with_misses(rules + [sibling, top], region.region, width=128)
    await bench.bring_up([region], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, rules + [sibling], pool, "fill /1../128", batch=16)
    await bench.check_device()
    await delete_lowest(bench, [rules[-1], sibling], pool, "open the bottom slot")

    plan = expect_plan(bench, top.insert(), "down", 128, "insert /0")
    started = bench.env.cycle
    cpl = await one(bench, top.insert(), pool, "insert /0 over 128 prefixes")
    bench.log.info("insert /0 with %d moves took %d cycles from submit to completion read",
                   cpl.moves, bench.env.cycle - started)
    bench.expect(cpl.moves == 128 and cpl.slot == plan.slot,
                 f"insert /0: {cpl}, expected 128 moves to slot {plan.slot}")
    bench.expect(cpl.moves + 1 <= 129, "moves plus the write exceed the chain plus one")
    await bench.check_device()
    await bench.check_usage([region.region])
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Cycles per move

# Op sequencer states, in the order of their declaration
OPS_IDLE, OPS_QUARANTINE, OPS_DATA_REQ, OPS_DATA_RSP, OPS_MASK_REQ, OPS_MASK_RSP = range(6)
OPS_INVALIDATE_REQ, OPS_INVALIDATE_RSP = 8, 9
MOVE_SLOT_PERIOD = 16


class MoveLoopProbe:
    """Counts, for every cycle that the move loop runs, what the update engine's
    op sequencer waits for: a device response, the bus, a freed slot's quarantine,
    the commit of the move before, or the shadow read of the next source."""

    def __init__(self, dut):
        shuf = dut.dut.u_shuf
        self.clk = dut.clk
        self.ops_state = shuf.u_route.u_ops.state_q
        self.on_source = shuf.u_route.u_ops.on_source_q
        move = shuf.u_route.u_move
        self.running = move.running_q
        self.ops_valid = move.ops_valid_q
        self.next_valid = move.next_valid_q
        self.commit_pending = move.commit_pending_q
        self.counts = {}
        self.active = True

    def classify(self):
        state = int(self.ops_state.value)
        pending = int(self.commit_pending.value)
        if state in (OPS_DATA_RSP, OPS_MASK_RSP, OPS_INVALIDATE_RSP):
            return "response"
        if state == OPS_INVALIDATE_REQ and int(self.on_source.value) and pending:
            return "commit"
        if state in (OPS_DATA_REQ, OPS_MASK_REQ, OPS_INVALIDATE_REQ):
            return "bus"
        if state == OPS_QUARANTINE:
            return "quarantine"
        if state == OPS_IDLE:
            if int(self.ops_valid.value) or (pending and not int(self.next_valid.value)):
                return "commit"
            if pending:
                return "release"
            return "fetch"
        return "other"

    async def sample(self):
        while self.active:
            await RisingEdge(self.clk)
            await ReadOnly()
            if int(self.running.value):
                kind = self.classify()
                self.counts[kind] = self.counts.get(kind, 0) + 1


async def measured_insert(bench, desc, pool, label):
    """Run one insert with its move loop probed; returns its completion, the cycles
    per move and the split of those cycles."""
    probe = MoveLoopProbe(bench.env.dut)
    task = cocotb.start_soon(probe.sample())
    cpl = await one(bench, desc, pool, label)
    probe.active = False
    await task
    await RisingEdge(probe.clk)
    moves = max(cpl.moves, 1)
    total = sum(probe.counts.values())
    ops = [op for op in bench.last_ops if op.op == TcamOp.WRITE_DATA]
    gaps = [b.cycle - a.cycle for a, b in zip(ops, ops[1:])][:cpl.moves]
    split = ", ".join(f"{kind} {count / moves:.1f}" for kind, count in sorted(probe.counts.items()))
    bench.log.info("FIGURE %s: %d moves, %.1f cycles per move (%s); WRITE_DATA every %.1f "
                   "cycles, %.2f reserved slots per move, %d of %d moves at three slots",
                   label, cpl.moves, total / moves, split, sum(gaps) / max(len(gaps), 1),
                   sum(gaps) / max(len(gaps), 1) / MOVE_SLOT_PERIOD,
                   sum(1 for gap in gaps if gap <= 3 * MOVE_SLOT_PERIOD), len(gaps))
    return cpl, total / moves


@cocotb.test()
async def test_move_cycles(dut):
    """Cycles per move of the /0 to /32 IPv4 shift and the 129-prefix IPv6 shift at
    L = 12, searches on every cycle and the scrub running, split by what the op
    sequencer waited for. The plan budgets three reserved slots per move."""
    bench = CommandBench(dut, "test_move_cycles", seed=79)
    ipv4 = route_region(0, base=100, size=33)
    ipv6 = route_region(2, base=200, size=129, key_width=128)
    rules4 = chain(ipv4.region, 32, ADDRESS, range(1, 33), 1000, 0x41000000)
    sibling4 = chain_rule(ipv4.region, 1040, ADDRESS ^ 1, 32, 32, 0x41000040)
    top4 = chain_rule(ipv4.region, 1050, ADDRESS, 0, 32, 0x41000050)
    rules6 = chain(ipv6.region, 128, ADDRESS6, range(1, 129), 1200, 0x43000000)
    sibling6 = chain_rule(ipv6.region, 1330, ADDRESS6 ^ 1, 128, 128, 0x43000100)
    top6 = chain_rule(ipv6.region, 1340, ADDRESS6, 0, 128, 0x43000200)
    pool = (with_misses(rules4 + [sibling4, top4], ipv4.region)
            + with_misses(rules6 + [sibling6, top6], ipv6.region, width=128))
    await bench.bring_up([ipv4, ipv6], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, rules4 + [sibling4], pool, "fill /1../32")
    await insert_all(bench, rules6 + [sibling6], pool, "fill /1../128", batch=16)
    await delete_lowest(bench, [rules4[-1], sibling4], pool, "open the IPv4 bottom slot")
    await delete_lowest(bench, [rules6[-1], sibling6], pool, "open the IPv6 bottom slot")

    # Run the scrub beside the moves
    ctrl = await bench.env.csr_read(Csr.CTRL)
    await bench.csr_write(Csr.CTRL, ctrl | CTRL_SCRUB_ENABLE)

    cpl4, _ = await measured_insert(bench, top4.insert(), pool, "IPv4 /0 over /1../32")
    bench.expect(cpl4.moves == 32, f"IPv4 /0: {cpl4}, expected 32 moves")
    cpl6, _ = await measured_insert(bench, top6.insert(), pool, "IPv6 /0 over /1../128")
    bench.expect(cpl6.moves == 128, f"IPv6 /0: {cpl6}, expected 128 moves")
    await bench.check_device()
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Searches on the moving rule


@cocotb.test()
async def test_search_moved_key_every_cycle(dut):
    """A search for the key of a rule being moved on every cycle of its move:
    each prefix of a route chain in turn, and an ACL rule."""
    bench = CommandBench(dut, "test_search_moved_key_every_cycle", seed=74)
    regions = [route_region(r, base=300 + 8 * r, size=5) for r in range(4)]
    acl = acl_region(4, base=400, size=6)
    chains = [five_chain(spec.region, 1400 + 10 * spec.region) for spec in regions]
    acl_rules = [acl_rule(acl.region, 1500 + n, priority, 0x1000 + n, 0x45000000 + n)
                 for n, priority in enumerate((1, 2, 3, 4, 5, 5))]
    everything = [rule for rules in chains for rule in rules] + acl_rules
    pool = with_misses(everything, 0)
    await bench.bring_up(regions + [acl], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, everything, pool, "fill")

    # Route: /4 over the chain, searching one chain member at a time
    for spec, rules in zip(regions, chains):
        await delete_lowest(bench, rules[3:], pool, f"region {spec.region}: open the bottom")
        searched = [rule for rule in rules if slot_of(bench, rule) is not None][spec.region]
        top = chain_rule(spec.region, 1490 + spec.region, ADDRESS, 4, 32, 0x44000000 + spec.region)
        expect_plan(bench, top.insert(), "down", 4, f"region {spec.region}: insert /4")
        entry = searched.entry()
        cpl = await one(bench, top.insert(), [entry],
                        f"region {spec.region}: insert /4, searching /{searched.length} only")
        bench.expect(cpl.moves == 4, f"region {spec.region}: {cpl}, expected 4 moves")
        share, span = search_coverage(bench, bench.last_batch, bench.last_ops, {entry})
        bench.log.info("region %d: searches in %.3f of the %d cycles of the moves", spec.region,
                       share, span)
        bench.expect(share >= 15 / 16 - 0.02,
                     f"region {spec.region}: searches in only {share:.3f} of the move cycles")

    # ACL: a tied first-band rule pushes one rule of every band up
    await delete_highest(bench, acl_rules[4:], pool, "ACL: open the top slot")
    newcomer = acl_rule(acl.region, 1510, 1, 0x1100, 0x45000100)
    expect_plan(bench, newcomer.insert(), "up", 4, "ACL: insert priority 1")
    entry = acl_rules[2].entry()
    cpl = await one(bench, newcomer.insert(), [entry], "ACL: insert, searching the priority 3 rule")
    bench.expect(cpl.moves == 4, f"ACL: {cpl}, expected 4 moves")
    share, span = search_coverage(bench, bench.last_batch, bench.last_ops, {entry})
    bench.log.info("ACL: searches in %.3f of the %d cycles of the moves", share, span)
    bench.expect(share >= 15 / 16 - 0.02, f"ACL: searches in only {share:.3f} of the move cycles")
    await bench.check_device()
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Device errors during moves


async def faulted_insert(bench, desc, pool, arm, label, degrades=None):
    """Run one INSERT with a device fault armed and searches on; returns the
    completion, counter deltas, fault records and device ops. degrades names
    a region the command leaves degraded and fail-closed."""
    env = bench.env
    await env.drain_faults()
    before = await env.read_counters()
    bench.check_device_ops(f"{label}: before")
    await arm(env.device)
    await bench.start_searches(pool)
    indices = bench.next_indices(1)
    submit_cycle = env.cycle
    completions = await env.run_commands([desc])
    collect_cycle = env.cycle
    await bench.stop_searches()
    ops = [op for op in env.device.read_ops() if op.op != TcamOp.READ]
    bench.check_completions([desc], indices, completions, submit_cycle, collect_cycle,
                            device_fault=True, moves_seen=moves_from_ops(ops))
    if degrades is not None:
        start, end = bench.last_windows[0]
        bench.model.set_region_flags(degrades, start=start, end=end, degraded=True,
                                     fail_closed=True)
    bench.fail(bench.checker.check())
    after = await env.read_counters()
    faults = await env.drain_faults()
    pending = env.device.pending()
    if pending:
        bench.fail([f"{label}: injected fault never fired (pending 0x{pending:x})"])
        await env.device.clear_faults()
    deltas = [(new - old) & 0xFFFFFFFF for new, old in zip(after, before)]
    bench.log.info("%s: %s, faults [%s], ops %s", label, completions[0],
                   ", ".join(str(record) for record in faults),
                   [(op.op.name, op.index, op.performed) for op in ops])
    return completions[0], deltas, faults, ops


def expect_counts(bench, label, deltas, exact):
    values = {counter: 0 for counter in QUIET_COUNTERS}
    values.update(exact)
    for counter, value in values.items():
        bench.expect(deltas[counter] == value,
                     f"{label}: counter {counter.name} moved by {deltas[counter]}, expected {value}")


def expect_faults(bench, label, faults, exact):
    codes = [record.code for record in faults]
    shown = [str(record) for record in faults]
    for code, count in exact.items():
        bench.expect(codes.count(code) == count,
                     f"{label}: {codes.count(code)} {code.name} records, expected {count}: {shown}")
    extra = [str(record) for record in faults if record.code not in exact]
    bench.expect(not extra, f"{label}: unexpected fault records {extra}")


@cocotb.test()
async def test_move_device_errors(dut):
    """Device errors on the second move of a four-move insert: a parity error
    on the target's WRITE_MASK_VALID or WRITE_DATA (op discarded or performed)
    and a missing response on each roll the move back and fail the insert with
    the first move kept. A source INVALIDATE that fails every retry degrades
    the region with both copies accounted, and FLUSH_REGION recovers it."""
    bench = CommandBench(dut, "test_move_device_errors", latency=7, seed=75)
    env = bench.env
    regions = [route_region(r, base=500 + 8 * r, size=5) for r in range(7)]
    chains = [five_chain(spec.region, 1600 + 10 * spec.region) for spec in regions]
    tops = [chain_rule(spec.region, 1690 + spec.region, ADDRESS, 4, 32, 0x46000000 + spec.region)
            for spec in regions]
    everything = [rule for rules in chains for rule in rules] + tops
    pool = with_misses(everything, 0)
    await bench.bring_up(regions, pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, [rule for rules in chains for rule in rules], pool, "fill")
    for spec, rules in zip(regions, chains):
        await delete_lowest(bench, rules[3:], pool, f"region {spec.region}: open the bottom")

    variants = (
        ("WRITE_MASK_VALID parity, discarded", TcamOp.WRITE_MASK_VALID, "parity", False),
        ("WRITE_MASK_VALID parity, performed", TcamOp.WRITE_MASK_VALID, "parity", True),
        ("WRITE_MASK_VALID response missing", TcamOp.WRITE_MASK_VALID, "drop", True),
        ("WRITE_DATA parity, discarded", TcamOp.WRITE_DATA, "parity", False),
        ("WRITE_DATA parity, performed", TcamOp.WRITE_DATA, "parity", True),
        ("WRITE_DATA response missing", TcamOp.WRITE_DATA, "drop", True),
    )
    for spec, rules, top, (label, op, kind, perform) in zip(regions, chains, tops, variants):
        plan = expect_plan(bench, top.insert(), "down", 4, label)
        source, target = plan.moves[1]
        keys = [rule.entry() for rule in rules if slot_of(bench, rule) is not None] + [top.entry()]

        def arm(device, op=op, kind=kind, perform=perform, target=target):
            if kind == "drop":
                return device.drop_response(op=op, index=target)
            return device.force_parity(op=op, perform=perform, index=target)

        cpl, deltas, faults, ops = await faulted_insert(bench, top.insert(), keys, arm, label)
        bench.expect(cpl.reason == Reason.DEVICE_ERROR and cpl.moves == 1 and cpl.slot == 0,
                     f"{label}: {cpl}, expected DEVICE_ERROR with 1 move and no slot")

        # Ops: the first move whole, the second up to the failed write, then
        # the target invalidated; the second move's source is never invalidated
        first_source, first_target = plan.moves[0]
        expected = [(TcamOp.WRITE_DATA, first_target), (TcamOp.WRITE_MASK_VALID, first_target),
                    (TcamOp.INVALIDATE, first_source), (TcamOp.WRITE_DATA, target)]
        if op == TcamOp.WRITE_MASK_VALID:
            expected.append((TcamOp.WRITE_MASK_VALID, target))
        expected.append((TcamOp.INVALIDATE, target))
        seen = [(item.op, item.index) for item in ops]
        bench.expect(seen == expected, f"{label}: device ops {seen}, expected {expected}")
        bench.expect(all(item.performed for item in ops if item.op == TcamOp.INVALIDATE),
                     f"{label}: an INVALIDATE was discarded")
        drop = int(kind == "drop")
        expect_counts(bench, label, deltas, {
            Counter.COMMANDS_FAILED: 1,
            Counter.COMMANDS_OK: 0,
            Counter.UPDATE_DEVICE_ERROR: 1,
            Counter.MISSING_RSP: drop,
            Counter.MOVES: 1,
        })
        expected_faults = {FaultCode.UPDATE_DEVICE_ERROR: 1}
        if drop:
            expected_faults[FaultCode.MISSING_RSP] = 1
        expect_faults(bench, label, faults, expected_faults)
        status = await env.region_status(spec.region)
        bench.expect(status & (REGION_DEGRADED | REGION_FAIL_CLOSED) == 0,
                     f"{label}: REGION_STATUS 0x{status:x}")
        await bench.check_usage([spec.region])
        bench.invalidated_at[target] = next(item.cycle for item in reversed(ops)
                                            if item.op == TcamOp.INVALIDATE)
        await bench.check_device()

        # Later commands see the table as the device holds it
        await bench.read_all(label=f"{label}: READ of every handle")
        cpl = await one(bench, top.insert(), keys, f"{label}: the same insert again")
        await bench.search(pool, count=300)

    # A source INVALIDATE that fails every attempt
    spec, rules, top = regions[6], chains[6], tops[6]
    label = "source INVALIDATE fails four times"
    plan = expect_plan(bench, top.insert(), "down", 4, label)
    source, target = plan.moves[0]
    keys = [rule.entry() for rule in rules if slot_of(bench, rule) is not None] + [top.entry()]

    def arm_invalidate(device):
        return device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=4, index=source)

    mover = next(rule for rule in rules if slot_of(bench, rule) == source)
    cpl, deltas, faults, ops = await faulted_insert(bench, top.insert(), keys, arm_invalidate, label,
                                                    degrades=spec.region)
    bench.expect(cpl.reason == Reason.DEVICE_ERROR and cpl.moves in (0, 1),
                 f"{label}: {cpl}, expected DEVICE_ERROR with 0 or 1 moves")
    seen = [(item.op, item.index, item.performed) for item in ops]
    expected = [(TcamOp.WRITE_DATA, target, True), (TcamOp.WRITE_MASK_VALID, target, True)]
    expected += [(TcamOp.INVALIDATE, source, False)] * 4
    bench.expect(seen == expected, f"{label}: device ops {seen}, expected {expected}")
    expect_counts(bench, label, deltas, {
        Counter.COMMANDS_FAILED: 1,
        Counter.COMMANDS_OK: 0,
        Counter.UPDATE_DEVICE_ERROR: 4,
        Counter.MISSING_RSP: 0,
    })
    expect_faults(bench, label, faults, {FaultCode.UPDATE_DEVICE_ERROR: 4,
                                         FaultCode.INVALIDATE_FAILED: 1})

    # The rule is in both slots; READ tells which one the block names
    cpls = await env.run_commands([mover.read()])
    bench.read_cursor = len(bench.read_log)
    bench.cpl_write_cursor = len(bench.write_log)
    named = cpls[0].slot
    bench.expect(cpls[0].reason == Reason.OK and named in (source, target),
                 f"{label}: READ of the moved rule {cpls[0]}, expected slot {source} or {target}")
    if named in (source, target):
        if slot_of(bench, mover) != named:
            bench.model.set_rule_slot(mover.handle, named)
        bench.model.strand_copy(spec.region, target if named == source else source)
    status = await env.region_status(spec.region)
    bench.expect(status & 0x3 == 0x3, f"{label}: REGION_STATUS 0x{status:x}, expected degraded "
                 "and fail-closed")
    await bench.check_usage([spec.region])
    await bench.check_device()
    await one(bench, top.insert(), keys, f"{label}: insert refused", Reason.REGION_DEGRADED)
    await bench.search(pool, count=300)

    # FLUSH_REGION clears both copies and recovers the region
    bench.check_ops = False
    await one(bench, Descriptor.flush(spec.region), keys, f"{label}: FLUSH_REGION")
    flushed = [op for op in env.device.read_ops() if op.op == TcamOp.INVALIDATE]
    region_slots = set(range(spec.base, spec.base + spec.size))
    bench.expect(region_slots <= {op.index for op in flushed},
                 f"{label}: flush invalidated {sorted({op.index for op in flushed})}")
    bench.enable_op_checks()
    for op in flushed:
        bench.invalidated_at[op.index] = op.cycle
    await bench.check_usage([spec.region])
    await bench.check_device()
    await insert_all(bench, rules[:4] + [top], keys, f"{label}: rules again after the flush")
    await bench.search(pool, count=500)
    await bench.check_device()
    await log_moves(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# ACL bands


@cocotb.test()
async def test_acl_255_bands(dut):
    """An ACL insert of priority 0 into a full first band, with one rule in
    every band 1 to 255 and the only free slot at the top: one rule of each of
    the 255 bands moves up."""
    bench = CommandBench(dut, "test_acl_255_bands", seed=76)
    region = acl_region(5, base=1024, size=257)
    rules = [acl_rule(region.region, 2000 + priority, priority, 0x10000 + priority,
                      0x47000000 + priority) for priority in range(256)]
    twin = acl_rule(region.region, 2300, 255, 0x10300, 0x47000300)
    pool = with_misses(rules + [twin], region.region, width=64)
    await bench.bring_up([region], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, rules + [twin], pool, "fill bands 0 to 255", batch=16)
    await bench.check_device()
    await delete_highest(bench, [rules[255], twin], pool, "open the top slot")

    newcomer = acl_rule(region.region, 2400, 0, 0x10400, 0x47000400)
    expect_plan(bench, newcomer.insert(), "up", 255, "insert priority 0")
    started = bench.env.cycle
    cpl = await one(bench, newcomer.insert(), pool, "insert priority 0 through every band")
    bench.log.info("255-band insert took %d cycles from submit to completion read",
                   bench.env.cycle - started)
    bench.expect(cpl.moves == 255, f"insert priority 0: {cpl}, expected 255 moves")
    moves = await bench.env.read_counter(Counter.MOVES)
    bench.log.info("MOVES counter %d", moves)
    await bench.check_device()
    await bench.check_usage([region.region])
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


@cocotb.test()
async def test_acl_moves_up_and_down(dut):
    """ACL inserts where moving down costs fewer moves than up, and the other
    way round."""
    bench = CommandBench(dut, "test_acl_moves_up_and_down", seed=77)
    region = acl_region(6, base=1400, size=10)
    rules = [acl_rule(region.region, 2500 + p, p, 0x2000 + p, 0x48000000 + p) for p in range(1, 11)]
    low = acl_rule(region.region, 2520, 3, 0x2020, 0x48000020)
    high = acl_rule(region.region, 2521, 8, 0x2021, 0x48000021)
    pool = with_misses(rules + [low, high], region.region, width=64)
    await bench.bring_up([region], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, rules, pool, "fill priorities 1 to 10")
    await one(bench, rules[0].delete(), pool, "delete priority 1 at the bottom")
    await one(bench, rules[9].delete(), pool, "delete priority 10 at the top")

    # Priority 3: one band down against six bands up
    expect_plan(bench, low.insert(), "down", 1, "insert priority 3")
    cpl = await one(bench, low.insert(), pool, "insert priority 3, moving down")
    bench.expect(cpl.moves == 1, f"priority 3: {cpl}, expected 1 move")

    # Priority 8: one band up against five bands down
    await one(bench, rules[1].delete(), pool, "delete priority 2 at the bottom")
    expect_plan(bench, high.insert(), "up", 1, "insert priority 8")
    cpl = await one(bench, high.insert(), pool, "insert priority 8, moving up")
    bench.expect(cpl.moves == 1, f"priority 8: {cpl}, expected 1 move")
    await bench.check_device()
    await bench.check_usage([region.region])
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Quarantine and re-insert


@cocotb.test()
async def test_move_into_quarantined_slot(dut):
    """DELETE of the lowest rule and at once an INSERT whose first move targets
    the slot just freed: the move waits for the quarantine release, and a
    search for the deleted rule's key on every cycle never reads the action
    of the rule moved in."""
    bench = CommandBench(dut, "test_move_into_quarantined_slot", latency=12, seed=78)
    region = route_region(0, base=40, size=5)
    rules = five_chain(region.region, 2600)
    top = chain_rule(region.region, 2690, ADDRESS, 4, 32, 0x49000090)
    pool = with_misses(rules + [top], region.region)
    await bench.bring_up([region], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, rules, pool, "fill")

    lowest = min(rules[3:], key=lambda rule: slot_of(bench, rule))
    freed = slot_of(bench, lowest)
    await bench.run([lowest.delete(), top.insert()], pool=[lowest.entry()],
                    label="delete the lowest /32 and insert /4 at once")
    invalidate = next((op for op in bench.last_ops
                       if op.op == TcamOp.INVALIDATE and op.index == freed), None)
    write = next((op for op in bench.last_ops
                  if op.op == TcamOp.WRITE_DATA and op.index == freed), None)
    bench.expect(invalidate is not None and write is not None,
                 f"no INVALIDATE and later WRITE_DATA of slot {freed}")
    if invalidate is not None and write is not None:
        gap = write.cycle - invalidate.cycle
        bench.log.info("slot %d: INVALIDATE at %d, WRITE_DATA of the moved rule at %d (%d cycles, "
                       "L = %d)", freed, invalidate.cycle, write.cycle, gap, bench.env.latency)
        bench.expect(gap >= bench.env.latency + 1,
                     f"slot {freed} rewritten {gap} cycles after its INVALIDATE")
    moved = bench.model.inserts[-1]
    bench.expect(moved.moves == 4, f"insert /4 moved {moved.moves} rules, expected 4")
    await bench.check_device()
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


@cocotb.test()
async def test_delete_ancestor_reinsert_full_region(dut):
    """In a full region, DELETE of an ancestor followed at once by an INSERT
    that takes its slot and the re-insert of the same prefix with a new action,
    which then has to move two rules down. Then DELETE and re-insert under a
    new handle back to back."""
    bench = CommandBench(dut, "test_delete_ancestor_reinsert_full_region", seed=79)
    region = route_region(1, base=60, size=4)
    parent, ancestor, child = chain(region.region, 32, ADDRESS, (8, 16, 24), 2700, 0x4A000000)
    twin = chain_rule(region.region, 2703, ADDRESS ^ (1 << 8), 24, 32, 0x4A000003)
    middle = chain_rule(region.region, 2704, ADDRESS, 20, 32, 0x4A000004)
    rules = [parent, ancestor, child, twin, middle]
    pool = with_misses(rules, region.region)
    await bench.bring_up([region], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, [parent, ancestor, child, twin], pool, "fill")
    lowest = await delete_lowest(bench, [child, twin], pool, "open the bottom slot")
    kept = twin if lowest is child else child
    ancestor_pool = with_misses([parent, ancestor, kept, middle], region.region)

    # DELETE /16, INSERT /20 into its slot, INSERT /16 again with a new action
    again = ancestor.insert(action=0x4A0000AA)
    cpls = await bench.run([ancestor.delete(), middle.insert(), again], pool=ancestor_pool,
                           label="delete /16, insert /20, re-insert /16")
    bench.log.info("completions: %s", [str(cpl) for cpl in cpls])
    bench.expect(cpls[2].reason == Reason.OK and cpls[2].moves == 2,
                 f"re-insert /16: {cpls[2]}, expected OK with 2 moves")
    used = bench.model.region_used(region.region)
    bench.expect(used == region.size, f"region holds {used} rules, expected full")

    # DELETE and re-insert under a new handle, back to back, in the full region
    renamed = ancestor.insert(handle=2710, action=0x4A0000BB)
    await bench.run([ancestor.delete(), renamed], pool=ancestor_pool,
                    label="delete /16, re-insert it under a new handle")
    await bench.run([Descriptor.delete(region.region, 2710), ancestor.insert(action=0x4A0000CC)],
                    pool=ancestor_pool, label="delete /16, re-insert under the first handle")
    await bench.check_device()
    await bench.read_all()
    await log_moves(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Reset in mid-move


@cocotb.test()
async def test_reset_mid_move(dut):
    """Reset while a 128-move IPv6 insert runs under full-rate searches: the
    results before the reset are checked, the CSRs answer in the first cycle
    after it, the held search goes in the first ready cycle, and moves work
    again after the restart."""
    bench = CommandBench(dut, "test_reset_mid_move", latency=12, seed=80)
    env = bench.env
    region = route_region(2, base=0, size=129, key_width=128)
    rules = chain(region.region, 128, ADDRESS6, range(1, 129), 2800, 0x4B000000)
    sibling = chain_rule(region.region, 2930, ADDRESS6 ^ 1, 128, 128, 0x4B000100)
    top = chain_rule(region.region, 2940, ADDRESS6, 0, 128, 0x4B000200)
    pool = with_misses(rules + [sibling, top], region.region, width=128)
    await bench.bring_up([region], pool=pool)
    bench.enable_op_checks()
    await insert_all(bench, rules + [sibling], pool, "fill /1../128", batch=16)
    await delete_lowest(bench, [rules[-1], sibling], pool, "open the bottom slot")
    plan = expect_plan(bench, top.insert(), "down", 128, "insert /0")

    # Start the insert under searches and reset after about 20 moves
    await bench.start_searches(pool)
    masks_before = env.device.stats().write_mask_valid
    index = bench.next_indices(1)[0]
    submit_cycle = env.cycle
    await env.submit([top.insert()])
    for _ in range(2000):
        if env.device.stats().write_mask_valid - masks_before >= 20:
            break
        await ClockCycles(dut.clk, 8)
    moved = env.device.stats().write_mask_valid - masks_before
    bench.expect(20 <= moved < 128, f"{moved} moves done before the reset")
    reset_at = env.cycle
    await env.reset(cycles=5, keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"ID 0x{ident:08x} in the first access after reset")
    bench.log.info("reset at cycle %d after %d moves, ID read back at %d", reset_at, moved,
                   env.cycle)

    # Searches before the reset: the table before or after the interrupted insert
    old_checker = bench.checker
    bench.fail(bench.model.step(top.insert(), _completion(top.insert(), index, plan), index,
                                start=submit_cycle, end=reset_at))
    await env.start()
    await ClockCycles(dut.clk, 200)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    bench.expect(len(batch.resets) == 1, f"resets seen by the testbench {batch.resets}")
    reset_cycle = batch.resets[0] if batch.resets else reset_at
    latency = env.latency + 4
    late = [req for req in batch.lost if req.cycle <= reset_cycle - latency - 2]
    bench.expect(not late, f"{len(late)} searches lost that were taken long before the reset")
    bench.expect(not batch.orphans, f"{len(batch.orphans)} results without a request")
    for request, result in batch.pairs():
        if result.cycle < reset_cycle:
            old_checker.add_result(request.cycle, request.entry.table, request.entry.key,
                                   result.hit, result.action, result.status, result.slot,
                                   parity_ok=not request.entry.bad_parity)
    bench.fail(old_checker.check())
    after = [(req, res) for req, res in batch.pairs() if res.cycle > reset_cycle]
    ready = [cycle for cycle in batch.ready_cycles if cycle > reset_cycle]
    bench.expect(len(ready) == 1 and after and after[0][0].cycle == ready[0],
                 f"first search after reset at {after[0][0].cycle if after else None}, "
                 f"lookup_ready rose at {ready}")

    # A new start: the region is gone until it is configured again
    small = route_region(3, base=200, size=5)
    rules5 = five_chain(small.region, 2950)
    top5 = chain_rule(small.region, 2960, ADDRESS, 4, 32, 0x4B000300)
    pool5 = with_misses(rules5 + [top5], small.region)
    bench.model = AtcModel()
    bench.checker = OrderingChecker(bench.model)
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool + pool5])
    bench.model.csr_write(Csr.DEVICE_LATENCY, env.latency, 0)
    bench.model.csr_write(Csr.CTRL, 1, 0)
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEEEE0000)
    for req, res in after:
        bench.checker.add_result(req.cycle, req.entry.table, req.entry.key, res.hit, res.action,
                                 res.status, res.slot, parity_ok=not req.entry.bad_parity)
    await bench.configure(small)
    await bench.setup_rings()
    bench.enable_op_checks()
    await insert_all(bench, rules5, pool5, "after reset: fill")
    await delete_lowest(bench, rules5[3:], pool5, "after reset: open the bottom")
    expect_plan(bench, top5.insert(), "down", 4, "after reset: insert /4")
    cpl = await one(bench, top5.insert(), pool5, "after reset: insert /4")
    bench.expect(cpl.moves == 4, f"after reset: {cpl}, expected 4 moves")
    await bench.check_device()
    bench.finish()


def _completion(desc, index, plan):
    """The completion an interrupted INSERT would have written, for the table
    after it."""
    return Completion(index=index, opcode=desc.opcode, reason=Reason.OK, handle=desc.handle,
                      slot=plan.slot, moves=len(plan.moves))


# ----------------------------------------------------------------------------
# Long random runs near full


async def random_near_full(dut, name, seed, commands):
    bench = CommandBench(dut, name, seed=seed, axi_pause=0.3, axil_pause=0.2)
    rng = random.Random(seed)
    v4 = route_region(0, base=0, size=256)
    v6 = route_region(1, base=256, size=128, key_width=128)
    acl = acl_region(2, base=384, size=128)
    candidates = {v4.region: [], v6.region: [], acl.region: []}
    handle = 3000
    for spec, width, count in ((v4, 32, 420), (v6, 128, 220)):
        for prefix, length in nested_route_set(width, count, seed=seed)[:count]:
            address = (prefix << (width - length)) | rng.getrandbits(width - length)
            candidates[spec.region].append(
                chain_rule(spec.region, handle, address, length, width, 0x50000000 + handle))
            handle += 1
    for n in range(220):
        priority = rng.choice([1, 2, 3, 3, 5, 8, 8, 13, 21, 40, 90, 200])
        mask = 0
        for low in range(0, 64, 8):
            if rng.random() < 0.5:
                mask |= 0xFF << low
        candidates[acl.region].append(
            acl_rule(acl.region, handle, priority, rng.getrandbits(64), 0x50000000 + handle, mask))
        handle += 1
    everything = [rule for rules in candidates.values() for rule in rules]
    pool = [rule.entry() for rule in everything]
    pool += [PoolEntry(rng.getrandbits(32), v4.region), PoolEntry(rng.getrandbits(64), acl.region)]
    pool = list(dict.fromkeys(pool))
    await bench.bring_up([v4, v6, acl], pool=pool)
    bench.enable_op_checks()

    # Fill every region to about 90%
    for spec in (v4, v6, acl):
        target = spec.size * 9 // 10
        await insert_all(bench, candidates[spec.region][:target], pool,
                         f"fill region {spec.region}", batch=16)
    await bench.check_device()

    # Random inserts, deletes and modifies in batches of eight
    for batch_number in range(commands // 8):
        live = dict(bench.model.handle_region)
        batch = []
        for _ in range(8):
            spec = rng.choice((v4, v4, v6, acl))
            mine = [h for h, region in live.items() if region == spec.region]
            used = len(mine)
            roll = rng.random()
            if roll < 0.15 and mine:
                chosen = rng.choice(mine)
                batch.append(Descriptor.modify(spec.region, chosen, rng.getrandbits(32)))
            elif (roll < 0.57 or used >= spec.size) and mine and used > spec.size * 8 // 10:
                chosen = rng.choice(mine)
                del live[chosen]
                batch.append(Descriptor.delete(spec.region, chosen))
            else:
                idle = [rule for rule in candidates[spec.region] if rule.handle not in live]
                if not idle:
                    continue
                rule = rng.choice(idle)
                live[rule.handle] = spec.region
                batch.append(rule.insert(action=rng.getrandbits(32)))
        if not batch:
            continue
        await bench.run(batch, pool=pool, label=f"random batch {batch_number}")
        if batch_number % 10 == 9:
            await bench.check_device()
            await bench.check_usage([v4.region, v6.region, acl.region])
    await bench.read_all()
    await bench.check_device()
    await log_moves(bench)
    gaps = bench.quarantine_gaps
    if gaps:
        bench.log.info("rewrites of freed slots: %d, shortest gap after the INVALIDATE %d cycles",
                       len(gaps), min(gaps))
    bench.finish()


@cocotb.test()
async def test_random_near_full_seed1(dut):
    """Random inserts, deletes and modifies in IPv4, IPv6 and ACL regions near
    full, with AXI backpressure and full-rate searches (seed 81)."""
    await random_near_full(dut, "test_random_near_full_seed1", 81, 480)


@cocotb.test()
async def test_random_near_full_seed2(dut):
    """The same run on seed 82."""
    await random_near_full(dut, "test_random_near_full_seed2", 82, 480)
