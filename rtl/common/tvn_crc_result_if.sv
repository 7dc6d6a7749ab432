interface tvn_crc_result_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  logic pass;
  peer_mark_t peer;

  modport out(output valid, output tag, output gen, output pass, output peer, input ready);
  modport seq(input valid, input tag, input gen, input pass, input peer, output ready);
endinterface
