// beats of soft-read bursts from the syndrome unit into the assembler, one a cycle, no backpressure;
// tag, generation and tier name the reservation the burst was issued for
interface tvn_soft_write_if #(
    parameter int unsigned Z = 512
);
  import tvn_pkg::*;

  localparam int unsigned BeatCount = tvn_code_pkg::BaseCols * Z / StreamWidth;
  localparam int unsigned BeatWidth = $clog2(BeatCount);

  logic valid;
  soft_buf_t buffer;
  tag_t tag;
  gen_t gen;
  tier_e tier;
  logic [BeatWidth-1:0] beat;
  logic [StreamWidth-1:0] data;
  logic last;

  modport syn(
      output valid,
      output buffer,
      output tag,
      output gen,
      output tier,
      output beat,
      output data,
      output last
  );
  modport assembler(
      input valid,
      input buffer,
      input tag,
      input gen,
      input tier,
      input beat,
      input data,
      input last
  );
endinterface
