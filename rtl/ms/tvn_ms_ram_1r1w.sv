module tvn_ms_ram_1r1w #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    parameter int unsigned TilesPerCopy = 8,
    // macros even when the array would fit in flops
    parameter bit ForceMacro = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // accesses of the next cycle, registered here in front of the macros
    input logic read_en_next,
    input logic [$clog2(Depth)-1:0] read_addr_next,
    input logic write_en_next,
    input logic [$clog2(Depth)-1:0] write_addr_next,

    // must come straight from a register, it goes to the macros as it is
    input logic [Width-1:0] write_data,

    // one cycle after the registered read
    output logic [Width-1:0] read_data
);
  import tvn_macro_pkg::*;

  localparam int unsigned AddrWidth = $clog2(Depth);

  if (!ForceMacro && Width * Depth <= FlopBitsMax) begin : g_flops
    logic [Width-1:0] memory[Depth];
    logic read_en;
    logic write_en;
    logic [AddrWidth-1:0] read_addr;
    logic [AddrWidth-1:0] write_addr;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_en  <= 1'b0;
        write_en <= 1'b0;
      end else begin
        read_en  <= read_en_next;
        write_en <= write_en_next;
      end
      read_addr  <= read_addr_next;
      write_addr <= write_addr_next;
    end

    always_ff @(posedge clk) begin
      if (write_en) begin
        memory[write_addr] <= write_data;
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
    localparam int unsigned Copies = tiles(Columns, TilesPerCopy);
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * Shape.width;

    logic [MacroAddrWidth-1:0] macro_read_addr_next;
    logic [MacroAddrWidth-1:0] macro_write_addr_next;
    logic [RowWidth-1:0] read_row_next;
    logic [RowWidth-1:0] write_row_next;
    logic [PaddedWidth-1:0] padded_write_data;
    logic [PaddedWidth-1:0] row_read_data[Rows];
    // the last tile may have bits past Width
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] padded_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // address split
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign macro_read_addr_next = read_addr_next[MacroAddrWidth-1:0];
      assign macro_write_addr_next = write_addr_next[MacroAddrWidth-1:0];
      assign read_row_next = RowWidth'(read_addr_next[AddrWidth-1:MacroAddrWidth]);
      assign write_row_next = RowWidth'(write_addr_next[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign macro_read_addr_next = MacroAddrWidth'(read_addr_next);
      assign macro_write_addr_next = MacroAddrWidth'(write_addr_next);
      assign read_row_next = '0;
      assign write_row_next = '0;
    end

    assign padded_write_data = PaddedWidth'(write_data);

    // tile array, one register copy of the macro inputs per group of tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar g = 0; g < Copies; g++) begin : g_copy
        localparam int unsigned First = g * TilesPerCopy;
        localparam int unsigned Last =
            First + TilesPerCopy > Columns ? Columns : First + TilesPerCopy;

        logic read_en;
        logic write_en;
        logic [MacroAddrWidth-1:0] read_addr;
        logic [MacroAddrWidth-1:0] write_addr;

        // kept apart, or synthesis merges the copies into one flop of full fanout
        (* keep *)
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            read_en  <= 1'b0;
            write_en <= 1'b0;
          end else begin
            read_en  <= read_en_next && read_row_next == RowWidth'(r);
            write_en <= write_en_next && write_row_next == RowWidth'(r);
          end
          read_addr  <= macro_read_addr_next;
          write_addr <= macro_write_addr_next;
        end

        for (genvar c = First; c < Last; c++) begin : g_column
          tvn_regfile_macro #(
              .Depth(Shape.depth),
              .Width(Shape.width)
          ) u_tile (
              .clk(clk),
              .read_en(read_en),
              .read_addr(read_addr),
              .read_data(row_read_data[r][c*Shape.width+:Shape.width]),
              .write_en(write_en),
              .write_addr(write_addr),
              .write_data(padded_write_data[c*Shape.width+:Shape.width]),
              .write_mask('1)
          );
        end
      end
    end

    // row select follows the read, a copy per tile
    if (Rows == 1) begin : g_single_row
      assign padded_read_data = row_read_data[0];
    end else begin : g_row_select
      logic read;
      logic [RowWidth-1:0] row;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read <= 1'b0;
        end else begin
          read <= read_en_next;
        end
        row <= read_row_next;
      end

      for (genvar c = 0; c < Columns; c++) begin : g_tile
        logic [RowWidth-1:0] data_row;

        (* keep *)
        always_ff @(posedge clk) begin
          if (read) begin
            data_row <= row;
          end
        end

        assign padded_read_data[c*Shape.width+:Shape.width] =
            row_read_data[data_row][c*Shape.width+:Shape.width];
      end
    end

    assign read_data = padded_read_data[Width-1:0];
  end

endmodule
