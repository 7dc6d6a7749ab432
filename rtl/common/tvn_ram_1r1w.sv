module tvn_ram_1r1w #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    // macros even when the array would fit in flops
    parameter bit ForceMacro = 1'b0
) (
    input logic clk,
    input logic read_en,
    input logic [$clog2(Depth)-1:0] read_addr,
    output logic [Width-1:0] read_data,
    input logic write_en,
    input logic [$clog2(Depth)-1:0] write_addr,
    input logic [Width-1:0] write_data,
    // bits left low keep their stored value
    input logic [Width-1:0] write_mask = '1
);
  import tvn_macro_pkg::*;

  localparam int unsigned AddrWidth = $clog2(Depth);

  if (!ForceMacro && Width * Depth <= FlopBitsMax) begin : g_flops
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (write_en) begin
        memory[write_addr] <= (memory[write_addr] & ~write_mask) | (write_data & write_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= memory[read_addr];
      end
    end

  end else begin : g_macros
    localparam macro_shape_t Shape = regfile_shape(best_regfile(Depth, Width));
    localparam int unsigned MacroAddrWidth = $clog2(Shape.depth);
    localparam int unsigned Rows = tiles(Depth, Shape.depth);
    localparam int unsigned Columns = tiles(Width, Shape.width);
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * Shape.width;

    logic [MacroAddrWidth-1:0] macro_read_addr;
    logic [MacroAddrWidth-1:0] macro_write_addr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] data_row;
    logic [PaddedWidth-1:0] padded_write_data;
    logic [PaddedWidth-1:0] padded_write_mask;
    logic [PaddedWidth-1:0] row_read_data[Rows];

    // address split
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign macro_read_addr = read_addr[MacroAddrWidth-1:0];
      assign macro_write_addr = write_addr[MacroAddrWidth-1:0];
      assign read_row = RowWidth'(read_addr[AddrWidth-1:MacroAddrWidth]);
      assign write_row = RowWidth'(write_addr[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign macro_read_addr = MacroAddrWidth'(read_addr);
      assign macro_write_addr = MacroAddrWidth'(write_addr);
      assign read_row = '0;
      assign write_row = '0;
    end

    assign padded_write_data = PaddedWidth'(write_data);
    assign padded_write_mask = PaddedWidth'(write_mask);

    // tile array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        tvn_regfile_macro #(
            .Depth(Shape.depth),
            .Width(Shape.width)
        ) u_tile (
            .clk(clk),
            .read_en(read_en && read_row == RowWidth'(r)),
            .read_addr(macro_read_addr),
            .read_data(row_read_data[r][c*Shape.width+:Shape.width]),
            .write_en(write_en && write_row == RowWidth'(r)),
            .write_addr(macro_write_addr),
            .write_data(padded_write_data[c*Shape.width+:Shape.width]),
            .write_mask(padded_write_mask[c*Shape.width+:Shape.width])
        );
      end
    end

    // row select follows the read
    always_ff @(posedge clk) begin
      if (read_en) begin
        data_row <= read_row;
      end
    end

    assign read_data = row_read_data[data_row][Width-1:0];
  end

endmodule
