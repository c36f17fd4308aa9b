// Start-up sweep completion

interface atc_init_if;

  logic arb_done;
  logic arb_error;
  logic shadow_done;
  logic trie_done;
  logic free_done;
  logic all_done;

  assign all_done = arb_done & shadow_done & trie_done & free_done;

  modport arb(output arb_done, output arb_error);
  modport shadow(output shadow_done);
  modport trie(output trie_done);
  modport free(output free_done);
  modport sink(input all_done, input arb_error);

endinterface
