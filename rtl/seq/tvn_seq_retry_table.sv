module tvn_seq_retry_table
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tvn_table_if.unit retry_table,

    input  logic [RetryIndexWidth-1:0] lookup_index,
    output logic [   ApbDataWidth-1:0] lookup_word
);

  logic [ApbDataWidth-1:0] words[RetryWords];
  logic [RetryIndexWidth-1:0] access_index;
  logic access_mapped;

  assign access_index  = RetryIndexWidth'(retry_table.addr);
  assign access_mapped = 32'(retry_table.addr) < RetryWords;

  // register access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < RetryWords; index++) begin
        words[index] <= {PageLevelsMax{RetryResetOffset[index%RetryEntriesMax]}};
      end
    end else if (retry_table.write && access_mapped) begin
      words[access_index] <= retry_table.wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_table.rdata <= '0;
    end else begin
      retry_table.rdata <= access_mapped ? words[access_index] : '0;
    end
  end

  // command lookup
  assign lookup_word = words[lookup_index];

endmodule
