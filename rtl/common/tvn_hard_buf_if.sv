// hard codeword buffer allocation, column and syndrome writes, release
interface tvn_hard_buf_if #(
    parameter int unsigned Z = 512
);
  import tvn_pkg::*;

  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);
  localparam int unsigned RowWidth = $clog2(tvn_code_pkg::BaseRows);

  logic alloc_valid;
  logic alloc_ready;
  hard_buf_t alloc_buf;

  logic write_valid;
  hard_buf_t write_buf;
  logic [ColWidth-1:0] write_col;
  logic [Z-1:0] write_data;

  logic syndrome_valid;
  hard_buf_t syndrome_buf;
  logic [RowWidth-1:0] syndrome_row;
  logic [Z-1:0] syndrome_data;

  logic free_valid;
  hard_buf_t free_buf;

  modport syn(
      output alloc_valid,
      input alloc_ready,
      input alloc_buf,
      output write_valid,
      output write_buf,
      output write_col,
      output write_data,
      output syndrome_valid,
      output syndrome_buf,
      output syndrome_row,
      output syndrome_data,
      output free_valid,
      output free_buf
  );
  modport sched(
      input alloc_valid,
      output alloc_ready,
      output alloc_buf,
      input write_valid,
      input write_buf,
      input write_col,
      input write_data,
      input syndrome_valid,
      input syndrome_buf,
      input syndrome_row,
      input syndrome_data,
      input free_valid,
      input free_buf
  );
endinterface
