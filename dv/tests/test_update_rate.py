# Route update rate and moves per insert at full size

import random
import time

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import CTRL_SCRUB_ENABLE, Csr, Reason
from atc_ordering import OrderingChecker
from cases.gen_rule_sets import nested_route_set
from command_bench import CommandBench, RegionSpec, chain_rule
from env.records import Counter, PoolEntry, TcamOp

CLOCK_HZ = 64_000_000
LATENCY = 12

# Requirements: at least 250,000 route inserts or deletes per second with
# searches at full rate and the table 90% full, at most 2.0 moves per insert
# on average and never more than the longest chain plus one
RATE_TARGET = 250_000
MOVES_AVERAGE_TARGET = 2.0
FULL_SHARE = 0.9

# A scrub pass reads 4,096 slots with two READs each and must take at most
# 10 ms at 64 MHz
SLOTS = 4096
PASS_READS = 2 * SLOTS
PASS_TARGET_CYCLES = 640_000

# SCRUB_READS against the device's READs between the same two counter reads:
# a READ in flight at either read may fall on either side
READ_COUNT_SLACK = 4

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


async def scrub_counters(env, reads_first):
    """The scrub counters and the cycle next to the SCRUB_READS read."""
    values = {}
    if reads_first:
        values[Counter.SCRUB_READS] = await env.read_counter(Counter.SCRUB_READS)
        values["cycle"] = env.cycle
    for counter in (Counter.SCRUB_PASSES, Counter.SCRUB_MISMATCHES, Counter.SCRUB_REPAIRS):
        values[counter] = await env.read_counter(counter)
    if not reads_first:
        values["cycle"] = env.cycle
        values[Counter.SCRUB_READS] = await env.read_counter(Counter.SCRUB_READS)
    return values


class ReadLog:
    """Keeps the device READs that the op checks drop from the op log."""

    def __init__(self, device):
        self.reads = []
        inner = device.read_ops

        def read_ops():
            ops = inner()
            self.reads += [op for op in ops if op.op == TcamOp.READ]
            return ops

        device.read_ops = read_ops

    def between(self, first, last):
        return [op for op in self.reads if first <= op.cycle <= last]


async def measure(bench, descriptors, pool, label, scrub=None):
    """Run one measured window with searches offered on every cycle and
    return (operations per second, completions, cycles, scrub figures).
    With a ReadLog as scrub, read the scrub counters just before the first
    command and just after the last completion."""
    env = bench.env
    bench.log.info("%s: %d commands, searches on every cycle", label, len(descriptors))
    await bench.start_searches(pool, rate=1.0)
    await ClockCycles(bench.dut.clk, 64)
    if scrub is not None:
        scrub_before = await scrub_counters(env, reads_first=False)
    indices = bench.next_indices(len(descriptors))
    submit_cycle = env.cycle
    completions = await env.run_commands(descriptors, limit=2_000_000)
    collect_cycle = env.cycle
    if scrub is not None:
        scrub_after = await scrub_counters(env, reads_first=True)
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
    figures = None
    if scrub is not None:
        figures = scrub_progress(bench, label, scrub, scrub_before, scrub_after)
    return rate, completions, cycles, figures


def scrub_progress(bench, label, scrub, before, after):
    """Scrub progress between two counter reads: passes, READs per second and
    the pass time they imply, checked against 10 ms. The device's own READ
    log gives the count again and the slots the scrub advanced by."""
    span = after["cycle"] - before["cycle"]
    deltas = {counter: (after[counter] - before[counter]) & 0xFFFFFFFF
              for counter in before if counter != "cycle"}
    reads = deltas[Counter.SCRUB_READS]
    passes = deltas[Counter.SCRUB_PASSES]
    logged = scrub.between(before["cycle"], after["cycle"])
    advance = (logged[-1].index - logged[0].index) % SLOTS if logged else 0
    read_pass = PASS_READS * span / reads if reads else float("inf")
    slot_pass = SLOTS * span / advance if advance else float("inf")
    bench.log.info("%s: scrub over %d cycles: %d passes, %d SCRUB_READS (%.0f per second, %d "
                   "device READs logged), a pass in %.0f cycles (%.2f ms) at that rate; READs "
                   "advanced %d slots, a pass in %.0f cycles (%.2f ms)", label, span, passes,
                   reads, reads * CLOCK_HZ / span, len(logged), read_pass,
                   read_pass / CLOCK_HZ * 1e3, advance, slot_pass, slot_pass / CLOCK_HZ * 1e3)
    bench.expect(abs(len(logged) - reads) <= READ_COUNT_SLACK,
                 f"{label}: SCRUB_READS moved by {reads}, the device logged {len(logged)} READs")
    bench.expect(read_pass <= PASS_TARGET_CYCLES,
                 f"{label}: scrub READs imply a pass of {read_pass:.0f} cycles, over "
                 f"{PASS_TARGET_CYCLES}")
    bench.expect(slot_pass <= PASS_TARGET_CYCLES,
                 f"{label}: scrub slot progress implies a pass of {slot_pass:.0f} cycles, over "
                 f"{PASS_TARGET_CYCLES}")
    for counter in (Counter.SCRUB_MISMATCHES, Counter.SCRUB_REPAIRS):
        bench.expect(deltas[counter] == 0,
                     f"{label}: {counter.name} moved by {deltas[counter]} on a clean table")
    return dict(span=span, reads=reads, passes=passes, read_pass=read_pass, slot_pass=slot_pass,
                advance=advance)


