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
  localparam int ENTRY_W = 1 + REGION_W + HANDLE_W + PRIORITY_W + NODE_W + ACTION_W + 2 * KEY_WIDTH + 1;
  localparam int WORD_COUNT = (ENTRY_W + 63) / 64;

  logic               sweep_active_q;
  logic               init_done_q;
  logic               port_open;
  logic [SWEEP_W-1:0] sweep_index_q;
  logic               sweep_entry;
  logic               sweep_handle;

  localparam int ROW_W = WORD_COUNT * 64;
  localparam int MAP_W = 1 + SLOT_W;

  logic                  entry_ecc_valid;
  logic [WORD_COUNT-1:0] entry_ecc_corrected;
  logic [WORD_COUNT-1:0] entry_ecc_uncorrectable;
  logic [    SLOT_W-1:0] entry_ecc_slot;
  logic                  entry_ecc_region_known;
  logic [  REGION_W-1:0] entry_ecc_region;
  logic                  entry_ecc_written;
  logic [    SLOT_W-1:0] entry_ecc_written_slot;
  logic                  handle_ecc_valid;
  logic                  handle_ecc_repair;
  logic                  handle_ecc_corrected;
  logic                  handle_ecc_uncorrectable;
  logic [  HANDLE_W-1:0] handle_ecc_index;
  logic                  action_ecc_corrected;
  logic                  action_lookup_uncorrectable;
  logic                  backlog_high;
  logic                  port_hold;

  // Entry and handle RAM reads as decoded
  logic [     ROW_W-1:0] entry_read_row;
  logic [WORD_COUNT-1:0] entry_read_corrected;
  logic [WORD_COUNT-1:0] entry_read_uncorrectable;
  logic                  entry_read_valid;
  logic [  HANDLE_W-1:0] entry_read_handle;
  logic [     MAP_W-1:0] handle_read_data;
  logic                  handle_read_corrected;
  logic                  handle_read_uncorrectable;
  logic                  action_read_corrected;
  logic                  action_read_uncorrectable;

  // Flush sweep
  logic                  flush_busy;
  logic                  flush_entry_req;
  logic                  flush_entry_write;
  logic [    SLOT_W-1:0] flush_entry_slot;
  logic [     ROW_W-1:0] flush_entry_wdata;
  logic                  flush_handle_req;
  logic                  flush_handle_write;
  logic [  HANDLE_W-1:0] flush_handle_index;
  logic [     MAP_W-1:0] flush_handle_wdata;
  logic                  flush_action_write;
  logic [    SLOT_W-1:0] flush_action_slot;

  // ECC walk
  logic                  walk_busy;
  logic                  walk_active;
  logic                  walk_entry_req;
  logic                  walk_entry_write;
  logic [    SLOT_W-1:0] walk_entry_slot;
  logic [     ROW_W-1:0] walk_entry_wdata;
  logic                  walk_handle_req;
  logic                  walk_handle_write;
  logic [  HANDLE_W-1:0] walk_handle_index;
  logic [     MAP_W-1:0] walk_handle_wdata;
  logic                  walk_action_read;
  logic                  walk_action_write;
  logic [    SLOT_W-1:0] walk_action_slot;
  logic [  ACTION_W-1:0] walk_action_data;
  logic                  walk_action_fault;
  logic [    SLOT_W-1:0] walk_action_fault_slot;
  logic                  walk_action_fault_known;
  logic [  REGION_W-1:0] walk_action_fault_region;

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

  // Hold the ports while a sweep or walk owns the RAMs, or while the ECC tallies catch up
  assign port_hold = flush_busy || walk_busy || backlog_high;

  // Region flush sweeps on the shuffler's port
  atc_shadow_flush #(
      .SLOT_COUNT(SLOT_COUNT),
      .WORD_COUNT(WORD_COUNT)
  ) u_flush (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done_q),
      .pause               (backlog_high),
      .walk_active         (walk_active),
      .req_valid           (shuf_port.flush_req_valid),
      .req_ready           (shuf_port.flush_req_ready),
      .req_region          (shuf_port.flush_req_region),
      .rsp_valid           (shuf_port.flush_rsp_valid),
      .rsp_rebuilt         (shuf_port.flush_rsp_rebuilt),
      .region_cfg          (region.cfg),
      .busy                (flush_busy),
      .entry_req           (flush_entry_req),
      .entry_write         (flush_entry_write),
      .entry_slot          (flush_entry_slot),
      .entry_wdata         (flush_entry_wdata),
      .entry_uncorrectable (entry_read_uncorrectable),
      .entry_valid         (entry_read_valid),
      .entry_handle        (entry_read_handle),
      .handle_req          (flush_handle_req),
      .handle_write        (flush_handle_write),
      .handle_index        (flush_handle_index),
      .handle_wdata        (flush_handle_wdata),
      .handle_rdata        (handle_read_data),
      .handle_uncorrectable(handle_read_uncorrectable),
      .action_busy         (action.wr_valid),
      .action_write        (flush_action_write),
      .action_slot         (flush_action_slot)
  );

  // ECC walk of the entries, the handle map and the action bank
  atc_shadow_walk #(
      .SLOT_COUNT(SLOT_COUNT),
      .WORD_COUNT(WORD_COUNT)
  ) u_walk (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done_q),
      .pause                    (backlog_high),
      .flush_busy               (flush_busy),
      .flush_request            (shuf_port.flush_req_valid),
      .walk                     (walk),
      .busy                     (walk_busy),
      .active                   (walk_active),
      .region_cfg               (region.cfg),
      .entry_req                (walk_entry_req),
      .entry_write              (walk_entry_write),
      .entry_slot               (walk_entry_slot),
      .entry_wdata              (walk_entry_wdata),
      .entry_rdata              (entry_read_row),
      .entry_corrected          (entry_read_corrected),
      .entry_uncorrectable      (entry_read_uncorrectable),
      .handle_req               (walk_handle_req),
      .handle_write             (walk_handle_write),
      .handle_index             (walk_handle_index),
      .handle_wdata             (walk_handle_wdata),
      .handle_rdata             (handle_read_data),
      .handle_corrected         (handle_read_corrected),
      .handle_uncorrectable     (handle_read_uncorrectable),
      .lookup_read              (action.rd_valid),
      .action_write             (action.wr_valid),
      .action_write_slot        (action.wr_slot),
      .action_walk_read         (walk_action_read),
      .action_walk_write        (walk_action_write),
      .action_walk_slot         (walk_action_slot),
      .action_walk_data         (walk_action_data),
      .action_rdata             (action.rd_action),
      .action_corrected         (action_read_corrected),
      .action_uncorrectable     (action_read_uncorrectable),
      .action_fault             (walk_action_fault),
      .action_fault_slot        (walk_action_fault_slot),
      .action_fault_region_known(walk_action_fault_known),
      .action_fault_region      (walk_action_fault_region)
  );

  // Shadow entries
  atc_shadow_entry #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_entry (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (port_open),
      .hold              (port_hold),
      .sweep_write       (sweep_entry),
      .sweep_slot        (SLOT_W'(sweep_index_q)),
      .check_port        (check_port),
      .shuf_port         (shuf_port),
      .scrub_port        (scrub_port),
      .maint_req         (flush_entry_req || walk_entry_req),
      .maint_write       (flush_busy ? flush_entry_write : walk_entry_write),
      .maint_slot        (flush_busy ? flush_entry_slot : walk_entry_slot),
      .maint_wdata       (flush_busy ? flush_entry_wdata : walk_entry_wdata),
      .read_row          (entry_read_row),
      .read_corrected    (entry_read_corrected),
      .read_uncorrectable(entry_read_uncorrectable),
      .read_entry_valid  (entry_read_valid),
      .read_handle       (entry_read_handle),
      .ecc_valid         (entry_ecc_valid),
      .ecc_corrected     (entry_ecc_corrected),
      .ecc_uncorrectable (entry_ecc_uncorrectable),
      .ecc_slot          (entry_ecc_slot),
      .ecc_region_known  (entry_ecc_region_known),
      .ecc_region        (entry_ecc_region),
      .ecc_written       (entry_ecc_written),
      .ecc_written_slot  (entry_ecc_written_slot)
  );

  // Handle map
  atc_shadow_handle #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_handle (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (port_open),
      .hold              (port_hold),
      .sweep_write       (sweep_handle),
      .sweep_handle      (HANDLE_W'(sweep_index_q)),
      .check_port        (check_port),
      .shuf_port         (shuf_port),
      .maint_req         (flush_handle_req || walk_handle_req),
      .maint_write       (flush_busy ? flush_handle_write : walk_handle_write),
      .maint_repair      (flush_busy),
      .maint_handle      (flush_busy ? flush_handle_index : walk_handle_index),
      .maint_wdata       (flush_busy ? flush_handle_wdata : walk_handle_wdata),
      .read_data         (handle_read_data),
      .read_corrected    (handle_read_corrected),
      .read_uncorrectable(handle_read_uncorrectable),
      .ecc_valid         (handle_ecc_valid),
      .ecc_repair        (handle_ecc_repair),
      .ecc_corrected     (handle_ecc_corrected),
      .ecc_uncorrectable (handle_ecc_uncorrectable),
      .ecc_handle        (handle_ecc_index)
  );

  // Action bank
  atc_shadow_action #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_action (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sweep_write             (sweep_entry),
      .sweep_slot              (SLOT_W'(sweep_index_q)),
      .action                  (action),
      .flush_write             (flush_action_write),
      .flush_slot              (flush_action_slot),
      .walk_read               (walk_action_read),
      .walk_read_slot          (walk_action_slot),
      .walk_write              (walk_action_write),
      .walk_write_slot         (walk_action_slot),
      .walk_write_action       (walk_action_data),
      .read_corrected          (action_read_corrected),
      .read_uncorrectable      (action_read_uncorrectable),
      .ecc_corrected           (action_ecc_corrected),
      .ecc_lookup_uncorrectable(action_lookup_uncorrectable)
  );

  // Events, records and degrade requests
  atc_shadow_report #(
      .SLOT_COUNT(SLOT_COUNT),
      .WORD_COUNT(WORD_COUNT)
  ) u_report (
      .clk                 (clk),
      .rst_n               (rst_n),
      .region_cfg          (region.cfg),
      .region_degraded     (region.degraded),
      .entry_valid         (entry_ecc_valid),
      .entry_corrected     (entry_ecc_corrected),
      .entry_uncorrectable (entry_ecc_uncorrectable),
      .entry_slot          (entry_ecc_slot),
      .entry_region_known  (entry_ecc_region_known),
      .entry_region        (entry_ecc_region),
      .entry_written       (entry_ecc_written),
      .entry_written_slot  (entry_ecc_written_slot),
      .handle_valid        (handle_ecc_valid),
      .handle_repair       (handle_ecc_repair),
      .handle_corrected    (handle_ecc_corrected),
      .handle_uncorrectable(handle_ecc_uncorrectable),
      .handle_index        (handle_ecc_index),
      .action_corrected    (action_ecc_corrected),
      .action_uncorrectable(walk_action_fault),
      .lookup_uncorrectable(action_lookup_uncorrectable),
      .action_slot         (walk_action_fault_slot),
      .action_region_known (walk_action_fault_known),
      .action_region       (walk_action_fault_region),
      .backlog_high        (backlog_high),
      .fault               (fault)
  );

  // The scrub port reads entries only, and the flush runs on the shuffler's port
  assign scrub_port.handle_req_ready = 1'b0;
  assign scrub_port.handle_rsp_valid = 1'b0;
  assign scrub_port.handle_rsp_uncorrectable = 1'b0;
  assign scrub_port.handle_rsp_mapped = 1'b0;
  assign scrub_port.handle_rsp_slot = '0;
  assign scrub_port.flush_req_ready = 1'b0;
  assign scrub_port.flush_rsp_valid = 1'b0;
  assign scrub_port.flush_rsp_rebuilt = 1'b0;
  assign check_port.flush_req_ready = 1'b0;
  assign check_port.flush_rsp_valid = 1'b0;
  assign check_port.flush_rsp_rebuilt = 1'b0;

  logic unused_flush_requests;
  assign unused_flush_requests = ^{
    scrub_port.handle_req_valid,
    scrub_port.handle_req_write,
    scrub_port.handle_req_handle,
    scrub_port.handle_wr_mapped,
    scrub_port.handle_wr_slot,
    scrub_port.flush_req_valid,
    scrub_port.flush_req_region,
    check_port.flush_req_valid,
    check_port.flush_req_region
  };

endmodule
