# Transaction model of the rule table and command path

from collections import namedtuple
from dataclasses import dataclass, replace

from atc_defs import (
    ACTION_MASK,
    EXTENSION_FIELDS,
    KEY_WIDTH_FIELD_MASK,
    REGION_CFG_KEY_WIDTH_SHIFT,
    WIDE_KEY_WIDTH,
    DEVICE_LATENCY_MAX,
    DEVICE_LATENCY_MIN,
    HANDLE_COUNT,
    KEY_MASK,
    KEY_WIDTH,
    NODE_COUNT,
    OPCODE_FIELDS,
    REGION_COUNT,
    RESP_OKAY,
    RESP_SLVERR,
    ROUTE_KEY_MAX,
    SLOT_COUNT,
    STRAY_MAX,
    RepairOutcome,
    Csr,
    Opcode,
    Reason,
    RegionCsr,
    REGION_CSR_BASE,
    REGION_CSR_STRIDE,
    Status,
    CTRL_START,
    CTRL_CMD_ENABLE,
    CTRL_CPL_ENABLE,
    RING_LOG2_MIN,
    RING_LOG2_MAX,
    REGION_STATUS_BATCH_ERROR,
    REGION_STATUS_DEGRADED,
    REGION_STATUS_FAIL_CLOSED,
    REGION_STATUS_FLUSH_ACTIVE,
    REGION_STATUS_USED_SHIFT,
    TABLE_MAP_IDENTITY,
    is_permutation,
    join_wide,
    pack_table_map,
    split_wide,
)
from atc_pairing import BeatPairer, pair_beats  # noqa: F401

# Ring registers that can only be written while their ring is disabled
CMD_RING_SETUP = (Csr.CMD_BASE_LO, Csr.CMD_BASE_HI, Csr.CMD_LOG2_SIZE)
CPL_RING_SETUP = (Csr.CPL_BASE_LO, Csr.CPL_BASE_HI, Csr.CPL_LOG2_SIZE)

# Passes of the start-up sweep, and the slots it follows from pass to pass
SWEEP_PASSES = 4
SWEEP_FOLLOW_MAX = 16

# One acceptable lookup answer; slot is None where the model does not know it
Answer = namedtuple("Answer", "hit action status slot")

# One placement the specification allows for an INSERT: the new rule's slot
# and the moves before it, as (source, target) pairs in execution order
Plan = namedtuple("Plan", "slot moves direction")


@dataclass
class InsertRecord:
    """Moves of one completed INSERT against its chain (route) or band count (ACL)."""

    handle: int
    table: int
    acl: bool
    moves: int
    chain: int
    direction: str


class ModelError(Exception):
    pass


def reason_name(code):
    try:
        return Reason(code).name
    except ValueError:
        return f"0x{code:02x}"


@dataclass(frozen=True)
class RegionConfig:
    enable: bool = False
    acl: bool = False
    wide: bool = False
    key_width: int = 0
    base: int = 0
    size: int = 0
    default_action: int = 0
    fail_action: int = 0
    degraded: bool = False
    fail_closed: bool = False
    flush_active: bool = False

    def holds_slot(self, slot):
        return self.base <= slot < self.base + self.size

    @property
    def acl_wide(self):
        return self.acl and self.wide

    @property
    def unit(self):
        """Slots a rule takes: two in a wide ACL region, else one."""
        return 2 if self.acl and self.wide else 1


@dataclass(frozen=True)
class WideCommand:
    """A wide INSERT or READ with its EXTENSION, as one command of 280-bit
    key and mask."""

    opcode: int
    table: int
    handle: int
    priority: int
    action: int
    key: int
    mask: int

    @classmethod
    def join(cls, command, extension):
        return cls(command.opcode, command.table, command.handle, command.priority,
                   command.action, join_wide(command.key, extension.key),
                   join_wide(command.mask, extension.mask))

    def __str__(self):
        name = Opcode(self.opcode).name
        text = f"wide {name} table {self.table} handle {self.handle}"
        if self.opcode == Opcode.INSERT:
            text += (f" prio {self.priority} key 0x{self.key:x} mask 0x{self.mask:x}"
                     f" action 0x{self.action:08x}")
        return text


@dataclass(frozen=True)
class RingEntry:
    """One ring entry as step() saw it, kept while its command waits for the
    next entry."""

    desc: object
    cpl: object
    index: int
    start: float
    end: float
    fetch_error: bool


@dataclass(frozen=True)
class Rule:
    handle: int
    table: int
    key: int
    mask: int
    action: int
    priority: int
    slot: int
    length: int = -1

    def matches(self, key):
        return ((key ^ self.key) & self.mask) == 0


@dataclass(frozen=True)
class TableVersion:
    """The whole searchable state after a number of changes."""

    index: int
    regions: tuple
    global_fail_action: int
    rules: tuple
    start: float = float("-inf")
    end: float = float("-inf")
    label: str = "initial"
    table_map: tuple = TABLE_MAP_IDENTITY
    # Kept slots whose device entry may match a search, as (slot, words):
    # words is (data, mask) for an entry known to be valid, or None for one
    # whose contents are not known
    kept: tuple = ()

    def region_of(self, table):
        """Region that lookup table `table` searches under this version."""
        return self.table_map[table]

    def table_of(self, region):
        """Lookup table that reaches `region` under this version."""
        return self.table_map.index(region)


def route_prefix_length(mask, key_width):
    """Prefix length of a top-aligned contiguous mask, or None."""
    field_mask = (1 << key_width) - 1
    inverted = ~mask & field_mask
    if inverted & (inverted + 1):
        return None
    return key_width - inverted.bit_length()


def is_ancestor(outer, inner):
    """True when route rule outer is a strict prefix of route rule inner."""
    return outer.length < inner.length and (inner.key & outer.mask) == outer.key


