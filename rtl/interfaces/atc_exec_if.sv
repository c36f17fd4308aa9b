// Execute stage occupancy

interface atc_exec_if
  import atc_pkg::*;
();

  logic                busy;
  logic [REGION_W-1:0] region;
  logic                done;

  modport check(output busy, output region, input done);
  modport shuf(output done);
  modport csr(input busy, input region);

endinterface
