// Fault records, event strobes and region status requests

interface atc_fault_if
  import atc_pkg::*;
();

  logic                          rec_valid;
  logic                          rec_ready;
  atc_fault_t                    rec;
  logic                          rec_drop;
  logic       [ EVENT_COUNT-1:0] event_strobe;
  logic       [REGION_COUNT-1:0] degrade;
  logic       [REGION_COUNT-1:0] fail_close;
  logic       [REGION_COUNT-1:0] recover;

  modport source(
      output rec_valid,
      input rec_ready,
      output rec,
      output rec_drop,
      output event_strobe,
      output degrade,
      output fail_close,
      output recover
  );

  modport sink(
      input rec_valid,
      output rec_ready,
      input rec,
      input rec_drop,
      input event_strobe,
      input degrade,
      input fail_close,
      input recover
  );

endinterface
