// Assertions bound into ak_ram_1r1w.
module ak_ram_1r1w_chk #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 32,
    localparam int AddrW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             we,
    input logic [AddrW-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic             re,
    input logic [AddrW-1:0] raddr,
    input logic [WIDTH-1:0] rdata
);

  // SHADOW COPY
  // Reading and writing one address in the same cycle returns the old word.
  // The shadow copy is read before its own update, so a_read_data holds the
  // wrapper and the macro models to that behaviour.
  logic [WIDTH-1:0] shadow         [DEPTH];
  logic [DEPTH-1:0] written_q;
  logic [WIDTH-1:0] expected_q;
  logic             read_checked_q;

  always_ff @(posedge clk) begin
    if (we && int'(waddr) < DEPTH) begin
      shadow[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q      <= '0;
      read_checked_q <= 1'b0;
    end else begin
      if (we && int'(waddr) < DEPTH) begin
        written_q[waddr] <= !$isunknown(wdata);
      end
      read_checked_q <= re && int'(raddr) < DEPTH && written_q[raddr];
    end
  end

  always_ff @(posedge clk) begin
    if (re && int'(raddr) < DEPTH) begin
      expected_q <= shadow[raddr];
    end
  end

  // CONTROL
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({we, re}))
  else $error("ak_ram_1r1w: we or re unknown");

  a_waddr_known :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> !$isunknown(waddr))
  else $error("ak_ram_1r1w: waddr unknown while writing");

  a_raddr_known :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> !$isunknown(raddr))
  else $error("ak_ram_1r1w: raddr unknown while reading");

  a_waddr_range :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> int'(waddr) < DEPTH)
  else $error("ak_ram_1r1w: write address past DEPTH");

  a_raddr_range :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> int'(raddr) < DEPTH)
  else $error("ak_ram_1r1w: read address past DEPTH");

  // DATA
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_checked_q |-> rdata == expected_q)
  else $error("ak_ram_1r1w: read data differs from the last write");

  c_same_address :
  cover property (@(posedge clk) disable iff (!rst_n) we && re && waddr == raddr);

endmodule
