// register access to a table held inside a unit
interface tvn_table_if #(
    parameter int unsigned AddrWidth = 8
);
  import tvn_pkg::*;

  logic read;
  logic write;
  logic [AddrWidth-1:0] addr;
  logic [ApbDataWidth-1:0] wdata;
  logic [ApbDataWidth-1:0] rdata;

  modport regs(output read, output write, output addr, output wdata, input rdata);
  modport unit(input read, input write, input addr, input wdata, output rdata);
endinterface
