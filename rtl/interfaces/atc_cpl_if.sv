// Completions to the completion writer

interface atc_cpl_if
  import atc_pkg::*;
();

  logic     valid;
  logic     ready;
  atc_cpl_t cpl;

  modport source(output valid, input ready, output cpl);
  modport sink(input valid, output ready, input cpl);

endinterface
