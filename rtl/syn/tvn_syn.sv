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

    tvn_read_lookup_if.syn read_lookup,
    tvn_read_done_if.syn   read_done,
    tvn_hard_buf_if.syn    hard_buf,
    tvn_kill_if.unit       kill,
    tvn_config_if.unit     config_bus,
    tvn_event_if.source    events
);

  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned BeatWidth = StreamWidth;
  localparam int unsigned BeatCount = Cols * Z / BeatWidth;
  localparam int unsigned BeatIndexWidth = $clog2(BeatCount + 1);
  localparam int unsigned ColWidth = $clog2(Cols);
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned RowCountWidth = $clog2(Rows + 1);
  localparam int unsigned ShiftWidth = $clog2(Z);
  localparam int unsigned ShiftLowWidth = ShiftWidth / 2;

  // a group is what one completing beat hands to the block engine
  localparam int unsigned GroupWidth = Z > BeatWidth ? Z : BeatWidth;
  localparam int unsigned GroupCols = GroupWidth / Z;
  localparam int unsigned GroupBeats = GroupWidth / BeatWidth;
  localparam int unsigned GroupBeatsLog2 = $clog2(GroupBeats);
  localparam int unsigned GroupCount = Cols / GroupCols;
  localparam int unsigned GroupIndexWidth = $clog2(GroupCount);
  localparam int unsigned ColWeightMax = 4;
  localparam int unsigned GroupSlots = ColWeightMax * GroupCols;
  localparam int unsigned SlotWidth = $clog2(GroupSlots);
  localparam int unsigned SelectWidth = GroupCols > 1 ? $clog2(GroupCols) : 1;

  // popcount split
  localparam int unsigned ChunkWidth = 64;
  localparam int unsigned Chunks = Z / ChunkWidth;
  localparam int unsigned ChunkCountWidth = $clog2(ChunkWidth + 1);
  localparam int unsigned BeatCountWidth = $clog2(BeatWidth + 1);

  typedef enum logic [1:0] {
    BurstHard,
    BurstDrop,
    BurstUnknown
  } burst_mode_e;

  typedef struct packed {
    logic first;
    logic last;
    logic [SelectWidth-1:0] select;
    logic [RowWidth-1:0] row;
    logic [ShiftWidth-1:0] shift;
  } block_t;

  typedef block_t [GroupSlots-1:0] group_blocks_t;
  typedef group_blocks_t [GroupCount-1:0] block_table_t;

  // blocks of each group in column then row order, shifts reduced to Z
  function automatic block_table_t build_block_table();
    block_table_t blocks;
    int slot;
    logic [ColWidth-1:0] col;
    int shift;
    bit first;
    blocks = '0;
    for (int group = 0; group < GroupCount; group++) begin
      slot = 0;
      for (int select = 0; select < GroupCols; select++) begin
        col   = ColWidth'(group * GroupCols + select);
        first = 1'b1;
        for (int row = 0; row < Rows; row++) begin
          shift = tvn_code_pkg::BaseShift[row][col];
          if (shift >= 0 && slot < GroupSlots) begin
            blocks[group][slot].first = first;
            blocks[group][slot].select = SelectWidth'(select);
            blocks[group][slot].row = RowWidth'(row);
            blocks[group][slot].shift = ShiftWidth'(shift % Z);
            first = 1'b0;
            slot++;
          end
        end
      end
      if (slot > 0) blocks[group][slot-1].last = 1'b1;
    end
    return blocks;
  endfunction

  function automatic int unsigned column_weight_max();
    int unsigned weight;
    int unsigned heaviest = 0;
    for (int col = 0; col < Cols; col++) begin
      weight = 0;
      for (int row = 0; row < Rows; row++) begin
        if (tvn_code_pkg::BaseShift[row][col] >= 0) weight++;
      end
      if (weight > heaviest) heaviest = weight;
    end
    return heaviest;
  endfunction

  localparam block_table_t BlockTable = build_block_table();

  if (Z < 64 || Z > 512 || (Z & (Z - 1)) != 0) begin : g_bad_z
    $error("tvn_syn needs a power-of-two Z from 64 to 512, got %0d", Z);
  end
  if (column_weight_max() > ColWeightMax) begin : g_bad_weight
    $error("a base matrix column has more than %0d blocks", ColWeightMax);
  end

  function automatic logic [ChunkCountWidth-1:0] popcount64(input logic [ChunkWidth-1:0] bits);
    logic [1:0] level1[32];
    logic [2:0] level2[16];
    logic [3:0] level3[ 8];
    logic [4:0] level4[ 4];
    logic [5:0] level5[ 2];
    for (int i = 0; i < 32; i++) level1[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 16; i++) level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    for (int i = 0; i < 8; i++) level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    for (int i = 0; i < 4; i++) level4[i] = {1'b0, level3[2*i]} + {1'b0, level3[2*i+1]};
    for (int i = 0; i < 2; i++) level5[i] = {1'b0, level4[2*i]} + {1'b0, level4[2*i+1]};
    return {1'b0, level5[0]} + {1'b0, level5[1]};
  endfunction

  // check i of a block with shift s takes lane (i + s) mod Z
  function automatic logic [Z-1:0] rotate(input logic [Z-1:0] data,
                                          input logic [ShiftWidth-1:0] amount);
    logic [2*Z-1:0] doubled;
    doubled = {data, data};
    return doubled[{1'b0, amount}+:Z];
  endfunction

  // input stage
  read_entry_t lookup_entry;
  read_entry_t head_entry;
  logic head_valid;
  logic head_killed;
  logic in_burst;
  burst_mode_e burst_mode;
  burst_mode_e first_mode;
  burst_mode_e mode_now;
  tag_t burst_tag;
  gen_t burst_gen;
  read_id_t burst_read_id;
  hard_buf_t burst_buf;
  logic [BeatIndexWidth-1:0] burst_index;
  logic burst_fault;
  logic burst_killed;
  logic first_beat;
  logic [BeatIndexWidth-1:0] index_now;
  logic [BeatIndexWidth-1:0] index_next;
  logic beat_in_range;
  logic slot_last;
  logic group_done;
  logic engine_needed;
  logic hard_room;
  logic beat_accept;
  logic hard_beat;
  logic entry_kill_hit;
  logic burst_kill_hit;
  logic killed_now;
  logic fault_now;
  tag_t tag_now;
  gen_t gen_now;
  read_id_t read_id_now;
  hard_buf_t buf_now;
  logic [GroupWidth-1:0] group_data;
  logic [GroupIndexWidth-1:0] group_index;

  // block engine and rotator
  logic engine_valid;
  logic engine_blocks;
  logic engine_end;
  logic [GroupWidth-1:0] engine_data;
  logic [GroupIndexWidth-1:0] engine_group;
  logic [SlotWidth-1:0] engine_slot;
  hard_buf_t engine_buf;
  // the column select is only read when a beat carries two columns
  // verilator lint_off UNUSEDSIGNAL
  block_t block;
  // verilator lint_on UNUSEDSIGNAL
  logic engine_final;
  logic engine_hold;
  logic engine_step;
  logic engine_free;
  logic [Z-1:0] engine_column;
  logic [ColWidth-1:0] engine_col;
  logic stage1_valid;
  logic stage1_end;
  logic stage1_write;
  logic [Z-1:0] stage1_data;
  logic [RowWidth-1:0] stage1_row;
  logic [ShiftWidth-1:0] stage1_shift;
  logic [ColWidth-1:0] stage1_col;
  hard_buf_t stage1_buf;
  logic stage2_valid;
  logic stage2_end;
  logic [Z-1:0] stage2_data;
  logic [RowWidth-1:0] stage2_row;
  logic [ShiftWidth-ShiftLowWidth-1:0] stage2_shift;
  logic stage3_valid;
  logic stage3_end;
  logic [Z-1:0] stage3_data;
  logic [RowWidth-1:0] stage3_row;

  // syndrome accumulator and snapshot
  logic [Rows-1:0][Z-1:0] syndrome;
  logic [Rows-1:0][Z-1:0] syndrome_next;
  logic [Rows-1:0] row_live;
  logic [Rows-1:0][Z-1:0] snapshot;

  // zero count
  logic zero1_count;
  logic zero1_first;
  logic zero1_last;
  logic [BeatWidth-1:0] zero1_data;
  logic zero2_first;
  logic zero2_last;
  logic [BeatCountWidth-1:0] zero2_beat;
  logic [CountWidth-1:0] zero_total;
  logic [CountWidth-1:0] zero_sum;

  // ended burst waiting for its end token
  logic pend_valid;
  tag_t pend_tag;
  gen_t pend_gen;
  read_id_t pend_read_id;
  hard_buf_t pend_buf;
  logic pend_fault;
  logic pend_bad_length;
  logic pend_killed;
  logic [CountWidth-1:0] pend_zero_count;
  logic pend_kill_hit;

  // syndrome scan and verdict
  logic scan_valid;
  tag_t scan_tag;
  gen_t scan_gen;
  read_id_t scan_read_id;
  hard_buf_t scan_buf;
  logic scan_fault;
  logic scan_bad_length;
  logic scan_killed;
  logic [CountWidth-1:0] scan_zero_count;
  logic [CountWidth-1:0] scan_weight;
  logic [RowCountWidth-1:0] scan_issued;
  logic scan_issue;
  logic scan_kill_hit;
  logic scan_killed_now;
  logic scan_done;
  logic scan_retire;
  logic scan_handover;
  read_result_e scan_result;
  logic count1_valid;
  logic [Chunks-1:0][ChunkCountWidth-1:0] count1_chunks;
  logic count2_valid;
  logic [CountWidth-1:0] count2_sum;
  logic [CountWidth-1:0] chunk_sum;

  // outputs
  logic done_valid;
  tag_t done_tag;
  gen_t done_gen;
  read_id_t done_read_id;
  read_result_e done_result;
  hard_buf_t done_buf;
  logic [CountWidth-1:0] done_zero_count;
  logic [CountWidth-1:0] done_weight;
  logic free_valid;
  tag_t free_tag;
  hard_buf_t free_buf;
  logic id_free_valid;
  read_id_t id_free_id;
  logic event_unknown_id;
  logic event_bad_length;
  logic event_read_fault;

  // read ID lookup, held while a hard first beat waits for a buffer
  assign read_lookup.id = fdata_tid;
  assign lookup_entry   = head_valid ? head_entry : read_lookup.entry;

  always_comb begin
    if (!lookup_entry.valid) begin
      first_mode = BurstUnknown;
    end else if (lookup_entry.discard || lookup_entry.kind != ReadKindHard) begin
      first_mode = BurstDrop;
    end else begin
      first_mode = BurstHard;
    end
  end

  // beat position
  assign first_beat = !in_burst;
  assign mode_now = in_burst ? burst_mode : first_mode;
  assign index_now = in_burst ? burst_index : '0;
  assign beat_in_range = index_now < BeatIndexWidth'(BeatCount);
  assign index_next = beat_in_range ? index_now + 1'b1 : index_now;
  assign group_index = GroupIndexWidth'(index_now >> GroupBeatsLog2);
  assign group_done = beat_in_range && slot_last;

  if (GroupBeats > 1) begin : g_assemble
    logic [GroupWidth-BeatWidth-1:0] assembly;
    logic [GroupBeatsLog2-1:0] beat_slot;

    assign beat_slot  = index_now[GroupBeatsLog2-1:0];
    assign slot_last  = &beat_slot;
    assign group_data = {fdata_tdata, assembly};

    always_ff @(posedge clk) begin
      if (hard_beat && beat_in_range && !slot_last) begin
        assembly[beat_slot*BeatWidth+:BeatWidth] <= fdata_tdata;
      end
    end
  end else begin : g_direct
    assign slot_last  = 1'b1;
    assign group_data = fdata_tdata;
  end

  // kill matches
  assign entry_kill_hit = kill.valid && kill.tag == lookup_entry.tag
      && kill.gen == lookup_entry.gen;
  assign burst_kill_hit = kill.valid && kill.tag == burst_tag && kill.gen == burst_gen;
  assign pend_kill_hit = kill.valid && kill.tag == pend_tag && kill.gen == pend_gen;
  assign scan_kill_hit = kill.valid && kill.tag == scan_tag && kill.gen == scan_gen;

  // burst fields as of this beat
  assign tag_now = first_beat ? lookup_entry.tag : burst_tag;
  assign gen_now = first_beat ? lookup_entry.gen : burst_gen;
  assign read_id_now = first_beat ? fdata_tid : burst_read_id;
  assign buf_now = first_beat ? hard_buf.alloc_buf : burst_buf;
  assign fault_now = (!first_beat && burst_fault) || fdata_tuser;
  assign killed_now = first_beat ? (head_valid && head_killed) || entry_kill_hit
      : burst_killed || burst_kill_hit;

  // handshake
  assign engine_needed = group_done || fdata_tlast;
  assign hard_room = (!engine_needed || engine_free) && (!fdata_tlast || !pend_valid);
  assign hard_buf.alloc_valid = rst_n && fdata_tvalid && first_beat && mode_now == BurstHard
      && hard_room;
  assign fdata_tready = rst_n && (mode_now != BurstHard
      || (hard_room && (!first_beat || hard_buf.alloc_ready)));
  assign beat_accept = fdata_tvalid && fdata_tready;
  assign hard_beat = beat_accept && mode_now == BurstHard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      head_killed <= 1'b0;
      head_entry  <= '0;
    end else begin
      head_valid  <= fdata_tvalid && first_beat && mode_now == BurstHard && !beat_accept;
      head_killed <= fdata_tvalid && first_beat && !beat_accept && killed_now;
      if (!head_valid) begin
        head_entry <= read_lookup.entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      burst_mode <= BurstUnknown;
      burst_tag <= '0;
      burst_gen <= '0;
      burst_read_id <= '0;
      burst_buf <= '0;
      burst_index <= '0;
      burst_fault <= 1'b0;
      burst_killed <= 1'b0;
    end else if (beat_accept) begin
      in_burst <= !fdata_tlast;
      burst_mode <= mode_now;
      burst_tag <= tag_now;
      burst_gen <= gen_now;
      burst_read_id <= read_id_now;
      burst_buf <= buf_now;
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

  // block engine
  assign block = BlockTable[engine_group][engine_slot];
  assign engine_final = !engine_blocks || block.last;
  assign engine_hold = engine_end && engine_final && scan_valid;
  assign engine_step = engine_valid && !engine_hold;
  assign engine_free = !engine_valid || (engine_step && engine_final);

  if (GroupCols > 1) begin : g_select
    assign engine_column = engine_data[block.select*Z+:Z];
    assign engine_col = ColWidth'(engine_group * GroupCols) + ColWidth'(block.select);
  end else begin : g_whole
    assign engine_column = engine_data;
    assign engine_col = ColWidth'(engine_group);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_valid <= 1'b0;
      engine_blocks <= 1'b0;
      engine_end <= 1'b0;
      engine_slot <= '0;
    end else if (hard_beat && engine_needed) begin
      engine_valid <= 1'b1;
      engine_blocks <= group_done;
      engine_end <= fdata_tlast;
      engine_slot <= '0;
    end else if (engine_step) begin
      engine_valid <= !engine_final;
      engine_slot  <= engine_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hard_beat && engine_needed) begin
      engine_data  <= group_data;
      engine_group <= group_index;
      engine_buf   <= buf_now;
    end
  end

  // rotator, low shift bits then high
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_end   <= 1'b0;
      stage1_write <= 1'b0;
      stage2_valid <= 1'b0;
      stage2_end   <= 1'b0;
      stage3_valid <= 1'b0;
      stage3_end   <= 1'b0;
    end else begin
      stage1_valid <= engine_step && engine_blocks;
      stage1_end   <= engine_step && engine_end && engine_final;
      stage1_write <= engine_step && engine_blocks && block.first;
      stage2_valid <= stage1_valid;
      stage2_end   <= stage1_end;
      stage3_valid <= stage2_valid;
      stage3_end   <= stage2_end;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_step && engine_blocks) begin
      stage1_data  <= engine_column;
      stage1_row   <= block.row;
      stage1_shift <= block.shift;
      stage1_col   <= engine_col;
      stage1_buf   <= engine_buf;
    end
    if (stage1_valid) begin
      stage2_data  <= rotate(stage1_data, ShiftWidth'(stage1_shift[ShiftLowWidth-1:0]));
      stage2_row   <= stage1_row;
      stage2_shift <= stage1_shift[ShiftWidth-1:ShiftLowWidth];
    end
    if (stage2_valid) begin
      stage3_data <= rotate(stage2_data, {stage2_shift, ShiftLowWidth'(0)});
      stage3_row  <= stage2_row;
    end
  end

  assign hard_buf.write_valid = stage1_write;
  assign hard_buf.write_buf   = stage1_buf;
  assign hard_buf.write_col   = stage1_col;
  assign hard_buf.write_data  = stage1_data;

  // accumulate, rows not yet touched by this burst read as zero
  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      syndrome_next[row] = row_live[row] ? syndrome[row] : '0;
      if (stage3_valid && stage3_row == RowWidth'(row)) begin
        syndrome_next[row] = syndrome_next[row] ^ stage3_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_live <= '0;
    end else if (stage3_end) begin
      row_live <= '0;
    end else if (stage3_valid) begin
      row_live[stage3_row] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_valid) begin
      syndrome <= syndrome_next;
    end
  end

  // snapshot shifts down one row per scan cycle
  always_ff @(posedge clk) begin
    if (stage3_end) begin
      snapshot <= syndrome_next;
    end else if (scan_issue) begin
      snapshot <= {Z'(0), snapshot[Rows-1:1]};
    end
  end

  // zero count, two cycles behind the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero1_count <= 1'b0;
      zero1_first <= 1'b0;
      zero1_last  <= 1'b0;
      zero2_first <= 1'b0;
      zero2_last  <= 1'b0;
      zero2_beat  <= '0;
    end else begin
      zero1_count <= hard_beat && beat_in_range;
      zero1_first <= hard_beat && first_beat;
      zero1_last <= hard_beat && fdata_tlast;
      zero2_first <= zero1_first;
      zero2_last <= zero1_last;
      zero2_beat <= zero1_count ? BeatCountWidth'(popcount64(
          ~zero1_data[ChunkWidth-1:0]
      )) + BeatCountWidth'(popcount64(
          ~zero1_data[BeatWidth-1:ChunkWidth]
      )) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (hard_beat) begin
      zero1_data <= fdata_tdata;
    end
  end

  assign zero_sum = (zero2_first ? '0 : zero_total) + CountWidth'(zero2_beat);

  always_ff @(posedge clk) begin
    zero_total <= zero_sum;
  end

  // pending end, one at a time so the zero count always lands before the end token
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid  <= 1'b0;
      pend_killed <= 1'b0;
    end else if (hard_beat && fdata_tlast) begin
      pend_valid  <= 1'b1;
      pend_killed <= killed_now;
    end else if (stage3_end) begin
      pend_valid <= 1'b0;
    end else if (pend_valid && pend_kill_hit) begin
      pend_killed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hard_beat && fdata_tlast) begin
      pend_tag <= tag_now;
      pend_gen <= gen_now;
      pend_read_id <= read_id_now;
      pend_buf <= buf_now;
      pend_fault <= fault_now;
      pend_bad_length <= index_now != BeatIndexWidth'(BeatCount - 1);
    end
    if (zero2_last) begin
      pend_zero_count <= zero_sum;
    end
  end

  // syndrome scan
  assign scan_issue = scan_valid && scan_issued < RowCountWidth'(Rows);
  assign scan_killed_now = scan_killed || scan_kill_hit;
  assign scan_done = scan_valid && !scan_issue && !count1_valid && !count2_valid;
  assign scan_retire = scan_done && (!done_valid || read_done.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_valid  <= 1'b0;
      scan_killed <= 1'b0;
      scan_issued <= '0;
    end else if (stage3_end) begin
      scan_valid  <= 1'b1;
      scan_killed <= pend_killed || pend_kill_hit;
      scan_issued <= '0;
    end else begin
      if (scan_retire) begin
        scan_valid <= 1'b0;
      end
      if (scan_kill_hit) begin
        scan_killed <= 1'b1;
      end
      if (scan_issue) begin
        scan_issued <= scan_issued + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_end) begin
      scan_tag <= pend_tag;
      scan_gen <= pend_gen;
      scan_read_id <= pend_read_id;
      scan_buf <= pend_buf;
      scan_fault <= pend_fault;
      scan_bad_length <= pend_bad_length;
      scan_zero_count <= pend_zero_count;
    end
  end

  assign hard_buf.syndrome_valid = scan_issue && !scan_fault && !scan_bad_length
      && !scan_killed_now;
  assign hard_buf.syndrome_buf = scan_buf;
  assign hard_buf.syndrome_row = scan_issued[RowWidth-1:0];
  assign hard_buf.syndrome_data = snapshot[0];

  // syndrome weight, one row per cycle
  always_comb begin
    chunk_sum = '0;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      chunk_sum = chunk_sum + CountWidth'(count1_chunks[chunk]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count1_valid <= 1'b0;
      count2_valid <= 1'b0;
    end else begin
      count1_valid <= scan_issue;
      count2_valid <= count1_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      count1_chunks[chunk] <= popcount64(snapshot[0][chunk*ChunkWidth+:ChunkWidth]);
    end
    count2_sum <= chunk_sum;
    if (stage3_end) begin
      scan_weight <= '0;
    end else if (count2_valid) begin
      scan_weight <= scan_weight + count2_sum;
    end
  end

  // verdict, erased before the syndrome test
  always_comb begin
    if (scan_fault) begin
      scan_result = ReadFault;
    end else if (scan_bad_length) begin
      scan_result = ReadBadLength;
    end else if (scan_zero_count <= config_bus.cfg.erased_threshold) begin
      scan_result = ReadErased;
    end else if (scan_weight == '0) begin
      scan_result = ReadClean;
    end else begin
      scan_result = ReadErrors;
    end
  end

  assign scan_handover = !scan_killed_now
      && (scan_result == ReadClean || scan_result == ReadErrors);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      free_valid <= 1'b0;
      free_buf <= '0;
      event_bad_length <= 1'b0;
      event_read_fault <= 1'b0;
    end else begin
      if (scan_retire) begin
        done_valid <= !scan_killed_now;
      end else if (read_done.ready) begin
        done_valid <= 1'b0;
      end
      free_valid <= scan_retire && !scan_handover;
      free_buf <= scan_buf;
      free_tag <= scan_tag;
      event_bad_length <= scan_retire && !scan_killed_now && scan_bad_length;
      event_read_fault <= scan_retire && !scan_killed_now && scan_fault;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_retire) begin
      done_tag <= scan_tag;
      done_gen <= scan_gen;
      done_read_id <= scan_read_id;
      done_result <= scan_result;
      done_buf <= scan_buf;
      done_zero_count <= scan_zero_count;
      done_weight <= scan_weight;
    end
  end

  assign read_done.valid = done_valid;
  assign read_done.tag = done_tag;
  assign read_done.gen = done_gen;
  assign read_done.read_id = done_read_id;
  assign read_done.kind = ReadKindHard;
  assign read_done.result = done_result;
  assign read_done.hard_buf = done_buf;
  assign read_done.zero_count = done_zero_count;
  assign read_done.syndrome_weight = done_weight;

  assign hard_buf.free_valid = free_valid;
  assign hard_buf.free_buf = free_buf;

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
    if (done_valid) kill.busy[done_tag] = 1'b1;
    // the tag stays busy until the scheduler has seen the release
    if (free_valid) kill.busy[free_tag] = 1'b1;
  end

endmodule
