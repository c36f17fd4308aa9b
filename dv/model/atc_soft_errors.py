# Soft errors in the protected RAMs

from dataclasses import dataclass

from atc_defs import PRIORITY_COUNT, Opcode, Reason, Status
from atc_model import Answer

# RAM numbers, in the order of the block's ECC walk
SHADOW = 0
ACTION = 1
HANDLE = 2
TRIE = 3
BAND = 4
RAM_NAMES = ("shadow", "action", "handle", "trie", "band")

# Fault codes of an uncorrectable word, by RAM
ECC_CODES = {SHADOW: 0x07, ACTION: 0x06, HANDLE: 0x08, TRIE: 0x09, BAND: 0x0A}
SCRUB_UNREADABLE = 0x14

# Band table steps a record may name, and the step of the ECC walk
BAND_STEPS = (0, 3, 4, 5, 8)
BAND_WALK_STEP = 0

# Reasons checked ahead of REGION_DEGRADED
AHEAD_OF_DEGRADED = {Reason.FETCH_ERROR, Reason.UNKNOWN_OPCODE, Reason.RESERVED_BITS,
                     Reason.TABLE_INVALID, Reason.HANDLE_RANGE}


@dataclass
class PlantedWord:
    """One RAM word with flipped bits. A double-bit word is uncorrectable from
    version `version` on, until a write replaces it (`healed`, a version)."""

    ram: int
    row: int
    double: bool
    version: int
    healed: int = None
    met: bool = False

    @property
    def pending(self):
        return self.double and self.healed is None

    def bad_in(self, version):
        return self.double and self.version <= version and (self.healed is None or version < self.healed)

    def __str__(self):
        kind = "uncorrectable" if self.double else "corrected"
        return f"{kind} {RAM_NAMES[self.ram]} row {self.row}"


