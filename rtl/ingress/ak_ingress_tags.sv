// Host tags in flight, set on acceptance and cleared as responses leave.
module ak_ingress_tags
  import ak_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [HostTagWidth-1:0] lookup_tag,
    output logic                    lookup_in_use,
    input  logic                    take_valid,  // a message with set_tag left the checks
    input  logic                    set_valid,  // and its tag was free
    input  logic [HostTagWidth-1:0] set_tag,
    input  logic                    ndr_clear_valid,
    input  logic [HostTagWidth-1:0] ndr_clear_tag,
    input  logic                    drs_clear_valid,
    input  logic [HostTagWidth-1:0] drs_clear_tag
);

  localparam int unsigned TagCount = 1 << HostTagWidth;

  logic [    TagCount-1:0] in_use_q;
  logic [    TagCount-1:0] set_mask;
  logic [    TagCount-1:0] clear_mask;
  logic                    ndr_release_q;
  logic [HostTagWidth-1:0] ndr_release_tag_q;
  logic                    drs_release_q;
  logic [HostTagWidth-1:0] drs_release_tag_q;
  logic                    ndr_release_pending;
  logic                    drs_release_pending;

  // RELEASE REGISTERS
  // Releases come late from the egress send logic, so they are registered
  // before the 1,024-way decode and land in in_use_q one cycle later. A
  // release of the tag set in the same cycle is stale and is dropped here,
  // because the set wins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_release_q <= 1'b0;
      drs_release_q <= 1'b0;
    end else begin
      ndr_release_q <= ndr_clear_valid && !(set_valid && set_tag == ndr_clear_tag);
      drs_release_q <= drs_clear_valid && !(set_valid && set_tag == drs_clear_tag);
    end
  end

  always_ff @(posedge clk) begin
    ndr_release_tag_q <= ndr_clear_tag;
    drs_release_tag_q <= drs_clear_tag;
  end

  // LOOKUP
  // A registered release already counts as free, so the lookup sees the same
  // state as with a release applied at once.
  assign ndr_release_pending = ndr_release_q && ndr_release_tag_q == lookup_tag;
  assign drs_release_pending = drs_release_q && drs_release_tag_q == lookup_tag;
  assign lookup_in_use = in_use_q[lookup_tag] && !ndr_release_pending && !drs_release_pending;

  // BITMAP UPDATE
  // A registered release is older than any set in its cycle, so the set wins.
  // Every message that leaves the checks sets its tag's bit. One whose tag
  // was in flight finds the bit set already, and this keeps the lookup off
  // the bitmap write.
  always_comb begin
    set_mask = '0;
    clear_mask = '0;
    set_mask[set_tag] = take_valid;
    clear_mask[ndr_release_tag_q] = ndr_release_q;
    clear_mask[drs_release_tag_q] = clear_mask[drs_release_tag_q] | drs_release_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= (in_use_q & ~clear_mask) | set_mask;
    end
  end

endmodule
