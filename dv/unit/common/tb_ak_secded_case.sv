// One SECDED width checked against a Hamming reference built from bit positions.
module tb_ak_secded_case #(
    parameter int DATA_W = 25,
    parameter int WORDS = 64,
    parameter bit ALL_PAIRS = 1'b1,
    parameter int SEED = 1
) (
    output logic done,
    output int   errors,
    output int   checks
);

  // REFERENCE CODE
  // Codeword bit 0 is the overall parity and bits 1 to CodeLength follow
  // the Hamming positions, with parity bits at the powers of two.
  function automatic int reference_parity_width();
    int width;
    width = 0;
    while ((2 ** width) < DATA_W + width + 1) begin
      width++;
    end
    return width;
  endfunction

  localparam int ParityW = reference_parity_width();
  localparam int CheckW = ParityW + 1;
  localparam int CodeLength = DATA_W + ParityW;

  typedef logic [CodeLength:0] codeword_t;

  logic [DATA_W-1:0] enc_data;
  logic [CheckW-1:0] enc_check;
  logic [DATA_W-1:0] dec_data;
  logic [CheckW-1:0] dec_check;
  logic [DATA_W-1:0] dec_data_out;
  logic              dec_single;
  logic              dec_double;
  logic [CheckW-1:0] dec_syndrome;

  ak_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  ak_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data        (dec_data),
      .check       (dec_check),
      .data_out    (dec_data_out),
      .single_error(dec_single),
      .double_error(dec_double),
      .syndrome    (dec_syndrome)
  );

  function automatic bit is_power_of_two(int value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic codeword_t reference_encode(logic [DATA_W-1:0] data);
    codeword_t word;
    int        next_data;
    int        position_xor;
    word      = '0;
    next_data = 0;
    for (int position = 1; position <= CodeLength; position++) begin
      if (!is_power_of_two(position)) begin
        word[position] = data[next_data];
        next_data++;
      end
    end
    position_xor = 0;
    for (int position = 1; position <= CodeLength; position++) begin
      if (word[position]) begin
        position_xor ^= position;
      end
    end
    for (int parity = 0; parity < ParityW; parity++) begin
      word[2**parity] = position_xor[parity];
    end
    word[0] = ^word;
    return word;
  endfunction

  function automatic logic [DATA_W-1:0] word_data(codeword_t word);
    logic [DATA_W-1:0] data;
    int                next_data;
    next_data = 0;
    for (int position = 1; position <= CodeLength; position++) begin
      if (!is_power_of_two(position)) begin
        data[next_data] = word[position];
        next_data++;
      end
    end
    return data;
  endfunction

  function automatic logic [CheckW-1:0] word_check(codeword_t word);
    logic [CheckW-1:0] check;
    for (int parity = 0; parity < ParityW; parity++) begin
      check[parity] = word[2**parity];
    end
    check[ParityW] = word[0];
    return check;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W+31:0] bits;
    bits = '0;
    for (int base = 0; base < DATA_W; base += 32) begin
      bits = (bits << 32) | (DATA_W + 32)'($urandom());
    end
    return bits[DATA_W-1:0];
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("%m: FAIL: %s", message);
    end
  endtask

  // CHECKS
  task automatic check_encoder(logic [DATA_W-1:0] data);
    codeword_t expected;
    expected = reference_encode(data);
    enc_data = data;
    #1;
    checks++;
    if (enc_check !== word_check(expected)) begin
      fail($sformatf("data %h encodes to %h, expected %h", data, enc_check, word_check(expected)));
    end
  endtask

  // Each flip names a codeword bit to invert, or -1 for none
  task automatic check_decoder(logic [DATA_W-1:0] data, int first_flip, int second_flip,
                               int third_flip = -1);
    codeword_t              word;
    int                     flips;
    logic      [CheckW-1:0] expected_syndrome;
    word = reference_encode(data);
    flips = 0;
    expected_syndrome = '0;
    if (first_flip >= 0) begin
      word[first_flip] = ~word[first_flip];
      expected_syndrome[ParityW-1:0] ^= ParityW'(first_flip);
      flips++;
    end
    if (second_flip >= 0) begin
      word[second_flip] = ~word[second_flip];
      expected_syndrome[ParityW-1:0] ^= ParityW'(second_flip);
      flips++;
    end
    if (third_flip >= 0) begin
      word[third_flip] = ~word[third_flip];
      expected_syndrome[ParityW-1:0] ^= ParityW'(third_flip);
      flips++;
    end
    expected_syndrome[ParityW] = flips % 2 == 1;
    dec_data = word_data(word);
    dec_check = word_check(word);
    #1;
    checks++;
    if (dec_syndrome !== expected_syndrome) begin
      fail($sformatf(
           "flips %0d,%0d: syndrome %h, expected %h",
           first_flip,
           second_flip,
           dec_syndrome,
           expected_syndrome
           ));
    end
    case (flips)
      0: begin
        if (dec_single || dec_double || dec_data_out !== data) begin
          fail($sformatf(
               "clean word %h: single %0b double %0b out %h",
               data,
               dec_single,
               dec_double,
               dec_data_out
               ));
        end
      end
      1: begin
        if (!dec_single || dec_double || dec_data_out !== data) begin
          fail($sformatf(
               "flip %0d on %h: single %0b double %0b out %h",
               first_flip,
               data,
               dec_single,
               dec_double,
               dec_data_out
               ));
        end
      end
      // Three flips look like one unless the syndrome points past the code
      3: begin
        if (int'(expected_syndrome[ParityW-1:0]) > CodeLength) begin
          if (dec_single || !dec_double || dec_data_out !== word_data(word)) begin
            fail($sformatf(
                 "flips %0d,%0d,%0d on %h: single %0b double %0b",
                 first_flip,
                 second_flip,
                 third_flip,
                 data,
                 dec_single,
                 dec_double
                 ));
          end
        end else if (!dec_single || dec_double) begin
          fail($sformatf(
               "flips %0d,%0d,%0d on %h: single %0b double %0b",
               first_flip,
               second_flip,
               third_flip,
               data,
               dec_single,
               dec_double
               ));
        end
      end
      default: begin
        if (dec_single || !dec_double || dec_data_out !== word_data(word)) begin
          fail($sformatf(
               "flips %0d,%0d on %h: single %0b double %0b out %h",
               first_flip,
               second_flip,
               data,
               dec_single,
               dec_double,
               dec_data_out
               ));
        end
      end
    endcase
  endtask

  task automatic check_word(logic [DATA_W-1:0] data);
    check_encoder(data);
    check_decoder(data, -1, -1);
    for (int first = 0; first <= CodeLength; first++) begin
      check_decoder(data, first, -1);
    end
    if (ALL_PAIRS) begin
      for (int first = 0; first <= CodeLength; first++) begin
        for (int second = first + 1; second <= CodeLength; second++) begin
          check_decoder(data, first, second);
        end
      end
    end else begin
      repeat (8) begin
        int first;
        int second;
        first  = $urandom_range(CodeLength);
        second = (first + 1 + $urandom_range(CodeLength - 1)) % (CodeLength + 1);
        check_decoder(data, first, second);
      end
    end
    repeat (8) begin
      int first;
      int second;
      int third;
      first  = $urandom_range(CodeLength);
      second = (first + 1 + $urandom_range(CodeLength - 1)) % (CodeLength + 1);
      third  = $urandom_range(CodeLength);
      while (third == first || third == second) begin
        third = $urandom_range(CodeLength);
      end
      check_decoder(data, first, second, third);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    done   = 1'b0;
    errors = 0;
    checks = 0;
    if ($bits(enc_check) != CheckW) begin
      fail($sformatf("check width %0d, expected %0d", $bits(enc_check), CheckW));
    end
    check_word('0);
    check_word('1);
    for (int index = 0; index < DATA_W; index++) begin
      check_word(DATA_W'(1) << index);
    end
    repeat (WORDS) check_word(random_data());
    $display("%m: DATA_W=%0d checks=%0d errors=%0d", DATA_W, checks, errors);
    done = 1'b1;
  end

endmodule