class SoftErrors:
    """What flipped RAM bits do, seen at the ports.

    A single-bit word is corrected on every read: no result, completion,
    record or region flag changes. An uncorrectable word degrades the region
    the word tells (see ``scope``) when it is read, by a search, a command or
    the ECC walk, and stays until a write replaces it. Searches change only
    through the action bank: a hit on a slot whose action word cannot be read
    returns the fail action with status ECC. Commands change through the
    other four RAMs, which may complete them ECC_ERROR, and through the
    degraded region, which refuses them.
    """

    def __init__(self, model):
        self.model = model
        self.words = []

    # Regions

    def region_of_slot(self, slot, version=None):
        regions = self.model.regions if version is None else self.model.versions[version].regions
        for region, cfg in enumerate(regions):
            if cfg.enable and cfg.holds_slot(slot):
                return region
        return None

    def route_regions(self):
        return {r for r, cfg in enumerate(self.model.regions) if cfg.enable and not cfg.acl}

    def enabled_regions(self):
        return {r for r, cfg in enumerate(self.model.regions) if cfg.enable}

    def scope(self, word):
        """(regions a read of the word may degrade, region a record names or None).

        The ECC walk names no region for a trie node word and degrades
        nothing, while a route command that reaches the node from its root,
        or a flush sweep that cannot read the node's owner, degrades route
        regions, so a trie word may degrade any route region and its records
        may name one."""
        if word.ram in (SHADOW, ACTION):
            region = self.region_of_slot(word.row)
            if region is None:
                return self.enabled_regions(), None
            return {region}, region
        if word.ram == HANDLE:
            return self.enabled_regions(), None
        if word.ram == BAND:
            return {word.row // PRIORITY_COUNT}, word.row // PRIORITY_COUNT
        return self.route_regions(), None

    # Planting

    def plant(self, ram, row, double, start, end):
        """Record flipped bits. A double-bit word opens a table version in the
        window [start, end], so that later searches cannot be explained by an
        older table in which the word could still be read."""
        if double:
            self.model.push_marker(start, end, f"uncorrectable {RAM_NAMES[ram]} row {row}")
        word = PlantedWord(ram, row, double, len(self.model.versions) - 1)
        self.words.append(word)
        return word

    def pending(self, ram=None):
        return [w for w in self.words if w.pending and (ram is None or w.ram == ram)]

    def rows_taken(self):
        return {(w.ram, w.row) for w in self.words}

    def may_degrade(self):
        """Regions that a pending uncorrectable word may degrade at any time."""
        regions = set()
        for word in self.pending():
            regions |= self.scope(word)[0]
        return regions

    # Commands

    def may_fail_ecc(self, desc):
        """True when a command may meet a pending uncorrectable word of the
        shadow entries, handle map, trie nodes or band table (ECC_ERROR)."""
        if desc.opcode in (Opcode.FENCE, Opcode.FLUSH_REGION):
            return False
        return any(self._may_meet(word, desc) for word in self.pending())

    def only_trie_explains(self, desc):
        """True when an ECC_ERROR of a route command can come from a trie word
        alone, as when a route INSERT meets it on the node free list."""
        if not self.pending(TRIE) or desc.table not in self.route_regions():
            return False
        return not any(self._may_meet(word, desc) for word in self.pending() if word.ram != TRIE)

    def _may_meet(self, word, desc):
        if word.ram == SHADOW:
            return self.region_of_slot(word.row) == desc.table
        if word.ram == BAND:
            return word.row // PRIORITY_COUNT == desc.table
        if word.ram == HANDLE:
            return word.row == desc.handle
        if word.ram == TRIE:
            return desc.table in self.route_regions()
        return False

    def reasons(self, desc, reasons, degradable):
        """Reasons the model gives, widened by a region that an uncorrectable
        word may have degraded since the model last saw the flag: such a
        region refuses every command but READ and FLUSH_REGION."""
        if desc.opcode in (Opcode.READ, Opcode.FLUSH_REGION, Opcode.FENCE):
            return reasons
        if desc.table not in degradable or reasons & AHEAD_OF_DEGRADED:
            return reasons
        return reasons | {Reason.REGION_DEGRADED}

    def note_command(self, desc, cpl, moves, failed_move, previous_rules):
        """Heal the words a completed command wrote. An INSERT writes the
        action, shadow entry and handle map row of its rule, a move the
        action and shadow entry of its target, MODIFY_ACTION the action and
        shadow entry of the rule, DELETE the shadow entry and handle map row.
        A failed command heals only what it is known to have written."""
        version = len(self.model.versions) - 1
        slots = set()
        handles = set()
        if cpl.reason in (Reason.OK, Reason.DEVICE_ERROR) and desc.opcode == Opcode.INSERT:
            slots |= {target for _, target in moves}
            if failed_move is not None and cpl.reason == Reason.DEVICE_ERROR:
                slots.add(failed_move[1])
            if cpl.reason == Reason.OK:
                slots.add(cpl.slot)
                handles.add(desc.handle)
        if cpl.reason == Reason.OK and desc.opcode in (Opcode.MODIFY_ACTION, Opcode.DELETE):
            rule = previous_rules.get(desc.handle)
            if rule is not None:
                slots.add(rule.slot)
            if desc.opcode == Opcode.DELETE:
                handles.add(desc.handle)
        for word in self.pending():
            written = ((word.ram == ACTION and word.row in slots and desc.opcode != Opcode.DELETE)
                       or (word.ram == SHADOW and word.row in slots)
                       or (word.ram == HANDLE and word.row in handles))
            if written:
                word.healed = version

    def note_flush(self, region):
        """A FLUSH_REGION rewrites the shadow entries, action words and band
        rows of its region, the handle map rows that pointed into it, and
        rebuilds an unreadable handle map row from the shadow entries."""
        version = len(self.model.versions) - 1
        cfg = self.model.regions[region]
        for word in self.pending():
            if word.ram in (SHADOW, ACTION):
                written = cfg.holds_slot(word.row)
            elif word.ram == BAND:
                written = word.row // PRIORITY_COUNT == region
            elif word.ram == HANDLE:
                written = True
            else:
                written = False
            if written:
                word.healed = version

    # Searches

    def bad_action_slots(self, version):
        return {w.row for w in self.words if w.ram == ACTION and w.bad_in(version)}

    def transform(self, version, table, options):
        """Answers of a search under one version: a hit on a slot whose action
        word cannot be read returns the fail action with status ECC. The copy
        that a move writes carries its action, so a hit on it is not one."""
        bad = self.bad_action_slots(version)
        found = self.model.versions[version]
        region = found.region_of(table)

        # A moved rule's copy may be hit under the table before its move, and
        # its action was written ahead of the copy
        bad -= set(self.model.slot_aliases.get((version, region), {}).values())
        if not bad:
            return options
        fail = found.regions[region].fail_action
        return frozenset(Answer(0, fail, Status.ECC, 0) if option.hit and option.slot in bad else option
                         for option in options)

    # Fault records

    def explain_record(self, record, tags=()):
        """Mismatch text for an ECC record, or for a SCRUB_UNREADABLE record,
        that no planted uncorrectable word explains; None when one does.
        tags are the lookup tags of the results with status ECC."""
        code = record.code
        if code == SCRUB_UNREADABLE:
            for word in self.words:
                if word.double and word.ram == SHADOW and word.row == record.slot:
                    region = self.region_of_slot(word.row, word.version)
                    if record.detail != 0:
                        return f"{record}: detail {record.detail}, expected 0"
                    if region is not None and not (record.region_valid and record.region == region):
                        return f"{record}: expected region {region}"
                    word.met = True
                    return None
            return f"{record}: no uncorrectable shadow entry at slot {record.slot}"
        ram = next((r for r, c in ECC_CODES.items() if c == code), None)
        if ram is None:
            return None
        words = [w for w in self.words if w.double and w.ram == ram]
        problems = []
        for word in words:
            problem = self._record_fields(word, record, tags)
            if problem is None:
                word.met = True
                return None
            problems.append(problem)
        return f"{record}: " + ("; ".join(problems) if problems else
                                f"no uncorrectable {RAM_NAMES[ram]} word was planted")

    def _record_fields(self, word, record, tags):
        region = self.region_of_slot(word.row, word.version) if word.ram in (SHADOW, ACTION) else None
        if word.ram == ACTION:
            if record.slot != word.row:
                return f"slot {record.slot} is not row {word.row}"
            if region is not None and not (record.region_valid and record.region == region):
                return f"expected region {region}"
            if record.detail != 0 and record.detail not in tags:
                return f"detail 0x{record.detail:x} is neither 0 (walk) nor the tag of an ECC result"
            return None
        if word.ram == SHADOW:
            if record.slot != word.row:
                return f"slot {record.slot} is not row {word.row}"
            if region is not None and not (record.region_valid and record.region == region):
                return f"expected region {region}"
            if record.detail == 0 or record.detail & ~0x3F or record.detail & (record.detail - 1):
                return f"detail 0x{record.detail:x}, expected one of the six word bits"
            return None
        if word.ram == HANDLE:
            if record.slot != word.row:
                return f"slot {record.slot} is not handle {word.row}"
            if record.region_valid:
                return "a handle map record names a region"
            if record.detail not in (0, 1):
                return f"detail 0x{record.detail:x}, expected 0 or 1"
            return None
        if word.ram == BAND:
            band_region = word.row // PRIORITY_COUNT
            priority = record.detail & 0xFF
            step = (record.detail >> 8) & 0xF
            if not (record.region_valid and record.region == band_region):
                return f"expected region {band_region}"
            if record.detail >> 12 or step not in BAND_STEPS:
                return f"detail 0x{record.detail:x} names no step of the band table"
            if step == BAND_WALK_STEP and (priority != word.row % PRIORITY_COUNT or record.slot != 0):
                return f"walk record of priority {priority} slot {record.slot}, expected " \
                       f"priority {word.row % PRIORITY_COUNT} slot 0"
            return None
        if record.region_valid and record.region not in self.route_regions():
            return f"trie record names region {record.region}, which is no route region"
        if record.detail >> 13:
            return f"detail 0x{record.detail:x} has bits above the node number"
        return None
