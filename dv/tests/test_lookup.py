# Lookup path tests

import logging
import random

import cocotb
from cocotb.triggers import ClockCycles

from atc_model import AtcModel
from atc_ordering import OrderingChecker
from env import AtcEnv
from env.records import (
    KEY_MASK,
    LOOKUP_EXTRA,
    Counter,
    Csr,
    Descriptor,
    FaultCode,
    Opcode,
    PoolEntry,
    Reason,
    RegionCsr,
    Status,
    TcamField,
    TcamOp,
    prefix_key_mask,
    region_cfg_word,
    region_csr,
    search_word,
)

ROUTE = 0
ACL = 1
ROUTE_WIDTH = 32
ACL_WIDTH = 104
UNUSED_TABLE = 5

REGIONS = {
    ROUTE: dict(base=0, size=1024, key_width=ROUTE_WIDTH, acl=False, default_action=0xD000, fail_action=0xF000),
    ACL: dict(base=1024, size=512, key_width=ACL_WIDTH, acl=True, default_action=0xD001, fail_action=0xF001),
}
GLOBAL_FAIL_ACTION = 0xFA11


class LookupBench:
    """Environment plus reference model for one lookup test."""

    def __init__(self, dut, latency, seed, **env_args):
        self.dut = dut
        self.log = logging.getLogger(f"cocotb.{cocotb.top._name}.bench")
        self.env = AtcEnv(dut, latency=latency, seed=seed, **env_args)
        self.rng = random.Random(seed)
        self.model = AtcModel()
        self.checker = OrderingChecker(self.model)
        self.handle = 1
        self.route_rules = []
        self.acl_rules = []
        self.pool = []
        self.lookups_checked = 0

    async def csr_write(self, addr, value):
        """Write a CSR and have the model check the response and apply it."""
        start = self.env.cycle
        resp = await self.env.csr_write_resp(addr, value)
        errors = self.model.csr_write(addr, value, resp, start=start, end=self.env.cycle)
        assert not errors, errors

    async def bring_up(self, regions=(ROUTE, ACL)):
        env = self.env
        await env.reset()
        env.set_watchdog(env.cycle + 3_000_000)
        init_cycle = await env.start()
        self.model.device_latency = env.latency
        self.model.started = True
        await self.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL_ACTION)
        for region in regions:
            await self.configure(region)
        await env.setup_rings()
        return init_cycle

    async def configure(self, region, cfg=None):
        cfg = cfg or REGIONS[region]
        for reg, value in (
            (RegionCsr.BASE, cfg["base"]),
            (RegionCsr.SIZE, cfg["size"]),
            (RegionCsr.DEFAULT_ACTION, cfg["default_action"]),
            (RegionCsr.FAIL_ACTION, cfg["fail_action"]),
            (RegionCsr.CFG, region_cfg_word(False, cfg["acl"], cfg["key_width"])),
            (RegionCsr.CFG, region_cfg_word(True, cfg["acl"], cfg["key_width"])),
        ):
            await self.csr_write(region_csr(region, reg), value)

    # Rules

    def route_insert(self, prefix, length):
        key, mask = prefix_key_mask(ROUTE_WIDTH, prefix, length)
        action = 0x10000 | self.handle
        desc = Descriptor.insert(ROUTE, self.handle, key, mask, action)
        self.handle += 1
        return desc

    def acl_insert(self, key, mask, priority):
        action = 0x20000 | self.handle
        desc = Descriptor.insert(ACL, self.handle, key & mask, mask, action, priority)
        self.handle += 1
        return desc

    def nested_routes(self, chains, depth):
        """Route prefixes in nested chains (a /8 with longer prefixes inside)."""
        descs = []
        for _ in range(chains):
            top = self.rng.getrandbits(8)
            length, prefix = 8, top
            descs.append(self.route_insert(prefix, length))
            for _ in range(depth - 1):
                extra = self.rng.randint(2, 4)
                if length + extra > ROUTE_WIDTH:
                    break
                prefix = (prefix << extra) | self.rng.getrandbits(extra)
                length += extra
                descs.append(self.route_insert(prefix, length))
        return descs

    def acl_rules_random(self, count):
        descs = []
        full = (1 << ACL_WIDTH) - 1
        for _ in range(count):
            mask = 0
            for _ in range(self.rng.randint(1, 4)):
                start = self.rng.randrange(0, ACL_WIDTH - 16)
                mask |= ((1 << self.rng.randint(4, 16)) - 1) << start
            mask &= full
            key = self.rng.getrandbits(ACL_WIDTH) & mask
            descs.append(self.acl_insert(key, mask, self.rng.randint(0, 15)))
        # Without moves an ACL rule only fits after every higher-priority band
        descs.sort(key=lambda desc: desc.priority)
        return descs

    def effect_window(self, desc, cpl, ops):
        """Search-issue cycles within which a command may change lookups.

        An insert takes effect at its WRITE_MASK_VALID, a delete at its
        INVALIDATE: searches on the bus before that op see the old table, those
        after it the new one. Other commands get their submit-to-completion span.
        """
        loose = (cpl.submit_cycle, cpl.done_cycle)
        if cpl.reason != Reason.OK or desc.opcode not in (Opcode.INSERT, Opcode.DELETE):
            return loose
        wanted = TcamOp.WRITE_MASK_VALID if desc.opcode == Opcode.INSERT else TcamOp.INVALIDATE
        found = [
            op for op in ops
            if op.op == wanted and op.index == cpl.slot and op.performed
            and cpl.submit_cycle <= op.cycle <= cpl.done_cycle
        ]
        assert len(found) == 1, f"{len(found)} {wanted.name} ops at slot {cpl.slot} for {desc}"
        return (found[0].cycle - 1, found[0].cycle - 1)

    async def run_commands(self, descs, precise=True):
        """Run host commands; the model checks every completion. With precise,
        inserts and deletes take effect at their device op's bus cycle."""
        cpls = await self.env.run_commands(descs)
        ops = self.env.device.read_ops()
        indices = [cpl.index for cpl in cpls]
        for desc, cpl in zip(descs, cpls):
            start, end = self.effect_window(desc, cpl, ops) if precise else (cpl.submit_cycle, cpl.done_cycle)
            errors = self.model.step(desc, cpl, cpl.index, start=start, end=end)
            assert not errors, errors
            if desc.opcode == 1 and cpl.reason == Reason.OK:
                (self.route_rules if desc.table == ROUTE else self.acl_rules).append(desc)
        return cpls, indices

    def rule_slots(self, table):
        """(rule, slot) of every rule the model holds in a table."""
        return [(rule, rule.slot) for rule in self.model.current.rules[table].values()]

    # Key pool

    def key_in(self, desc, width):
        free = ~desc.mask & ((1 << width) - 1)
        return desc.key | (self.rng.getrandbits(width) & free)

    def make_pool(self, size, bad_parity_share=0.0, extra_tables=()):
        entries = []
        rules = [(ROUTE, d, ROUTE_WIDTH) for d in self.route_rules] + [(ACL, d, ACL_WIDTH) for d in self.acl_rules]
        for _ in range(size):
            choice = self.rng.random()
            if rules and choice < 0.7:
                table, desc, width = self.rng.choice(rules)
                key = self.key_in(desc, width)
            else:
                table = self.rng.choice([ROUTE, ACL, *extra_tables])
                key = self.rng.getrandbits(ACL_WIDTH if table == ACL else ROUTE_WIDTH)
            if self.rng.random() < 0.1:
                # Bits above the region's key width are never compared
                key |= self.rng.getrandbits(8) << 132
            entries.append(PoolEntry(key & KEY_MASK, table, self.rng.random() < bad_parity_share))
        self.pool = entries
        self.model.set_key_pool([(e.table, e.key) for e in entries])
        return entries

    def pool_from(self, descs, size, random_share=0.2):
        """Pool of keys inside the given rules' prefixes, plus random keys."""
        entries = []
        for _ in range(size):
            if self.rng.random() < random_share:
                table = self.rng.choice([ROUTE, ACL])
                key = self.rng.getrandbits(ACL_WIDTH if table == ACL else ROUTE_WIDTH)
            else:
                desc = self.rng.choice(descs)
                table = desc.table
                key = self.key_in(desc, ACL_WIDTH if table == ACL else ROUTE_WIDTH)
            entries.append(PoolEntry(key, table))
        self.pool = entries
        self.model.set_key_pool([(e.table, e.key) for e in entries])
        return entries

    async def load_pool(self, entries):
        self.pool = list(entries)
        self.model.set_key_pool(list({(e.table, e.key) for e in entries}))
        await self.env.lookups.load_pool(entries)

    # Checks

    def check_batch(self, batch, device_errors=(), allow_lost=False):
        """Check every result against the model; device_errors holds request
        sequence numbers whose search met a device fault."""
        latency = self.env.latency + LOOKUP_EXTRA
        assert not batch.orphans, f"{len(batch.orphans)} results without a request, first {batch.orphans[0]}"
        if not allow_lost:
            assert not batch.lost, f"{len(batch.lost)} requests got no result, first {batch.lost[0]}"
        assert not batch.pending, f"{len(batch.pending)} requests still waiting for a result"
        for req, res in batch.pairs():
            assert res.cycle - req.cycle == latency, f"latency {res.cycle - req.cycle} for {req}, expected {latency}"
            entry = req.entry
            self.checker.add_result(
                req.cycle,
                entry.table,
                entry.key,
                res.hit,
                res.action,
                res.status,
                res.slot,
                parity_ok=not entry.bad_parity,
                device_error=req.seq in device_errors,
            )
        errors = self.checker.check()
        assert not errors, f"{len(errors)} lookup mismatches, first: {errors[0]}"
        self.lookups_checked += len(batch.pairs())

    async def check_slots(self, batch):
        """Every hit's slot holds a valid entry matching the search word."""
        entries = await self.env.device.dump()
        checked = 0
        for req, res in batch.pairs():
            if res.hit and res.status == Status.OK:
                entry = entries[res.slot]
                word = search_word(req.entry.key, req.entry.table)
                assert entry.matches(word), f"slot {res.slot} does not match {req}"
                checked += 1
        return checked

    def check_rate(self, before, after):
        """The testbench checked 16-cycle windows and found 15 accepts in each."""
        windows = after["windows"] - before["windows"]
        assert windows > 0, "no full-rate window was checked"
        assert after["window_errors"] == 0, f"{after['window_errors']} windows without 15 of 16 accepted"
        assert after["latency_errors"] == 0, f"{after['latency_errors']} results with a wrong tag or latency"
        return windows

    async def fault_records(self):
        records = await self.env.drain_faults()
        for record in records:
            self.log.info("fault record: %s", record)
        return records


