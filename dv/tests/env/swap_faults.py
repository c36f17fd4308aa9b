# Bench for the table swap fault and wide tests

from dataclasses import dataclass

from cocotb.triggers import ClockCycles

from atc_defs import (
    DESC_BYTES,
    KEY_MASK,
    TABLE_MAP_IDENTITY,
    Csr,
    Descriptor,
    Reason,
    RegionCsr,
    Status,
    pack_table_map,
    prefix_key_mask,
    region_csr,
    swap_entries,
)
from atc_pairing import WIDE, BeatPairer
from command_bench import RegionSpec, RuleSpec
from env.fault_bench import FaultBench
from env.records import FaultCode, PoolEntry, TcamOp, wide_beats

# Regions: a live and a spare region of each type, a small route region and
# region 7 left disabled
LIVE_ROUTE = RegionSpec(0, base=0, size=256, key_width=32, default_action=0xD0000000,
                        fail_action=0xF0000000)
LIVE_ACL = RegionSpec(1, base=256, size=128, key_width=104, acl=True, default_action=0xD0000001,
                      fail_action=0xF0000001)
LIVE_WIDE = RegionSpec(2, base=512, size=128, key_width=280, acl=True, wide=True,
                       default_action=0xD0000002, fail_action=0xF0000002)
SMALL_ROUTE = RegionSpec(3, base=640, size=64, key_width=32, default_action=0xD0000003,
                         fail_action=0xF0000003)
SPARE_WIDE = RegionSpec(4, base=768, size=128, key_width=280, acl=True, wide=True,
                        default_action=0xD0000004, fail_action=0xF0000004)
SPARE_ACL = RegionSpec(5, base=896, size=128, key_width=104, acl=True, default_action=0xD0000005,
                       fail_action=0xF0000005)
SPARE_ROUTE = RegionSpec(6, base=1024, size=256, key_width=32, default_action=0xD0000006,
                         fail_action=0xF0000006)
OFF_REGION = 7

NARROW_REGIONS = (LIVE_ROUTE, LIVE_ACL, SMALL_ROUTE, SPARE_ACL, SPARE_ROUTE)
WIDE_REGIONS = (LIVE_WIDE, SPARE_WIDE)
GLOBAL_FAIL = 0xEEEE0000
WIDE_FULL = (1 << 280) - 1

# REGION_STATUS bits that the model tracks
REGION_FLAG_BITS = 0xF


def map_text(entries):
    return f"0x{pack_table_map(entries):06x}"


# ----------------------------------------------------------------------------
# Rule sets


def route_version(rng, region, first_handle, action_base, prefixes):
    """One version of a route table: a rule per (prefix, length), with its probe."""
    rules = []
    for number, (prefix, length) in enumerate(prefixes):
        key, mask = prefix_key_mask(32, prefix, length)
        rule = RuleSpec(region, first_handle + number, key, mask, action_base | number, 0, length)
        rule.probe_key = key | (rng.getrandbits(32) & ~mask & 0xFFFFFFFF)
        rules.append(rule)
    return rules


def random_prefixes(rng, count):
    """Prefixes of /12 to /28 with distinct first bytes, so none nests."""
    firsts = rng.sample(range(1, 224), count)
    prefixes = []
    for first in firsts:
        length = rng.randint(12, 28)
        prefixes.append(((first << (length - 8)) | rng.getrandbits(length - 8), length))
    return prefixes


def acl_version(rng, region, first_handle, action_base, fields):
    """One version of an ACL table: a rule per (key, mask) at priority = its number."""
    rules = []
    for number, (key, mask) in enumerate(fields):
        rule = RuleSpec(region, first_handle + number, key & mask, mask, action_base | number, number)
        rule.probe_key = (key & mask) | (rng.getrandbits(104) & ~mask & ((1 << 104) - 1))
        rules.append(rule)
    return rules


def random_acl_fields(rng, count):
    fields = []
    for number in range(count):
        mask = (0xFF << 96) | (0xFFFF << rng.choice((0, 16, 32, 48)))
        key = (((number + 1) & 0xFF) << 96) | rng.getrandbits(96)
        fields.append((key, mask))
    return fields


