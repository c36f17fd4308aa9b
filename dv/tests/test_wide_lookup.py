# Wide lookup tests

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    COUNTER_COUNT,
    COUNTER_FRAMING,
    COUNTER_WIDE_SEARCHES,
    FAULT_FRAMING,
    FAULT_KEY_PARITY,
    DeviceOp,
    KEY_MASK,
    LOOKUP_EXTRA,
    SLOT_PERIOD,
    WORD_HEAD,
    WORD_TAIL,
    WORD_RESERVED_BIT,
    Csr,
    Descriptor,
    Reason,
    RegionCsr,
    Status,
    region_cfg_word,
    region_csr,
    split_wide,
)
from atc_model import AtcModel
from atc_ordering import OrderingChecker
from atc_pairing import FRAMING, NARROW, WIDE, Beat, BeatPairer
from command_bench import RegionSpec
from env.fault_bench import FaultBench, corruption_causes
from env import LookupBeat
from env.records import (
    Counter,
    FaultCode,
    PoolEntry,
    RepairOutcome,
    TcamField,
    TcamOp,
    wide_beats,
)

CLOCK_HZ = 64_000_000
HALF = 140
WIDE_FULL = (1 << 280) - 1

ROUTE = RegionSpec(0, base=0, size=512, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
ACL = RegionSpec(1, base=512, size=256, key_width=104, acl=True, default_action=0xD0000001,
                 fail_action=0xF0000001)
WIDE_SPEC = RegionSpec(2, base=1024, size=256, key_width=280, acl=True,
                       default_action=0xD0000002, fail_action=0xF0000002)
OFF_TABLE = 6
GLOBAL_FAIL_ACTION = 0xEEEE0000

DENY = 0xDE000001
PERMIT = 0x0C000001

# Counters that count lookup results and events
LOOKUP_COUNTERS = (Counter.SEARCHES, Counter.KEY_PARITY, Counter.SEARCH_DEVICE_ERROR,
                   Counter.NO_TABLE, Counter.FAIL_CLOSED_RESULTS, Counter.MISSING_RSP,
                   Counter.EXTRA_RSP, Counter.WRONG_TAG)

STATUS_COUNTERS = {
    Status.KEY_PARITY: Counter.KEY_PARITY,
    Status.DEVICE_ERROR: Counter.SEARCH_DEVICE_ERROR,
    Status.NO_TABLE: Counter.NO_TABLE,
    Status.ECC: Counter.ACTION_ECC,
    Status.FAIL_CLOSED: Counter.FAIL_CLOSED_RESULTS,
    Status.FRAMING: COUNTER_FRAMING,
}

COUNTER_NAMES = {int(counter): counter.name for counter in Counter}
COUNTER_NAMES.update({COUNTER_FRAMING: "FRAMING", COUNTER_WIDE_SEARCHES: "WIDE_SEARCHES"})


# ----------------------------------------------------------------------------
# Beats through the testbench's lookup driver


def beat_entry(key_half, table, bad_parity=False, more=False):
    """One pool entry, one beat on the lookup port with a tag of its own."""
    return PoolEntry(key_half & KEY_MASK, table, bad_parity, more=more)


def wide_entries(key, table, bad_head=False, bad_tail=False, gap=0, **controls):
    """The two beats of a wide request: key bits 279:140 with lookup_more
    high, then bits 139:0 with the same tag, `gap` cycles after it."""
    return wide_beats(key, table, bad_head, bad_tail, gap, **controls)


def beat_of(beat):
    """A logged accepted beat (LookupBeat) as the model's Beat."""
    return Beat.coerce(beat)


@dataclass
class Seen:
    """One request from the beats and the result the block gave it."""

    request: object
    result: object = None
    device_error: bool = False


@dataclass
class TrafficLog:
    """Requests and results of one stretch of traffic."""

    seen: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    first_cycle: int = 0
    last_cycle: int = 0

    def of_kind(self, kind):
        return [item for item in self.seen if item.request.kind == kind]


class WideBench(FaultBench):
    """Command bench with wide lookup traffic checked against the model.

    The pairing state of the lookup port lives here across batches, so a first
    beat left held when traffic stops is ended by the next batch's beats as the
    block ends it.
    """

    def __init__(self, dut, name, latency=7, seed=1, **kwargs):
        super().__init__(dut, name, latency=latency, seed=seed, **kwargs)
        self.pairer = BeatPairer(self._cfg_at)
        self.waiting = []
        self.maybe_lost = []
        self.results_checked = 0
        self.wide_checked = 0
        self.framing_checked = 0
        self.wide_keys = []

    def _cfg_at(self, cycle, table):
        return self.model.config_at(cycle, table)

    def new_model(self):
        """A fresh model and checker, for a test that resets the block."""
        self.model = AtcModel()
        self.checker = OrderingChecker(self.model)
        self.pairer = BeatPairer(self._cfg_at)
        self.waiting = []

    # Regions and rules

    async def configure_wide(self, spec, enable=True):
        region = spec.region
        await self.csr_write(region_csr(region, RegionCsr.BASE), spec.base)
        await self.csr_write(region_csr(region, RegionCsr.SIZE), spec.size)
        await self.csr_write(region_csr(region, RegionCsr.DEFAULT_ACTION), spec.default_action)
        await self.csr_write(region_csr(region, RegionCsr.FAIL_ACTION), spec.fail_action)
        await self.csr_write(region_csr(region, RegionCsr.CFG),
                             region_cfg_word(False, True, spec.key_width, wide=True))
        if enable:
            await self.csr_write(region_csr(region, RegionCsr.CFG),
                                 region_cfg_word(True, True, spec.key_width, wide=True))
        self.expect(self.model.regions[region].acl_wide == enable,
                    f"region {region} not taken as an enabled wide ACL region")

    def use_keys(self, pool_units):
        """Tell the model which (table, key) pairs the traffic searches."""
        keys = []
        for unit in pool_units:
            keys.append((unit.table, unit.key))
        self.model.set_key_pool(keys)

    # Traffic

    async def start_traffic(self, entries, rate=1.0, seed=None, count=0):
        """Offer the pool's beats in order, on every cycle (rate 1) or with
        random gaps between beats, the two beats of a pair included. count 0
        runs until stop_traffic()."""
        env = self.env
        await env.lookups.load_pool(entries)
        await env.lookups.start(count=count, rate=rate, random_order=False,
                                seed=seed if seed is not None else self.rng.getrandbits(31) + 1)
        return env.cycle

    async def stop_traffic(self, device_errors=None, label="traffic"):
        env = self.env
        await env.lookups.stop()
        await env.lookups.drain()
        return self.take_batch(await env.lookups.read(), device_errors, label)

    def take_batch(self, batch, device_errors=None, label="traffic"):
        """Pair the batch's beats, match results by their cycle and tag, and
        hand every answered request to the ordering checker.

        device_errors(request) tells whether a device fault hit the request.
        """
        latency = self.env.latency + LOOKUP_EXTRA
        log = TrafficLog()
        for event in batch.events:
            if not isinstance(event, LookupBeat):
                cycle = int(event)
                log.resets.append(cycle)
                beat = Beat.reset_at(cycle)
                # Results still in flight at a reset may be lost
                late = [item for item in self.waiting
                        if item.request.result_cycle(self.env.latency) >= cycle - 2]
                self.maybe_lost += late
                self.waiting = [item for item in self.waiting if item not in late]
            else:
                beat = beat_of(event)
                log.beats.append(beat)
            for made in self.pairer.push(beat):
                item = Seen(made)
                self.waiting.append(item)
                log.seen.append(item)
        if log.beats:
            log.first_cycle, log.last_cycle = log.beats[0].cycle, log.beats[-1].cycle

        # Results leave in request order, each L + 4 after its issue beat
        by_cycle = {}
        for result in batch.results:
            by_cycle.setdefault(result.cycle, []).append(result)
        errors = []
        still = []
        for item in self.waiting:
            due = item.request.issue_cycle + latency
            found = by_cycle.get(due)
            if not found:
                if due >= self.env.cycle:
                    still.append(item)
                else:
                    errors.append(f"{label}: no result at cycle {due} for {describe(item.request)}")
                continue
            result = found.pop(0)
            item.result = result
            if result.tag != item.request.tag:
                errors.append(f"{label}: result at cycle {due} has tag {result.tag}, expected "
                              f"{item.request.tag} of {describe(item.request)}")
        self.waiting = still
        for item in self.maybe_lost:
            found = by_cycle.get(item.request.issue_cycle + latency)
            if found and found[0].tag == item.request.tag:
                item.result = found.pop(0)
        self.maybe_lost = []
        orphans = [result for results in by_cycle.values() for result in results]
        for result in orphans[:8]:
            errors.append(f"{label}: result at cycle {result.cycle} tag {result.tag} status "
                          f"{result.status} belongs to no request")
        if len(orphans) > 8:
            errors.append(f"{label}: {len(orphans)} results belong to no request")
        self.fail(errors)

        for item in log.seen:
            if item.result is None:
                continue
            if device_errors is not None:
                item.device_error = bool(device_errors(item.request))
            result = item.result
            self.checker.add_request(item.request, result.hit, result.action, result.status,
                                     result.slot, device_error=item.device_error)
            self.results_checked += 1
            self.wide_checked += item.request.kind == WIDE
            self.framing_checked += item.request.kind == FRAMING
        self.fail(self.checker.check())
        return log

    async def run_commands(self, descriptors, traffic=None, rate=1.0, label="commands"):
        """Run commands, with wide traffic from the pool `traffic` around them,
        each command checked against the model, every search against the
        table before or after each command."""
        log = None
        if traffic is not None:
            await self.start_traffic(traffic, rate)
            await ClockCycles(self.dut.clk, 40)
        completions = await self.run(descriptors, label=label)
        if traffic is not None:
            await ClockCycles(self.dut.clk, 40)
            log = await self.stop_traffic(label=label)
            self.log.info("%s: %d results checked (%d wide, %d FRAMING) while the commands ran",
                          label, len(log.seen), len(log.of_kind(WIDE)), len(log.of_kind(FRAMING)))
        return completions, log

    def report(self):
        self.log.info("%d results checked against the model: %d wide, %d FRAMING",
                      self.results_checked, self.wide_checked, self.framing_checked)

    def finish(self):
        """Log every mismatch that is not a search result, and the search
        mismatches grouped by what the model expected, before failing."""
        self.fail(self.checker.check())
        searches = [message for message in self.errors if message.startswith("search cycle")]
        others = [message for message in self.errors if not message.startswith("search cycle")]
        for message in others[:60]:
            self.log.info("mismatch: %s", message)
        groups = {}
        for message in searches:
            cycle = int(message.split()[2])
            expected = message.split("expects", 1)[-1]
            seen = message.split(": seen ", 1)[-1].split(";", 1)[0]
            first, last, count = groups.get((seen, expected), (cycle, cycle, 0))
            groups[(seen, expected)] = (min(first, cycle), max(last, cycle), count + 1)
        for (seen, expected), (first, last, count) in sorted(groups.items(), key=lambda g: g[1]):
            self.log.info("%d search mismatches issued in cycles %d to %d: seen %s, expected %s",
                          count, first, last, seen, expected[:200])
        super().finish()


def expect_ok(bench, label, completions):
    refused = [str(cpl) for cpl in completions if cpl.reason != Reason.OK]
    bench.expect(not refused, f"{label}: completions {refused}")


def describe(request):
    cycles = ", ".join(str(cycle) for cycle in request.beat_cycles)
    text = f"{request.kind} request table {request.table} tag {request.tag} (beats at {cycles})"
    if request.cause:
        text += f": {request.cause}"
    return text


# ----------------------------------------------------------------------------
# Rules and pools


@dataclass
class WideRule:
    handle: int
    key: int
    mask: int
    action: int
    priority: int
    probe: int = 0

    def insert(self, handle=None, action=None):
        return Descriptor.wide_insert(WIDE_SPEC.region, self.handle if handle is None else handle,
                                      self.key, self.mask,
                                      self.action if action is None else action, self.priority)

    def delete(self):
        return Descriptor.delete(WIDE_SPEC.region, self.handle)


def random_wide_mask(rng):
    """A mask with a few compared fields in each half (addresses, ports)."""
    mask = 0
    for _ in range(rng.randint(1, 3)):
        start = rng.randrange(HALF, 280 - 32)
        mask |= ((1 << rng.randint(8, 32)) - 1) << start
    for _ in range(rng.randint(0, 3)):
        start = rng.randrange(0, HALF - 32)
        mask |= ((1 << rng.randint(4, 32)) - 1) << start
    return mask & WIDE_FULL


def random_wide_rules(rng, count, first_handle=100):
    rules = []
    for number in range(count):
        mask = random_wide_mask(rng)
        key = rng.getrandbits(280) & mask
        rule = WideRule(first_handle + number, key, mask, 0x2A000000 | number, rng.randint(0, 12))
        rule.probe = key | (rng.getrandbits(280) & ~mask & WIDE_FULL)
        rules.append(rule)
    return rules


def insert_descriptors(rules):
    """Wide INSERTs, best priority first apart from every fourth rule, so a few
    need moves of whole pairs."""
    ordered = sorted((rule for n, rule in enumerate(rules) if n % 4), key=lambda r: r.priority)
    late = [rule for n, rule in enumerate(rules) if n % 4 == 0]
    return [entry for rule in ordered + late for entry in rule.insert()]


@dataclass(frozen=True)
class Unit:
    """One request of a pool: a wide key (two beats) or a narrow one."""

    table: int
    key: int
    wide: bool
    gap: int = 0

    def entries(self):
        if self.wide:
            return wide_entries(self.key, self.table, gap=self.gap)
        return [beat_entry(self.key, self.table)]


def mixed_units(rng, rules, count, wide_share=0.5):
    """Wide probes of the rules, wide misses, and narrow keys of the route
    and ACL regions and of a table with no region."""
    units = []
    for _ in range(count):
        if rng.random() < wide_share:
            if rules and rng.random() < 0.8:
                units.append(Unit(WIDE_SPEC.region, rng.choice(rules).probe, True))
            else:
                units.append(Unit(WIDE_SPEC.region, rng.getrandbits(280), True))
        else:
            table = rng.choice((ROUTE.region, ACL.region, ACL.region, OFF_TABLE))
            units.append(Unit(table, rng.getrandbits(104 if table == ACL.region else 32), False))
    return units


def pool_of(units):
    return [entry for unit in units for entry in unit.entries()]


async def bring_up(bench, wide_rules=(), route_rules=True):
    await bench.bring_up([ROUTE, ACL], pool=(), global_fail_action=GLOBAL_FAIL_ACTION)
    await bench.configure_wide(WIDE_SPEC)
    await bench.enable_interrupts()
    if wide_rules:
        completions = await bench.run(insert_descriptors(wide_rules), label="wide rules")
        expect_ok(bench, "wide rules", completions)
        await bench.check_device()
        await bench.check_usage([WIDE_SPEC.region])
    if route_rules:
        narrow = [Descriptor.insert(ROUTE.region, 1 + n, (0x0A + n) << 24, 0xFF000000, 0x1000 + n)
                  for n in range(8)]
        narrow += [Descriptor.insert(ACL.region, 20 + n, n << 8, 0xFF00, 0x2000 + n, priority=n)
                   for n in range(8)]
        await bench.run(narrow, label="narrow rules")
    await bench.pull_records()
    bench.take_records()


def counter_expectations(log):
    """Counter moves a stretch of traffic must give: SEARCHES one per result,
    WIDE_SEARCHES one per good pair, and one per result of each status."""
    results = [item for item in log.seen if item.result is not None]
    expected = {Counter.SEARCHES: len(results),
                COUNTER_WIDE_SEARCHES: len(log.of_kind(WIDE))}
    for status, counter in STATUS_COUNTERS.items():
        expected[counter] = sum(1 for item in results if item.result.status == status)
    return expected


def check_counters(bench, label, deltas, expected):
    for counter, value in expected.items():
        name = COUNTER_NAMES[int(counter)]
        bench.expect(deltas[int(counter)] == value,
                     f"{label}: counter {name} moved by {deltas[int(counter)]}, expected {value}")


async def all_counters(bench):
    return [await bench.env.read_counter(index) for index in range(COUNTER_COUNT)]


def counter_deltas(before, after):
    return [(new - old) & 0xFFFFFFFF for new, old in zip(after, before)]


def check_accept_pattern(bench, label, log):
    """Beats taken on 15 of every 16 cycles: between the first and the last
    beat, the cycles with no beat are exactly one in every SLOT_PERIOD."""
    cycles = [beat.cycle for beat in log.beats]
    taken = set(cycles)
    missing = [cycle for cycle in range(cycles[0], cycles[-1] + 1) if cycle not in taken]
    steps = {b - a for a, b in zip(missing, missing[1:])}
    bench.expect(steps <= {SLOT_PERIOD} and len(missing) >= (cycles[-1] - cycles[0]) // SLOT_PERIOD - 1,
                 f"{label}: cycles with no beat taken are {missing[:6]}..., spaced {sorted(steps)}")
    return len(missing)


# ----------------------------------------------------------------------------
# Mixed wide and narrow lookups at full rate


async def mixed_full_rate(dut, latency, seed):
    bench = WideBench(dut, f"mixed full rate L={latency}", latency=latency, seed=seed)
    rng = bench.rng
    rules = random_wide_rules(rng, 24)
    await bring_up(bench, wide_rules=rules)
    units = mixed_units(rng, rules, 1500)
    bench.use_keys(units)
    pool = pool_of(units)
    stats_before = bench.env.lookups.stats()
    before = await all_counters(bench)
    start = await bench.start_traffic(pool)
    await bench.env.lookups.wait_issued(len(pool) * 2, limit=len(pool) * 4)
    log = await bench.stop_traffic(label=f"L={latency}")
    elapsed = log.last_cycle - log.first_cycle + 1
    deltas = counter_deltas(before, await all_counters(bench))
    stats_after = bench.env.lookups.stats()

    # Rate, latency and counters
    beats = len(log.beats)
    gaps = check_accept_pattern(bench, f"L={latency}", log)
    wide = len(log.of_kind(WIDE))
    framing = len(log.of_kind(FRAMING))
    rate = deltas[COUNTER_WIDE_SEARCHES] * CLOCK_HZ / elapsed / 1e6
    beat_rate = beats * CLOCK_HZ / elapsed / 1e6
    bench.log.info("L=%d: %d beats in %d cycles (%d cycles without a beat), %d wide and %d narrow "
                   "requests, %d FRAMING; beats %.2f M/s, wide searches %.2f M/s "
                   "(WIDE_SEARCHES counter +%d)", latency, beats, elapsed, gaps, wide,
                   len(log.of_kind(NARROW)), framing, beat_rate, rate,
                   deltas[COUNTER_WIDE_SEARCHES])
    bench.expect(framing == 0, f"L={latency}: {framing} FRAMING results from well-formed traffic")
    bench.expect(wide > 1000, f"L={latency}: only {wide} wide requests checked")
    split = sum(1 for item in log.of_kind(WIDE)
                if item.request.beat_cycles[1] - item.request.beat_cycles[0] > 1)
    bench.log.info("L=%d: %d wide requests had the reserved cycle between their beats", latency, split)
    bench.expect(split > 10, f"L={latency}: only {split} pairs split by the reserved cycle")
    check_counters(bench, f"L={latency}", deltas, counter_expectations(log))
    window_errors = stats_after["window_errors"] - stats_before["window_errors"]
    bench.expect(window_errors == 0, f"L={latency}: testbench found {window_errors} windows "
                                     "without 15 of 16 taken")

    # Wide requests only: two beats each, so at most 15 in every 32 cycles
    units = [Unit(WIDE_SPEC.region, rng.choice(rules).probe, True) for _ in range(600)]
    bench.use_keys(units)
    pool = pool_of(units)
    before = await all_counters(bench)
    await bench.start_traffic(pool)
    await bench.env.lookups.wait_issued(len(pool) * 2, limit=len(pool) * 4)
    log = await bench.stop_traffic(label=f"L={latency} wide only")
    deltas = counter_deltas(before, await all_counters(bench))
    elapsed = log.last_cycle - log.first_cycle + 1
    check_accept_pattern(bench, f"L={latency} wide only", log)
    check_counters(bench, f"L={latency} wide only", deltas, counter_expectations(log))
    rate = deltas[COUNTER_WIDE_SEARCHES] * CLOCK_HZ / elapsed / 1e6
    bench.log.info("L=%d, wide requests only: %d wide searches in %d cycles, %.2f M/s "
                   "(the stated limit is 30 M/s)", latency, deltas[COUNTER_WIDE_SEARCHES],
                   elapsed, rate)
    bench.expect(28.0 < rate <= 30.1, f"L={latency}: wide search rate {rate:.2f} M/s with wide "
                                      "requests on every cycle")
    bench.report()
    bench.finish()


@cocotb.test()
async def test_mixed_full_rate_l2(dut):
    """Wide and narrow lookups on every cycle at L=2: 15 beats in 16 cycles,
    every result L + 4 after its last beat, checked against the model."""
    await mixed_full_rate(dut, 2, 201)


@cocotb.test()
async def test_mixed_full_rate_l7(dut):
    """Wide and narrow lookups on every cycle at L=7."""
    await mixed_full_rate(dut, 7, 202)


@cocotb.test()
async def test_mixed_full_rate_l12(dut):
    """Wide and narrow lookups on every cycle at L=12."""
    await mixed_full_rate(dut, 12, 203)


# ----------------------------------------------------------------------------
# Framing


def framing_cases(rule):
    """Named beat sequences, each followed by a good pair, so that the next
    case starts with nothing held."""
    wide = WIDE_SPEC.region
    key = rule.probe
    head, tail = split_wide(key)
    good = wide_entries(key, wide)
    return {
        "lost first beat": [beat_entry(tail, wide)] + good,
        "lost second beat": [beat_entry(head, wide, more=True)] + good,
        "two first beats in a row": [beat_entry(head, wide, more=True),
                                     beat_entry(head ^ 1, wide, more=True)] + good,
        "table mismatch": wide_entries(key, wide, second_table=ACL.region) + good,
        "table mismatch, second beat on the wide table":
            wide_entries(key, ACL.region, second_table=wide) + good,
        "tag mismatch": wide_entries(key, wide, new_tag=True) + good,
        "narrow ACL table sent as a pair": wide_entries(key, ACL.region) + good,
        "route table sent as a pair": wide_entries(key, ROUTE.region) + good,
        "disabled table sent as a pair": wide_entries(key, OFF_TABLE) + good,
        "first beat then a narrow beat": [beat_entry(head, wide, more=True),
                                          beat_entry(0x0A000001, ROUTE.region)] + good,
        "bad parity on the first beat": wide_entries(key, wide, bad_head=True) + good,
        "bad parity on the second beat": wide_entries(key, wide, bad_tail=True) + good,
        "bad parity on both beats": wide_entries(key, wide, True, True) + good,
        "gap of 40 cycles between the beats": wide_entries(key, wide, gap=40) + good,
        "narrow beats between pairs": [beat_entry(0x0A000001, ROUTE.region),
                                       beat_entry(0x0100, ACL.region)] + good,
    }


async def run_framing_case(bench, label, entries, rate=1.0):
    """Run one beat sequence once; check results, counters and fault records."""
    env = bench.env
    await bench.pull_records()
    bench.take_records()
    overflow_before = await env.csr_read(Csr.FAULT_OVERFLOW)
    before = await all_counters(bench)
    await bench.start_traffic(entries, rate, count=len(entries))
    await env.lookups.wait_issued(len(entries), limit=64 * len(entries) + 200)
    log = await bench.stop_traffic(label=label)
    deltas = counter_deltas(before, await all_counters(bench))
    await bench.pull_records()
    records = bench.take_records()
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW) - overflow_before
    check_counters(bench, label, deltas, counter_expectations(log))

    # One FRAMING record per FRAMING result, with the table and tag
    expected = []
    for item in log.of_kind(FRAMING):
        if item.result is None:
            continue
        cfg = bench.model.config_at(item.request.issue_cycle, item.request.table)
        expected.append((FAULT_FRAMING, item.request.table if cfg.enable else None,
                         item.request.tag))
    seen = []
    for record in records:
        if record.code != FAULT_FRAMING:
            continue
        seen.append((record.code, record.region if record.region_valid else None,
                     record.detail & 0xFFFF))
    if overflow == 0:
        bench.expect(sorted(seen, key=str) == sorted(expected, key=str),
                     f"{label}: FRAMING records {seen}, expected {expected}")
    parity = sum(1 for item in log.seen if item.result and item.result.status == Status.KEY_PARITY)
    parity_records = sum(1 for record in records if record.code == FAULT_KEY_PARITY)
    bench.expect(parity_records + overflow >= parity and parity_records <= parity,
                 f"{label}: {parity_records} KEY_PARITY records for {parity} results")
    others = [str(record) for record in records
              if record.code not in (FAULT_FRAMING, FAULT_KEY_PARITY)]
    bench.expect(not others, f"{label}: unexpected fault records {others}")
    shown = ", ".join(f"{item.request.kind} {Status(item.result.status).name}"
                      for item in log.seen if item.result)
    bench.log.info("%s: %s", label, shown)
    return log


