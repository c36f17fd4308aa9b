// Command validation

module atc_check
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
) (
    input logic                clk,
    input logic                rst_n,
          atc_desc_if.sink     desc,
          atc_cmd_if.source    cmd,
          atc_region_if.unit   region,
          atc_shadow_if.client shadow,
          atc_usage_if.sink    usage,
          atc_exec_if.check    exec
);

  logic                                 held_valid;
  logic                                 held_ready;
  logic        [       CMD_INDEX_W-1:0] held_index;
  atc_desc_t                            held_desc;
  atc_reason_e                          held_reason;
  logic                                 held_wide;
  logic                                 held_extended;
  logic        [       CMD_INDEX_W-1:0] held_ext_index;
  logic        [atc_pkg::KEY_WIDTH-1:0] held_ext_key;
  logic        [atc_pkg::KEY_WIDTH-1:0] held_ext_mask;

  // Syntax checks ahead of execution
  atc_check_syntax u_syntax (
      .clk           (clk),
      .rst_n         (rst_n),
      .desc          (desc),
      .region        (region),
      .held_valid    (held_valid),
      .held_ready    (held_ready),
      .held_index    (held_index),
      .held_desc     (held_desc),
      .held_reason   (held_reason),
      .held_wide     (held_wide),
      .held_extended (held_extended),
      .held_ext_index(held_ext_index),
      .held_ext_key  (held_ext_key),
      .held_ext_mask (held_ext_mask)
  );

  // State checks in the execute stage
  atc_check_state #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .held_valid    (held_valid),
      .held_ready    (held_ready),
      .held_index    (held_index),
      .held_desc     (held_desc),
      .held_reason   (held_reason),
      .held_wide     (held_wide),
      .held_extended (held_extended),
      .held_ext_index(held_ext_index),
      .held_ext_key  (held_ext_key),
      .held_ext_mask (held_ext_mask),
      .cmd           (cmd),
      .region        (region),
      .shadow        (shadow),
      .usage         (usage),
      .exec          (exec)
  );

endmodule
