module tvn_ms_datapath
  import tvn_pkg::*;
  import tvn_ms_schedule_pkg::*;
  import tvn_ms_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [OffsetBetaWidth-1:0] beta,

    // blocks a cycle before they reach R1, R3 and W1, of which some fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input block_t read_ahead,
    input block_t update_ahead,
    input block_t message_ahead,
    /* verilator lint_on UNUSEDSIGNAL */

    // phase one, block in R1
    input logic [Z*AppWidth-1:0] app_rdata,
    input logic [Z-1:0] edge_rdata,
    input logic [Z*MinWordWidth-1:0] min_rdata,

    // phase one results, Q in R3 and the layer minima in R4
    output logic [Z*QWidth-1:0] q_wdata,
    output logic [Z*MinWordWidth-1:0] min_wdata,
    output logic [1:0] layer_satisfied,

    // phase two, block in W1
    input logic [$clog2(Z)-1:0] message_shift,
    input logic [ Z*QWidth-1:0] q_rdata,

    // phase two results, APP in W3 ahead of its register and edge signs in W4
    output logic block_stable,
    output logic [Z*AppWidth-1:0] app_wdata_next,
    output logic [Z-1:0] edge_wdata
);

  localparam int unsigned LaneShiftWidth = $clog2(Z);
  localparam int unsigned Copies = Z / LanesPerCopy;
  localparam int unsigned PositionCopies = Z >= LanesPerPositionCopy ? Z / LanesPerPositionCopy : 1;
  localparam int unsigned RunCopies = Z / LanesPerRunCopy;

  typedef logic signed [AppWidth-1:0] app_t;
  typedef logic signed [AppWidth:0] wide_t;

  typedef struct packed {
    logic read_first;
    logic read_fresh;
    logic [1:0] layer_write;
    logic message_parity;
  } lane_control_t;

  typedef struct packed {
    logic [PositionWidth-1:0] read;
    logic [PositionWidth-1:0] update;
    logic [PositionWidth-1:0] message;
  } lane_position_t;

  // lane control copies
  lane_control_t control_next;
  lane_position_t position_next;
  lane_control_t control[Copies];
  lane_position_t position[PositionCopies];
  logic [Copies-1:0] take_latest;

  always_comb begin
    control_next.read_first = read_ahead.first;
    control_next.read_fresh = read_ahead.fresh;
    for (int p = 0; p < 2; p++) begin
      control_next.layer_write[p] = update_ahead.valid && update_ahead.last &&
          update_ahead.parity == p[0];
    end
    control_next.message_parity = message_ahead.parity;
    position_next.read = read_ahead.position;
    position_next.update = update_ahead.position;
    position_next.message = message_ahead.position;
  end

  for (genvar g = 0; g < Copies; g++) begin : g_control
    lane_control_t copy;
    logic latest_odd;

    tvn_keep_copy #(
        .Width($bits(lane_control_t)),
        .Reset(1'b1)
    ) u_copy (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(control_next),
        .q(copy)
    );

    // parity of the layer result held in the latest buffer
    tvn_keep_copy #(
        .Reset(1'b1)
    ) u_latest_odd (
        .clk(clk),
        .rst_n(rst_n),
        .en(copy.layer_write != '0),
        .d(copy.layer_write[1]),
        .q(latest_odd)
    );

    assign control[g] = copy;
    assign take_latest[g] = copy.message_parity == latest_odd;
  end

  // The running minimum takes its enable and its first-block select, each of which drives
  // every bit of the minimum, from copies of their own over fewer lanes.
  typedef struct packed {
    logic valid;
    logic first;
  } run_control_t;

  run_control_t run_control[RunCopies];

  for (genvar g = 0; g < RunCopies; g++) begin : g_run_control
    run_control_t copy;

    tvn_keep_copy #(
        .Width($bits(run_control_t)),
        .Reset(1'b1)
    ) u_copy (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d({update_ahead.valid, update_ahead.first}),
        .q(copy)
    );

    assign run_control[g] = copy;
  end

  for (genvar g = 0; g < PositionCopies; g++) begin : g_position
    lane_position_t copy;

    tvn_keep_copy #(
        .Width($bits(lane_position_t))
    ) u_copy (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(position_next),
        .q(copy)
    );

    assign position[g] = copy;
  end

  // old message rebuild in R1
  min_word_t old_min_q[Z];
  min_word_t old_min[Z];
  logic signed [MsgMagWidth:0] old_message_d[Z];
  logic signed [MsgMagWidth:0] old_message_q[Z];
  logic [Z*AppWidth-1:0] rotated;

  // An idle block has first low, so old_min_q holds without an enable.
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [PositionWidth-1:0] read_position;
      read_position = position[i/LanesPerPositionCopy].read;
      old_min[i] = control[i/LanesPerCopy].read_first ?
          min_rdata[i*MinWordWidth+:MinWordWidth] : old_min_q[i];
      if (control[i/LanesPerCopy].read_fresh) begin
        old_message_d[i] = '0;
      end else begin
        old_message_d[i] = signed_message(edge_rdata[i], read_position == old_min[i].position ?
                                          old_min[i].mag2 : old_min[i].mag1);
      end
    end
  end

  always_ff @(posedge clk) begin
    old_min_q <= old_min;
    old_message_q <= old_message_d;
  end

  tvn_ms_rotator #(
      .Z(Z),
      .LaneWidth(AppWidth)
  ) u_forward (
      .clk(clk),
      .data_in(app_rdata),
      .shift_next(read_ahead.shift[LaneShiftWidth-1:0]),
      .data_out(rotated)
  );

  // q in R2
  q_word_t q_d[Z];
  q_word_t q_q[Z];

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      app_t app;
      app = rotated[i*AppWidth+:AppWidth];
      q_d[i].old_sign = app[AppWidth-1];
      q_d[i].value = saturate(wide_t'(app) - wide_t'(old_message_q[i]));
    end
  end

  always_ff @(posedge clk) begin
    q_q <= q_d;
  end

  for (genvar i = 0; i < Z; i++) begin : g_q_pack
    assign q_wdata[i*QWidth+:QWidth] = q_q[i];
  end

  // running minimum in R3
  logic [AppWidth-2:0] run_mag1[Z];
  logic [AppWidth-2:0] run_mag2[Z];
  logic [PositionWidth-1:0] run_position[Z];
  logic [Z-1:0] run_sign;
  logic [Z-1:0] run_parity;
  logic [AppWidth-2:0] next_mag1[Z];
  logic [AppWidth-2:0] next_mag2[Z];
  logic [PositionWidth-1:0] next_position[Z];
  logic [Z-1:0] next_sign;
  logic [Z-1:0] next_parity;
  logic [Z-1:0] update_valid;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [AppWidth-2:0] magnitude;
      logic negative;
      logic [PositionWidth-1:0] update_position;
      magnitude = magnitude_of(q_q[i].value);
      negative = q_q[i].value[AppWidth-1];
      update_position = position[i/LanesPerPositionCopy].update;
      update_valid[i] = run_control[i/LanesPerRunCopy].valid;
      if (run_control[i/LanesPerRunCopy].first) begin
        next_mag1[i] = magnitude;
        next_mag2[i] = '1;
        next_position[i] = update_position;
        next_sign[i] = negative;
        next_parity[i] = q_q[i].old_sign;
      end else begin
        // ties keep the lower block position, whatever the read order
        if (magnitude < run_mag1[i] ||
            (magnitude == run_mag1[i] && update_position < run_position[i])) begin
          next_mag1[i] = magnitude;
          next_mag2[i] = run_mag1[i];
          next_position[i] = update_position;
        end else begin
          next_mag1[i] = run_mag1[i];
          next_mag2[i] = magnitude < run_mag2[i] ? magnitude : run_mag2[i];
          next_position[i] = run_position[i];
        end
        next_sign[i]   = run_sign[i] ^ negative;
        next_parity[i] = run_parity[i] ^ q_q[i].old_sign;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Z; i++) begin
      if (update_valid[i]) begin
        run_mag1[i] <= next_mag1[i];
        run_mag2[i] <= next_mag2[i];
        run_position[i] <= next_position[i];
        run_sign[i] <= next_sign[i];
        run_parity[i] <= next_parity[i];
      end
    end
  end

  // Layer result, offset applied. The latest result also writes the layer-minimum store,
  // and the one before it moves to a second register. Layers end in alternating parity,
  // so a block in W1 whose parity matches the latest write reads the latest register. A
  // layer cut short by a kill or a halt writes no result, and its writes are dropped.
  min_word_t layer_result[Z];
  min_word_t layer_min_latest[Z];
  min_word_t layer_min_previous[Z];
  logic [Z-1:0] layer_sign_latest;
  logic [Z-1:0] layer_sign_previous;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      layer_result[i].mag1 = offset_magnitude(next_mag1[i], beta);
      layer_result[i].mag2 = offset_magnitude(next_mag2[i], beta);
      layer_result[i].position = next_position[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Z; i++) begin
      if (control[i/LanesPerCopy].layer_write != '0) begin
        layer_min_latest[i] <= layer_result[i];
        layer_min_previous[i] <= layer_min_latest[i];
        layer_sign_latest[i] <= next_sign[i];
        layer_sign_previous[i] <= layer_sign_latest[i];
      end
    end
  end

  for (genvar i = 0; i < Z; i++) begin : g_min_pack
    assign min_wdata[i*MinWordWidth+:MinWordWidth] = layer_min_latest[i];
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (control[0].layer_write[p]) begin
        layer_satisfied[p] <= ~|next_parity;
      end
    end
  end

  // new message and APP in W1
  app_t app_new_d[Z];
  logic [Z-1:0] message_sign_d;
  logic [Z-1:0] changed_d;
  logic [Z*AppWidth-1:0] app_new_q;
  logic [Z-1:0] message_sign_q;
  logic [Z-1:0] changed_q;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      q_word_t q;
      min_word_t layer;
      logic latest;
      logic [MsgMagWidth-1:0] magnitude;
      logic negative;
      logic signed [MsgMagWidth:0] message;
      q = q_rdata[i*QWidth+:QWidth];
      latest = take_latest[i/LanesPerCopy];
      layer = latest ? layer_min_latest[i] : layer_min_previous[i];
      magnitude = position[i/LanesPerPositionCopy].message == layer.position ?
          layer.mag2 : layer.mag1;
      negative = (latest ? layer_sign_latest[i] : layer_sign_previous[i]) ^ q.value[AppWidth-1];
      message = signed_message(negative, magnitude);
      app_new_d[i] = saturate(wide_t'(q.value) + wide_t'(message));
      message_sign_d[i] = negative;
      changed_d[i] = app_new_d[i][AppWidth-1] != q.old_sign;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Z; i++) begin
      app_new_q[i*AppWidth+:AppWidth] <= app_new_d[i];
    end
    message_sign_q <= message_sign_d;
    changed_q <= changed_d;
  end

  // back to column order in W2 and W3
  logic [Z-1:0] message_sign_w3;

  always_ff @(posedge clk) begin
    block_stable <= ~|changed_q;
    message_sign_w3 <= message_sign_q;
    edge_wdata <= message_sign_w3;
  end

  tvn_ms_rotator #(
      .Z(Z),
      .LaneWidth(AppWidth)
  ) u_inverse (
      .clk(clk),
      .data_in(app_new_q),
      .shift_next(LaneShiftWidth'(Z) - message_shift),
      .data_out(app_wdata_next)
  );

endmodule