@cocotb.test()
async def test_framing_cases(dut):
    """Every framing case: lost first and second beats, two first beats in a
    row, table and tag mismatches, narrow and disabled tables sent as pairs,
    and bad parity on either beat, each against the model, counted and
    reported in the fault queue."""
    bench = WideBench(dut, "test_framing_cases", latency=5, seed=211)
    rules = random_wide_rules(bench.rng, 6)
    await bring_up(bench, wide_rules=rules)
    rule = rules[0]
    bench.model.set_key_pool([(WIDE_SPEC.region, rule.probe)])
    causes = {}
    for label, entries in framing_cases(rule).items():
        for rate in (1.0, 0.3):
            log = await run_framing_case(bench, f"{label} (rate {rate})", entries, rate)
            for item in log.of_kind(FRAMING):
                causes[item.request.cause] = causes.get(item.request.cause, 0) + 1
    bench.log.info("FRAMING results by cause: %s", causes)
    bench.expect(len(causes) == 5, f"FRAMING causes met: {sorted(causes)}")
    bench.report()
    bench.finish()


@cocotb.test()
async def test_reset_between_beats(dut):
    """Reset while a first beat is held: it is dropped with no result, and the
    second beat, held valid over the reset and taken in the first ready cycle
    after start-up, is a request of its own. A CSR read in the first cycle
    after reset answers."""
    bench = WideBench(dut, "test_reset_between_beats", latency=4, seed=212)
    rules = random_wide_rules(bench.rng, 4)
    await bring_up(bench, wide_rules=rules)
    env = bench.env
    key = rules[0].probe
    entries = wide_entries(key, WIDE_SPEC.region)
    bench.model.set_key_pool([(WIDE_SPEC.region, key)])

    # Hold the second beat back, reset, then let it go during start-up
    head, tail = split_wide(key)
    held = [PoolEntry(head, WIDE_SPEC.region, more=True, gap=30),
            PoolEntry(tail, WIDE_SPEC.region, follow=True, pause=True)]
    await bench.start_traffic(entries + held, count=4)
    await env.lookups.wait_paused(limit=2000)
    await env.reset(cycles=4, keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == 0x41544331, f"ID 0x{ident:08x} in the first access after reset")
    await env.lookups.release()
    batch = await env.lookups.read()
    bench.expect(len(batch.resets) == 1, f"resets logged: {batch.resets}")
    before = [beat_of(event) for event in batch.events if isinstance(event, LookupBeat)]
    bench.expect([beat.more for beat in before] == [True, False, True],
                 f"beats before the reset: {before}")
    bench.take_batch(batch, label="before reset")

    # The block comes up with no region enabled, so the held second beat is a
    # narrow request of a table with no region
    bench.new_model()
    bench.model.set_key_pool([(WIDE_SPEC.region, key)])
    await bench.start()
    await ClockCycles(dut.clk, 200)
    await env.lookups.stop()
    await env.lookups.drain()
    after = await env.lookups.read()
    taken = [event for event in after.events if isinstance(event, LookupBeat)]
    taken_at = taken[0].cycle if taken else None
    bench.expect(taken_at is not None and after.ready_cycles and taken_at == after.ready_cycles[-1],
                 f"the beat held over reset was taken at {taken_at}, lookup_ready rose at "
                 f"{after.ready_cycles}")
    first = beat_of(taken[0]) if taken else None
    bench.expect(first is not None and not first.more,
                 "the first beat after reset is not the pair's second beat")
    log = bench.take_batch(after, label="after reset")
    head = log.seen[0] if log.seen else None
    bench.expect(head is not None and head.request.kind == NARROW and head.result is not None
                 and head.result.status == Status.NO_TABLE,
                 "the second beat after reset was not answered as a lone request of no table")

    # With the regions back, a lone second beat on the wide table is FRAMING
    await configure_again(bench)
    log = await run_framing_case(bench, "lone second beat after reset",
                                 [beat_entry(split_wide(key)[1], WIDE_SPEC.region)] + entries)
    bench.report()
    bench.finish()