def move_figures(completions):
    moves = [cpl.moves for cpl in completions if cpl.opcode == 0x01 and cpl.reason == Reason.OK]
    return len(moves), sum(moves), max(moves, default=0)


def mix_pairs(live, spare, rng):
    """Insert and delete pairs, alternating regions: each victim is a random
    live rule of its region."""
    pairs = []
    for number in range(MIX_PAIRS):
        region = (V4.region, V6.region)[number % 2]
        newcomer = spare[region].pop(0)
        victim = live[region].pop(rng.randrange(len(live[region])))
        pairs.append((newcomer, victim))
        live[region].append(newcomer)
    return pairs


def pair_commands(pairs, free_handles):
    """The mix's commands, each newcomer on a free handle, and the handles
    that its deletes free."""
    commands, freed = [], []
    for newcomer, victim in pairs:
        newcomer.handle = free_handles.pop(0)
        commands += [newcomer.insert(), victim.delete()]
        freed.append(victim.handle)
    return commands, freed


def insert_commands(rules, free_handles):
    commands = []
    for rule in rules:
        rule.handle = free_handles.pop(0)
        commands.append(rule.insert())
    return commands


def fill_slots(model):
    return {(rule.table, rule.key, rule.mask): rule.slot
            for region in model.rules for rule in region.values()}


