// output grant of a request, passed on to the sequencer a cycle after the grant
interface tvn_committed_if;
  import tvn_pkg::*;

  logic valid;
  tag_t tag;
  gen_t gen;

  modport ctx(output valid, output tag, output gen);
  modport seq(input valid, input tag, input gen);
endinterface