async def configure_again(bench):
    """Regions and rings after a reset and start-up, with the model told the same."""
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL_ACTION)
    for spec in (ROUTE, ACL):
        await bench.configure(spec)
    await bench.configure_wide(WIDE_SPEC)
    await bench.setup_rings()


# ----------------------------------------------------------------------------
# A deny rule above a permit rule


def deny_and_permit(rng):
    """A deny rule whose key matches in both halves, with don't-care bits in
    each, and a permit rule below it that compares the head only, so a wide
    search that missed the deny rule's tail would fall through to it."""
    head_mask = ((1 << 64) - 1) << (HALF + 40)
    tail_mask = ((1 << 48) - 1) << 16
    key = rng.getrandbits(280) & (head_mask | tail_mask)
    deny = WideRule(501, key, head_mask | tail_mask, DENY, 1)
    permit = WideRule(502, key & head_mask, head_mask, PERMIT, 5)
    deny.probe = key | 0x5
    permit.probe = deny.probe
    return deny, permit


def r14_units(deny, rng):
    """Mostly wide searches for the deny rule's key, some permit-only keys
    and narrow keys."""
    units = []
    other = deny.probe ^ (1 << 30)
    for _ in range(200):
        pick = rng.random()
        if pick < 0.7:
            units.append(Unit(WIDE_SPEC.region, deny.probe, True))
        elif pick < 0.85:
            units.append(Unit(WIDE_SPEC.region, other, True))
        else:
            units.append(Unit(ROUTE.region, 0x0A000001, False))
    return units


