module tvn_ms_datapath
  import tvn_pkg::*;
  import tvn_ms_schedule_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic [OffsetBetaWidth-1:0] beta,

    // phase one, block in R1
    input logic read_valid,
    input logic read_first,
    input logic read_fresh,
    input logic [PositionWidth-1:0] read_position,
    input logic [$clog2(Z)-1:0] read_shift,
    input logic [Z*AppWidth-1:0] app_rdata,
    input logic [Z-1:0] edge_rdata,
    input logic [Z*tvn_ms_pkg::MinWordWidth-1:0] min_rdata,

    // phase one, block in R3
    input logic update_valid,
    input logic update_first,
    input logic update_last,
    input logic update_parity,
    output logic [Z*tvn_ms_pkg::QWidth-1:0] q_wdata,

    // layer results, selected for the min store write
    input logic store_parity,
    output logic [Z*tvn_ms_pkg::MinWordWidth-1:0] min_wdata,
    output logic [1:0] layer_satisfied,

    // phase two, block in W1
    input logic [PositionWidth-1:0] message_position,
    input logic message_parity,
    input logic [$clog2(Z)-1:0] message_shift,
    input logic [Z*tvn_ms_pkg::QWidth-1:0] q_rdata,

    // phase two results
    output logic block_stable,
    output logic [Z*AppWidth-1:0] app_wdata,
    output logic [Z-1:0] edge_wdata
);
  import tvn_ms_pkg::*;

  localparam int unsigned LaneShiftWidth = $clog2(Z);

  typedef logic signed [AppWidth-1:0] app_t;
  typedef logic signed [AppWidth:0] wide_t;

  // old message rebuild in R1
  min_word_t old_min_q[Z];
  min_word_t old_min[Z];
  logic signed [MsgMagWidth:0] old_message_d[Z];
  logic signed [MsgMagWidth:0] old_message_q[Z];
  logic [Z*AppWidth-1:0] rotated;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      old_min[i] = read_first ? min_rdata[i*MinWordWidth+:MinWordWidth] : old_min_q[i];
      if (read_fresh) begin
        old_message_d[i] = '0;
      end else begin
        old_message_d[i] = signed_message(edge_rdata[i], read_position == old_min[i].position ?
                                          old_min[i].mag2 : old_min[i].mag1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      old_min_q <= old_min;
    end
    old_message_q <= old_message_d;
  end

  tvn_ms_rotator #(
      .Z(Z),
      .LaneWidth(AppWidth)
  ) u_forward (
      .clk(clk),
      .data_in(app_rdata),
      .shift(read_shift),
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
  logic [PositionWidth-1:0] position_r2;
  logic [PositionWidth-1:0] position_r3;

  always_ff @(posedge clk) begin
    position_r2 <= read_position;
    position_r3 <= position_r2;
  end

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [AppWidth-2:0] magnitude;
      logic negative;
      magnitude = magnitude_of(q_q[i].value);
      negative  = q_q[i].value[AppWidth-1];
      if (update_first) begin
        next_mag1[i] = magnitude;
        next_mag2[i] = '1;
        next_position[i] = position_r3;
        next_sign[i] = negative;
        next_parity[i] = q_q[i].old_sign;
      end else begin
        // ties keep the lower block position, whatever the read order
        if (magnitude < run_mag1[i] ||
            (magnitude == run_mag1[i] && position_r3 < run_position[i])) begin
          next_mag1[i] = magnitude;
          next_mag2[i] = run_mag1[i];
          next_position[i] = position_r3;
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
    if (update_valid) begin
      run_mag1 <= next_mag1;
      run_mag2 <= next_mag2;
      run_position <= next_position;
      run_sign <= next_sign;
      run_parity <= next_parity;
    end
  end

  // layer result, offset applied, two buffers by layer parity
  min_word_t layer_min[2][Z];
  logic [Z-1:0] layer_sign[2];

  always_ff @(posedge clk) begin
    if (update_valid && update_last) begin
      for (int i = 0; i < Z; i++) begin
        layer_min[update_parity][i].mag1 <= offset_magnitude(next_mag1[i], beta);
        layer_min[update_parity][i].mag2 <= offset_magnitude(next_mag2[i], beta);
        layer_min[update_parity][i].position <= next_position[i];
      end
      layer_sign[update_parity] <= next_sign;
      layer_satisfied[update_parity] <= ~|next_parity;
    end
  end

  for (genvar i = 0; i < Z; i++) begin : g_min_pack
    assign min_wdata[i*MinWordWidth+:MinWordWidth] = layer_min[store_parity][i];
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
      logic [MsgMagWidth-1:0] magnitude;
      logic negative;
      logic signed [MsgMagWidth:0] message;
      q = q_rdata[i*QWidth+:QWidth];
      layer = layer_min[message_parity][i];
      magnitude = message_position == layer.position ? layer.mag2 : layer.mag1;
      negative = layer_sign[message_parity][i] ^ q.value[AppWidth-1];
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
  logic [Z*AppWidth-1:0] restored;
  logic [LaneShiftWidth-1:0] inverse_shift;
  logic [Z-1:0] message_sign_w3;

  always_ff @(posedge clk) begin
    inverse_shift <= LaneShiftWidth'(Z) - message_shift;
    block_stable <= ~|changed_q;
    message_sign_w3 <= message_sign_q;
    app_wdata <= restored;
    edge_wdata <= message_sign_w3;
  end

  tvn_ms_rotator #(
      .Z(Z),
      .LaneWidth(AppWidth)
  ) u_inverse (
      .clk(clk),
      .data_in(app_new_q),
      .shift(inverse_shift),
      .data_out(restored)
  );

endmodule
