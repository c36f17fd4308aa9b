// Check unit checker

module atc_check_chk
  import atc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          atc_desc_if.sink     desc,
          atc_cmd_if.source    cmd,
          atc_shadow_if.client shadow,
          atc_exec_if.check    exec,
    input logic                held_take
);

  localparam int HANDLE_RSP_LATENCY = 2;

  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;
  logic       checks_off;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  assign checks_off = !rst_n || (reset_history_q != 2'b11);

  logic issued_q;
  logic handle_outstanding_q;

  // Track the command handed on in this execute period
  always_ff @(posedge clk) begin
    if (!rst_n || !exec.busy) begin
      issued_q <= 1'b0;
    end else if (cmd.valid && cmd.ready) begin
      issued_q <= 1'b1;
    end
  end

  // Track the one handle map read in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handle_outstanding_q <= 1'b0;
    end else if (shadow.handle_req_valid && shadow.handle_req_ready) begin
      handle_outstanding_q <= 1'b1;
    end else if (shadow.handle_rsp_valid) begin
      handle_outstanding_q <= 1'b0;
    end
  end

  // Descriptor stream
  a_desc_hold :
  assert property (@(posedge clk) disable iff (checks_off) desc.valid && !desc.ready |=> desc.valid);
  a_desc_stable :
  assert property (@(posedge clk) disable iff (checks_off) desc.valid && !desc.ready |=> $stable(
      {desc.index, desc.fetch_error, desc.desc}
  ));

  // Command stream
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid && !cmd.ready |=> cmd.valid);
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid && !cmd.ready |=> $stable(
      {
        cmd.index,
        cmd.opcode,
        cmd.reason,
        cmd.region,
        cmd.acl,
        cmd.handle_field,
        cmd.handle,
        cmd.rule_priority,
        cmd.action,
        cmd.key,
        cmd.mask,
        cmd.prefix,
        cmd.prefix_len,
        cmd.slot
      }
  ));

  // Execute stage occupancy
  a_busy_until_done :
  assert property (@(posedge clk) disable iff (checks_off) exec.busy && !exec.done |=> exec.busy);
  a_busy_ends_on_done :
  assert property (@(posedge clk) disable iff (checks_off) $fell(exec.busy) |-> $past(exec.done));
  a_region_stable :
  assert property (@(posedge clk) disable iff (checks_off) exec.busy |=> !exec.busy || $stable(
      exec.region
  ));
  a_done_while_busy :
  assert property (@(posedge clk) disable iff (checks_off) exec.done |-> exec.busy && issued_q);
  a_cmd_while_busy :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid |-> exec.busy);
  a_one_cmd_per_period :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid |-> !issued_q);
  a_enter_when_empty :
  assert property (@(posedge clk) disable iff (checks_off) held_take |-> !exec.busy);

  // Shadow use: handle map reads only, one at a time
  a_no_entry_port :
  assert property (@(posedge clk) disable iff (checks_off) !shadow.entry_req_valid);
  a_no_handle_write :
  assert property (@(posedge clk) disable iff (checks_off)
      !(shadow.handle_req_valid && shadow.handle_req_write));
  a_handle_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow.handle_req_valid && !shadow.handle_req_ready |=> shadow.handle_req_valid &&
      $stable(
      shadow.handle_req_handle
  ));
  a_handle_single :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow.handle_req_valid |-> !handle_outstanding_q);
  a_handle_rsp_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow.handle_rsp_valid |-> handle_outstanding_q);
  a_handle_rsp_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow.handle_req_valid && shadow.handle_req_ready |-> ##HANDLE_RSP_LATENCY
      shadow.handle_rsp_valid);

  // Keep ready low in reset, and every valid from its second cycle
  a_reset_no_ready :
  assert property (@(posedge clk) !rst_n |-> !desc.ready);
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> rst_n || !(cmd.valid || exec.busy ||
      shadow.handle_req_valid));

endmodule