async def r14_setup(bench):
    deny, permit = deny_and_permit(bench.rng)
    await bring_up(bench)
    completions = await bench.run(permit.insert() + deny.insert(), label="permit and deny rules")
    expect_ok(bench, "permit and deny rules", completions)
    await bench.check_device()
    units = r14_units(deny, bench.rng)
    bench.use_keys(units)
    return deny, permit, units


def with_gaps(units, gaps, rng):
    """The pool of the units, each pair's beats `gap` cycles apart, the gap
    drawn from gaps."""
    return pool_of([Unit(unit.table, unit.key, unit.wide, rng.choice(gaps)) for unit in units])


@cocotb.test()
async def test_deny_above_permit_delete_reinsert(dut):
    """Wide searches for a deny rule above a permit rule while the deny rule is
    deleted and inserted again, on every cycle (pairs split by the reserved
    cycle) and with gaps of several cycles between the beats, checked per
    command."""
    bench = WideBench(dut, "test_deny_above_permit_delete_reinsert", latency=7, seed=221)
    deny, permit, units = await r14_setup(bench)
    rounds = ((1.0, (0,)), (1.0, (3, 8)), (0.25, (0, 17)), (1.0, (40,)), (1.0, (0, 3, 17, 40)))
    for round_index, (rate, gaps) in enumerate(rounds):
        label = f"round {round_index} rate {rate} gaps {gaps}"
        pool = with_gaps(units, gaps, bench.rng)
        completions, log = await bench.run_commands([deny.delete()], traffic=pool, rate=rate,
                                                    label=f"{label}: delete the deny rule")
        expect_ok(bench, f"{label}: delete", completions)
        gaps = [b - a for item in log.of_kind(WIDE) for a, b in [item.request.beat_cycles]]
        bench.log.info("%s: gaps between the beats from %d to %d cycles", label, min(gaps), max(gaps))
        new_action = DENY ^ (round_index + 1) << 8
        completions, log = await bench.run_commands(deny.insert(action=new_action), traffic=pool,
                                                    rate=rate,
                                                    label=f"{label}: insert the deny rule again")
        expect_ok(bench, f"{label}: re-insert", completions)
        actions = {item.result.action for item in log.of_kind(WIDE)
                   if item.result and item.request.key == deny.probe}
        bench.log.info("%s: actions seen for the deny key %s", label,
                       sorted(f"0x{action:08x}" for action in actions))
        deny.action = new_action

    # One search whose second beat waits over the delete, then over the delete
    # and the re-insert: it sees the table at its second beat
    for over_insert in (False, True):
        label = "second beat held over the delete" + (" and the re-insert" if over_insert else "")
        await bench.start_traffic(wide_entries(deny.probe, WIDE_SPEC.region, pause=True), count=2)
        await bench.env.lookups.wait_paused(limit=2000)
        completions = await bench.run([deny.delete()], label=f"{label}: delete")
        expect_ok(bench, f"{label}: delete", completions)
        new_action = deny.action ^ 0x00010000
        if over_insert:
            completions = await bench.run(deny.insert(action=new_action), label=f"{label}: insert")
            expect_ok(bench, f"{label}: insert", completions)
        await bench.env.lookups.release()
        log = await bench.stop_traffic(label=label)
        held = [item for item in log.of_kind(WIDE) if item.result]
        want = new_action if over_insert else PERMIT
        bench.expect(len(held) == 1 and held[0].result.action == want,
                     f"{label}: held search got {[hex(i.result.action) for i in held]}, expected "
                     f"0x{want:08x}")
        if held:
            bench.log.info("%s: beats at %s, action 0x%08x", label, held[0].request.beat_cycles,
                           held[0].result.action)
        if not over_insert:
            completions = await bench.run(deny.insert(action=new_action), label=f"{label}: insert")
            expect_ok(bench, f"{label}: insert", completions)
        deny.action = new_action
    bench.report()
    bench.finish()


