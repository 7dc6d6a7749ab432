module tvn_ms
  import tvn_pkg::*;
  import tvn_ms_schedule_pkg::*;
  import tvn_ms_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    tvn_llr_load_if.core load,
    tvn_ms_ctrl_if.core ctrl,
    tvn_source_if.source hard_out,
    tvn_source_if.source soft_out,
    tvn_kill_if.unit kill,
    tvn_config_if.unit config_bus
);

  localparam int unsigned LaneShiftWidth = $clog2(Z);

  // the schedule ROM was checked against this pipeline
  if (WriteLag != ReadToWriteLag) begin : g_lag_mismatch
    $error(
        "tvn_ms: pipeline lag %0d differs from the schedule ROM lag %0d", WriteLag, ReadToWriteLag
    );
  end
  if ((7 << LlrShift) > AppMaxValue) begin : g_bad_shift
    $error("tvn_ms: channel LLRs times %0d overflow the APP range", 1 << LlrShift);
  end
  if (Z < 8 || Z > tvn_code_pkg::MaxCirculant || (Z & (Z - 1)) != 0) begin : g_bad_z
    $error("tvn_ms: Z must be a power of two from 8 to 512");
  end

  block_t issue;
  block_t read_stage[1:4];
  block_t delay_line[PhaseTwoDelay];
  block_t q_read_block;
  block_t write_stage[1:4];
  logic [1:0] halt_write;

  // load handshake
  logic [1:0] load_open;
  logic load_fire;
  logic [Z*AppWidth-1:0] load_app;
  logic [Z-1:0] load_sign;

  assign load.ready = rst_n && load_open[load.slot];
  assign load_fire  = load.valid && load.ready;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic signed [LlrWidth-1:0] llr;
      llr = load.llr[i*LlrWidth+:LlrWidth];
      // -8 is used as -7
      if (llr == -LlrWidth'(8)) begin
        llr = -LlrWidth'(7);
      end
      load_app[i*AppWidth+:AppWidth] = AppWidth'(llr) << LlrShift;
      load_sign[i] = llr[LlrWidth-1];
    end
  end

  // control
  logic block_stable;
  logic [1:0] layer_satisfied;
  logic [1:0] readout_start;
  logic [1:0] readout_withdraw;
  logic [1:0] readout_busy;
  source_header_t readout_header[2];

  tvn_ms_control u_control (
      .clk(clk),
      .rst_n(rst_n),
      .load_fire(load_fire),
      .load_slot(load.slot),
      .load_last(load.last),
      .load_open(load_open),
      .ctrl(ctrl),
      .kill(kill),
      .issue(issue),
      .decide(write_stage[3]),
      .block_stable(block_stable),
      .layer_satisfied(layer_satisfied),
      .halt_write(halt_write),
      .readout_start(readout_start),
      .readout_header(readout_header),
      .readout_withdraw(readout_withdraw),
      .readout_busy(readout_busy)
  );

  // block pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage  <= '{default: '0};
      delay_line  <= '{default: '0};
      write_stage <= '{default: '0};
    end else begin
      read_stage[1] <= issue;
      for (int s = 2; s <= 4; s++) begin
        read_stage[s] <= read_stage[s-1];
      end
      delay_line[0] <= issue;
      for (int s = 1; s < PhaseTwoDelay; s++) begin
        delay_line[s] <= delay_line[s-1];
      end
      write_stage[1] <= q_read_block;
      for (int s = 2; s <= 4; s++) begin
        write_stage[s] <= write_stage[s-1];
      end
    end
  end

  assign q_read_block = delay_line[PhaseTwoDelay-1];

  // slot memories
  logic [Z*AppWidth-1:0] app_rdata[2];
  logic [Z-1:0] edge_rdata[2];
  logic [Z*MinWordWidth-1:0] min_rdata[2];
  logic [Z-1:0] channel_sign[2];
  logic [Z*MinWordWidth-1:0] min_wdata;
  logic [Z*AppWidth-1:0] app_wdata;
  logic [Z-1:0] edge_wdata;
  logic [1:0] out_en;
  logic [ColumnWidth-1:0] out_col[2];

  for (genvar s = 0; s < 2; s++) begin : g_slot
    tvn_ms_slot_memory #(
        .Z(Z)
    ) u_memory (
        .clk(clk),
        .read_en(issue.valid && issue.slot == s),
        .read_col(issue.col),
        .read_edge_addr(issue.edge_addr),
        .min_read_en(issue.valid && issue.first && issue.slot == s),
        .min_read_row(issue.row),
        .app_rdata(app_rdata[s]),
        .edge_rdata(edge_rdata[s]),
        .min_rdata(min_rdata[s]),
        .write_en(write_stage[4].valid && write_stage[4].slot == s && !halt_write[s]),
        .write_col(write_stage[4].col),
        .write_edge_addr(write_stage[4].edge_addr),
        .app_wdata(app_wdata),
        .edge_wdata(edge_wdata),
        .min_write_en(read_stage[4].valid && read_stage[4].last && read_stage[4].slot == s &&
                      !halt_write[s]),
        .min_write_row(read_stage[4].row),
        .min_wdata(min_wdata),
        .load_en(load_fire && load.slot == s),
        .load_col(load.col),
        .load_app(load_app),
        .load_sign(load_sign),
        .out_en(out_en[s]),
        .out_col(out_col[s]),
        .channel_sign(channel_sign[s])
    );
  end

  // q buffer, one bank per layer count modulo three
  logic [Z*QWidth-1:0] q_wdata;
  logic [Z*QWidth-1:0] q_rdata_bank[QBanks];
  logic [Z*QWidth-1:0] q_rdata;
  logic [1:0] q_read_bank;

  for (genvar b = 0; b < QBanks; b++) begin : g_q_bank
    logic write;
    logic read;

    assign write = read_stage[3].valid && read_stage[3].q_bank == b;
    assign read  = q_read_block.valid && q_read_block.q_bank == b;

    tvn_ram_sp #(
        .Width(Z * QWidth),
        .Depth(MaxDegree)
    ) u_q (
        .clk(clk),
        .en(write || read),
        .we(write),
        .addr(write ? read_stage[3].position : q_read_block.position),
        .wdata(q_wdata),
        .rdata(q_rdata_bank[b])
    );
  end

  always_ff @(posedge clk) begin
    q_read_bank <= q_read_block.q_bank;
  end

  assign q_rdata = q_rdata_bank[q_read_bank];

  // arithmetic
  tvn_ms_datapath #(
      .Z(Z)
  ) u_datapath (
      .clk(clk),
      .beta(config_bus.cfg.ms_offset),
      .read_valid(read_stage[1].valid),
      .read_first(read_stage[1].first),
      .read_fresh(read_stage[1].fresh),
      .read_position(read_stage[1].position),
      .read_shift(read_stage[1].shift[LaneShiftWidth-1:0]),
      .app_rdata(app_rdata[read_stage[1].slot]),
      .edge_rdata(edge_rdata[read_stage[1].slot]),
      .min_rdata(min_rdata[read_stage[1].slot]),
      .update_valid(read_stage[3].valid),
      .update_first(read_stage[3].first),
      .update_last(read_stage[3].last),
      .update_parity(read_stage[3].parity),
      .q_wdata(q_wdata),
      .store_parity(read_stage[4].parity),
      .min_wdata(min_wdata),
      .layer_satisfied(layer_satisfied),
      .message_position(write_stage[1].position),
      .message_parity(write_stage[1].parity),
      .message_shift(write_stage[1].shift[LaneShiftWidth-1:0]),
      .q_rdata(q_rdata),
      .block_stable(block_stable),
      .app_wdata(app_wdata),
      .edge_wdata(edge_wdata)
  );

  // decisions out
  tvn_ms_readout #(
      .Z(Z)
  ) u_hard_readout (
      .clk(clk),
      .rst_n(rst_n),
      .start(readout_start[0]),
      .start_header(readout_header[0]),
      .withdraw(readout_withdraw[0]),
      .busy(readout_busy[0]),
      .out_en(out_en[0]),
      .out_col(out_col[0]),
      .app_rdata(app_rdata[0]),
      .channel_sign(channel_sign[0]),
      .source(hard_out)
  );

  tvn_ms_readout #(
      .Z(Z)
  ) u_soft_readout (
      .clk(clk),
      .rst_n(rst_n),
      .start(readout_start[1]),
      .start_header(readout_header[1]),
      .withdraw(readout_withdraw[1]),
      .busy(readout_busy[1]),
      .out_en(out_en[1]),
      .out_col(out_col[1]),
      .app_rdata(app_rdata[1]),
      .channel_sign(channel_sign[1]),
      .source(soft_out)
  );

endmodule
