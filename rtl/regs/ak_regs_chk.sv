// Assertions on the APB slave and the error log.
module ak_regs_chk
  import ak_pkg::*;
#(
    parameter logic [7:0]          QUARANTINE_MAX = 8'd32,
    parameter logic [EntryWidth:0] RESERVE_MAX    = 9'd16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic                    pready,
    input logic                    pslverr,
    input logic [ApbDataWidth-1:0] prdata,
    input logic [             5:0] log_count,
    input logic [             3:0] irq_status_q,
    input logic [             3:0] irq_enable_q,
    input logic                    irq,

    // ERROR REPORTS AND EVENTS
    input logic                              report_take,
    input elog_class_e                       report_class,
    input logic        [NumEvents-1:0]       events,
    input logic        [NumEvents-1:0]       extra_events,
    input logic                              event_clear,
    input logic        [NumEvents-1:0][31:0] event_count,

    input logic [7:0]          quarantine,
    input logic [EntryWidth:0] reserve,
    input logic [NumHosts-1:0][EntryWidth:0] quota_max
);

  localparam int unsigned IrqSnoopTimeout = 2;

  // APB PROTOCOL
  property p_access_follows_setup;
    @(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable);
  endproperty
  assume_access_follows_setup :
  assume property (p_access_follows_setup);

  property p_address_stable;
    @(posedge clk) disable iff (!rst_n) (psel && !penable) |=> $stable(
        paddr
    ) && $stable(
        pwrite
    );
  endproperty
  assume_address_stable :
  assume property (p_address_stable);

  property p_error_only_in_access;
    @(posedge clk) disable iff (!rst_n) pslverr |-> (psel && penable);
  endproperty
  assert_error_only_in_access :
  assert property (p_error_only_in_access);

  // Every transfer has exactly one wait state.
  property p_one_wait_state;
    @(posedge clk) disable iff (!rst_n) (psel && !penable) |=> !pready ##1 pready;
  endproperty
  assert_one_wait_state :
  assert property (p_one_wait_state);

  property p_ready_only_in_access;
    @(posedge clk) disable iff (!rst_n) pready |-> (psel && penable);
  endproperty
  assert_ready_only_in_access :
  assert property (p_ready_only_in_access);

  property p_write_returns_zero;
    @(posedge clk) disable iff (!rst_n) (psel && penable && pwrite) |-> (prdata == '0);
  endproperty
  assert_write_returns_zero :
  assert property (p_write_returns_zero);

  // ERROR LOG AND INTERRUPT
  property p_log_bounded;
    @(posedge clk) disable iff (!rst_n) log_count <= 6'd32;
  endproperty
  assert_log_bounded :
  assert property (p_log_bounded);

  // A timeout sets its interrupt bit even when the log is full.
  property p_timeout_interrupt;
    @(posedge clk) disable iff (!rst_n)
        report_take && (report_class == ElogSnoopTimeout) |=> irq_status_q[IrqSnoopTimeout];
  endproperty
  assert_timeout_interrupt :
  assert property (p_timeout_interrupt);

  property p_timeout_bit_source;
    @(posedge clk) disable iff (!rst_n) !$past(
        irq_status_q[IrqSnoopTimeout]
    ) && irq_status_q[IrqSnoopTimeout] |-> $past(
        report_take && (report_class == ElogSnoopTimeout)
    );
  endproperty
  assert_timeout_bit_source :
  assert property (p_timeout_bit_source);

  for (genvar event_index = 0; event_index < NumEvents; event_index++) begin : g_event
    property p_event_counts;
      @(posedge clk) disable iff (!rst_n) !event_clear |=> event_count[event_index] == $past(
          event_count[event_index] + 32'(events[event_index]) + 32'(extra_events[event_index])
      );
    endproperty
    assert_event_counts :
    assert property (p_event_counts);

    // The clear comes first, then the events counted in its cycle
    property p_clear_keeps_events;
      @(posedge clk) disable iff (!rst_n) event_clear |=> event_count[event_index] == $past(
          32'(events[event_index]) + 32'(extra_events[event_index])
      );
    endproperty

    assert_clear_keeps_events :
    assert property (p_clear_keeps_events);
  end

  // CONFIGURATION
  property p_quarantine_in_range;
    @(posedge clk) disable iff (!rst_n) quarantine <= QUARANTINE_MAX;
  endproperty

  assert_quarantine_in_range :
  assert property (p_quarantine_in_range);

  property p_reserve_in_range;
    @(posedge clk) disable iff (!rst_n) reserve != '0 && reserve <= RESERVE_MAX;
  endproperty

  assert_reserve_in_range :
  assert property (p_reserve_in_range);

  for (genvar lane = 0; lane < NumHosts; lane++) begin : g_quota
    assert_quota_max_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) quota_max[lane] != '0);
  end

  property p_irq_matches;
    @(posedge clk) disable iff (!rst_n) irq == (|(irq_status_q & irq_enable_q));
  endproperty
  assert_irq_matches :
  assert property (p_irq_matches);

endmodule
