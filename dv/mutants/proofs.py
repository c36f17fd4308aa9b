"""Sequential equivalence proofs for faults that eqy cannot take, most of them in a reset value."""

import json
import re
import subprocess
import time
from dataclasses import dataclass, field

# Longest that one proof may take, preparation included, unless its row names more
PROOF_SECONDS = 120


@dataclass
class Proof:
    module: str
    # Modules proved inside the faulted one; every other module is cut at its ports
    kept: list = field(default_factory=list)
    # Registers that may differ, each with the condition under which it must match
    registers: dict = field(default_factory=dict)
    # Outputs compared only while their qualifier is set
    qualified: dict = field(default_factory=dict)
    # Parameters of the faulted module, where the shipped size takes too long
    parameters: dict = field(default_factory=dict)
    # Harness lines of the row's own, for an environment and its invariants
    extra: str = ""
    # Let the front end flatten the whole module. Where submodules share an interface port,
    # each drives only some of its outputs, and a net cut or flattened one module at a time
    # then has a second, undriven source. Small arrays become registers, since a memory cell
    # cut at its ports would leave its read clock undriven.
    whole: bool = False
    # Keep the hierarchy, and take the port flag off every output of a kept module that the
    # module itself never drives. Submodules that share an interface port each get every output
    # of its modport, and an undriven one would clash with the real driver when flattened. Small
    # arrays become registers here too.
    drop_undriven: bool = False
    # Longest that the proof may take, preparation included
    seconds: int = PROOF_SECONDS
    # What the proof shows, as the report prints it
    kind: str = ""
    # What the row assumes of the inputs beyond start-up. Such a proof shows less than
    # equivalence, so it closes nothing and its row stays a survivor, unless every formal run
    # named below passes and its guarantee implies the assumption.
    assumes: str = ""
    # Formal runs (file.task, as the Makefile's formal runs name them) that prove what the
    # neighbouring unit guarantees at the shipped configuration
    discharged_by: list = field(default_factory=list)