@dataclass
class WideRule:
    region: int
    handle: int
    key: int
    mask: int
    action: int
    priority: int
    probe: int = 0

    def insert(self, handle=None, action=None):
        return Descriptor.wide_insert(self.region, self.handle if handle is None else handle, self.key,
                                      self.mask, self.action if action is None else action,
                                      self.priority)

    def delete(self):
        return Descriptor.delete(self.region, self.handle)


def wide_version(rng, region, first_handle, action_base, fields):
    """One version of a wide ACL table over the same (key, mask, probe) fields."""
    return [WideRule(region, first_handle + number, key, mask, action_base | number, number, probe)
            for number, (key, mask, probe) in enumerate(fields)]


def random_wide_fields(rng, count):
    """Keys that differ in bits 279:272 and bits 7:0, so every rule has its
    own head and tail, with a probe inside each."""
    fields = []
    for number in range(count):
        mask = (0xFF << 272) | (0xFFFF << 200) | (0xFFFF << 40) | 0xFF
        key = (((number + 1) & 0xFF) << 272) | (rng.getrandbits(280) & ~(0xFF << 272)) & ~0xFF
        key = (key | (number + 1)) & mask
        probe = key | (rng.getrandbits(280) & ~mask & WIDE_FULL)
        fields.append((key, mask, probe))
    return fields


def narrow_pool(table, rules, rng, misses=4, width=32):
    entries = [PoolEntry(rule.probe_key, table) for rule in rules]
    entries += [PoolEntry(rng.getrandbits(width) & KEY_MASK, table) for _ in range(misses)]
    return entries


def wide_pool(table, probes, gaps):
    """The two beats of a wide request per (probe, gap)."""
    return [entry for probe, gap in zip(probes, gaps) for entry in wide_beats(probe, table, gap=gap)]


def insert_entries(rules, handle_offset=0):
    """Ring entries that insert every rule, narrow or wide."""
    entries = []
    for rule in rules:
        handle = rule.handle + handle_offset
        if isinstance(rule, WideRule):
            entries += rule.insert(handle=handle)
        else:
            entries.append(rule.insert(handle=handle))
    return entries


# ----------------------------------------------------------------------------
# Bench


