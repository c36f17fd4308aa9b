# Search ordering checker

from bisect import bisect_left, bisect_right
from dataclasses import dataclass

from atc_defs import Status


@dataclass
class SearchRecord:
    cycle: int
    table: int
    key: int
    hit: int
    action: int
    status: int
    slot: int
    parity_ok: bool = True
    device_error: bool = False
    ecc: bool = False
    tag: int = 0
    framing: bool = False


class OrderingChecker:
    """Checks search results against the table versions of the model.

    Version j is the table after j changes. Change i (version i to i+1) takes
    effect at one search-issue cycle inside its window [start, end], and
    changes take effect in order. A search issued at cycle t may therefore see
    version j only when every change ending before t is in j and no change
    starting after t is, and the versions seen by searches in issue order may
    never go back. Each search gets the oldest version that explains it and
    is at least the one the previous search got, which keeps the most room
    for later searches.
    """

    def __init__(self, model, check_slots=True):
        self.model = model
        self.check_slots = check_slots
        self.searches = []
        self.position = 0
        self.current = 0
        self.last_cycle = None
        self.checked = 0
        self.in_window = 0
        self.new_in_window = 0
        self.hits = 0
        self.errors = []

    def add(self, record):
        self.searches.append(record)

    def add_result(self, cycle, table, key, hit, action, status, slot, **flags):
        self.add(SearchRecord(cycle, table, key, hit, action, status, slot, **flags))

    def add_request(self, request, hit, action, status, slot, device_error=False, ecc=False):
        """Record the result of a request from pair_beats at its issue cycle
        (a wide search counts as issued at its second beat)."""
        self.add(SearchRecord(request.issue_cycle, request.table, request.key, hit, action,
                              status, slot, parity_ok=request.parity_ok,
                              device_error=device_error, ecc=ecc, tag=request.tag,
                              framing=request.framing))

    def _windows(self):
        versions = self.model.versions[1:]
        starts = []
        highest = float("-inf")
        for version in versions:
            highest = max(highest, version.start)
            starts.append(highest)
        ends = [0.0] * len(versions)
        lowest = float("inf")
        for i in range(len(versions) - 1, -1, -1):
            lowest = min(lowest, versions[i].end)
            ends[i] = lowest
        return starts, ends

    def check(self, until_cycle=None):
        """Check every recorded search issued before until_cycle.

        Call it only when every change that may start before until_cycle is
        known to the model. Returns the new mismatch messages.
        """
        self.searches.sort(key=lambda record: record.cycle)
        starts, ends = self._windows()
        new_errors = []
        while self.position < len(self.searches):
            record = self.searches[self.position]
            if until_cycle is not None and record.cycle >= until_cycle:
                break
            self.position += 1
            self.checked += 1
            oldest = bisect_left(ends, record.cycle)
            newest = bisect_right(starts, record.cycle)
            first = max(self.current, oldest)
            found = None
            for j in range(first, newest + 1):
                if self._explains(j, record):
                    found = j
                    break
            if found is not None:
                if oldest < newest:
                    self.in_window += 1
                    self.new_in_window += found > oldest
                self.hits += record.hit == 1
                self.current = found
                continue
            new_errors.append(self._describe(record, oldest, newest))
        self.errors += new_errors
        return new_errors

    def _explains(self, j, record):
        options = self.model.answer(
            j, record.table, record.key, record.parity_ok, record.device_error, record.ecc,
            record.framing, cycle=record.cycle
        )
        return any(
            self.model.answer_matches(
                option,
                record.hit,
                record.action,
                record.status,
                record.slot,
                self.check_slots,
            )
            for option in options
        )

    def _describe(self, record, oldest, newest):
        try:
            status = Status(record.status).name
        except ValueError:
            status = str(record.status)
        key = "framing" if record.key is None else f"key 0x{record.key:x}"
        text = (
            f"search cycle {record.cycle} table {record.table} {key}: seen hit "
            f"{record.hit} action 0x{record.action:08x} status {status} slot {record.slot}"
        )
        stale = [j for j in range(oldest, self.current) if self._explains(j, record)]
        if stale:
            text += (
                f"; matches only table version {stale[-1]} "
                f"({self.model.versions[stale[-1]].label}) but an earlier search "
                f"already saw version {self.current}"
            )
        low = max(self.current, oldest)
        for j in range(low, newest + 1):
            options = self.model.answer(
                j, record.table, record.key, record.parity_ok, record.device_error, record.ecc,
                record.framing, cycle=record.cycle
            )
            shown = ", ".join(
                f"hit {o.hit} action 0x{o.action:08x} status {Status(o.status).name} slot {o.slot}"
                for o in sorted(options, key=lambda o: (o.hit, o.action, o.slot or 0))
            )
            text += f"; version {j} ({self.model.versions[j].label}) expects {{{shown}}}"
        return text