# Signals are named {original:NAME}, {mutant:NAME} or {input:NAME}, with NAME a port or a
# register of the faulted module as the flattened design names it
PROOFS = {
    # The idle state clears the completion's rule flag, and the record is read only while
    # cpl.valid is set, which idle never sets
    "M21": Proof(
        module="atc_shuf",
        kept=["atc_shuf_cmd"],
        registers={"cpl_rule_q": "{original:state_q} != 4'd0"},
        qualified={"cpl.cpl": "{original:cpl.valid}"},
        kind="proved equal at every transfer",
    ),
    # The compare reads no slot until start-up is done, and no region can recover before
    # then. The shipped 4,096 slots (64 rows) took six minutes at depth 1, so the proof runs
    # at 256 slots, whose four rows still take the walk through its count and its wrap.
    "M52": Proof(
        module="atc_scrub_compare",
        kept=["atc_scrub_note"],
        parameters={"SLOT_COUNT": 256},
        registers={
            "u_note.walking_q": "since_reset_q == ROWS",
            "u_note.walk_row_q": "since_reset_q == ROWS",
        },
        extra="""
  // Count the cycles since the last reset, up to one clear walk over the 4 rows of 64 slots
  localparam integer ROWS = 4;
  reg [6:0] since_reset_q = ROWS;
  reg [7:0] degraded_q = 8'd0;
  always @(posedge clk) begin
    if (!{input:rst_n}) begin
      since_reset_q <= 7'd0;
      degraded_q <= 8'd0;
    end else begin
      degraded_q <= {input:region.degraded};
      if (since_reset_q != ROWS) begin
        since_reset_q <= since_reset_q + 7'd1;
      end
    end
  end

  // Start-up keeps the scrub stopped, and no region can recover, for at least this long
  always @* begin
    if (since_reset_q != ROWS) begin
      assume (!{input:run});
      assume ((degraded_q & ~{input:region.degraded}) == 8'd0);
    end
  end

  // Only the faulted copy walks in that window, over slots that nothing has reported
  always @* begin
    assert (since_reset_q <= ROWS);
    if (since_reset_q != ROWS) begin
      assert ({original:u_note.degraded_q} == degraded_q);
      assert ({original:used_q} == 0);
      assert ({original:u_note.noted_q} == 0);
      assert ({original:u_note.pending_q} == 0);
      assert (!{original:u_note.walking_q});
      assert ({original:u_note.walk_row_q} == 0);
      assert ({mutant:u_note.walking_q});
      assert ({mutant:u_note.walk_row_q} == since_reset_q[1:0]);
    end
  end
""",
        kind="proved equal at every output while start-up holds the scrub",
    ),
    # The clean flag is read only while the finished flag is set, and every write of the
    # finished flag writes the clean flag too
    "M54": Proof(
        module="atc_shuf_move",
        registers={"ops_clean_q": "{original:ops_finished_q}"},
        kind="proved equal at every output",
    ),
    # The written flag only clears places of the report's list of unreadable entries, and in
    # the first cycle after reset that list is empty and no read outcome is valid. The handle
    # map shares the entry store's interface ports, so it is kept too, and the flush, walk and
    # action bank, which have ports of their own, are cut.
    "M72": Proof(
        module="atc_shadow",
        kept=["atc_shadow_entry", "atc_shadow_handle", "atc_shadow_report"],
        drop_undriven=True,
        seconds=180,
        registers={"u_entry.ecc_written": "!after_reset_q"},
        extra="""
  // Mark the first cycle after a reset
  reg after_reset_q = 1'b0;
  always @(posedge clk) begin
    after_reset_q <= !{input:rst_n};
  end

  // Reset has emptied the list and cleared the read outcome by then
  always @* begin
    if (after_reset_q) begin
      assert ({original:u_report.lost_valid_q} == 0);
      assert (!{original:u_entry.ecc_valid});
      assert (!{original:u_entry.ecc_written});
      assert ({mutant:u_entry.ecc_written});
    end
  end
""",
        kind="proved equal at every output",
    ),
    # The partner flag is read only in the pair decision, which follows the partner's fetch,
    # and the commit sequencer serves the repair alone from the slot's fetch to the partner's.
    # No other loop or command starts a job while a repair runs, but a flush's releases could
    # outlast the flush if the device answered ops that were never taken, so the row assumes
    # the arbiter's answers. The arbiter's order runs prove at the shipped configuration, for
    # every configured latency, that the port answers each taken op exactly once, the latency
    # plus two cycles after the take, and never otherwise. An answer at t then has its take
    # at t - delay, within the last delay cycles, which the count below still holds. The
    # same runs also prove this assumption itself (a_shuf_rsp_taken) with a counter of the
    # same width and reset.
    "M81": Proof(
        module="atc_shuf",
        kept=["atc_shuf_route", "atc_shuf_repair", "atc_shuf_commit", "atc_shuf_move", "atc_shuf_flush",
              "atc_shuf_ops"],
        drop_undriven=True,
        seconds=300,
        assumes="the device port answers only ops that it took",
        discharged_by=[f"atc_arb.order_shipped_latency{latency}" for latency in range(2, 13)],
        registers={"u_route.u_repair.partner_valid_q": "!reset_seen_q || partner_seen_q"},
        extra="""
  // States of the engine and its sequencers
  localparam [3:0] REPAIR_IDLE = 4'd0;
  localparam [3:0] REPAIR_DECIDE = 4'd4;
  localparam [3:0] REPAIR_PARTNER = 4'd5;
  localparam [3:0] REPAIR_PAIR_DECIDE = 4'd6;
  localparam [3:0] REPAIR_CLOSE = 4'd10;
  localparam [3:0] REPAIR_HOLD = 4'd11;
  localparam [4:0] COMMIT_IDLE = 5'd0;
  localparam [4:0] COMMIT_FETCH_REQ = 5'd1;
  localparam [4:0] COMMIT_FETCH_RSP = 5'd2;
  localparam [3:0] SHUF_MOVES = 4'd3;
  localparam [3:0] SHUF_FLUSH = 4'd10;
  localparam [3:0] SHUF_REPAIR = 4'd11;
  localparam [3:0] SHUF_STUCK_RECORD = 4'd12;
  localparam [1:0] FLUSH_IDLE = 2'd0;
  localparam [1:0] FLUSH_SWEEP = 2'd1;
  localparam [1:0] FLUSH_TABLES = 2'd2;
  localparam [3:0] OPS_DATA_RSP = 4'd3;
  localparam [3:0] OPS_MASK_RSP = 4'd5;
  localparam [3:0] OPS_READ_RSP = 4'd7;
  localparam [3:0] OPS_INVALIDATE_RSP = 4'd9;
  localparam [3:0] OPS_PROBE_RSP = 4'd12;
  localparam [3:0] OPS_SWEEP = 4'd13;

  // Note a reset, and the partner fetch that writes the flag after it
  wire [3:0] repair_state = {original:u_route.u_repair.state_q};
  wire [4:0] commit_state = {original:u_route.u_commit.state_q};
  wire commit_done = {original:u_route.u_commit.done};
  wire start_pending = {original:u_route.u_repair.start_pending_q};
  wire capture = (commit_state == COMMIT_FETCH_RSP) && {input:shadow.entry_rsp_valid};
  wire [1:0] flush_state = {original:u_route.u_flush.state_q};
  wire [2:0] release_count = {original:u_route.u_flush.release_count_q};
  wire release_pending = {original:u_route.u_flush.release_pending_q};
  wire tables_start = {original:u_route.u_flush.commit_tables_start};

  reg reset_seen_q = 1'b0;
  reg partner_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!{input:rst_n}) begin
      reset_seen_q <= 1'b1;
      partner_seen_q <= 1'b0;
    end else if ((repair_state == REPAIR_PARTNER) && capture) begin
      partner_seen_q <= 1'b1;
    end
  end

  // Count the device ops in flight, and let the arbiter answer only ops that it took
  wire [3:0] ops_state = {original:u_route.u_ops.state_q};
  wire dev_taken = {original:dev.req_valid} && {input:dev.req_ready};
  reg [3:0] outstanding_q = 4'd0;
  always @(posedge clk) begin
    if (!{input:rst_n}) begin
      outstanding_q <= 4'd0;
    end else begin
      outstanding_q <= outstanding_q + dev_taken - {input:dev.rsp_valid};
    end
  end
  always @* begin
    if (reset_seen_q) begin
      assume (!{input:dev.rsp_valid} || (outstanding_q != 0));
    end
  end

  // Tie the ops in flight to the op sequencer's state and the flush's rings
  wire [2:0] issue_count = {original:u_route.u_flush.issue_count_q};
  wire [2:0] answer_count = {original:u_route.u_flush.answer_count_q};
  always @* begin
    if (reset_seen_q) begin
      assert (issue_count + answer_count + release_count <= 2);
      if (ops_state == OPS_SWEEP) begin
        assert (outstanding_q == answer_count);
      end else if ((ops_state == OPS_DATA_RSP) || (ops_state == OPS_MASK_RSP) || (ops_state == OPS_READ_RSP)
                   || (ops_state == OPS_INVALIDATE_RSP) || (ops_state == OPS_PROBE_RSP)) begin
        assert (outstanding_q == 1);
        assert (answer_count == 0);
      end else begin
        assert (answer_count == 0);
        assert (outstanding_q == 0);
        assert (ops_state <= OPS_SWEEP);
      end
      if (flush_state != FLUSH_SWEEP) begin
        assert ((issue_count == 0) && (answer_count == 0));
      end
    end
  end

  always @* begin
    if (reset_seen_q) begin
      assert (repair_state <= REPAIR_HOLD);
      assert (!{original:u_route.u_repair.finish} || (repair_state == REPAIR_IDLE));

      // The commit sequencer is idle when it reports a job done
      assert (!commit_done || (commit_state == COMMIT_IDLE));

      // From the slot's fetch to the partner's, only the repair's own fetch runs
      if (repair_state == REPAIR_DECIDE) begin
        assert (!start_pending && !commit_done);
        assert ((commit_state == COMMIT_IDLE) || (commit_state == COMMIT_FETCH_REQ));
      end
      if ((repair_state == REPAIR_PARTNER) && start_pending) begin
        assert (!commit_done);
        assert (commit_state <= COMMIT_FETCH_RSP);
      end
      if ((repair_state == REPAIR_PARTNER) && !start_pending) begin
        assert (((commit_state == COMMIT_FETCH_REQ) || (commit_state == COMMIT_FETCH_RSP)) && !commit_done
                || (commit_state == COMMIT_IDLE) && commit_done);
      end
      if (!partner_seen_q) begin
        assert (repair_state != REPAIR_PAIR_DECIDE);
        assert (!((repair_state == REPAIR_PARTNER) && commit_done));
      end

      // No loop or command starts a job while a repair runs
      if (repair_state != REPAIR_IDLE) begin
        assert (({original:state_q} == SHUF_REPAIR) || ({original:state_q} == SHUF_STUCK_RECORD));
      end
      assert (!{original:u_route.u_move.running_q} || ({original:state_q} == SHUF_MOVES));
      assert (!{original:u_route.u_move.done} || !{original:u_route.u_move.running_q});
      assert ((flush_state == FLUSH_IDLE) || ({original:state_q} == SHUF_FLUSH));
      assert (!{original:u_route.u_flush.done} || (flush_state == FLUSH_IDLE));

      // A flush leaves at most one release behind, and only in its last cycle is it not yet sent
      assert (flush_state <= FLUSH_TABLES);
      assert (!release_pending || (release_count != 0));
      if (flush_state == FLUSH_TABLES) begin
        assert ((release_count <= 1) || release_pending);
      end
      if (flush_state == FLUSH_IDLE) begin
        assert (release_count <= 1);
        assert (!tables_start);
        assert (ops_state != OPS_SWEEP);
        if ((release_count != 0) && !release_pending) begin
          assert ({original:state_q} == SHUF_FLUSH);
          assert ({original:u_route.u_flush.done});
        end
      end
      if (ops_state == OPS_SWEEP) begin
        assert ((flush_state == FLUSH_SWEEP) || (flush_state == FLUSH_TABLES) && tables_start);
      end
      if ((flush_state == FLUSH_TABLES) && tables_start) begin
        assert ((release_count <= 1) && !release_pending);
      end
    end
  end
""",
        kind="proved equal at every output, assuming that the device answers only ops it took",
    ),
    # The search's pair flag is only taken up with a valid search, and the pipeline takes the
    # search's slot only at a FIND, whose search is valid in the same stage
    "M75": Proof(
        module="atc_free",
        kept=["atc_free_find", "atc_free_find_first"],
        seconds=900,
        registers={
            "u_find.summary_pair": "!reset_seen_q || {original:u_find.summary_valid}",
            "u_find.pick_pair": "!reset_seen_q || {original:u_find.pick_valid}",
            "u_find.word_bits": "!reset_seen_q || {original:u_find.word_valid}",
        },
        extra="""
  // Keep the search's stages in step with the pipeline's, once a reset has cleared both
  reg reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!{input:rst_n}) begin
      reset_seen_q <= 1'b1;
    end
  end

  always @* begin
    if (reset_seen_q) begin
      assert ({original:u_find.summary_valid} == ({original:s2_valid} && ({original:s2_op} == 4'd0)));
      assert ({original:u_find.pick_valid} == ({original:s3_valid} && ({original:s3_op} == 4'd0)));
      assert ({original:u_find.word_valid} == ({original:s4_valid} && ({original:s4_op} == 4'd0)));
    end
  end
""",
        kind="proved equal at every output",
    ),
    # The response's uncorrectable flag is written in every cycle after reset, and only the
    # planner reads it, with the response's valid. The update engine's commit sequencer takes
    # the same port but leaves the flag unread, so both readers are kept, the engine's route
    # with every sequencer that shares its interface ports.
    "M89": Proof(
        module="atc_top",
        kept=["atc_free", "atc_plan", "atc_plan_window", "atc_plan_find", "atc_shuf", "atc_shuf_route",
              "atc_shuf_ops", "atc_shuf_commit", "atc_shuf_move", "atc_shuf_flush", "atc_shuf_repair"],
        drop_undriven=True,
        seconds=900,
        registers={"u_free.rsp_uncorrectable_q": "{original:u_free.rsp_valid_q}"},
        kind="proved equal at every output",
    ),
    # The late-disable flag is loaded in the cycle after every entry, and read only from the
    # cycle after that, since the entry cycle itself takes the live enable
    "M97": Proof(
        module="atc_check_state",
        registers={"disabled_late_q": "!reset_seen_q || loaded_q"},
        extra="""
  // Note a reset, and the first load of the flag after it
  reg reset_seen_q = 1'b0;
  reg loaded_q = 1'b0;
  always @(posedge clk) begin
    if (!{input:rst_n}) begin
      reset_seen_q <= 1'b1;
      loaded_q <= 1'b0;
    end else if ({original:entered_q}) begin
      loaded_q <= 1'b1;
    end
  end

  always @* begin
    if (reset_seen_q && !loaded_q) begin
      assert (({original:step_q} == 3'd0) || {original:entered_q});
    end
  end
""",
        kind="proved equal at every output",
    ),
    # The start flag is loaded from the job start in every cycle out of reset, and the one cycle
    # in which the fault's reset value shows can only clear a mark that reset has already cleared
    "M105": Proof(
        module="atc_shuf_ops",
        registers={"target_start_q": "!reset_seen_q || ran_q"},
        extra="""
  // Note a reset, and the first cycle out of it
  reg reset_seen_q = 1'b0;
  reg ran_q = 1'b0;
  always @(posedge clk) begin
    if (!{input:rst_n}) begin
      reset_seen_q <= 1'b1;
      ran_q <= 1'b0;
    end else begin
      ran_q <= 1'b1;
    end
  end

  always @* begin
    if (reset_seen_q && !ran_q) begin
      assert (({original:state_q} == 4'd0) && !{original:mark_q});
    end
  end
""",
        kind="proved equal at every output",
    ),
    # The plan's extended flag is written as a command is taken, which is the only way out of
    # idle, and the update engine reads it only from a valid plan
    "M76": Proof(
        module="atc_top",
        kept=["atc_plan", "atc_shuf", "atc_shuf_cmd"],
        seconds=300,
        registers={"u_plan.extended_q": "{original:u_plan.state} != 5'd0"},
        kind="proved equal at every output",
    ),
    # The move takes the tail flag of a failed op only with the ops' done, which reset clears
    "M84": Proof(
        module="atc_shuf_route",
        whole=True,
        seconds=300,
        registers={"u_ops.failed_on_tail": "{original:u_ops.done}"},
        kind="proved equal at every output",
    ),
}

