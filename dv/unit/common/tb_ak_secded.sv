// Testbench for the SECDED encoder and decoder at the widths the design uses.
module tb_ak_secded;

  logic [1:0] done;
  int         errors[2];
  int         checks[2];

  tb_ak_secded_case #(
      .DATA_W   (25),
      .WORDS    (40),
      .ALL_PAIRS(1'b1),
      .SEED     (21)
  ) u_width25 (
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_ak_secded_case #(
      .DATA_W   (64),
      .WORDS    (300),
      .ALL_PAIRS(1'b0),
      .SEED     (22)
  ) u_width64 (
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  initial begin
    wait (&done);
    if (errors[0] + errors[1] != 0 || checks[0] == 0 || checks[1] == 0) begin
      $error("tb_ak_secded: FAIL with %0d errors", errors[0] + errors[1]);
    end else begin
      $display("tb_ak_secded: PASS");
    end
    $finish;
  end

endmodule
