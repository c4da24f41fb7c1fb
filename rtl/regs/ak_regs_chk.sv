// Assertions on the APB slave and the error log.
module ak_regs_chk
  import ak_pkg::*;
(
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
    input logic                    irq
);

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

  property p_no_wait_state;
    @(posedge clk) disable iff (!rst_n) (psel && penable) |-> pready;
  endproperty
  assert_no_wait_state :
  assert property (p_no_wait_state);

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

  property p_irq_matches;
    @(posedge clk) disable iff (!rst_n) irq == (|(irq_status_q & irq_enable_q));
  endproperty
  assert_irq_matches :
  assert property (p_irq_matches);

endmodule
