// write-path events and status toward the register block
interface tvn_write_report_if;
  import tvn_pkg::*;

  logic sent;
  logic length_error;
  logic idle;
  logic [WriteQueueWidth-1:0] waiting;

  modport enc(output sent, output length_error, output idle, output waiting);
  modport regs(input sent, input length_error, input idle, input waiting);
endinterface
