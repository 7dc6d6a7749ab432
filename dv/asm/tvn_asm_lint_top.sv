module tvn_asm_lint_top
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512,
    localparam int unsigned BeatWidth = $clog2(tvn_code_pkg::BaseCols * Z / StreamWidth),
    localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols)
) (
    input logic clk,
    input logic rst_n,

    input logic reserve_valid,
    input tag_t reserve_tag,
    input gen_t reserve_gen,
    output logic reserve_ready,
    output soft_buf_t reserve_grant,
    input logic reserve_release_valid,
    input soft_buf_t reserve_release_buf,
    input tag_t reserve_release_tag,
    input gen_t reserve_release_gen,

    input logic write_valid,
    input soft_buf_t write_buffer,
    input logic [BeatWidth-1:0] write_beat,
    input logic [StreamWidth-1:0] write_data,
    input logic write_last,

    input logic read_req_valid,
    input soft_buf_t read_req_buf,
    input logic [ColWidth-1:0] read_req_col,
    output logic read_req_ready,
    output logic read_rsp_valid,
    output logic [Z*SoftCountWidth-1:0] read_rsp_cells,
    input logic read_release_valid,
    input soft_buf_t read_release_buf,
    input tag_t read_release_tag,
    input gen_t read_release_gen,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    output logic [TagCount-1:0] kill_busy
);

  tvn_soft_reserve_if reserve ();
  tvn_soft_write_if #(.Z(Z)) write ();
  tvn_soft_read_if #(.Z(Z)) read ();
  tvn_kill_if kill ();

  assign reserve.valid = reserve_valid;
  assign reserve.tag = reserve_tag;
  assign reserve.gen = reserve_gen;
  assign reserve_ready = reserve.ready;
  assign reserve_grant = reserve.grant;
  assign reserve.release_valid = reserve_release_valid;
  assign reserve.release_buf = reserve_release_buf;
  assign reserve.release_tag = reserve_release_tag;
  assign reserve.release_gen = reserve_release_gen;

  assign write.valid = write_valid;
  assign write.buffer = write_buffer;
  assign write.beat = write_beat;
  assign write.data = write_data;
  assign write.last = write_last;

  assign read.req_valid = read_req_valid;
  assign read.req_buf = read_req_buf;
  assign read.req_col = read_req_col;
  assign read_req_ready = read.req_ready;
  assign read_rsp_valid = read.rsp_valid;
  assign read_rsp_cells = read.rsp_cells;
  assign read.release_valid = read_release_valid;
  assign read.release_buf = read_release_buf;
  assign read.release_tag = read_release_tag;
  assign read.release_gen = read_release_gen;

  assign kill.valid = kill_valid;
  assign kill.tag = kill_tag;
  assign kill.gen = kill_gen;
  assign kill_busy = kill.busy;

  tvn_asm #(
      .Z(Z)
  ) u_asm (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(reserve),
      .write(write),
      .read(read),
      .kill(kill)
  );

endmodule
