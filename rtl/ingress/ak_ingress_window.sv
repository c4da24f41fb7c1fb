// Window hit check and host-to-device translation over two stages.
module ak_ingress_window
  import ak_pkg::*;
#(
    parameter int unsigned NUM_WINDOWS = 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  window_t [     NUM_WINDOWS-1:0] windows,     // lowest index wins on overlap
    input  logic                           load,
    input  logic    [HostGranuleWidth-1:0] granule,
    output logic                           hit,
    output logic    [     NUM_WINDOWS-1:0] select,      // the window that decides, one-hot
    output logic    [ DpaGranuleWidth-1:0] dpa_granule
);

  localparam int unsigned DiffWidth = HostGranuleWidth + 1;

  logic [NUM_WINDOWS-1:0][      DiffWidth-1:0] offset_q;  // top bit is the borrow
  logic [NUM_WINDOWS-1:0][DpaGranuleWidth-1:0] dpa_q;
  logic [NUM_WINDOWS-1:0]                      window_hit;
  logic [NUM_WINDOWS-1:0][DpaGranuleWidth-1:0] window_dpa;

  // STAGE 1: OFFSET AND DPA FOR EACH WINDOW
  // The DPA needs only the low offset bits, so it is summed here with the
  // offset. This keeps the adder off the hit select in stage 2.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_q <= '0;
      dpa_q    <= '0;
    end else if (load) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        offset_q[w] <= {1'b0, granule} - {1'b0, windows[w].host_base};
        dpa_q[w] <= granule[DpaGranuleWidth-1:0] - windows[w].host_base[DpaGranuleWidth-1:0] +
            windows[w].dpa_base;
      end
    end
  end

  // STAGE 2: RANGE CHECK AND DPA
  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      window_hit[w] = windows[w].valid
          && !offset_q[w][DiffWidth-1]
          && (offset_q[w][HostGranuleWidth-1:DpaGranuleWidth] == '0)
          && (offset_q[w][DpaGranuleWidth-1:0] < windows[w].size);
      window_dpa[w] = dpa_q[w];
    end
  end

  always_comb begin
    hit = 1'b0;
    select = '0;
    dpa_granule = window_dpa[0];
    for (int w = NUM_WINDOWS - 1; w >= 0; w--) begin
      if (window_hit[w]) begin
        hit = 1'b1;
        select = '0;
        select[w] = 1'b1;
        dpa_granule = window_dpa[w];
      end
    end
  end

endmodule
