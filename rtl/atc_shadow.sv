// Shadow state

module atc_shadow
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH  = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic                clk,
    input logic                rst_n,
          atc_shadow_if.server check_port,
          atc_shadow_if.server shuf_port,
          atc_shadow_if.server scrub_port,
          atc_walk_if.owner    walk,
          atc_action_if.bank   action,
          atc_region_if.unit   region,
          atc_init_if.shadow   init,
          atc_fault_if.source  fault
);

  localparam int SWEEP_COUNT = (SLOT_COUNT > HANDLE_COUNT) ? SLOT_COUNT : HANDLE_COUNT;
  localparam int SWEEP_W = $clog2(SWEEP_COUNT);
  localparam int ENTRY_W = 1 + REGION_W + HANDLE_W + PRIORITY_W + NODE_W + ACTION_W + 2 * KEY_WIDTH;
  localparam int WORD_COUNT = (ENTRY_W + 63) / 64;

  logic                  sweep_active_q;
  logic                  init_done_q;
  logic                  port_open;
  logic [   SWEEP_W-1:0] sweep_index_q;
  logic                  sweep_entry;
  logic                  sweep_handle;

  logic                  entry_ecc_valid;
  logic [WORD_COUNT-1:0] entry_ecc_corrected;
  logic [WORD_COUNT-1:0] entry_ecc_uncorrectable;
  logic [    SLOT_W-1:0] entry_ecc_slot;
  logic                  entry_ecc_region_known;
  logic [  REGION_W-1:0] entry_ecc_region;
  logic                  handle_ecc_valid;
  logic                  handle_ecc_corrected;
  logic                  handle_ecc_uncorrectable;
  logic [  HANDLE_W-1:0] handle_ecc_index;
  logic                  action_ecc_corrected;

  // Sweep every word with the zero codeword after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q <= '0;
      init_done_q <= 1'b0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == SWEEP_W'(SWEEP_COUNT - 1)) begin
        sweep_active_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign sweep_entry = sweep_active_q && (32'(sweep_index_q) < SLOT_COUNT);
  assign sweep_handle = sweep_active_q && (32'(sweep_index_q) < HANDLE_COUNT);
  assign init.shadow_done = init_done_q;

  // Take no request while in reset, including its first cycle
  assign port_open = init_done_q && rst_n;

  // Shadow entries
  atc_shadow_entry #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_entry (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (port_open),
      .sweep_write      (sweep_entry),
      .sweep_slot       (SLOT_W'(sweep_index_q)),
      .check_port       (check_port),
      .shuf_port        (shuf_port),
      .ecc_valid        (entry_ecc_valid),
      .ecc_corrected    (entry_ecc_corrected),
      .ecc_uncorrectable(entry_ecc_uncorrectable),
      .ecc_slot         (entry_ecc_slot),
      .ecc_region_known (entry_ecc_region_known),
      .ecc_region       (entry_ecc_region)
  );

  // Handle map
  atc_shadow_handle #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_handle (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (port_open),
      .sweep_write      (sweep_handle),
      .sweep_handle     (HANDLE_W'(sweep_index_q)),
      .check_port       (check_port),
      .shuf_port        (shuf_port),
      .ecc_valid        (handle_ecc_valid),
      .ecc_corrected    (handle_ecc_corrected),
      .ecc_uncorrectable(handle_ecc_uncorrectable),
      .ecc_handle       (handle_ecc_index)
  );

  // Action bank
  atc_shadow_action #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_action (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_write  (sweep_entry),
      .sweep_slot   (SLOT_W'(sweep_index_q)),
      .action       (action),
      .ecc_corrected(action_ecc_corrected)
  );

  // Events, records and degrade requests
  atc_shadow_report #(
      .SLOT_COUNT(SLOT_COUNT),
      .WORD_COUNT(WORD_COUNT)
  ) u_report (
      .clk                 (clk),
      .rst_n               (rst_n),
      .entry_valid         (entry_ecc_valid),
      .entry_corrected     (entry_ecc_corrected),
      .entry_uncorrectable (entry_ecc_uncorrectable),
      .entry_slot          (entry_ecc_slot),
      .entry_region_known  (entry_ecc_region_known),
      .entry_region        (entry_ecc_region),
      .handle_valid        (handle_ecc_valid),
      .handle_corrected    (handle_ecc_corrected),
      .handle_uncorrectable(handle_ecc_uncorrectable),
      .handle_index        (handle_ecc_index),
      .action_corrected    (action_ecc_corrected),
      .fault               (fault)
  );

  // Hold the scrub and ECC walk ports idle until the scrub is built
  assign scrub_port.entry_req_ready = 1'b0;
  assign scrub_port.entry_rsp_valid = 1'b0;
  assign scrub_port.entry_rsp_uncorrectable = 1'b0;
  assign scrub_port.entry_rsp_entry_valid = 1'b0;
  assign scrub_port.entry_rsp_region = '0;
  assign scrub_port.entry_rsp_key = '0;
  assign scrub_port.entry_rsp_mask = '0;
  assign scrub_port.entry_rsp_action = '0;
  assign scrub_port.entry_rsp_handle = '0;
  assign scrub_port.entry_rsp_priority = '0;
  assign scrub_port.entry_rsp_node = '0;
  assign scrub_port.handle_req_ready = 1'b0;
  assign scrub_port.handle_rsp_valid = 1'b0;
  assign scrub_port.handle_rsp_uncorrectable = 1'b0;
  assign scrub_port.handle_rsp_mapped = 1'b0;
  assign scrub_port.handle_rsp_slot = '0;
  assign scrub_port.flush_req_ready = 1'b0;
  assign scrub_port.flush_rsp_valid = 1'b0;
  assign scrub_port.flush_rsp_rebuilt = 1'b0;
  assign walk.req_ready = 1'b0;
  assign walk.rsp_valid = 1'b0;
  assign walk.rsp_corrected = 1'b0;
  assign walk.rsp_uncorrectable = 1'b0;
  assign walk.rsp_dropped = 1'b0;
  logic unused_scrub;
  assign unused_scrub = ^{
    scrub_port.entry_req_valid,
    scrub_port.entry_req_write,
    scrub_port.entry_req_slot,
    scrub_port.entry_wr_valid,
    scrub_port.entry_wr_region,
    scrub_port.entry_wr_key,
    scrub_port.entry_wr_mask,
    scrub_port.entry_wr_action,
    scrub_port.entry_wr_handle,
    scrub_port.entry_wr_priority,
    scrub_port.entry_wr_node,
    scrub_port.handle_req_valid,
    scrub_port.handle_req_write,
    scrub_port.handle_req_handle,
    scrub_port.handle_wr_mapped,
    scrub_port.handle_wr_slot,
    scrub_port.flush_req_valid,
    scrub_port.flush_req_region,
    walk.req_valid,
    walk.req_ram,
    walk.req_row
  };

endmodule
