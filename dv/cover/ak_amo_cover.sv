// Cover points of the test plan in the atomic unit.
module ak_amo_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       exec_valid,
    input logic [3:0] exec_op,
    input logic [1:0] exec_size,
    input logic       exec_wrote
);

  localparam logic [3:0] AmoCas = 4'd9;

  covergroup cas_result @(posedge clk);
    size: coverpoint exec_size iff (rst_n && exec_valid && exec_op == AmoCas) {
      bins bits32 = {0};
      bins bits64 = {1};
      bins bits128 = {2};
    }
    wrote: coverpoint exec_wrote iff (rst_n && exec_valid && exec_op == AmoCas);
    size_x_wrote: cross size, wrote;
  endgroup

  cas_result cas_points = new;

endmodule
