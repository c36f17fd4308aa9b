# Whole-chain shifts with the scrub on and their cycles per move

from collections import Counter as Tally

import cocotb

from atc_defs import CTRL_SCRUB_ENABLE, SLOT_PERIOD, Csr
from command_bench import (
    CommandBench,
    chain,
    chain_rule,
    delete_lowest,
    expect_plan,
    insert_all,
    one,
    search_coverage,
    slot_of,
    with_misses,
)
from env.read_log import ReadLog
from env.records import Counter
from test_moves import ADDRESS, ADDRESS6, log_moves, route_region

LATENCY = 12

# Searches for the searched key must be taken in 15 of every 16 cycles of a
# command's moves, less a little for the cycles at either end
COVERAGE_TARGET = 15 / 16 - 0.02


def spread(values):
    if not values:
        return "none"
    return f"mean {sum(values) / len(values):.1f}, min {min(values)}, max {max(values)}"


def move_timing(ops, reads, latency):
    """Cycles per move of one INSERT, read from the TCAM bus.

    ops are the INSERT's update ops in bus order (three per move, then the
    rule's own two writes) and reads the scrub READs on the bus meanwhile. A
    response is on the bus L cycles after its op, so the gap after a response
    is the next op's cycle less the op's cycle less L (1 at the earliest).
    """
    count = (len(ops) - 2) // 3
    starts = [ops[3 * move].cycle for move in range(count)]
    per_move = [later - earlier for earlier, later in zip(starts, starts[1:])]
    inside, between = [], []
    for move in range(count):
        first, second, third = ops[3 * move:3 * move + 3]
        inside += [second.cycle - first.cycle - latency, third.cycle - second.cycle - latency]
        if move + 1 < count:
            between.append(ops[3 * move + 3].cycle - third.cycle - latency)
    span_first, span_last = ops[0].cycle, ops[-1].cycle + latency
    reads = [read for read in reads if span_first <= read.cycle <= span_last]

    # The reserved bus cycle is the phase that carries the update ops
    phase = Tally(op.cycle % SLOT_PERIOD for op in ops).most_common(1)[0][0]
    reserved = sum(1 for cycle in range(span_first, span_last + 1)
                   if cycle % SLOT_PERIOD == phase)
    update_slots = sum(1 for op in ops if op.cycle % SLOT_PERIOD == phase)
    read_slots = sum(1 for read in reads if read.cycle % SLOT_PERIOD == phase)
    return dict(
        moves=count,
        span=span_last - span_first,
        per_move=per_move,
        average=(starts[-1] - starts[0]) / (count - 1) if count > 1 else 0.0,
        inside=inside,
        between=between,
        reserved=reserved,
        update_slots=update_slots,
        read_slots=read_slots,
        idle_slots=reserved - update_slots - read_slots,
        off_phase=len(ops) - update_slots + len(reads) - read_slots,
    )


def log_timing(bench, label, timing):
    bench.log.info("%s: %d moves over %d cycles, %.1f cycles per move (between move starts: %s)",
                   label, timing["moves"], timing["span"], timing["average"],
                   spread(timing["per_move"]))
    bench.log.info("%s: cycles from a response to the next op of the same move: %s; to the "
                   "first op of the next move: %s", label, spread(timing["inside"]),
                   spread(timing["between"]))
    bench.log.info("%s: %d reserved bus cycles, %d taken by update ops, %d by scrub READs, %d "
                   "unused; %d ops off the reserved cycle", label, timing["reserved"],
                   timing["update_slots"], timing["read_slots"], timing["idle_slots"],
                   timing["off_phase"])


async def scrub_on(bench):
    ctrl = await bench.env.csr_read(Csr.CTRL)
    await bench.csr_write(Csr.CTRL, ctrl | CTRL_SCRUB_ENABLE)
    return ReadLog(bench.env.device)


