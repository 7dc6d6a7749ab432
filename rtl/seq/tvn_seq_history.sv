module tvn_seq_history
  import tvn_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input logic clk,
    input logic rst_n,

    input logic load_valid,
    input tag_t load_tag,
    input gen_t load_gen,
    input logic [DieWidth-1:0] load_die,
    input logic [PageTypeWidth-1:0] load_page_type,
    input page_offsets_t load_offsets,

    input logic start_valid,
    input tag_t start_tag,

    tvn_committed_if.seq committed,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,

    input logic [$clog2(Depth+1)-1:0] reserved,
    output logic room,

    output logic write_valid,
    output logic [DieWidth-1:0] write_die,
    output logic [PageTypeWidth-1:0] write_page_type,
    output page_offsets_t write_offsets,

    output logic [TagCount-1:0] busy
);

  localparam int unsigned OwedCountWidth = $clog2(Depth + 1);
  localparam int unsigned IndexWidth = Depth > 1 ? $clog2(Depth) : 1;

  typedef struct packed {
    tag_t tag;
    gen_t gen;
    logic [DieWidth-1:0] die;
    logic [PageTypeWidth-1:0] page_type;
    page_offsets_t offsets;
  } owed_t;

  owed_t owed[Depth];
  logic [Depth-1:0] owed_valid;
  logic [Depth-1:0] owed_granted;
  logic [TagCount-1:0] granted_tags;

  logic [OwedCountWidth-1:0] owed_count;
  logic load_free_found;
  logic [IndexWidth-1:0] load_index;
  logic load_granted;
  logic fire;
  logic [IndexWidth-1:0] fire_index;
  logic write_due;

  function automatic logic notice_hits(input tag_t tag, input gen_t gen);
    return committed.valid && committed.tag == tag && committed.gen == gen;
  endfunction

  // output grants of the current request of each tag
  // A grant can reach this unit before the crc verdict that it follows has left stage 2, so
  // it is kept until the next start of the tag.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_tags <= '0;
    end else begin
      if (start_valid) begin
        granted_tags[start_tag] <= 1'b0;
      end
      if (committed.valid) begin
        granted_tags[committed.tag] <= 1'b1;
      end
    end
  end

  // free entry for a load, and the entry written next
  always_comb begin
    owed_count = '0;
    load_free_found = 1'b0;
    load_index = '0;
    fire = 1'b0;
    fire_index = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      owed_count = owed_count + OwedCountWidth'(owed_valid[index]);
      if (!owed_valid[index] && !load_free_found) begin
        load_free_found = 1'b1;
        load_index = IndexWidth'(index);
      end
      if (owed_valid[index] && owed_granted[index] && !fire) begin
        fire = 1'b1;
        fire_index = IndexWidth'(index);
      end
    end
  end

  assign load_granted = granted_tags[load_tag] || notice_hits(load_tag, load_gen);

  // The crc source is admitted only while every passing verdict in stage 1 and 2 could still
  // find a free entry, so a load never meets a full table.
  assign room = (OwedCountWidth + 1)'(owed_count) + (OwedCountWidth + 1)'(reserved) <
      (OwedCountWidth + 1)'(Depth);

  // owed writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_valid <= '0;
      owed_granted <= '0;
    end else begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (owed_valid[index] && notice_hits(owed[index].tag, owed[index].gen)) begin
          owed_granted[index] <= 1'b1;
        end
        if (owed_valid[index] && kill_valid && owed[index].tag == kill_tag &&
            owed[index].gen == kill_gen) begin
          owed_valid[index] <= 1'b0;
        end
      end
      if (fire) begin
        owed_valid[fire_index] <= 1'b0;
      end
      if (load_valid && load_free_found) begin
        owed_valid[load_index] <= 1'b1;
        owed_granted[load_index] <= load_granted;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid && load_free_found) begin
      owed[load_index] <= '{
          tag: load_tag,
          gen: load_gen,
          die: load_die,
          page_type: load_page_type,
          offsets: load_offsets
      };
    end
  end

  // history write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_due <= 1'b0;
    end else begin
      write_due <= fire;
    end
  end

  assign write_valid = rst_n && write_due;

  always_ff @(posedge clk) begin
    if (fire) begin
      write_die <= owed[fire_index].die;
      write_page_type <= owed[fire_index].page_type;
      write_offsets <= owed[fire_index].offsets;
    end
  end

  always_comb begin
    busy = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      if (owed_valid[index]) begin
        busy[owed[index].tag] = 1'b1;
      end
    end
  end

endmodule
