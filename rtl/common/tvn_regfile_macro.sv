module tvn_regfile_macro #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input logic clk,
    input logic read_en,
    input logic [$clog2(Depth)-1:0] read_addr,
    output logic [Width-1:0] read_data,
    input logic write_en,
    input logic [$clog2(Depth)-1:0] write_addr,
    input logic [Width-1:0] write_data,
    input logic [Width-1:0] write_mask
);

  if (Depth == 128 && Width == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk(clk),
        .wclk(clk),
        .ren_in(read_en),
        .wen_in(write_en),
        .raddr_in(read_addr),
        .waddr_in(write_addr),
        .wdata_in(write_data),
        .wmask_in(write_mask),
        .rdata_out(read_data)
    );
  end else if (Depth == 64 && Width == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk),
        .wclk(clk),
        .ren_in(read_en),
        .wen_in(write_en),
        .raddr_in(read_addr),
        .waddr_in(write_addr),
        .wdata_in(write_data),
        .wmask_in(write_mask),
        .rdata_out(read_data)
    );
  end else if (Depth == 32 && Width == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk(clk),
        .wclk(clk),
        .ren_in(read_en),
        .wen_in(write_en),
        .raddr_in(read_addr),
        .waddr_in(write_addr),
        .wdata_in(write_data),
        .wmask_in(write_mask),
        .rdata_out(read_data)
    );
  end else begin : g_unknown
    $error("no fakeregfile macro of %0d x %0d bits", Depth, Width);
  end

endmodule
