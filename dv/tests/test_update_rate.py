# Route update rate and moves per insert at full size

import random
import time

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import Reason
from atc_ordering import OrderingChecker
from cases.gen_rule_sets import nested_route_set
from command_bench import CommandBench, RegionSpec, chain_rule
from env.records import PoolEntry

CLOCK_HZ = 64_000_000
LATENCY = 12

# Requirements: at least 250,000 route inserts or deletes per second with
# searches at full rate and the table 90% full, at most 2.0 moves per insert
# on average and never more than the longest chain plus one
RATE_TARGET = 250_000
MOVES_AVERAGE_TARGET = 2.0
FULL_SHARE = 0.9

V4 = RegionSpec(0, base=0, size=2048, key_width=32, default_action=0xD0000000,
                fail_action=0xF0000000)
V6 = RegionSpec(1, base=2048, size=2048, key_width=128, default_action=0xD0000001,
                fail_action=0xF0000001)

# 1,844 rules in each region make 3,688 of 4,096 slots, just over 90%
FILL = 1844
MIX_PAIRS = 256
BURST = 256
FILL_BATCH = 64
POOL_PER_REGION = 1024


def route_rules(spec, count, first_handle, rng):
    width = spec.key_width
    rules = []
    for number, (prefix, length) in enumerate(nested_route_set(width, count)[:count]):
        address = (prefix << (width - length)) | rng.getrandbits(width - length)
        rules.append(chain_rule(spec.region, first_handle + number, address, length, width,
                                0x60000000 + first_handle + number))
    return rules


def window_cycles(bench):
    """Cycles from the first command's last descriptor beat to the last
    completion write, from the host memory logs."""
    starts = [start for start, _ in bench.last_windows]
    ends = [end for _, end in bench.last_windows]
    return max(ends) - min(starts) - 4


def where_cycles_go(completions, ops, latency):
    """Average cycles per command before its first device op (front end and
    waits for the command before) and from its first op to its last op's
    response, with the device ops per command."""
    fronts, devices, counts = [], [], []
    position = 0
    previous_end = None
    for cpl in completions:
        if cpl.reason != Reason.OK:
            continue
        moves = cpl.moves
        count = 2 + 3 * moves if cpl.opcode == 0x01 else 1
        mine = ops[position:position + count]
        position += count
        if len(mine) != count:
            break
        if previous_end is not None:
            fronts.append(mine[0].cycle - previous_end)
        devices.append(mine[-1].cycle + latency - mine[0].cycle)
        counts.append(count)
        previous_end = mine[-1].cycle + latency
    def average(values):
        return sum(values) / len(values) if values else 0.0

    return average(fronts), average(devices), average(counts)


async def measure(bench, descriptors, pool, label):
    """Run one measured window with searches offered on every cycle and
    return (operations per second, completions, searches taken, cycles)."""
    env = bench.env
    bench.log.info("%s: %d commands, searches on every cycle", label, len(descriptors))
    await bench.start_searches(pool, rate=1.0)
    await ClockCycles(bench.dut.clk, 64)
    indices = bench.next_indices(len(descriptors))
    submit_cycle = env.cycle
    completions = await env.run_commands(descriptors, limit=2_000_000)
    collect_cycle = env.cycle
    batch = await bench.stop_searches()
    bench.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle)
    bench.fail(bench.checker.check())
    bench.check_device_ops(label)
    cycles = window_cycles(bench)
    first = min(start for start, _ in bench.last_windows)
    last = max(end for _, end in bench.last_windows)
    taken = sum(1 for request, _ in batch.pairs() if first <= request.cycle <= last)
    rate = len(descriptors) * CLOCK_HZ / cycles
    bad = [str(cpl) for cpl in completions if cpl.reason != Reason.OK]
    bench.expect(not bad, f"{label}: commands not OK {bad[:4]}")
    bench.log.info("%s: %d commands in %d cycles, %.0f per second; %d searches taken in the "
                   "window (%.4f per cycle)", label, len(descriptors), cycles, rate, taken,
                   taken / cycles)
    bench.expect(taken >= cycles * 15 // 16 - 16,
                 f"{label}: only {taken} searches in {cycles} cycles")
    return rate, completions, cycles


def move_figures(completions):
    moves = [cpl.moves for cpl in completions if cpl.opcode == 0x01 and cpl.reason == Reason.OK]
    return len(moves), sum(moves), max(moves, default=0)


