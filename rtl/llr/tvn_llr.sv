module tvn_llr
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    tvn_map_if.mapper map,
    tvn_llr_load_if.mapper load,
    tvn_table_if.unit llr_table
);

  localparam int unsigned PageTypes = 7;
  localparam int unsigned Depths = 3;
  localparam int unsigned TableWords = PageTypes * WlGroupCount * Depths;
  localparam int unsigned WordAddrWidth = $clog2(TableWords);
  localparam int unsigned PortAddrWidth = 8;
  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);
  localparam int unsigned WordWidth = ApbDataWidth;
  localparam int unsigned Values = 1 << SoftCountWidth;

  // reset tables, the same for every page type and wordline group
  localparam logic [WordWidth-1:0] ResetHard = 32'h0000_00C4;
  localparam logic [WordWidth-1:0] ResetSoft2 = 32'h0000_AE26;
  localparam logic [WordWidth-1:0] ResetSoft3 = 32'hADEF_1236;

  typedef logic [(1<<PortAddrWidth)-1:0][1:0] word_depths_t;

  // word 24 p + 3 w + d has depth d
  function automatic word_depths_t build_word_depths();
    word_depths_t depths;
    for (int word = 0; word < (1 << PortAddrWidth); word++) begin
      depths[word] = 2'(word % Depths);
    end
    return depths;
  endfunction

  localparam word_depths_t WordDepths = build_word_depths();

  if (PortAddrWidth < WordAddrWidth) begin : g_bad_port
    $error("LLR table port needs %0d address bits", WordAddrWidth);
  end

  function automatic logic [WordWidth-1:0] reset_word(input logic [1:0] depth);
    case (depth)
      DepthHard: return ResetHard;
      DepthSoft2: return ResetSoft2;
      DepthSoft3: return ResetSoft3;
      default: return '0;
    endcase
  endfunction

  logic [TableWords-1:0] written;
  logic table_write;
  logic [WordAddrWidth-1:0] flag_addr;
  logic flag_written;
  logic [WordWidth-1:0] register_word;
  logic register_in_range;
  logic register_written;
  logic [1:0] register_depth;

  logic [PortAddrWidth-1:0] map_addr;
  logic map_in_range;
  logic map_accept;
  logic [WordWidth-1:0] map_word;

  logic stage_valid;
  logic stage_use_ram;
  logic stage_advance;
  logic stage_slot;
  logic [ColWidth-1:0] stage_col;
  logic stage_last;
  depth_e stage_depth;
  logic [Z-1:0][SoftCountWidth-1:0] stage_cells;
  logic [WordWidth-1:0] table_word;
  logic [Values-1:0][LlrWidth-1:0] llr_values;

  logic load_valid;
  logic load_slot;
  logic [ColWidth-1:0] load_col;
  logic load_last;
  logic [Z-1:0][LlrWidth-1:0] load_llr;

  // register writes go to both copies
  assign table_write = llr_table.write && llr_table.addr < PortAddrWidth'(TableWords);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (table_write) begin
      written[llr_table.addr[WordAddrWidth-1:0]] <= 1'b1;
    end
  end

  // The flags have one read port. A register read takes it in its strobe
  // cycle, and the map port is not ready in that cycle.
  assign flag_addr = llr_table.read ? llr_table.addr[WordAddrWidth-1:0] :
      map_addr[WordAddrWidth-1:0];
  assign flag_written = written[flag_addr];

  // register copy, read on the strobe
  tvn_ram_1r1w #(
      .Width(WordWidth),
      .Depth(TableWords)
  ) u_register_copy (
      .clk(clk),
      .read_en(llr_table.read),
      .read_addr(llr_table.addr[WordAddrWidth-1:0]),
      .read_data(register_word),
      .write_en(table_write),
      .write_addr(llr_table.addr[WordAddrWidth-1:0]),
      .write_data(llr_table.wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      register_in_range <= 1'b0;
      register_written <= 1'b0;
      register_depth <= '0;
    end else if (llr_table.read) begin
      register_in_range <= llr_table.addr < PortAddrWidth'(TableWords);
      register_written <= flag_written;
      register_depth <= WordDepths[llr_table.addr];
    end
  end

  // words never written since reset read as their reset value
  assign llr_table.rdata = !register_in_range ? '0 : register_written ? register_word : reset_word(
      register_depth
  );

  // map copy, read once per column
  assign map_addr = PortAddrWidth'(24 * map.page_type) + PortAddrWidth'(3 * map.wl_group)
      + PortAddrWidth'(map.depth);
  assign map_in_range = map_addr < PortAddrWidth'(TableWords) && map.depth != 2'd3;

  assign stage_advance = stage_valid && (!load_valid || load.ready);
  assign map.ready = rst_n && !llr_table.read && (!stage_valid || stage_advance);
  assign map_accept = map.valid && map.ready;

  tvn_ram_1r1w #(
      .Width(WordWidth),
      .Depth(TableWords)
  ) u_map_copy (
      .clk(clk),
      .read_en(map_accept),
      .read_addr(map_addr[WordAddrWidth-1:0]),
      .read_data(map_word),
      .write_en(table_write),
      .write_addr(llr_table.addr[WordAddrWidth-1:0]),
      .write_data(llr_table.wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      if (map_accept) begin
        stage_valid <= 1'b1;
      end else if (stage_advance) begin
        stage_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (map_accept) begin
      stage_use_ram <= map_in_range && flag_written;
      stage_slot <= map.slot;
      stage_col <= map.col;
      stage_last <= map.last;
      stage_depth <= map.depth;
      stage_cells <= map.cells;
    end
  end

  // The map copy is read only on acceptance, and its wrapper holds the read
  // data until the next read, so the word stays good through a stall.
  assign table_word = !stage_use_ram ? reset_word(stage_depth) : map_word;

  // -8 is used as -7
  always_comb begin
    for (int value = 0; value < Values; value++) begin
      llr_values[value] = table_word[value*LlrWidth+:LlrWidth];
      if (llr_values[value] == 4'b1000) begin
        llr_values[value] = 4'b1001;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else if (stage_advance) begin
      load_valid <= 1'b1;
    end else if (load.ready) begin
      load_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      load_slot <= stage_slot;
      load_col  <= stage_col;
      load_last <= stage_last;
      for (int lane = 0; lane < Z; lane++) begin
        if (stage_depth == DepthHard) begin
          load_llr[lane] <= llr_values[{2'b00, stage_cells[lane][0]}];
        end else begin
          load_llr[lane] <= llr_values[stage_cells[lane]];
        end
      end
    end
  end

  assign load.valid = load_valid;
  assign load.slot  = load_slot;
  assign load.col   = load_col;
  assign load.last  = load_last;
  assign load.llr   = load_llr;

endmodule
