// commit grant handshake and end of stream between output unit and context manager
interface tvn_commit_if;
  import tvn_pkg::*;

  logic req_valid;
  logic req_ready;
  tag_t req_tag;
  gen_t req_gen;
  logic [CorrCountWidth-1:0] req_corrected;
  logic [IterWidth-1:0] req_iterations;

  logic rsp_valid;
  logic rsp_grant;

  logic done_valid;
  tag_t done_tag;

  modport out(
      output req_valid,
      output req_tag,
      output req_gen,
      output req_corrected,
      output req_iterations,
      input req_ready,
      input rsp_valid,
      input rsp_grant,
      output done_valid,
      output done_tag
  );
  modport ctx(
      input req_valid,
      input req_tag,
      input req_gen,
      input req_corrected,
      input req_iterations,
      output req_ready,
      output rsp_valid,
      output rsp_grant,
      input done_valid,
      input done_tag
  );
endinterface