async def full_rate_batch(bench, count):
    stats_before = bench.env.lookups.stats()
    batch = await bench.env.lookups.run(count=count)
    windows = bench.check_rate(stats_before, bench.env.lookups.stats())
    bench.check_batch(batch)
    return batch, windows


@cocotb.test()
async def test_full_rate_searches(dut):
    """Full-rate searches against rules inserted by host commands."""
    bench = LookupBench(dut, latency=7, seed=11)
    await bench.bring_up()
    cpls, _ = await bench.run_commands(bench.nested_routes(chains=12, depth=5) + bench.acl_rules_random(24))
    reasons = [Reason(c.reason).name for c in cpls]
    bench.log.info("inserted %d route and %d ACL rules (%s)", len(bench.route_rules), len(bench.acl_rules),
                   ", ".join(sorted(set(reasons))))
    assert len(bench.route_rules) >= 30 and len(bench.acl_rules) >= 12, "too few rules inserted to test with"

    bench.make_pool(2048, extra_tables=(UNUSED_TABLE,))
    await bench.env.lookups.load_pool(bench.pool)
    batch, windows = await full_rate_batch(bench, 6000)
    slots = await bench.check_slots(batch)
    hits = sum(1 for _, res in batch.pairs() if res.hit)
    bench.log.info("%d results (%d hits, %d slots checked), %d windows of 16 cycles with 15 accepted",
                   len(batch.pairs()), hits, slots, windows)
    assert hits > 1000, "too few hits to be a useful check"

    counters = await bench.env.read_counters()
    assert counters[Counter.SEARCHES] >= len(batch.pairs()), f"SEARCHES counter {counters[Counter.SEARCHES]}"
    bench.env.assert_no_check_errors()


