// a read command taken by the context manager, for the write-count sample
interface tvn_accept_if;
  import tvn_pkg::*;

  logic valid;
  tag_t tag;
  stripe_t stripe_index;

  modport ctx(output valid, output tag, output stripe_index);
  modport rbd(input valid, input tag, input stripe_index);
endinterface
