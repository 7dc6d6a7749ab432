module tvn_seq_reserve
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    parameter int unsigned UnitWidth = 1,
    // no release line at 0, for a unit that frees its own units
    parameter int unsigned ReleaseStages = 1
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

    input logic release_request,
    input logic [UnitWidth-1:0] release_request_unit,
    input tag_t release_request_tag,
    input gen_t release_request_gen,
    output logic release_valid,
    output logic [UnitWidth-1:0] release_unit,
    output tag_t release_tag,
    output gen_t release_gen,

    output logic [TagCount-1:0] busy
);

  typedef struct packed {
    logic [UnitWidth-1:0] unit;
    tag_t tag;
    gen_t gen;
  } release_t;

  logic [TagCount-1:0] wanted;
  logic request_valid;
  logic [TagWidth-1:0] pointer;
  logic select;
  logic request_fire;
  logic request_killed;
  logic [TagCount-1:0] release_busy;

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

  // release line
  if (ReleaseStages > 0) begin : g_release
    logic [ReleaseStages-1:0] release_pending;
    release_t release_line[ReleaseStages];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        release_pending <= '0;
      end else begin
        release_pending[0] <= release_request;
        for (int unsigned index = 1; index < ReleaseStages; index++) begin
          release_pending[index] <= release_pending[index-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      release_line[0].unit <= release_request_unit;
      release_line[0].tag  <= release_request_tag;
      release_line[0].gen  <= release_request_gen;
      for (int unsigned index = 1; index < ReleaseStages; index++) begin
        release_line[index] <= release_line[index-1];
      end
    end

    assign release_valid = rst_n && release_pending[ReleaseStages-1];
    assign release_unit  = release_line[ReleaseStages-1].unit;
    assign release_tag   = release_line[ReleaseStages-1].tag;
    assign release_gen   = release_line[ReleaseStages-1].gen;

    always_comb begin
      release_busy = '0;
      for (int unsigned index = 0; index < ReleaseStages; index++) begin
        if (release_pending[index]) begin
          release_busy[release_line[index].tag] = 1'b1;
        end
      end
    end
  end else begin : g_no_release
    // verilator lint_off UNUSEDSIGNAL
    logic unused_release;
    assign unused_release = ^{
      release_request, release_request_unit, release_request_tag, release_request_gen
    };
    // verilator lint_on UNUSEDSIGNAL
    assign release_valid = 1'b0;
    assign release_unit = '0;
    assign release_tag = '0;
    assign release_gen = '0;
    assign release_busy = '0;
  end

  always_comb begin
    busy = wanted | release_busy;
    if (request_valid) begin
      busy[request_tag] = 1'b1;
    end
    if (grant_valid) begin
      busy[grant_tag] = 1'b1;
    end
  end

endmodule
