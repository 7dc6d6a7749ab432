module tvn_sched_store #(
    parameter int unsigned Z = 512
) (
    input logic clk,

    input logic write_valid,
    input tvn_pkg::hard_buf_t write_buf,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] write_col,
    input logic [Z-1:0] write_data,

    input logic syndrome_valid,
    input tvn_pkg::hard_buf_t syndrome_buf,
    input logic [$clog2(tvn_code_pkg::BaseRows)-1:0] syndrome_row,
    input logic [Z-1:0] syndrome_data,

    input logic load_read_en,
    input tvn_pkg::hard_buf_t load_buf,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] load_read_col,
    output logic [Z-1:0] load_read_data,

    input logic bypass_read_en,
    input tvn_pkg::hard_buf_t bypass_buf,
    input logic [$clog2(tvn_code_pkg::InfoCols)-1:0] bypass_read_col,
    input logic bypass_flip,
    input logic [Z-1:0] mask_read_data,
    output logic [Z-1:0] bypass_read_data,

    input logic flip_read_en,
    input tvn_pkg::hard_buf_t flip_buf,
    input logic [$clog2(tvn_code_pkg::BaseRows)-1:0] flip_read_row,
    output logic [Z-1:0] flip_read_data
);
  import tvn_pkg::*;

  localparam int unsigned Buffers = HardBufCount;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned ColWidth = $clog2(Cols);

  logic [Z-1:0] codeword_rdata[Buffers];

  // one codeword store per buffer, so a fill, a load and a bypass of three buffers run at once
  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    logic write_hit;
    logic load_hit;
    logic bypass_hit;
    logic [ColWidth-1:0] addr;

    assign write_hit = write_valid && write_buf == hard_buf_t'(b);
    assign load_hit = load_read_en && load_buf == hard_buf_t'(b);
    assign bypass_hit = bypass_read_en && bypass_buf == hard_buf_t'(b);
    assign addr = write_hit ? write_col : load_hit ? load_read_col : ColWidth'(bypass_read_col);

    tvn_ram_sp #(
        .Width(Z),
        .Depth(Cols)
    ) u_codeword (
        .clk(clk),
        .en(write_hit || load_hit || bypass_hit),
        .we(write_hit),
        .addr(addr),
        .wdata(write_data),
        .rdata(codeword_rdata[b])
    );
  end

  assign load_read_data = codeword_rdata[load_buf];
  assign bypass_read_data = bypass_flip ? codeword_rdata[bypass_buf] ^ mask_read_data :
      codeword_rdata[bypass_buf];

  // The syndrome rows of every buffer share one array. The syndrome unit writes it and only the
  // bit-flipping decoder reads it, so it needs no arbitration. It is placed in macros at every Z
  // because in flops it would be the largest item of the unit at Z = 64.
  tvn_ram_1r1w #(
      .Width(Z),
      .Depth(Buffers * Rows),
      .ForceMacro(1'b1)
  ) u_syndrome (
      .clk(clk),
      .read_en(flip_read_en),
      .read_addr({flip_buf, flip_read_row}),
      .read_data(flip_read_data),
      .write_en(syndrome_valid),
      .write_addr({syndrome_buf, syndrome_row}),
      .write_data(syndrome_data)
  );

endmodule
