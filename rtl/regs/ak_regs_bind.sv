// Binds the register checker.
bind ak_regs ak_regs_chk #(
    .QUARANTINE_MAX(QuarantineMax),
    .RESERVE_MAX   (ReserveCeiling)
) u_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pready      (pready),
    .pslverr     (pslverr),
    .prdata      (prdata),
    .log_count   (6'(log_count)),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .irq         (irq),
    .report_take (report_take),
    .report_class(taken_entry.class_id),
    .events      (events),
    .extra_events(extra_events_q),
    .event_clear (event_clear_q),
    .event_count (event_count_q),
    .quarantine  (quarantine_q),
    .reserve     (reserve_q),
    .quota_max   (quota_max_q)
);
