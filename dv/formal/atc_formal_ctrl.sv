// Formal drive of a RAM unit's control ports

module atc_formal_ctrl
  import atc_pkg::*;
(
    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input logic                               walk_req_valid,
    input atc_walk_ram_e                      walk_req_ram,
    input logic            [  WALK_ROW_W-1:0] walk_req_row,
    input logic                               fault_rec_ready,

    atc_region_if.csr  region,
    atc_walk_if.walker walk,
    atc_fault_if.sink  fault
);

  // Started, scrub off, no region degraded
  assign region.cfg = region_cfg;
  assign region.global_fail_action = '0;
  assign region.device_latency = '0;
  assign region.started = 1'b1;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;

  // Walk requests and fault readiness from free inputs
  assign walk.req_valid = walk_req_valid;
  assign walk.req_ram = walk_req_ram;
  assign walk.req_row = walk_req_row;
  assign fault.rec_ready = fault_rec_ready;

endmodule