async def wide_repair(bench, deny, half, rate, pool, label, hold=False):
    """Corrupt one half of the deny rule silently, run wide searches while the
    scrub finds and repairs it, and check every search against the model with
    the repair's fail-closed window. With hold, the traffic is one wide search
    for the deny key whose second beat is held back until the repair's first
    INVALIDATE is on the bus."""
    env = bench.env
    latency = env.latency
    head = bench.model.rule_by_handle(deny.handle).slot
    slot = head + half
    mask_half = split_wide(deny.mask)[1 - half]
    bit = next(bit for bit in range(HALF) if mask_half >> bit & 1)

    # A mask bit cleared widens the match, so searches are unchanged until the
    # repair; the parity bit flipped as well hides it from the array check
    await bench.pull_records()
    bench.take_records()
    await bench.set_scrub(True)
    await wait_scrub_near(bench, slot)
    await env.device.flip(slot, TcamField.MASK, bit)
    await env.device.flip(slot, TcamField.PARITY)
    bench.log.info("%s: slot %d (%s of the deny rule at %d) mask bit %d cleared", label, slot,
                   "tail" if half else "head", head, bit)
    if hold:
        await bench.start_traffic(wide_entries(deny.probe, WIDE_SPEC.region, pause=True), count=2)
        await env.lookups.wait_paused(limit=2000)
        await bench.wait_op(lambda op: op.op == TcamOp.INVALIDATE and op.index in (head, head + 1),
                            400_000, what=f"the repair's INVALIDATE of pair {head}")
        await env.lookups.release()
    else:
        await bench.start_traffic(pool, rate)
    repair = await follow_pair_repair(bench, head, slot, limit=400_000)
    await ClockCycles(bench.dut.clk, 60)
    await bench.set_scrub(False)

    # The override of the repair, as far as the bus bounds it
    bench.model.set_region_flags(WIDE_SPEC.region, start=repair["reread"] + latency,
                                 end=repair["invalidate"] - 1, fail_closed=True)
    bench.model.set_region_flags(WIDE_SPEC.region, start=repair["rewrite"] + latency,
                                 end=repair["rewrite"] + latency + 3, fail_closed=False)
    log = await bench.stop_traffic(label=label)
    closed = [item.request.issue_cycle for item in log.seen
              if item.result and item.result.status == Status.FAIL_CLOSED]

    # Searches whose first beat came before the override could be set and
    # whose second came between the INVALIDATE and the rewrite's response: the
    # case of design review R14
    straddles = [item for item in log.of_kind(WIDE)
                 if item.request.beat_cycles[0] < repair["reread"] + latency
                 and repair["invalidate"] <= item.request.beat_cycles[1] <= repair["rewrite"] + latency]
    for item in straddles:
        bench.expect(item.result is None or item.result.status == Status.FAIL_CLOSED,
                     f"{label}: {describe(item.request)} straddled the repair's INVALIDATE and "
                     f"got status {item.result.status}")
    bench.log.info("%s: %d wide searches had their first beat before the override could be set "
                   "and their second between the first INVALIDATE and the rewrite's response",
                   label, len(straddles))
    bench.log.info("%s: repair reread %d, first INVALIDATE %d, head WRITE_MASK_VALID %d; %d "
                   "searches failed closed (issued %s to %s)", label, repair["reread"],
                   repair["invalidate"], repair["rewrite"], len(closed),
                   closed[0] if closed else "-", closed[-1] if closed else "-")
    bench.expect(closed, f"{label}: no search failed closed during the repair")
    # The head and the tail invalidated, then the pair written in its write order
    order = [(op.op.name, op.index) for op in repair["ops"]]
    wanted = [(TcamOp.INVALIDATE.name, head), (TcamOp.INVALIDATE.name, head + 1),
              (TcamOp.WRITE_DATA.name, head + 1), (TcamOp.WRITE_MASK_VALID.name, head + 1),
              (TcamOp.WRITE_DATA.name, head), (TcamOp.WRITE_MASK_VALID.name, head)]
    bench.expect(order == wanted, f"{label}: repair ops {order}, expected {wanted}")
    # One mismatch and one rewrite of the corrupted slot, FRAMING records for
    # the FRAMING results, and nothing else
    await bench.pull_records()
    records = bench.take_records()
    for record in records:
        bench.log.info("%s: %s", label, record)
    required, optional = corruption_causes(True, TcamField.MASK, True)
    mismatches = [r for r in records if r.code == FaultCode.SCRUB_MISMATCH]
    bench.expect(len(mismatches) == 1 and mismatches[0].slot == slot
                 and mismatches[0].detail & required == required
                 and mismatches[0].detail & ~(required | optional) == 0,
                 f"{label}: SCRUB_MISMATCH records {[str(r) for r in mismatches]}, expected one "
                 f"for slot {slot} with cause 0x{int(required):x}")
    repairs = [r for r in records if r.code == FaultCode.SCRUB_REPAIR]
    bench.expect(len(repairs) == 1 and repairs[0].slot == slot
                 and repairs[0].detail == RepairOutcome.REWRITTEN,
                 f"{label}: SCRUB_REPAIR records {[str(r) for r in repairs]}, expected one "
                 f"REWRITTEN for slot {slot}")
    framing = [r for r in records if r.code == FAULT_FRAMING]
    framing_results = len([item for item in log.of_kind(FRAMING) if item.result])
    bench.expect(len(framing) == framing_results,
                 f"{label}: {len(framing)} FRAMING records for {framing_results} FRAMING results")
    others = [str(r) for r in records
              if r.code not in (FaultCode.SCRUB_MISMATCH, FaultCode.SCRUB_REPAIR, FAULT_FRAMING)]
    bench.expect(not others, f"{label}: other fault records {others}")
    await check_pair_clean(bench, label, deny.handle)
    return log, len(straddles)