# Each copy is flattened, the modules not kept become ports (their inputs are outputs to
# compare, their outputs inputs shared by both copies) and every register becomes an output
READ = """read_slang --allow-toplevel-iface-ports {hierarchy}{macros} {files} --top {module} {parameters}
hierarchy -top {module}
blackbox A:top %n {keep}
prep -top {module}
"""

# The kept modules as read, for a row that drops their undriven outputs
READ_SAVE = """write_rtlil {side}_read.il
write_json {side}_read.json
"""

READ_AGAIN = """read_rtlil {side}_read.il
{drops}hierarchy -top {module}
"""

PREPARE = """flatten
{memories}select -write {side}.registers t:$*dff* %co:+[Q] w:* %i
expose -evert c:*
expose -dff
rename -top {side}
hierarchy -top {side}
write_rtlil {side}.il
write_json {side}.json
"""

PROOF_CONFIG = """[options]
mode prove
depth 2
timeout {timeout}

[engines]
smtbmc bitwuzla

[script]
read_rtlil original.il
read_rtlil mutant.il
read_verilog -formal -sv harness.v
prep -top atc_proof_harness

[files]
original.il
mutant.il
harness.v
"""


def local_wire(port):
    # Quote a wire name for a Yosys selection
    return port.replace("\\", "\\\\").replace("[", "\\[").replace("]", "\\]")