async def latency_under_updates(dut, latency, seed, rate=1.0):
    bench = LookupBench(dut, latency=latency, seed=seed)
    await bench.bring_up()
    await bench.run_commands(bench.nested_routes(chains=6, depth=4) + bench.acl_rules_random(8))
    bench.make_pool(1024)
    await bench.env.lookups.load_pool(bench.pool)

    # Insert and delete while searches run at full rate
    stats_before = bench.env.lookups.stats()
    await bench.env.lookups.start(rate=rate, random_order=rate < 1.0, seed=seed)
    inserted = 0
    deleted = 0
    for round_index in range(6):
        descs = bench.nested_routes(chains=2, depth=3) + bench.acl_rules_random(3)
        cpls, _ = await bench.run_commands(descs)
        inserted += sum(1 for c in cpls if c.reason == Reason.OK)
        victims = bench.rng.sample(bench.route_rules, 2) + bench.rng.sample(bench.acl_rules, 1)
        deletes = [Descriptor.delete(d.table, d.handle) for d in victims]
        cpls, _ = await bench.run_commands(deletes)
        for desc, cpl in zip(victims, cpls):
            if cpl.reason == Reason.OK:
                deleted += 1
                (bench.route_rules if desc.table == ROUTE else bench.acl_rules).remove(desc)
    await bench.env.lookups.stop()
    await bench.env.lookups.drain()
    batch = await bench.env.lookups.read()
    if rate == 1.0:
        windows = bench.check_rate(stats_before, bench.env.lookups.stats())
    else:
        windows = 0
        assert bench.env.lookups.stats()["latency_errors"] == 0
    bench.check_batch(batch)
    latencies = batch.latencies()
    bench.log.info("L=%d: %d results, latencies %s, %d windows, %d inserts and %d deletes under traffic",
                   latency, len(batch.pairs()), latencies, windows, inserted, deleted)
    assert latencies == [latency + LOOKUP_EXTRA]
    assert inserted > 0 and deleted > 0
    bench.env.assert_no_check_errors()


@cocotb.test()
async def test_latency_l2(dut):
    """Latency stays L+4 at L=2 while inserts and deletes run."""
    await latency_under_updates(dut, 2, 21)


@cocotb.test()
async def test_latency_l2_gaps(dut):
    """With gaps in the lookup stream, updates share idle bus cycles and searches still keep L+4."""
    await latency_under_updates(dut, 2, 24, rate=0.5)


@cocotb.test()
async def test_latency_l7(dut):
    """Latency stays L+4 at L=7 while inserts and deletes run."""
    await latency_under_updates(dut, 7, 22)


@cocotb.test()
async def test_latency_l12(dut):
    """Latency stays L+4 at L=12 while inserts and deletes run."""
    await latency_under_updates(dut, 12, 23)


# ----------------------------------------------------------------------------
# Fail-closed results


async def small_table(bench, latency_pool=1024, bad_parity_share=0.0, extra_tables=()):
    await bench.bring_up()
    await bench.run_commands(bench.nested_routes(chains=8, depth=4) + bench.acl_rules_random(12))
    bench.make_pool(latency_pool, bad_parity_share=bad_parity_share, extra_tables=extra_tables)
    await bench.env.lookups.load_pool(bench.pool)


async def counter_deltas(bench, before):
    after = await bench.env.read_counters()
    return [a - b for a, b in zip(after, before)]