async def wait_scrub_near(bench, slot, distance=200, limit=600_000):
    """Let the scrub run with no searches until its READs are a little before
    the slot."""
    target = (slot - distance) % 4096
    now = bench.env.cycle
    await bench.wait_op(lambda op: op.op == TcamOp.READ and op.cycle >= now
                        and (op.index - target) % 4096 < 64, limit,
                        what=f"a scrub READ near slot {target}")
    bench.take_ops()


async def follow_pair_repair(bench, head, slot, limit):
    """Wait for the repair's WRITE_MASK_VALID of the head, then its record.
    Returns the bus cycles of the reread, the first INVALIDATE, the head's
    WRITE_MASK_VALID and the record, with the pair's update ops."""
    env = bench.env
    start = env.cycle
    seen = []

    def head_rewrite(op):
        return op.index == head and op.op == TcamOp.WRITE_MASK_VALID and op.performed

    def invalidate(op):
        return op.op == TcamOp.INVALIDATE and op.index in (head, head + 1)

    if not any(invalidate(op) for op in bench.op_log):
        await bench.wait_op(invalidate, limit, what=f"the repair's INVALIDATE of pair {head}")
    await bench.wait_op(head_rewrite, limit, what=f"the repair's WRITE_MASK_VALID of slot {head}")
    record = None
    while record is None:
        for new in await bench.pull_records():
            if new.code == FaultCode.SCRUB_REPAIR and new.slot == slot:
                record = new
        if record is None and env.cycle - start > limit:
            raise AssertionError(f"no SCRUB_REPAIR for slot {slot}")
    finished = env.cycle
    ops = bench.take_ops()
    seen = [op for op in ops if op.index in (head, head + 1) and op.cycle < finished]
    invalidates = [op for op in seen if op.op == TcamOp.INVALIDATE]
    rereads = [op for op in seen if op.op == TcamOp.READ and op.index == slot
               and op.cycle < invalidates[0].cycle]
    rewrites = [op for op in seen if head_rewrite(op)]
    updates = [op for op in seen if op.op != TcamOp.READ and op.cycle >= invalidates[0].cycle]
    return dict(reread=rereads[-1].cycle if rereads else invalidates[0].cycle - 40,
                invalidate=invalidates[0].cycle, rewrite=rewrites[-1].cycle, finished=finished,
                ops=updates)


