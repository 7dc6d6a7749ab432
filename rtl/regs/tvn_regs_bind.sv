bind tvn_regs tvn_regs_checker u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .irq(irq),
    .idle(config_bus.idle),
    .cfg(config_bus.cfg),
    .retry_table_write(retry_table.write),
    .llr_table_write(llr_table.write),
    .irq_events(irq_events),
    .irq_status(irq_status),
    .irq_enable(irq_enable)
);
