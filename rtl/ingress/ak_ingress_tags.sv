// Host tags in flight, set on acceptance and cleared as responses leave.
module ak_ingress_tags
  import ak_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [HostTagWidth-1:0] lookup_tag,
    output logic                    lookup_in_use,
    input  logic                    set_valid,
    input  logic [HostTagWidth-1:0] set_tag,
    input  logic                    ndr_clear_valid,
    input  logic [HostTagWidth-1:0] ndr_clear_tag,
    input  logic                    drs_clear_valid,
    input  logic [HostTagWidth-1:0] drs_clear_tag
);

  localparam int unsigned TagCount = 1 << HostTagWidth;

  logic [TagCount-1:0] in_use_q;
  logic [TagCount-1:0] set_mask;
  logic [TagCount-1:0] clear_mask;

  assign lookup_in_use = in_use_q[lookup_tag];

  // A set wins over a release of the same tag in one cycle. The lookup saw the
  // tag free, so such a release can only be a stale one.
  always_comb begin
    set_mask = '0;
    clear_mask = '0;
    set_mask[set_tag] = set_valid;
    clear_mask[ndr_clear_tag] = ndr_clear_valid;
    clear_mask[drs_clear_tag] = clear_mask[drs_clear_tag] | drs_clear_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= (in_use_q & ~clear_mask) | set_mask;
    end
  end

endmodule