async def traffic_around(bench, inject, settle=200, after=400):
    """Run full-rate searches, call inject() in the middle, return the batch."""
    env = bench.env
    await env.lookups.start()
    await ClockCycles(bench.dut.clk, settle)
    await inject()
    await ClockCycles(bench.dut.clk, after)
    await env.lookups.stop()
    await env.lookups.drain()
    return await env.lookups.read()


def request_at(batch, cycle):
    found = [req for req, _ in batch.pairs() if req.cycle == cycle]
    assert len(found) == 1, f"no single request accepted at cycle {cycle}"
    return found[0]


@cocotb.test()
async def test_key_parity(dut):
    """Requests with bad key parity get KEY_PARITY and the region's fail action."""
    bench = LookupBench(dut, latency=5, seed=31)
    await small_table(bench, bad_parity_share=0.3)
    bad = sum(1 for entry in bench.pool if entry.bad_parity)
    await bench.env.drain_faults()
    before = await bench.env.read_counters()
    overflow_before = await bench.env.csr_read(Csr.FAULT_OVERFLOW)
    batch, _ = await full_rate_batch(bench, 3000)
    bad_seen = sum(1 for req, _ in batch.pairs() if req.entry.bad_parity)
    statuses = [res.status for req, res in batch.pairs() if req.entry.bad_parity]
    assert set(statuses) == {Status.KEY_PARITY}, f"bad-parity statuses {set(statuses)}"

    deltas = await counter_deltas(bench, before)
    records = await bench.env.drain_faults()
    overflow = await bench.env.csr_read(Csr.FAULT_OVERFLOW) - overflow_before
    parity_records = sum(1 for r in records if r.code == FaultCode.KEY_PARITY)
    bench.log.info("%d of %d requests with bad parity (pool %d), KEY_PARITY counter +%d, %d records, overflow +%d",
                   bad_seen, len(batch.pairs()), bad, deltas[Counter.KEY_PARITY], parity_records, overflow)
    assert deltas[Counter.KEY_PARITY] == bad_seen
    assert deltas[Counter.SEARCHES] == len(batch.pairs())
    assert all(r.code == FaultCode.KEY_PARITY for r in records), [str(r) for r in records]
    assert parity_records + overflow == bad_seen, "every key parity error is queued or counted as dropped"
    bench.env.assert_no_check_errors()


@cocotb.test()
async def test_no_table(dut):
    """A table never enabled, and one enabled then disabled, answer NO_TABLE."""
    bench = LookupBench(dut, latency=3, seed=32)
    await bench.bring_up(regions=(ROUTE, ACL))

    # Enable a third region, then disable it again (it holds no rule)
    extra = dict(REGIONS[ROUTE], base=2048, size=64)
    await bench.configure(UNUSED_TABLE + 1, extra)
    cfg = region_cfg_word(False, False, extra["key_width"])
    await bench.csr_write(region_csr(UNUSED_TABLE + 1, RegionCsr.CFG), cfg)

    await bench.run_commands(bench.nested_routes(chains=4, depth=3))
    pool = bench.make_pool(512, bad_parity_share=0.2, extra_tables=(UNUSED_TABLE, UNUSED_TABLE + 1, 7))
    await bench.env.lookups.load_pool(pool)
    before = await bench.env.read_counters()
    batch, _ = await full_rate_batch(bench, 2000)
    off_tables = {UNUSED_TABLE, UNUSED_TABLE + 1, 7}
    no_table = [(req, res) for req, res in batch.pairs() if req.entry.table in off_tables]
    assert no_table, "no request went to a disabled table"
    for req, res in no_table:
        assert (res.hit, res.slot, res.action, res.status) == (0, 0, GLOBAL_FAIL_ACTION, Status.NO_TABLE), (req, res)
    deltas = await counter_deltas(bench, before)
    bench.log.info("%d NO_TABLE results (%d with bad parity), NO_TABLE counter +%d", len(no_table),
                   sum(1 for req, _ in no_table if req.entry.bad_parity), deltas[Counter.NO_TABLE])
    assert deltas[Counter.NO_TABLE] == len(no_table)
    bench.env.assert_no_check_errors()


async def device_fault_case(dut, seed, inject, counter, fault_code, affects_search=True):
    bench = LookupBench(dut, latency=6, seed=seed)
    await small_table(bench)
    await bench.env.drain_faults()
    before = await bench.env.read_counters()
    fired = {}

    async def arm():
        await inject(bench.env.device)
        await bench.env.device.wait_fired()
        fired["cycle"] = bench.env.device.fired_cycle()

    batch = await traffic_around(bench, arm)
    device_errors = set()
    if affects_search:
        victim = request_at(batch, fired["cycle"] - 1)
        device_errors.add(victim.seq)
        result = next(res for req, res in batch.pairs() if req is victim)
        bench.log.info("fault on the search of request %d: result %s", victim.seq, result)
    bench.check_batch(batch, device_errors=device_errors)
    deltas = await counter_deltas(bench, before)
    records = await bench.fault_records()
    codes = {r.code for r in records}
    return bench, deltas, codes


@cocotb.test()
async def test_device_parity_on_search(dut):
    """A search whose response has the parity flag gives DEVICE_ERROR."""
    bench, deltas, codes = await device_fault_case(
        dut, 41, lambda device: device.force_parity(TcamOp.SEARCH), Counter.SEARCH_DEVICE_ERROR,
        FaultCode.SEARCH_DEVICE_ERROR)
    assert deltas[Counter.SEARCH_DEVICE_ERROR] == 1, deltas
    assert FaultCode.SEARCH_DEVICE_ERROR in codes, codes
    assert deltas[Counter.MISSING_RSP] == deltas[Counter.WRONG_TAG] == deltas[Counter.EXTRA_RSP] == 0, deltas
    bench.env.assert_no_check_errors()


