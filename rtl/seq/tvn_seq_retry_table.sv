module tvn_seq_retry_table
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tvn_table_if.unit retry_table,

    input logic lookup_read,
    input logic [RetryIndexWidth-1:0] lookup_index,
    output logic [ApbDataWidth-1:0] lookup_word
);

  logic [RetryIndexWidth-1:0] access_index;
  logic access_mapped;
  logic [RetryWords-1:0] written;
  logic [ApbDataWidth-1:0] access_word;
  logic access_valid;
  logic access_written;
  logic [EntryIndexWidth-1:0] access_entry;
  logic [ApbDataWidth-1:0] lookup_stored;
  logic lookup_written;
  logic [EntryIndexWidth-1:0] lookup_entry;

  // words written since reset, the others read as their reset value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (retry_table.write && access_mapped) begin
      written[access_index] <= 1'b1;
    end
  end

  assign access_index  = RetryIndexWidth'(retry_table.addr);
  assign access_mapped = 32'(retry_table.addr) < RetryWords;

  // register access
  tvn_ram_1r1w #(
      .Width(ApbDataWidth),
      .Depth(RetryWords),
      .ForceMacro(1'b1)
  ) u_access_copy (
      .clk(clk),
      .read_en(1'b1),
      .read_addr(access_index),
      .read_data(access_word),
      .write_en(retry_table.write && access_mapped),
      .write_addr(access_index),
      .write_data(retry_table.wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid   <= 1'b0;
      access_written <= 1'b0;
    end else begin
      access_valid   <= access_mapped;
      access_written <= written[access_index];
    end
  end

  always_ff @(posedge clk) begin
    access_entry <= access_index[EntryIndexWidth-1:0];
  end

  assign retry_table.rdata = !access_valid ? '0 : access_written ? access_word :
      {PageLevelsMax{RetryResetOffset[access_entry]}};

  // command lookup
  // The second copy takes every register write too, so that the flash command has a read port
  // of its own.
  tvn_ram_1r1w #(
      .Width(ApbDataWidth),
      .Depth(RetryWords),
      .ForceMacro(1'b1)
  ) u_lookup_copy (
      .clk(clk),
      .read_en(lookup_read),
      .read_addr(lookup_index),
      .read_data(lookup_stored),
      .write_en(retry_table.write && access_mapped),
      .write_addr(access_index),
      .write_data(retry_table.wdata)
  );

  always_ff @(posedge clk) begin
    if (lookup_read) begin
      lookup_written <= written[lookup_index];
      lookup_entry   <= lookup_index[EntryIndexWidth-1:0];
    end
  end

  assign lookup_word = lookup_written ? lookup_stored :
      {PageLevelsMax{RetryResetOffset[lookup_entry]}};

endmodule
