module tvn_regs_formal
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [3:0] watched,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] pwdata,

    input events_t error_events,
    input logic write_sent,
    input logic write_length_error,
    input logic write_idle,
    input logic [WriteQueueWidth-1:0] write_waiting,
    input logic idle,
    input logic [TagWidth:0] busy_count,
    input logic [ApbDataWidth-1:0] retry_rdata,
    input logic [ApbDataWidth-1:0] llr_rdata,
    input logic [ApbDataWidth-1:0] stats_rdata
);

  localparam logic [ApbAddrWidth-1:0] CounterBase = 12'h040;
  localparam int unsigned CounterCount = 10;

  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
  logic irq;

  tvn_config_if config_bus ();
  tvn_table_if #(.AddrWidth(6)) retry_table ();
  tvn_table_if #(.AddrWidth(8)) llr_table ();
  tvn_table_if #(.AddrWidth(7)) stats_table ();
  tvn_event_if events ();
  tvn_write_report_if write_report ();

  tvn_regs #(
      .Z(64),
      .EnableBitFlip(1'b1),
      .EnableTracker(1'b1),
      .EnableStats(1'b1)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .config_bus(config_bus),
      .retry_table(retry_table),
      .llr_table(llr_table),
      .stats_table(stats_table),
      .events(events),
      .write_report(write_report)
  );

  assign config_bus.idle = idle;
  assign config_bus.busy_count = busy_count;
  assign retry_table.rdata = retry_rdata;
  assign llr_table.rdata = llr_rdata;
  assign stats_table.rdata = stats_rdata;
  assign events.events = error_events;
  assign write_report.sent = write_sent;
  assign write_report.length_error = write_length_error;
  assign write_report.idle = write_idle;
  assign write_report.waiting = write_waiting;

  // watched counter, in the order of the register table
  logic counted;
  logic addressed;
  logic clear;
  logic read;
  logic [ApbDataWidth-1:0] value;

  always_comb begin
    case (watched)
      4'd0: counted = error_events.busy_tag;
      4'd1: counted = error_events.bad_opcode;
      4'd2: counted = error_events.idle_cancel;
      4'd3: counted = error_events.unknown_id;
      4'd4: counted = error_events.bad_length;
      4'd5: counted = error_events.read_fault;
      4'd6: counted = error_events.miscorrection;
      4'd7: counted = error_events.timeout;
      4'd8: counted = write_sent;
      default: counted = write_length_error;
    endcase
  end

  assign addressed = paddr[ApbAddrWidth-1:2] == 10'((CounterBase >> 2) + 12'(watched));
  assign clear = psel && penable && pwrite && addressed;
  assign read = psel && penable && !pwrite && addressed;
  assign value = u_regs.counter[watched];

  // reference counter
  logic started = 1'b1;
  logic [3:0] watched_q;
  logic [ApbDataWidth-1:0] expected;

  always_ff @(posedge clk) begin
    started   <= 1'b0;
    watched_q <= watched;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
    end else if (clear) begin
      expected <= ApbDataWidth'(counted);
    end else if (counted) begin
      expected <= expected + 1'b1;
    end
  end

  // the counter starts free
  always_comb begin
    assume (watched < 4'(CounterCount));
    if (!started) assume (watched == watched_q);
    if (started) assume (expected == value);
  end

  // previous cycle
  logic last_rst_n;
  logic last_clear;
  logic last_counted;
  logic [ApbDataWidth-1:0] last_value;

  always_ff @(posedge clk) begin
    last_rst_n   <= rst_n;
    last_clear   <= clear;
    last_counted <= counted;
    last_value   <= value;
  end

  // counting rules
  always_comb begin
    tracks_reference : assert (value == expected);
    if (!started && last_rst_n) begin
      if (last_clear) begin
        clear_leaves_event : assert (value == ApbDataWidth'(last_counted));
      end else if (last_counted) begin
        event_adds_one : assert (value == last_value + 1'b1);
        if (last_value == '1) begin
          wraps_to_zero : assert (value == '0);
        end
      end else begin
        idle_holds : assert (value == last_value);
      end
    end
    if (!started && !last_rst_n) begin
      reset_zeroes : assert (value == '0);
    end
    if (rst_n && read) begin
      read_returns_count : assert (prdata == value && pready && !pslverr);
    end
  end

  // write status
  localparam logic [ApbAddrWidth-1:0] WriteStatus = 12'h00C;

  logic write_status_read;

  assign write_status_read = psel && penable && !pwrite &&
      paddr[ApbAddrWidth-1:2] == WriteStatus[ApbAddrWidth-1:2];

  always_comb begin
    if (rst_n && write_status_read) begin
      write_status_value :
      assert (prdata == {21'd0, write_waiting, 7'd0, write_idle} && pready && !pslverr);
    end
  end

  // strobes toward the statistics unit, as its proofs take them
  logic last_stats_read;

  always_ff @(posedge clk) begin
    last_stats_read <= stats_table.read;
  end

  always_comb begin
    if (!started) begin
      stats_reads_apart : assert (!(stats_table.read && last_stats_read));
      stats_one_strobe : assert (!(stats_table.read && stats_table.write));
    end
  end

  // reachability
  always_comb begin
    if (!started && last_rst_n) begin
      event_at_top : cover (last_value == '1 && last_counted && !last_clear);
      clear_with_event : cover (last_clear && last_counted && last_value == '1);
      read_at_top : cover (rst_n && read && prdata == '1);
    end
  end

endmodule
