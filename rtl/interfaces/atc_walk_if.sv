// ECC walk of a protected RAM

interface atc_walk_if
  import atc_pkg::*;
();

  // The owner reads the row, corrects it and writes it back with no other access in between
  logic                           req_valid;
  logic                           req_ready;
  atc_walk_ram_e                  req_ram;
  logic          [WALK_ROW_W-1:0] req_row;
  logic                           rsp_valid;
  logic                           rsp_corrected;
  logic                           rsp_uncorrectable;
  logic                           rsp_dropped;

  modport walker(
      output req_valid,
      input req_ready,
      output req_ram,
      output req_row,
      input rsp_valid,
      input rsp_corrected,
      input rsp_uncorrectable,
      input rsp_dropped
  );

  modport owner(
      input req_valid,
      output req_ready,
      input req_ram,
      input req_row,
      output rsp_valid,
      output rsp_corrected,
      output rsp_uncorrectable,
      output rsp_dropped
  );

endinterface
