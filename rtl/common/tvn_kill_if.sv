// kill broadcast from the context manager, and the tags each unit still holds work for
interface tvn_kill_if;
  import tvn_pkg::*;

  logic valid;
  tag_t tag;
  gen_t gen;
  logic [TagCount-1:0] busy;

  modport ctx(output valid, output tag, output gen, input busy);
  modport unit(input valid, input tag, input gen, output busy);
endinterface