def local_name(port):
    # Turn a flattened port name into a plain identifier
    return re.sub(r"[^A-Za-z0-9_]", "_", port)


def port_list(folder, side):
    # Read the ports of one prepared copy, in order, with their direction and width
    module = json.loads((folder / f"{side}.json").read_text())["modules"][side]
    ports = [(name, info["direction"], len(info["bits"])) for name, info in module["ports"].items()]
    # The register list was written before the module took the side's name
    registers = [line.strip().split("/", 1)[1] for line in (folder / f"{side}.registers").read_text().splitlines()
                 if "/" in line]
    return ports, registers


def signal(text, ports, inputs):
    # Replace the row's signal names with the harness wires
    def replace(match):
        copy, name = match.group(1), match.group(2)
        if copy == "input":
            if name not in inputs:
                raise ValueError(f"no input {name}")
            return f"in_{local_name(name)}"
        if name not in ports:
            raise ValueError(f"no output or register {name}")
        return f"{copy}_{local_name(name)}"
    return re.sub(r"\{(original|mutant|input):([^}]+)\}", replace, text)


def undriven_outputs(path, top):
    # Name every output wire of a module below the top that no cell and no constant drives
    modules = json.loads(path.read_text())["modules"]
    names = []
    for name, module in modules.items():
        if name == top or module.get("attributes", {}).get("blackbox"):
            continue
        driven = set()
        for port in module["ports"].values():
            if port["direction"] == "input":
                driven.update(bit for bit in port["bits"] if isinstance(bit, int))
        for cell in module["cells"].values():
            for port, bits in cell["connections"].items():
                if cell.get("port_directions", {}).get(port) == "output":
                    driven.update(bit for bit in bits if isinstance(bit, int))
        # The front end ties an output that nothing assigns to x
        for port, info in module["ports"].items():
            if info["direction"] == "output" and all(bit == "x" or (isinstance(bit, int) and bit not in driven)
                                                     for bit in info["bits"]):
                names.append((name, port))
    return names


