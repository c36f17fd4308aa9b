// Region configuration and control

interface atc_region_if
  import atc_pkg::*;
();

  atc_region_cfg_t [REGION_COUNT-1:0] cfg;
  logic            [    ACTION_W-1:0] global_fail_action;
  logic            [   LATENCY_W-1:0] device_latency;
  logic                               started;
  logic                               scrub_enable;
  logic            [REGION_COUNT-1:0] degraded;
  logic            [REGION_COUNT-1:0] fail_closed;
  logic            [REGION_COUNT-1:0] batch_error;
  atc_table_map_t                     table_map;

  modport csr(
      output cfg,
      output global_fail_action,
      output device_latency,
      output started,
      output scrub_enable,
      output degraded,
      output fail_closed,
      output batch_error,
      output table_map
  );

  modport unit(
      input cfg,
      input global_fail_action,
      input device_latency,
      input started,
      input scrub_enable,
      input degraded,
      input fail_closed,
      input batch_error,
      input table_map
  );

endinterface
