module tvn_regs_checker
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic                    pready,
    input logic [ApbDataWidth-1:0] prdata,
    input logic                    pslverr,
    input logic                    irq,

    input logic    idle,
    input config_t cfg,
    input logic    retry_table_write,
    input logic    llr_table_write,

    input logic [7:0] irq_events,
    input logic [7:0] irq_status,
    input logic [7:0] irq_enable,

    input logic                       write_sent,
    input logic                       write_length_error,
    input logic                       write_idle,
    input logic [WriteQueueWidth-1:0] write_waiting,
    input logic [   ApbDataWidth-1:0] write_sent_count,
    input logic [   ApbDataWidth-1:0] write_length_count,
    input logic                       write_sent_clear,
    input logic                       write_length_clear
);

  localparam int unsigned IrqWriteLength = 7;

  logic access;

  assign access = psel && penable;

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
    retry_table_write || llr_table_write |-> $past(idle && access && pwrite && pready && !pslverr));

  a_config_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !idle |=> $stable(cfg));

  // interrupt
  a_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_events != '0) |=> (irq_status & $past(
      irq_events
  )) == $past(
      irq_events
  ));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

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

  // write counters
  logic counting;
  logic [ApbDataWidth-1:0] sent_count_expected;
  logic [ApbDataWidth-1:0] length_count_expected;

  always_ff @(posedge clk) begin
    counting <= rst_n;
    sent_count_expected <= write_sent_clear ? ApbDataWidth'(write_sent) :
        write_sent_count + ApbDataWidth'(write_sent);
    length_count_expected <= write_length_clear ? ApbDataWidth'(write_length_error) :
        write_length_count + ApbDataWidth'(write_length_error);
  end

  a_write_sent_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    counting |-> write_sent_count == sent_count_expected);

  a_write_length_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    counting |-> write_length_count == length_count_expected);

endmodule
