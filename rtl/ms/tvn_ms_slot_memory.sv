module tvn_ms_slot_memory
  import tvn_pkg::*;
  import tvn_ms_schedule_pkg::*;
  import tvn_ms_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,

    // phase one reads
    input logic read_en,
    input logic [ColumnWidth-1:0] read_col,
    input logic [EdgeAddrWidth-1:0] read_edge_addr,
    input logic min_read_en,
    input logic [RowWidth-1:0] min_read_row,
    output logic [Z*AppWidth-1:0] app_rdata,
    output logic [Z-1:0] edge_rdata,
    output logic [Z*MinWordWidth-1:0] min_rdata,

    // phase two writes
    input logic write_en,
    input logic [ColumnWidth-1:0] write_col,
    input logic [EdgeAddrWidth-1:0] write_edge_addr,
    input logic [Z*AppWidth-1:0] app_wdata,
    input logic [Z-1:0] edge_wdata,
    input logic min_write_en,
    input logic [RowWidth-1:0] min_write_row,
    input logic [Z*MinWordWidth-1:0] min_wdata,

    // channel load
    input logic load_en,
    input logic [ColumnWidth-1:0] load_col,
    input logic [Z*AppWidth-1:0] load_app,
    input logic [Z-1:0] load_sign,

    // decision readout
    input logic out_en,
    input logic [ColumnWidth-1:0] out_col,
    output logic [Z-1:0] channel_sign
);

  logic [1:0] app_en;
  logic [1:0] app_we;
  logic [AppBankAddrWidth-1:0] app_addr[2];
  logic [Z*AppWidth-1:0] app_wdata_bank[2];
  logic [Z*AppWidth-1:0] app_rdata_bank[2];
  logic [1:0] edge_en;
  logic [1:0] edge_we;
  logic [EdgeAddrWidth-1:0] edge_addr[2];
  logic [Z-1:0] edge_rdata_bank[2];
  logic app_read_bank;
  logic edge_read_bank;

  // bank ports
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      app_en[b] = (read_en && read_col[0] == b[0]) || (write_en && write_col[0] == b[0]) ||
          (load_en && load_col[0] == b[0]) || (out_en && out_col[0] == b[0]);
      app_we[b] = (write_en && write_col[0] == b[0]) || (load_en && load_col[0] == b[0]);
      if (write_en && write_col[0] == b[0]) begin
        app_addr[b] = write_col[ColumnWidth-1:1];
        app_wdata_bank[b] = app_wdata;
      end else if (load_en) begin
        app_addr[b] = load_col[ColumnWidth-1:1];
        app_wdata_bank[b] = load_app;
      end else if (read_en) begin
        app_addr[b] = read_col[ColumnWidth-1:1];
        app_wdata_bank[b] = app_wdata;
      end else begin
        app_addr[b] = out_col[ColumnWidth-1:1];
        app_wdata_bank[b] = app_wdata;
      end

      edge_en[b]   = (read_en && read_col[0] == b[0]) || (write_en && write_col[0] == b[0]);
      edge_we[b]   = write_en && write_col[0] == b[0];
      edge_addr[b] = edge_we[b] ? write_edge_addr : read_edge_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en || out_en) begin
      app_read_bank <= read_en ? read_col[0] : out_col[0];
    end
    if (read_en) begin
      edge_read_bank <= read_col[0];
    end
  end

  assign app_rdata  = app_rdata_bank[app_read_bank];
  assign edge_rdata = edge_rdata_bank[edge_read_bank];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    tvn_ram_sp #(
        .Width(Z * AppWidth),
        .Depth(AppBankDepth)
    ) u_app (
        .clk(clk),
        .en(app_en[b]),
        .we(app_we[b]),
        .addr(app_addr[b]),
        .wdata(app_wdata_bank[b]),
        .rdata(app_rdata_bank[b])
    );

    tvn_ram_sp #(
        .Width(Z),
        .Depth(EdgeBankDepth)
    ) u_edge (
        .clk(clk),
        .en(edge_en[b]),
        .we(edge_we[b]),
        .addr(edge_addr[b]),
        .wdata(edge_wdata),
        .rdata(edge_rdata_bank[b])
    );
  end

  tvn_ram_1r1w #(
      .Width(Z * MinWordWidth),
      .Depth(Rows)
  ) u_min (
      .clk(clk),
      .read_en(min_read_en),
      .read_addr(min_read_row),
      .read_data(min_rdata),
      .write_en(min_write_en),
      .write_addr(min_write_row),
      .write_data(min_wdata)
  );

  tvn_ram_sp #(
      .Width(Z),
      .Depth(Columns)
  ) u_channel (
      .clk(clk),
      .en(load_en || out_en),
      .we(load_en),
      .addr(load_en ? load_col : out_col),
      .wdata(load_sign),
      .rdata(channel_sign)
  );

endmodule
