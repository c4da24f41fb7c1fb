// Testbench for ak_fifo in its flop and RAM builds.
module tb_ak_fifo;

  localparam int Cases = 6;

  logic             clk;
  logic [Cases-1:0] done;
  int               errors[Cases];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_ak_fifo_case #(
      .DEPTH     (1),
      .WIDTH     (8),
      .OUTPUT_REG(1'b0),
      .SEED      (11)
  ) u_depth1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ak_fifo_case #(
      .DEPTH     (5),
      .WIDTH     (12),
      .OUTPUT_REG(1'b0),
      .SEED      (12)
  ) u_depth5 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ak_fifo_case #(
      .DEPTH     (5),
      .WIDTH     (12),
      .OUTPUT_REG(1'b1),
      .SEED      (13)
  ) u_depth5_reg (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ak_fifo_case #(
      .DEPTH     (2),
      .WIDTH     (33),
      .OUTPUT_REG(1'b1),
      .SEED      (14)
  ) u_depth2_reg (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // 20 x 300 bits is over the flop limit, so these two use the RAM build.
  tb_ak_fifo_case #(
      .DEPTH     (20),
      .WIDTH     (300),
      .OUTPUT_REG(1'b0),
      .SEED      (15)
  ) u_ram (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ak_fifo_case #(
      .DEPTH     (20),
      .WIDTH     (300),
      .OUTPUT_REG(1'b1),
      .SEED      (16)
  ) u_ram_reg (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) begin
      total += errors[index];
    end
    if (total != 0) begin
      $error("tb_ak_fifo: FAIL with %0d errors", total);
    end else begin
      $display("tb_ak_fifo: PASS");
    end
    $finish;
  end

  initial begin
    repeat (200_000) @(posedge clk);
    $error("tb_ak_fifo: FAIL, timed out");
    $finish;
  end

endmodule