async def expect_clean_scrub(bench):
    for counter in (Counter.SCRUB_MISMATCHES, Counter.SCRUB_REPAIRS):
        value = await bench.env.read_counter(counter)
        bench.expect(value == 0, f"counter {counter.name} at {value} on a clean table")
    reads = await bench.env.read_counter(Counter.SCRUB_READS)
    bench.log.info("scrub: %d READs in the test", reads)
    bench.expect(reads > 0, "the scrub made no READ")


def expect_coverage(bench, entry, label):
    share, span = search_coverage(bench, bench.last_batch, bench.last_ops, {entry})
    bench.log.info("%s: the searched key in %.3f of the %d cycles of the moves", label, share, span)
    bench.expect(share >= COVERAGE_TARGET,
                 f"{label}: the searched key in only {share:.3f} of the move cycles")


async def searched_run(bench, desc, entry, label):
    """One command with a search for one key offered on every cycle."""
    return await one(bench, desc, [entry], label)


@cocotb.test()
async def test_root_chain_shift_searched(dut):
    """At L = 12 with the scrub on, /1 to /32 and a sibling /32 fill a
    33-slot region and the lower /32 is deleted. /0 then goes in and the
    whole /0 to /32 chain shifts its length into the only free slot (32
    moves down). /0 is deleted, the other /32 pushes its 31 ancestors back up
    into the top slot, and the lowest /32 is deleted, which restores the
    table. Over 16 rounds every rule that moves is searched on every cycle of
    one shift that moves it, with no other key searched."""
    bench = CommandBench(dut, "test_root_chain_shift_searched", latency=LATENCY, seed=83,
                         budget=4_000_000)
    region = route_region(0, base=100, size=33)
    rules = chain(region.region, 32, ADDRESS, range(1, 33), 3100, 0x4C000000)
    siblings = [rules[-1], chain_rule(region.region, 3140, ADDRESS ^ 1, 32, 32, 0x4C000040)]
    root = chain_rule(region.region, 3150, ADDRESS, 0, 32, 0x4C000050)
    pool = with_misses(rules + siblings + [root], region.region)
    await bench.bring_up([region], pool=pool)
    reads = await scrub_on(bench)
    bench.enable_op_checks()
    await insert_all(bench, rules + siblings[1:], pool, "fill /1../32 and a sibling /32")
    await bench.check_device()
    gone = await delete_lowest(bench, siblings, pool, "open the bottom slot")
    kept = siblings[1] if gone is siblings[0] else siblings[0]

    # Each rule that moves is searched in one shift: the kept /32 and then
    # /31 down to /1 in turn, one key for the shift down and the next for the
    # shift up
    order = [kept] + rules[-2::-1]
    timings = []
    for number in range(len(order) // 2):
        down_rule, up_rule = order[2 * number], order[2 * number + 1]
        down_entry, up_entry = down_rule.entry(), up_rule.entry()
        label = f"round {number}"

        # Down: /0 over the whole chain
        plan = expect_plan(bench, root.insert(), "down", 32, f"{label}: insert /0")
        cpl = await searched_run(bench, root.insert(), down_entry,
                                 f"{label}: insert /0, /{down_rule.length} searched")
        bench.expect(cpl.moves == 32 and cpl.slot == region.base + 32 == plan.slot,
                     f"{label}: insert /0 {cpl}, expected 32 moves to slot {region.base + 32}")
        expect_coverage(bench, down_entry, f"{label}: down")
        timing = move_timing(bench.last_ops, reads.reads, LATENCY)
        timings.append(timing)
        if number == 0:
            log_timing(bench, f"{label}: /0 to /32 shift", timing)
        await searched_run(bench, root.delete(), up_entry, f"{label}: delete /0")

        # Up: the other /32 pushes /1 to /31 into the top slot
        newcomer = gone
        expect_plan(bench, newcomer.insert(), "up", 31, f"{label}: insert /32")
        cpl = await searched_run(bench, newcomer.insert(), up_entry,
                                 f"{label}: insert /32, /{up_rule.length} searched")
        bench.expect(cpl.moves == 31, f"{label}: insert /32 {cpl}, expected 31 moves")
        expect_coverage(bench, up_entry, f"{label}: up")
        await searched_run(bench, kept.delete(), up_entry, f"{label}: delete the lowest /32")
        gone, kept = kept, newcomer
        bench.expect(slot_of(bench, kept) == region.base + 1,
                     f"{label}: kept /32 at slot {slot_of(bench, kept)}")

    # Cycles per move over every round
    per_move = [value for timing in timings for value in timing["per_move"]]
    inside = [value for timing in timings for value in timing["inside"]]
    between = [value for timing in timings for value in timing["between"]]
    reserved = sum(timing["reserved"] for timing in timings)
    bench.log.info("FIGURE /0 to /32 shift at L = %d, scrub on, %d rounds: %.1f cycles per move "
                   "(%s), response to next op of the move %s, to the next move %s",
                   LATENCY, len(timings),
                   sum(timing["average"] for timing in timings) / len(timings), spread(per_move),
                   spread(inside), spread(between))
    bench.log.info("FIGURE /0 to /32 shift reserved bus cycles: %d, %d update ops, %d scrub "
                   "READs, %d unused, %d ops off the reserved cycle", reserved,
                   sum(timing["update_slots"] for timing in timings),
                   sum(timing["read_slots"] for timing in timings),
                   sum(timing["idle_slots"] for timing in timings),
                   sum(timing["off_phase"] for timing in timings))
    await bench.check_device()
    await bench.check_usage([region.region])
    await bench.read_all()
    await log_moves(bench)
    await expect_clean_scrub(bench)
    bench.finish()


@cocotb.test()
async def test_ipv6_chain_129_cycles(dut):
    """At L = 12 with the scrub on and searches on every cycle, /1 to /128
    and a sibling /128 fill a 129-slot IPv6 region, the lower /128 goes, and
    /0 shifts 128 rules down. The cycles per move are read from the TCAM
    bus."""
    bench = CommandBench(dut, "test_ipv6_chain_129_cycles", latency=LATENCY, seed=84)
    region = route_region(2, base=1024, size=129, key_width=128)
    rules = chain(region.region, 128, ADDRESS6, range(1, 129), 3200, 0x4D000000)
    sibling = chain_rule(region.region, 3330, ADDRESS6 ^ 1, 128, 128, 0x4D000100)
    top = chain_rule(region.region, 3340, ADDRESS6, 0, 128, 0x4D000200)
    pool = with_misses(rules + [sibling, top], region.region, width=128)
    await bench.bring_up([region], pool=pool)
    reads = await scrub_on(bench)
    bench.enable_op_checks()
    await insert_all(bench, rules + [sibling], pool, "fill /1../128", batch=16)
    await bench.check_device()
    await delete_lowest(bench, [rules[-1], sibling], pool, "open the bottom slot")

    plan = expect_plan(bench, top.insert(), "down", 128, "insert /0")
    cpl = await one(bench, top.insert(), pool, "insert /0 over 128 prefixes")
    bench.expect(cpl.moves == 128 and cpl.slot == plan.slot,
                 f"insert /0: {cpl}, expected 128 moves to slot {plan.slot}")
    timing = move_timing(bench.last_ops, reads.reads, LATENCY)
    log_timing(bench, "insert /0", timing)
    bench.log.info("FIGURE 129-prefix IPv6 chain at L = %d, scrub on: %.1f cycles per move (%s), "
                   "response to next op of the move %s, to the next move %s", LATENCY,
                   timing["average"], spread(timing["per_move"]), spread(timing["inside"]),
                   spread(timing["between"]))
    bench.log.info("FIGURE 129-prefix IPv6 chain reserved bus cycles: %d, %d update ops, %d "
                   "scrub READs, %d unused, %d ops off the reserved cycle", timing["reserved"],
                   timing["update_slots"], timing["read_slots"], timing["idle_slots"],
                   timing["off_phase"])
    await bench.check_device()
    await bench.check_usage([region.region])
    await bench.read_all()
    await log_moves(bench)
    await expect_clean_scrub(bench)
    bench.finish()
