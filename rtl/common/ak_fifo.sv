// Synchronous valid/ready FIFO with a show-ahead output.
module ak_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit OUTPUT_REG = 1'b0,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    output logic              push_ready,
    input  logic [ WIDTH-1:0] push_data,
    output logic              pop_valid,
    input  logic              pop_ready,
    output logic [ WIDTH-1:0] pop_data,
    output logic [CountW-1:0] count,
    output logic              full,
    output logic              empty
);

  // Large FIFOs keep their body in a RAM and show the head from a small
  // prefetch ring. Three ring entries cover the RAM read latency at one pop
  // a cycle while reads are issued from registered state only.
  localparam int PrefetchDepth = 3;
  localparam bit UseRam = (DEPTH * WIDTH > ak_ram_pkg::FlopMaxBits) && (DEPTH > PrefetchDepth);
  localparam int RingDepth = UseRam ? PrefetchDepth : DEPTH;
  localparam int RingPtrW = RingDepth > 1 ? $clog2(RingDepth) : 1;
  localparam int RingCountW = $clog2(RingDepth + 1);

  logic                  push_fire;
  logic                  pop_fire;
  logic                  ring_push;
  logic [     WIDTH-1:0] ring_push_data;
  logic [     WIDTH-1:0] ring_mem       [RingDepth];
  logic [  RingPtrW-1:0] ring_write_q;
  logic [  RingPtrW-1:0] ring_read_q;
  logic [  RingPtrW-1:0] ring_read_next;
  logic [RingCountW-1:0] ring_count_q;
  logic [  RingPtrW-1:0] head_pointer;
  logic [     WIDTH-1:0] head_word;

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_shape
    $error("ak_fifo: DEPTH and WIDTH must be at least 1");
  end

  function automatic logic [RingPtrW-1:0] ring_next(logic [RingPtrW-1:0] pointer);
    return (pointer == RingPtrW'(RingDepth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;
  assign full       = count == CountW'(DEPTH);
  assign empty      = count == '0;
  assign push_ready = !full;

  // OUTPUT RING
  // The ring is reset, although it holds data, because clients read fields of
  // the head while the FIFO is empty and register them as control.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < RingDepth; entry++) begin
        ring_mem[entry] <= '0;
      end
    end else if (ring_push) begin
      ring_mem[ring_write_q] <= ring_push_data;
    end
  end

  assign ring_read_next = pop_fire ? ring_next(ring_read_q) : ring_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_write_q <= '0;
      ring_read_q  <= '0;
      ring_count_q <= '0;
    end else begin
      if (ring_push) begin
        ring_write_q <= ring_next(ring_write_q);
      end
      ring_read_q  <= ring_read_next;
      ring_count_q <= ring_count_q + RingCountW'(ring_push) - RingCountW'(pop_fire);
    end
  end

  assign pop_valid = ring_count_q != '0;

  // HEAD SELECT
  // A ring that is not a power of two is read through an AND-OR select, so a
  // pointer past the end reads zero in simulation and in the netlist alike.
  if (RingDepth == (1 << RingPtrW)) begin : g_index_select
    assign head_word = ring_mem[head_pointer];
  end else begin : g_and_or_select
    always_comb begin
      head_word = '0;
      for (int entry = 0; entry < RingDepth; entry++) begin
        head_word = head_word | (ring_mem[entry] & {WIDTH{head_pointer == RingPtrW'(entry)}});
      end
    end
  end

  // HEAD OUTPUT
  if (OUTPUT_REG) begin : g_head_reg
    logic [WIDTH-1:0] head_q;

    // Load the word that will be at the head next cycle, taking it from the
    // ring input when it is written this cycle.
    assign head_pointer = ring_read_next;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q <= '0;
      end else if (ring_push && (ring_write_q == ring_read_next)) begin
        head_q <= ring_push_data;
      end else begin
        head_q <= head_word;
      end
    end

    assign pop_data = head_q;
  end else begin : g_head_mux
    assign head_pointer = ring_read_q;
    assign pop_data     = head_word;
  end

  if (!UseRam) begin : g_flops

    assign ring_push      = push_fire;
    assign ring_push_data = push_data;
    assign count          = ring_count_q;

  end else begin : g_ram

    // RAM BODY
    localparam int RamAddrW = $clog2(DEPTH);

    logic [RamAddrW-1:0] ram_write_q;
    logic [RamAddrW-1:0] ram_read_q;
    logic [  CountW-1:0] ram_count_q;
    logic [  CountW-1:0] total_q;
    logic                read_pending_q;
    logic                bypass;
    logic                ram_write;
    logic                ram_read;
    logic [RingCountW:0] ring_claimed;
    logic [   WIDTH-1:0] ram_rdata;

    function automatic logic [RamAddrW-1:0] ram_next(logic [RamAddrW-1:0] pointer);
      return (pointer == RamAddrW'(DEPTH - 1)) ? '0 : pointer + 1'b1;
    endfunction

    // A push skips the RAM while nothing older is in it or on its way out.
    assign bypass = (ram_count_q == '0) && !read_pending_q &&
        (ring_count_q != RingCountW'(RingDepth));
    assign ram_write = push_fire && !bypass;

    assign ring_claimed = {1'b0, ring_count_q} + (RingCountW + 1)'(read_pending_q);
    assign ram_read = (ram_count_q != '0) && (ring_claimed < (RingCountW + 1)'(RingDepth));

    assign ring_push = (push_fire && bypass) || read_pending_q;
    assign ring_push_data = read_pending_q ? ram_rdata : push_data;

    ak_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (ram_write),
        .waddr(ram_write_q),
        .wdata(push_data),
        .re   (ram_read),
        .raddr(ram_read_q),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_write_q    <= '0;
        ram_read_q     <= '0;
        ram_count_q    <= '0;
        total_q        <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (ram_write) begin
          ram_write_q <= ram_next(ram_write_q);
        end
        if (ram_read) begin
          ram_read_q <= ram_next(ram_read_q);
        end
        ram_count_q    <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
        total_q        <= total_q + CountW'(push_fire) - CountW'(pop_fire);
        read_pending_q <= ram_read;
      end
    end

    assign count = total_q;

  end

endmodule
