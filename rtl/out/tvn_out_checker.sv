module tvn_out_checker
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    // output stream
    input logic                   out_tvalid,
    input logic                   out_tready,
    input logic [StreamWidth-1:0] out_tdata,
    input logic [   TagWidth-1:0] out_tid,
    input logic                   out_tlast,

    // crc result
    input logic crc_valid,
    input logic crc_ready,
    input tag_t crc_tag,
    input gen_t crc_gen,
    input logic crc_pass,

    // commit
    input logic                      req_valid,
    input logic                      req_ready,
    input tag_t                      req_tag,
    input gen_t                      req_gen,
    input logic [CorrCountWidth-1:0] req_corrected,
    input logic [     IterWidth-1:0] req_iterations,
    input logic                      rsp_valid,
    input logic                      rsp_grant,
    input logic                      done_valid,
    input tag_t                      done_tag,

    // sources
    input logic [2:0] header_valid,
    input logic [2:0] header_ready,
    input logic [2:0] source_last,
    input logic [1:0] write_source,
    input logic       column_take,
    input logic       column_last,

    // buffer traffic
    input logic admit,
    input logic admit_buffer,
    input logic crc_done,
    input logic crc_buffer,
    input logic verdict_report,
    input logic verdict_pass,
    input logic stream_buffer,
    input logic row_write,
    input logic column_buffer,
    input logic read_issue
);

  localparam int unsigned Beats = tvn_code_pkg::InfoCols * Z / StreamWidth;
  localparam int unsigned BeatCountWidth = $clog2(Beats + 1);

  // reference state
  logic outstanding;
  logic granted;
  logic [BeatCountWidth-1:0] beat_count;
  logic last_taken;
  logic [OutBufCount-1:0] clean;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      granted <= 1'b0;
      beat_count <= '0;
      last_taken <= 1'b0;
      clean <= '0;
    end else begin
      if (rsp_valid) begin
        outstanding <= 1'b0;
      end else if (req_valid && req_ready) begin
        outstanding <= 1'b1;
      end

      if (rsp_valid && rsp_grant) begin
        granted <= 1'b1;
        beat_count <= '0;
      end else if (out_tvalid && out_tready) begin
        beat_count <= beat_count + 1'b1;
        if (out_tlast) begin
          granted <= 1'b0;
        end
      end

      last_taken <= out_tvalid && out_tready && out_tlast;

      for (int b = 0; b < OutBufCount; b++) begin
        if (admit && admit_buffer == 1'(b)) begin
          clean[b] <= 1'b0;
        end else if (crc_done && crc_buffer == 1'(b)) begin
          clean[b] <= verdict_report && verdict_pass;
        end
      end
    end
  end

  // output stream
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid && !out_tready |=> out_tvalid && $stable(
      out_tdata
  ) && $stable(
      out_tid
  ) && $stable(
      out_tlast
  ));

  a_beat_granted :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid |-> granted);

  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid |-> out_tlast == (beat_count == BeatCountWidth'(Beats - 1)));

  a_stream_clean :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid |-> clean[stream_buffer]);

  // crc result
  a_crc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    crc_valid && !crc_ready |=> crc_valid && $stable(
      crc_tag
  ) && $stable(
      crc_gen
  ) && $stable(
      crc_pass
  ));

  // commit
  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_tag
  ) && $stable(
      req_gen
  ) && $stable(
      req_corrected
  ) && $stable(
      req_iterations
  ));

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !outstanding && !granted);

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> last_taken);

  a_done_tag :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_tag == $past(out_tid));

  // sources
  a_one_header :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(header_ready & header_valid));

  a_source_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    column_take |-> source_last[write_source] == column_last);

  // single-port buffers
  a_buffer_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_write && read_issue |-> column_buffer != stream_buffer);

endmodule
