// Execute stage occupancy

interface atc_exec_if
  import atc_pkg::*;
();

  logic                busy;
  logic [REGION_W-1:0] region;
  logic                done;
  logic                hold;

  modport check(output busy, output region, input done, input hold);
  modport shuf(input busy, output done, output hold);
  modport csr(input busy, input region);

endinterface
