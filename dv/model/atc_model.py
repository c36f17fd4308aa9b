# Transaction model of the rule table and command path

from collections import namedtuple
from dataclasses import dataclass, replace

from atc_defs import (
    ACTION_MASK,
    DEVICE_LATENCY_MAX,
    DEVICE_LATENCY_MIN,
    HANDLE_COUNT,
    KEY_WIDTH,
    NODE_COUNT,
    OPCODE_FIELDS,
    REGION_COUNT,
    RESP_OKAY,
    RESP_SLVERR,
    ROUTE_KEY_MAX,
    SLOT_COUNT,
    Csr,
    Opcode,
    Reason,
    RegionCsr,
    REGION_CSR_BASE,
    REGION_CSR_STRIDE,
    Status,
    CTRL_START,
)

# One acceptable lookup answer; slot is None where the model does not know it
Answer = namedtuple("Answer", "hit action status slot")


class ModelError(Exception):
    pass


@dataclass(frozen=True)
class RegionConfig:
    enable: bool = False
    acl: bool = False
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
        self.device_latency = DEVICE_LATENCY_MAX
        self.check_slots = check_slots
        self.key_pool = []
        self.pool_by_table = [[] for _ in range(REGION_COUNT)]
        self.versions = [self._snapshot(float("-inf"), float("-inf"), "initial")]
        self.answers = [self._all_answers(self.versions[0])]
        self.commands = 0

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
            keys = self.pool_by_table[table]
            if changed_rules:
                keys = [k for k in keys if any(r.matches(k) for r in changed_rules)]
            for key in keys:
                answers[(table, key)] = self.normal_answer(version, table, key)
        self.versions.append(version)
        self.answers.append(answers)
        return version

    @property
    def current(self):
        return self.versions[-1]

    # Lookup expectations

    @staticmethod
    def match_answers(version, table, key):
        """Hit or miss answers from the rules alone (config rules not applied)."""
        cfg = version.regions[table]
        matches = [rule for rule in version.rules[table].values() if rule.matches(key)]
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

    def lookup_options(
        self, version, table, key, parity_ok=True, device_error=False, ecc=False
    ):
        """Every acceptable answer of one search under one table version."""
        cfg = version.regions[table]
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

    def answer(self, version_index, table, key, parity_ok=True, device_error=False, ecc=False):
        if parity_ok and not device_error and not ecc:
            cached = self.answers[version_index].get((table, key))
            if cached is not None:
                return cached
        return self.lookup_options(
            self.versions[version_index], table, key, parity_ok, device_error, ecc
        )

    def expect_lookup(self, table, key, parity_ok=True, device_error=False, ecc=False):
        """Acceptable answers under the current table."""
        return self.answer(len(self.versions) - 1, table, key, parity_ok, device_error, ecc)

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
            current = cfg.base if offset == RegionCsr.BASE else cfg.size
            mask = 0xFFF if offset == RegionCsr.BASE else 0x1FFF
            # Rewriting the value it holds changes nothing; either answer is read as legal
            if value & mask == current:
                return {RESP_OKAY, RESP_SLVERR}
            return {RESP_SLVERR}
        if offset != RegionCsr.CFG:
            return {RESP_OKAY}
        enable = bool(value & 1)
        acl = bool(value & 2)
        key_width = (value >> 8) & 0xFF
        if cfg.enable:
            if acl != cfg.acl or key_width != cfg.key_width:
                return {RESP_SLVERR}
            if enable:
                return {RESP_OKAY}
            if self.rules[region]:
                return {RESP_SLVERR}
            return {RESP_OKAY, RESP_SLVERR} if exec_may_hold else {RESP_OKAY}
        if not enable:
            return {RESP_OKAY}
        bad = (
            cfg.size == 0
            or cfg.base + cfg.size > SLOT_COUNT
            or key_width == 0
            or key_width > KEY_WIDTH
            or (not acl and key_width > ROUTE_KEY_MAX)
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
            if value & CTRL_START:
                self.started = True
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
                key_width=(value >> 8) & 0xFF,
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
        self.regions[region] = cfg
        self._push_version(start, end, f"region {region} register 0x{offset:02x}", table=region)

    def set_region_flags(self, region, start=None, end=None, **flags):
        """Apply a status change the design makes on its own (degrade, fail-close)."""
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        self.regions[region] = replace(self.regions[region], **flags)
        self._push_version(start, end, f"region {region} flags {flags}", table=region)

    def region_used(self, region):
        return len(self.rules[region])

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

    def free_slots_in(self, region, lo, hi):
        cfg = self.regions[region]
        used = {rule.slot for rule in self.rules[region].values()}
        first = max(lo + 1, cfg.base)
        last = min(hi - 1, cfg.base + cfg.size - 1)
        return [slot for slot in range(first, last + 1) if slot not in used]

    def trie_full_possible(self):
        """True when the trie may have fewer than two free nodes for one more prefix."""
        route_rules = sum(
            len(self.rules[r]) for r in range(REGION_COUNT) if not self.regions[r].acl
        )
        return NODE_COUNT - (2 * route_rules + REGION_COUNT) < 4

    def expected_reasons(self, desc, fetch_error=False, device_fault=False):
        """Acceptable completion reasons of one command under the current state."""
        reasons = self._precedence(desc, fetch_error)
        if device_fault and Reason.OK in reasons and desc.opcode in (
            Opcode.INSERT,
            Opcode.DELETE,
        ):
            reasons = reasons | {Reason.DEVICE_ERROR}
        return reasons

    def _precedence(self, desc, fetch_error):
        if fetch_error:
            return {Reason.FETCH_ERROR}
        try:
            opcode = Opcode(desc.opcode)
        except ValueError:
            return {Reason.UNKNOWN_OPCODE}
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
        # FLUSH_REGION is not built; whether a degraded region refuses it is open
        if opcode == Opcode.FLUSH_REGION:
            if cfg.degraded:
                return {Reason.REGION_DEGRADED, Reason.UNSUPPORTED}
            return {Reason.UNSUPPORTED}
        if cfg.degraded and opcode != Opcode.READ:
            return {Reason.REGION_DEGRADED}
        if opcode != Opcode.INSERT:
            if desc.handle not in self.handle_region:
                return {Reason.UNKNOWN_HANDLE}
            rule = self.rules[self.handle_region[desc.handle]][desc.handle]
            if not cfg.holds_slot(rule.slot):
                return {Reason.HANDLE_REGION}
            return {Reason.OK}
        return self._insert_precedence(desc, cfg)

    def _insert_precedence(self, desc, cfg):
        key_width = cfg.key_width
        if (desc.key >> key_width) or (desc.mask >> key_width):
            return {Reason.PREFIX_TOO_LONG}
        if not cfg.acl and route_prefix_length(desc.mask, key_width) is None:
            return {Reason.MASK_NONCONTIG}
        if desc.key & ~desc.mask:
            return {Reason.KEY_OUTSIDE_MASK}
        if desc.handle in self.handle_region:
            return {Reason.DUPLICATE_HANDLE}
        if self.region_used(desc.table) >= cfg.size:
            return {Reason.REGION_FULL}
        reasons = set()
        if not cfg.acl:
            if self.trie_full_possible():
                reasons.add(Reason.TRIE_FULL)
            length = route_prefix_length(desc.mask, key_width)
            for rule in self.rules[desc.table].values():
                if rule.length == length and rule.key == desc.key:
                    return reasons | {Reason.DUPLICATE_PREFIX}
        lo, hi = self.placement_window(desc.table, desc)
        if self.free_slots_in(desc.table, lo, hi):
            return reasons | {Reason.OK}
        return reasons | {Reason.NO_PLACEMENT}

    def step(self, desc, cpl, index, start=None, end=None, fetch_error=False, device_fault=False):
        """Check one completion against the model and apply the command.

        start and end bound, in search-issue cycles, where the command may take
        effect. Returns a list of mismatch messages (empty when all agree).
        """
        start = float("-inf") if start is None else start
        end = float("inf") if end is None else end
        self.commands += 1
        errors = []
        where = f"command {index} ({desc})"
        reasons = self.expected_reasons(desc, fetch_error, device_fault)
        try:
            seen = Reason(cpl.reason)
        except ValueError:
            seen = cpl.reason
        if cpl.reason not in reasons:
            names = sorted(Reason(r).name for r in reasons)
            errors.append(f"{where}: reason {getattr(seen, 'name', seen)}, expected {names}")
            return errors
        errors += [f"{where}: {e}" for e in self._check_fields(desc, cpl, index, fetch_error)]
        if cpl.reason != Reason.OK:
            return errors
        opcode = desc.opcode
        if opcode == Opcode.INSERT:
            errors += [f"{where}: {e}" for e in self._apply_insert(desc, cpl.slot, start, end)]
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
        if cpl.moves != 0:
            errors.append(f"moves {cpl.moves}, expected 0 while no move is planned")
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

    def _apply_insert(self, desc, slot, start, end):
        errors = []
        region = desc.table
        cfg = self.regions[region]
        if not cfg.holds_slot(slot):
            errors.append(f"slot {slot} outside region [{cfg.base}, {cfg.base + cfg.size})")
        if any(rule.slot == slot for rule in self.rules[region].values()):
            errors.append(f"slot {slot} already holds a valid rule")
        lo, hi = self.placement_window(region, desc)
        if not lo < slot < hi:
            errors.append(f"slot {slot} breaks the ordering rule, legal window ({lo}, {hi})")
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
        self._push_version(start, end, f"INSERT handle {desc.handle}", region, (rule,))
        return errors

    def ordering_errors(self, region):
        """Check the placement invariant of one region over the whole table."""
        errors = []
        cfg = self.regions[region]
        rules = list(self.rules[region].values())
        slots = [rule.slot for rule in rules]
        if len(set(slots)) != len(slots):
            errors.append(f"region {region}: two rules share a slot")
        for a in rules:
            for b in rules:
                if cfg.acl:
                    if a.priority < b.priority and not a.slot < b.slot:
                        errors.append(
                            f"region {region}: prio {a.priority} at slot {a.slot} not above "
                            f"prio {b.priority} at slot {b.slot}"
                        )
                elif is_ancestor(a, b) and not b.slot < a.slot:
                    errors.append(
                        f"region {region}: /{b.length} at slot {b.slot} not below its "
                        f"ancestor /{a.length} at slot {a.slot}"
                    )
        return errors

    def rule_by_handle(self, handle):
        if handle not in self.handle_region:
            return None
        return self._rule_of(handle)
