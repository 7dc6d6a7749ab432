module tvn_syn
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input  logic         fdata_tvalid,
    output logic         fdata_tready,
    input  logic [127:0] fdata_tdata,
    input  logic [  4:0] fdata_tid,
    input  logic         fdata_tlast,
    input  logic         fdata_tuser,

    tvn_read_lookup_if.syn   read_lookup,
    tvn_read_done_if.syn     read_done,
    tvn_hard_buf_if.syn      hard_buf,
    tvn_soft_write_if.syn    soft_write,
    tvn_sweep_figures_if.syn sweep_figures,
    tvn_kill_if.unit         kill,
    tvn_config_if.unit       config_bus,
    tvn_event_if.source      events
);

  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned BeatWidth = StreamWidth;
  localparam int unsigned BeatCount = Cols * Z / BeatWidth;
  localparam int unsigned BeatIndexWidth = $clog2(BeatCount + 1);
  localparam int unsigned SoftBeatWidth = $clog2(BeatCount);

  // a group is what one completing beat hands to the block engine
  localparam int unsigned GroupWidth = Z > BeatWidth ? Z : BeatWidth;
  localparam int unsigned GroupCols = GroupWidth / Z;
  localparam int unsigned GroupBeats = GroupWidth / BeatWidth;
  localparam int unsigned GroupBeatsLog2 = $clog2(GroupBeats);
  localparam int unsigned GroupCount = Cols / GroupCols;
  localparam int unsigned GroupIndexWidth = $clog2(GroupCount);

  typedef enum logic [2:0] {
    BurstHard,
    BurstSweep,
    BurstSoft,
    BurstDrop,
    BurstUnknown
  } burst_mode_e;

  if (Z < 64 || Z > 512 || (Z & (Z - 1)) != 0) begin : g_bad_z
    $error("tvn_syn needs a power-of-two Z from 64 to 512, got %0d", Z);
  end

  // input stage, the entry's tier is not needed here
  // verilator lint_off UNUSEDSIGNAL
  read_entry_t lookup_entry;
  read_entry_t tracker_entry;
  // verilator lint_on UNUSEDSIGNAL
  read_entry_t head_entry;
  logic head_valid;
  logic head_killed;
  logic in_burst;
  burst_mode_e burst_mode;
  burst_mode_e first_mode;
  burst_mode_e mode_now;
  tag_t burst_tag;
  gen_t burst_gen;
  tier_e burst_tier;
  read_id_t burst_read_id;
  hard_buf_t burst_buf;
  read_aux_t burst_aux;
  logic [BeatIndexWidth-1:0] burst_index;
  logic burst_fault;
  logic burst_killed;
  logic first_beat;
  logic [BeatIndexWidth-1:0] index_now;
  logic [BeatIndexWidth-1:0] index_next;
  logic beat_in_range;
  logic bad_length_now;
  logic slot_last;
  logic group_done;
  logic engine_needed;
  logic engine_room;
  logic soft_room;
  logic beat_accept;
  logic engine_beat;
  logic soft_beat;
  logic entry_kill_hit;
  logic burst_kill_hit;
  logic killed_now;
  logic fault_now;
  tag_t tag_now;
  gen_t gen_now;
  tier_e tier_now;
  read_id_t read_id_now;
  hard_buf_t buf_now;
  read_aux_t aux_now;
  logic [GroupWidth-1:0] group_data;
  logic [GroupIndexWidth-1:0] group_index;

  // engine and scan
  logic engine_free;
  logic engine_end;
  logic [Rows-1:0][Z-1:0] engine_syndrome;
  // the scan takes the sums at the end token only
  // verilator lint_off UNUSEDSIGNAL
  logic [Rows-1:0][Z-1:0] engine_sums;
  // verilator lint_on UNUSEDSIGNAL
  logic pend_valid;
  tag_t pend_tag;
  logic scan_valid;
  tag_t scan_tag;
  logic report_valid;
  logic report_ready;
  logic report_retire;
  gen_t report_gen;
  read_id_t report_read_id;
  hard_buf_t report_buf;
  logic report_sweep;
  read_aux_t report_aux;
  read_result_e report_result;
  logic report_fault;
  logic report_bad_length;
  logic report_dropped;
  logic report_counted;
  logic report_figures;
  logic report_handover;
  logic [CountWidth-1:0] report_zero_count;
  logic [CountWidth-1:0] report_ones_count;
  logic [CountWidth-1:0] report_weight;

  // soft bursts
  logic soft_valid_q;
  logic soft_last_q;
  soft_buf_t soft_buffer_q;
  tag_t soft_tag_q;
  gen_t soft_gen_q;
  tier_e soft_tier_q;
  logic [SoftBeatWidth-1:0] soft_beat_q;
  logic [BeatWidth-1:0] soft_data_q;
  logic soft_end_valid;
  tag_t soft_end_tag;
  gen_t soft_end_gen;
  read_id_t soft_end_read_id;
  read_aux_t soft_end_aux;
  read_result_e soft_end_result;
  logic soft_end_fault;
  logic soft_end_bad_length;
  logic soft_end_dropped;
  logic soft_end_kill_hit;
  logic soft_end_dropped_now;
  logic soft_end_counted;
  logic soft_retire;

  // outputs
  logic done_valid;
  tag_t done_tag;
  gen_t done_gen;
  read_id_t done_read_id;
  read_kind_e done_kind;
  read_aux_t done_aux;
  read_result_e done_result;
  hard_buf_t done_buf;
  logic [CountWidth-1:0] done_zero_count;
  logic [CountWidth-1:0] done_weight;
  logic free_valid;
  tag_t free_tag;
  hard_buf_t free_buf;
  logic figures_valid;
  tag_t figures_tag;
  gen_t figures_gen;
  read_aux_t figures_aux;
  logic [CountWidth-1:0] figures_ones;
  logic [CountWidth-1:0] figures_weight;
  logic id_free_valid;
  read_id_t id_free_id;
  logic event_unknown_id;
  logic event_bad_length;
  logic event_read_fault;

  // read ID lookup, held while a hard first beat waits for a buffer
  // The tracker clears an entry a cycle after the last beat of its burst, so a burst that
  // follows at once with the same read ID is taken as one of a free ID here.
  always_comb begin
    tracker_entry = read_lookup.entry;
    if (id_free_valid && id_free_id == fdata_tid) begin
      tracker_entry.valid = 1'b0;
    end
  end

  assign lookup_entry = head_valid ? head_entry : tracker_entry;

  // kill matches
  assign entry_kill_hit = kill.valid && kill.tag == lookup_entry.tag
      && kill.gen == lookup_entry.gen;
  assign burst_kill_hit = kill.valid && kill.tag == burst_tag && kill.gen == burst_gen;
  assign soft_end_kill_hit = kill.valid && kill.tag == soft_end_tag && kill.gen == soft_end_gen;

  // route at the first beat, a hard read killed here still takes its buffer and is dropped later
  always_comb begin
    if (!lookup_entry.valid) begin
      first_mode = BurstUnknown;
    end else if (lookup_entry.discard) begin
      first_mode = BurstDrop;
    end else if (lookup_entry.kind == ReadKindHard) begin
      first_mode = BurstHard;
    end else if (entry_kill_hit) begin
      first_mode = BurstDrop;
    end else if (lookup_entry.kind == ReadKindSweep) begin
      first_mode = BurstSweep;
    end else if (lookup_entry.kind == ReadKindSoft) begin
      first_mode = BurstSoft;
    end else begin
      first_mode = BurstDrop;
    end
  end

  // beat position
  assign first_beat = !in_burst;
  assign mode_now = in_burst ? burst_mode : first_mode;
  assign index_now = in_burst ? burst_index : '0;
  assign beat_in_range = index_now < BeatIndexWidth'(BeatCount);
  assign index_next = beat_in_range ? index_now + 1'b1 : index_now;
  assign bad_length_now = index_now != BeatIndexWidth'(BeatCount - 1);
  assign group_index = GroupIndexWidth'(index_now >> GroupBeatsLog2);
  assign group_done = beat_in_range && slot_last;

  if (GroupBeats > 1) begin : g_assemble
    logic [GroupWidth-BeatWidth-1:0] assembly;
    logic [GroupBeatsLog2-1:0] beat_slot;

    assign beat_slot  = index_now[GroupBeatsLog2-1:0];
    assign slot_last  = &beat_slot;
    assign group_data = {fdata_tdata, assembly};

    always_ff @(posedge clk) begin
      if (engine_beat && beat_in_range && !slot_last) begin
        assembly[beat_slot*BeatWidth+:BeatWidth] <= fdata_tdata;
      end
    end
  end else begin : g_direct
    assign slot_last  = 1'b1;
    assign group_data = fdata_tdata;
  end

  // burst fields as of this beat
  assign tag_now = first_beat ? lookup_entry.tag : burst_tag;
  assign gen_now = first_beat ? lookup_entry.gen : burst_gen;
  assign tier_now = first_beat ? lookup_entry.tier : burst_tier;
  assign read_id_now = first_beat ? fdata_tid : burst_read_id;
  assign buf_now = first_beat ? hard_buf.alloc_buf : burst_buf;
  assign aux_now = first_beat ? lookup_entry.aux : burst_aux;
  assign fault_now = (!first_beat && burst_fault) || fdata_tuser;
  assign killed_now = first_beat ? (head_valid && head_killed) || entry_kill_hit
      : burst_killed || burst_kill_hit;

  // handshake, soft beats wait only for the end slot and never on the assembler
  assign engine_needed = group_done || fdata_tlast;
  assign engine_room = (!engine_needed || engine_free) && (!fdata_tlast || !pend_valid);
  assign soft_room = !fdata_tlast || !soft_end_valid;
  assign hard_buf.alloc_valid = rst_n && fdata_tvalid && first_beat && mode_now == BurstHard
      && engine_room;

  always_comb begin
    unique case (mode_now)
      BurstHard: fdata_tready = rst_n && engine_room && (!first_beat || hard_buf.alloc_ready);
      BurstSweep: fdata_tready = rst_n && engine_room;
      BurstSoft: fdata_tready = rst_n && soft_room;
      default: fdata_tready = rst_n;
    endcase
  end

  assign beat_accept = fdata_tvalid && fdata_tready;
  assign engine_beat = beat_accept && (mode_now == BurstHard || mode_now == BurstSweep);
  assign soft_beat   = beat_accept && mode_now == BurstSoft;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      head_killed <= 1'b0;
      head_entry  <= '0;
    end else begin
      head_valid  <= fdata_tvalid && first_beat && mode_now == BurstHard && !beat_accept;
      head_killed <= fdata_tvalid && first_beat && !beat_accept && killed_now;
      if (!head_valid) begin
        head_entry <= tracker_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      burst_mode <= BurstUnknown;
      burst_tag <= '0;
      burst_gen <= '0;
      burst_tier <= TierHard;
      burst_read_id <= '0;
      burst_buf <= '0;
      burst_aux <= '0;
      burst_index <= '0;
      burst_fault <= 1'b0;
      burst_killed <= 1'b0;
    end else if (beat_accept) begin
      in_burst <= !fdata_tlast;
      burst_mode <= mode_now;
      burst_tag <= tag_now;
      burst_gen <= gen_now;
      burst_tier <= tier_now;
      burst_read_id <= read_id_now;
      burst_buf <= buf_now;
      burst_aux <= aux_now;
      burst_index <= index_next;
      burst_fault <= fault_now;
      burst_killed <= killed_now;
    end else if (in_burst && burst_kill_hit) begin
      burst_killed <= 1'b1;
    end
  end

  // read ID release at the last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_free_valid <= 1'b0;
      id_free_id <= '0;
      event_unknown_id <= 1'b0;
    end else begin
      id_free_valid <= beat_accept && fdata_tlast && mode_now != BurstUnknown;
      id_free_id <= read_id_now;
      event_unknown_id <= beat_accept && first_beat && mode_now == BurstUnknown;
    end
  end

  assign read_lookup.free_valid = id_free_valid;
  assign read_lookup.free_id = id_free_id;

  // columns, syndrome accumulation and counts
  tvn_block_engine #(
      .Z(Z),
      .LabelWidth(HardBufIdWidth)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .group_valid(engine_beat && engine_needed),
      .group_blocks(group_done),
      .group_end(fdata_tlast),
      .group_write(mode_now == BurstHard),
      .group_data(group_data),
      .group_index(group_index),
      .group_label(buf_now),
      .end_hold(scan_valid),
      .engine_free(engine_free),
      .column_valid(hard_buf.write_valid),
      .column_label(hard_buf.write_buf),
      .column_col(hard_buf.write_col),
      .column_data(hard_buf.write_data),
      .end_valid(engine_end),
      .end_syndrome(engine_syndrome),
      .row_sums(engine_sums)
  );

  tvn_syn_scan #(
      .Z(Z)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .count_valid(engine_beat && beat_in_range),
      .count_first(engine_beat && first_beat),
      .count_last(engine_beat && fdata_tlast),
      .count_data(fdata_tdata),
      .end_valid(engine_beat && fdata_tlast),
      .end_tag(tag_now),
      .end_gen(gen_now),
      .end_read_id(read_id_now),
      .end_buf(buf_now),
      .end_sweep(mode_now == BurstSweep),
      .end_aux(aux_now),
      .end_fault(fault_now),
      .end_bad_length(bad_length_now),
      .end_killed(killed_now),
      .end_discard(lookup_entry.discard),
      .pend_valid(pend_valid),
      .pend_tag(pend_tag),
      .kill_valid(kill.valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .syndrome_valid(engine_end),
      .syndrome(engine_syndrome),
      .scan_valid(scan_valid),
      .scan_tag(scan_tag),
      .row_valid(hard_buf.syndrome_valid),
      .row_buf(hard_buf.syndrome_buf),
      .row_index(hard_buf.syndrome_row),
      .row_data(hard_buf.syndrome_data),
      .erased_threshold(config_bus.cfg.erased_threshold),
      .report_valid(report_valid),
      .report_ready(report_ready),
      .report_gen(report_gen),
      .report_read_id(report_read_id),
      .report_buf(report_buf),
      .report_sweep(report_sweep),
      .report_aux(report_aux),
      .report_result(report_result),
      .report_fault(report_fault),
      .report_bad_length(report_bad_length),
      .report_dropped(report_dropped),
      .report_counted(report_counted),
      .report_figures(report_figures),
      .report_zero_count(report_zero_count),
      .report_ones_count(report_ones_count),
      .report_weight(report_weight)
  );

  // soft beats toward the assembler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_valid_q <= 1'b0;
      soft_last_q  <= 1'b0;
    end else begin
      soft_valid_q <= soft_beat && beat_in_range;
      soft_last_q  <= soft_beat && fdata_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (soft_beat) begin
      soft_buffer_q <= aux_now.unit;
      soft_tag_q    <= tag_now;
      soft_gen_q    <= gen_now;
      soft_tier_q   <= tier_now;
      soft_beat_q   <= SoftBeatWidth'(index_now);
      soft_data_q   <= fdata_tdata;
    end
  end

  assign soft_write.valid = soft_valid_q;
  assign soft_write.last = soft_last_q;
  assign soft_write.buffer = soft_buffer_q;
  assign soft_write.tag = soft_tag_q;
  assign soft_write.gen = soft_gen_q;
  assign soft_write.tier = soft_tier_q;
  assign soft_write.beat = soft_beat_q;
  assign soft_write.data = soft_data_q;

  // soft burst end waiting for the read_done slot
  assign soft_end_dropped_now = soft_end_dropped || soft_end_kill_hit;
  assign soft_retire = soft_end_valid && (soft_end_dropped_now || (report_ready && !report_valid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_end_valid   <= 1'b0;
      soft_end_dropped <= 1'b0;
      soft_end_counted <= 1'b0;
    end else if (soft_beat && fdata_tlast) begin
      soft_end_valid   <= 1'b1;
      soft_end_dropped <= killed_now || lookup_entry.discard;
      soft_end_counted <= !(killed_now || lookup_entry.discard);
    end else begin
      if (soft_retire) begin
        soft_end_valid <= 1'b0;
      end
      if (soft_end_kill_hit) begin
        soft_end_dropped <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (soft_beat && fdata_tlast) begin
      soft_end_tag <= tag_now;
      soft_end_gen <= gen_now;
      soft_end_read_id <= read_id_now;
      soft_end_aux <= aux_now;
      soft_end_fault <= fault_now;
      soft_end_bad_length <= bad_length_now;
      if (fault_now) begin
        soft_end_result <= ReadFault;
      end else if (bad_length_now) begin
        soft_end_result <= ReadBadLength;
      end else begin
        soft_end_result <= ReadMerged;
      end
    end
  end

  // read_done slot, the scan report first
  assign report_ready = !done_valid || read_done.ready;
  assign report_retire = report_valid && report_ready;
  assign report_handover = !report_sweep && !report_dropped
      && (report_result == ReadClean || report_result == ReadErrors);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      free_valid <= 1'b0;
      free_buf <= '0;
      figures_valid <= 1'b0;
      event_bad_length <= 1'b0;
      event_read_fault <= 1'b0;
    end else begin
      if (report_retire) begin
        done_valid <= !report_dropped;
      end else if (soft_retire && !soft_end_dropped_now) begin
        done_valid <= 1'b1;
      end else if (read_done.ready) begin
        done_valid <= 1'b0;
      end
      free_valid <= report_retire && !report_sweep && !report_handover;
      free_buf <= report_buf;
      free_tag <= scan_tag;
      figures_valid <= report_retire && report_figures;
      event_bad_length <= (report_retire && report_counted && report_bad_length)
          || (soft_retire && soft_end_counted && soft_end_bad_length);
      event_read_fault <= (report_retire && report_counted && report_fault)
          || (soft_retire && soft_end_counted && soft_end_fault);
    end
  end

  always_ff @(posedge clk) begin
    if (report_retire) begin
      done_tag <= scan_tag;
      done_gen <= report_gen;
      done_read_id <= report_read_id;
      done_kind <= report_sweep ? ReadKindSweep : ReadKindHard;
      done_aux <= report_aux;
      done_result <= report_result;
      done_buf <= report_sweep ? '0 : report_buf;
      done_zero_count <= report_zero_count;
      done_weight <= report_weight;
    end else if (soft_retire && !soft_end_dropped_now) begin
      done_tag <= soft_end_tag;
      done_gen <= soft_end_gen;
      done_read_id <= soft_end_read_id;
      done_kind <= ReadKindSoft;
      done_aux <= soft_end_aux;
      done_result <= soft_end_result;
      done_buf <= '0;
      done_zero_count <= '0;
      done_weight <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (report_retire) begin
      figures_tag <= scan_tag;
      figures_gen <= report_gen;
      figures_aux <= report_aux;
      figures_ones <= report_ones_count;
      figures_weight <= report_weight;
    end
  end

  assign read_done.valid = done_valid;
  assign read_done.tag = done_tag;
  assign read_done.gen = done_gen;
  assign read_done.read_id = done_read_id;
  assign read_done.kind = done_kind;
  assign read_done.aux = done_aux;
  assign read_done.result = done_result;
  assign read_done.hard_buf = done_buf;
  assign read_done.zero_count = done_zero_count;
  assign read_done.syndrome_weight = done_weight;

  assign hard_buf.free_valid = free_valid;
  assign hard_buf.free_buf = free_buf;

  assign sweep_figures.valid = figures_valid;
  assign sweep_figures.tag = figures_tag;
  assign sweep_figures.gen = figures_gen;
  assign sweep_figures.aux = figures_aux;
  assign sweep_figures.ones_count = figures_ones;
  assign sweep_figures.syndrome_weight = figures_weight;

  always_comb begin
    events.events = '0;
    events.events.unknown_id = event_unknown_id;
    events.events.bad_length = event_bad_length;
    events.events.read_fault = event_read_fault;
  end

  // tags with a burst, an ended burst or a read_done still here
  always_comb begin
    kill.busy = '0;
    if (in_burst && burst_mode != BurstUnknown) kill.busy[burst_tag] = 1'b1;
    if (head_valid) kill.busy[head_entry.tag] = 1'b1;
    if (pend_valid) kill.busy[pend_tag] = 1'b1;
    if (scan_valid) kill.busy[scan_tag] = 1'b1;
    if (soft_end_valid) kill.busy[soft_end_tag] = 1'b1;
    if (done_valid) kill.busy[done_tag] = 1'b1;
    // the tag stays busy until the scheduler has seen the release
    if (free_valid) kill.busy[free_tag] = 1'b1;
  end

endmodule
