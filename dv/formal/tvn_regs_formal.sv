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
    input logic [ApbDataWidth-1:0] stats_rdata,
    input logic [ApbDataWidth-1:0] member_rdata,
    input logic [StripeCount-1:0][MemberCountWidth-1:0] member_count,
    input logic [StripeCount-1:0][WriteCountWidth-1:0] write_count,
    input logic [PageBitsWidth-1:0] page_bits,
    input logic [StripeCount-1:0] stripe_busy,
    input logic [RebuildSlotCount-1:0] slot_busy
);

  localparam logic [ApbAddrWidth-1:0] CounterBase = 13'h040;
  localparam logic [ApbAddrWidth-1:0] RebuildCounterBase = 13'h074;
  localparam int unsigned FirstCounterCount = 10;
  localparam int unsigned CounterCount = 15;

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
  tvn_rbd_regs_if rbd ();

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
      .write_report(write_report),
      .rbd(rbd)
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
  assign rbd.member_rdata = member_rdata;
  assign rbd.member_count = member_count;
  assign rbd.write_count = write_count;
  assign rbd.page_bits = page_bits;
  assign rbd.stripe_busy = stripe_busy;
  assign rbd.slot_busy = slot_busy;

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
      4'd9: counted = write_length_error;
      4'd10: counted = error_events.rebuild_start;
      4'd11: counted = error_events.rebuild_done;
      4'd12: counted = error_events.rebuild_fail;
      4'd13: counted = error_events.stripe_mismatch;
      default: counted = error_events.rebuild_crc;
    endcase
  end

  assign addressed = paddr[ApbAddrWidth-1:2] == (watched < 4'(FirstCounterCount) ?
      11'((CounterBase >> 2) + 13'(watched)) :
      11'((RebuildCounterBase >> 2) + 13'(watched) - 13'(FirstCounterCount)));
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
  localparam logic [ApbAddrWidth-1:0] WriteStatus = 13'h00C;

  logic write_status_read;

  assign write_status_read = psel && penable && !pwrite &&
      paddr[ApbAddrWidth-1:2] == WriteStatus[ApbAddrWidth-1:2];

  always_comb begin
    if (rst_n && write_status_read) begin
      write_status_value :
      assert (prdata == {21'd0, write_waiting, 7'd0, write_idle} && pready && !pslverr);
    end
  end

  // an access held in wait states keeps its address and direction, as APB requires
  logic last_waiting;
  logic last_pwrite;
  logic [ApbAddrWidth-1:0] last_paddr;
  logic [ApbDataWidth-1:0] last_pwdata;

  always_ff @(posedge clk) begin
    last_waiting <= rst_n && psel && penable && !pready;
    last_pwrite  <= pwrite;
    last_paddr   <= paddr;
    last_pwdata  <= pwdata;
  end

  always_comb begin
    if (!started && last_waiting) begin
      assume (psel && penable && pwrite == last_pwrite && paddr == last_paddr);
    end
  end

  // Descriptor words and counts held by a rebuild slot, and the page bits while any slot is in
  // use, refuse writes. Every accepted one strobes the rebuild unit once, in the next cycle.
  logic write_access;
  logic members_hit;
  logic member_hit;
  logic page_bits_hit;
  stripe_t held_stripe;
  logic [3:0] rebuild_strobes;
  logic count_due;
  logic member_due;
  logic page_bits_due;

  assign write_access = psel && penable && pwrite;
  assign members_hit = paddr >= 13'h0C0 && paddr < 13'h100;
  assign member_hit = paddr >= 13'h1000 && paddr < 13'h1800;
  assign page_bits_hit = paddr[ApbAddrWidth-1:2] == 11'(13'h06C >> 2);
  assign held_stripe = members_hit ? paddr[5:2] : paddr[10:7];
  assign rebuild_strobes = {
    rbd.count_write, rbd.member_write, rbd.page_bits_write, rbd.member_read
  };

  always_ff @(posedge clk) begin
    count_due <= rst_n && write_access && members_hit && !stripe_busy[held_stripe];
    member_due <= rst_n && write_access && member_hit && !stripe_busy[held_stripe];
    page_bits_due <= rst_n && write_access && page_bits_hit && slot_busy == '0;
  end

  always_comb begin
    if (!started) begin
      strobe_only_in_read : assert (!u_regs.table_strobe || (last_waiting && !pwrite));
      one_rebuild_strobe : assert ((rebuild_strobes & (rebuild_strobes - 4'd1)) == '0);
      count_written : assert (rbd.count_write == count_due);
      member_written : assert (rbd.member_write == member_due);
      page_bits_written : assert (rbd.page_bits_write == page_bits_due);
      if (rbd.count_write) begin
        count_index : assert (rbd.count_index == last_paddr[5:2] && rbd.wdata == last_pwdata);
      end
      if (rbd.member_write) begin
        member_address : assert (rbd.member_addr == last_paddr[10:2] && rbd.wdata == last_pwdata);
      end
      if (rbd.page_bits_write) begin
        page_bits_data : assert (rbd.wdata == last_pwdata);
      end
    end
    if (!started && rst_n && write_access) begin
      if ((members_hit || member_hit) && stripe_busy[held_stripe]) begin
        held_descriptor_refused : assert (pready && pslverr);
      end
      if (page_bits_hit && slot_busy != '0) begin
        held_page_bits_refused : assert (pready && pslverr);
      end
      if (((members_hit || member_hit) && !stripe_busy[held_stripe]) ||
          (page_bits_hit && slot_busy == '0)) begin
        free_descriptor_written : assert (pready && !pslverr);
      end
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
      member_write_reached : cover (rbd.member_write && rbd.member_addr == '1);
      held_write_refused : cover (rst_n && write_access && member_hit && pslverr);
    end
  end

endmodule
