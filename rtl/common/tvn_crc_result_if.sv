interface tvn_crc_result_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  logic pass;

  modport out(output valid, output tag, output gen, output pass, input ready);
  modport seq(input valid, input tag, input gen, input pass, output ready);
endinterface
