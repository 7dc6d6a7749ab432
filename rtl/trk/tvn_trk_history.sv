module tvn_trk_history
  import tvn_pkg::*;
  import tvn_seq_pkg::PageLevel;
  import tvn_seq_pkg::PageTypeCount;
(
    input logic clk,
    input logic rst_n,
    tvn_history_if.tracker history
);

  level_offsets_t offsets[DieCount];
  level_offsets_t write_value;
  logic [ReadLevels-1:0] write_mask;

  // page levels of the page type onto read levels
  always_comb begin
    write_value = '0;
    write_mask  = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (history.write_page_type == PageTypeWidth'(type_index)) begin
        for (int unsigned level = 0; level < PageLevelsMax; level++) begin
          if (PageLevel[type_index][level] != 4'd0) begin
            write_value[PageLevel[type_index][level]-1] = history.write_offsets[level];
            write_mask[PageLevel[type_index][level]-1]  = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned die = 0; die < DieCount; die++) begin
        offsets[die] <= '0;
      end
    end else if (history.write_valid) begin
      for (int unsigned level = 0; level < ReadLevels; level++) begin
        if (write_mask[level]) begin
          offsets[history.write_die][level] <= write_value[level];
        end
      end
    end
  end

  // a lookup in the cycle of a write to its die returns the old entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history.lookup_offsets <= '0;
    end else begin
      history.lookup_offsets <= offsets[history.lookup_die];
    end
  end

endmodule
