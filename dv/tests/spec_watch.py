# Host memory port monitor

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from atc_defs import DESC_BYTES

# AXI burst of one descriptor or completion
BURST_LEN = 7
BURST_SIZE = 3
BURST_INCR = 1
BEATS = 8

# Descriptor fetches in flight at most
READS_IN_FLIGHT = 4


class AxiWatch:
    """Samples the host memory port every cycle: the attributes of every
    address and write beat, the cycle each burst address was first offered,
    and the bursts outstanding."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.errors = []
        self.read_starts = []
        self.write_starts = []
        self.reads = 0
        self.writes = 0
        self.reads_open = 0
        self.writes_open = 0
        self.w_beats = 0
        self.bursts_written = 0
        self.most_reads_open = 0
        self._ar_waiting = False
        self._aw_waiting = False
        self._next_address = {"ar": None, "aw": None}
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    def value(self, name):
        return int(getattr(self.dut, f"m_axi_{name}").value)

    def _check_address(self, channel, cycle, ring_base, ring_size):
        dut_values = {name: self.value(f"{channel}{name}")
                      for name in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")}
        wanted = {"id": 0, "len": BURST_LEN, "size": BURST_SIZE, "burst": BURST_INCR, "lock": 0,
                  "cache": 0, "prot": 0, "qos": 0}
        wrong = {name: dut_values[name] for name, value in wanted.items() if dut_values[name] != value}
        if wrong:
            self.errors.append(f"cycle {cycle}: {channel.upper()} burst with {wrong}")
        address = dut_values["addr"]
        if address % DESC_BYTES or not ring_base <= address < ring_base + DESC_BYTES * ring_size:
            self.errors.append(f"cycle {cycle}: {channel.upper()} address 0x{address:x} outside the "
                               f"ring at 0x{ring_base:x} of {ring_size} entries or not aligned")

        # Check ring order
        expected = self._next_address[channel]
        if expected is not None and address != expected:
            self.errors.append(f"cycle {cycle}: {channel.upper()} address 0x{address:x} out of ring "
                               f"order, expected 0x{expected:x}")
        entry = (address - ring_base) // DESC_BYTES
        self._next_address[channel] = ring_base + DESC_BYTES * ((entry + 1) % ring_size)

    async def _run(self):
        env = self.bench.env
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            cycle = env.cycle
            if self.value("rvalid") and self.value("rready") and self.value("rlast"):
                self.reads_open -= 1
            if self.value("arvalid"):
                if not self._ar_waiting:
                    self.read_starts.append(cycle)
                self._ar_waiting = not self.value("arready")
                if not self._ar_waiting:
                    self._check_address("ar", cycle, env.cmd_base, env.cmd_size)
                    self.reads += 1
                    self.reads_open += 1
                    self.most_reads_open = max(self.most_reads_open, self.reads_open)
                    if self.reads_open > READS_IN_FLIGHT:
                        self.errors.append(f"cycle {cycle}: {self.reads_open} descriptor reads in flight")
            if self.value("awvalid"):
                if not self._aw_waiting:
                    self.write_starts.append(cycle)
                self._aw_waiting = not self.value("awready")
                if not self._aw_waiting:
                    self._check_address("aw", cycle, env.cpl_base, env.cpl_size)
                    self.writes += 1
                    self.writes_open += 1
            if self.value("wvalid") and self.value("wready"):
                self.w_beats += 1
                strobes = self.value("wstrb")
                last = self.value("wlast")
                if strobes != 0xFF:
                    self.errors.append(f"cycle {cycle}: W beat with strobes 0x{strobes:x}")
                if last != (self.w_beats == BEATS):
                    self.errors.append(f"cycle {cycle}: WLAST {last} on beat {self.w_beats} of a burst")
                if last or self.w_beats == BEATS:
                    self.w_beats = 0
                    self.bursts_written += 1
            if self.value("bvalid") and self.value("bready"):
                self.writes_open -= 1