@cocotb.test()
async def test_missing_response(dut):
    """A search whose response never comes gives DEVICE_ERROR at the same latency."""
    bench, deltas, codes = await device_fault_case(
        dut, 42, lambda device: device.drop_response(TcamOp.SEARCH), Counter.MISSING_RSP, FaultCode.MISSING_RSP)
    assert deltas[Counter.MISSING_RSP] == 1, deltas
    assert deltas[Counter.SEARCH_DEVICE_ERROR] == 1, deltas
    assert deltas[Counter.WRONG_TAG] == deltas[Counter.EXTRA_RSP] == 0, deltas
    assert FaultCode.MISSING_RSP in codes, codes
    bench.env.assert_no_check_errors()


@cocotb.test()
async def test_wrong_tag(dut):
    """A search response with the wrong tag gives DEVICE_ERROR and is not counted as extra."""
    bench, deltas, codes = await device_fault_case(
        dut, 43, lambda device: device.corrupt_tag(TcamOp.SEARCH, xor=0x5), Counter.WRONG_TAG, FaultCode.WRONG_TAG)
    assert deltas[Counter.WRONG_TAG] == 1, deltas
    assert deltas[Counter.SEARCH_DEVICE_ERROR] == 1, deltas
    assert deltas[Counter.MISSING_RSP] == deltas[Counter.EXTRA_RSP] == 0, deltas
    assert FaultCode.WRONG_TAG in codes, codes
    bench.env.assert_no_check_errors()


@cocotb.test()
async def test_extra_response(dut):
    """A response with nothing expected is dropped and counted; no result changes."""
    bench, deltas, codes = await device_fault_case(
        dut, 44, lambda device: device.extra_response(tag=0x13), Counter.EXTRA_RSP, FaultCode.EXTRA_RSP,
        affects_search=False)
    assert deltas[Counter.EXTRA_RSP] == 1, deltas
    assert deltas[Counter.MISSING_RSP] == deltas[Counter.WRONG_TAG] == deltas[Counter.SEARCH_DEVICE_ERROR] == 0, deltas
    assert FaultCode.EXTRA_RSP in codes, codes
    bench.env.assert_no_check_errors()


@cocotb.test()
async def test_array_parity_on_hit(dut):
    """A stored parity error on the matching entry gives DEVICE_ERROR for its searches only."""
    bench = LookupBench(dut, latency=8, seed=45)
    await small_table(bench)
    entries = await bench.env.device.dump()
    routes = {cpl_slot: desc for desc, cpl_slot in bench.rule_slots(ROUTE)}
    hit_counts = {}
    for entry in bench.pool:
        for option in bench.model.expect_lookup(entry.table, entry.key):
            if option.hit and option.slot in routes:
                hit_counts[option.slot] = hit_counts.get(option.slot, 0) + 1
    slot = max(hit_counts, key=hit_counts.get)
    assert entries[slot].valid and entries[slot].parity_ok
    await bench.env.device.flip(slot, TcamField.PARITY)
    assert not (await bench.env.device.peek(slot)).parity_ok
    before = await bench.env.read_counters()
    batch, _ = await full_rate_batch_with_errors(bench, 2000, slot)
    deltas = await counter_deltas(bench, before)
    records = await bench.fault_records()
    bench.log.info("slot %d with bad parity: SEARCH_DEVICE_ERROR counter +%d, %d fault records",
                   slot, deltas[Counter.SEARCH_DEVICE_ERROR], len(records))
    assert FaultCode.SEARCH_DEVICE_ERROR in {r.code for r in records}

    # Restore the parity bit: the same keys hit again
    await bench.env.device.flip(slot, TcamField.PARITY)
    await full_rate_batch(bench, 1000)
    bench.env.assert_no_check_errors()


async def full_rate_batch_with_errors(bench, count, bad_slot):
    stats_before = bench.env.lookups.stats()
    batch = await bench.env.lookups.run(count=count)
    bench.check_rate(stats_before, bench.env.lookups.stats())
    device_errors = set()
    for req, _ in batch.pairs():
        entry = req.entry
        if entry.bad_parity:
            continue
        options = bench.model.expect_lookup(entry.table, entry.key)
        if all(option.hit and option.slot == bad_slot for option in options):
            device_errors.add(req.seq)
    assert device_errors, "no search hit the corrupted slot"
    bench.check_batch(batch, device_errors=device_errors)
    return batch, len(device_errors)


