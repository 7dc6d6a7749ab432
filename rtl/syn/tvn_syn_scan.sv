module tvn_syn_scan
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512,
    localparam int unsigned Rows = tvn_code_pkg::BaseRows,
    localparam int unsigned RowWidth = $clog2(Rows)
) (
    input logic clk,
    input logic rst_n,

    input logic count_valid,
    input logic count_first,
    input logic count_last,
    input logic [StreamWidth-1:0] count_data,

    input logic end_valid,
    input tag_t end_tag,
    input gen_t end_gen,
    input read_id_t end_read_id,
    input hard_buf_t end_buf,
    input logic end_sweep,
    input read_aux_t end_aux,
    input logic end_fault,
    input logic end_bad_length,
    input logic end_killed,
    input logic end_discard,
    output logic pend_valid,
    output tag_t pend_tag,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,

    input logic syndrome_valid,
    input logic [Rows-1:0][Z-1:0] syndrome,
    output logic scan_valid,
    output tag_t scan_tag,

    output logic row_valid,
    output hard_buf_t row_buf,
    output logic [RowWidth-1:0] row_index,
    output logic [Z-1:0] row_data,

    input logic [CountWidth-1:0] erased_threshold,

    output logic report_valid,
    input logic report_ready,
    output gen_t report_gen,
    output read_id_t report_read_id,
    output hard_buf_t report_buf,
    output logic report_sweep,
    output read_aux_t report_aux,
    output read_result_e report_result,
    output logic report_fault,
    output logic report_bad_length,
    output logic report_dropped,
    output logic report_counted,
    output logic report_figures,
    output logic [CountWidth-1:0] report_zero_count,
    output logic [CountWidth-1:0] report_ones_count,
    output logic [CountWidth-1:0] report_weight
);

  localparam int unsigned N = tvn_code_pkg::BaseCols * Z;
  localparam int unsigned RowCountWidth = $clog2(Rows + 1);
  localparam int unsigned ChunkWidth = 64;
  localparam int unsigned Chunks = Z / ChunkWidth;
  localparam int unsigned ChunkCountWidth = $clog2(ChunkWidth + 1);
  localparam int unsigned BeatCountWidth = $clog2(StreamWidth + 1);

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

  // ones count
  logic count1_valid;
  logic count1_first;
  logic count1_last;
  logic [StreamWidth-1:0] count1_data;
  logic count2_first;
  logic count2_last;
  logic [BeatCountWidth-1:0] count2_beat;
  logic [CountWidth-1:0] ones_total;
  logic [CountWidth-1:0] ones_sum;

  // ended burst waiting for its end token
  gen_t pend_gen;
  read_id_t pend_read_id;
  hard_buf_t pend_buf;
  logic pend_sweep;
  read_aux_t pend_aux;
  logic pend_fault;
  logic pend_bad_length;
  logic pend_killed;
  logic pend_end_killed;
  logic pend_discard;
  logic [CountWidth-1:0] pend_ones;
  logic pend_kill_hit;

  // scan of the snapshot
  logic [Rows-1:0][Z-1:0] snapshot;
  gen_t scan_gen;
  read_id_t scan_read_id;
  hard_buf_t scan_buf;
  logic scan_sweep;
  read_aux_t scan_aux;
  logic scan_fault;
  logic scan_bad_length;
  logic scan_killed;
  logic scan_end_killed;
  logic scan_discard;
  logic [CountWidth-1:0] scan_ones;
  logic [CountWidth-1:0] scan_zero_count;
  logic [CountWidth-1:0] scan_weight;
  logic [RowCountWidth-1:0] scan_issued;
  logic scan_issue;
  logic scan_kill_hit;
  logic scan_killed_now;
  logic scan_retire;
  logic weight1_valid;
  logic [Chunks-1:0][ChunkCountWidth-1:0] weight1_chunks;
  logic weight2_valid;
  logic [CountWidth-1:0] weight2_sum;
  logic [CountWidth-1:0] chunk_sum;

  // ones count, two cycles behind the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count1_valid <= 1'b0;
      count1_first <= 1'b0;
      count1_last  <= 1'b0;
      count2_first <= 1'b0;
      count2_last  <= 1'b0;
      count2_beat  <= '0;
    end else begin
      count1_valid <= count_valid;
      count1_first <= count_first;
      count1_last <= count_last;
      count2_first <= count1_first;
      count2_last <= count1_last;
      count2_beat <= count1_valid ? BeatCountWidth'(popcount64(
          count1_data[ChunkWidth-1:0]
      )) + BeatCountWidth'(popcount64(
          count1_data[StreamWidth-1:ChunkWidth]
      )) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (count_valid) begin
      count1_data <= count_data;
    end
  end

  assign ones_sum = (count2_first ? '0 : ones_total) + CountWidth'(count2_beat);

  always_ff @(posedge clk) begin
    ones_total <= ones_sum;
  end

  // pending end, one at a time so the ones count always lands before the end token
  assign pend_kill_hit = kill_valid && kill_tag == pend_tag && kill_gen == pend_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid  <= 1'b0;
      pend_killed <= 1'b0;
    end else if (end_valid) begin
      pend_valid  <= 1'b1;
      pend_killed <= end_killed;
    end else if (syndrome_valid) begin
      pend_valid <= 1'b0;
    end else if (pend_valid && pend_kill_hit) begin
      pend_killed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid) begin
      pend_tag <= end_tag;
      pend_gen <= end_gen;
      pend_read_id <= end_read_id;
      pend_buf <= end_buf;
      pend_sweep <= end_sweep;
      pend_aux <= end_aux;
      pend_fault <= end_fault;
      pend_bad_length <= end_bad_length;
      pend_end_killed <= end_killed;
      pend_discard <= end_discard;
    end
    if (count2_last) begin
      pend_ones <= ones_sum;
    end
  end

  // snapshot shifts down one row per scan cycle
  always_ff @(posedge clk) begin
    if (syndrome_valid) begin
      snapshot <= syndrome;
    end else if (scan_issue) begin
      snapshot <= {Z'(0), snapshot[Rows-1:1]};
    end
  end

  assign scan_issue = scan_valid && scan_issued < RowCountWidth'(Rows);
  assign scan_kill_hit = kill_valid && kill_tag == scan_tag && kill_gen == scan_gen;
  assign scan_killed_now = scan_killed || scan_kill_hit;
  assign report_valid = scan_valid && !scan_issue && !weight1_valid && !weight2_valid;
  assign scan_retire = report_valid && report_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_valid  <= 1'b0;
      scan_killed <= 1'b0;
      scan_issued <= '0;
    end else if (syndrome_valid) begin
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
    if (syndrome_valid) begin
      scan_tag <= pend_tag;
      scan_gen <= pend_gen;
      scan_read_id <= pend_read_id;
      scan_buf <= pend_buf;
      scan_sweep <= pend_sweep;
      scan_aux <= pend_aux;
      scan_fault <= pend_fault;
      scan_bad_length <= pend_bad_length;
      scan_discard <= pend_discard;
      scan_end_killed <= pend_end_killed;
      scan_ones <= pend_ones;
      scan_zero_count <= CountWidth'(N) - pend_ones;
    end
  end

  assign row_valid = scan_issue && !scan_sweep && !scan_fault && !scan_bad_length
      && !scan_killed_now;
  assign row_buf = scan_buf;
  assign row_index = scan_issued[RowWidth-1:0];
  assign row_data = snapshot[0];

  // syndrome weight, one row per cycle
  always_comb begin
    chunk_sum = '0;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      chunk_sum = chunk_sum + CountWidth'(weight1_chunks[chunk]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight1_valid <= 1'b0;
      weight2_valid <= 1'b0;
    end else begin
      weight1_valid <= scan_issue;
      weight2_valid <= weight1_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      weight1_chunks[chunk] <= popcount64(snapshot[0][chunk*ChunkWidth+:ChunkWidth]);
    end
    weight2_sum <= chunk_sum;
    if (syndrome_valid) begin
      scan_weight <= '0;
    end else if (weight2_valid) begin
      scan_weight <= scan_weight + weight2_sum;
    end
  end

  // verdict, erased before the syndrome test and for hard reads only
  always_comb begin
    if (scan_fault) begin
      report_result = ReadFault;
    end else if (scan_bad_length) begin
      report_result = ReadBadLength;
    end else if (scan_sweep) begin
      report_result = ReadSwept;
    end else if (scan_zero_count <= erased_threshold) begin
      report_result = ReadErased;
    end else if (scan_weight == '0) begin
      report_result = ReadClean;
    end else begin
      report_result = ReadErrors;
    end
  end

  assign report_gen = scan_gen;
  assign report_read_id = scan_read_id;
  assign report_buf = scan_buf;
  assign report_sweep = scan_sweep;
  assign report_aux = scan_aux;
  assign report_fault = scan_fault;
  assign report_bad_length = scan_bad_length;
  assign report_dropped = scan_killed_now || (scan_sweep && scan_discard);

  // a fault or wrong length counts when the request was live at the last beat, so that a
  // kill during the scan does not decide it
  assign report_counted = !scan_end_killed && !(scan_sweep && scan_discard);
  assign report_figures = scan_sweep && !scan_fault && !scan_bad_length && !report_dropped;
  assign report_zero_count = scan_zero_count;
  assign report_ones_count = scan_ones;
  assign report_weight = scan_weight;

endmodule
