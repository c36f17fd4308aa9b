# Route update rate and moves per insert at full size

import random
import time
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import CTRL_SCRUB_ENABLE, Csr, Reason
from atc_model import AtcModel
from atc_ordering import OrderingChecker
from cases.gen_rule_sets import nested_route_set
from command_bench import CommandBench, RegionSpec, chain_rule
from env.read_log import ReadLog
from env.records import Counter, PoolEntry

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
SEED = 90

# The overload stream is longer than the 1,024-entry command ring, so the
# ring is topped up while the engine works through it
OVERLOAD_PAIRS = 768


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


def read_step(previous, read):
    """Slots the scrub moved on between two READs. A slot read again later
    counts as a step back, and the turn from 4,095 to 0 as a step on."""
    return (read.index - previous.index + SLOTS // 2) % SLOTS - SLOTS // 2


def slots_advanced(reads):
    return sum(read_step(previous, read) for previous, read in zip(reads, reads[1:]))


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
    advance = slots_advanced(logged)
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


def full_pass(reads):
    """Cycles the scrub took to read all 4,096 slots once, from the first READ
    of a window to the next READ of the same slot after a whole turn, or None
    when the window holds no whole turn."""
    advance = 0
    for previous, read in zip(reads, reads[1:]):
        advance += read_step(previous, read)
        if advance >= SLOTS:
            return read.cycle - reads[0].cycle
    return None


@dataclass
class UpdatePlan:
    fill: list
    pool: list
    runs: list
    overload: list


@dataclass
class RunFigures:
    label: str
    rate: float
    completions: list
    records: list
    scrub: dict
    inserts: int
    moves: int
    worst: int

    @property
    def per_insert(self):
        return self.moves / max(self.inserts, 1)


def update_plan():
    """Every command of the test, drawn once, so that both fills and the runs
    on them replay exactly the same sequence."""
    rng = random.Random(SEED)
    extra = MIX_PAIRS // 2 + BURST // 2
    v4_rules = route_rules(V4, FILL + extra, 0, rng)
    v6_rules = route_rules(V6, FILL + extra, FILL, rng)

    # Handles: the fill takes 0 to 3,687, later inserts take the rest and
    # then the handles that deletes freed, oldest first
    free_handles = list(range(2 * FILL, 4096))
    for rule in v4_rules[FILL:] + v6_rules[FILL:]:
        rule.handle = None
    order = [rule for pair in zip(v4_rules[:FILL], v6_rules[:FILL]) for rule in pair]
    fill = [rule.insert() for rule in order]

    # Searches over keys of the table and a few misses
    pool = [rule.entry() for rule in rng.sample(v4_rules[:FILL], POOL_PER_REGION)]
    pool += [rule.entry() for rule in rng.sample(v6_rules[:FILL], POOL_PER_REGION)]
    pool += [PoolEntry(rng.getrandbits(32), V4.region) for _ in range(16)]
    pool += [PoolEntry(rng.getrandbits(128), V6.region) for _ in range(16)]
    pool = list(dict.fromkeys(pool))

    # Half inserts, half deletes, each pair in one region
    live = {V4.region: list(v4_rules[:FILL]), V6.region: list(v6_rules[:FILL])}
    spare = {V4.region: v4_rules[FILL:], V6.region: v6_rules[FILL:]}
    pairs = mix_pairs(live, spare, rng)
    idle = {V4.region: [], V6.region: []}
    for _, victim in pairs:
        idle[victim.table].append(victim)
    mix, freed = pair_commands(pairs, free_handles)
    free_handles += freed

    # Insert-only burst
    burst_rules = [rule for pair in zip(spare[V4.region], spare[V6.region]) for rule in pair]
    burst = insert_commands(burst_rules[:BURST], free_handles)
    for rule in burst_rules[:BURST]:
        live[rule.table].append(rule)

    # Overload: insert and delete pairs with no pause, re-inserting rules that
    # earlier deletes took out
    overload = []
    for number in range(OVERLOAD_PAIRS):
        region = (V4.region, V6.region)[number % 2]
        newcomer = idle[region].pop(0)
        newcomer.handle = free_handles.pop(0)
        victim = live[region].pop(rng.randrange(len(live[region])))
        overload += [newcomer.insert(), victim.delete()]
        free_handles.append(victim.handle)
        idle[region].append(victim)
        live[region].append(newcomer)
    return UpdatePlan(fill, pool, [("mix", mix), ("insert burst", burst)], overload)


async def fill_table(bench, plan, label):
    """Reset, bring up and fill both regions with searches off, then load the
    search pool. Returns the slot of every rule."""
    bench.model = AtcModel()
    bench.checker = OrderingChecker(bench.model)
    bench.rng = random.Random(SEED)
    await bench.bring_up([V4, V6], pool=[], cmd_log2=10, cpl_log2=10)
    bench.enable_op_checks()
    start = bench.env.cycle
    for first in range(0, len(plan.fill), FILL_BATCH):
        cpls = await bench.run(plan.fill[first:first + FILL_BATCH])
        bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
        bench.expect(not bad, f"{label}: inserts refused {bad[:4]}")
        bench.model.forget_history()
        bench.checker = OrderingChecker(bench.model)
        if first % (FILL_BATCH * 8) == 0:
            bench.log.info("%s: %d of %d rules at cycle %d", label, first + len(cpls),
                           len(plan.fill), bench.env.cycle)
    inserts, total, worst, chain, _ = bench.model.move_stats()
    bench.log.info("%s: %d inserts in %d cycles, %d moves (%.3f per insert), worst %d, longest "
                   "chain %d", label, inserts, bench.env.cycle - start, total,
                   total / max(inserts, 1), worst, chain)
    used = bench.model.region_used(V4.region) + bench.model.region_used(V6.region)
    bench.expect(used >= FULL_SHARE * (V4.size + V6.size),
                 f"{label}: table holds {used} rules, under 90% of {V4.size + V6.size}")
    await bench.check_device()
    await bench.check_usage([V4.region, V6.region])
    bench.model.set_key_pool([(entry.table, entry.key) for entry in plan.pool])
    bench.checker = OrderingChecker(bench.model)
    return fill_slots(bench.model)


async def measured_run(bench, descriptors, pool, label, scrub=None):
    """One measured window, with its moves per insert logged beside its rate."""
    first_record = len(bench.model.inserts)
    rate, completions, _, figures = await measure(bench, descriptors, pool, label, scrub)
    bench.log.info("%s: %d searches checked against the model, %d hits", label,
                   bench.checker.checked, bench.checker.hits)
    bench.model.forget_history()
    bench.checker = OrderingChecker(bench.model)
    inserts, moves, worst = move_figures(completions)
    run = RunFigures(label, rate, completions, bench.model.inserts[first_record:], figures,
                     inserts, moves, worst)
    bench.log.info("%s: %.0f updates per second, %.3f moves per insert (%d inserts, %d moves, "
                   "worst %d)", label, rate, run.per_insert, inserts, moves, worst)
    return run


def check_replay(bench, off, on):
    """The scrub-on run must place and move exactly as the scrub-off run did."""
    different = [position for position, (first, second)
                 in enumerate(zip(off.completions, on.completions))
                 if (first.slot, first.moves) != (second.slot, second.moves)]
    bench.log.info("%s against %s: %d of %d commands with another slot or move count", on.label,
                   off.label, len(different), len(off.completions))
    if different:
        at = different[0]
        bench.fail([f"{on.label}: command {at} completed {on.completions[at]}, the same command "
                    f"with the scrub off {off.completions[at]} ({len(different)} differ)"])


@cocotb.test()
async def test_update_rate_full_table(dut):
    """At full size, L = 12 and 90% full of nested IPv4 and IPv6 prefixes:
    route updates per second for a half-insert, half-delete mix and for an
    insert-only burst, with searches offered on every cycle, and the moves
    per insert. The table is then reset and filled again by the same
    commands, and both runs are repeated with the scrub enabled, whose
    progress must imply a pass of at most 10 ms. Last, with the scrub still
    on, a stream of insert and delete pairs longer than the command ring."""
    wall = time.time()
    bench = CommandBench(dut, "test_update_rate_full_table", latency=LATENCY, seed=SEED,
                         budget=8_000_000)
    plan = update_plan()
    runs = {}
    records = []

    # Scrub off
    fill_off = await fill_table(bench, plan, "fill, scrub off")
    for label, descriptors in plan.runs:
        runs[label] = await measured_run(bench, descriptors, plan.pool, label)
    front, device, op_count = where_cycles_go(runs["insert burst"].completions, bench.last_ops,
                                              LATENCY)
    await bench.check_device()
    await bench.check_usage([V4.region, V6.region])
    records += bench.model.inserts
    checks = bench.env.check_errors() - bench.check_errors_before
    bench.expect(checks == 0, f"testbench checks flagged {checks} violations with the scrub off")

    # Same fill again from reset
    fill_on = await fill_table(bench, plan, "fill again, scrub on next")
    moved = sum(1 for rule, slot in fill_off.items() if fill_on.get(rule) != slot)
    bench.log.info("fill again: %d of %d rules in other slots than in the first fill", moved,
                   len(fill_off))
    bench.expect(moved == 0 and len(fill_on) == len(fill_off),
                 f"second fill: {moved} of {len(fill_off)} rules in other slots, "
                 f"{len(fill_on)} rules")

    # Enable the scrub and keep the device READs for its figures
    scrub_log = ReadLog(bench.env.device)
    ctrl = await bench.env.csr_read(Csr.CTRL)
    await bench.csr_write(Csr.CTRL, ctrl | CTRL_SCRUB_ENABLE)
    scrub_start = await scrub_counters(bench.env, reads_first=False)
    bench.log.info("scrub enabled at cycle %d", scrub_start["cycle"])

    # Same runs with the scrub on
    for label, descriptors in plan.runs:
        on_label = f"{label}, scrub on"
        runs[on_label] = await measured_run(bench, descriptors, plan.pool, on_label,
                                            scrub=scrub_log)
        check_replay(bench, runs[label], runs[on_label])
    scrub_front, scrub_device, scrub_op_count = where_cycles_go(
        runs["insert burst, scrub on"].completions, bench.last_ops, LATENCY)

    # Overload with the scrub on
    overload = await measured_run(bench, plan.overload, plan.pool, "overload, scrub on",
                                  scrub=scrub_log)
    first = min(start for start, _ in bench.last_windows)
    last = max(end for _, end in bench.last_windows)
    whole_pass = full_pass(scrub_log.between(first, last))
    if whole_pass is not None:
        bench.log.info("overload, scrub on: one whole turn of the scrub in %d cycles (%.2f ms)",
                       whole_pass, whole_pass / CLOCK_HZ * 1e3)
        bench.expect(whole_pass <= PASS_TARGET_CYCLES,
                     f"overload: a whole scrub turn took {whole_pass} cycles, over "
                     f"{PASS_TARGET_CYCLES}")
    scrub_end = await scrub_counters(bench.env, reads_first=True)
    await bench.check_device()
    await bench.check_usage([V4.region, V6.region])
    records += bench.model.inserts

    # Figures
    measured = [runs[name] for name in ("mix", "insert burst", "mix, scrub on",
                                        "insert burst, scrub on")]
    inserts = sum(run.inserts for run in measured)
    average = sum(run.moves for run in measured) / max(inserts, 1)
    worst = max(run.worst for run in measured)
    counted = [record for run in measured + [overload] for record in run.records]
    over = [record for record in counted if record.moves > record.chain + 1]
    tight = sum(1 for record in counted if record.moves >= record.chain and record.moves)
    used = bench.model.region_used(V4.region) + bench.model.region_used(V6.region)
    scrub_span = scrub_end["cycle"] - scrub_start["cycle"]
    scrub_moved = {counter: (scrub_end[counter] - scrub_start[counter]) & 0xFFFFFFFF
                   for counter in scrub_start if counter != "cycle"}
    for run in measured + [overload]:
        bench.log.info("FIGURE %s: %.0f route updates per second (target %d), %.3f moves per "
                       "insert over %d inserts, worst %d", run.label, run.rate, RATE_TARGET,
                       run.per_insert, run.inserts, run.worst)
    for run in measured[2:] + [overload]:
        scrub = run.scrub
        bench.log.info("FIGURE scrub in the %s window: %d cycles, %d passes, %d READs (%.0f per "
                       "second), a pass in %.2f ms at that rate, %.2f ms from the slots advanced "
                       "(target 10 ms)", run.label, scrub["span"], scrub["passes"], scrub["reads"],
                       scrub["reads"] * CLOCK_HZ / scrub["span"],
                       scrub["read_pass"] / CLOCK_HZ * 1e3, scrub["slot_pass"] / CLOCK_HZ * 1e3)
    if whole_pass is None:
        bench.log.info("FIGURE overload: the window held no whole turn of the scrub")
    else:
        bench.log.info("FIGURE overload: a whole turn of the scrub in %.2f ms (target 10 ms)",
                       whole_pass / CLOCK_HZ * 1e3)
    bench.log.info("FIGURE scrub from its enable: %d passes and %d READs in %d cycles",
                   scrub_moved[Counter.SCRUB_PASSES], scrub_moved[Counter.SCRUB_READS], scrub_span)
    bench.log.info("FIGURE moves per insert over the four runs: average %.3f over %d inserts "
                   "(target %.1f), worst %d", average, inserts, MOVES_AVERAGE_TARGET, worst)
    bench.log.info("FIGURE chain check over %d inserts of the runs: %d over their chain plus one, "
                   "%d at or over their chain, longest chain %d", len(counted), len(over), tight,
                   max((record.chain for record in counted), default=0))
    bench.log.info("FIGURE burst cycles per insert: %.1f before the first device op, %.1f from "
                   "the first op to the last response, %.1f device ops", front, device, op_count)
    bench.log.info("FIGURE burst cycles per insert with the scrub on: %.1f before the first "
                   "device op, %.1f from the first op to the last response, %.1f device ops",
                   scrub_front, scrub_device, scrub_op_count)
    bench.log.info("FIGURE table at the end: %d of %d slots, %d inserts checked in all, wall time "
                   "%.0f s", used, V4.size + V6.size, len(records), time.time() - wall)

    # Targets
    for run in measured + [overload]:
        bench.expect(run.rate >= RATE_TARGET,
                     f"{run.label}: rate {run.rate:.0f}/s under the target {RATE_TARGET}/s")
    for counter in (Counter.SCRUB_MISMATCHES, Counter.SCRUB_REPAIRS):
        bench.expect(scrub_moved[counter] == 0,
                     f"{counter.name} moved by {scrub_moved[counter]} on a clean table")
    for run in measured:
        bench.expect(run.per_insert <= MOVES_AVERAGE_TARGET,
                     f"{run.label}: {run.per_insert:.3f} moves per insert, over "
                     f"{MOVES_AVERAGE_TARGET}")
    bench.expect(average <= MOVES_AVERAGE_TARGET,
                 f"average moves per insert {average:.3f} over {MOVES_AVERAGE_TARGET}")
    bench.expect(not over, f"{len(over)} inserts moved more rules than their chain plus one, "
                 f"first {over[:1]}")
    bench.finish()
