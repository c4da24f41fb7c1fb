// Assertions bound into ak_ram_sp.
module ak_ram_sp_chk #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 32,
    localparam int AddrW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             en,
    input logic             we,
    input logic [AddrW-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    input logic [WIDTH-1:0] rdata
);

  // SHADOW COPY
  // Words written with known data since the last reset are compared on read.
  logic [WIDTH-1:0] shadow         [DEPTH];
  logic [DEPTH-1:0] written_q;
  logic [WIDTH-1:0] expected_q;
  logic             read_checked_q;

  always_ff @(posedge clk) begin
    if (en && we && int'(addr) < DEPTH) begin
      shadow[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q      <= '0;
      read_checked_q <= 1'b0;
    end else begin
      if (en && we && int'(addr) < DEPTH) begin
        written_q[addr] <= !$isunknown(wdata);
      end
      read_checked_q <= en && !we && int'(addr) < DEPTH && written_q[addr];
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we && int'(addr) < DEPTH) begin
      expected_q <= shadow[addr];
    end
  end

  // CONTROL
  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en))
  else $error("ak_ram_sp: en unknown");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}))
  else $error("ak_ram_sp: we or addr unknown while enabled");

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> int'(addr) < DEPTH)
  else $error("ak_ram_sp: address past DEPTH");

  // DATA
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_checked_q |-> rdata == expected_q)
  else $error("ak_ram_sp: read data differs from the last write");

endmodule
