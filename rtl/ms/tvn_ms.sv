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

  localparam int unsigned Copies = Z / LanesPerCopy;
  localparam int unsigned SourceCopies = (Copies + CopiesPerSource - 1) / CopiesPerSource;

  block_t issue;
  // the stores and the datapath each take only some fields of a block
  /* verilator lint_off UNUSEDSIGNAL */
  block_t issue_next;
  block_t q_read_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  block_t read_stage[1:3];
  block_t q_read_block;
  block_t write_stage[1:4];
  logic [1:0] halt_write;
  logic [1:0] halt_write_next;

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
      .issue_next(issue_next),
      .issue(issue),
      .decide(write_stage[3]),
      .block_stable(block_stable),
      .layer_satisfied(layer_satisfied),
      .halt_write_next(halt_write_next),
      .halt_write(halt_write),
      .readout_start(readout_start),
      .readout_header(readout_header),
      .readout_withdraw(readout_withdraw),
      .readout_busy(readout_busy)
  );

  // block pipeline, only the valid bits reset
  always_ff @(posedge clk) begin
    read_stage[1] <= issue;
    for (int s = 2; s <= 3; s++) begin
      read_stage[s] <= read_stage[s-1];
    end
    q_read_block   <= q_read_ahead;
    write_stage[1] <= q_read_block;
    for (int s = 2; s <= 4; s++) begin
      write_stage[s] <= write_stage[s-1];
    end
    if (!rst_n) begin
      for (int s = 1; s <= 3; s++) begin
        read_stage[s].valid <= 1'b0;
      end
      q_read_block.valid <= 1'b0;
      for (int s = 1; s <= 4; s++) begin
        write_stage[s].valid <= 1'b0;
      end
    end
  end

  // The phase-two delay keeps its valid bits in flops and the rest of each block in a
  // register file written every cycle. The read address trails the write by the delay
  // less the two cycles of the registered read.
  localparam int unsigned DelayDepth = 64;
  localparam int unsigned DelayAddrWidth = $clog2(DelayDepth);
  localparam logic [DelayAddrWidth-1:0] DelayReadOffset = DelayAddrWidth'(PhaseTwoDelay - 3);

  logic [PhaseTwoDelay-2:0] delay_valid;
  logic [DelayAddrWidth-1:0] delay_pointer;
  block_t delay_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid   <= '0;
      delay_pointer <= '0;
    end else begin
      delay_valid   <= {delay_valid[PhaseTwoDelay-3:0], issue.valid};
      delay_pointer <= delay_pointer + 1'b1;
    end
  end

  tvn_ram_1r1w #(
      .Width($bits(block_t)),
      .Depth(DelayDepth),
      .ForceMacro(1'b1),
      .RegisteredInputs(1'b1),
      .TilesPerCopy(TilesPerCopy)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(1'b1),
      .read_addr(delay_pointer - DelayReadOffset),
      .write_en(1'b1),
      .write_addr(delay_pointer + 1'b1),
      .write_data(issue),
      .read_data(delay_rdata)
  );

  always_comb begin
    q_read_ahead = delay_rdata;
    q_read_ahead.valid = delay_valid[PhaseTwoDelay-2];
  end

  // Every store is given its accesses a cycle ahead and registers them at its macros,
  // so each enable and address below is taken from the block one stage earlier.
  logic [Z*AppWidth-1:0] app_rdata[2];
  logic [Z-1:0] edge_rdata[2];
  logic [Z-1:0] channel_sign[2];
  logic [Z*AppWidth-1:0] app_wdata_next;
  logic [Z-1:0] edge_wdata;
  logic [1:0] out_en;
  logic [1:0] out_en_next;
  logic [ColumnWidth-1:0] out_col_next[2];

  for (genvar s = 0; s < 2; s++) begin : g_slot
    tvn_ms_slot_memory #(
        .Z(Z)
    ) u_memory (
        .clk(clk),
        .rst_n(rst_n),
        .read_en(issue_next.valid && issue_next.slot == s),
        .read_col(issue_next.col),
        .read_edge_addr(issue_next.edge_addr),
        .app_rdata(app_rdata[s]),
        .edge_rdata(edge_rdata[s]),
        .write_en(write_stage[3].valid && write_stage[3].slot == s && !halt_write_next[s]),
        .write_col(write_stage[3].col),
        .write_edge_addr(write_stage[3].edge_addr),
        .write_soon(write_stage[2].valid && write_stage[2].slot == s),
        .app_wdata(app_wdata_next),
        .edge_wdata(edge_wdata),
        .load_en(load_fire && load.slot == s),
        .load_col(load.col),
        .load_app(load_app),
        .load_sign(load_sign),
        .out_en(out_en_next[s]),
        .out_col(out_col_next[s]),
        .channel_sign(channel_sign[s])
    );
  end

  // Both slots share one layer-minimum store of 2 x Rows words, addressed by slot and
  // row. Reads come only from the issued block and writes only from the block in R4,
  // and the pipeline carries one block a cycle whatever its slot, so the store never
  // sees two reads or two writes in a cycle.
  logic [Z*MinWordWidth-1:0] min_rdata;
  logic [Z*MinWordWidth-1:0] min_wdata;

  tvn_ram_1r1w #(
      .Width(Z * MinWordWidth),
      .Depth(2 * Rows),
      .RegisteredInputs(1'b1),
      .TilesPerCopy(TilesPerCopy)
  ) u_min (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(issue_next.valid && issue_next.first),
      .read_addr({issue_next.slot, issue_next.row}),
      .write_en(read_stage[3].valid && read_stage[3].last && !halt_write_next[read_stage[3].slot]),
      .write_addr({read_stage[3].slot, read_stage[3].row}),
      .write_data(min_wdata),
      .read_data(min_rdata)
  );

  // slot select of the reads in R1, a copy per group of lanes
  logic [Z*AppWidth-1:0] app_read;
  logic [Z-1:0] edge_read;

  logic [SourceCopies-1:0] read_slot_source;

  for (genvar k = 0; k < SourceCopies; k++) begin : g_read_slot_source
    tvn_keep_copy u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(issue_next.slot),
        .q(read_slot_source[k])
    );
  end

  for (genvar g = 0; g < Copies; g++) begin : g_read_slot
    localparam int unsigned First = g * LanesPerCopy;

    logic slot;

    tvn_keep_copy u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(read_slot_source[g/CopiesPerSource]),
        .q(slot)
    );

    assign app_read[First*AppWidth+:LanesPerCopy*AppWidth] =
        app_rdata[slot][First*AppWidth+:LanesPerCopy*AppWidth];
    assign edge_read[First+:LanesPerCopy] = edge_rdata[slot][First+:LanesPerCopy];
  end

  // The q buffer holds one region per layer count modulo three in a single one-read
  // one-write store, so the read needs no bank select.
  localparam int unsigned QDepth = QBanks * MaxDegree;
  localparam int unsigned QAddrWidth = $clog2(QDepth);

  logic [Z*QWidth-1:0] q_wdata;
  logic [Z*QWidth-1:0] q_rdata;

  function automatic logic [QAddrWidth-1:0] q_address(input logic [1:0] bank,
                                                      input logic [PositionWidth-1:0] position);
    return QAddrWidth'(bank) * QAddrWidth'(MaxDegree) + QAddrWidth'(position);
  endfunction

  tvn_ram_1r1w #(
      .Width(Z * QWidth),
      .Depth(QDepth),
      .RegisteredInputs(1'b1),
      .TilesPerCopy(TilesPerCopy)
  ) u_q (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(q_read_ahead.valid),
      .read_addr(q_address(q_read_ahead.q_bank, q_read_ahead.position)),
      .write_en(read_stage[2].valid),
      .write_addr(q_address(read_stage[2].q_bank, read_stage[2].position)),
      .write_data(q_wdata),
      .read_data(q_rdata)
  );

  // arithmetic
  tvn_ms_datapath #(
      .Z(Z)
  ) u_datapath (
      .clk(clk),
      .rst_n(rst_n),
      .beta(config_bus.cfg.ms_offset),
      .read_ahead(issue),
      .update_ahead(read_stage[2]),
      .message_ahead(q_read_block),
      .app_rdata(app_read),
      .edge_rdata(edge_read),
      .min_rdata(min_rdata),
      .q_wdata(q_wdata),
      .min_wdata(min_wdata),
      .layer_satisfied(layer_satisfied),
      .message_shift(write_stage[1].shift[$clog2(Z)-1:0]),
      .q_rdata(q_rdata),
      .block_stable(block_stable),
      .app_wdata_next(app_wdata_next),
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
      .out_en_next(out_en_next[0]),
      .out_col_next(out_col_next[0]),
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
      .out_en_next(out_en_next[1]),
      .out_col_next(out_col_next[1]),
      .app_rdata(app_rdata[1]),
      .channel_sign(channel_sign[1]),
      .source(soft_out)
  );

endmodule
