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
  logic                    ndr_retaken_q;
  logic                    ndr_landing;  // registered release that clears its bit
  logic                    drs_release_q;
  logic [HostTagWidth-1:0] drs_release_tag_q;
  logic                    drs_retaken_q;
  logic                    drs_landing;
  logic                    req_on_ndr;  // Req tag equals the arriving NDR release
  logic                    req_on_drs;
  logic                    rwd_on_ndr;
  logic                    rwd_on_drs;
  logic                    ndr_retaken;  // arriving release taken again at once
  logic                    drs_retaken;
  logic                    req_released;
  logic                    rwd_released;
  logic                    same_tag;

  // ARRIVING RELEASES
  // Only a tag compare sits between the egress release registers and the
  // lookup. The decode into the bitmap waits for the release registers below.
  assign req_on_ndr  = ndr_clear_valid && ndr_clear_tag == req_tag;
  assign req_on_drs  = drs_clear_valid && drs_clear_tag == req_tag;
  assign rwd_on_ndr  = ndr_clear_valid && ndr_clear_tag == rwd_tag;
  assign rwd_on_drs  = drs_clear_valid && drs_clear_tag == rwd_tag;
  assign ndr_retaken = (req_take && req_on_ndr) || (rwd_take && rwd_on_ndr);
  assign drs_retaken = (req_take && req_on_drs) || (rwd_take && rwd_on_drs);

  // RELEASE REGISTERS
  // A release is registered before the 1,024-way decode and lands in
  // in_use_q one cycle after it arrives. A tag taken again in the arrival
  // cycle belongs to the new request, so that release must not land. The
  // mask has a register of its own, because folding it into the release
  // register's input slowed the Req handshake into its FIFO in synthesis.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_release_q <= 1'b0;
      drs_release_q <= 1'b0;
      ndr_retaken_q <= 1'b0;
      drs_retaken_q <= 1'b0;
    end else begin
      ndr_release_q <= ndr_clear_valid;
      drs_release_q <= drs_clear_valid;
      ndr_retaken_q <= ndr_retaken;
      drs_retaken_q <= drs_retaken;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_release_tag_q <= '0;
      drs_release_tag_q <= '0;
    end else begin
      ndr_release_tag_q <= ndr_clear_tag;
      drs_release_tag_q <= drs_clear_tag;
    end
  end

  assign ndr_landing = ndr_release_q && !ndr_retaken_q;
  assign drs_landing = drs_release_q && !drs_retaken_q;

  // LOOKUP
  // A tag is in flight in the egress cycle that sends its response, so a
  // handshake of that cycle is a reuse. From the next cycle on, the arriving
  // and the registered release both count as free. Of a Req and an RwD with
  // the same tag in one cycle, the RwD is the reuse.
  assign req_released = req_on_ndr || req_on_drs ||
      (ndr_landing && ndr_release_tag_q == req_tag) ||
      (drs_landing && drs_release_tag_q == req_tag);
  assign rwd_released = rwd_on_ndr || rwd_on_drs ||
      (ndr_landing && ndr_release_tag_q == rwd_tag) ||
      (drs_landing && drs_release_tag_q == rwd_tag);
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
      clear_mask[tag] = (ndr_landing && ndr_release_tag_q == HostTagWidth'(tag)) ||
          (drs_landing && drs_release_tag_q == HostTagWidth'(tag));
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