@cocotb.test()
async def test_fail_closed_after_invalidate_failures(dut):
    """Four failed INVALIDATEs degrade the region: its searches answer FAIL_CLOSED."""
    bench = LookupBench(dut, latency=4, seed=46)
    await small_table(bench)
    victim = bench.rng.choice(bench.route_rules)
    await bench.env.device.force_parity(TcamOp.INVALIDATE, perform=False, count=4)
    desc = Descriptor.delete(ROUTE, victim.handle)
    cpls = await bench.env.run_commands([desc])
    cpl = cpls[0]
    bench.log.info("DELETE with four failed INVALIDATEs: %s", cpl)
    assert cpl.reason == Reason.DEVICE_ERROR, cpl
    errors = bench.model.step(desc, cpl, cpl.index, start=cpl.submit_cycle, end=cpl.done_cycle, device_fault=True)
    assert not errors, errors
    bench.model.set_region_flags(ROUTE, start=cpl.submit_cycle, end=cpl.done_cycle, degraded=True, fail_closed=True)
    status = await bench.env.region_status(ROUTE)
    assert status & 0x3 == 0x3, f"REGION_STATUS 0x{status:x}"
    records = await bench.fault_records()
    assert FaultCode.INVALIDATE_FAILED in {r.code for r in records}

    before = await bench.env.read_counters()
    batch, _ = await full_rate_batch(bench, 2000)
    closed = [res for req, res in batch.pairs() if req.entry.table == ROUTE]
    assert closed and all(res.status == Status.FAIL_CLOSED for res in closed)
    deltas = await counter_deltas(bench, before)
    bench.log.info("%d FAIL_CLOSED results, counter +%d", len(closed), deltas[Counter.FAIL_CLOSED_RESULTS])
    assert deltas[Counter.FAIL_CLOSED_RESULTS] == len(closed)
    bench.env.assert_no_check_errors()


