interface tvn_event_if;
  import tvn_pkg::*;

  events_t events;

  modport source(output events);
  modport regs(input events);
endinterface
