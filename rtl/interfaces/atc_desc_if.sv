// Descriptor stream from the fetcher

interface atc_desc_if
  import atc_pkg::*;
();

  logic                        valid;
  logic                        ready;
  logic      [CMD_INDEX_W-1:0] index;
  logic                        fetch_error;
  atc_desc_t                   desc;

  modport source(output valid, input ready, output index, output fetch_error, output desc);
  modport sink(input valid, output ready, input index, input fetch_error, input desc);

endinterface
