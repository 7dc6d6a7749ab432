interface tvn_start_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  request_t req;

  modport ctx(output valid, output req, input ready);
  modport seq(input valid, input req, output ready);
endinterface
