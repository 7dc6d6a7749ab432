module tvn_seq_records
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    parameter bit EnableTracker = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic stage2_write,
    input tag_t stage2_tag,
    input record_t stage2_next,

    input logic centre_valid,
    input tag_t centre_tag,
    input page_offsets_t centre_page,
    output logic centre_write_valid,
    output tag_t centre_write_tag,

    input logic stage1_valid,
    input tag_t stage1_tag,
    output record_t stage2_record,

    input logic issue_read,
    input tag_t issue_tag,
    output record_t issue_record,

    input tag_t sweep_tag,
    output page_offsets_t sweep_centre
);

  localparam int unsigned Readers = 3;
  localparam int unsigned ReaderStage2 = 0;
  localparam int unsigned ReaderIssue = 1;
  localparam int unsigned ReaderSweep = 2;

  record_t centre_write_record;
  logic write_valid;
  tag_t write_tag;
  record_t write_record;
  logic [Readers-1:0] read_en;
  tag_t read_tag[Readers];
  record_t read_record[Readers];

  // The centre of a tier 0 read is written a cycle after its forming stage, in the cycle
  // that the arbiter keeps free of record writes from stage 2. The valley is still zero then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      centre_write_valid <= 1'b0;
    end else begin
      centre_write_valid <= centre_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (centre_valid) begin
      centre_write_tag <= centre_tag;
      centre_write_record.page_addr <= issue_record.page_addr;
      centre_write_record.cw_index <= issue_record.cw_index;
      centre_write_record.wl_group <= issue_record.wl_group;
      centre_write_record.centre <= centre_page;
      centre_write_record.valley <= '0;
    end
  end

  // one write port for every copy
  assign write_valid = stage2_write || centre_write_valid;
  assign write_tag = stage2_write ? stage2_tag : centre_write_tag;
  assign write_record = stage2_write ? stage2_next : centre_write_record;

  // one copy a reader
  // The sweep request register is loaded from the pick and then held, so its copy reads the
  // pick while no request is on offer and the request after.
  assign read_en[ReaderStage2] = stage1_valid;
  assign read_tag[ReaderStage2] = stage1_tag;
  assign read_en[ReaderIssue] = issue_read;
  assign read_tag[ReaderIssue] = issue_tag;
  assign read_en[ReaderSweep] = 1'b1;
  assign read_tag[ReaderSweep] = sweep_tag;

  for (genvar reader = 0; reader < Readers; reader++) begin : g_copy
    if (reader != ReaderSweep || EnableTracker) begin : g_ram
      logic [RecordWordWidth-1:0] read_word;

      tvn_ram_1r1w #(
          .Width(RecordWordWidth),
          .Depth(TagCount)
      ) u_ram (
          .clk(clk),
          .read_en(read_en[reader]),
          .read_addr(read_tag[reader]),
          .read_data(read_word),
          .write_en(write_valid),
          .write_addr(write_tag),
          .write_data(RecordWordWidth'(write_record))
      );

      assign read_record[reader] = read_word[$bits(record_t)-1:0];

      // verilator lint_off UNUSEDSIGNAL
      logic unused_padding;
      assign unused_padding = ^read_word[RecordWordWidth-1:$bits(record_t)];
      // verilator lint_on UNUSEDSIGNAL
    end else begin : g_none
      // verilator lint_off UNUSEDSIGNAL
      logic unused_read;
      assign unused_read = ^{read_en[reader], read_tag[reader]};
      // verilator lint_on UNUSEDSIGNAL
      assign read_record[reader] = '0;
    end
  end

  assign stage2_record = read_record[ReaderStage2];
  assign issue_record  = read_record[ReaderIssue];
  assign sweep_centre  = read_record[ReaderSweep].centre;

  // verilator lint_off UNUSEDSIGNAL
  // the sweep request takes the centre of the record only
  record_t unused_sweep;
  assign unused_sweep = read_record[ReaderSweep];
  // verilator lint_on UNUSEDSIGNAL

endmodule
