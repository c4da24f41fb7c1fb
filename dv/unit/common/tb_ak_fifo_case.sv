// One ak_fifo configuration checked against a queue model.
module tb_ak_fifo_case #(
    parameter int DEPTH = 5,
    parameter int WIDTH = 8,
    parameter bit OUTPUT_REG = 1'b0,
    parameter int RANDOM_CYCLES = 4000,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int CountW = $clog2(DEPTH + 1);

  // A word pushed into an empty FIFO is shown the next cycle. In the RAM
  // build a word that waited in the RAM may take up to three cycles.
  localparam int MaxShowDelay = 3;

  logic              rst_n;
  logic              push_valid;
  logic              push_ready;
  logic [ WIDTH-1:0] push_data;
  logic              pop_valid;
  logic              pop_ready;
  logic [ WIDTH-1:0] pop_data;
  logic [CountW-1:0] count;
  logic              full;
  logic              empty;

  logic [ WIDTH-1:0] model         [$];
  int                push_percent;
  int                pop_percent;
  int                hidden_cycles;
  int                pops;
  bit                release_due;

  ak_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .OUTPUT_REG(OUTPUT_REG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count),
      .full      (full),
      .empty     (empty)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    bits = '0;
    for (int base = 0; base < WIDTH; base += 32) begin
      bits = (bits << 32) | (WIDTH + 32)'($urandom());
    end
    return bits[WIDTH-1:0];
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("%m: FAIL at %0t: %s", $time, message);
    end
  endtask

  // CHECK AND STEP
  // Outputs are compared at the falling edge, then the inputs for the next
  // rising edge are set and the model takes the handshakes that will fire.
  task automatic step(input bit want_push, input bit want_pop, input bit head_due = 1'b0);
    @(negedge clk);

    if (head_due && !pop_valid) begin
      fail("head word not shown one cycle after its push");
    end

    if (count != CountW'(model.size())) begin
      fail($sformatf("count %0d, model holds %0d", count, model.size()));
    end
    if (full != (model.size() == DEPTH)) begin
      fail($sformatf("full %0b with %0d words", full, model.size()));
    end
    if (empty != (model.size() == 0)) begin
      fail($sformatf("empty %0b with %0d words", empty, model.size()));
    end
    if (push_ready != (model.size() < DEPTH)) begin
      fail($sformatf("push_ready %0b with %0d words", push_ready, model.size()));
    end
    if (pop_valid && model.size() == 0) begin
      fail("pop_valid with nothing pushed");
    end
    if (pop_valid && model.size() != 0 && pop_data !== model[0]) begin
      fail($sformatf("pop_data %h, expected %h", pop_data, model[0]));
    end
    if (!pop_valid && model.size() != 0) begin
      hidden_cycles++;
      if (hidden_cycles > MaxShowDelay) begin
        fail("head word not shown");
      end
    end else begin
      hidden_cycles = 0;
    end

    if (release_due) begin
      rst_n       = 1'b1;
      release_due = 1'b0;
    end
    push_valid = want_push;
    push_data  = random_word();
    pop_ready  = want_pop;
    #1;
    if (pop_valid && pop_ready) begin
      void'(model.pop_front());
      pops++;
    end
    if (push_valid && push_ready) begin
      model.push_back(push_data);
    end
  endtask

  // The reset is released by the next step, which also drives the first
  // cycle after it.
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n      = 1'b0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    repeat (cycles - 1) @(negedge clk);
    model.delete();
    hidden_cycles = 0;
    release_due   = 1'b1;
  endtask

  task automatic random_phase(int cycles, int push_chance, int pop_chance);
    repeat (cycles) begin
      step(($urandom_range(99) < push_chance), ($urandom_range(99) < pop_chance));
    end
  endtask

  initial begin
    int start_pops;
    void'($urandom(SEED));
    done          = 1'b0;
    errors        = 0;
    hidden_cycles = 0;
    pops          = 0;
    release_due   = 1'b0;
    rst_n         = 1'b0;
    push_valid    = 1'b0;
    pop_ready     = 1'b0;
    push_data     = '0;
    apply_reset(3);

    // FIRST WORD
    // A push in the first cycle after reset is shown on the next cycle.
    step(1'b1, 1'b0);
    step(1'b0, 1'b1, 1'b1);
    step(1'b0, 1'b0);

    // RANDOM TRAFFIC
    random_phase(RANDOM_CYCLES / 4, 80, 30);
    random_phase(RANDOM_CYCLES / 4, 30, 80);
    random_phase(RANDOM_CYCLES / 4, 50, 50);
    random_phase(RANDOM_CYCLES / 4, 95, 95);

    // FILL, THEN DRAIN AT FULL RATE
    while (model.size() < DEPTH) begin
      step(1'b1, 1'b0);
    end
    repeat (4) step(1'b1, 1'b0);
    start_pops = pops;
    repeat (DEPTH) step(1'b0, 1'b1);
    if (pops - start_pops != DEPTH) begin
      fail($sformatf("drained %0d of %0d words in %0d cycles", pops - start_pops, DEPTH, DEPTH));
    end
    step(1'b0, 1'b0);

    // STREAMING RATE
    // push_ready does not look at pop_ready, so a one-entry FIFO streams at
    // half rate and every deeper one at full rate.
    start_pops = pops;
    repeat (200) step(1'b1, 1'b1);
    if (pops - start_pops < (DEPTH == 1 ? 100 : 199)) begin
      fail($sformatf("streamed %0d words in 200 cycles", pops - start_pops));
    end

    // RESET UNDER TRAFFIC
    random_phase(DEPTH + 7, 70, 40);
    apply_reset(2);
    step(1'b1, 1'b1);
    step(1'b0, 1'b0, 1'b1);
    random_phase(RANDOM_CYCLES / 4, 60, 60);

    // DRAIN
    while (model.size() != 0) begin
      step(1'b0, 1'b1);
    end
    step(1'b0, 1'b0);

    $display("%m: DEPTH=%0d WIDTH=%0d OUTPUT_REG=%0b pops=%0d errors=%0d", DEPTH, WIDTH,
             OUTPUT_REG, pops, errors);
    done = 1'b1;
  end

endmodule