def harness(ident, proof, ports, registers):
    # Write the harness: shared inputs, both copies, and the comparisons
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    input_names = {name for name, _ in inputs}
    output_names = {name for name, _ in outputs}
    names = [local_name(name) for name, _ in inputs + outputs]
    if len(set(names)) != len(names):
        raise ValueError("two ports map to one harness name")
    for name in list(proof.registers) + list(proof.qualified):
        if name not in output_names:
            raise ValueError(f"{name} is neither an output nor a register")
    clock = [name for name, _ in inputs if name == "clk"]
    if not clock:
        raise ValueError("no clk input")

    lines = [f"// Proof of row {ident}, written by dv/mutants/proofs.py", "",
             "module atc_proof_harness ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] in_{local_name(name)}" for name, width in inputs))
    lines.append(");")
    lines.append("  wire clk = in_clk;")
    for copy in ["original", "mutant"]:
        for name, width in outputs:
            lines.append(f"  wire [{width - 1}:0] {copy}_{local_name(name)};")
    for copy in ["original", "mutant"]:
        connections = [f"      .\\{name} (in_{local_name(name)})" for name, _ in inputs]
        connections += [f"      .\\{name} ({copy}_{local_name(name)})" for name, _ in outputs]
        lines.append(f"  {copy} u_{copy} (")
        lines.append(",\n".join(connections))
        lines.append("  );")

    # Both copies start from the same state, and only a reset can tell them apart
    lines.append("  reg initial_q = 1'b1;")
    lines.append("  always @(posedge clk) initial_q <= 1'b0;")
    lines.append("  always @* begin")
    lines.append("    if (initial_q) begin")
    for name in registers:
        if name in output_names:
            lines.append(f"      assume (original_{local_name(name)} == mutant_{local_name(name)});")
    lines.append("    end")
    lines.append("  end")

    # Compare every output and register, those of the row under their conditions
    lines.append("  always @* begin")
    for name, _ in outputs:
        compare = f"original_{local_name(name)} == mutant_{local_name(name)}"
        condition = proof.registers.get(name) or proof.qualified.get(name)
        if condition:
            lines.append(f"    if ({signal(condition, output_names, input_names)}) assert ({compare});")
        else:
            lines.append(f"    assert ({compare});")
    lines.append("  end")
    if proof.extra:
        lines.append(signal(proof.extra, output_names, input_names))
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def prove(ident, folder, gold, gate, macros, log):
    # Return True only for a full proof. A tool that is missing or fails, a time-out or an
    # undecided induction is no proof.
    try:
        return run_proof(ident, folder, gold, gate, macros, log)
    except (OSError, ValueError, KeyError, subprocess.SubprocessError) as error:
        log.append(f"proof did not run: {error!r}")
        return False


