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

    input logic [6:0] irq_events,
    input logic [6:0] irq_status,
    input logic [6:0] irq_enable
);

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

endmodule
