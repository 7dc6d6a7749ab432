module tvn_ram_1r1w #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    // macros even when the array would fit in flops
    parameter bit ForceMacro = 1'b0,
    // With RegisteredInputs the read and write ports carry the accesses of the next cycle,
    // which are registered here with one enable and address copy per TilesPerCopy tiles.
    // Write data and mask are not registered and must come straight from a register.
    parameter bit RegisteredInputs = 1'b0,
    parameter int unsigned TilesPerCopy = 8
) (
    input logic clk,
    // resets the registered enables, unused without them
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n = 1'b1,
    /* verilator lint_on UNUSEDSIGNAL */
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
    logic array_read_en;
    logic array_write_en;
    logic [AddrWidth-1:0] array_read_addr;
    logic [AddrWidth-1:0] array_write_addr;

    if (RegisteredInputs) begin : g_registered
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          array_read_en  <= 1'b0;
          array_write_en <= 1'b0;
        end else begin
          array_read_en  <= read_en;
          array_write_en <= write_en;
        end
        array_read_addr  <= read_addr;
        array_write_addr <= write_addr;
      end
    end else begin : g_direct
      assign array_read_en = read_en;
      assign array_write_en = write_en;
      assign array_read_addr = read_addr;
      assign array_write_addr = write_addr;
    end

    always_ff @(posedge clk) begin
      if (array_write_en) begin
        memory[array_write_addr] <= (memory[array_write_addr] & ~write_mask) |
            (write_data & write_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (array_read_en) begin
        read_data <= memory[array_read_addr];
      end
    end

  end else begin : g_macros
    localparam macro_shape_t Shape = regfile_shape(best_regfile(Depth, Width));
    localparam int unsigned MacroAddrWidth = $clog2(Shape.depth);
    localparam int unsigned Rows = tiles(Depth, Shape.depth);
    localparam int unsigned Columns = tiles(Width, Shape.width);
    localparam int unsigned TilesPerGroup = RegisteredInputs ? TilesPerCopy : Columns;
    localparam int unsigned Groups = tiles(Columns, TilesPerGroup);
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * Shape.width;

    logic [MacroAddrWidth-1:0] macro_read_addr;
    logic [MacroAddrWidth-1:0] macro_write_addr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [PaddedWidth-1:0] padded_write_data;
    logic [PaddedWidth-1:0] padded_write_mask;
    logic [PaddedWidth-1:0] row_read_data[Rows];
    // the last tile may have bits past Width
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] padded_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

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

    // tile array, by groups of tiles that share their macro inputs
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar g = 0; g < Groups; g++) begin : g_group
        localparam int unsigned First = g * TilesPerGroup;
        localparam int unsigned Last =
            First + TilesPerGroup > Columns ? Columns : First + TilesPerGroup;

        // Registered copies of the macro inputs, left undriven without RegisteredInputs.
        // The unregistered inputs are formed in the port connections instead, because a
        // named wire in between changes how synthesis maps the other units' wrappers.
        /* verilator lint_off UNDRIVEN */
        /* verilator lint_off UNUSEDSIGNAL */
        logic tile_read_en;
        logic tile_write_en;
        logic [MacroAddrWidth-1:0] tile_read_addr;
        logic [MacroAddrWidth-1:0] tile_write_addr;
        /* verilator lint_on UNUSEDSIGNAL */
        /* verilator lint_on UNDRIVEN */

        if (RegisteredInputs) begin : g_registered
          tvn_keep_copy #(
              .Reset(1'b1)
          ) u_read_en (
              .clk(clk),
              .rst_n(rst_n),
              .en(1'b1),
              .d(read_en && read_row == RowWidth'(r)),
              .q(tile_read_en)
          );

          tvn_keep_copy #(
              .Reset(1'b1)
          ) u_write_en (
              .clk(clk),
              .rst_n(rst_n),
              .en(1'b1),
              .d(write_en && write_row == RowWidth'(r)),
              .q(tile_write_en)
          );

          tvn_keep_copy #(
              .Width(MacroAddrWidth)
          ) u_read_addr (
              .clk(clk),
              .rst_n(rst_n),
              .en(1'b1),
              .d(macro_read_addr),
              .q(tile_read_addr)
          );

          tvn_keep_copy #(
              .Width(MacroAddrWidth)
          ) u_write_addr (
              .clk(clk),
              .rst_n(rst_n),
              .en(1'b1),
              .d(macro_write_addr),
              .q(tile_write_addr)
          );
        end

        for (genvar c = First; c < Last; c++) begin : g_column
          tvn_regfile_macro #(
              .Depth(Shape.depth),
              .Width(Shape.width)
          ) u_tile (
              .clk(clk),
              .read_en(RegisteredInputs ? tile_read_en : read_en && read_row == RowWidth'(r)),
              .read_addr(RegisteredInputs ? tile_read_addr : macro_read_addr),
              .read_data(row_read_data[r][c*Shape.width+:Shape.width]),
              .write_en(RegisteredInputs ? tile_write_en : write_en && write_row == RowWidth'(r)),
              .write_addr(RegisteredInputs ? tile_write_addr : macro_write_addr),
              .write_data(padded_write_data[c*Shape.width+:Shape.width]),
              .write_mask(padded_write_mask[c*Shape.width+:Shape.width])
          );
        end
      end
    end

    // The unregistered row select stays in the wrapper, because moving it into
    // tvn_ram_row_select changes how synthesis maps the units that use it.
    if (!RegisteredInputs) begin : g_row_select
      logic [RowWidth-1:0] data_row;

      always_ff @(posedge clk) begin
        if (read_en) begin
          data_row <= read_row;
        end
      end

      assign padded_read_data = row_read_data[data_row];
    end else begin : g_registered_row_select
      tvn_ram_row_select #(
          .Width(PaddedWidth),
          .Rows(Rows),
          .TileWidth(Shape.width)
      ) u_row_select (
          .clk(clk),
          .rst_n(rst_n),
          .read(read_en),
          .row(read_row),
          .row_data(row_read_data),
          .data(padded_read_data)
      );
    end

    assign read_data = padded_read_data[Width-1:0];
  end

endmodule