# ----------------------------------------------------------------------------
# Reset


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset with searches and commands in flight; CSR and lookup accesses right after."""
    bench = LookupBench(dut, latency=5, seed=51)
    await small_table(bench)
    env = bench.env
    latency = env.latency + LOOKUP_EXTRA

    # Searches at full rate, commands in flight, then reset
    await env.lookups.start()
    await ClockCycles(dut.clk, 300)
    commands_from = env.cycle
    await env.submit(bench.nested_routes(chains=4, depth=3) + bench.acl_rules_random(4))
    await ClockCycles(dut.clk, bench.rng.randint(5, 60))
    reset_at = env.cycle
    await env.reset(cycles=6, keep_logs=True)

    # CSRs answer in the first cycle after reset
    ident = await env.csr_read(Csr.ID)
    assert ident == 0x41544331, f"ID 0x{ident:08x} right after reset"

    # The held request goes in the first cycle lookup_ready rises
    old_checker = bench.checker
    bench.model = AtcModel()
    bench.checker = OrderingChecker(bench.model)
    bench.model.set_key_pool([(e.table, e.key) for e in bench.pool])
    bench.route_rules, bench.acl_rules = [], []
    await env.start()
    await ClockCycles(dut.clk, 200)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()

    assert len(batch.resets) == 1 and reset_at <= batch.resets[0] <= reset_at + 2, batch.resets
    reset_cycle = batch.resets[0]
    assert not batch.orphans, f"{len(batch.orphans)} results without a request, first {batch.orphans[0]}"
    assert not batch.pending, "requests left without a result"
    for req in batch.lost:
        assert req.cycle > reset_cycle - latency - 2, f"{req} lost, accepted long before the reset"
    before = [(req, res) for req, res in batch.pairs() if res.cycle < reset_cycle]
    after = [(req, res) for req, res in batch.pairs() if res.cycle > reset_cycle]
    assert len(before) + len(after) == len(batch.pairs())
    for req, res in before:
        assert res.cycle - req.cycle == latency
        if req.cycle < commands_from:
            old_checker.add_result(req.cycle, req.entry.table, req.entry.key, res.hit, res.action, res.status,
                                   res.slot, parity_ok=not req.entry.bad_parity)
    errors = old_checker.check()
    assert not errors, errors[0]

    ready = [cycle for cycle in batch.ready_cycles if cycle > reset_cycle]
    assert len(ready) == 1, f"lookup_ready rose at {batch.ready_cycles} after reset at {reset_cycle}"
    first_req, first_res = after[0]
    bench.log.info("reset at %d: %d requests lost in flight, ready at %d, first request at %d: %s",
                   reset_cycle, len(batch.lost), ready[0], first_req.cycle, first_res)
    assert first_req.cycle == ready[0], "the request held valid was not taken in the first ready cycle"
    for req, res in after:
        assert res.cycle - req.cycle == latency
        bench.checker.add_result(req.cycle, req.entry.table, req.entry.key, res.hit, res.action, res.status,
                                 res.slot, parity_ok=not req.entry.bad_parity)
    errors = bench.checker.check()
    assert not errors, errors[0]

    # The block works again after configuration
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL_ACTION)
    for region in (ROUTE, ACL):
        await bench.configure(region)
    await env.setup_rings()
    await bench.run_commands(bench.nested_routes(chains=6, depth=4) + bench.acl_rules_random(6))
    bench.make_pool(1024)
    await env.lookups.load_pool(bench.pool)
    batch, windows = await full_rate_batch(bench, 3000)
    bench.log.info("after reset: %d results checked, %d windows", len(batch.pairs()), windows)
    env.assert_no_check_errors()


@cocotb.test()
async def test_reset_during_init_sweep(dut):
    """Reset in the middle of the start-up sweep; the next start still ends clean."""
    bench = LookupBench(dut, latency=10, seed=52)
    env = bench.env
    await env.reset()
    env.set_watchdog(env.cycle + 1_000_000)
    await env.lookups.load_pool([PoolEntry(0x1234, ROUTE)])
    await env.lookups.start()
    await env.csr_write(Csr.DEVICE_LATENCY, env.latency)
    await env.csr_write(Csr.CTRL, 1)
    await ClockCycles(dut.clk, bench.rng.randint(1000, 6000))
    status = await env.csr_read(Csr.STATUS)
    assert not status & 1, "INIT_DONE before the sweep can have ended"
    await env.reset(cycles=3, keep_logs=True)
    status = await env.csr_read(Csr.STATUS)
    assert status & 0x3 == 0, f"STATUS 0x{status:x} right after reset"
    await env.start()
    for region in range(8):
        assert await env.region_status(region) == 0
    await ClockCycles(dut.clk, 100)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    assert not batch.lost and not batch.orphans and not batch.pending
    ready = batch.ready_cycles[-1]
    first_req, first_res = batch.pairs()[0]
    assert first_req.cycle == ready, "the request held valid was not taken in the first ready cycle"
    for req, res in batch.pairs():
        assert (res.hit, res.action, res.status) == (0, 0, Status.NO_TABLE), (req, res)
    bench.log.info("reset during the sweep: ready at %d, %d NO_TABLE results", ready, len(batch.pairs()))
    env.assert_no_check_errors()


# ----------------------------------------------------------------------------
# Searches across updates


@cocotb.test()
async def test_hitless_updates(dut):
    """Searches of the very keys being inserted, deleted, re-inserted and modified.

    Every search must return the table before or after each command, switching
    exactly at the command's device op, never a third answer.
    """
    bench = LookupBench(dut, latency=7, seed=71, axi_pause=0.2, axil_pause=0.2)
    await bench.bring_up()
    env = bench.env
    initial = bench.nested_routes(chains=8, depth=5) + bench.acl_rules_random(10)
    future = bench.nested_routes(chains=6, depth=4)
    pool = bench.pool_from(initial + future, 2048)
    await env.lookups.load_pool(pool)
    await bench.run_commands(initial)

    await env.lookups.start()
    counts = {"insert": 0, "delete": 0, "reinsert": 0, "modify": 0}
    for round_index in range(6):
        descs = [future.pop() for _ in range(min(3, len(future)))]
        cpls, _ = await bench.run_commands(descs)
        counts["insert"] += sum(1 for c in cpls if c.reason == Reason.OK)

        # Delete a rule and put the same prefix back with a new action at once
        victim = bench.rng.choice(bench.route_rules)
        again = Descriptor.insert(ROUTE, victim.handle, victim.key, victim.mask, victim.action ^ 0x0F00_0000)
        cpls, _ = await bench.run_commands([Descriptor.delete(ROUTE, victim.handle), again])
        if cpls[0].reason == Reason.OK:
            bench.route_rules.remove(victim)
            counts["delete"] += 1
            counts["reinsert"] += cpls[1].reason == Reason.OK

        # Delete another rule for good, and change the action of a third
        victim = bench.rng.choice(bench.route_rules + bench.acl_rules)
        target = bench.rng.choice([d for d in bench.route_rules + bench.acl_rules if d is not victim])
        cpls, _ = await bench.run_commands([
            Descriptor.delete(victim.table, victim.handle),
            Descriptor.modify(target.table, target.handle, 0x0500_0000 | round_index),
        ])
        if cpls[0].reason == Reason.OK:
            (bench.route_rules if victim.table == ROUTE else bench.acl_rules).remove(victim)
            counts["delete"] += 1
        counts["modify"] += cpls[1].reason == Reason.OK

    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    bench.check_rate({"windows": 0}, env.lookups.stats())
    bench.check_batch(batch)
    bench.log.info("%d searches checked across %s", len(batch.pairs()), counts)
    assert counts["insert"] and counts["delete"] and counts["reinsert"] and counts["modify"], counts
    env.assert_no_check_errors()


@cocotb.test()
async def test_fail_closed_precedence(dut):
    """Device faults on searches that also have bad parity or no table: the first rule that applies wins."""
    bench = LookupBench(dut, latency=6, seed=47)
    await small_table(bench, bad_parity_share=0.3, extra_tables=(UNUSED_TABLE,))
    device = bench.env.device
    device.read_fired()
    before = await bench.env.read_counters()
    burst = 40

    async def inject():
        await device.force_parity(TcamOp.SEARCH, count=burst)
        await device.wait_fired()
        await device.drop_response(TcamOp.SEARCH, count=burst)
        await device.wait_fired()
        await device.corrupt_tag(TcamOp.SEARCH, xor=0x3, count=burst)
        await device.wait_fired()

    batch = await traffic_around(bench, inject, after=300)
    fired = device.read_fired()
    assert len(fired) == 3 * burst, f"{len(fired)} faults fired"
    faulted_cycles = {fault.cycle - 1 for fault in fired}
    faulted = [(req, res) for req, res in batch.pairs() if req.cycle in faulted_cycles]
    assert len(faulted) == 3 * burst, "every faulted search belongs to an accepted request"
    bench.check_batch(batch, device_errors={req.seq for req, _ in faulted})

    statuses = {}
    for _, res in faulted:
        name = Status(res.status).name
        statuses[name] = statuses.get(name, 0) + 1
    deltas = await counter_deltas(bench, before)
    bench.log.info("faulted searches by result status: %s; MISSING_RSP +%d, WRONG_TAG +%d, EXTRA_RSP +%d",
                   statuses, deltas[Counter.MISSING_RSP], deltas[Counter.WRONG_TAG], deltas[Counter.EXTRA_RSP])
    assert {"KEY_PARITY", "NO_TABLE", "DEVICE_ERROR"} <= set(statuses), statuses
    assert deltas[Counter.MISSING_RSP] == burst and deltas[Counter.WRONG_TAG] == burst, deltas
    assert deltas[Counter.EXTRA_RSP] == 0, deltas
    await bench.env.drain_faults()
    bench.env.assert_no_check_errors()


@cocotb.test()
async def test_actions_written_under_traffic(dut):
    """Default, fail and global fail actions rewritten while searches run switch once, cleanly."""
    bench = LookupBench(dut, latency=4, seed=48)
    await small_table(bench, bad_parity_share=0.2, extra_tables=(UNUSED_TABLE,))
    env = bench.env
    latency = env.latency + LOOKUP_EXTRA
    await env.lookups.start(rate=0.8, random_order=True, seed=5)
    for step in range(4):
        await ClockCycles(dut.clk, 150)
        for addr, value in (
            (region_csr(ROUTE, RegionCsr.DEFAULT_ACTION), 0xD100 + step),
            (region_csr(ACL, RegionCsr.FAIL_ACTION), 0xF100 + step),
            (Csr.GLOBAL_FAIL_ACTION, 0xFA00 + step),
        ):
            # The specification does not say whether an action is sampled at
            # issue or at result time, so the write may reach searches issued
            # up to one lookup latency before it.
            start = env.cycle - latency
            resp = await env.csr_write_resp(addr, value)
            errors = bench.model.csr_write(addr, value, resp, start=start, end=env.cycle)
            assert not errors, errors
    await ClockCycles(dut.clk, 150)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    bench.check_batch(batch)
    bench.log.info("%d searches checked across 12 action writes", len(batch.pairs()))
    env.assert_no_check_errors()


# ----------------------------------------------------------------------------
# Start-up against the device


async def sweep_with_faults(bench, failing_passes):
    env = bench.env
    await env.reset()
    env.set_watchdog(env.cycle + 1_000_000)
    await env.device.scramble()
    if not (await env.device.peek(777)).valid:
        await env.device.flip(777, TcamField.VALID)
    await env.device.force_parity(TcamOp.INVALIDATE, perform=False, count=failing_passes, index=777)
    await env.device.drop_response(TcamOp.INVALIDATE, count=min(failing_passes, 2), index=1234)
    await env.start(limit=60000)
    await env.device.wait_fired(limit=100)
    status = await env.csr_read(Csr.STATUS)
    records = await bench.fault_records()
    entries = await env.device.dump()
    stale = [entry.slot for entry in entries if entry.valid]
    return status, {r.code for r in records}, stale


@cocotb.test()
async def test_init_sweep_retries(dut):
    """Failed sweep INVALIDATEs are redone; four failing passes set INIT_ERROR and the sweep still ends."""
    bench = LookupBench(dut, latency=5, seed=81)
    status, codes, stale = await sweep_with_faults(bench, failing_passes=3)
    bench.log.info("three failing passes: STATUS 0x%x, faults %s, %d valid slots left", status, codes, len(stale))
    assert status & 0x1 and not status & 0x10, f"STATUS 0x{status:x}"
    assert FaultCode.INIT_SWEEP_ERROR not in codes
    assert not stale, f"slots {stale[:8]} still valid after the sweep"

    # Searches over an empty region miss everywhere
    for region in (ROUTE, ACL):
        await bench.configure(region)
    bench.make_pool(1024)
    await bench.env.lookups.load_pool(bench.pool)
    batch, _ = await full_rate_batch(bench, 2000)
    assert all(not res.hit for _, res in batch.pairs())

    bench = LookupBench(dut, latency=5, seed=82)
    status, codes, stale = await sweep_with_faults(bench, failing_passes=4)
    bench.log.info("four failing passes: STATUS 0x%x, faults %s, valid slots left %s", status, codes, stale)
    assert status & 0x1 and status & 0x10, f"STATUS 0x{status:x}"
    assert FaultCode.INIT_SWEEP_ERROR in codes
    assert stale == [777], f"valid slots {stale[:8]} after the sweep"
    bench.env.assert_no_check_errors()


@cocotb.test()
async def test_stale_responses_after_reset(dut):
    """Responses still in the device after a one-cycle reset are discarded, not counted."""
    bench = LookupBench(dut, latency=12, seed=83)
    await small_table(bench)
    env = bench.env
    await env.lookups.start()
    await ClockCycles(dut.clk, 200)
    await env.reset(cycles=1, keep_logs=True)
    await env.start()
    counters = await env.read_counters()
    records = await bench.fault_records()
    status = await env.csr_read(Csr.STATUS)
    await env.lookups.stop()
    bench.log.info("after reset: EXTRA_RSP %d, MISSING_RSP %d, WRONG_TAG %d, faults %s, STATUS 0x%x",
                   counters[Counter.EXTRA_RSP], counters[Counter.MISSING_RSP], counters[Counter.WRONG_TAG],
                   [str(r) for r in records], status)
    assert counters[Counter.EXTRA_RSP] == counters[Counter.MISSING_RSP] == counters[Counter.WRONG_TAG] == 0
    assert not records and not status & 0x10
    env.assert_no_check_errors()
