module tvn_asm_checker
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512,
    localparam int unsigned BeatCount = tvn_code_pkg::BaseCols * Z / StreamWidth,
    localparam int unsigned BeatWidth = $clog2(BeatCount),
    localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols)
) (
    input logic clk,
    input logic rst_n,

    input logic reserve_valid,
    input logic reserve_ready,
    input logic reserve_killed,
    input soft_buf_t reserve_grant,

    input logic write_valid,
    input soft_buf_t write_buffer,
    input logic [BeatWidth-1:0] write_beat,
    input logic write_last,
    input logic write_owned,
    input logic take,

    input logic req_valid,
    input logic req_ready,
    input logic [ColWidth-1:0] req_col,
    input logic rsp_valid,

    input logic [TagCount-1:0] busy,

    input logic [SoftBufCount-1:0] owned,
    input tag_t owner_tag[SoftBufCount],
    input logic [SoftBufCount-1:0] burst_open,
    input logic [SoftBufCount-1:0] release_pending,
    input logic [SoftBufCount-1:0] release_hit,
    input logic [SoftBufCount-1:0] burst_start,

    input logic merge_valid,
    input logic [StreamWidth-1:0] merge_data,
    input logic [StreamWidth-1:0][SoftCountWidth-1:0] merge_old,
    input logic [StreamWidth-1:0][SoftCountWidth-1:0] merge_new
);

  localparam logic [SoftCountWidth-1:0] CountMax = '1;

  logic grant_fire;
  logic request_fire;
  logic [SoftBufCount-1:0] below_grant;
  logic [TagCount-1:0] owner_busy;
  logic merge_steps;
  logic merge_adds;

  assign grant_fire   = reserve_valid && reserve_ready;
  assign request_fire = req_valid && req_ready;

  always_comb begin
    for (int b = 0; b < SoftBufCount; b++) begin
      below_grant[b] = b < int'(reserve_grant);
    end
  end

  always_comb begin
    owner_busy = '0;
    for (int b = 0; b < SoftBufCount; b++) begin
      if (owned[b]) begin
        owner_busy[owner_tag[b]] = 1'b1;
      end
    end
  end

  // a count never wraps past its ceiling
  always_comb begin
    merge_steps = 1'b1;
    merge_adds  = 1'b1;
    for (int i = 0; i < StreamWidth; i++) begin
      if (merge_new[i] != merge_old[i] && {1'b0, merge_new[i]} != {1'b0, merge_old[i]} + 1'b1) begin
        merge_steps = 1'b0;
      end
      if ((merge_new[i] != merge_old[i]) != (merge_data[i] && merge_old[i] != CountMax)) begin
        merge_adds = 1'b0;
      end
    end
  end

  outputs_clear_after_reset :
  assert property (@(posedge clk) !rst_n |=> !rsp_valid);

  // reservation
  ready_while_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_ready == (!(&owned) && !reserve_killed));

  grant_of_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> !owned[reserve_grant]);

  grant_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_ready |-> (owned & below_grant) == below_grant);

  granted_buffer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |=> owned[$past(reserve_grant)]);

  busy_follows_owners :
  assert property (@(posedge clk) disable iff (!rst_n) busy == owner_busy);

  // writes
  stale_beat_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid && !write_owned |-> !take);

  beat_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_beat < BeatWidth'(BeatCount));

  merge_moves_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> merge_steps);

  merge_adds_its_bit :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> merge_adds);

  // column reads
  column_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_col < ColWidth'(tvn_code_pkg::BaseCols));

  response_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) request_fire |-> ##2 rsp_valid);

  response_only_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(request_fire, 2));

  // release rules per buffer
  for (genvar b = 0; b < SoftBufCount; b++) begin : g_buffer
    logic ends_here;

    assign ends_here = write_last && write_buffer == soft_buf_t'(b);

    free_buffer_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !owned[b] |-> !burst_open[b] && !release_pending[b]);

    open_burst_keeps_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned[b] && burst_open[b] && !ends_here |=> owned[b]);

    pending_release_at_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned[b] && (release_pending[b] || release_hit[b]) && ends_here |=> !owned[b]);

    release_without_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned[b] && release_hit[b] && !burst_open[b] && !burst_start[b] |=> !owned[b]);

    owned_until_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned[b] && !release_hit[b] && !release_pending[b] |=> owned[b]);
  end

endmodule