def run_proof(ident, folder, gold, gate, macros, log):
    # Prepare both copies, write the harness and run the proof
    proof = PROOFS[ident]
    folder.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    keep = " ".join(f"{name} %d {name}$* %d" for name in [proof.module] + proof.kept)
    for side, files in [("original", gold), ("mutant", gate)]:
        parameters = " ".join(f"-G {name}={value}" for name, value in proof.parameters.items())
        read = READ.format(hierarchy="" if proof.whole else "--keep-hierarchy ", macros=macros,
                           files=" ".join(files), module=proof.module, parameters=parameters, keep=keep)
        prepare = PREPARE.format(memories="memory_map\n" if proof.whole or proof.drop_undriven else "",
                                 side=side)
        steps = [(f"{side}.ys", read + prepare)]
        if proof.drop_undriven:
            steps = [(f"{side}_read.ys", read + READ_SAVE.format(side=side)), (f"{side}.ys", None)]
        for script, text in steps:
            if text is None:
                # Take the port flag off the outputs that their own module leaves undriven
                drops = undriven_outputs(folder / f"{side}_read.json", proof.module)
                lines = "".join(f"delete -output {module}/{local_wire(port)}\n" for module, port in drops)
                text = READ_AGAIN.format(side=side, module=proof.module, drops=lines) + prepare
            (folder / script).write_text(text)
            result = subprocess.run(["yosys", "-q", "-l", f"{script[:-3]}.log", script], cwd=folder,
                                    capture_output=True, text=True,
                                    timeout=max(1, proof.seconds - (time.monotonic() - start)))
            if result.returncode != 0:
                log.append(f"{side}: preparation failed\n{result.stdout}{result.stderr}")
                return False
    original_ports, registers = port_list(folder, "original")
    mutant_ports, _ = port_list(folder, "mutant")
    if original_ports != mutant_ports:
        log.append("the two copies have different ports after preparation")
        return False
    (folder / "harness.v").write_text(harness(ident, proof, original_ports, registers))

    remaining = max(1, int(proof.seconds - (time.monotonic() - start)))
    (folder / "proof.sby").write_text(PROOF_CONFIG.format(timeout=remaining))
    result = subprocess.run(["sby", "-f", "proof.sby"], cwd=folder, capture_output=True, text=True,
                            timeout=remaining + 10)
    log.append(result.stdout + result.stderr)
    log.append(f"proof took {time.monotonic() - start:.0f} s")
    return (result.returncode == 0 and "DONE (PASS" in result.stdout
            and "successful proof by k-induction" in result.stdout)
