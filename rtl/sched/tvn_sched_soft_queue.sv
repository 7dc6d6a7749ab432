module tvn_sched_soft_queue #(
    parameter int unsigned RecordWidth = 8
) (
    input logic clk,
    input logic rst_n,

    input logic push,
    input tvn_pkg::soft_buf_t push_buf,
    input tvn_pkg::tag_t push_tag,
    input tvn_pkg::gen_t push_gen,
    input logic [RecordWidth-1:0] push_record,

    input logic kill_valid,
    input tvn_pkg::tag_t kill_tag,
    input tvn_pkg::gen_t kill_gen,

    output logic pick_valid,
    input logic take,
    output tvn_pkg::soft_buf_t pick_buf,
    output tvn_pkg::tag_t pick_tag,
    output tvn_pkg::gen_t pick_gen,
    output logic [RecordWidth-1:0] pick_record,

    output logic [tvn_pkg::SoftBufCount-1:0] queued,
    output logic [tvn_pkg::TagCount-1:0] busy
);
  import tvn_pkg::*;

  localparam int unsigned Entries = SoftBufCount;

  tag_t tag[Entries];
  gen_t gen[Entries];
  logic [RecordWidth-1:0] record[Entries];
  logic [Entries-1:0][Entries-1:0] older;
  logic [Entries-1:0] kill_hit;
  logic [Entries-1:0] oldest;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      kill_hit[e] = queued[e] && kill_valid && tag[e] == kill_tag && gen[e] == kill_gen;
    end
  end

  // oldest waiting job
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      oldest[e] = queued[e];
      for (int other = 0; other < Entries; other++) begin
        if (other != e && older[other][e] && queued[other]) oldest[e] = 1'b0;
      end
    end
  end

  always_comb begin
    pick_buf = '0;
    for (int e = 0; e < Entries; e++) begin
      if (oldest[e]) pick_buf = soft_buf_t'(e);
    end
  end

  assign pick_valid = |oldest && !kill_hit[pick_buf];
  assign pick_tag = tag[pick_buf];
  assign pick_gen = gen[pick_buf];
  assign pick_record = record[pick_buf];

  // entries, one per soft buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      older  <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (kill_hit[e] || (take && pick_buf == soft_buf_t'(e))) queued[e] <= 1'b0;
      end
      if (push) begin
        queued[push_buf] <= 1'b1;
        for (int other = 0; other < Entries; other++) begin
          older[push_buf][other] <= 1'b0;
          older[other][push_buf] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      tag[push_buf] <= push_tag;
      gen[push_buf] <= push_gen;
      record[push_buf] <= push_record;
    end
  end

  always_comb begin
    busy = '0;
    for (int e = 0; e < Entries; e++) begin
      if (queued[e]) busy[tag[e]] = 1'b1;
    end
  end

endmodule
