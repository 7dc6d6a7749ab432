// one column of channel LLRs into a min-sum slot
interface tvn_llr_load_if #(
    parameter int unsigned Z = 512
);
  import tvn_pkg::*;

  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);

  logic valid;
  logic ready;
  logic slot;
  logic [ColWidth-1:0] col;
  logic last;
  logic [Z*LlrWidth-1:0] llr;

  modport mapper(output valid, output slot, output col, output last, output llr, input ready);
  modport core(input valid, input slot, input col, input last, input llr, output ready);
endinterface
