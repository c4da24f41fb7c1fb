// Host tags in flight, set at the inbound handshake and cleared as responses leave.
module ak_ingress_tags
  import ak_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    req_take,         // Req handshake
    input  logic [HostTagWidth-1:0] req_tag,
    output logic                    req_in_use,
    input  logic                    rwd_take,         // RwD handshake of a first beat
    input  logic [HostTagWidth-1:0] rwd_tag,
    output logic                    rwd_in_use,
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
  logic                    req_released;
  logic                    rwd_released;
  logic                    same_tag;

  // RELEASE REGISTERS
  // Releases come late from the egress send logic, so they are registered
  // before the 1,024-way decode and land in in_use_q one cycle later. A tag
  // is still in flight in the cycle of its release, so a handshake of that
  // cycle is a reuse and every release lands.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_release_q <= 1'b0;
      drs_release_q <= 1'b0;
    end else begin
      ndr_release_q <= ndr_clear_valid;
      drs_release_q <= drs_clear_valid;
    end
  end

  always_ff @(posedge clk) begin
    ndr_release_tag_q <= ndr_clear_tag;
    drs_release_tag_q <= drs_clear_tag;
  end

  // LOOKUP
  // A registered release already counts as free, so the lookup sees the same
  // state as with a release applied at once. Of a Req and an RwD with the
  // same tag in one cycle, the RwD is the reuse.
  assign req_released = (ndr_release_q && ndr_release_tag_q == req_tag) ||
      (drs_release_q && drs_release_tag_q == req_tag);
  assign rwd_released = (ndr_release_q && ndr_release_tag_q == rwd_tag) ||
      (drs_release_q && drs_release_tag_q == rwd_tag);
  assign same_tag = req_take && req_tag == rwd_tag;
  assign req_in_use = in_use_q[req_tag] && !req_released;
  assign rwd_in_use = (in_use_q[rwd_tag] && !rwd_released) || same_tag;

  // BITMAP UPDATE
  // A registered release is older than any set in its cycle, so the set wins.
  // Every handshake sets its tag's bit. One whose tag was in flight finds the
  // bit set already, and this keeps the lookup off the bitmap write. Each
  // bit ORs two decodes of its own, because writing one tag's bit over the
  // other's mask is built as a 1,024-way read-back in series with the decode.
  always_comb begin
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      set_mask[tag] = (req_take && req_tag == HostTagWidth'(tag)) ||
          (rwd_take && rwd_tag == HostTagWidth'(tag));
      clear_mask[tag] = (ndr_release_q && ndr_release_tag_q == HostTagWidth'(tag)) ||
          (drs_release_q && drs_release_tag_q == HostTagWidth'(tag));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= (in_use_q & ~clear_mask) | set_mask;
    end
  end

endmodule
