# Lookup beats into requests

from dataclasses import dataclass, field

from atc_defs import KEY_MASK, join_wide

NARROW = "narrow"
WIDE = "wide"
FRAMING = "framing"

# Why a request ended in a FRAMING result
CAUSE_SECOND_FIRST = "first beat ended by another first beat"
CAUSE_LONE_SECOND = "second beat of a wide table with no first beat"
CAUSE_TABLE = "beats name different tables"
CAUSE_TAG = "beats carry different tags"
CAUSE_NOT_WIDE = "pair on a table that is not an enabled wide ACL region"


@dataclass(frozen=True)
class Beat:
    """One accepted lookup beat, or a reset (reset=True, only cycle used)."""

    cycle: int
    more: bool = False
    table: int = 0
    key: int = 0
    parity_ok: bool = True
    tag: int = 0
    reset: bool = False

    @classmethod
    def reset_at(cls, cycle):
        return cls(cycle=cycle, reset=True)

    @classmethod
    def coerce(cls, item):
        """A Beat from a Beat, a tuple (cycle, more, table, key_half, parity_ok,
        tag), a tuple ("reset", cycle) or an object with those attributes."""
        if isinstance(item, Beat):
            return item
        if isinstance(item, tuple):
            if len(item) == 2 and item[0] == "reset":
                return cls.reset_at(item[1])
            cycle, more, table, key, parity_ok, tag = item
            return cls(int(cycle), bool(more), int(table), int(key), bool(parity_ok), int(tag))
        if getattr(item, "reset", False):
            return cls.reset_at(int(item.cycle))
        key = getattr(item, "key_half", None)
        if key is None:
            key = item.key
        return cls(int(item.cycle), bool(item.more), int(item.table), int(key),
                   bool(item.parity_ok), int(item.tag))


@dataclass
class Request:
    """One lookup request as the block answers it: one result each.

    issue_cycle is the cycle of the beat whose result cycle the request uses
    (the second beat of a pair, the first beat that ended a held one, or the
    lone beat), so its result leaves at issue_cycle + L + 4, and a wide search
    counts as issued there for the ordering check. key is 140 bits for a
    narrow request, 280 for a wide one and None for a FRAMING result.
    """

    kind: str
    table: int
    tag: int
    key: object
    parity_ok: bool
    issue_cycle: int
    beat_cycles: tuple
    head_parity_ok: bool = True
    tail_parity_ok: bool = True
    cause: str = ""
    beats: tuple = field(default=(), repr=False)

    @property
    def framing(self):
        return self.kind == FRAMING

    @property
    def wide(self):
        return self.kind == WIDE

    def result_cycle(self, latency):
        return self.issue_cycle + latency + 4


def wide_table(cfg):
    return bool(cfg.enable and cfg.acl and cfg.wide)


class BeatPairer:
    """Pairing state of the lookup port, fed one accepted beat at a time."""

    def __init__(self, cfg_at):
        self.cfg_at = cfg_at
        self.held = None

    def reset(self):
        self.held = None

    def push(self, item):
        """Take one beat; returns the requests it completes (zero, one or two)."""
        beat = Beat.coerce(item)
        if beat.reset:
            self.held = None
            return []
        held = self.held
        if beat.more:
            self.held = beat
            if held is None:
                return []
            # The held first beat ends alone in this beat's result cycle
            return [self._framing(held, beat, held, CAUSE_SECOND_FIRST)]
        self.held = None
        if held is None:
            if wide_table(self.cfg_at(beat.cycle, beat.table)):
                return [self._framing(beat, beat, beat, CAUSE_LONE_SECOND)]
            return [Request(NARROW, beat.table, beat.tag, beat.key & KEY_MASK, beat.parity_ok,
                            beat.cycle, (beat.cycle,), beat.parity_ok, beat.parity_ok,
                            beats=(beat,))]
        if held.table != beat.table:
            return [self._framing(beat, beat, held, CAUSE_TABLE)]
        if held.tag != beat.tag:
            return [self._framing(beat, beat, held, CAUSE_TAG)]
        if not wide_table(self.cfg_at(beat.cycle, beat.table)):
            return [self._framing(beat, beat, held, CAUSE_NOT_WIDE)]
        parity_ok = held.parity_ok and beat.parity_ok
        return [Request(WIDE, beat.table, beat.tag, join_wide(held.key, beat.key), parity_ok,
                        beat.cycle, (held.cycle, beat.cycle), held.parity_ok, beat.parity_ok,
                        beats=(held, beat))]

    @staticmethod
    def _framing(named, issuer, first, cause):
        """FRAMING result of the beat `named` (table and tag), leaving in the
        result cycle of `issuer`; `first` is the earliest beat it used."""
        cycles = tuple(sorted({first.cycle, named.cycle}))
        beats = (first,) if first is named else (first, named)
        return Request(FRAMING, named.table, named.tag, None, True, issuer.cycle, cycles,
                       cause=cause, beats=beats)


def pair_beats(beats, cfg_at):
    """Requests made by a list of accepted beats in order.

    beats: Beat records or tuples (cycle, more, table, key_half, parity_ok,
    tag), with ("reset", cycle) or Beat.reset_at(cycle) for a reset.
    cfg_at(cycle, table) gives the region configuration (enable, acl, wide) in
    force at that cycle. A first beat still held at the end makes no request.
    """
    pairer = BeatPairer(cfg_at)
    requests = []
    for item in beats:
        requests += pairer.push(item)
    return requests
