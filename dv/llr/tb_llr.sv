module tb_llr;
  import tvn_pkg::*;

  parameter int unsigned Z = 64;

  localparam int unsigned TableWords = 168;
  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tvn_map_if #(.Z(Z)) map ();
  tvn_llr_load_if #(.Z(Z)) load ();
  tvn_table_if #(.AddrWidth(8)) llr_table ();

  tvn_llr #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .map(map),
      .load(load),
      .llr_table(llr_table)
  );

  always #5 clk = !clk;

  typedef struct {
    logic slot;
    logic [ColWidth-1:0] col;
    logic last;
    logic [Z*LlrWidth-1:0] llr;
  } column_t;

  logic [31:0] table_model[TableWords];
  column_t expected[$];
  int errors = 0;
  int columns_in = 0;
  int columns_out = 0;
  int table_checks = 0;
  int minus8_seen = 0;
  int ready_low_cycles = 0;
  int strobes_on_valid = 0;
  logic map_fire_q = 1'b0;
  bit backpressure = 1'b1;
  bit gaps = 1'b1;

  function automatic logic [31:0] reset_value(int word);
    case (word % 3)
      0: return 32'h0000_00C4;
      1: return 32'h0000_AE26;
      default: return 32'hADEF_1236;
    endcase
  endfunction

  function automatic void fail(string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
    $display("llr_unit: FAIL (stopped at the first error)");
    $finish;
  endfunction

  // the mapping as the decoding specification states it
  function automatic logic [Z*LlrWidth-1:0] reference_llr(
      logic [PageTypeWidth-1:0] page_type, logic [WlGroupWidth-1:0] wl_group, depth_e depth,
      logic [Z*SoftCountWidth-1:0] cells);
    logic [Z*LlrWidth-1:0] result;
    logic [31:0] word;
    int value;
    logic [3:0] nibble;
    word = table_model[24*page_type+3*wl_group+depth];
    for (int lane = 0; lane < Z; lane++) begin
      value = cells[lane*SoftCountWidth+:SoftCountWidth];
      if (depth == DepthHard) value = value % 2;
      nibble = word[4*value+:4];
      if (nibble == 4'h8) nibble = 4'h9;
      result[lane*LlrWidth+:LlrWidth] = nibble;
    end
    return result;
  endfunction

  // monitors
  always @(posedge clk) begin
    map_fire_q <= map.valid && map.ready;
    if (rst_n && map.valid && map.ready) begin
      column_t item;
      item.slot = map.slot;
      item.col  = map.col;
      item.last = map.last;
      item.llr  = reference_llr(map.page_type, map.wl_group, map.depth, map.cells);
      expected.push_back(item);
      columns_in++;
    end
    if (rst_n && map.valid && !map.ready) ready_low_cycles++;
    if (rst_n && llr_table.read && map.ready) fail("map.ready high in a table read strobe");
    if (rst_n && llr_table.read && map.valid) strobes_on_valid++;
    if (rst_n && load.valid && load.ready) begin
      if (expected.size() == 0) begin
        fail("load column with nothing mapped");
      end else begin
        column_t item;
        item = expected.pop_front();
        if (load.slot != item.slot || load.col != item.col || load.last != item.last) begin
          fail($sformatf(
               "column tag: got slot %0d col %0d last %0d, expected %0d %0d %0d",
               load.slot,
               load.col,
               load.last,
               item.slot,
               item.col,
               item.last
               ));
        end
        if (load.llr !== item.llr) begin
          fail($sformatf("column %0d LLRs differ", item.col));
        end
      end
      columns_out++;
    end
  end

  // load backpressure
  always @(negedge clk) begin
    load.ready = !backpressure || ($urandom_range(0, 3) != 0);
  end

  task automatic table_write(int word, logic [31:0] value);
    @(negedge clk);
    llr_table.write = 1'b1;
    llr_table.addr  = 8'(word);
    llr_table.wdata = value;
    @(negedge clk);
    llr_table.write = 1'b0;
    if (word < TableWords) table_model[word] = value;
  endtask

  // read strobe for one cycle, data in the next, as the register block drives it
  task automatic table_check(int word);
    logic [31:0] expect_value;
    @(negedge clk);
    llr_table.read = 1'b1;
    llr_table.addr = 8'(word);
    @(negedge clk);
    llr_table.read = 1'b0;
    expect_value   = word < TableWords ? table_model[word] : 32'h0;
    if (llr_table.rdata !== expect_value) begin
      fail($sformatf("table word %0d reads %h, expected %h", word, llr_table.rdata, expect_value));
    end
    table_checks++;
  endtask

  task automatic check_whole_table();
    for (int word = 0; word < 256; word++) table_check(word);
  endtask

  task automatic model_reset();
    for (int word = 0; word < TableWords; word++) table_model[word] = reset_value(word);
  endtask

  // one random column, held until taken
  task automatic send_column(int col, bit last, logic slot, logic [2:0] page_type,
                             logic [2:0] wl_group, depth_e depth);
    logic [Z*SoftCountWidth-1:0] cells;
    for (int lane = 0; lane < Z; lane++) begin
      cells[lane*SoftCountWidth+:SoftCountWidth] = 3'($urandom_range(0, 7));
    end
    while (gaps && $urandom_range(
        0, 4
    ) == 0) begin
      map.valid = 1'b0;
      @(negedge clk);
    end
    map.valid = 1'b1;
    map.slot = slot;
    map.col = ColWidth'(col);
    map.last = last;
    map.page_type = page_type;
    map.wl_group = wl_group;
    map.depth = depth;
    map.cells = cells;
    do @(negedge clk); while (!map_fire_q);
    map.valid = 1'b0;
  endtask

  task automatic send_codeword();
    logic slot;
    logic [2:0] page_type;
    logic [2:0] wl_group;
    depth_e depth;
    slot = 1'($urandom_range(0, 1));
    page_type = 3'($urandom_range(0, 6));
    wl_group = 3'($urandom_range(0, 7));
    depth = depth_e'($urandom_range(0, 2));
    for (int col = 0; col < tvn_code_pkg::BaseCols; col++) begin
      send_column(col, col == tvn_code_pkg::BaseCols - 1, slot, page_type, wl_group, depth);
    end
  endtask

  task automatic drain();
    int guard = 0;
    while ((expected.size() != 0 || map.valid) && guard < 10000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 10000) fail("columns stuck in the mapper");
    repeat (3) @(negedge clk);
  endtask

  // hard, 2-bit and 3-bit columns with every page type and group
  task automatic mixed_columns(int count);
    for (int i = 0; i < count; i++) begin
      send_column($urandom_range(0, 71), $urandom_range(0, 7) == 0, 1'($urandom_range(0, 1)),
                  3'($urandom_range(0, 6)), 3'($urandom_range(0, 7)), depth_e'($urandom_range(0, 2
                  )));
    end
  endtask

  initial begin
    int cycles;
    int start_out;
    map.valid = 1'b0;
    llr_table.read = 1'b0;
    llr_table.write = 1'b0;
    llr_table.addr = '0;
    llr_table.wdata = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // reset values, out-of-range words read zero
    check_whole_table();
    $display("llr_unit: reset table read back, %0d words", table_checks);

    mixed_columns(300);
    drain();
    $display("llr_unit: reset tables mapped, %0d columns", columns_out);

    // programmed tables, -8 nibbles included
    for (int word = 0; word < TableWords; word++) begin
      logic [31:0] value;
      value = $urandom();
      if (word % 5 == 0) value[4*(word%8)+:4] = 4'h8;
      table_write(word, value);
    end
    table_write(200, 32'hFFFF_FFFF);
    check_whole_table();
    for (int word = 0; word < TableWords; word++) begin
      for (int value = 0; value < 8; value++) begin
        if (table_model[word][4*value+:4] == 4'h8) minus8_seen++;
      end
    end
    repeat (4) send_codeword();
    mixed_columns(400);
    drain();
    $display("llr_unit: programmed tables mapped, %0d columns, %0d nibbles of -8", columns_out,
             minus8_seen);

    // register reads while columns wait, each strobe holding the map port for its cycle
    fork
      mixed_columns(300);
      repeat (150) begin
        repeat ($urandom_range(0, 3)) @(negedge clk);
        table_check($urandom_range(0, 255));
      end
    join
    drain();
    if (strobes_on_valid < 50) begin
      fail($sformatf("only %0d read strobes met a waiting column", strobes_on_valid));
    end
    $display("llr_unit: %0d read strobes met a waiting column", strobes_on_valid);

    // full rate, no gaps or backpressure
    backpressure = 1'b0;
    gaps = 1'b0;
    repeat (2) @(negedge clk);
    start_out = columns_out;
    cycles = 0;
    fork
      send_codeword();
      begin
        while (columns_out - start_out < tvn_code_pkg::BaseCols) begin
          @(negedge clk);
          cycles++;
        end
      end
    join
    drain();
    if (cycles > tvn_code_pkg::BaseCols + 3) begin
      fail($sformatf("72 columns took %0d cycles without backpressure", cycles));
    end
    $display("llr_unit: 72 columns in %0d cycles at full rate", cycles);
    backpressure = 1'b1;
    gaps = 1'b1;

    // reset with columns in flight, then a column in the first cycle after it
    fork
      mixed_columns(40);
      begin
        repeat (25) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    map.valid = 1'b0;
    @(negedge clk);
    if (map.ready) fail("map.ready high in reset");
    columns_in -= expected.size();
    expected.delete();
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    map.valid = 1'b1;
    map.slot = 1'b0;
    map.col = ColWidth'(5);
    map.last = 1'b0;
    map.page_type = 3'd2;
    map.wl_group = 3'd4;
    map.depth = DepthSoft3;
    map.cells = {Z{3'b101}};
    @(negedge clk);
    if (!map_fire_q) fail("column not taken in the first cycle after reset");
    map.valid = 1'b0;
    drain();
    check_whole_table();
    $display("llr_unit: reset in mid-traffic, tables back to reset values");

    mixed_columns(200);
    drain();

    if (columns_in != columns_out) fail("column count mismatch");
    $display("llr_unit: %0d columns mapped and checked, %0d table reads, %0d map stall cycles",
             columns_out, table_checks, ready_low_cycles);
    if (errors == 0) $display("llr_unit: PASS");
    else $display("llr_unit: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("llr_unit: FAIL (timeout)");
    $finish;
  end

endmodule
