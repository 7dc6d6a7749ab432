module tvn_ms_ram_sp #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    parameter int unsigned TilesPerCopy = 8
) (
    input logic clk,
    input logic rst_n,

    // access of the next cycle, registered here in front of the macros
    input logic en_next,
    input logic we_next,
    input logic [$clog2(Depth)-1:0] addr_next,

    // must come straight from a register, it goes to the macros as it is
    input logic [Width-1:0] wdata,

    // one cycle after the registered access
    output logic [Width-1:0] rdata
);
  import tvn_macro_pkg::*;

  localparam int unsigned AddrWidth = $clog2(Depth);

  if (Width * Depth <= FlopBitsMax) begin : g_flops
    logic [Width-1:0] memory[Depth];
    logic en;
    logic we;
    logic [AddrWidth-1:0] addr;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        en <= 1'b0;
      end else begin
        en <= en_next;
      end
      we   <= we_next;
      addr <= addr_next;
    end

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
    localparam int unsigned Copies = tiles(Columns, TilesPerCopy);
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * Shape.width;

    logic [MacroAddrWidth-1:0] macro_addr_next;
    logic [RowWidth-1:0] row_next;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] row_rdata[Rows];
    // the last tile may have bits past Width
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] padded_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // address split
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign macro_addr_next = addr_next[MacroAddrWidth-1:0];
      assign row_next = RowWidth'(addr_next[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign macro_addr_next = MacroAddrWidth'(addr_next);
      assign row_next = '0;
    end

    assign padded_wdata = PaddedWidth'(wdata);

    // tile array, one register copy of the macro inputs per group of tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar g = 0; g < Copies; g++) begin : g_copy
        localparam int unsigned First = g * TilesPerCopy;
        localparam int unsigned Last =
            First + TilesPerCopy > Columns ? Columns : First + TilesPerCopy;

        logic en;
        logic we;
        logic [MacroAddrWidth-1:0] addr;

        // kept apart, or synthesis merges the copies into one flop of full fanout
        (* keep *)
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            en <= 1'b0;
          end else begin
            en <= en_next && row_next == RowWidth'(r);
          end
          we   <= we_next;
          addr <= macro_addr_next;
        end

        for (genvar c = First; c < Last; c++) begin : g_column
          tvn_sram_macro #(
              .Depth(Shape.depth),
              .Width(Shape.width)
          ) u_tile (
              .clk(clk),
              .en(en),
              .we(we),
              .addr(addr),
              .wdata(padded_wdata[c*Shape.width+:Shape.width]),
              .rdata(row_rdata[r][c*Shape.width+:Shape.width])
          );
        end
      end
    end

    // row select follows the read, a copy per tile
    if (Rows == 1) begin : g_single_row
      assign padded_rdata = row_rdata[0];
    end else begin : g_row_select
      logic read;
      logic [RowWidth-1:0] row;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read <= 1'b0;
        end else begin
          read <= en_next && !we_next;
        end
        row <= row_next;
      end

      for (genvar c = 0; c < Columns; c++) begin : g_tile
        logic [RowWidth-1:0] read_row;

        (* keep *)
        always_ff @(posedge clk) begin
          if (read) begin
            read_row <= row;
          end
        end

        assign padded_rdata[c*Shape.width+:Shape.width] =
            row_rdata[read_row][c*Shape.width+:Shape.width];
      end
    end

    assign rdata = padded_rdata[Width-1:0];
  end

endmodule
