// Bus response expectation line

module atc_arb_expect
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    parameter int OWNER_W = 4,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WORD_W = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Device latency, constant while ops are in flight
    input logic [LATENCY_W-1:0] latency,
    input logic                 discard,

    // Op loaded into the bus command register
    input logic                  issue_valid,
    input logic [TCAM_TAG_W-1:0] issue_tag,
    input logic [   OWNER_W-1:0] issue_owner,
    input logic [ TCAM_OP_W-1:0] issue_op,
    input logic [    SLOT_W-1:0] issue_index,
    input logic [   TABLE_W-1:0] issue_table,

    // Device response
    input logic                  tcam_rsp_valid,
    input logic [TCAM_TAG_W-1:0] tcam_rsp_tag,
    input logic                  tcam_rsp_hit,
    input logic [    SLOT_W-1:0] tcam_rsp_index,
    input logic [    WORD_W-1:0] tcam_rsp_data,
    input logic                  tcam_rsp_entry_valid,
    input logic                  tcam_rsp_parity_error,

    // Outcome of each expected op, one cycle after its response was due
    output logic                 out_valid,
    output logic [  OWNER_W-1:0] out_owner,
    output logic [TCAM_OP_W-1:0] out_op,
    output logic [   SLOT_W-1:0] out_index,
    output logic [  TABLE_W-1:0] out_table,
    output logic                 out_missing,
    output logic                 out_parity_error,
    output logic                 out_hit,
    output logic [   SLOT_W-1:0] out_rsp_index,
    output logic [   WORD_W-1:0] out_data,
    output logic                 out_entry_valid,

    // Response faults, same cycle as the outcome
    output logic                  missing_event,
    output logic                  wrong_tag_event,
    output logic                  extra_event,
    output logic [TCAM_TAG_W-1:0] expected_tag,
    output logic [TCAM_TAG_W-1:0] received_tag,

    // Ops still in flight or an outcome pending
    output logic busy
);

  localparam int LINE_DEPTH = DEVICE_LATENCY_MAX + 1;

  typedef struct packed {
    logic [TCAM_TAG_W-1:0] tag;
    logic [OWNER_W-1:0]    owner;
    logic [TCAM_OP_W-1:0]  op;
    logic [SLOT_W-1:0]     index;
    logic [TABLE_W-1:0]    table_id;
  } entry_t;

  logic   [LINE_DEPTH-1:0] line_valid_q;
  entry_t                  line_q       [LINE_DEPTH];

  logic                    tap_valid;
  entry_t                  tap;

  logic                    matched;
  logic                    absent;
  logic                    tag_wrong;
  logic                    extra;

  // Shift the line, entry k holds the op issued k cycles ago
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[LINE_DEPTH-2:0], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    line_q[0] <= '{
        tag: issue_tag,
        owner: issue_owner,
        op: issue_op,
        index: issue_index,
        table_id: issue_table
    };
    for (int k = 1; k < LINE_DEPTH; k++) begin
      line_q[k] <= line_q[k-1];
    end
  end

  // Tap the entry whose response is due now
  always_comb begin
    tap_valid = 1'b0;
    tap = line_q[0];
    for (int k = 0; k < LINE_DEPTH; k++) begin
      if (latency == LATENCY_W'(k)) begin
        tap_valid = line_valid_q[k];
        tap = line_q[k];
      end
    end
  end

  // Classify the response against the expectation
  assign absent = tap_valid && !tcam_rsp_valid;
  assign tag_wrong = tap_valid && tcam_rsp_valid && (tcam_rsp_tag != tap.tag);
  assign matched = tap_valid && tcam_rsp_valid && (tcam_rsp_tag == tap.tag);
  assign extra = !tap_valid && tcam_rsp_valid && !discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid       <= 1'b0;
      missing_event   <= 1'b0;
      wrong_tag_event <= 1'b0;
      extra_event     <= 1'b0;
    end else begin
      out_valid       <= tap_valid;
      missing_event   <= absent;
      wrong_tag_event <= tag_wrong;
      extra_event     <= extra;
    end
  end

  always_ff @(posedge clk) begin
    out_owner        <= tap.owner;
    out_op           <= tap.op;
    out_index        <= tap_valid ? tap.index : tcam_rsp_index;
    out_table        <= tap.table_id;
    out_missing      <= !matched;
    out_parity_error <= matched && tcam_rsp_parity_error;
    out_hit          <= matched && tcam_rsp_hit;
    out_rsp_index    <= tcam_rsp_index;
    out_data         <= tcam_rsp_data;
    out_entry_valid  <= matched && tcam_rsp_entry_valid;
    expected_tag     <= tap.tag;
    received_tag     <= tcam_rsp_tag;
  end

  assign busy = (|line_valid_q) || out_valid;

endmodule
