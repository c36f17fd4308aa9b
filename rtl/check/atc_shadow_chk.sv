// Shadow port checker

module atc_shadow_chk
  import atc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          atc_shadow_if.server check_port,
          atc_shadow_if.server shuf_port,
          atc_action_if.bank   action,
          atc_init_if.shadow   init,
          atc_fault_if.source  fault
);

  localparam int RSP_LATENCY = 2;

  // Hold a request until it is taken
  property p_hold(valid, ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_stable(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  // Answer every read exactly once at the fixed latency
  property p_answer(valid, ready, write, rsp_valid);
    @(posedge clk) disable iff (!rst_n) valid && ready && !write |-> ##RSP_LATENCY rsp_valid;
  endproperty

  property p_asked(valid, ready, write, rsp_valid);
    @(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(
        valid && ready && !write, RSP_LATENCY
    );
  endproperty

  // Entry ports
  a_check_entry_hold :
  assert property (p_hold(check_port.entry_req_valid, check_port.entry_req_ready));
  a_shuf_entry_hold :
  assert property (p_hold(shuf_port.entry_req_valid, shuf_port.entry_req_ready));
  a_check_entry_stable :
  assert property (p_stable(
      check_port.entry_req_valid,
      check_port.entry_req_ready,
      {
        check_port.entry_req_write,
        check_port.entry_req_slot,
        check_port.entry_wr_valid,
        check_port.entry_wr_region,
        check_port.entry_wr_key,
        check_port.entry_wr_mask,
        check_port.entry_wr_action,
        check_port.entry_wr_handle,
        check_port.entry_wr_priority,
        check_port.entry_wr_node
      }
  ));
  a_shuf_entry_stable :
  assert property (p_stable(
      shuf_port.entry_req_valid,
      shuf_port.entry_req_ready,
      {
        shuf_port.entry_req_write,
        shuf_port.entry_req_slot,
        shuf_port.entry_wr_valid,
        shuf_port.entry_wr_region,
        shuf_port.entry_wr_key,
        shuf_port.entry_wr_mask,
        shuf_port.entry_wr_action,
        shuf_port.entry_wr_handle,
        shuf_port.entry_wr_priority,
        shuf_port.entry_wr_node
      }
  ));
  a_check_entry_answer :
  assert property (p_answer(
      check_port.entry_req_valid,
      check_port.entry_req_ready,
      check_port.entry_req_write,
      check_port.entry_rsp_valid
  ));
  a_shuf_entry_answer :
  assert property (p_answer(
      shuf_port.entry_req_valid,
      shuf_port.entry_req_ready,
      shuf_port.entry_req_write,
      shuf_port.entry_rsp_valid
  ));
  a_check_entry_asked :
  assert property (p_asked(
      check_port.entry_req_valid,
      check_port.entry_req_ready,
      check_port.entry_req_write,
      check_port.entry_rsp_valid
  ));
  a_shuf_entry_asked :
  assert property (p_asked(
      shuf_port.entry_req_valid,
      shuf_port.entry_req_ready,
      shuf_port.entry_req_write,
      shuf_port.entry_rsp_valid
  ));

  // Handle map ports
  a_check_handle_hold :
  assert property (p_hold(check_port.handle_req_valid, check_port.handle_req_ready));
  a_shuf_handle_hold :
  assert property (p_hold(shuf_port.handle_req_valid, shuf_port.handle_req_ready));
  a_check_handle_stable :
  assert property (p_stable(
      check_port.handle_req_valid,
      check_port.handle_req_ready,
      {
        check_port.handle_req_write,
        check_port.handle_req_handle,
        check_port.handle_wr_mapped,
        check_port.handle_wr_slot
      }
  ));
  a_shuf_handle_stable :
  assert property (p_stable(
      shuf_port.handle_req_valid,
      shuf_port.handle_req_ready,
      {
        shuf_port.handle_req_write,
        shuf_port.handle_req_handle,
        shuf_port.handle_wr_mapped,
        shuf_port.handle_wr_slot
      }
  ));
  a_check_handle_answer :
  assert property (p_answer(
      check_port.handle_req_valid,
      check_port.handle_req_ready,
      check_port.handle_req_write,
      check_port.handle_rsp_valid
  ));
  a_shuf_handle_answer :
  assert property (p_answer(
      shuf_port.handle_req_valid,
      shuf_port.handle_req_ready,
      shuf_port.handle_req_write,
      shuf_port.handle_rsp_valid
  ));
  a_check_handle_asked :
  assert property (p_asked(
      check_port.handle_req_valid,
      check_port.handle_req_ready,
      check_port.handle_req_write,
      check_port.handle_rsp_valid
  ));
  a_shuf_handle_asked :
  assert property (p_asked(
      shuf_port.handle_req_valid,
      shuf_port.handle_req_ready,
      shuf_port.handle_req_write,
      shuf_port.handle_rsp_valid
  ));

  // Grant one port at a time, none during the init sweep
  a_entry_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(check_port.entry_req_ready && shuf_port.entry_req_valid));
  a_handle_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(check_port.handle_req_ready && shuf_port.handle_req_valid));
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init.shadow_done |-> !(check_port.entry_req_ready || shuf_port.entry_req_ready ||
                              check_port.handle_req_ready || shuf_port.handle_req_ready));

  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  a_init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n || (reset_history_q != 2'b11)) init.shadow_done |=> init.shadow_done);

  // Keep ready low in reset, and every valid from its second cycle
  a_reset_no_ready :
  assert property (@(posedge clk) !rst_n |-> !(check_port.entry_req_ready ||
      shuf_port.entry_req_ready || check_port.handle_req_ready || shuf_port.handle_req_ready));
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> rst_n || !(init.shadow_done || fault.rec_valid ||
      check_port.entry_rsp_valid || shuf_port.entry_rsp_valid || check_port.handle_rsp_valid ||
      shuf_port.handle_rsp_valid));

  // Use the action bank only after the sweep
  a_action_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init.shadow_done |-> !(action.wr_valid || action.rd_valid));

  // Hold a fault record until it is taken
  a_fault_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault.rec_valid && !fault.rec_ready |=> fault.rec_valid && $stable(
      fault.rec
  ));

endmodule
