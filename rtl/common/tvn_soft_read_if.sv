// column reads of a merged soft buffer by the scheduler, and the buffer's release
interface tvn_soft_read_if #(
    parameter int unsigned Z = 512
);
  import tvn_pkg::*;

  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);

  logic req_valid;
  logic req_ready;
  soft_buf_t req_buf;
  logic [ColWidth-1:0] req_col;

  logic rsp_valid;
  logic [Z*SoftCountWidth-1:0] rsp_cells;

  logic release_valid;
  soft_buf_t release_buf;
  tag_t release_tag;
  gen_t release_gen;

  modport sched(
      output req_valid,
      output req_buf,
      output req_col,
      input req_ready,
      input rsp_valid,
      input rsp_cells,
      output release_valid,
      output release_buf,
      output release_tag,
      output release_gen
  );
  modport assembler(
      input req_valid,
      input req_buf,
      input req_col,
      output req_ready,
      output rsp_valid,
      output rsp_cells,
      input release_valid,
      input release_buf,
      input release_tag,
      input release_gen
  );
endinterface
