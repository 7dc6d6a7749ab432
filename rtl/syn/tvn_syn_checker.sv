module tvn_syn_checker
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input logic fdata_tvalid,
    input logic fdata_tready,
    input logic [StreamWidth-1:0] fdata_tdata,
    input logic [ReadIdWidth-1:0] fdata_tid,
    input logic fdata_tlast,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,

    input read_entry_t lookup_entry,
    input logic lookup_free_valid,
    input read_id_t lookup_free_id,

    input logic done_valid,
    input logic done_ready,
    input tag_t done_tag,
    input gen_t done_gen,
    input read_id_t done_read_id,
    input read_kind_e done_kind,
    input read_aux_t done_aux,
    input read_result_e done_result,
    input hard_buf_t done_hard_buf,
    input logic [CountWidth-1:0] done_zero_count,
    input logic [CountWidth-1:0] done_syndrome_weight,

    input logic alloc_valid,
    input logic alloc_ready,
    input hard_buf_t alloc_buf,
    input logic write_valid,
    input hard_buf_t write_buf,
    input logic syndrome_valid,
    input hard_buf_t syndrome_buf,
    input logic free_valid,
    input hard_buf_t free_buf,

    input logic soft_valid,
    input soft_buf_t soft_buffer,
    input logic [$clog2(tvn_code_pkg::BaseCols*Z/StreamWidth)-1:0] soft_beat,
    input logic [StreamWidth-1:0] soft_data,
    input logic soft_last,

    input logic figures_valid,
    input tag_t figures_tag,
    input gen_t figures_gen,
    input read_aux_t figures_aux,
    input logic [CountWidth-1:0] figures_syndrome_weight
);

  localparam int unsigned BeatCount = tvn_code_pkg::BaseCols * Z / StreamWidth;
  localparam int unsigned IndexWidth = $clog2(BeatCount + 1);
  localparam int unsigned SoftBeatWidth = $clog2(BeatCount);

  read_entry_t entry_seen;
  logic beat;
  logic first_beat;
  logic in_burst;
  logic burst_entry_valid;
  read_id_t burst_id;
  logic burst_has_buf;
  hard_buf_t burst_buf;
  logic alloc_fire;
  logic done_fire;
  logic done_handover;
  logic first_hard;
  logic expect_id_free;
  read_id_t expect_id;
  logic [HardBufCount-1:0] owned;
  logic first_soft;
  logic soft_now;
  logic burst_soft;
  soft_buf_t burst_unit;
  soft_buf_t unit_now;
  logic [IndexWidth-1:0] burst_index;
  logic [IndexWidth-1:0] index_now;
  logic expect_soft_valid;
  logic expect_soft_last;
  soft_buf_t expect_buffer;
  logic [SoftBeatWidth-1:0] expect_beat;
  logic [StreamWidth-1:0] expect_data;

  // an entry whose read ID is freed in this cycle is free to a burst that starts now
  always_comb begin
    entry_seen = lookup_entry;
    if (lookup_free_valid && lookup_free_id == fdata_tid) begin
      entry_seen.valid = 1'b0;
    end
  end

  assign beat = fdata_tvalid && fdata_tready;
  assign first_beat = beat && !in_burst;
  assign alloc_fire = alloc_valid && alloc_ready;
  assign done_fire = done_valid && done_ready;
  assign done_handover = done_result == ReadClean || done_result == ReadErrors;
  assign first_hard = entry_seen.valid && !entry_seen.discard && entry_seen.kind == ReadKindHard;
  assign first_soft = entry_seen.valid && !entry_seen.discard
      && entry_seen.kind == ReadKindSoft
      && !(kill_valid && kill_tag == entry_seen.tag && kill_gen == entry_seen.gen);
  assign soft_now = in_burst ? burst_soft : first_soft;
  assign unit_now = in_burst ? burst_unit : entry_seen.aux.unit;
  assign index_now = in_burst ? burst_index : '0;

  // soft beats expected on the assembler port one cycle after they are taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_soft <= 1'b0;
      burst_unit <= '0;
      burst_index <= '0;
      expect_soft_valid <= 1'b0;
      expect_soft_last <= 1'b0;
    end else begin
      if (beat) begin
        burst_soft  <= soft_now;
        burst_unit  <= unit_now;
        burst_index <= index_now < IndexWidth'(BeatCount) ? index_now + 1'b1 : index_now;
      end
      expect_soft_valid <= beat && soft_now && index_now < IndexWidth'(BeatCount);
      expect_soft_last  <= beat && soft_now && fdata_tlast;
    end
    expect_buffer <= unit_now;
    expect_beat   <= SoftBeatWidth'(index_now);
    expect_data   <= fdata_tdata;
  end

  // burst tracking from the handshake alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      burst_entry_valid <= 1'b0;
      burst_id <= '0;
      burst_has_buf <= 1'b0;
      burst_buf <= '0;
      expect_id_free <= 1'b0;
      expect_id <= '0;
    end else begin
      if (beat) begin
        in_burst <= !fdata_tlast;
      end
      if (first_beat) begin
        burst_entry_valid <= entry_seen.valid;
        burst_id <= fdata_tid;
        burst_has_buf <= alloc_fire;
        burst_buf <= alloc_buf;
      end
      expect_id_free <= beat && fdata_tlast && (first_beat ? entry_seen.valid : burst_entry_valid);
      expect_id <= fdata_tid;
    end
  end

  // buffer ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      for (int buffer = 0; buffer < HardBufCount; buffer++) begin
        if (alloc_fire && alloc_buf == hard_buf_t'(buffer)) begin
          owned[buffer] <= 1'b1;
        end else if (free_valid && free_buf == hard_buf_t'(buffer)) begin
          owned[buffer] <= 1'b0;
        end else if (done_fire && done_handover && done_hard_buf == hard_buf_t'(buffer)) begin
          owned[buffer] <= 1'b0;
        end
      end
    end
  end

  // nothing leaves in reset or in the cycle after it
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !fdata_tready && !alloc_valid);

  outputs_clear_after_reset :
  assert property (@(posedge clk) !rst_n |=> !done_valid && !write_valid
      && !syndrome_valid && !free_valid && !lookup_free_valid);

  // handshakes
  done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      {done_tag, done_gen, done_read_id,
      done_kind, done_result, done_hard_buf, done_zero_count, done_syndrome_weight}
  ));

  alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_ready |=> alloc_valid);

  // results by read kind
  done_result_hard :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_kind == ReadKindHard |-> done_result inside
      {ReadClean, ReadErrors, ReadErased, ReadFault, ReadBadLength});

  done_result_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_kind == ReadKindSweep |-> done_result inside
      {ReadSwept, ReadFault, ReadBadLength});

  done_result_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_kind == ReadKindSoft |-> done_result inside
      {ReadMerged, ReadFault, ReadBadLength});

  // soft beats go to the assembler without a hard buffer and never stall
  alloc_only_hard :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> entry_seen.valid && entry_seen.kind == ReadKindHard);

  soft_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdata_tvalid && soft_now && !fdata_tlast |-> fdata_tready);

  soft_write_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) soft_valid == expect_soft_valid);

  soft_last_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n) soft_last == expect_soft_last);

  soft_write_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_valid |-> soft_buffer == expect_buffer && soft_beat == expect_beat
      && soft_data == expect_data);

  soft_last_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) soft_last |-> soft_buffer == expect_buffer);

  // figures go out with the read_done of their sweep burst
  figures_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      figures_valid |-> done_valid && done_kind == ReadKindSweep && done_result == ReadSwept
      && done_tag == figures_tag && done_gen == figures_gen && done_aux == figures_aux
      && done_syndrome_weight == figures_syndrome_weight);

  // one buffer per hard burst, taken with its first beat
  alloc_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> first_beat);

  hard_burst_allocates :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat && first_hard |-> alloc_fire);

  alloc_of_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !owned[alloc_buf]);

  // every buffer leaves exactly once, by a free or a handover
  free_of_owned_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> owned[free_buf]);

  handover_of_owned_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_fire && done_handover |-> owned[done_hard_buf]);

  no_free_and_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_fire && done_handover |-> !(free_valid && free_buf == done_hard_buf));

  released_before_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_kind == ReadKindHard && !done_handover |-> !owned[done_hard_buf]
      || (free_valid && free_buf == done_hard_buf));

  writes_to_owned_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> owned[write_buf]);

  syndrome_to_owned_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) syndrome_valid |-> owned[syndrome_buf]);

  // a buffer being written is kept until the burst's last beat
  no_free_mid_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_burst && burst_has_buf |-> !(free_valid && free_buf == burst_buf));

  // read IDs are freed once, the cycle after the last beat of a known burst
  id_free_follows_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_free_valid == expect_id_free);

  id_free_names_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_free_valid |-> lookup_free_id == expect_id);

  // the read ID is held for the whole burst
  tid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdata_tvalid && in_burst |-> fdata_tid == burst_id);

endmodule
