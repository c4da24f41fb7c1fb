// Response intake: tracker responses, old values and local answers land in the reorder state.
module ak_accel_intake
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter int unsigned READ_BURSTS = 256,
    parameter int unsigned READ_BEATS = 256,
    parameter int unsigned WRITE_BURSTS = 256,
    localparam int unsigned ReadWidth = $clog2(READ_BURSTS),
    localparam int unsigned SlotWidth = $clog2(READ_BEATS),
    localparam int unsigned WriteWidth = $clog2(WRITE_BURSTS)
) (
    input logic clk,
    input logic rst_n,

    // TRACKER RESPONSES AND OLD VALUES
    input  logic     trk_valid,
    output logic     trk_ready,
    input  rsp_t     trk_rsp,
    input  logic     amo_valid,
    output logic     amo_ready,
    input  amo_rsp_t amo_rsp,

    // SLOT READ FOR DRS DATA
    output logic                  lbuf_req_valid,
    input  logic                  lbuf_req_ready,
    output logic [EntryWidth-1:0] lbuf_req_entry,
    input  logic [ LineWidth-1:0] lbuf_rsp_data,

    // LOCAL ANSWERS
    input  logic                       read_local_valid,
    output logic                       read_local_ready,
    input  logic      [ ReadWidth-1:0] read_local_burst,
    input  logic                       write_local_valid,
    output logic                       write_local_ready,
    input  logic      [WriteWidth-1:0] write_local_entry,
    input  axi_resp_e                  write_local_resp,
    input  logic                       write_local_atomic,

    // RECORDS WRITTEN AT ALLOCATION
    input logic                       beat_write,
    input logic [      SlotWidth-1:0] beat_slot,
    input logic [      ReadWidth-1:0] beat_burst,
    input logic                       record_write,
    input logic [     WriteWidth-1:0] record_entry,
    input logic                       record_returns_data,
    input logic [      ReadWidth-1:0] record_read_burst,
    input logic [      SlotWidth-1:0] record_read_slot,
    input logic [LineOffsetWidth-1:0] record_offset,

    // READ SIDE LANDING
    output logic                      data_write,
    output logic      [SlotWidth-1:0] data_slot,
    output logic      [LineWidth-1:0] data,
    output logic                      beat_land,
    output logic      [SlotWidth-1:0] beat_land_slot,
    output logic                      beat_land_poison,
    output axi_resp_e                 beat_land_resp,
    output logic                      read_complete_valid,
    output logic      [ReadWidth-1:0] read_complete_burst,

    // WRITE SIDE LANDING
    output logic                       write_complete_valid,
    output logic      [WriteWidth-1:0] write_complete_entry,
    output axi_resp_e                  write_complete_resp
);

  localparam int unsigned SrcTrk = 0;
  localparam int unsigned SrcAmo = 1;
  localparam int unsigned SrcReadLocal = 2;
  localparam int unsigned SrcWriteLocal = 3;
  localparam int unsigned NumSources = 4;

  // LAND KINDS ON THE READ SIDE
  typedef enum logic [1:0] {
    LandNone   = 2'd0,
    LandLine   = 2'd1,  // DRS data from the tracker slot
    LandValue  = 2'd2,  // old value of an atomic, or its refusal
    LandRefuse = 2'd3   // burst refused whole, no beat data
  } land_e;

  // RECORDS
  logic      [     READ_BEATS-1:0][      ReadWidth-1:0] burst_of_slot_q;
  logic      [   WRITE_BURSTS-1:0]                      returns_data_q;
  logic      [   WRITE_BURSTS-1:0][      ReadWidth-1:0] partner_burst_q;
  logic      [   WRITE_BURSTS-1:0][      SlotWidth-1:0] partner_slot_q;
  logic      [   WRITE_BURSTS-1:0][LineOffsetWidth-1:0] partner_offset_q;

  // ACCEPT
  logic                                                 trk_is_drs;
  logic      [     NumSources-1:0]                      request;
  logic      [     NumSources-1:0]                      grant;
  logic      [                1:0]                      unused_grant_index;
  logic                                                 hold_trk_q;
  logic                                                 take_trk;
  logic                                                 accepted;
  logic                                                 advance;
  logic      [      SlotWidth-1:0]                      trk_slot;
  logic      [     WriteWidth-1:0]                      trk_entry;
  logic      [     WriteWidth-1:0]                      amo_entry;
  logic      [     WriteWidth-1:0]                      write_index;

  // RECORD READS
  typedef struct packed {
    logic                       returns_data;
    logic [ReadWidth-1:0]       burst;
    logic [SlotWidth-1:0]       slot;
    logic [LineOffsetWidth-1:0] offset;
  } partner_t;

  partner_t                                             trk_partner;
  partner_t                                             amo_partner;
  partner_t                                             local_partner;
  partner_t                                             partner;

  // LAND
  land_e                                                land_q;
  logic      [      SlotWidth-1:0]                      land_slot_q;
  logic      [      ReadWidth-1:0]                      land_burst_q;
  logic                                                 land_poison_q;
  axi_resp_e                                            land_resp_q;
  logic      [   AmoDataWidth-1:0]                      land_value_q;
  logic      [LineOffsetWidth-1:0]                      land_offset_q;
  logic                                                 land_write_q;
  logic      [     WriteWidth-1:0]                      land_entry_q;
  axi_resp_e                                            land_write_resp_q;

  land_e                                                next_land;
  logic      [      SlotWidth-1:0]                      next_slot;
  logic      [      ReadWidth-1:0]                      next_burst;
  logic                                                 next_poison;
  axi_resp_e                                            next_resp;
  logic                                                 next_write;
  logic      [     WriteWidth-1:0]                      next_entry;
  axi_resp_e                                            next_write_resp;
  logic                                                 unused_fields;

  // RECORDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_of_slot_q  <= '0;
      partner_burst_q  <= '0;
      partner_slot_q   <= '0;
      partner_offset_q <= '0;
    end else begin
      if (beat_write) begin
        burst_of_slot_q[beat_slot] <= beat_burst;
      end
      if (record_write) begin
        partner_burst_q[record_entry]  <= record_read_burst;
        partner_slot_q[record_entry]   <= record_read_slot;
        partner_offset_q[record_entry] <= record_offset;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returns_data_q <= '0;
    end else if (record_write) begin
      returns_data_q[record_entry] <= record_returns_data;
    end
  end

  // ARBITRATION
  // A slot read refused by the line buffer keeps its grant, so the read
  // request stays up until it is taken.
  assign trk_is_drs = trk_rsp.kind == RspDrs;
  assign request = {write_local_valid, read_local_valid, amo_valid, trk_valid};

  ak_rr_arb #(
      .NUM_REQ(NumSources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(unused_grant_index)
  );

  assign take_trk          = hold_trk_q || grant[SrcTrk];
  assign lbuf_req_valid    = take_trk && trk_is_drs;
  assign lbuf_req_entry    = trk_rsp.entry;
  assign trk_ready         = take_trk && (!trk_is_drs || lbuf_req_ready);
  assign amo_ready         = !hold_trk_q && grant[SrcAmo];
  assign read_local_ready  = !hold_trk_q && grant[SrcReadLocal];
  assign write_local_ready = !hold_trk_q && grant[SrcWriteLocal];
  assign accepted          = trk_ready || amo_ready || read_local_ready || write_local_ready;
  assign advance           = accepted && (!hold_trk_q || grant[SrcTrk]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_trk_q <= 1'b0;
    end else begin
      hold_trk_q <= lbuf_req_valid && !lbuf_req_ready;
    end
  end

  // LOOKUP
  assign trk_slot    = trk_rsp.tag[SlotWidth-1:0];
  assign trk_entry   = trk_rsp.tag[WriteWidth-1:0];
  assign amo_entry   = amo_rsp.tag[WriteWidth-1:0];
  assign write_index = amo_ready ? amo_entry : (write_local_ready ? write_local_entry : trk_entry);

  // The grant comes late from the tracker's response valid, so the records
  // are read at each source's entry ahead of it and the grant only selects.
  always_comb begin
    trk_partner   = '{returns_data_q[trk_entry], partner_burst_q[trk_entry],
                      partner_slot_q[trk_entry], partner_offset_q[trk_entry]};
    amo_partner   = '{returns_data_q[amo_entry], partner_burst_q[amo_entry],
                      partner_slot_q[amo_entry], partner_offset_q[amo_entry]};
    local_partner = '{returns_data_q[write_local_entry], partner_burst_q[write_local_entry],
                      partner_slot_q[write_local_entry], partner_offset_q[write_local_entry]};
  end

  assign partner       = amo_ready ? amo_partner : (write_local_ready ? local_partner : trk_partner);

  always_comb begin
    next_land       = LandNone;
    next_slot       = partner.slot;
    next_burst      = partner.burst;
    next_poison     = 1'b0;
    next_resp       = RespOkay;
    next_write      = 1'b0;
    next_entry      = write_index;
    next_write_resp = RespOkay;
    if (trk_ready) begin
      if (trk_rsp.tag[IndexLimitWidth] == TagRead) begin
        next_land   = LandLine;
        next_slot   = trk_slot;
        next_burst  = burst_of_slot_q[trk_slot];
        next_poison = trk_rsp.poison;
      end else begin
        next_write      = 1'b1;
        next_write_resp = (trk_rsp.kind == RspCmp) ? RespOkay : RespSlvErr;
      end
    end else if (amo_ready) begin
      next_write      = 1'b1;
      next_write_resp = amo_rsp.poison ? RespSlvErr : RespOkay;
      next_poison     = amo_rsp.poison;
      next_resp       = amo_rsp.poison ? RespSlvErr : RespOkay;
      if (partner.returns_data) begin
        next_land = LandValue;
      end
    end else if (read_local_ready) begin
      next_land  = LandRefuse;
      next_burst = read_local_burst;
    end else if (write_local_ready) begin
      next_write      = 1'b1;
      next_write_resp = write_local_resp;
      next_resp       = RespSlvErr;
      if (write_local_atomic && partner.returns_data) begin
        next_land = LandValue;
      end
    end
  end

  // The direction bit and the index bits above the table sizes are known
  // from allocation, so only the low bits are read.
  assign unused_fields = ^{trk_rsp.source, trk_rsp.code, trk_rsp.state, trk_rsp.tag, amo_rsp.source,
                           amo_rsp.tag};

  // LAND
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_q       <= LandNone;
      land_write_q <= 1'b0;
    end else begin
      land_q       <= next_land;
      land_write_q <= next_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_slot_q       <= '0;
      land_burst_q      <= '0;
      land_poison_q     <= 1'b0;
      land_resp_q       <= RespOkay;
      land_offset_q     <= '0;
      land_entry_q      <= '0;
      land_write_resp_q <= RespOkay;
    end else if (accepted) begin
      land_slot_q       <= next_slot;
      land_burst_q      <= next_burst;
      land_poison_q     <= next_poison;
      land_resp_q       <= next_resp;
      land_offset_q     <= partner.offset;
      land_entry_q      <= next_entry;
      land_write_resp_q <= next_write_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted) begin
      land_value_q <= (amo_ready && !amo_rsp.poison) ? amo_rsp.data : '0;
    end
  end

  // The slot read returns its data in the cycle after the handshake, which
  // is this landing cycle.
  assign data_write = (land_q == LandLine) || (land_q == LandValue);
  assign data_slot = land_slot_q;
  assign data = (land_q == LandLine) ? lbuf_rsp_data : place_at(land_value_q, land_offset_q);

  assign beat_land = data_write;
  assign beat_land_slot = land_slot_q;
  assign beat_land_poison = land_poison_q;
  assign beat_land_resp = land_resp_q;

  assign read_complete_valid = land_q != LandNone;
  assign read_complete_burst = land_burst_q;

  assign write_complete_valid = land_write_q;
  assign write_complete_entry = land_entry_q;
  assign write_complete_resp = land_write_resp_q;

endmodule
