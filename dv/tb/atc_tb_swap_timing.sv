// SWAP timing monitor

module atc_tb_swap_timing
  import atc_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        exec_busy,
    input logic        exec_swap,
    input logic        swap_commit,
    input logic        cpl_valid,
    input logic        cpl_ready,
    input atc_opcode_e cpl_opcode
);

  // The plan's budget from entering the execute stage to the swap point
  localparam int COMMIT_BUDGET = 8;

  logic exec_busy_q;
  logic in_swap;
  logic committed;
  int   entry_cycle;
  int   cycle;
  int   worst_commit;
  int   worst_completion;
  int   offset;

  // Count cycles and find each SWAP's entry, commit and completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_busy_q <= 1'b0;
      in_swap <= 1'b0;
      committed <= 1'b0;
      cycle <= 0;
      worst_commit <= 0;
      worst_completion <= 0;
    end else begin
      cycle <= cycle + 1;
      exec_busy_q <= exec_busy;
      // Count from the entry cycle, the one before exec.busy rises
      if (exec_busy && !exec_busy_q) begin
        entry_cycle <= cycle - 1;
        in_swap <= exec_swap;
        committed <= 1'b0;
      end
      if (swap_commit) begin
        committed <= 1'b1;
        if (cycle - entry_cycle > worst_commit) begin
          worst_commit <= cycle - entry_cycle;
          $display(
              "SWAP timing: commit %0d cycles after entering the execute stage, swap point %0d",
              cycle - entry_cycle, cycle - entry_cycle + 1);
        end
      end
      if (cpl_valid && cpl_ready && (cpl_opcode == OPC_SWAP) && committed &&
          (cycle - entry_cycle > worst_completion)) begin
        worst_completion <= cycle - entry_cycle;
        $display("SWAP timing: completion handed over %0d cycles after entering the execute stage",
                 cycle - entry_cycle);
      end
    end
  end


  // Commit within the budget, and only for a SWAP in the execute stage
  assign offset = cycle - entry_cycle;

  a_swap_commit_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_commit |-> in_swap && exec_busy && (offset + 1 <= COMMIT_BUDGET))
  else $error("SWAP committed %0d cycles after entering the execute stage", $sampled(offset));

endmodule
