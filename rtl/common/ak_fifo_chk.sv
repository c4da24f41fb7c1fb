// Assertions bound into ak_fifo.
module ak_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int RING_DEPTH = 4,
    parameter bit USE_RAM = 1'b0,
    parameter int WIDTH = 8,
    localparam int CountW = $clog2(DEPTH + 1),
    localparam int RingCountW = $clog2(RING_DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [     WIDTH-1:0] pop_data,
    input logic [    CountW-1:0] count,
    input logic                  full,
    input logic                  empty,
    input logic                  ring_push,
    input logic [RingCountW-1:0] ring_count
);

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // HANDSHAKE
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop_ready}))
  else $error("ak_fifo: push_valid or pop_ready unknown");

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> !full)
  else $error("ak_fifo: push accepted while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> !empty)
  else $error("ak_fifo: pop offered while empty");

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == !full)
  else $error("ak_fifo: push_ready does not follow full");

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("ak_fifo: head changed before it was popped");

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(DEPTH))
  else $error("ak_fifo: count above DEPTH");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == CountW'(DEPTH)))
  else $error("ak_fifo: full does not match count");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("ak_fifo: empty does not match count");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count + CountW'(push_fire) - CountW'(pop_fire)
  ))
  else $error("ak_fifo: count lost a push or a pop");

  a_ring_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_push |-> ring_count < RingCountW'(RING_DEPTH))
  else $error("ak_fifo: output ring overflow");

  if (!USE_RAM) begin : g_flops
    a_valid_when_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) pop_valid == !empty)
    else $error("ak_fifo: pop_valid does not follow empty");
  end else begin : g_ram
    c_ram_path :
    cover property (@(posedge clk) disable iff (!rst_n) pop_fire && count > CountW'(RING_DEPTH));
  end

endmodule
