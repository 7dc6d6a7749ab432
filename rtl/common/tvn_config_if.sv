// configuration from the register block, idle status back to it
interface tvn_config_if;
  import tvn_pkg::*;

  config_t cfg;
  logic idle;
  logic [TagWidth:0] busy_count;

  modport regs(output cfg, input idle, input busy_count);
  modport ctx(input cfg, output idle, output busy_count);
  modport unit(input cfg, input idle);
endinterface
