# Trie node free list brought round by route inserts and deletes

import random

import cocotb

from atc_defs import NODE_COUNT, SLOT_COUNT, Descriptor, Opcode, Reason
from atc_ordering import OrderingChecker
from command_bench import CommandBench, RegionSpec, chain_rule
from env import RamAccess
from env.records import PoolEntry

# Both route regions together hold every slot, so a full table has a trie node
# for each of 4,096 prefixes and one where each pair of them parts
V4 = RegionSpec(0, base=0, size=3072, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
V6 = RegionSpec(1, base=3072, size=1024, key_width=128, default_action=0xD0000001,
                fail_action=0xF0000001)
REGIONS = (V4, V6)
LENGTHS = {V4.region: 24, V6.region: 64}

SEED = 611
BATCH_SIZE = 128
POOL_RULES = 160
TURNOVER = 64
LIVE_AFTER = 24
CHURN_BATCHES = 2

# Search rate while the table fills and turns over
FILL_RATE = 0.1


def disjoint_rules(rng, spec, handles, count, taken=()):
    """Distinct prefixes of one length, none inside another, so each insert
    takes a leaf and a branch node."""
    width = spec.key_width
    length = LENGTHS[spec.region]
    seen = {bits for _, bits in taken}
    rules = []
    while len(rules) < count:
        prefix = rng.getrandbits(length)
        if prefix in seen:
            continue
        seen.add(prefix)
        address = (prefix << (width - length)) | rng.getrandbits(width - length)
        handle = handles[len(rules)]
        rules.append(chain_rule(spec.region, handle, address, length, width, 0x60000000 + handle))
    return rules


def trie_nodes(prefixes):
    """Nodes of a path-compressed binary trie over (length, bits) prefixes,
    the root left out: every prefix, and every point where two prefixes part."""
    ordered = sorted(prefixes, key=lambda item: (item[1] << (160 - item[0]), item[0]))
    nodes = set(ordered)
    for (length_a, bits_a), (length_b, bits_b) in zip(ordered, ordered[1:]):
        shorter = min(length_a, length_b)
        top_a = bits_a >> (length_a - shorter)
        top_b = bits_b >> (length_b - shorter)
        if top_a != top_b:
            common = shorter - (top_a ^ top_b).bit_length()
            nodes.add((common, bits_a >> (length_a - common)))
    nodes.discard((0, 0))
    return len(nodes)


class Wrap:
    """Live prefixes of each region and the trie nodes their inserts took."""

    def __init__(self, bench):
        self.bench = bench
        self.inserts = 0
        self.deletes = 0
        self.allocated = 0
        self.peak = 0
        self.trie_full = 0
        self.batches = 0
        self.touched = set()
        self.previous = None

    def live(self, region):
        return sorted(h for h, r in self.bench.model.handle_region.items() if r == region)

    def prefix(self, rule):
        """(length, bits) of a rule or INSERT descriptor of a route region."""
        width = self.bench.model.regions[rule.table].key_width
        length = bin(rule.mask).count("1")
        return length, rule.key >> (width - length)

    async def note_trie_rows(self):
        """Trie RAM rows written since the last look, through the backdoor."""
        rows = await self.bench.env.rams.dump(RamAccess.TRIE)
        if self.previous is not None:
            self.touched |= {row for row, (old, new) in enumerate(zip(self.previous, rows)) if old != new}
        self.previous = rows


async def run_batch(wrap, descriptors, pool, label, allowed=(Reason.OK,), rate=FILL_RATE):
    """One batch with searches, checked against the model, and the nodes its
    inserts took under a path-compressed trie."""
    bench = wrap.bench
    held = {spec.region: {h: wrap.prefix(bench.model.rule_by_handle(h)) for h in wrap.live(spec.region)}
            for spec in REGIONS}
    nodes = {region: trie_nodes(set(prefixes.values())) for region, prefixes in held.items()}
    completions = await bench.run(descriptors, pool=pool, rate=rate)
    bad = [str(cpl) for cpl in completions if cpl.reason not in allowed]
    bench.expect(not bad, f"{label}: completions {bad[:4]}, expected {[r.name for r in allowed]}")
    wrap.trie_full += sum(1 for cpl in completions if cpl.reason == Reason.TRIE_FULL)
    done = [desc for desc, cpl in zip(descriptors, completions)
            if cpl.reason == Reason.OK and desc.opcode in (Opcode.INSERT, Opcode.DELETE)]
    inserts = [desc for desc in done if desc.opcode == Opcode.INSERT]
    wrap.inserts += len(inserts)
    wrap.deletes += len(done) - len(inserts)
    mixed = len(inserts) not in (0, len(done))
    for desc in done:
        prefixes = held[desc.table]
        if desc.opcode == Opcode.INSERT:
            prefixes[desc.handle] = wrap.prefix(desc)
        else:
            del prefixes[desc.handle]
        if mixed:
            after = trie_nodes(set(prefixes.values()))
            if desc.opcode == Opcode.INSERT:
                wrap.allocated += max(after - nodes[desc.table], 1)
            nodes[desc.table] = after
    if not mixed:
        # Inserts alone take the growth of each trie, and deletes take none
        for region, prefixes in held.items():
            after = trie_nodes(set(prefixes.values()))
            wrap.allocated += max(after - nodes[region], 0)
            nodes[region] = after
    wrap.peak = max(wrap.peak, sum(nodes.values()))
    wrap.batches += 1
    if wrap.batches % 8 == 0:
        bench.model.forget_history()
        bench.checker = OrderingChecker(bench.model)
    return completions


async def check_state(wrap, label):
    bench = wrap.bench
    await wrap.note_trie_rows()
    await bench.check_device()
    await bench.check_usage([spec.region for spec in REGIONS])
    bench.log.info("%s: %d route inserts, %d deletes, %d nodes taken, %d at most in use, %d trie "
                   "rows written so far, cycle %d", label, wrap.inserts, wrap.deletes, wrap.allocated,
                   wrap.peak, len(wrap.touched), bench.env.cycle)


@cocotb.test()
async def test_trie_free_list_wrap(dut):
    """An IPv4 route region of 3,072 slots and an IPv6 one of 1,024 are filled
    with prefixes none of which holds another, each taking a leaf and a branch
    node, until every slot is used or an insert completes TRIE_FULL, which the
    model allows only within four nodes of the 8,192. So every node is in use
    at once, whatever order the free list hands them out in. Then 64 IPv4
    rules are replaced, each DELETE followed by an INSERT that takes the nodes
    it freed, so more nodes than the node RAM holds have been taken. Both
    regions are flushed, which rebuilds the free list, and new rules come and
    go. L = 2, searches on a tenth of the cycles (half in the last batches),
    every completion and search checked against the model, the device and
    USED at each stage, and every live rule read back at the end."""
    bench = CommandBench(dut, "test_trie_free_list_wrap", latency=2, seed=SEED, budget=80_000_000)
    rng = random.Random(SEED)
    wrap = Wrap(bench)
    fill = {V4.region: disjoint_rules(rng, V4, list(range(0, 3072)), V4.size),
            V6.region: disjoint_rules(rng, V6, list(range(3072, 4096)), V6.size)}
    pool = []
    for spec in REGIONS:
        pool += [rule.entry() for rule in rng.sample(fill[spec.region], POOL_RULES)]
        pool += [PoolEntry(rng.getrandbits(spec.key_width), spec.region) for _ in range(8)]
    await bench.bring_up(list(REGIONS), pool=pool, cmd_log2=8, cpl_log2=8)
    await wrap.note_trie_rows()

    # Fill both regions, interleaved, to the last slot or the last trie nodes
    order = fill[V4.region] + fill[V6.region]
    rng.shuffle(order)
    for first in range(0, len(order), BATCH_SIZE):
        descriptors = [rule.insert() for rule in order[first:first + BATCH_SIZE]]
        await run_batch(wrap, descriptors, pool, f"fill {first}", allowed=(Reason.OK, Reason.TRIE_FULL))
        if first % (BATCH_SIZE * 16) == 0:
            await check_state(wrap, f"fill, {first + len(descriptors)} inserts offered")
        if bench.errors:
            break
    await check_state(wrap, "table full")
    held = len(bench.model.handle_region)
    bench.log.info("full table: %d of %d slots used, %d inserts refused TRIE_FULL", held, SLOT_COUNT,
                   wrap.trie_full)
    bench.expect(held >= SLOT_COUNT - 4,
                 f"only {held} routes held when the fill ended, {wrap.trie_full} refused TRIE_FULL")

    # Turn over IPv4 prefixes at the node limit: each DELETE frees the nodes
    # that the INSERT after it takes
    spare = [h for h in range(4096) if h not in bench.model.handle_region]
    victims = rng.sample(wrap.live(V4.region), TURNOVER)
    spare += victims
    held_prefixes = [wrap.prefix(bench.model.rule_by_handle(h)) for h in wrap.live(V4.region)]
    fresh = disjoint_rules(rng, V4, spare[:TURNOVER], TURNOVER, taken=held_prefixes)
    for first in range(0, TURNOVER, BATCH_SIZE // 2):
        descriptors = []
        for victim, rule in zip(victims[first:first + BATCH_SIZE // 2], fresh[first:first + BATCH_SIZE // 2]):
            descriptors += [Descriptor.delete(V4.region, victim), rule.insert()]
        await run_batch(wrap, descriptors, pool, f"turnover {first}", allowed=(Reason.OK, Reason.TRIE_FULL))
        if bench.errors:
            break
    await check_state(wrap, "after the turnover")

    # Flush both regions, which rebuilds the free list, then a few rules come and go
    await run_batch(wrap, [Descriptor.flush(V4.region), Descriptor.flush(V6.region)], pool, "flush of both regions")
    await check_state(wrap, "after the flushes")
    spare = [h for h in range(4096)]
    rng.shuffle(spare)
    churn = {V4.region: disjoint_rules(rng, V4, spare[:64], 64),
             V6.region: disjoint_rules(rng, V6, spare[64:128], 64)}
    pool = pool + [rule.entry() for group in churn.values() for rule in group]
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    bench.checker = OrderingChecker(bench.model)
    for number in range(CHURN_BATCHES):
        live = {spec.region: set(wrap.live(spec.region)) for spec in REGIONS}
        descriptors = []
        for _ in range(BATCH_SIZE // 2):
            spec = rng.choice(REGIONS)
            mine = live[spec.region]
            idle = [rule for rule in churn[spec.region] if rule.handle not in mine]
            if idle and (len(mine) < LIVE_AFTER or rng.random() < 0.5):
                rule = rng.choice(idle)
                mine.add(rule.handle)
                descriptors.append(rule.insert(action=rng.getrandbits(32)))
            elif mine:
                handle = rng.choice(sorted(mine))
                mine.discard(handle)
                descriptors.append(Descriptor.delete(spec.region, handle))
        await run_batch(wrap, descriptors, pool, f"churn {number}", rate=0.5)

    # Contents at the end, by READ of every handle and on the device
    await bench.read_all(label="READ of every live rule")
    await check_state(wrap, "end")
    bench.log.info("%d route inserts, %d deletes, %d nodes taken of %d, %d at most in use, %d trie "
                   "rows written", wrap.inserts, wrap.deletes, wrap.allocated, NODE_COUNT, wrap.peak,
                   len(wrap.touched))
    bench.expect(wrap.allocated > NODE_COUNT,
                 f"only {wrap.allocated} trie nodes taken, wanted over {NODE_COUNT}")
    bench.expect(wrap.peak >= NODE_COUNT - 16,
                 f"at most {wrap.peak} trie nodes in use at once, wanted {NODE_COUNT - 16} or more")
    bench.finish()
