// Device scrub and ECC walk

module atc_scrub
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int HANDLE_ROWS = atc_pkg::HANDLE_COUNT,
    parameter int NODE_ROWS = atc_pkg::NODE_COUNT,
    parameter int BAND_ROWS = atc_pkg::REGION_COUNT * atc_pkg::PRIORITY_COUNT,
    parameter int COMPARE_DEPTH = 4,
    localparam int SLOT_W = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    atc_dev_if.requester scrub_dev,
    atc_shadow_if.client scrub_shadow,
    atc_walk_if.walker   shadow_walk,
    atc_walk_if.walker   trie_walk,
    atc_walk_if.walker   free_walk,
    atc_repair_if.scrub  repair,
    atc_fault_if.source  fault_scrub,
    atc_region_if.unit   region,
    atc_override_if.unit override,
    atc_init_if.sink     init
);

  logic                     run;
  logic                     record_free;
  logic                     repair_free;
  logic                     mismatch_valid;
  logic                     report_valid;
  logic                     report_unreadable;
  logic [       SLOT_W-1:0] mismatch_slot;
  logic [     REGION_W-1:0] mismatch_region;
  logic                     mismatch_region_known;
  logic [SCRUB_CAUSE_W-1:0] mismatch_cause;
  logic                     mismatch_repair;
  logic                     pass_done;
  logic                     read_issued;

  // Run while enabled and after start-up
  assign run = rst_n && region.scrub_enable && init.all_done;

  // Readback and compare
  atc_scrub_compare #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH),
      .DEPTH     (COMPARE_DEPTH)
  ) u_compare (
      .clk                  (clk),
      .rst_n                (rst_n),
      .run                  (run),
      .dev                  (scrub_dev),
      .shadow               (scrub_shadow),
      .override             (override),
      .region               (region),
      .record_free          (record_free),
      .repair_free          (repair_free),
      .mismatch_valid       (mismatch_valid),
      .report_valid         (report_valid),
      .report_unreadable    (report_unreadable),
      .mismatch_slot        (mismatch_slot),
      .mismatch_region      (mismatch_region),
      .mismatch_region_known(mismatch_region_known),
      .mismatch_cause       (mismatch_cause),
      .mismatch_repair      (mismatch_repair),
      .pass_done            (pass_done),
      .read_issued          (read_issued)
  );

  // Repairs, records and events
  atc_scrub_report #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_report (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mismatch_valid       (mismatch_valid),
      .report_valid         (report_valid),
      .report_unreadable    (report_unreadable),
      .mismatch_slot        (mismatch_slot),
      .mismatch_region      (mismatch_region),
      .mismatch_region_known(mismatch_region_known),
      .mismatch_cause       (mismatch_cause),
      .mismatch_repair      (mismatch_repair),
      .pass_done            (pass_done),
      .read_issued          (read_issued),
      .record_free          (record_free),
      .repair_free          (repair_free),
      .repair               (repair),
      .fault                (fault_scrub)
  );

  // ECC walks, one per RAM owner, in parallel
  atc_scrub_walk #(
      .FIRST_RAM  (WALK_SHADOW),
      .LAST_RAM   (WALK_HANDLE),
      .SLOT_ROWS  (SLOT_COUNT),
      .HANDLE_ROWS(HANDLE_ROWS)
  ) u_shadow_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .run  (run),
      .walk (shadow_walk)
  );

  atc_scrub_walk #(
      .FIRST_RAM(WALK_TRIE),
      .LAST_RAM (WALK_TRIE),
      .NODE_ROWS(NODE_ROWS)
  ) u_trie_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .run  (run),
      .walk (trie_walk)
  );

  atc_scrub_walk #(
      .FIRST_RAM(WALK_BAND),
      .LAST_RAM (WALK_BAND),
      .BAND_ROWS(BAND_ROWS)
  ) u_free_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .run  (run),
      .walk (free_walk)
  );

  // The start-up error shows in STATUS, and the scrub runs regardless
  logic unused_init;
  assign unused_init = init.arb_error;

endmodule
