module tvn_seq_reserve
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    parameter int unsigned UnitWidth = 1
) (
    input logic clk,
    input logic rst_n,

    input logic want_valid,
    input tag_t want_tag,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic [TagCount-1:0] kill_mask,

    output tag_t pick_tag,
    input  gen_t pick_gen,

    output logic request_offered,
    input logic request_ready,
    output tag_t request_tag,
    output gen_t request_gen,
    input logic [UnitWidth-1:0] request_grant,

    output logic grant_valid,
    input logic grant_ready,
    output tag_t grant_tag,
    output gen_t grant_gen,
    output logic [UnitWidth-1:0] grant_unit,

    output logic [TagCount-1:0] busy
);

  logic [TagCount-1:0] wanted;
  logic request_valid;
  logic [TagWidth-1:0] pointer;
  logic select;
  logic request_fire;
  logic request_killed;

  assign pick_tag = round_robin_pick(wanted, pointer);
  assign request_offered = rst_n && request_valid;
  assign request_fire = request_offered && request_ready;
  assign request_killed = kill_valid && kill_tag == request_tag && kill_gen == request_gen;

  // A request stays on offer until granted, so a refused tag keeps its turn. The next pick
  // waits for the grant to be taken by the event pipeline.
  assign select = rst_n && wanted != '0 && !request_valid && !grant_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wanted <= '0;
    end else begin
      wanted <= (wanted | (want_valid ? TagCount'(1) << want_tag : '0)) & ~kill_mask &
          ~(select ? TagCount'(1) << pick_tag : '0);
    end
  end

  // request register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      pointer <= '0;
    end else if (select) begin
      request_valid <= !(kill_valid && kill_tag == pick_tag && kill_gen == pick_gen);
      pointer <= pick_tag + 1'b1;
    end else if (request_fire || request_killed) begin
      request_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      request_tag <= pick_tag;
      request_gen <= pick_gen;
    end
  end

  // grant held for the event pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
    end else if (request_fire) begin
      grant_valid <= 1'b1;
    end else if (grant_ready) begin
      grant_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      grant_tag  <= request_tag;
      grant_gen  <= request_gen;
      grant_unit <= request_grant;
    end
  end

  always_comb begin
    busy = wanted;
    if (request_valid) begin
      busy[request_tag] = 1'b1;
    end
    if (grant_valid) begin
      busy[grant_tag] = 1'b1;
    end
  end

endmodule
