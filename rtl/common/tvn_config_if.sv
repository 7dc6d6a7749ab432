// configuration from the register block, idle status back to it
interface tvn_config_if;
  import tvn_pkg::*;

  config_t cfg;
  logic idle;

  modport regs(output cfg, input idle);
  modport ctx(input cfg, output idle);
  modport unit(input cfg);
endinterface
