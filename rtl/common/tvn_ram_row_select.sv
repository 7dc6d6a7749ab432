module tvn_ram_row_select #(
    parameter int unsigned Width = 8,
    parameter int unsigned Rows = 1,
    parameter int unsigned TileWidth = 8,
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1
) (
    // a single row needs no select
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic read,
    input logic [RowWidth-1:0] row,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Width-1:0] row_data[Rows],
    output logic [Width-1:0] data
);

  localparam int unsigned Columns = Width / TileWidth;

  // row select follows the registered read
  if (Rows == 1) begin : g_single_row
    assign data = row_data[0];
  end else begin : g_row_copies
    logic access_read;
    logic [RowWidth-1:0] access_row;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        access_read <= 1'b0;
      end else begin
        access_read <= read;
      end
      access_row <= row;
    end

    // a copy per tile
    for (genvar c = 0; c < Columns; c++) begin : g_tile
      logic [RowWidth-1:0] read_row;

      tvn_keep_copy #(
          .Width(RowWidth)
      ) u_read_row (
          .clk(clk),
          .rst_n(rst_n),
          .en(access_read),
          .d(access_row),
          .q(read_row)
      );

      assign data[c*TileWidth+:TileWidth] = row_data[read_row][c*TileWidth+:TileWidth];
    end
  end

endmodule
