// Execute stage occupancy

interface atc_exec_if
  import atc_pkg::*;
();

  logic                busy;
  logic [REGION_W-1:0] region;
  logic                done;
  logic                hold;

  // A SWAP holds the execute stage, so no region may be disabled until it has committed
  logic                swap;

  // A scrub repair is in progress, so no region may be enabled or disabled until it ends
  logic                repair;

  modport check(output busy, output region, output swap, input done, input hold);
  modport shuf(input busy, output done, output hold, output repair);
  modport csr(input busy, input region, input swap, input repair);

endinterface
