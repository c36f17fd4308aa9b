// Update engine table swap and batch events

module atc_shuf_swap
  import atc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Plan taken at plan_start
    input logic           plan_start,
    input atc_opcode_e    plan_opcode,
    input atc_reason_e    plan_reason,
    input logic           plan_batch_named,
    input atc_table_map_t plan_table_map,
    input atc_table_map_t current_map,

    // Command under work, and its completion offer
    input atc_opcode_e                opcode,
    input atc_reason_e                reason,
    input logic        [REGION_W-1:0] region,
    input logic                       completing,

    // Outcome of a SWAP, one cycle after its start
    output logic           commit,
    output logic           unchanged,
    output atc_table_map_t table_map,

    // Batch-error flag events, in the first cycle of the completion offer
    output logic [REGION_COUNT-1:0] batch_set,
    output logic [REGION_COUNT-1:0] batch_clear
);

  logic                              swap_start;
  logic                              map_differs;
  logic                              commit_q;
  logic                              unchanged_q;
  atc_table_map_t                    table_map_q;
  logic                              batch_named_q;
  logic                              completing_q;
  logic                              offer_first;
  logic           [REGION_COUNT-1:0] region_bit;

  assign swap_start  = plan_start && (plan_opcode == OPC_SWAP) && (plan_reason == RSN_OK);
  assign map_differs = (plan_table_map != current_map);

  // Decide the SWAP against the map in force at its start. Only a SWAP's own commit changes the
  // map, so the decision holds until the commit one cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      unchanged_q <= 1'b0;
      table_map_q <= TABLE_MAP_IDENTITY;
      batch_named_q <= 1'b0;
      completing_q <= 1'b0;
    end else begin
      commit_q <= swap_start && map_differs;
      unchanged_q <= swap_start && !map_differs;
      completing_q <= completing;
      if (swap_start) begin
        table_map_q <= plan_table_map;
      end
      if (plan_start) begin
        batch_named_q <= plan_batch_named;
      end
    end
  end

  assign commit = commit_q && rst_n;
  assign unchanged = unchanged_q;
  assign table_map = table_map_q;

  // Raise the events as the completion is first offered. An extended command and its
  // EXTENSION are offered back to back, so they raise them once.
  assign offer_first = rst_n && completing && !completing_q;

  always_comb begin
    region_bit = '0;
    region_bit[region] = 1'b1;
  end

  // Set every flag on a lost descriptor, whose region is unknown
  always_comb begin
    batch_set   = '0;
    batch_clear = '0;
    if (offer_first) begin
      if (reason == RSN_FETCH_ERROR) begin
        batch_set = '1;
      end else if ((reason != RSN_OK) && batch_named_q) begin
        batch_set = region_bit;
      end else if ((reason == RSN_OK) && (opcode == OPC_FLUSH_REGION)) begin
        batch_clear = region_bit;
      end
    end
  end

endmodule
