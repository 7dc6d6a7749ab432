module tvn_sched_reader #(
    parameter int unsigned Width   = 512,
    parameter int unsigned Columns = 72,
    parameter int unsigned Latency = 1
) (
    input logic clk,
    input logic rst_n,

    input logic start,

    output logic read_en,
    input logic read_ready,
    output logic [$clog2(Columns)-1:0] read_col,
    input logic read_valid,
    input logic [Width-1:0] read_data,

    output logic out_valid,
    input logic out_ready,
    output logic [Width-1:0] out_data,
    output logic [$clog2(Columns)-1:0] out_col,
    output logic out_last
);

  localparam int unsigned ColWidth = $clog2(Columns);
  localparam logic [ColWidth-1:0] LastCol = ColWidth'(Columns - 1);

  // two entries beyond the read latency keep a column a cycle
  // without a path from out_ready to the read port
  localparam int unsigned SkidDepth = Latency + 2;
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);

  logic issuing;
  logic read_fire;
  logic [Latency-1:0] in_flight;
  logic [SkidCountWidth-1:0] in_flight_count;
  logic [SkidCountWidth-1:0] skid_count;

  // the read credit keeps the skid from filling, which the fifo checker confirms
  // verilator lint_off UNUSEDSIGNAL
  logic skid_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic out_fire;

  always_comb begin
    in_flight_count = '0;
    for (int i = 0; i < Latency; i++) begin
      in_flight_count = in_flight_count + SkidCountWidth'(in_flight[i]);
    end
  end

  assign read_en   = issuing && (skid_count + in_flight_count) < SkidCountWidth'(SkidDepth);
  assign read_fire = read_en && read_ready;
  assign out_fire  = out_valid && out_ready;
  assign out_last  = out_col == LastCol;

  // read side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing   <= 1'b0;
      read_col  <= '0;
      in_flight <= '0;
    end else begin
      in_flight <= Latency'({in_flight, read_fire});
      if (start) begin
        issuing  <= 1'b1;
        read_col <= '0;
      end else if (read_fire) begin
        issuing  <= read_col != LastCol;
        read_col <= read_col + 1'b1;
      end
    end
  end

  // output side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_col <= '0;
    end else if (start) begin
      out_col <= '0;
    end else if (out_fire) begin
      out_col <= out_col + 1'b1;
    end
  end

  tvn_fifo #(
      .Width(Width),
      .Depth(SkidDepth)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_valid),
      .push_ready(skid_push_ready),
      .push_data(read_data),
      .pop_valid(out_valid),
      .pop_ready(out_ready),
      .pop_data(out_data),
      .count(skid_count)
  );

endmodule