class SwapBench(FaultBench):
    """Fault bench whose every lookup batch is paired and checked through the
    model's table map at each request's issue cycle."""

    def __init__(self, dut, name, **kwargs):
        super().__init__(dut, name, **kwargs)
        self.pairer = BeatPairer(lambda cycle, table: self.model.config_at(cycle, table))
        self.swaps = {}

    def new_pairer(self):
        self.pairer = BeatPairer(lambda cycle, table: self.model.config_at(cycle, table))

    async def bring_up_all(self, pool_keys, regions=NARROW_REGIONS + WIDE_REGIONS):
        """Reset, start, configure the regions and the rings; pool_keys are the
        (table, key) pairs the searches use (280-bit keys for wide tables)."""
        await self.bring_up(list(regions), pool=(), global_fail_action=GLOBAL_FAIL)
        self.model.set_key_pool(pool_keys)
        await self.enable_interrupts()

    def use_pool(self, entries, wide_keys=()):
        """Tell the model the (table, key) pairs of a pool, the keys of its
        narrow beats and the given wide keys."""
        keys = [(entry.table, entry.key) for entry in entries if not entry.more and not entry.follow]
        keys += list(wide_keys)
        self.model.set_key_pool(keys)

    # SWAP

    def swap_desc(self, pairs=(), commit=(), new_map=None, expected=None):
        """A SWAP that exchanges the tables of each pair (or loads new_map),
        built from the model's current map unless expected is given."""
        current = self.model.table_map
        if new_map is None:
            new_map = swap_entries(current, pairs)
        return Descriptor.swap(new_map, commit, current if expected is None else expected)

    def expect_reason(self, label, completion, reason):
        """The case reached the outcome it was built for (the model has
        already checked the completion against its own reason)."""
        self.expect(completion.reason == reason,
                    f"{label}: completion {completion}, the case was built for {Reason(reason).name}")

    async def check_state(self, label, regions=range(8)):
        """TABLE_MAP and REGION_STATUS bits 3:0 of every region against the model."""
        value = await self.env.csr_read(Csr.TABLE_MAP)
        want = self.model.table_map_word()
        self.expect(value == want, f"{label}: TABLE_MAP 0x{value:08x}, expected 0x{want:08x}")
        shown = []
        for region in regions:
            status = await self.env.csr_read(region_csr(region, RegionCsr.STATUS))
            want = self.model.region_status_bits(region)
            shown.append(f"{region}:{status & REGION_FLAG_BITS:x}")
            self.expect(status & REGION_FLAG_BITS == want,
                        f"{label}: region {region} REGION_STATUS bits 3:0 0x{status & REGION_FLAG_BITS:x}, "
                        f"expected 0x{want:x}")
        self.log.info("%s: TABLE_MAP 0x%06x, flags %s", label, value, " ".join(shown))

    def committed_version(self, since):
        """Index of the first version from `since` on whose map differs from the one before."""
        versions = self.model.versions
        for index in range(max(1, since), len(versions)):
            if versions[index].table_map != versions[index - 1].table_map:
                return index
        return None

    def completion_writes(self):
        """Cycles of the completion entry writes seen on the memory port, in order."""
        env = self.env
        low = env.cpl_base
        high = env.cpl_base + DESC_BYTES * env.cpl_size
        return [cycle for cycle, address in self.write_log
                if low <= address < high and (address - low) % DESC_BYTES == 0]

    def check_swap_drained(self, label, swap_index, swap_write, requests):
        """Every search answered under the map before the swap was issued at
        least L + 6 cycles before the SWAP's completion was written, since the
        completion waits that long after the swap point; returns the issue
        cycles of the last search under the old map and the first under the new."""
        model = self.model
        old_last = None
        new_first = None
        for request, result in requests:
            if result is None:
                continue
            before = model.answer(swap_index - 1, request.table, request.key, request.parity_ok,
                                  framing=request.framing)
            after = model.answer(swap_index, request.table, request.key, request.parity_ok,
                                 framing=request.framing)
            fits_before = any(model.answer_matches(option, result.hit, result.action, result.status,
                                                   result.slot, False) for option in before)
            fits_after = any(model.answer_matches(option, result.hit, result.action, result.status,
                                                  result.slot, False) for option in after)
            if fits_before and not fits_after:
                old_last = max(old_last or request.issue_cycle, request.issue_cycle)
            elif fits_after and not fits_before:
                if new_first is None or request.issue_cycle < new_first:
                    new_first = request.issue_cycle
        if old_last is None or new_first is None:
            self.fail([f"{label}: searches did not show both maps (last under the old map "
                       f"{old_last}, first under the new {new_first})"])
            return old_last, new_first
        latest = old_last + 1 + self.env.latency + 6
        self.expect(swap_write >= latest,
                    f"{label}: SWAP completion written at cycle {swap_write}, but a search issued at "
                    f"{old_last} saw the old map, so the swap point is at {old_last + 1} or later and "
                    f"the completion may not come before {latest}")
        self.log.info("%s: last search under the old map issued at %d, first under the new at %d, "
                      "SWAP completion written at %d", label, old_last, new_first, swap_write)
        return old_last, new_first

    # Lookup traffic kept running over several command batches

    async def run_during(self, descriptors, label, fetch_errors=(), plant=(), device_fault=False,
                         failing_invalidate=False):
        """Commands checked against the model while the searches already
        started keep running; the searches are checked at stop_searches()."""
        if device_fault or failing_invalidate:
            return await self.run_faulty(descriptors, label=label,
                                         device_fault=device_fault or failing_invalidate,
                                         fetch_errors=fetch_errors,
                                         failing_invalidate=failing_invalidate)
        return await self.run(descriptors, label=label, fetch_errors=fetch_errors, plant=plant)

    # Scrub repair

    async def wait_scrub_at(self, slot, distance, limit=600_000):
        """Wait until the scrub's READs are within 64 slots after slot - distance."""
        target = (slot - distance) % 4096
        now = self.env.cycle
        op = await self.wait_op(lambda op: op.op == TcamOp.READ and op.cycle >= now
                                and (op.index - target) % 4096 < 64, limit,
                                what=f"a scrub READ near slot {target}")
        self.take_ops()
        self.log.info("scrub reading slot %d at cycle %d, %d slots before slot %d", op.index, op.cycle,
                      (slot - op.index) % 4096, slot)
        return op

    async def follow_repair(self, slot, limit, record_slack=4_000):
        """Follow a live repair of `slot` through the device op log until its
        SCRUB_REPAIR record is popped; returns (reread, invalidate, rewrite,
        finished) cycles."""
        env = self.env

        def rewrite(op):
            return op.index == slot and op.op == TcamOp.WRITE_MASK_VALID and op.performed

        first = len(self.op_log)
        await self.wait_op(rewrite, limit, what=f"the repair's WRITE_MASK_VALID of slot {slot}")
        start = env.cycle
        record = None
        while record is None:
            for new in await self.pull_records():
                if new.code == FaultCode.SCRUB_REPAIR and new.slot == slot:
                    record = new
            if record is None:
                if env.cycle - start > record_slack:
                    raise AssertionError(f"no SCRUB_REPAIR record for slot {slot} within {record_slack} "
                                         "cycles of its WRITE_MASK_VALID")
                await ClockCycles(self.dut.clk, 8)
        finished = env.cycle
        ops = self.take_ops()
        at_slot = [op for op in ops[first:] if op.index == slot and op.cycle < finished]
        invalidates = [op for op in at_slot if op.op == TcamOp.INVALIDATE]
        reads = [op for op in at_slot if op.op == TcamOp.READ and invalidates
                 and op.cycle < invalidates[0].cycle]
        rewrites = [op for op in at_slot if rewrite(op)]
        if not invalidates or not reads or not rewrites:
            raise AssertionError(f"repair of slot {slot}: ops {[(op.cycle, op.op.name) for op in at_slot]}")
        cycles = (reads[-1].cycle, invalidates[0].cycle, rewrites[-1].cycle, finished)
        self.log.info("live repair of slot %d: reread at %d, INVALIDATE at %d, WRITE_MASK_VALID at %d, "
                      "record popped at %d", slot, *cycles)
        return cycles

    def push_repair(self, region, cycles):
        """The fail-closed override of a live repair of region `region`: set
        after its reread is answered and before its INVALIDATE, cleared after
        its last WRITE_MASK_VALID is answered and before its record popped."""
        reread, invalidate, rewrite, finished = cycles
        latency = self.env.latency
        self.model.set_region_flags(region, start=reread + latency, end=invalidate - 1, fail_closed=True)
        self.model.set_region_flags(region, start=rewrite + latency, end=finished, fail_closed=False)


