// Cover points of the test plan in the error log.
module ak_elog_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       logged,
    input logic [4:0] class_id
);

  covergroup error_log @(posedge clk);
    class_id: coverpoint class_id iff (rst_n && logged) {
      bins class_id[] = {[0 : 18]};
    }
  endgroup

  error_log log_points = new;

endmodule
