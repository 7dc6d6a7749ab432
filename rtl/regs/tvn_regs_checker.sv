module tvn_regs_checker
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic                    pready,
    input logic [ApbDataWidth-1:0] prdata,
    input logic                    pslverr,
    input logic                    irq,

    input logic    idle,
    input config_t cfg,
    input logic    retry_table_write,
    input logic    llr_table_write,
    input events_t events,

    input logic [9:0] irq_events,
    input logic [9:0] irq_status,
    input logic [9:0] irq_enable,

    input logic                       write_sent,
    input logic                       write_length_error,
    input logic                       write_idle,
    input logic [WriteQueueWidth-1:0] write_waiting,
    input logic [   ApbDataWidth-1:0] counter           [15],

    input logic                                  member_read,
    input logic                                  member_write,
    input logic    [StripeWidth+MemberWidth-1:0] member_addr,
    input logic                                  count_write,
    input stripe_t                               count_index,
    input logic                                  page_bits_write,
    input logic    [            StripeCount-1:0] stripe_busy,
    input logic    [       RebuildSlotCount-1:0] slot_busy
);

  localparam int unsigned IrqWriteLength = 7;
  localparam int unsigned IrqStripeMismatch = 8;
  localparam int unsigned IrqRebuildCrc = 9;
  localparam int unsigned CounterCount = 15;

  // counter offsets of the register table
  localparam logic [ApbAddrWidth-1:0] CounterOffset[CounterCount] = '{
      'h040,
      'h044,
      'h048,
      'h04C,
      'h050,
      'h054,
      'h058,
      'h05C,
      'h060,
      'h064,
      'h074,
      'h078,
      'h07C,
      'h080,
      'h084
  };

  logic access;
  logic accepted_write;
  logic [ApbAddrWidth-3:0] word;
  logic stripe_members_access;
  logic stripe_member_access;
  logic page_bits_access;
  stripe_t access_stripe;
  logic member_read_due;

  assign access = psel && penable;
  assign accepted_write = access && pwrite && pready && !pslverr;
  assign word = paddr[ApbAddrWidth-1:2];
  assign stripe_members_access = paddr >= ApbAddrWidth'('h0C0) && paddr < ApbAddrWidth'('h100);
  assign stripe_member_access = paddr >= ApbAddrWidth'('h1000) && paddr < ApbAddrWidth'('h1800);
  assign page_bits_access = word == (ApbAddrWidth - 2)'('h06C >> 2);
  assign access_stripe = stripe_members_access ? paddr[5:2] : paddr[10:7];

  // apb
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !irq);

  a_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !pready ##1 access && !pready |=> pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);

  a_read_data_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !access || pwrite |-> prdata == '0);

  // idle rule
  a_table_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_table_write || llr_table_write |-> $past(
      idle && access && pwrite && pready && !pslverr
  ));

  a_config_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !idle |=> $stable(cfg));

  // stripe descriptors and page bits held by a rebuild slot
  a_descriptor_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && pwrite && pready && (stripe_members_access || stripe_member_access)
    && stripe_busy[access_stripe] |-> pslverr ##1 !count_write && !member_write);

  a_page_bits_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && pwrite && pready && page_bits_access && slot_busy != '0
    |-> pslverr ##1 !page_bits_write);

  // accepted descriptor writes reach the rebuild unit in the next cycle
  logic count_write_due;
  logic member_write_due;
  logic page_bits_write_due;
  logic [ApbAddrWidth-1:0] written_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_write_due <= 1'b0;
      member_write_due <= 1'b0;
      page_bits_write_due <= 1'b0;
    end else begin
      count_write_due <= accepted_write && stripe_members_access;
      member_write_due <= accepted_write && stripe_member_access;
      page_bits_write_due <= accepted_write && page_bits_access;
    end
    written_addr <= paddr;
  end

  a_count_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) count_write == count_write_due);

  a_count_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_write |-> count_index == written_addr[5:2]);

  a_member_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) member_write == member_write_due);

  a_member_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    member_write |-> member_addr == written_addr[10:2]);

  a_page_bits_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) page_bits_write == page_bits_write_due);

  // one member read strobe per read, in the second cycle of its access
  logic waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      member_read_due <= 1'b0;
    end else begin
      waiting_q <= access && !pready;
      member_read_due <= access && !pwrite && !pready && !waiting_q && stripe_member_access;
    end
  end

  a_member_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) member_read == member_read_due);

  a_member_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    member_read |-> access && !pwrite && member_addr == paddr[10:2]);

  // interrupt
  a_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_events != '0) |=> (irq_status & $past(
      irq_events
  )) == $past(
      irq_events
  ));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  a_stripe_mismatch_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.stripe_mismatch |=> irq_status[IrqStripeMismatch]);

  a_rebuild_crc_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.rebuild_crc |=> irq_status[IrqRebuildCrc]);

  // write report
  a_write_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_sent && write_length_error));

  a_write_waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n) write_waiting <= WriteQueueWidth'(WriteQueueDepth));

  a_write_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) write_idle |-> write_waiting == '0);

  a_write_idle_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> write_idle && write_waiting == '0);

  a_write_length_irq :
  assert property (@(posedge clk) disable iff (!rst_n) write_length_error |=> irq_status[IrqWriteLength]);

  // event counters, in the order of the register table
  logic [CounterCount-1:0] counted;
  logic counting;

  assign counted = {
    events.rebuild_crc,
    events.stripe_mismatch,
    events.rebuild_fail,
    events.rebuild_done,
    events.rebuild_start,
    write_length_error,
    write_sent,
    events.timeout,
    events.miscorrection,
    events.read_fault,
    events.bad_length,
    events.unknown_id,
    events.idle_cancel,
    events.bad_opcode,
    events.busy_tag
  };

  always_ff @(posedge clk) begin
    counting <= rst_n;
  end

  for (genvar i = 0; i < CounterCount; i++) begin : g_counter
    logic clear;
    logic [ApbDataWidth-1:0] expected;

    assign clear = accepted_write && word == CounterOffset[i][ApbAddrWidth-1:2];

    always_ff @(posedge clk) begin
      expected <= clear ? ApbDataWidth'(counted[i]) : counter[i] + ApbDataWidth'(counted[i]);
    end

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) counting |-> counter[i] == expected);

    a_count_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      access && !pwrite && word == CounterOffset[i][ApbAddrWidth-1:2] |-> prdata == counter[i]);
  end

endmodule