class AtcModel:
    """Reference model: regions, rules by handle, lookups and commands."""

    def __init__(self, check_slots=True):
        self.regions = [RegionConfig() for _ in range(REGION_COUNT)]
        self.global_fail_action = 0
        self.rules = [dict() for _ in range(REGION_COUNT)]
        self.handle_region = {}
        self.started = False
        self.ctrl = 0
        self.device_latency = DEVICE_LATENCY_MAX
        self.check_slots = check_slots
        self.key_pool = []
        self.pool_by_table = [[] for _ in range(REGION_COUNT)]
        self.versions = [self._snapshot(float("-inf"), float("-inf"), "initial")]
        self.answers = [self._all_answers(self.versions[0])]
        self.commands = 0
        # Used slots of each region that hold no rule: a stranded copy (a move
        # whose source INVALIDATE failed), or a slot whose INVALIDATE failed
        # every retry in a flush or a repair
        self.stuck = [set() for _ in range(REGION_COUNT)]
        # Held slots that no enabled region holds, in the order held
        self.stray = []
        # Device words of kept slots that the device holds valid (see
        # set_kept_word), kept slots past the eighth stray slot, which count in
        # no region, whether region enables are refused for them, and whether
        # the start-up sweep is running
        self.kept_words = {}
        self.unlisted = set()
        self.enable_refused = False
        self.sweep_running = False
        self.inserts = []
        self.last_moves = ()
        self.failed_move = None
        self.moves_done = 0
        # Second slot at which a version may answer a rule that moved, by
        # (version, table), for keys outside the answer cache
        self.slot_aliases = {}
        # Free trie nodes, as (fewest, most), while the free list is set aside
        # after an uncorrectable free-list word; None while the list is whole
        self.trie_aside = None
        # A wide INSERT or READ waiting for the next ring entry, and whether
        # the last entry's fetch failed
        self.held = None
        self.last_fetch_error = False
        # Rules whose wide DELETE failed at the tail after a clean head
        # INVALIDATE: they no longer match, but the block keeps their record
        # (READ returns them, the handle stays taken) until FLUSH_REGION
        self.unmatched = {}
        # Head slot of the pair move whose source tail INVALIDATE failed four
        # times after a clean head, for the next failed wide INSERT
        self.stuck_tail = None
        # Slots that an INSERT's failed WRITE_MASK_VALID may have left valid
        # with a rule that no table holds (see unsettled_write)
        self.unsettled = []
        # Table map and per-region batch-error flags (a new model is the state
        # after reset: the identity map and every flag clear)
        self.table_map = TABLE_MAP_IDENTITY
        self.batch_error = [False] * REGION_COUNT
        self.swaps_committed = 0

    # Snapshots and answer cache

    def _snapshot(self, start, end, label):
        index = len(self.versions) if hasattr(self, "versions") else 0
        return TableVersion(
            index=index,
            regions=tuple(self.regions),
            global_fail_action=self.global_fail_action,
            rules=tuple(self.rules),
            start=start,
            end=end,
            label=label,
            table_map=self.table_map if hasattr(self, "table_map") else TABLE_MAP_IDENTITY,
            kept=self._kept_snapshot() if hasattr(self, "kept_words") else (),
        )

    def set_key_pool(self, keys):
        """Keys (table, key) whose answers are kept for every table version."""
        self.key_pool = list(dict.fromkeys(keys))
        self.pool_by_table = [[] for _ in range(REGION_COUNT)]
        for table, key in self.key_pool:
            self.pool_by_table[table].append(key)
        self.answers = [self._all_answers(version) for version in self.versions]

    def _all_answers(self, version):
        return {(table, key): self.normal_answer(version, table, key) for table, key in self.key_pool}

    def _push_version(self, start, end, label, table=None, changed_rules=()):
        version = self._snapshot(start, end, label)
        answers = dict(self.answers[-1])
        if table is None:
            answers = self._all_answers(version)
        else:
            # Commands name regions; the pool is kept by the lookup table that
            # reaches the region now
            lookup_table = version.table_of(table)
            keys = self.pool_by_table[lookup_table]
            if changed_rules:
                keys = [k for k in keys if any(r.matches(k) for r in changed_rules)]
            for key in keys:
                answers[(lookup_table, key)] = self.normal_answer(version, lookup_table, key)
        self.versions.append(version)
        self.answers.append(answers)
        return version

    @property
    def current(self):
        return self.versions[-1]

    # Lookup expectations

    @staticmethod
    def match_answers(version, table, key):
        """Hit or miss answers from the rules alone (config rules not applied).
        table is the lookup table, which searches its region under the version's map."""
        region = version.region_of(table)
        cfg = version.regions[region]
        matches = [rule for rule in version.rules[region].values() if rule.matches(key)]
        if not matches:
            return frozenset({Answer(0, cfg.default_action, Status.OK, 0)})
        if cfg.acl:
            best = min(rule.priority for rule in matches)
            chosen = [rule for rule in matches if rule.priority == best]
        else:
            best = max(rule.length for rule in matches)
            chosen = [rule for rule in matches if rule.length == best]
        return frozenset(Answer(1, rule.action, Status.OK, rule.slot) for rule in chosen)

    def normal_answer(self, version, table, key):
        return self.lookup_options(version, table, key)

    @staticmethod
    def framing_answer(version, table):
        """The one answer of a FRAMING result: the fail action of its table when
        that table's region is enabled, else the global fail action."""
        cfg = version.regions[version.region_of(table)]
        action = cfg.fail_action if cfg.enable else version.global_fail_action
        return Answer(0, action, Status.FRAMING, 0)

    def lookup_options(
        self, version, table, key, parity_ok=True, device_error=False, ecc=False, framing=False
    ):
        """Every acceptable answer of one search under one table version.

        A request on an enabled wide ACL region is a wide pair (a narrow beat
        on such a table is a FRAMING result), and key is its 280-bit key. A
        good pair's status follows the same order as a narrow search's.
        """
        if framing:
            return frozenset({self.framing_answer(version, table)})
        cfg = version.regions[version.region_of(table)]
        if not cfg.enable:
            return frozenset({Answer(0, version.global_fail_action, Status.NO_TABLE, 0)})
        if not parity_ok:
            return frozenset({Answer(0, cfg.fail_action, Status.KEY_PARITY, 0)})
        if cfg.fail_closed:
            return frozenset({Answer(0, cfg.fail_action, Status.FAIL_CLOSED, 0)})
        if device_error:
            return frozenset({Answer(0, cfg.fail_action, Status.DEVICE_ERROR, 0)})
        if cfg.flush_active:
            return frozenset({Answer(0, cfg.default_action, Status.OK, 0)})
        options = self.match_answers(version, table, key)
        if ecc:
            options = frozenset(
                Answer(0, cfg.fail_action, Status.ECC, 0) if option.hit else option
                for option in options
            )
        return options

    def answer(self, version_index, table, key, parity_ok=True, device_error=False, ecc=False,
               framing=False, cycle=None):
        """Acceptable answers of a search under one table version. cycle, the
        search's issue cycle, also admits the fail-closed answer of an
        unsettled write (see unsettled_answers)."""
        if framing:
            return frozenset({self.framing_answer(self.versions[version_index], table)})
        version = self.versions[version_index]
        if parity_ok and not device_error and not ecc:
            cached = self.answers[version_index].get((table, key))
            if cached is not None:
                options = self.kept_answers(version, table, key, cached)
                return self.unsettled_answers(version, cycle, table, key, options)
        options = self.lookup_options(version, table, key, parity_ok, device_error, ecc)
        aliases = self.slot_aliases.get((version_index, version.region_of(table)))
        if aliases:
            options = options | {option._replace(slot=aliases[option.slot])
                                 for option in options
                                 if option.hit and option.slot in aliases}
        options = self.kept_answers(version, table, key, options)
        return self.unsettled_answers(version, cycle, table, key, options)

    def unsettled_write(self, region, slot, key, mask, start=None, end=None):
        """An INSERT's WRITE_MASK_VALID at slot failed, so the device may hold
        the new rule (key, mask) there though no table does. A search that
        hits the slot answers FAIL_CLOSED with the fail action until the
        read-back shows the insert took effect, or the slot is written or
        invalidated again. start and end bound, in search issue cycles, where
        the device may hold the rule there: from the write's bus cycle to the
        cycle before the clean INVALIDATE that rolls it back, or to the end of
        the command when nothing rolls it back. In a wide region slot is the
        head slot and key and mask have 280 bits."""
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        self.unsettled.append((region, slot, key, mask, start, end))

    def unsettled_answers(self, version, cycle, table, key, options):
        """Add the fail-closed answer to the answers of a search that may hit
        an unsettled slot (unsettled_write): one issued inside the slot's
        window, in its region, with a key that the failing rule matches, and
        whose table answer does not hit below the slot (the device returns the
        lowest matching slot, and a table that holds the rule holds it at the
        slot). Every other search keeps its table answers.
        Rows that come before this one are left as they are."""
        if not self.unsettled or cycle is None or key is None:
            return options
        open_region = self._open_region(version, table, options)
        if open_region is None:
            return options
        region, cfg = open_region
        for unsettled_region, slot, rule_key, rule_mask, start, end in self.unsettled:
            if unsettled_region != region or not start <= cycle <= end:
                continue
            if (key ^ rule_key) & rule_mask:
                continue
            if any(not option.hit or option.slot is None or option.slot >= slot
                   for option in options):
                return frozenset(options | {Answer(0, cfg.fail_action, Status.FAIL_CLOSED, 0)})
        return options

    @staticmethod
    def _open_region(version, table, options):
        """The region and settings of a search answered by the device in an
        enabled region that is neither fail-closed nor flushing, or None when
        an earlier result row already decides it."""
        region = version.region_of(table)
        cfg = version.regions[region]
        if not cfg.enable or cfg.fail_closed or cfg.flush_active:
            return None
        if any(option.status != Status.OK for option in options):
            return None
        return region, cfg

    def kept_answers(self, version, table, key, options):
        """Apply the result row of a hit at a kept slot or outside the region's
        slot range to the answers of a device search.

        The device returns the lowest valid matching slot, so a kept slot whose
        entry matches the search word and lies below every slot at which the
        rule answers (or the search misses) makes the search fail closed. A
        kept slot above the highest of those slots changes nothing. Where the
        model cannot know which the device meets first, both the normal answer
        and the fail-closed answer are accepted: a kept slot between the two
        copies of a rule under a move, one among rules of equal priority, and a
        kept slot whose device contents are not known (set_kept_unknown). A
        kept slot with no words registered is taken as invalid in the device.
        Rows that come before this one (no table, key parity, the region's
        fail-closed bit, a device error, the flush override) are left as they
        are.
        """
        if not version.kept or key is None:
            return options
        open_region = self._open_region(version, table, options)
        if open_region is None:
            return options
        region, cfg = open_region
        known, unknown = self._kept_match(version, cfg, region, key)
        if known is None and unknown is None:
            return options
        closed = Answer(0, cfg.fail_action, Status.FAIL_CLOSED, 0)
        slots = [option.slot for option in options if option.hit and option.slot is not None]
        if not slots:
            return frozenset({closed}) if known is not None else frozenset(options | {closed})
        if known is not None and known < min(slots):
            return frozenset({closed})
        nearest = min(slot for slot in (known, unknown) if slot is not None)
        if nearest < max(slots):
            return frozenset(options | {closed})
        return options

    @staticmethod
    def _kept_match(version, cfg, region, key):
        """(lowest kept slot whose entry matches, lowest kept slot that may
        match) for a search of region with key; a wide region compares aligned
        pairs whose two slots are both kept."""
        words = dict(version.kept)
        known = None
        unknown = None
        if cfg.acl_wide:
            head_word = (region << KEY_WIDTH) | ((key >> KEY_WIDTH) & KEY_MASK)
            tail_word = (1 << (KEY_WIDTH + 3)) | (region << KEY_WIDTH) | (key & KEY_MASK)
            for slot in sorted(words):
                if slot % 2 or slot + 1 not in words:
                    continue
                head, tail = words[slot], words[slot + 1]
                halves = [(head, head_word), (tail, tail_word)]
                if any(item is not None and ((word ^ item[0]) & item[1]) for item, word in halves):
                    continue
                if head is None or tail is None:
                    unknown = slot if unknown is None else unknown
                elif known is None:
                    known = slot
            return known, unknown
        word = (region << KEY_WIDTH) | (key & KEY_MASK)
        for slot in sorted(words):
            item = words[slot]
            if item is None:
                unknown = slot if unknown is None else unknown
            elif not (word ^ item[0]) & item[1] and known is None:
                known = slot
        return known, unknown

    def expect_lookup(self, table, key, parity_ok=True, device_error=False, ecc=False,
                      framing=False):
        """Acceptable answers under the current table. key is 280 bits for a
        wide ACL region; framing asks for the answer of a FRAMING result."""
        return self.answer(len(self.versions) - 1, table, key, parity_ok, device_error, ecc,
                           framing)

    def expect_request(self, request, device_error=False, ecc=False):
        """Acceptable answers of a request from pair_beats under the current table."""
        return self.expect_lookup(request.table, request.key, request.parity_ok, device_error,
                                  ecc, request.framing)

    def config_at(self, cycle, table):
        """Region configuration in force for a search issued at `cycle`.

        Raises ModelError when a change of the region's enable, ACL or WIDE bit,
        or a SWAP that gives the table a region of another type, has a window
        that holds the cycle, since the block may then use either.
        """
        first = self.versions[0]
        found = first.regions[first.region_of(table)]
        for version in self.versions[1:]:
            cfg = version.regions[version.region_of(table)]
            if version.end < cycle:
                found = cfg
                continue
            if version.start <= cycle:
                if (cfg.enable, cfg.acl, cfg.wide) != (found.enable, found.acl, found.wide):
                    raise ModelError(f"table {table} changes type around cycle {cycle}")
        return found

    @staticmethod
    def answer_matches(option, hit, action, status, slot, check_slot):
        if (option.hit, option.action, option.status) != (hit, action, status):
            return False
        if check_slot and option.slot is not None and option.slot != slot:
            return False
        return True

    # CSR side

    def csr_write(self, addr, value, resp, start=None, end=None, exec_may_hold=False):
        """Check the response of one CSR write and apply it when accepted.

        Returns a list of mismatch messages. exec_may_hold tells that a command
        for the region may sit in the execute stage, so a disable may be refused.
        """
        errors = []
        accepted = self.csr_write_responses(addr, value, exec_may_hold)
        if resp not in accepted:
            names = sorted("OKAY" if r == RESP_OKAY else "SLVERR" for r in accepted)
            errors.append(
                f"CSR write 0x{addr:03x} <= 0x{value:08x}: response {resp}, expected {names}"
            )
            return errors
        if resp == RESP_OKAY:
            self._apply_csr(addr, value, start, end)
        return errors

    def csr_write_responses(self, addr, value, exec_may_hold=False):
        if addr == Csr.DEVICE_LATENCY:
            legal = not self.started and DEVICE_LATENCY_MIN <= (value & 0xF) <= DEVICE_LATENCY_MAX
            return {RESP_OKAY} if legal else {RESP_SLVERR}
        if addr in CMD_RING_SETUP + CPL_RING_SETUP:
            enable = CTRL_CMD_ENABLE if addr in CMD_RING_SETUP else CTRL_CPL_ENABLE
            if self.ctrl & enable:
                return {RESP_SLVERR}
            if addr in (Csr.CMD_LOG2_SIZE, Csr.CPL_LOG2_SIZE):
                legal = RING_LOG2_MIN <= (value & 0xF) <= RING_LOG2_MAX
                return {RESP_OKAY} if legal else {RESP_SLVERR}
            return {RESP_OKAY}
        if REGION_CSR_BASE <= addr < REGION_CSR_BASE + REGION_COUNT * REGION_CSR_STRIDE:
            region = (addr - REGION_CSR_BASE) // REGION_CSR_STRIDE
            offset = (addr - REGION_CSR_BASE) % REGION_CSR_STRIDE
            return self._region_write_responses(region, offset, value, exec_may_hold)
        return {RESP_OKAY}

    def _region_write_responses(self, region, offset, value, exec_may_hold):
        cfg = self.regions[region]
        if offset in (RegionCsr.DEFAULT_ACTION, RegionCsr.FAIL_ACTION, RegionCsr.STATUS):
            return {RESP_OKAY}
        if offset in (RegionCsr.BASE, RegionCsr.SIZE):
            if not cfg.enable:
                return {RESP_OKAY}
            # Refused even when it rewrites the value held
            return {RESP_SLVERR}
        if offset != RegionCsr.CFG:
            return {RESP_OKAY}
        enable = bool(value & 1)
        acl = bool(value & 2)
        wide = bool(value & 4)
        key_width = (value >> REGION_CFG_KEY_WIDTH_SHIFT) & KEY_WIDTH_FIELD_MASK
        if cfg.enable:
            if acl != cfg.acl or wide != cfg.wide or key_width != cfg.key_width:
                return {RESP_SLVERR}
            if enable:
                return {RESP_OKAY}
            if self.sweep_running or self.region_used(region):
                return {RESP_SLVERR}
            return {RESP_OKAY, RESP_SLVERR} if exec_may_hold else {RESP_OKAY}
        if not enable:
            return {RESP_OKAY}
        if self.enable_refused or self.sweep_running:
            return {RESP_SLVERR}
        if wide:
            width_max = WIDE_KEY_WIDTH
        elif acl:
            width_max = KEY_WIDTH
        else:
            width_max = ROUTE_KEY_MAX
        bad = (
            cfg.size == 0
            or cfg.base + cfg.size > SLOT_COUNT
            or key_width == 0
            or key_width > width_max
            or (wide and not acl)
            or (wide and (cfg.base % 2 or cfg.size % 2))
        )
        for other, other_cfg in enumerate(self.regions):
            if other == region or not other_cfg.enable:
                continue
            if cfg.base < other_cfg.base + other_cfg.size and other_cfg.base < cfg.base + cfg.size:
                bad = True
        return {RESP_SLVERR} if bad else {RESP_OKAY}

    def _apply_csr(self, addr, value, start, end):
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        if addr == Csr.DEVICE_LATENCY:
            self.device_latency = value & 0xF
            return
        if addr == Csr.CTRL:
            # START stays set once written
            if value & CTRL_START:
                self.started = True
            self.ctrl = (value & ~CTRL_START) | (CTRL_START if self.started else 0)
            return
        if addr == Csr.GLOBAL_FAIL_ACTION:
            self.global_fail_action = value & ACTION_MASK
            self._push_version(start, end, "global fail action")
            return
        if not REGION_CSR_BASE <= addr < REGION_CSR_BASE + REGION_COUNT * REGION_CSR_STRIDE:
            return
        region = (addr - REGION_CSR_BASE) // REGION_CSR_STRIDE
        offset = (addr - REGION_CSR_BASE) % REGION_CSR_STRIDE
        cfg = self.regions[region]
        if offset == RegionCsr.CFG:
            cfg = replace(
                cfg,
                enable=bool(value & 1),
                acl=bool(value & 2),
                wide=bool(value & 4),
                key_width=(value >> REGION_CFG_KEY_WIDTH_SHIFT) & KEY_WIDTH_FIELD_MASK,
            )
        elif offset == RegionCsr.BASE:
            cfg = replace(cfg, base=value & 0xFFF)
        elif offset == RegionCsr.SIZE:
            cfg = replace(cfg, size=value & 0x1FFF)
        elif offset == RegionCsr.DEFAULT_ACTION:
            cfg = replace(cfg, default_action=value & ACTION_MASK)
        elif offset == RegionCsr.FAIL_ACTION:
            cfg = replace(cfg, fail_action=value & ACTION_MASK)
        else:
            return
        if cfg == self.regions[region]:
            return
        enabled = cfg.enable and not self.regions[region].enable
        self.regions[region] = cfg
        if enabled:
            self._take_stray(region)
        self._push_version(start, end, f"region {region} register 0x{offset:02x}", table=region)

    def set_region_flags(self, region, start=None, end=None, **flags):
        """Apply a status change the design makes on its own (degrade, fail-close)."""
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        self.regions[region] = replace(self.regions[region], **flags)
        # Any degrade event sets the region's batch-error flag
        if flags.get("degraded"):
            self.batch_error[region] = True
        self._push_version(start, end, f"region {region} flags {flags}", table=region)

    def push_marker(self, start, end, label):
        """A version with the table unchanged, taken in [start, end]. Searches
        issued after it can no longer be explained by an older version."""
        version = self._snapshot(start, end, label)
        self.versions.append(version)
        self.answers.append(self.answers[-1])
        return version

    def region_used(self, region):
        """REGION_STATUS.USED: slots, two for each wide rule."""
        unit = self.regions[region].unit
        return unit * len(self.rules[region]) + len(self.stuck[region])

    # Command path

    def _route_window(self, region, length, key):
        """Legal slot window (lo, hi) exclusive for a new route prefix."""
        cfg = self.regions[region]
        mask = ((1 << length) - 1) << (cfg.key_width - length) if length else 0
        probe = Rule(0, region, key, mask, 0, 0, 0, length)
        lo = cfg.base - 1
        hi = cfg.base + cfg.size
        for rule in self.rules[region].values():
            if is_ancestor(probe, rule):
                lo = max(lo, rule.slot)
            elif is_ancestor(rule, probe):
                hi = min(hi, rule.slot)
        return lo, hi

    def _acl_window(self, region, priority):
        cfg = self.regions[region]
        lo = cfg.base - 1
        hi = cfg.base + cfg.size
        for rule in self.rules[region].values():
            if rule.priority < priority:
                lo = max(lo, rule.slot)
            elif rule.priority > priority:
                hi = min(hi, rule.slot)
        return lo, hi

    def placement_window(self, region, desc):
        cfg = self.regions[region]
        if cfg.acl:
            return self._acl_window(region, desc.priority)
        length = route_prefix_length(desc.mask, cfg.key_width)
        return self._route_window(region, length, desc.key)

    def used_slots(self, region):
        unit = self.regions[region].unit
        slots = {rule.slot + half for rule in self.rules[region].values() for half in range(unit)}
        return slots | self.stuck[region]

    def _unit_free(self, region, slot, used):
        """True when the placement unit at slot (a slot, or the aligned pair
        headed by it) is wholly free."""
        return all(slot + half not in used for half in range(self.regions[region].unit))

    def _unit_heads(self, region, first, last, step=1):
        """Head slots of the region's placement units in [first, last], in
        rising order (step 1) or falling order (step -1)."""
        cfg = self.regions[region]
        unit = cfg.unit
        first = max(first, cfg.base)
        last = min(last, cfg.base + cfg.size - unit)
        # Pairs are aligned to even slots (a wide region's base is even)
        first += (first - cfg.base) % unit
        last -= (last - cfg.base) % unit
        if first > last:
            return range(0)
        if step > 0:
            return range(first, last + 1, unit)
        return range(last, first - 1, -unit)

    def free_slots_in(self, region, lo, hi):
        """Free head slots of units wholly inside (lo, hi)."""
        unit = self.regions[region].unit
        used = self.used_slots(region)
        return [slot for slot in self._unit_heads(region, lo + 1, hi - unit)
                if self._unit_free(region, slot, used)]

    def free_units(self, region):
        """Wholly free placement units (slots, or pairs in a wide region)."""
        cfg = self.regions[region]
        return self.free_slots_in(region, cfg.base - 1, cfg.base + cfg.size)

    def trie_full_possible(self):
        """True when the trie may have fewer than two free nodes for one more prefix."""
        route_rules = sum(
            len(self.rules[r]) for r in range(REGION_COUNT) if not self.regions[r].acl
        )
        return NODE_COUNT - (2 * route_rules + REGION_COUNT) < 4

    def set_trie_aside(self):
        """A route INSERT met an uncorrectable free-list word: the rest of the
        list is set aside, so only nodes that later deletes free can be used."""
        self.trie_aside = (0, 0)

    def _nodes_freed(self, rule):
        """(fewest, most) trie nodes a DELETE of route rule frees. A leaf frees
        its node and perhaps the branch above it. A prefix with rules on one
        side under it frees at most its node, and one with rules on both sides
        stays as the branch node, so it frees none."""
        key_width = self.regions[rule.table].key_width
        if rule.length >= key_width:
            return 1, 2
        bit = key_width - 1 - rule.length
        sides = {(other.key >> bit) & 1 for other in self.rules[rule.table].values()
                 if is_ancestor(rule, other)}
        return {0: (1, 2), 1: (0, 1), 2: (0, 0)}[len(sides)]

    def _count_trie_nodes(self, desc):
        """Track the set-aside free list through a completed route command."""
        if self.trie_aside is None or self.regions[desc.table].acl:
            return
        fewest, most = self.trie_aside
        if desc.opcode == Opcode.DELETE:
            low, high = self._nodes_freed(self._rule_of(desc.handle))
            self.trie_aside = (fewest + low, most + high)
        elif desc.opcode == Opcode.INSERT:
            self.trie_aside = (max(0, fewest - 2), most)

    def expected_reasons(self, desc, fetch_error=False, device_fault=False, ecc_fault=False,
                         extension=None):
        """Acceptable completion reasons of one command under the current state.
        ecc_fault: an uncorrectable RAM word may be met, so ECC_ERROR is allowed.
        extension: the EXTENSION entry that follows a wide INSERT or READ (both
        entries then take the reasons returned)."""
        if extension is not None and not fetch_error:
            reasons = self._wide_precedence(desc, extension)
        elif desc.opcode == Opcode.EXTENSION and not fetch_error:
            return {Reason.ORPHAN_EXTENSION}
        else:
            reasons = self._precedence(desc, fetch_error)
        if device_fault and Reason.OK in reasons and desc.opcode in (
            Opcode.INSERT,
            Opcode.DELETE,
            Opcode.FLUSH_REGION,
        ):
            reasons = reasons | {Reason.DEVICE_ERROR}
        if ecc_fault and desc.opcode != Opcode.FENCE and not fetch_error:
            reasons = reasons | {Reason.ECC_ERROR}
        return reasons

    def _precedence(self, desc, fetch_error):
        if fetch_error:
            return {Reason.FETCH_ERROR}
        try:
            opcode = Opcode(desc.opcode)
        except ValueError:
            return {Reason.UNKNOWN_OPCODE}
        if opcode == Opcode.SWAP:
            return self.swap_reasons(desc)
        if desc.fixed_reserved_set() or desc.unused_fields_set(opcode):
            return {Reason.RESERVED_BITS}
        used = OPCODE_FIELDS[opcode]
        if "table" in used and desc.table >= REGION_COUNT:
            return {Reason.TABLE_INVALID}
        if "handle" in used and desc.handle >= HANDLE_COUNT:
            return {Reason.HANDLE_RANGE}
        if opcode == Opcode.FENCE:
            return {Reason.OK}
        cfg = self.regions[desc.table]

        if not cfg.enable:
            return {Reason.TABLE_INVALID}
        # An INSERT or READ taken as one entry while the region is ACL_WIDE now
        if opcode in (Opcode.INSERT, Opcode.READ) and cfg.acl_wide:
            return {Reason.TABLE_INVALID}
        # FLUSH_REGION is allowed on a degraded region and refuses nothing else
        if opcode == Opcode.FLUSH_REGION:
            return {Reason.OK}
        if cfg.degraded and opcode != Opcode.READ:
            return {Reason.REGION_DEGRADED}
        if opcode != Opcode.INSERT:
            rule = self.known_rule(desc.handle)
            if rule is None:
                return {Reason.UNKNOWN_HANDLE}
            if not cfg.holds_slot(rule.slot):
                return {Reason.HANDLE_REGION}
            return {Reason.OK}
        return self._insert_precedence(desc, cfg)

    def is_wide_command(self, desc):
        """True when the check stage takes this entry and the next as one
        command: an INSERT or READ of a table whose REGION_CFG has ACL and WIDE
        set (enabled or not)."""
        if desc.opcode not in (Opcode.INSERT, Opcode.READ) or desc.table >= REGION_COUNT:
            return False
        return self.regions[desc.table].acl_wide

    def _wide_precedence(self, command, extension):
        """Reasons of a wide INSERT or READ and its EXTENSION, whose opcode,
        table and handle the caller has matched."""
        opcode = Opcode(command.opcode)
        if command.fixed_reserved_set() or command.unused_fields_set(opcode):
            return {Reason.RESERVED_BITS}
        if extension.fixed_reserved_set() or extension.unused_fields_set(
                Opcode.EXTENSION, EXTENSION_FIELDS[opcode]):
            return {Reason.RESERVED_BITS}
        if command.table >= REGION_COUNT:
            return {Reason.TABLE_INVALID}
        if command.handle >= HANDLE_COUNT:
            return {Reason.HANDLE_RANGE}
        cfg = self.regions[command.table]
        if not cfg.enable or not cfg.acl_wide:
            return {Reason.TABLE_INVALID}
        if cfg.degraded and opcode != Opcode.READ:
            return {Reason.REGION_DEGRADED}
        if opcode == Opcode.READ:
            rule = self.known_rule(command.handle)
            if rule is None:
                return {Reason.UNKNOWN_HANDLE}
            if not cfg.holds_slot(rule.slot):
                return {Reason.HANDLE_REGION}
            return {Reason.OK}
        return self._insert_precedence(WideCommand.join(command, extension), cfg)

    def _insert_precedence(self, desc, cfg):
        key_width = cfg.key_width
        if (desc.key >> key_width) or (desc.mask >> key_width):
            return {Reason.PREFIX_TOO_LONG}
        if not cfg.acl and route_prefix_length(desc.mask, key_width) is None:
            return {Reason.MASK_NONCONTIG}
        if desc.key & ~desc.mask:
            return {Reason.KEY_OUTSIDE_MASK}
        if self.known_rule(desc.handle) is not None:
            return {Reason.DUPLICATE_HANDLE}
        if cfg.unit == 2:
            if not self.free_units(desc.table):
                return {Reason.REGION_FULL}
        elif self.region_used(desc.table) >= cfg.size:
            return {Reason.REGION_FULL}
        reasons = set()
        if not cfg.acl:
            if self.trie_aside is not None:
                fewest, most = self.trie_aside
                if most < 2:
                    return {Reason.TRIE_FULL}
                if fewest < 2:
                    reasons.add(Reason.TRIE_FULL)
            if self.trie_full_possible():
                reasons.add(Reason.TRIE_FULL)
            length = route_prefix_length(desc.mask, key_width)
            for rule in self.rules[desc.table].values():
                if rule.length == length and rule.key == desc.key:
                    return reasons | {Reason.DUPLICATE_PREFIX}
        # Moves open a slot whenever the region has one, so a legal insert never
        # fails for lack of room
        return reasons | {Reason.OK}

    def step(self, desc, cpl, index, start=None, end=None, fetch_error=False, device_fault=False,
             moves_seen=None, ecc_fault=False, taken_wide=None):
        """Check one completion against the model and apply the command.

        Call it once per ring entry, in ring order. start and end bound, in
        search-issue cycles, where the command may take effect. moves_seen,
        when given, lists the (source, target) moves the device saw for this
        command; it picks the direction of a failed INSERT whose two plans cost
        the same. A wide INSERT or READ is held until the next entry's call,
        which checks both completions and applies the pair once (its window
        runs from the command's start to the later end). taken_wide, when
        given, says whether the syntax check took an INSERT or READ as wide,
        for a test that changes REGION_CFG between the syntax check and
        execution; by default the region's configuration now decides. Returns
        a list of mismatch messages (empty when all agree).
        """
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        self.commands += 1
        self.last_moves = ()
        entry = RingEntry(desc, cpl, index, start, end, fetch_error)
        held, self.held = self.held, None
        after_fetch_error, self.last_fetch_error = self.last_fetch_error, fetch_error
        if held is not None:
            errors = self._step_pair(held, entry, device_fault, moves_seen, ecc_fault)
        else:
            errors = self._step_entry(entry, after_fetch_error, device_fault, moves_seen,
                                      ecc_fault, taken_wide)
        # An EXTENSION taken with its wide command counts as part of that command
        if not (held is not None and desc.opcode == Opcode.EXTENSION and not fetch_error):
            self._batch_flag_events(desc, cpl)
        return errors

    def _batch_flag_events(self, desc, cpl):
        """Batch-error flag set and clear events of one ring entry's completion."""
        if cpl.reason == Reason.FETCH_ERROR:
            # The lost command's region cannot be known
            self.batch_error = [True] * REGION_COUNT
            return
        if desc.table >= REGION_COUNT:
            return
        if desc.opcode in (Opcode.READ, Opcode.FENCE, Opcode.SWAP):
            return
        if cpl.reason != Reason.OK:
            self.batch_error[desc.table] = True
        elif desc.opcode == Opcode.FLUSH_REGION:
            self.batch_error[desc.table] = False

    def reset_pairing(self):
        """Forget a held wide command (the block was reset)."""
        self.held = None
        self.last_fetch_error = False

    def _step_entry(self, entry, after_fetch_error, device_fault, moves_seen, ecc_fault,
                    taken_wide=None):
        """One ring entry that no held command claims."""
        desc = entry.desc
        if taken_wide is None or desc.opcode not in (Opcode.INSERT, Opcode.READ):
            wide = self.is_wide_command(desc)
        else:
            wide = bool(taken_wide)
        if not entry.fetch_error and wide:
            self.held = entry
            return []
        if not entry.fetch_error and desc.opcode == Opcode.SWAP:
            return self._step_swap(entry)
        if not entry.fetch_error and desc.opcode == Opcode.EXTENSION:
            # The block cannot tell what an entry whose fetch failed was
            reason = Reason.FETCH_ERROR if after_fetch_error else Reason.ORPHAN_EXTENSION
            return self._check_refused(entry, reason, desc.handle)
        return self._step_single(entry.desc, entry.cpl, entry.index, entry.start, entry.end,
                                 entry.fetch_error, device_fault, moves_seen, ecc_fault)

    def _step_pair(self, command, entry, device_fault, moves_seen, ecc_fault):
        """A held wide command and the ring entry after it."""
        desc = command.desc
        if entry.fetch_error:
            # The failed entry is consumed as the EXTENSION
            return (self._check_refused(command, Reason.FETCH_ERROR, desc.handle, fetch_error=True)
                    + self._check_refused(entry, Reason.FETCH_ERROR, desc.handle,
                                          fetch_error=True))
        if entry.desc.opcode != Opcode.EXTENSION:
            errors = self._check_refused(command, Reason.MISSING_EXTENSION, desc.handle)
            return errors + self._step_entry(entry, False, device_fault, moves_seen, ecc_fault)
        extension = entry.desc
        if (extension.table, extension.handle) != (desc.table, desc.handle):
            return (self._check_refused(command, Reason.EXTENSION_MISMATCH, desc.handle)
                    + self._check_refused(entry, Reason.EXTENSION_MISMATCH, desc.handle,
                                          opcode=Opcode.EXTENSION))
        return self._step_wide(command, entry, device_fault, moves_seen, ecc_fault)

    # Table map and SWAP

    def swap_reasons(self, desc):
        """Completion reason of a SWAP (as a one-element set) under the current state.

        A SWAP takes one ring entry and goes through step() like every other
        command: step() checks its completion (index, opcode 0x08 and the
        reason, every other field zero) and, when it commits, loads the new
        map, clears the batch-error flag of every region that moves to another
        table and takes a new table version inside the SWAP's [start, end]
        window, so the ordering checker holds every search of every table to
        the map before or after it. A SWAP whose new map equals the current
        one changes nothing. Build the descriptor with Descriptor.swap().

        State for the tests: table_map (eight region numbers, table t at index
        t), table_map_word() (the TABLE_MAP register), batch_error[r] and
        region_status_bits(r) (REGION_STATUS bits 3:0), batch_causes() (why a
        SWAP would be refused with BATCH_FAILED). Flags are set and cleared by
        step() from completions, and by set_region_flags(degraded=True). A new
        AtcModel is the state after reset (identity map, every flag clear).
        """
        if desc.swap_reserved_set():
            return {Reason.RESERVED_BITS}
        new_map = desc.swap_new_map
        if not is_permutation(new_map):
            return {Reason.BAD_TABLE_MAP}
        if desc.swap_expected_map != self.table_map:
            return {Reason.STALE_TABLE_MAP}
        if self.batch_causes(new_map, desc.swap_commit):
            return {Reason.BATCH_FAILED}
        return {Reason.OK}

    @staticmethod
    def region_type(cfg):
        """route, acl or wide acl, the types a SWAP may not change."""
        if not cfg.acl:
            return "route"
        return "wide acl" if cfg.wide else "acl"

    def batch_causes(self, new_map, commit):
        """Why each committed table refuses the new map (empty: none does)."""
        causes = []
        for table in range(len(new_map)):
            if not commit >> table & 1:
                continue
            new_region, old_region = new_map[table], self.table_map[table]
            new_cfg, old_cfg = self.regions[new_region], self.regions[old_region]
            where = f"table {table} to region {new_region}"
            if not new_cfg.enable:
                causes.append(f"{where}: region disabled")
            if new_cfg.degraded:
                causes.append(f"{where}: region degraded")
            if self.batch_error[new_region]:
                causes.append(f"{where}: batch-error flag set")
            if old_cfg.enable and self.region_type(new_cfg) != self.region_type(old_cfg):
                causes.append(f"{where}: {self.region_type(new_cfg)} replaces "
                              f"{self.region_type(old_cfg)} region {old_region}")
        return causes

    def table_map_word(self):
        """Value of the TABLE_MAP register."""
        return pack_table_map(self.table_map)

    def region_status_bits(self, region):
        """REGION_STATUS bits 3:0 (DEGRADED, FAIL_CLOSED, FLUSH_ACTIVE, BATCH_ERROR)
        with no flush running."""
        cfg = self.regions[region]
        return ((REGION_STATUS_DEGRADED if cfg.degraded else 0)
                | (REGION_STATUS_FAIL_CLOSED if cfg.fail_closed else 0)
                | (REGION_STATUS_FLUSH_ACTIVE if cfg.flush_active else 0)
                | (REGION_STATUS_BATCH_ERROR if self.batch_error[region] else 0))

    def region_status_word(self, region):
        """Whole REGION_STATUS with no flush running (USED in bits 28:16)."""
        return self.region_status_bits(region) | (self.region_used(region) << REGION_STATUS_USED_SHIFT)

    def _step_swap(self, entry):
        desc, cpl = entry.desc, entry.cpl
        where = f"command {entry.index} ({desc})"
        reasons = self.swap_reasons(desc)
        if cpl.reason not in reasons:
            names = sorted(Reason(r).name for r in reasons)
            text = f"{where}: reason {reason_name(cpl.reason)}, expected {names}"
            causes = self.batch_causes(desc.swap_new_map, desc.swap_commit)
            if causes:
                text += f" ({'; '.join(causes)})"
            return [text]
        errors = []
        if cpl.index != entry.index:
            errors.append(f"{where}: completion index {cpl.index}, expected {entry.index}")
        if cpl.opcode != Opcode.SWAP:
            errors.append(f"{where}: completion opcode 0x{cpl.opcode:02x}, expected 0x08")
        fields = (cpl.handle, cpl.slot, cpl.moves, cpl.priority, cpl.action, cpl.key, cpl.mask,
                  cpl.spare_bits)
        if any(fields):
            errors.append(f"{where}: completion fields other than index, opcode and reason set "
                          f"(handle {cpl.handle} slot {cpl.slot} moves {cpl.moves} priority "
                          f"{cpl.priority} action 0x{cpl.action:x} key 0x{cpl.key:x} mask "
                          f"0x{cpl.mask:x} reserved 0x{cpl.spare_bits:x})")
        if cpl.reason == Reason.OK:
            self.commit_swap(desc.swap_new_map, entry.start, entry.end, label=where)
        return errors

    def commit_swap(self, new_map, start=None, end=None, label="SWAP"):
        """Load a new table map: one change for every table at once, inside
        [start, end]. A region that another table reaches afterwards has its
        batch-error flag cleared. The same map changes nothing."""
        new_map = tuple(new_map)
        old_map = self.table_map
        if new_map == old_map:
            return None
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        for region in range(REGION_COUNT):
            if old_map.index(region) != new_map.index(region):
                self.batch_error[region] = False
        self.table_map = new_map
        self.swaps_committed += 1
        return self._push_version(start, end, label)

    def _check_refused(self, entry, reason, handle, fetch_error=False, opcode=None):
        """One entry's completion that must carry `reason` and nothing else."""
        cpl = entry.cpl
        where = f"command {entry.index} ({entry.desc})"
        errors = []
        if cpl.reason != reason:
            errors.append(f"{where}: reason {reason_name(cpl.reason)}, expected {reason.name}")
            return errors
        if cpl.index != entry.index:
            errors.append(f"{where}: completion index {cpl.index}, expected {entry.index}")
        if not fetch_error:
            opcode = entry.desc.opcode if opcode is None else opcode
            if cpl.opcode != opcode:
                errors.append(f"{where}: completion opcode 0x{cpl.opcode:02x}, expected "
                              f"0x{opcode:02x}")
            if cpl.handle != handle:
                errors.append(f"{where}: completion handle {cpl.handle}, expected {handle}")
        if cpl.slot or cpl.moves:
            errors.append(f"{where}: slot {cpl.slot} moves {cpl.moves} in a refused entry")
        if (cpl.priority, cpl.action, cpl.key, cpl.mask) != (0, 0, 0, 0):
            errors.append(f"{where}: READ fields set in a refused entry")
        if cpl.spare_bits:
            errors.append(f"{where}: reserved completion bits set")
        return errors

    def _step_wide(self, command, entry, device_fault, moves_seen, ecc_fault):
        """A wide INSERT or READ with its EXTENSION: one reason for both, and the
        command applied once."""
        desc, extension = command.desc, entry.desc
        cpl, ext_cpl = command.cpl, entry.cpl
        start, end = command.start, max(command.end, entry.end)
        wide = WideCommand.join(desc, extension)
        where = f"commands {command.index} and {entry.index} ({wide})"
        stuck_tail, self.stuck_tail = self.stuck_tail, None
        if stuck_tail is not None and (desc.opcode != Opcode.INSERT
                                       or cpl.reason != Reason.DEVICE_ERROR):
            return [f"{where}: reason {reason_name(cpl.reason)}, expected DEVICE_ERROR after the "
                    f"source tail INVALIDATE of the pair move from {stuck_tail} failed"]
        reasons = self.expected_reasons(desc, device_fault=device_fault and desc.opcode == Opcode.INSERT,
                                        ecc_fault=ecc_fault, extension=extension)
        if cpl.reason not in reasons:
            names = sorted(Reason(r).name for r in reasons)
            return [f"{where}: reason {reason_name(cpl.reason)}, expected {names}"]
        errors = []
        if ext_cpl.reason != cpl.reason:
            errors.append(f"{where}: EXTENSION reason {reason_name(ext_cpl.reason)}, its command "
                          f"{reason_name(cpl.reason)}")
        errors += [f"{where}: {e}" for e in self._check_wide_fields(command, entry)]
        rejected = cpl.reason not in (Reason.OK, Reason.DEVICE_ERROR, Reason.ECC_ERROR)
        if rejected or desc.opcode == Opcode.READ:
            return errors
        if cpl.reason != Reason.OK:
            # Moves finished before the failure stay
            if cpl.reason == Reason.DEVICE_ERROR or cpl.moves:
                errors += [f"{where}: {e}" for e in
                           self._apply_failed_insert(wide, cpl.moves, start, end, moves_seen,
                                                     stuck_tail)]
            return errors
        errors += [f"{where}: {e}" for e in
                   self._apply_insert(wide, cpl.slot, start, end, cpl.moves, moves_seen)]
        return errors

    def _check_wide_fields(self, command, entry):
        desc = command.desc
        cpl, ext_cpl = command.cpl, entry.cpl
        errors = []
        for label, seen, index in (("command", cpl, command.index), ("EXTENSION", ext_cpl, entry.index)):
            if seen.index != index:
                errors.append(f"{label} completion index {seen.index}, expected {index}")
            if seen.handle != desc.handle:
                errors.append(f"{label} completion handle {seen.handle}, expected {desc.handle}")
            if seen.spare_bits:
                errors.append(f"{label} completion has reserved bits set")
        if cpl.opcode != desc.opcode:
            errors.append(f"command completion opcode 0x{cpl.opcode:02x}, expected 0x{desc.opcode:02x}")
        if ext_cpl.opcode != Opcode.EXTENSION:
            errors.append(f"EXTENSION completion opcode 0x{ext_cpl.opcode:02x}, expected 0x07")
        if (ext_cpl.slot, ext_cpl.moves) != (cpl.slot, cpl.moves):
            errors.append(f"EXTENSION slot {ext_cpl.slot} moves {ext_cpl.moves}, its command "
                          f"slot {cpl.slot} moves {cpl.moves}")
        if ext_cpl.priority or ext_cpl.action:
            errors.append("EXTENSION completion carries priority or action")
        read_ok = desc.opcode == Opcode.READ and cpl.reason == Reason.OK
        if read_ok:
            rule = self.known_rule(desc.handle)
            key_head, key_tail = split_wide(rule.key)
            mask_head, mask_tail = split_wide(rule.mask)
            expected = (rule.priority, rule.action, key_head, mask_head, key_tail, mask_tail)
            seen = (cpl.priority, cpl.action, cpl.key, cpl.mask, ext_cpl.key, ext_cpl.mask)
            if seen != expected:
                errors.append("wide READ returned prio %d action 0x%x key 0x%x mask 0x%x, "
                              "tail key 0x%x mask 0x%x, expected prio %d action 0x%x key 0x%x "
                              "mask 0x%x, tail key 0x%x mask 0x%x" % (seen + expected))
            if cpl.slot != rule.slot:
                errors.append(f"slot {cpl.slot}, expected {rule.slot}")
        else:
            if (cpl.priority, cpl.action, cpl.key, cpl.mask, ext_cpl.key, ext_cpl.mask) != (0,) * 6:
                errors.append("READ fields set in a completion that is not a good READ")
        if cpl.reason == Reason.OK and desc.opcode == Opcode.INSERT and cpl.slot % 2:
            errors.append(f"wide rule placed at odd slot {cpl.slot}")
        if cpl.reason not in (Reason.OK, Reason.DEVICE_ERROR, Reason.ECC_ERROR):
            if cpl.slot or cpl.moves:
                errors.append(f"slot {cpl.slot} moves {cpl.moves} in a rejected command")
        elif cpl.reason != Reason.OK and desc.opcode == Opcode.INSERT and cpl.slot:
            errors.append(f"slot {cpl.slot} in a failed INSERT")
        return errors

    def _step_single(self, desc, cpl, index, start, end, fetch_error, device_fault, moves_seen,
                     ecc_fault):
        """One command that takes one ring entry (release 1.0 rules)."""
        self.last_moves = ()
        errors = []
        where = f"command {index} ({desc})"
        reasons = self.expected_reasons(desc, fetch_error, device_fault, ecc_fault)
        try:
            seen = Reason(cpl.reason)
        except ValueError:
            seen = cpl.reason
        if cpl.reason not in reasons:
            names = sorted(Reason(r).name for r in reasons)
            errors.append(f"{where}: reason {getattr(seen, 'name', seen)}, expected {names}")
            return errors
        errors += [f"{where}: {e}" for e in self._check_fields(desc, cpl, index, fetch_error)]
        if cpl.reason == Reason.DEVICE_ERROR and desc.opcode == Opcode.INSERT:
            errors += [f"{where}: {e}" for e in
                       self._apply_failed_insert(desc, cpl.moves, start, end, moves_seen)]
        # Moves finished before an uncorrectable word was met stay
        if cpl.reason == Reason.ECC_ERROR and desc.opcode == Opcode.INSERT and cpl.moves:
            errors += [f"{where}: {e}" for e in
                       self._apply_failed_insert(desc, cpl.moves, start, end, moves_seen)]
        if desc.opcode == Opcode.FLUSH_REGION and cpl.reason in (Reason.OK, Reason.DEVICE_ERROR):
            # A flush of any route region rebuilds the trie free list
            if not self.regions[desc.table].acl:
                self.trie_aside = None
            self.apply_flush(desc.table, start, end, failed=cpl.reason != Reason.OK, label=where)
            return errors
        if cpl.reason != Reason.OK:
            return errors
        opcode = desc.opcode
        self._count_trie_nodes(desc)
        if opcode == Opcode.INSERT:
            errors += [f"{where}: {e}" for e in
                       self._apply_insert(desc, cpl.slot, start, end, cpl.moves, moves_seen)]
        elif opcode == Opcode.DELETE:
            rule = self._rule_of(desc.handle)
            new_rules = dict(self.rules[desc.table])
            del new_rules[desc.handle]
            self.rules[desc.table] = new_rules
            del self.handle_region[desc.handle]
            self._push_version(start, end, where, desc.table, (rule,))
        elif opcode == Opcode.MODIFY_ACTION:
            rule = self._rule_of(desc.handle)
            if rule.action != desc.action:
                new_rules = dict(self.rules[desc.table])
                new_rules[desc.handle] = replace(rule, action=desc.action)
                self.rules[desc.table] = new_rules
                self._push_version(start, end, where, desc.table, (rule,))
        return errors

    def _rule_of(self, handle):
        return self.rules[self.handle_region[handle]][handle]

    def apply_flush(self, region, start=None, end=None, failed=False, label="FLUSH_REGION"):
        """Remove every rule of a region. The flush override makes every search
        of the region miss with the default action from the flush's start, which
        is the empty table, so a clean flush is one change that also clears
        DEGRADED and FAIL_CLOSED. A failed flush empties the region as well and
        leaves it degraded and fail-closed, a second change inside the same
        window. Every held slot of the region is freed here, and the caller
        holds again (hold_slot) each slot whose INVALIDATE failed every retry
        in a failed flush."""
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        for handle in list(self.rules[region]):
            del self.handle_region[handle]
        self.unmatched = {handle: rule for handle, rule in self.unmatched.items()
                          if rule.table != region}
        self.rules[region] = {}
        self.stuck[region] = set()
        # A clean flush invalidated every slot of the range. After a failed one
        # the words stay for the slots that the caller holds again.
        if not failed:
            cfg = self.regions[region]
            for slot in [slot for slot in self.kept_words if cfg.holds_slot(slot)]:
                del self.kept_words[slot]
        self.regions[region] = replace(
            self.regions[region], degraded=False, fail_closed=False, flush_active=False
        )
        self._push_version(start, end, label, table=region)
        if failed:
            self.set_region_flags(region, start=start, end=end, degraded=True, fail_closed=True)

    def _check_fields(self, desc, cpl, index, fetch_error):
        errors = []
        if cpl.index != index:
            errors.append(f"completion index {cpl.index}, expected {index}")
        if fetch_error:
            return errors
        if cpl.opcode != desc.opcode:
            errors.append(f"completion opcode 0x{cpl.opcode:02x}, expected 0x{desc.opcode:02x}")
        if cpl.handle != desc.handle:
            errors.append(f"completion handle {cpl.handle}, expected {desc.handle}")
        # An INSERT's moves are checked against its plan when it is applied
        failed_insert = desc.opcode == Opcode.INSERT and cpl.reason in (Reason.DEVICE_ERROR, Reason.ECC_ERROR)
        ok_insert = desc.opcode == Opcode.INSERT and cpl.reason == Reason.OK
        if cpl.moves != 0 and not (failed_insert or ok_insert):
            errors.append(f"moves {cpl.moves} in a command that moves nothing")
        if cpl.spare_bits:
            errors.append("reserved completion bits set")
        opcode = desc.opcode
        is_read_ok = opcode == Opcode.READ and cpl.reason == Reason.OK
        if is_read_ok:
            rule = self._rule_of(desc.handle)
            expected = (rule.priority, rule.action, rule.key, rule.mask)
            seen = (cpl.priority, cpl.action, cpl.key, cpl.mask)
            if seen != expected:
                errors.append(
                    "READ returned prio %d action 0x%x key 0x%x mask 0x%x, expected "
                    "prio %d action 0x%x key 0x%x mask 0x%x" % (seen + expected)
                )
        elif (cpl.priority, cpl.action, cpl.key, cpl.mask) != (0, 0, 0, 0):
            errors.append("READ fields set in a completion that is not a good READ")
        if cpl.reason == Reason.OK:
            if opcode in (Opcode.DELETE, Opcode.MODIFY_ACTION, Opcode.READ):
                slot = self._rule_of(desc.handle).slot
                if cpl.slot != slot:
                    errors.append(f"slot {cpl.slot}, expected {slot}")
            elif opcode == Opcode.FENCE and cpl.slot != 0:
                errors.append(f"slot {cpl.slot}, expected 0")
        elif cpl.reason in (Reason.DEVICE_ERROR, Reason.ECC_ERROR) and opcode != Opcode.INSERT:
            # A failed command on a known handle may report the rule's slot or zero
            allowed = {0}
            if desc.handle in self.handle_region:
                allowed.add(self._rule_of(desc.handle).slot)
            if cpl.slot not in allowed:
                errors.append(f"slot {cpl.slot}, expected one of {sorted(allowed)}")
        elif cpl.slot != 0:
            errors.append(f"slot {cpl.slot} in a rejected command, expected 0")
        return errors

    # Placement and moves

    def insert_plans(self, region, desc):
        """Placements the specification allows for an INSERT under the current table.

        Returns (free, plans, chain): the free slots of the legal window (any of
        them takes the rule with no move), the move plans of fewest moves when
        the window has none (both directions on a tie), and the chain length
        that bounds the moves (route: ancestors plus the max-descendant chain
        under the new prefix; ACL: non-empty bands of other priorities).
        """
        cfg = self.regions[region]
        if cfg.acl:
            lo, hi = self._acl_window(region, desc.priority)
            free = self.free_slots_in(region, lo, hi)
            chain = len({r.priority for r in self.rules[region].values()} - {desc.priority})
            plans = [] if free else self._acl_plans(region, desc.priority, lo, hi)
        else:
            length = route_prefix_length(desc.mask, cfg.key_width)
            lo, hi = self._route_window(region, length, desc.key)
            free = self.free_slots_in(region, lo, hi)
            ancestors, below = self._route_chain(region, length, desc.key)
            chain = len(ancestors) + len(self._max_descendant_chain(below, None))
            plans = [] if free else self._route_plans(region, ancestors, below, lo, hi)
        if plans:
            fewest = min(len(plan.moves) for plan in plans)
            plans = [plan for plan in plans if len(plan.moves) == fewest]
        return free, plans, chain

    def _free_above(self, region, lo):
        cfg = self.regions[region]
        used = self.used_slots(region)
        for slot in self._unit_heads(region, lo + 1, cfg.base + cfg.size):
            if self._unit_free(region, slot, used):
                return slot
        return None

    def _free_below(self, region, hi):
        cfg = self.regions[region]
        used = self.used_slots(region)
        for slot in self._unit_heads(region, cfg.base, hi - 1, step=-1):
            if self._unit_free(region, slot, used):
                return slot
        return None

    def _route_chain(self, region, length, key):
        """Ancestors of a route prefix by slot, and the rules under it."""
        cfg = self.regions[region]
        mask = ((1 << length) - 1) << (cfg.key_width - length) if length else 0
        probe = Rule(0, region, key, mask, 0, 0, 0, length)
        ancestors = []
        below = []
        for rule in self.rules[region].values():
            if is_ancestor(rule, probe):
                ancestors.append(rule)
            elif is_ancestor(probe, rule):
                below.append(rule)
        ancestors.sort(key=lambda rule: rule.slot)
        return ancestors, below

    @staticmethod
    def _max_descendant_chain(below, floor):
        """The highest rule under the prefix, then the highest under that one,
        and so on, while above slot floor (None: to the bottom)."""
        chain = []
        candidates = below
        while candidates:
            top = max(candidates, key=lambda rule: rule.slot)
            if floor is not None and top.slot < floor:
                break
            chain.append(top)
            candidates = [rule for rule in candidates if is_ancestor(top, rule)]
        return chain

    @staticmethod
    def _shift(movers, end):
        """Moves that shift rules one position along a list of slots to end.

        movers are the rules in order away from the new rule's slot. Each takes
        the next one's slot and the last takes end; the farthest moves first.
        """
        sources = [rule.slot for rule in movers]
        targets = sources[1:] + [end]
        return tuple(reversed(list(zip(sources, targets))))

    def _route_plans(self, region, ancestors, below, lo, hi):
        plans = []
        above = self._free_above(region, hi)
        if above is not None and ancestors:
            movers = [rule for rule in ancestors if rule.slot < above]
            plans.append(Plan(movers[0].slot, self._shift(movers, above), "up"))
        under = self._free_below(region, lo)
        if under is not None and below:
            movers = self._max_descendant_chain(below, under)
            plans.append(Plan(movers[0].slot, self._shift(movers, under), "down"))
        return plans

    def _acl_plans(self, region, priority, lo, hi):
        by_slot = {rule.slot: rule for rule in self.rules[region].values()}
        plans = []

        # Upward: first rule of each band between the window and the free slot
        above = self._free_above(region, hi)
        if above is not None and hi < above:
            movers = []
            for slot in range(hi, above):
                rule = by_slot.get(slot)
                if rule is not None and (not movers or rule.priority != movers[-1].priority):
                    movers.append(rule)
            if movers:
                firsts = [min((r for r in by_slot.values() if r.priority == m.priority
                               and hi <= r.slot < above), key=lambda r: r.slot) for m in movers]
                plans.append(Plan(firsts[0].slot, self._shift(firsts, above), "up"))

        # Downward: last rule of each band between the free slot and the window
        under = self._free_below(region, lo + 1)
        if under is not None and under < lo:
            movers = []
            for slot in range(lo, under, -1):
                rule = by_slot.get(slot)
                if rule is not None and (not movers or rule.priority != movers[-1].priority):
                    movers.append(rule)
            if movers:
                lasts = [max((r for r in by_slot.values() if r.priority == m.priority
                              and under < r.slot <= lo), key=lambda r: r.slot) for m in movers]
                plans.append(Plan(lasts[0].slot, self._shift(lasts, under), "down"))
        return plans

    def _move_rules(self, region, moves):
        """Apply device moves to the rules' slots; returns the moved rules, old and new."""
        by_slot = {rule.slot: rule for rule in self.rules[region].values()}
        new_rules = dict(self.rules[region])
        changed = []
        for source, target in moves:
            rule = by_slot.pop(source, None)
            if rule is None:
                continue
            moved = replace(rule, slot=target)
            by_slot[target] = moved
            new_rules[rule.handle] = moved
            changed.append((rule, moved))
        self.rules[region] = new_rules
        return changed

    def _widen_moved(self, region, changed):
        """Let the table before a move answer a moved rule from its new slot too.

        A moved rule may be hit at either copy while the move runs, and results
        are compared by rule, so the version before the command accepts both.
        """
        if not changed:
            return
        version = len(self.versions) - 1
        new_slot = {old.slot: new.slot for old, new in changed}
        self.slot_aliases.setdefault((version, region), {}).update(new_slot)
        answers = dict(self.answers[version])
        lookup_table = self.versions[version].table_of(region)
        for key in self.pool_by_table[lookup_table]:
            if not any(old.matches(key) for old, _ in changed):
                continue
            options = answers.get((lookup_table, key))
            if options is None:
                continue
            extra = {
                option._replace(slot=new_slot[option.slot])
                for option in options
                if option.hit and option.slot in new_slot
            }
            answers[(lookup_table, key)] = frozenset(options | extra)
        self.answers[version] = answers

    def _check_moves_on_device(self, plan, moves_seen):
        if moves_seen is None:
            return []
        if tuple(moves_seen) != plan.moves[:len(moves_seen)]:
            return [f"device moves {list(moves_seen)}, planned {list(plan.moves)}"]
        return []

    def _apply_insert(self, desc, slot, start, end, moves=0, moves_seen=None):
        errors = []
        region = desc.table
        cfg = self.regions[region]
        if not cfg.holds_slot(slot):
            errors.append(f"slot {slot} outside region [{cfg.base}, {cfg.base + cfg.size})")
        free, plans, chain = self.insert_plans(region, desc)
        plan = None
        if free:
            if slot not in free:
                lo, hi = self.placement_window(region, desc)
                errors.append(f"slot {slot} breaks the ordering rule or is used, free slots of "
                              f"the legal window ({lo}, {hi}) are {free[:8]}")
            if moves != 0:
                errors.append(f"moves {moves}, expected 0 with free slots in the window")
        else:
            matching = [p for p in plans if p.slot == slot]
            if not matching:
                shown = ", ".join(f"{p.direction} to slot {p.slot} with {len(p.moves)} moves"
                                  for p in plans)
                errors.append(f"slot {slot} with {moves} moves, expected one of: {shown}")
            else:
                plan = matching[0]
                if moves != len(plan.moves):
                    errors.append(f"moves {moves}, expected {len(plan.moves)} ({plan.direction})")
                errors += self._check_moves_on_device(plan, moves_seen)
        if moves > chain:
            errors.append(f"moves {moves} over the chain length {chain}")
        changed = self._move_rules(region, plan.moves) if plan else []
        self.last_moves = plan.moves if plan else ()
        self.moves_done += moves
        self._widen_moved(region, changed)
        length = -1 if cfg.acl else route_prefix_length(desc.mask, cfg.key_width)
        rule = Rule(
            handle=desc.handle,
            table=region,
            key=desc.key,
            mask=desc.mask,
            action=desc.action,
            priority=desc.priority,
            slot=slot,
            length=length,
        )
        new_rules = dict(self.rules[region])
        new_rules[desc.handle] = rule
        self.rules[region] = new_rules
        self.handle_region[desc.handle] = region
        self.inserts.append(InsertRecord(desc.handle, region, cfg.acl, moves, chain,
                                         plan.direction if plan else "none"))
        touched = (rule,) + tuple(r for pair in changed for r in pair)
        self._push_version(start, end, f"INSERT handle {desc.handle}", region, touched)
        errors += self.ordering_errors(region, [rule] + [new for _, new in changed])
        return errors

    def _apply_failed_insert(self, desc, moves, start, end, moves_seen, stuck_tail=None):
        """A failed INSERT keeps the moves it finished and adds no rule.
        stuck_tail: head slot of the pair move whose source tail INVALIDATE
        failed four times after a clean head; that move is done and counted,
        and its tail slot stays used."""
        region = desc.table
        self.failed_move = None
        free, plans, _ = self.insert_plans(region, desc)
        if free or not plans:
            errors = [f"moves {moves} in a failed insert that needed none"] if moves else []
            if stuck_tail is not None:
                errors.append(f"no pair move from {stuck_tail} in an insert that needed none")
            return errors
        if moves_seen is not None:
            plans = [p for p in plans if p.moves[:len(moves_seen)] == tuple(moves_seen)]
        if len({p.moves[:moves] for p in plans}) != 1:
            return [f"failed insert with {moves} moves: device moves {moves_seen} fit "
                    f"{len(plans)} plans"]
        plan = plans[0]
        if moves > len(plan.moves):
            return [f"moves {moves}, the plan has {len(plan.moves)}"]
        errors = []
        stranded = []
        if stuck_tail is not None:
            if not moves or plan.moves[moves - 1][0] != stuck_tail:
                errors.append(f"moves {moves} ({list(plan.moves[:moves])}): the pair move from "
                              f"{stuck_tail}, whose source head was invalidated, must be the "
                              "last move counted")
        elif moves < len(plan.moves):
            # The copy the failed move wrote may have been valid for a while
            # (and stays valid when its source could not be invalidated), so the
            # rule may be hit at the failed move's target too
            self.failed_move = plan.moves[moves]
            source, target = self.failed_move
            rule = next((r for r in self.rules[region].values() if r.slot == source), None)
            if rule is not None:
                stranded = [(rule, replace(rule, slot=target))]
        changed = self._move_rules(region, plan.moves[:moves])
        self.last_moves = plan.moves[:moves]
        self.moves_done += moves
        self._widen_moved(region, changed + stranded)
        touched = tuple(r for pair in changed + stranded for r in pair)
        self._push_version(start, end, f"moves of failed INSERT handle {desc.handle}", region,
                           touched)
        self._widen_moved(region, stranded)
        if stuck_tail is not None:
            self.strand_copy(region, stuck_tail + 1)
        return errors + self.ordering_errors(region, [new for _, new in changed])

    def strand_copy(self, region, slot):
        """Account a slot as used with no rule: a move's source that could not be
        invalidated, or a copy left valid (both may be valid in the device). In
        a wide region a head slot keeps its whole pair used, and a tail slot
        (whose head was invalidated cleanly) only itself."""
        cfg = self.regions[region]
        halves = cfg.unit if (slot - cfg.base) % cfg.unit == 0 else 1
        for half in range(halves):
            self.stuck[region].add(slot + half)

    def set_rule_slot(self, handle, slot):
        """Pin the slot of a rule whose move ended in an uncertain state."""
        region = self.handle_region[handle]
        rule = self.rules[region][handle]
        new_rules = dict(self.rules[region])
        new_rules[handle] = replace(rule, slot=slot)
        self.rules[region] = new_rules
        self._widen_moved(region, [(rule, new_rules[handle])])
        self._push_version(float("-inf"), float("inf"), f"handle {handle} at slot {slot}",
                           region, (rule, new_rules[handle]))

    def wide_delete_failed(self, handle, head_invalidated, start=None, end=None):
        """A wide DELETE that completed DEVICE_ERROR after an INVALIDATE failed
        four times. The block keeps its record of the rule, and both slots
        stay used. With the head invalidated cleanly the rule no longer
        matches, but READ still returns it and its handle stays taken until
        FLUSH_REGION. Otherwise the rule stays as it was. The caller degrades
        and fail-closes the region (set_region_flags)."""
        if not head_invalidated:
            return
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        region = self.handle_region[handle]
        rule = self.rules[region][handle]
        new_rules = dict(self.rules[region])
        del new_rules[handle]
        self.rules[region] = new_rules
        del self.handle_region[handle]
        self.unmatched[handle] = rule
        self.strand_copy(region, rule.slot)
        self._push_version(start, end, f"wide DELETE handle {handle} failed at its tail", region,
                           (rule,))

    def expect_stuck_source_tail(self, region, head):
        """The next wide INSERT's pair move from head will have its source head
        invalidated cleanly and its source tail INVALIDATE fail four times.
        Its step then expects DEVICE_ERROR with that move done and counted as
        the last one, and keeps the tail slot used. The caller degrades and
        fail-closes the region (set_region_flags)."""
        cfg = self.regions[region]
        if not cfg.acl_wide or (head - cfg.base) % 2:
            raise ModelError(f"slot {head} is not a head slot of a wide region")
        self.stuck_tail = head

    def clear_stuck(self, region):
        self.stuck[region] = set()

    # Slots held after an INVALIDATE that failed every retry

    def region_holding(self, slot):
        """The enabled region whose slot range holds slot, or None."""
        for region, cfg in enumerate(self.regions):
            if cfg.enable and cfg.holds_slot(slot):
                return region
        return None

    def hold_slot(self, slot, start=None, end=None):
        """An INVALIDATE of slot failed every retry in a flush or a repair,
        whether or not the slot held a rule. It is used, and no rule is placed
        there, until an INVALIDATE of it is answered cleanly. In an enabled
        region it counts in that region's USED. Outside every enabled region
        it is kept as a stray slot, which counts in no region, and past the
        eighth stray slot it is still kept, counted nowhere, and every later
        region enable is refused until reset. Returns the region, or None
        outside every region.

        A failed flush names no slot in its completion, so its caller holds
        the slots that the device op log shows failing, after step().
        start and end bound the search cycle from which a search may meet the
        slot as kept (see kept_answers)."""
        region = self.region_holding(slot)
        if region is not None:
            self.stuck[region].add(slot)
            self._push_kept_version(start, end, f"slot {slot} kept in region {region}")
            return region
        self._keep_stray(slot)
        self._push_kept_version(start, end, f"slot {slot} kept as a stray slot")
        return None

    def _keep_stray(self, slot):
        """Keep a slot that no enabled region holds: a stray slot, or past the
        eighth one a slot counted in no region, after which every region
        enable is refused until reset."""
        if slot in self.stray or slot in self.unlisted:
            return
        if len(self.stray) < STRAY_MAX:
            self.stray.append(slot)
        else:
            self.unlisted.add(slot)
            self.enable_refused = True

    def release_slot(self, slot, start=None, end=None):
        """An INVALIDATE of slot was answered cleanly, by a repair or a flush:
        a held slot is free again, and the device holds it invalid. Returns
        True when the slot was held."""
        self.kept_words.pop(slot, None)
        self.unlisted.discard(slot)
        released = False
        if slot in self.stray:
            self.stray.remove(slot)
            released = True
        region = self.region_holding(slot)
        if region is not None and slot in self.stuck[region]:
            self.stuck[region].discard(slot)
            released = True
        self._push_kept_version(start, end, f"slot {slot} released")
        return released

    # Device entries of kept slots, and the start-up sweep

    def kept_slots(self):
        """Every slot that the block counts as used with no rule, the slots
        of failed moves included, and the sweep's slots that it could not keep."""
        slots = set(self.stray) | self.unlisted
        for held in self.stuck:
            slots |= held
        return slots

    def _kept_snapshot(self):
        kept = self.kept_slots()
        return tuple(sorted((slot, words) for slot, words in self.kept_words.items() if slot in kept))

    def _push_kept_version(self, start, end, label):
        """A version for a change of the kept slots that the device may match,
        taken in [start, end]; rules and regions are unchanged."""
        kept = self._kept_snapshot()
        if kept == self.current.kept:
            return None
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        version = self._snapshot(start, end, label)
        self.versions.append(version)
        self.answers.append(self.answers[-1])
        return version

    def set_kept_word(self, slot, data, mask, start=None, end=None):
        """The device holds slot valid with these 144-bit data and mask words.
        While the block keeps the slot, a search that the entry matches first
        fails closed (see kept_answers)."""
        self.kept_words[slot] = (data, mask)
        self._push_kept_version(start, end, f"device words of kept slot {slot}")

    def set_kept_unknown(self, slot, start=None, end=None):
        """The device may hold slot valid with any contents, so any search
        may meet it first."""
        self.kept_words[slot] = None
        self._push_kept_version(start, end, f"unknown device words at kept slot {slot}")

    def clear_kept_word(self, slot, start=None, end=None):
        """The device holds slot invalid, though the block may still keep it
        (an INVALIDATE that took effect despite its error)."""
        self.kept_words.pop(slot, None)
        self._push_kept_version(start, end, f"kept slot {slot} invalid in the device")

    def begin_sweep(self):
        """START was written: region enables and disables are refused until
        start-up ends (end_sweep)."""
        self.sweep_running = True

    def end_sweep(self, failed_by_pass, start=None, end=None):
        """Start-up ended after the passes of the sweep, each given as the set
        of slots whose INVALIDATE failed in it. Returns the slots kept.

        Nothing is kept unless four passes all failed. The block follows up to
        SWEEP_FOLLOW_MAX slots from pass to pass: the first pass, and a pass
        after one that failed on more slots than that, starts following its
        own failed slots, and every other pass keeps following only the slots
        that failed again. The slots still followed after the fourth pass are
        kept (sweep_kept). When the fourth pass itself failed on more slots
        than can be followed, nothing is known to be kept, every later region
        enable is refused until reset, and every region, enabled or not, is
        degraded and fail-closed within [start, end] until a FLUSH_REGION."""
        self.sweep_running = False
        passes = [set(failed) for failed in failed_by_pass]
        if len(passes) < SWEEP_PASSES or not all(passes):
            return []
        followed = None
        for failed in passes:
            if followed is None:
                followed = failed if len(failed) <= SWEEP_FOLLOW_MAX else None
            else:
                followed = followed & failed
        if followed is None:
            self.enable_refused = True
            for region in range(REGION_COUNT):
                self.set_region_flags(region, start=start, end=end, degraded=True, fail_closed=True)
            return []
        kept = sorted(followed)
        self.sweep_kept(kept, start, end)
        return kept

    def sweep_kept(self, slots, start=None, end=None):
        """Slots kept as used by the start-up sweep. Each counts in the USED of
        the enabled region that holds it, or else is kept as a stray slot (see
        hold_slot for the ninth). Keeping them degrades no region. Which slots
        take the eight stray places is not specified, so the lowest ones do
        here; a test must not depend on it."""
        for slot in sorted(set(slots)):
            region = self.region_holding(slot)
            if region is not None:
                self.stuck[region].add(slot)
            else:
                self._keep_stray(slot)
        self._push_kept_version(start, end, f"start-up sweep kept slots {sorted(set(slots))}")

    def stray_full(self):
        """The block keeps STRAY_MAX stray slots."""
        return len(self.stray) >= STRAY_MAX

    def _take_stray(self, region):
        """A region was enabled: the stray slots in its range count in its
        USED from now on."""
        cfg = self.regions[region]
        taken = [slot for slot in self.stray if cfg.holds_slot(slot)]
        self.stray = [slot for slot in self.stray if slot not in taken]
        self.stuck[region].update(taken)

    def free_slot_repair(self, slot, invalidate_failed, start=None, end=None):
        """Apply the scrub repair of a slot that should be free and return its
        outcome (RepairOutcome).

        The repair is skipped, with nothing written, when the enabled region
        that holds the slot is degraded by the time it runs. Otherwise the
        slot is invalidated: invalidate_failed tells that all four attempts
        failed, and the slot is then held (hold_slot, which refuses every
        later region enable past the eighth stray slot) and its region, if
        any, degraded and fail-closed within [start, end]. A clean INVALIDATE
        frees a held slot."""
        region = self.region_holding(slot)
        if region is not None and self.regions[region].degraded:
            return RepairOutcome.SKIPPED
        if not invalidate_failed:
            self.release_slot(slot, start=start, end=end)
            return RepairOutcome.INVALIDATED
        self.hold_slot(slot, start=start, end=end)
        if region is not None:
            self.set_region_flags(region, start=start, end=end, degraded=True, fail_closed=True)
        return RepairOutcome.FAILED

    def forget_history(self):
        """Drop every table version but the current one (no search may be pending)."""
        version = replace(self.versions[-1], index=0, start=float("-inf"), end=float("-inf"),
                          label="history start")
        self.versions = [version]
        self.answers = [self._all_answers(version)]
        self.slot_aliases = {}

    def move_stats(self, acl=None):
        """(inserts, total moves, worst moves, worst chain, inserts over their chain)."""
        records = [r for r in self.inserts if acl is None or r.acl == acl]
        total = sum(r.moves for r in records)
        worst = max((r.moves for r in records), default=0)
        chain = max((r.chain for r in records), default=0)
        over = [r for r in records if r.moves > r.chain]
        return len(records), total, worst, chain, over

    # Ordering invariant

    def ordering_errors(self, region, rules=None):
        """Check the placement invariant of one region.

        rules limits the check to pairs that include one of the given rules;
        None checks the whole region.
        """
        errors = []
        cfg = self.regions[region]
        everything = list(self.rules[region].values())
        slots = [rule.slot for rule in everything]
        if len(set(slots)) != len(slots):
            errors.append(f"region {region}: two rules share a slot")
        if cfg.acl:
            ordered = sorted(everything, key=lambda rule: rule.slot)
            for a, b in zip(ordered, ordered[1:]):
                if a.priority > b.priority:
                    errors.append(
                        f"region {region}: prio {a.priority} at slot {a.slot} not above "
                        f"prio {b.priority} at slot {b.slot}"
                    )
            return errors
        if rules is None:
            by_prefix = {(rule.length, rule.key): rule for rule in everything}
            for rule in everything:
                parent = self._nearest_ancestor(by_prefix, rule, cfg.key_width)
                if parent is not None and not rule.slot < parent.slot:
                    errors.append(self._order_text(region, rule, parent))
            return errors
        for rule in rules:
            for other in everything:
                if is_ancestor(other, rule) and not rule.slot < other.slot:
                    errors.append(self._order_text(region, rule, other))
                elif is_ancestor(rule, other) and not other.slot < rule.slot:
                    errors.append(self._order_text(region, other, rule))
        return errors

    @staticmethod
    def _nearest_ancestor(by_prefix, rule, key_width):
        for length in range(rule.length - 1, -1, -1):
            mask = ((1 << length) - 1) << (key_width - length) if length else 0
            parent = by_prefix.get((length, rule.key & mask))
            if parent is not None:
                return parent
        return None

    @staticmethod
    def _order_text(region, rule, ancestor):
        return (f"region {region}: /{rule.length} at slot {rule.slot} not below its "
                f"ancestor /{ancestor.length} at slot {ancestor.slot}")

    def rule_by_handle(self, handle):
        if handle not in self.handle_region:
            return None
        return self._rule_of(handle)

    def known_rule(self, handle):
        """The rule the block keeps for a handle, matching or not, or None."""
        return self.rule_by_handle(handle) or self.unmatched.get(handle)
