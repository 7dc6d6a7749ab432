module tvn_ram_sp #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    // macros even when the array would fit in flops
    parameter bit ForceMacro = 1'b0,
    // With RegisteredInputs the access ports carry the access of the next cycle, which is
    // registered here with one enable and address copy per TilesPerCopy tiles. Write data
    // is not registered and must come straight from a register.
    parameter bit RegisteredInputs = 1'b0,
    parameter int unsigned TilesPerCopy = 8
) (
    input logic clk,
    // resets the registered enables, unused without them
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n = 1'b1,
    /* verilator lint_on UNUSEDSIGNAL */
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
    logic array_en;
    logic array_we;
    logic [AddrWidth-1:0] array_addr;

    if (RegisteredInputs) begin : g_registered
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          array_en <= 1'b0;
        end else begin
          array_en <= en;
        end
        array_we   <= we;
        array_addr <= addr;
      end
    end else begin : g_direct
      assign array_en   = en;
      assign array_we   = we;
      assign array_addr = addr;
    end

    always_ff @(posedge clk) begin
      if (array_en) begin
        if (array_we) begin
          memory[array_addr] <= wdata;
        end else begin
          rdata <= memory[array_addr];
        end
      end
    end

  end else begin : g_macros
    localparam macro_shape_t Shape = sram_shape(best_sram(Depth, Width));
    localparam int unsigned MacroAddrWidth = $clog2(Shape.depth);
    localparam int unsigned Rows = tiles(Depth, Shape.depth);
    localparam int unsigned Columns = tiles(Width, Shape.width);
    localparam int unsigned TilesPerGroup = RegisteredInputs ? TilesPerCopy : Columns;
    localparam int unsigned Groups = tiles(Columns, TilesPerGroup);
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * Shape.width;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] row_rdata[Rows];
    // the last tile may have bits past Width
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] padded_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // address split
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign macro_addr = addr[MacroAddrWidth-1:0];
      assign row = RowWidth'(addr[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign macro_addr = MacroAddrWidth'(addr);
      assign row = '0;
    end

    assign padded_wdata = PaddedWidth'(wdata);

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
        logic tile_en;
        logic tile_we;
        logic [MacroAddrWidth-1:0] tile_addr;
        /* verilator lint_on UNUSEDSIGNAL */
        /* verilator lint_on UNDRIVEN */

        if (RegisteredInputs) begin : g_registered
          tvn_keep_copy #(
              .Width(1),
              .Reset(1'b1)
          ) u_en (
              .clk(clk),
              .rst_n(rst_n),
              .en(1'b1),
              .d(en && row == RowWidth'(r)),
              .q(tile_en)
          );

          tvn_keep_copy u_we (
              .clk(clk),
              .rst_n(rst_n),
              .en(1'b1),
              .d(we),
              .q(tile_we)
          );

          tvn_keep_copy #(
              .Width(MacroAddrWidth)
          ) u_addr (
              .clk(clk),
              .rst_n(rst_n),
              .en(1'b1),
              .d(macro_addr),
              .q(tile_addr)
          );
        end

        for (genvar c = First; c < Last; c++) begin : g_column
          tvn_sram_macro #(
              .Depth(Shape.depth),
              .Width(Shape.width)
          ) u_tile (
              .clk(clk),
              .en(RegisteredInputs ? tile_en : en && row == RowWidth'(r)),
              .we(RegisteredInputs ? tile_we : we),
              .addr(RegisteredInputs ? tile_addr : macro_addr),
              .wdata(padded_wdata[c*Shape.width+:Shape.width]),
              .rdata(row_rdata[r][c*Shape.width+:Shape.width])
          );
        end
      end
    end

    // The unregistered row select stays in the wrapper, because moving it into
    // tvn_ram_row_select changes how synthesis maps the units that use it.
    if (!RegisteredInputs) begin : g_row_select
      logic [RowWidth-1:0] read_row;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      assign padded_rdata = row_rdata[read_row];
    end else begin : g_registered_row_select
      tvn_ram_row_select #(
          .Width(PaddedWidth),
          .Rows(Rows),
          .TileWidth(Shape.width)
      ) u_row_select (
          .clk(clk),
          .rst_n(rst_n),
          .read(en && !we),
          .row(row),
          .row_data(row_rdata),
          .data(padded_rdata)
      );
    end

    assign rdata = padded_rdata[Width-1:0];
  end

endmodule
