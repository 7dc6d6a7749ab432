module tvn_ram_sp #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    // macros even when the array would fit in flops
    parameter bit ForceMacro = 1'b0
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [$clog2(Depth)-1:0] addr,
    input logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);
  import tvn_macro_pkg::*;

  localparam int unsigned AddrWidth = $clog2(Depth);

  if (!ForceMacro && Width * Depth <= FlopBitsMax) begin : g_flops
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory[addr] <= wdata;
        end else begin
          rdata <= memory[addr];
        end
      end
    end

  end else begin : g_macros
    localparam macro_shape_t Shape = sram_shape(best_sram(Depth, Width));
    localparam int unsigned MacroAddrWidth = $clog2(Shape.depth);
    localparam int unsigned Rows = tiles(Depth, Shape.depth);
    localparam int unsigned Columns = tiles(Width, Shape.width);
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * Shape.width;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] row_rdata[Rows];

    // address split
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign macro_addr = addr[MacroAddrWidth-1:0];
      assign row = RowWidth'(addr[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign macro_addr = MacroAddrWidth'(addr);
      assign row = '0;
    end

    assign padded_wdata = PaddedWidth'(wdata);

    // tile array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        tvn_sram_macro #(
            .Depth(Shape.depth),
            .Width(Shape.width)
        ) u_tile (
            .clk(clk),
            .en(en && row == RowWidth'(r)),
            .we(we),
            .addr(macro_addr),
            .wdata(padded_wdata[c*Shape.width+:Shape.width]),
            .rdata(row_rdata[r][c*Shape.width+:Shape.width])
        );
      end
    end

    // row select follows the read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = row_rdata[read_row][Width-1:0];
  end

endmodule
