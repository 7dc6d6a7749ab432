module tvn_ms_slot_memory
  import tvn_pkg::*;
  import tvn_ms_schedule_pkg::*;
  import tvn_ms_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    // Every access is given a cycle before it reaches the macros, which see it from
    // registers. Read data follows one cycle after that.

    // phase one reads
    input logic read_en,
    input logic [ColumnWidth-1:0] read_col,
    input logic [EdgeAddrWidth-1:0] read_edge_addr,
    output logic [Z*AppWidth-1:0] app_rdata,
    output logic [Z-1:0] edge_rdata,

    // phase two writes, announced one more cycle ahead by write_soon
    input logic write_en,
    input logic [ColumnWidth-1:0] write_col,
    input logic [EdgeAddrWidth-1:0] write_edge_addr,
    input logic write_soon,
    input logic [Z*AppWidth-1:0] app_wdata,
    input logic [Z-1:0] edge_wdata,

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

  localparam int unsigned Copies = Z / LanesPerCopy;
  localparam int unsigned SourceCopies = (Copies + CopiesPerSource - 1) / CopiesPerSource;

  logic [1:0] edge_en;
  logic [1:0] edge_we;
  logic [EdgeAddrWidth-1:0] edge_addr[2];
  logic [Z-1:0] edge_rdata_bank[2];
  logic [Z*AppWidth-1:0] app_wdata_q;
  logic [Z-1:0] load_sign_q;
  logic [SourceCopies-1:0] edge_read;
  logic [SourceCopies-1:0] edge_read_bank;

  // The APP store has one read and one write port. Decode reads and the readout share
  // the read port and decode writes and loads the write port, and neither pair meets
  // in one slot.
  tvn_ram_1r1w #(
      .Width(Z * AppWidth),
      .Depth(Columns),
      .RegisteredInputs(1'b1),
      .TilesPerCopy(TilesPerCopy)
  ) u_app (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(read_en || out_en),
      .read_addr(read_en ? read_col : out_col),
      .write_en(write_en || load_en),
      .write_addr(write_en ? write_col : load_col),
      .write_data(app_wdata_q),
      .read_data(app_rdata)
  );

  // A load and a write of one slot never meet, so one register carries the write data
  // of both. Its select is taken a cycle early from write_soon.
  for (genvar g = 0; g < Copies; g++) begin : g_write_data
    localparam int unsigned First = g * LanesPerCopy;

    logic write_data_select;
    logic [LanesPerCopy*AppWidth-1:0] data;

    tvn_keep_copy u_write_data_select (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(write_soon),
        .q(write_data_select)
    );

    always_ff @(posedge clk) begin
      data <= write_data_select ? app_wdata[First*AppWidth+:LanesPerCopy*AppWidth] :
          load_app[First*AppWidth+:LanesPerCopy*AppWidth];
    end

    assign app_wdata_q[First*AppWidth+:LanesPerCopy*AppWidth] = data;
  end

  // edge-sign banks by column parity, read and written in one cycle on different banks
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      edge_en[b] = (read_en && read_col[0] == b[0]) || (write_en && write_col[0] == b[0]);
      if (write_en && write_col[0] == b[0]) begin
        edge_we[b]   = 1'b1;
        edge_addr[b] = write_edge_addr;
      end else begin
        edge_we[b]   = 1'b0;
        edge_addr[b] = read_edge_addr;
      end
    end
  end

  // edge bank select, a cycle behind the registered access and a copy per group of lanes,
  // fed from copies of the access
  for (genvar k = 0; k < SourceCopies; k++) begin : g_bank_source
    logic read;
    logic bank;

    tvn_keep_copy #(
        .Reset(1'b1)
    ) u_read (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(read_en),
        .q(read)
    );

    tvn_keep_copy u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(read_col[0]),
        .q(bank)
    );

    assign edge_read[k] = read;
    assign edge_read_bank[k] = bank;
  end

  for (genvar g = 0; g < Copies; g++) begin : g_read_bank
    localparam int unsigned First = g * LanesPerCopy;
    localparam int unsigned Source = g / CopiesPerSource;

    logic edge_bank;

    tvn_keep_copy u_edge_bank (
        .clk(clk),
        .rst_n(rst_n),
        .en(edge_read[Source]),
        .d(edge_read_bank[Source]),
        .q(edge_bank)
    );

    assign edge_rdata[First+:LanesPerCopy] = edge_rdata_bank[edge_bank][First+:LanesPerCopy];
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    tvn_ram_sp #(
        .Width(Z),
        .Depth(EdgeBankDepth),
        .RegisteredInputs(1'b1),
        .TilesPerCopy(TilesPerCopy)
    ) u_edge (
        .clk(clk),
        .rst_n(rst_n),
        .en(edge_en[b]),
        .we(edge_we[b]),
        .addr(edge_addr[b]),
        .wdata(edge_wdata),
        .rdata(edge_rdata_bank[b])
    );
  end

  always_ff @(posedge clk) begin
    load_sign_q <= load_sign;
  end

  tvn_ram_sp #(
      .Width(Z),
      .Depth(Columns),
      .RegisteredInputs(1'b1),
      .TilesPerCopy(TilesPerCopy)
  ) u_channel (
      .clk(clk),
      .rst_n(rst_n),
      .en(load_en || out_en),
      .we(load_en),
      .addr(load_en ? load_col : out_col),
      .wdata(load_sign_q),
      .rdata(channel_sign)
  );

endmodule
