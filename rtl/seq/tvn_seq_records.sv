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

    input logic offsets_valid,
    input logic offsets_retry,
    input tag_t offsets_tag,
    input page_offsets_t offsets_page,
    output logic offsets_write_valid,
    output tag_t offsets_write_tag,

    input logic stage1_valid,
    input tag_t stage1_tag,
    output record_t stage2_record,

    input logic issue_read,
    input tag_t issue_tag,
    output record_t issue_record,

    input tag_t sweep_tag,
    output logic [PageTypeWidth-1:0] sweep_page_type,
    output page_offsets_t sweep_centre,

    input tag_t rebuild_tag,
    output logic [DieWidth-1:0] rebuild_die,
    output logic [PageTypeWidth-1:0] rebuild_page_type,
    output logic [PageAddrWidth-1:0] rebuild_page_addr,
    output stripe_t rebuild_stripe_index
);

  localparam int unsigned Readers = 4;
  localparam int unsigned ReaderStage2 = 0;
  localparam int unsigned ReaderIssue = 1;
  localparam int unsigned ReaderSweep = 2;
  localparam int unsigned ReaderRebuild = 3;

  record_t offsets_write_record;
  logic write_valid;
  tag_t write_tag;
  record_t write_record;
  logic [Readers-1:0] read_en;
  tag_t read_tag[Readers];
  record_t read_record[Readers];

  // The offsets of a tier 0 read (the centre) or of a table retry are written a cycle after
  // its forming stage, over the record read at its grant, in the cycle that the arbiter keeps
  // free of record writes from stage 2. The valley is still zero then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offsets_write_valid <= 1'b0;
    end else begin
      offsets_write_valid <= offsets_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (offsets_valid) begin
      offsets_write_tag <= offsets_tag;
      offsets_write_record <= issue_record;
      offsets_write_record.valley <= '0;
      if (offsets_retry) begin
        offsets_write_record.retry <= offsets_page;
      end else begin
        offsets_write_record.centre <= offsets_page;
      end
    end
  end

  // one write port for every copy
  assign write_valid = stage2_write || offsets_write_valid;
  assign write_tag = stage2_write ? stage2_tag : offsets_write_tag;
  assign write_record = stage2_write ? stage2_next : offsets_write_record;

  // one copy a reader
  // The sweep and rebuild request registers are loaded from the pick and then held, so their
  // copies read the pick while no request is on offer and the request after.
  assign read_en[ReaderStage2] = stage1_valid;
  assign read_tag[ReaderStage2] = stage1_tag;
  assign read_en[ReaderIssue] = issue_read;
  assign read_tag[ReaderIssue] = issue_tag;
  assign read_en[ReaderSweep] = 1'b1;
  assign read_tag[ReaderSweep] = sweep_tag;
  assign read_en[ReaderRebuild] = 1'b1;
  assign read_tag[ReaderRebuild] = rebuild_tag;

  for (genvar reader = 0; reader < Readers; reader++) begin : g_copy
    if (reader != ReaderSweep || EnableTracker) begin : g_ram
      tvn_ram_1r1w #(
          .Width($bits(record_t)),
          .Depth(TagCount)
      ) u_ram (
          .clk(clk),
          .read_en(read_en[reader]),
          .read_addr(read_tag[reader]),
          .read_data(read_record[reader]),
          .write_en(write_valid),
          .write_addr(write_tag),
          .write_data(write_record)
      );
    end else begin : g_none
      // verilator lint_off UNUSEDSIGNAL
      logic unused_read;
      assign unused_read = ^{read_en[reader], read_tag[reader]};
      // verilator lint_on UNUSEDSIGNAL
      assign read_record[reader] = '0;
    end
  end

  assign stage2_record = read_record[ReaderStage2];
  assign issue_record = read_record[ReaderIssue];
  assign sweep_page_type = read_record[ReaderSweep].page_type;
  assign sweep_centre = read_record[ReaderSweep].centre;
  assign rebuild_die = read_record[ReaderRebuild].die;
  assign rebuild_page_type = read_record[ReaderRebuild].page_type;
  assign rebuild_page_addr = read_record[ReaderRebuild].page_addr;
  assign rebuild_stripe_index = read_record[ReaderRebuild].stripe_index;

  // verilator lint_off UNUSEDSIGNAL
  // the sweep request takes the page type and centre of the record only, the rebuild request
  // the top word
  record_t unused_sweep;
  record_t unused_rebuild;
  assign unused_sweep   = read_record[ReaderSweep];
  assign unused_rebuild = read_record[ReaderRebuild];
  // verilator lint_on UNUSEDSIGNAL

endmodule
