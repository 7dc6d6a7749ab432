module tvn_llr_checker
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic map_valid,
    input logic map_ready,
    input logic map_slot,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] map_col,
    input logic map_last,
    input depth_e map_depth,
    input logic [PageTypeWidth-1:0] map_page_type,
    input logic [WlGroupWidth-1:0] map_wl_group,
    input logic [Z*SoftCountWidth-1:0] map_cells,

    input logic load_valid,
    input logic load_ready,
    input logic load_slot,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] load_col,
    input logic load_last,
    input logic [Z*LlrWidth-1:0] load_llr
);

  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);
  localparam int unsigned TagBits = ColWidth + 2;
  localparam int unsigned InFlightMax = 2;

  logic map_fire;
  logic load_fire;
  logic [1:0] in_flight;
  logic [TagBits-1:0] queue[InFlightMax];
  logic [TagBits-1:0] load_tag;
  logic [Z-1:0] lane_is_minus8;

  assign map_fire  = map_valid && map_ready;
  assign load_fire = load_valid && load_ready;
  assign load_tag  = {load_slot, load_last, load_col};

  // columns in flight, in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 2'(map_fire) - 2'(load_fire);
      if (load_fire) begin
        queue[0] <= queue[1];
      end
      if (map_fire) begin
        queue[1'(in_flight-2'(load_fire))] <= {map_slot, map_last, map_col};
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Z; lane++) begin
      lane_is_minus8[lane] = load_llr[lane*LlrWidth+:LlrWidth] == 4'b1000;
    end
  end

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !map_ready);

  load_clear_after_reset :
  assert property (@(posedge clk) !rst_n |=> !load_valid);

  map_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_valid && !map_ready |=> map_valid && $stable(
      {map_slot, map_col, map_last, map_depth, map_page_type, map_wl_group, map_cells}
  ));

  load_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && !load_ready |=> load_valid && $stable(
      {load_slot, load_col, load_last, load_llr}
  ));

  // no column lost, duplicated or reordered
  in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 2'(InFlightMax));

  load_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> in_flight != '0);

  load_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> load_tag == queue[0]);

  llr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> lane_is_minus8 == '0);

endmodule