def fail_closed_answers(requests):
    return sum(1 for _, result in requests if result is not None and result.status == Status.FAIL_CLOSED)


def wide_results(requests, table):
    return [(request, result) for request, result in requests
            if request.kind == WIDE and request.table == table and result is not None]


__all__ = [
    "GLOBAL_FAIL",
    "LIVE_ACL",
    "LIVE_ROUTE",
    "LIVE_WIDE",
    "NARROW_REGIONS",
    "OFF_REGION",
    "SMALL_ROUTE",
    "SPARE_ACL",
    "SPARE_ROUTE",
    "SPARE_WIDE",
    "SwapBench",
    "TABLE_MAP_IDENTITY",
    "WIDE_REGIONS",
    "WideRule",
    "acl_version",
    "fail_closed_answers",
    "insert_entries",
    "map_text",
    "narrow_pool",
    "random_acl_fields",
    "random_prefixes",
    "random_wide_fields",
    "route_version",
    "wide_pool",
    "wide_results",
]


def classify(bench, batch, before, after, tables):
    """Split the batch's searches of `tables` into those only the table version
    `before` explains and those only `after` explains, as lists of cycles."""
    model = bench.model
    old, new = [], []
    for request, result in batch.pairs():
        entry = request.entry
        if entry is None or entry.table not in tables:
            continue
        seen = (result.hit, result.action, result.status)

        def fits(version):
            return any((o.hit, o.action, o.status) == seen
                       for o in model.answer(version, entry.table, entry.key))

        in_old, in_new = fits(before), fits(after)
        if in_old and not in_new:
            old.append((request.cycle, entry.table))
        elif in_new and not in_old:
            new.append((request.cycle, entry.table))
    return sorted(old), sorted(new)