async def check_pair_clean(bench, label, handle):
    """Both slots of a wide rule hold its words, valid, with good parity."""
    rule = bench.model.rule_by_handle(handle)
    head_key, tail_key = split_wide(rule.key)
    head_mask, tail_mask = split_wide(rule.mask)
    for offset, bit, key, mask in ((0, WORD_HEAD, head_key, head_mask),
                                   (1, WORD_TAIL, tail_key, tail_mask)):
        entry = await bench.env.device.peek(rule.slot + offset)
        data = (bit << WORD_RESERVED_BIT) | (rule.table << HALF) | key
        mask_word = (0xF << HALF) | mask
        bench.expect(entry.valid and entry.parity_ok and entry.data == data and entry.mask == mask_word,
                     f"{label}: slot {rule.slot + offset} valid {int(entry.valid)} parity "
                     f"{int(entry.parity_ok)} data 0x{entry.data:x} mask 0x{entry.mask:x}, "
                     f"expected data 0x{data:x} mask 0x{mask_word:x}")


@cocotb.test()
async def test_deny_above_permit_scrub_repair(dut):
    """A silent corruption of the deny rule's head, then of its tail, repaired
    by the scrub while wide searches for its key run on every cycle and with
    gaps between the beats: each search gets the deny rule or the fail action,
    never the permit rule."""
    bench = WideBench(dut, "test_deny_above_permit_scrub_repair", latency=6, seed=222,
                      budget=8_000_000)
    deny, permit, units = await r14_setup(bench)
    rounds = ((1, 1.0, (0,)), (0, 1.0, (0,)), (1, 1.0, (0, 5, 20, 40)), (0, 1.0, (0, 5, 20, 40)),
              (1, 0.25, (0, 3)), (0, 0.25, (0, 3)), (1, None, ()), (0, None, ()))
    straddled = 0
    for half, rate, gaps in rounds:
        if rate is None:
            label = f"{'tail' if half else 'head'} repair, second beat held to the INVALIDATE"
            log, straddles = await wide_repair(bench, deny, half, 1.0, None, label, hold=True)
            bench.expect(straddles == 1, f"{label}: the held search did not straddle the repair")
        else:
            label = f"{'tail' if half else 'head'} repair, rate {rate}, gaps {gaps}"
            log, straddles = await wide_repair(bench, deny, half, rate,
                                               with_gaps(units, gaps, bench.rng), label)
        straddled += straddles
        permits = [item for item in log.of_kind(WIDE)
                   if item.request.key == deny.probe and item.result
                   and item.result.action == PERMIT]
        bench.expect(not permits, f"{label}: {len(permits)} searches for the deny key got the "
                                  "permit action")
    bench.expect(straddled > 0, "no wide search had its first beat before the repair's override "
                                "and its second after its INVALIDATE")
    bench.report()
    bench.finish()


# ----------------------------------------------------------------------------
# Device faults on LOAD_KEY and SEARCH_WIDE


async def device_fault_case(bench, pool, op, kind, label):
    env = bench.env
    device = env.device
    await bench.pull_records()
    bench.take_records()
    device.read_fired()
    before = await all_counters(bench)
    await bench.start_traffic(pool)
    await ClockCycles(bench.dut.clk, 100)
    if kind == "parity":
        await device.force_parity(op)
    elif kind == "parity, discarded":
        await device.force_parity(op, perform=False)
    elif kind == "missing":
        await device.drop_response(op)
    else:
        await device.corrupt_tag(op, xor=0x3)
    await device.wait_fired()
    fired = device.fired_cycle()
    await ClockCycles(bench.dut.clk, 100)

    # The op on the bus at `fired` came from the beat taken one cycle before
    def hit_by_fault(request):
        if request.kind != WIDE:
            return False
        first, second = request.beat_cycles
        return (first if op == DeviceOp.LOAD_KEY else second) == fired - 1

    log = await bench.stop_traffic(device_errors=hit_by_fault, label=label)
    victims = [item for item in log.seen if item.device_error]
    bench.expect(len(victims) == 1, f"{label}: the fault at bus cycle {fired} hit "
                                    f"{len(victims)} wide requests")
    deltas = counter_deltas(before, await all_counters(bench))
    expected = counter_expectations(log)
    expected[Counter.MISSING_RSP] = int(kind == "missing")
    expected[Counter.WRONG_TAG] = int(kind == "wrong tag")
    expected[Counter.EXTRA_RSP] = 0
    check_counters(bench, label, deltas, expected)
    bench.expect(expected[Counter.SEARCH_DEVICE_ERROR] == 1,
                 f"{label}: {expected[Counter.SEARCH_DEVICE_ERROR]} DEVICE_ERROR results")
    await bench.pull_records()
    records = bench.take_records()
    victim = victims[0] if victims else None
    device_records = [r for r in records if r.code == FaultCode.SEARCH_DEVICE_ERROR]
    bench.expect(len(device_records) == 1, f"{label}: SEARCH_DEVICE_ERROR records "
                                           f"{[str(r) for r in device_records]}")
    if victim and device_records:
        record = device_records[0]
        bench.expect(record.detail & 0xFFFF == victim.request.tag and record.region == WIDE_SPEC.region,
                     f"{label}: {record} for tag {victim.request.tag}")
        flags = (record.detail >> 16) & 3
        want = {"parity": 2, "parity, discarded": 2, "missing": 1, "wrong tag": 1}[kind]
        bench.expect(flags == want, f"{label}: detail bits 17:16 are {flags:02b}, expected {want:02b}")
    code = {"missing": FaultCode.MISSING_RSP, "wrong tag": FaultCode.WRONG_TAG}.get(kind)
    if code is not None:
        bus = [r for r in records if r.code == code]
        bench.expect(len(bus) == 1 and (bus[0].detail >> 16) & 7 == int(op),
                     f"{label}: {code.name} records {[str(r) for r in bus]}, expected one for op {int(op)}")
    framing = [r for r in records if r.code == FAULT_FRAMING]
    framing_results = len([item for item in log.of_kind(FRAMING) if item.result])
    bench.expect(len(framing) == framing_results,
                 f"{label}: {len(framing)} FRAMING records for {framing_results} FRAMING results")
    others = [str(r) for r in records
              if r.code not in (FaultCode.SEARCH_DEVICE_ERROR, code, FAULT_FRAMING)]
    bench.expect(not others, f"{label}: other fault records {others}")
    if victim:
        bench.log.info("%s: %s got %s", label, describe(victim.request),
                       Status(victim.result.status).name if victim.result else "no result")