@cocotb.test()
async def test_update_rate_full_table(dut):
    """At full size, L = 12 and 90% full of nested IPv4 and IPv6 prefixes:
    route updates per second for a half-insert, half-delete mix and for an
    insert-only burst, with searches offered on every cycle, and the moves
    per insert."""
    wall = time.time()
    bench = CommandBench(dut, "test_update_rate_full_table", latency=LATENCY, seed=90,
                         budget=8_000_000)
    rng = random.Random(90)
    extra = MIX_PAIRS // 2 + BURST // 2
    v4_rules = route_rules(V4, FILL + extra, 0, rng)
    v6_rules = route_rules(V6, FILL + extra, FILL, rng)

    # Handles: the fill takes 0 to 3,687, and later inserts take the rest and
    # then the handles that the mix freed
    free_handles = list(range(2 * FILL, 4096))
    for rule in v4_rules[FILL:] + v6_rules[FILL:]:
        rule.handle = None
    await bench.bring_up([V4, V6], pool=[], cmd_log2=10, cpl_log2=10)
    bench.enable_op_checks()

    # Fill both regions with searches off
    order = [rule for pair in zip(v4_rules[:FILL], v6_rules[:FILL]) for rule in pair]
    fill_start = bench.env.cycle
    for first in range(0, len(order), FILL_BATCH):
        cpls = await bench.run([rule.insert() for rule in order[first:first + FILL_BATCH]])
        bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
        bench.expect(not bad, f"fill: inserts refused {bad[:4]}")
        bench.model.forget_history()
        bench.checker = OrderingChecker(bench.model)
        if first % (FILL_BATCH * 8) == 0:
            bench.log.info("fill: %d of %d rules at cycle %d", first + len(cpls), len(order),
                           bench.env.cycle)
    inserts, total, worst, chain, over = bench.model.move_stats()
    bench.log.info("fill: %d inserts in %d cycles, %d moves (%.3f per insert), worst %d, "
                   "longest chain %d", inserts, bench.env.cycle - fill_start, total,
                   total / max(inserts, 1), worst, chain)
    used = bench.model.region_used(V4.region) + bench.model.region_used(V6.region)
    bench.expect(used >= FULL_SHARE * (V4.size + V6.size),
                 f"table holds {used} rules, under 90% of {V4.size + V6.size}")
    await bench.check_device()
    await bench.check_usage([V4.region, V6.region])

    # Searches over keys of the table and a few misses
    pool = [rule.entry() for rule in rng.sample(v4_rules[:FILL], POOL_PER_REGION)]
    pool += [rule.entry() for rule in rng.sample(v6_rules[:FILL], POOL_PER_REGION)]
    pool += [PoolEntry(rng.getrandbits(32), V4.region) for _ in range(16)]
    pool += [PoolEntry(rng.getrandbits(128), V6.region) for _ in range(16)]
    pool = list(dict.fromkeys(pool))
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    bench.checker = OrderingChecker(bench.model)

    # Half inserts, half deletes, each pair in one region
    live = {V4.region: list(v4_rules[:FILL]), V6.region: list(v6_rules[:FILL])}
    spare = {V4.region: v4_rules[FILL:], V6.region: v6_rules[FILL:]}
    mix = []
    freed = []
    for number in range(MIX_PAIRS):
        region = (V4.region, V6.region)[number % 2]
        newcomer = spare[region].pop(0)
        newcomer.handle = free_handles.pop(0)
        victim = live[region].pop(rng.randrange(len(live[region])))
        mix += [newcomer.insert(), victim.delete()]
        freed.append(victim.handle)
        live[region].append(newcomer)
    before = len(bench.model.inserts)
    mix_rate, mix_cpls, _ = await measure(bench, mix, pool, "mix")
    mix_inserts, mix_moves, mix_worst = move_figures(mix_cpls)
    bench.model.forget_history()
    bench.checker = OrderingChecker(bench.model)

    # Insert-only burst
    free_handles += freed
    burst = []
    for rule in [rule for pair in zip(spare[V4.region], spare[V6.region]) for rule in pair][:BURST]:
        rule.handle = free_handles.pop(0)
        burst.append(rule.insert())
    burst_rate, burst_cpls, burst_cycles = await measure(bench, burst, pool, "insert burst")
    burst_inserts, burst_moves, burst_worst = move_figures(burst_cpls)
    records = bench.model.inserts[before:]
    ops = bench.last_ops
    front, device, op_count = where_cycles_go(burst_cpls, ops, LATENCY)
    await bench.check_device()
    await bench.check_usage([V4.region, V6.region])

    # Figures
    inserts = mix_inserts + burst_inserts
    moves = mix_moves + burst_moves
    average = moves / max(inserts, 1)
    over = [record for record in records if record.moves > record.chain]
    tight = sum(1 for record in records if record.moves == record.chain and record.moves)
    used = bench.model.region_used(V4.region) + bench.model.region_used(V6.region)
    bench.log.info("FIGURE mix: %.0f route updates per second (target %d)", mix_rate, RATE_TARGET)
    bench.log.info("FIGURE insert burst: %.0f route inserts per second (target %d)", burst_rate,
                   RATE_TARGET)
    bench.log.info("FIGURE moves per insert: average %.3f over %d inserts (target %.1f), worst %d",
                   average, inserts, MOVES_AVERAGE_TARGET, max(mix_worst, burst_worst))
    bench.log.info("FIGURE worst case: %d inserts over their chain length, %d at it, longest "
                   "chain %d", len(over), tight, max((r.chain for r in records), default=0))
    bench.log.info("FIGURE burst cycles per insert: %.1f before the first device op, %.1f from "
                   "the first op to the last response, %.1f device ops", front, device, op_count)
    bench.log.info("FIGURE table at the end: %d of %d slots, wall time %.0f s", used,
                   V4.size + V6.size, time.time() - wall)
    bench.expect(mix_rate >= RATE_TARGET,
                 f"mix rate {mix_rate:.0f}/s under the target {RATE_TARGET}/s")
    bench.expect(burst_rate >= RATE_TARGET,
                 f"insert burst rate {burst_rate:.0f}/s under the target {RATE_TARGET}/s")
    bench.expect(average <= MOVES_AVERAGE_TARGET,
                 f"average moves per insert {average:.3f} over {MOVES_AVERAGE_TARGET}")
    bench.expect(not over, f"{len(over)} inserts moved more rules than their chain holds")
    bench.finish()

