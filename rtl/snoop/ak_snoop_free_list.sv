// Free list of numbers loaded in reset, with one take and one return a cycle.
module ak_snoop_free_list #(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WIDTH        = 6,
    parameter  int unsigned FIRST        = 0,
    localparam int unsigned PointerWidth = $clog2(DEPTH),
    localparam int unsigned CountWidth   = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    output logic             offer_valid,
    output logic [WIDTH-1:0] offer,
    input  logic             take,

    input logic             give_valid,
    input logic [WIDTH-1:0] give,

    output logic [CountWidth-1:0] count
);

  logic [       DEPTH-1:0][WIDTH-1:0] number_q;
  logic [PointerWidth-1:0]            read_q;
  logic [PointerWidth-1:0]            write_q;
  logic [  CountWidth-1:0]            count_q;
  logic [  CountWidth-1:0]            count_kept;
  logic [  CountWidth-1:0]            count_taken;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("ak_snoop_free_list: DEPTH must be a power of two");
  end

  // NUMBERS
  // The list starts full, so its contents are reset like control state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int position = 0; position < DEPTH; position++) begin
        number_q[position] <= WIDTH'(FIRST + position);
      end
    end else if (give_valid) begin
      number_q[write_q] <= give;
    end
  end

  // POINTERS
  // The take comes late from the acceptance, so both counts are formed
  // ahead and it only selects between them.
  assign count_kept  = count_q + CountWidth'(give_valid);
  assign count_taken = count_kept - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= CountWidth'(DEPTH);
    end else begin
      if (take) begin
        read_q <= read_q + 1'b1;
      end
      if (give_valid) begin
        write_q <= write_q + 1'b1;
      end
      count_q <= take ? count_taken : count_kept;
    end
  end

  assign offer_valid = count_q != '0;
  assign offer       = number_q[read_q];
  assign count       = count_q;

endmodule