@cocotb.test()
async def test_wide_device_faults(dut):
    """Parity errors, missing and wrong-tag responses on LOAD_KEY and on
    SEARCH_WIDE: the request fails closed with DEVICE_ERROR, counted and
    reported, and its neighbours are unharmed."""
    bench = WideBench(dut, "test_wide_device_faults", latency=6, seed=231)
    rules = random_wide_rules(bench.rng, 16)
    await bring_up(bench, wide_rules=rules)
    units = [Unit(WIDE_SPEC.region, rule.probe, True) for rule in rules]
    units += [Unit(ROUTE.region, 0x0A000001, False), Unit(ACL.region, 0x0300, False)]
    bench.use_keys(units)
    pool = pool_of(units)
    for op in (DeviceOp.LOAD_KEY, DeviceOp.SEARCH_WIDE):
        for kind in ("parity", "parity, discarded", "missing", "wrong tag"):
            await device_fault_case(bench, pool, op, kind, f"{op.name} {kind}")

    # A LOAD_KEY whose first beat then ends in FRAMING: the result stays
    # FRAMING, and the bus error is counted and reported on its own
    head, _ = split_wide(rules[0].probe)
    entries = [beat_entry(head, WIDE_SPEC.region, more=True)] + wide_entries(rules[1].probe,
                                                                             WIDE_SPEC.region)
    for kind in ("missing", "parity"):
        label = f"LOAD_KEY {kind} for a first beat that ends in FRAMING"
        env = bench.env
        await bench.pull_records()
        bench.take_records()
        before = await all_counters(bench)
        if kind == "missing":
            await env.device.drop_response(DeviceOp.LOAD_KEY)
        else:
            await env.device.force_parity(DeviceOp.LOAD_KEY)
        await bench.start_traffic(entries, count=len(entries))
        await env.device.wait_fired()
        log = await bench.stop_traffic(label=label)
        deltas = counter_deltas(before, await all_counters(bench))
        expected = counter_expectations(log)
        expected[Counter.MISSING_RSP] = int(kind == "missing")
        check_counters(bench, label, deltas, expected)
        kinds = [(item.request.kind, item.result and Status(item.result.status).name)
                 for item in log.seen]
        bench.expect(kinds == [(FRAMING, "FRAMING"), (WIDE, "OK")],
                     f"{label}: results {kinds}")
        await bench.pull_records()
        codes = sorted(record.code for record in bench.take_records())
        want = sorted([FAULT_FRAMING] + ([FaultCode.MISSING_RSP] if kind == "missing" else []))
        bench.expect(codes == want, f"{label}: fault records {codes}, expected {want}")
        bench.log.info("%s: %s, records %s", label, kinds, codes)
    bench.report()
    bench.finish()


# ----------------------------------------------------------------------------
# Region configuration


@cocotb.test()
async def test_wide_region_cfg(dut):
    """REGION_CFG of a wide region: the enable refusals (WIDE without ACL, an
    odd base or size, key widths out of range), the nine-bit KEY_WIDTH read
    back, the fields fixed while enabled, USED counting two slots a rule and a
    disable refused until it is 0, each response from the model. A wide lookup
    of a table whose enable was refused is NO_TABLE or FRAMING as the model
    says."""
    bench = WideBench(dut, "test_wide_region_cfg", latency=3, seed=241)
    await bring_up(bench, route_rules=False)
    env = bench.env
    spare = 5
    cfg_addr = region_csr(spare, RegionCsr.CFG)
    cases = (
        ("WIDE without ACL", 2048, 64, False, 280, True),
        ("odd base", 2049, 64, True, 280, True),
        ("odd size", 2048, 63, True, 280, True),
        ("key width 0", 2048, 64, True, 0, True),
        ("key width 281", 2048, 64, True, 281, True),
        ("key width 280", 2048, 64, True, 280, True),
        ("key width 256", 2048, 64, True, 256, True),
        ("narrow ACL key width 141", 2048, 64, True, 141, False),
        ("narrow ACL at an odd base", 2049, 63, True, 140, False),
        ("overlap with the wide region", WIDE_SPEC.base + WIDE_SPEC.size - 2, 64, True, 280, True),
    )
    for label, base, size, acl, width, wide in cases:
        await bench.csr_write(region_csr(spare, RegionCsr.BASE), base)
        await bench.csr_write(region_csr(spare, RegionCsr.SIZE), size)
        await bench.csr_write(cfg_addr, region_cfg_word(False, acl, width, wide))
        resp = await bench.csr_write(cfg_addr, region_cfg_word(True, acl, width, wide))
        value = await env.csr_read(cfg_addr)
        cfg = bench.model.regions[spare]
        want = region_cfg_word(cfg.enable, cfg.acl, cfg.key_width, cfg.wide)
        bench.expect(value == want, f"{label}: REGION_CFG reads 0x{value:x}, expected 0x{want:x}")
        bench.log.info("enable with %s: response %d, REGION_CFG 0x%x", label, resp, value)
        if cfg.enable:
            await bench.csr_write(cfg_addr, region_cfg_word(False, acl, width, wide))

    # Fields fixed while enabled, and USED of a wide rule
    wide_cfg = region_csr(WIDE_SPEC.region, RegionCsr.CFG)
    for label, value in (("WIDE cleared", region_cfg_word(True, True, 280)),
                         ("KEY_WIDTH changed", region_cfg_word(True, True, 279, True)),
                         ("ACL cleared", region_cfg_word(True, False, 280, True)),
                         ("rewritten unchanged", region_cfg_word(True, True, 280, True))):
        resp = await bench.csr_write(wide_cfg, value)
        bench.log.info("%s while enabled: response %d", label, resp)
    rule = random_wide_rules(bench.rng, 1)[0]
    expect_ok(bench, "wide rule", await bench.run(rule.insert(), label="one wide rule"))
    await bench.check_usage([WIDE_SPEC.region])
    await bench.csr_write(wide_cfg, region_cfg_word(False, True, 280, True))
    expect_ok(bench, "delete", await bench.run([rule.delete()], label="delete it"))
    await bench.check_usage([WIDE_SPEC.region])
    await bench.csr_write(wide_cfg, region_cfg_word(False, True, 280, True))
    bench.expect(not bench.model.regions[WIDE_SPEC.region].enable,
                 "the empty wide region was not disabled")

    # Lookups of the disabled wide table: a pair is FRAMING, a lone beat NO_TABLE
    head, tail = split_wide(rule.probe)
    log = await run_framing_case(bench, "disabled wide table",
                                 wide_entries(rule.probe, WIDE_SPEC.region)
                                 + [beat_entry(tail, WIDE_SPEC.region)])
    kinds = [(item.request.kind, Status(item.result.status).name) for item in log.seen if item.result]
    bench.expect(kinds == [(FRAMING, "FRAMING"), (NARROW, "NO_TABLE")],
                 f"disabled wide table: results {kinds}")
    bench.report()
    bench.finish()
