module tvn_sram_macro #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [$clog2(Depth)-1:0] addr,
    input logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  if (Depth == 64 && Width == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (Depth == 256 && Width == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (Depth == 256 && Width == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (Depth == 256 && Width == 34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (Depth == 128 && Width == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (Depth == 2048 && Width == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (Depth == 64 && Width == 21) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (Depth == 64 && Width == 25) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (Depth == 64 && Width == 28) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else begin : g_unknown
    $error("no fakeram7 macro of %0d x %0d bits", Depth, Width);
  end

endmodule