@cocotb.test()
async def test_update_rate_full_table(dut):
    """At full size, L = 12 and 90% full of nested IPv4 and IPv6 prefixes:
    route updates per second for a half-insert, half-delete mix and for an
    insert-only burst, with searches offered on every cycle, and the moves
    per insert. Both runs are repeated from the same fill with the scrub
    enabled, whose progress must imply a pass of at most 10 ms."""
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
    pairs = mix_pairs(live, spare, rng)
    mix, freed = pair_commands(pairs, free_handles)
    fill = fill_slots(bench.model)
    before = len(bench.model.inserts)
    mix_rate, mix_cpls, _, _ = await measure(bench, mix, pool, "mix")
    bench.model.forget_history()
    bench.checker = OrderingChecker(bench.model)

    # Insert-only burst
    free_handles += freed
    burst_rules = [rule for pair in zip(spare[V4.region], spare[V6.region]) for rule in pair]
    burst = insert_commands(burst_rules[:BURST], free_handles)
    burst_rate, burst_cpls, _, _ = await measure(bench, burst, pool, "insert burst")
    ops = bench.last_ops
    front, device, op_count = where_cycles_go(burst_cpls, ops, LATENCY)
    await bench.check_device()
    await bench.check_usage([V4.region, V6.region])

    # Take the table back to its fill, so that the runs with the scrub replay
    # the same commands on the same table: delete the rules that the mix and
    # the burst added, then insert the fill rules that the mix deleted again
    now = live[V4.region] + live[V6.region] + burst_rules[:BURST]
    filled = {id(rule) for rule in v4_rules[:FILL] + v6_rules[:FILL]}
    present = {id(rule) for rule in now}
    gone = [rule for rule in now if id(rule) not in filled]
    victims = [rule for rule in v4_rules[:FILL] + v6_rules[:FILL] if id(rule) not in present]
    cpls = await bench.run([rule.delete() for rule in gone], label="back to the fill: deletes")
    free_handles += [rule.handle for rule in gone]
    cpls += await bench.run(insert_commands(victims, free_handles),
                            label="back to the fill: inserts")
    bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
    bench.expect(not bad, f"back to the fill: commands not OK {bad[:4]}")
    bench.model.forget_history()
    bench.checker = OrderingChecker(bench.model)
    restored = fill_slots(bench.model)
    moved = sum(1 for rule, slot in fill.items() if restored.get(rule) != slot)
    bench.expect(len(restored) == 2 * FILL,
                 f"table holds {len(restored)} rules after the return, not {2 * FILL}")
    bench.log.info("back to the fill: %d of %d rules in other slots than after the fill", moved,
                   len(fill))

    # Enable the scrub and keep the device READs for its figures
    scrub_log = ReadLog(bench.env.device)
    ctrl = await bench.env.csr_read(Csr.CTRL)
    await bench.csr_write(Csr.CTRL, ctrl | CTRL_SCRUB_ENABLE)
    scrub_start = await scrub_counters(bench.env, reads_first=False)
    bench.log.info("scrub enabled at cycle %d", scrub_start["cycle"])

    # Mix and burst again with the scrub running
    scrub_mix, freed = pair_commands(pairs, free_handles)
    scrub_mix_rate, scrub_mix_cpls, _, scrub_mix_figures = await measure(
        bench, scrub_mix, pool, "mix, scrub on", scrub=scrub_log)
    bench.model.forget_history()
    bench.checker = OrderingChecker(bench.model)
    free_handles += freed
    scrub_burst = insert_commands(burst_rules[:BURST], free_handles)
    scrub_burst_rate, scrub_burst_cpls, _, scrub_burst_figures = await measure(
        bench, scrub_burst, pool, "insert burst, scrub on", scrub=scrub_log)
    scrub_front, scrub_device, scrub_op_count = where_cycles_go(scrub_burst_cpls, bench.last_ops,
                                                                LATENCY)
    scrub_end = await scrub_counters(bench.env, reads_first=True)
    await bench.check_device()
    await bench.check_usage([V4.region, V6.region])

    # Figures
    records = bench.model.inserts[before:]
    runs = [mix_cpls, burst_cpls, scrub_mix_cpls, scrub_burst_cpls]
    figures = [move_figures(cpls) for cpls in runs]
    inserts = sum(count for count, _, _ in figures)
    moves = sum(total for _, total, _ in figures)
    worst = max(most for _, _, most in figures)
    average = moves / max(inserts, 1)
    over = [record for record in records if record.moves > record.chain]
    tight = sum(1 for record in records if record.moves == record.chain and record.moves)
    used = bench.model.region_used(V4.region) + bench.model.region_used(V6.region)
    scrub_span = scrub_end["cycle"] - scrub_start["cycle"]
    scrub_moved = {counter: (scrub_end[counter] - scrub_start[counter]) & 0xFFFFFFFF
                   for counter in scrub_start if counter != "cycle"}
    bench.log.info("FIGURE mix: %.0f route updates per second (target %d)", mix_rate, RATE_TARGET)
    bench.log.info("FIGURE insert burst: %.0f route inserts per second (target %d)", burst_rate,
                   RATE_TARGET)
    bench.log.info("FIGURE mix with the scrub on: %.0f route updates per second (target %d)",
                   scrub_mix_rate, RATE_TARGET)
    bench.log.info("FIGURE insert burst with the scrub on: %.0f route inserts per second "
                   "(target %d)", scrub_burst_rate, RATE_TARGET)
    for label, scrub in (("mix", scrub_mix_figures), ("insert burst", scrub_burst_figures)):
        bench.log.info("FIGURE scrub in the %s window: %d cycles, %d passes, %d READs (%.0f per "
                       "second), a pass in %.2f ms at that rate, %.2f ms from the slots advanced "
                       "(target 10 ms)", label, scrub["span"], scrub["passes"], scrub["reads"],
                       scrub["reads"] * CLOCK_HZ / scrub["span"],
                       scrub["read_pass"] / CLOCK_HZ * 1e3, scrub["slot_pass"] / CLOCK_HZ * 1e3)
    bench.log.info("FIGURE scrub from its enable: %d passes and %d READs in %d cycles",
                   scrub_moved[Counter.SCRUB_PASSES], scrub_moved[Counter.SCRUB_READS], scrub_span)
    bench.log.info("FIGURE moves per insert by run: mix %s, insert burst %s, mix with the "
                   "scrub on %s, insert burst with the scrub on %s",
                   *(f"{total / max(count, 1):.3f}" for count, total, _ in figures))
    bench.log.info("FIGURE moves per insert: average %.3f over %d inserts (target %.1f), worst %d",
                   average, inserts, MOVES_AVERAGE_TARGET, worst)
    bench.log.info("FIGURE worst case: %d inserts over their chain length, %d at it, longest "
                   "chain %d", len(over), tight, max((r.chain for r in records), default=0))
    bench.log.info("FIGURE burst cycles per insert: %.1f before the first device op, %.1f from "
                   "the first op to the last response, %.1f device ops", front, device, op_count)
    bench.log.info("FIGURE burst cycles per insert with the scrub on: %.1f before the first "
                   "device op, %.1f from the first op to the last response, %.1f device ops",
                   scrub_front, scrub_device, scrub_op_count)
    bench.log.info("FIGURE fill restored for the scrub runs: %d of %d rules in other slots",
                   moved, len(fill))
    bench.log.info("FIGURE table at the end: %d of %d slots, wall time %.0f s", used,
                   V4.size + V6.size, time.time() - wall)
    for label, rate in (("mix", mix_rate), ("insert burst", burst_rate),
                        ("mix with the scrub on", scrub_mix_rate),
                        ("insert burst with the scrub on", scrub_burst_rate)):
        bench.expect(rate >= RATE_TARGET,
                     f"{label} rate {rate:.0f}/s under the target {RATE_TARGET}/s")
    for counter in (Counter.SCRUB_MISMATCHES, Counter.SCRUB_REPAIRS):
        bench.expect(scrub_moved[counter] == 0,
                     f"{counter.name} moved by {scrub_moved[counter]} on a clean table")
    bench.expect(average <= MOVES_AVERAGE_TARGET,
                 f"average moves per insert {average:.3f} over {MOVES_AVERAGE_TARGET}")
    bench.expect(not over, f"{len(over)} inserts moved more rules than their chain holds")
    bench.finish()
