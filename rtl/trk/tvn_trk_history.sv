module tvn_trk_history
  import tvn_pkg::*;
  import tvn_seq_pkg::PageLevel;
  import tvn_seq_pkg::PageTypeCount;
(
    input logic clk,
    input logic rst_n,
    tvn_history_if.tracker history
);

  localparam int unsigned EntryWidth = $bits(level_offsets_t);

  logic [DieCount-1:0] written;
  logic lookup_written;
  logic read_en;
  logic held_valid;
  logic held_stale;
  logic [DieWidth-1:0] held_die;
  level_offsets_t write_value;
  level_offsets_t write_mask;
  level_offsets_t page_mask;
  level_offsets_t stored_offsets;

  // page levels of the page type onto read levels
  always_comb begin
    write_value = '0;
    page_mask   = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (history.write_page_type == PageTypeWidth'(type_index)) begin
        for (int unsigned level = 0; level < PageLevelsMax; level++) begin
          if (PageLevel[type_index][level] != 4'd0) begin
            write_value[PageLevel[type_index][level]-1] = history.write_offsets[level];
            page_mask[PageLevel[type_index][level]-1]   = '1;
          end
        end
      end
    end
  end

  // The first write of a die stores the whole entry, zeros included, because
  // the macro is not cleared at reset and the written flag alone marks it valid.
  assign write_mask = written[history.write_die] ? page_mask : '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (history.write_valid) begin
      written[history.write_die] <= 1'b1;
    end
  end

  // The macro holds its read data, so a lookup of the die read last is
  // answered without a read unless a write has reached that die since.
  assign read_en = !held_valid || held_stale || history.lookup_die != held_die;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_stale <= 1'b0;
    end else begin
      held_valid <= 1'b1;
      held_stale <= history.write_valid && history.write_die == history.lookup_die;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      held_die <= history.lookup_die;
    end
  end

  tvn_ram_1r1w #(
      .Width(EntryWidth),
      .Depth(DieCount),
      .ForceMacro(1'b1)
  ) u_offsets (
      .clk(clk),
      .read_en(read_en),
      .read_addr(history.lookup_die),
      .read_data(stored_offsets),
      .write_en(history.write_valid),
      .write_addr(history.write_die),
      .write_data(write_value),
      .write_mask(write_mask)
  );

  // a lookup in the cycle of a write to its die returns the old entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_written <= 1'b0;
    end else begin
      lookup_written <= written[history.lookup_die];
    end
  end

  assign history.lookup_offsets = lookup_written ? stored_offsets : '0;

endmodule
