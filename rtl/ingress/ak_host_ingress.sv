// Host ingress: credited input FIFOs, checks and hand-off to allocation.
module ak_host_ingress
  import ak_pkg::*;
  import ak_ingress_pkg::*;
#(
    parameter source_e SOURCE = SrcHost0,
    parameter bit TWO_HOSTS = 1'b0
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,  // ingress reads the enable, its windows and its containment bit
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_done,

    // REQ
    input  logic                     req_valid,
    output logic                     req_ready,
    input  logic [  OpcodeWidth-1:0] req_opcode,
    input  logic [ HostTagWidth-1:0] req_tag,
    input  logic [HostAddrWidth-1:0] req_addr,
    output logic                     req_credit,
    output logic                     req_wb_credit,

    // RWD
    input  logic                     rwd_valid,
    output logic                     rwd_ready,
    input  logic [  OpcodeWidth-1:0] rwd_opcode,
    input  logic [ HostTagWidth-1:0] rwd_tag,
    input  logic [HostAddrWidth-1:0] rwd_addr,
    input  logic [   AmoOpWidth-1:0] rwd_amo_op,
    input  logic [ AmoSizeWidth-1:0] rwd_amo_size,
    input  logic [    LineWidth-1:0] rwd_data,
    input  logic                     rwd_poison,
    input  logic                     rwd_last,
    output logic                     rwd_credit,
    output logic                     rwd_wb_credit,

    // BIRSP
    input  logic                     birsp_valid,
    output logic                     birsp_ready,
    input  logic [SnoopTagWidth-1:0] birsp_tag,
    input  logic [              1:0] birsp_state,
    input  logic [    LineWidth-1:0] birsp_data,
    input  logic                     birsp_poison,
    output logic                     birsp_credit,

    ak_alloc_if.lane       alloc,
    ak_lbuf_wr_if.client   lbuf_wr,
    ak_opbuf_wr_if.client  opbuf_wr,
    ak_rsp_if.src          err_rsp,
    ak_elog_if.src         elog,
    ak_tag_free_if.ingress tag_free,
    ak_birsp_if.ingress    birsp,

    output logic req_event
);

  localparam int unsigned FillDepth = 4;
  localparam int unsigned RequestDepth = 4;
  localparam int unsigned WritebackDepth = 4;
  localparam int unsigned RouteDepth = 4;
  localparam int unsigned PrivateIndex = (SOURCE == SrcHost1) ? 1 : 0;

  // Writebacks past their FIFOs, so that tickets never span more than their slots
  localparam int unsigned TakenLimit = TicketSlots - ReqWritebackCredits - RwdWritebackCredits - 1;

  // Arbitration slots
  localparam int unsigned SlotReq = 0;
  localparam int unsigned SlotRwd = 1;
  localparam int unsigned SlotReqWriteback = 2;
  localparam int unsigned SlotRwdWriteback = 3;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotWidth = $clog2(NumSlots);

  // Writeback progress reported to the snoop response queue
  localparam int unsigned DoneRelease = 0;
  localparam int unsigned DoneEvict = 1;
  localparam int unsigned DoneFill = 2;
  localparam int unsigned NumDone = 3;

  localparam int unsigned ReqCountWidth = $clog2(ReqCredits + 1);
  localparam int unsigned RwdCountWidth = $clog2(RwdCredits + 1);
  localparam int unsigned ReqWbCountWidth = $clog2(ReqWritebackCredits + 1);
  localparam int unsigned RwdWbCountWidth = $clog2(RwdWritebackCredits + 1);
  localparam int unsigned RequestHeldWidth = $clog2(RequestDepth + 1);
  localparam int unsigned WritebackHeldWidth = $clog2(WritebackDepth + 1);

  logic                                         opened_q;
  logic                                         credit_enable;

  req_word_t                                    req_word;
  logic                                         req_is_writeback;
  logic                                         req_push;
  rwd_word_t                                    rwd_word;
  logic                                         rwd_is_writeback;
  logic                                         rwd_class_writeback;
  logic                                         rwd_push;
  logic                                         discarding_q;
  logic                                         discard_writeback_q;
  ticket_t                                      evict_ticket;
  ticket_t                                      wr_evict_ticket;
  req_writeback_word_t                          req_writeback_word;
  rwd_writeback_word_t                          rwd_writeback_word;

  logic                [          NumSlots-1:0] push_ready;
  logic                [          NumSlots-1:0] head_valid;
  logic                [          NumSlots-1:0] head_pop;
  req_word_t                                    req_head;
  rwd_word_t                                    rwd_head;
  req_writeback_word_t                          req_writeback_head;
  rwd_writeback_word_t                          rwd_writeback_head;
  header_t             [          NumSlots-1:0] slot_header;
  logic                [         LineWidth-1:0] slot_data;

  logic                [     ReqCountWidth-1:0] unused_req_count;
  logic                [     RwdCountWidth-1:0] unused_rwd_count;
  logic                [   ReqWbCountWidth-1:0] unused_req_writeback_count;
  logic                [   RwdWbCountWidth-1:0] unused_rwd_writeback_count;
  logic                [          NumSlots-1:0] unused_full;
  logic                [          NumSlots-1:0] unused_empty;

  logic                [  RequestHeldWidth-1:0] request_held_q;
  logic                [WritebackHeldWidth-1:0] writeback_held_q;
  logic                                         request_room;
  logic                                         writeback_room;
  logic                                         writeback_ticket_room;
  logic                [          NumSlots-1:0] slot_allowed;
  logic                                         request_taken;
  logic                                         writeback_taken;

  logic                [          NumSlots-1:0] grant;
  logic                [         SlotWidth-1:0] grant_index;
  logic                                         grant_discard;

  window_t                                      private_window_q;
  window_t                                      shared_window_q;
  logic                                         decode_valid;
  logic                                         decode_ready;
  logic                                         validate_valid;
  logic                                         validate_ready;
  decoded_t                                     decoded;
  logic                [         LineWidth-1:0] decoded_data;

  logic                                         req_reused;
  logic                                         rwd_reused;

  logic                                         queue_push_valid;
  logic                                         queue_push_writeback;
  lane_word_t                                   queue_push;
  logic                                         release_valid;
  logic                                         release_writeback;
  ticket_t                                      release_ticket;
  logic                                         request_push_ready;
  logic                                         writeback_push_ready;
  logic                                         request_fire;
  logic                                         writeback_fire;

  logic                                         fill_push_valid;
  logic                                         fill_push_ready;
  fill_t                                        fill_push;

  logic                [           NumDone-1:0] done_valid;
  ticket_t             [           NumDone-1:0] done_ticket;

  birsp_t                                       birsp_word;
  logic                                         birsp_push_ready;

  // ENABLE
  // Ready stays high once the port has opened, because a host may still hold
  // credits after ENABLE is cleared.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened_q <= 1'b0;
    end else if (init_done && cfg.enable) begin
      opened_q <= 1'b1;
    end
  end

  assign credit_enable = init_done && cfg.enable;

  // REQ ENTRY
  assign req_word.reused = req_reused;
  assign req_word.opcode = req_opcode;
  assign req_word.tag = req_tag;
  assign req_word.addr = req_addr;
  assign req_is_writeback = req_opcode == OpEvict;
  // Each credit class has its own FIFO, so ready follows the class of the
  // message offered and a writeback is never held by a full request FIFO.
  assign req_ready = opened_q &&
      (req_is_writeback ? push_ready[SlotReqWriteback] : push_ready[SlotReq]);
  assign req_push = req_valid && req_ready;

  assign req_writeback_word.ticket = evict_ticket;
  assign req_writeback_word.word = req_word;

  // RWD ENTRY
  // Every beat after a beat with last low is discarded up to and including the
  // next beat with last high. Discarded beats keep the credit class of the
  // message they belong to and still pass through that class's FIFO, so a
  // class never releases more than one credit a cycle.
  assign rwd_word.discard = discarding_q;
  assign rwd_word.header.reused = rwd_reused;
  assign rwd_word.header.opcode = rwd_opcode;
  assign rwd_word.header.tag = rwd_tag;
  assign rwd_word.header.addr = rwd_addr;
  assign rwd_word.header.amo_op = rwd_amo_op;
  assign rwd_word.header.amo_size = rwd_amo_size;
  assign rwd_word.header.poison = rwd_poison;
  assign rwd_word.header.last = rwd_last;
  assign rwd_word.data = rwd_data;
  assign rwd_class_writeback = discarding_q ? discard_writeback_q : (rwd_opcode == OpWrEvict);
  assign rwd_is_writeback = !discarding_q && (rwd_opcode == OpWrEvict);
  assign rwd_ready = opened_q &&
      (rwd_class_writeback ? push_ready[SlotRwdWriteback] : push_ready[SlotRwd]);
  assign rwd_push = rwd_valid && rwd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discarding_q        <= 1'b0;
      discard_writeback_q <= 1'b0;
    end else if (rwd_push) begin
      discarding_q        <= !rwd_last;
      discard_writeback_q <= rwd_class_writeback;
    end
  end

  assign rwd_writeback_word.discard = discarding_q;
  assign rwd_writeback_word.ticket = wr_evict_ticket;
  assign rwd_writeback_word.header = rwd_word.header;
  assign rwd_writeback_word.data = rwd_word.data;

  // INPUT FIFOS
  // A FIFO gates its push with its own ready, so the pushes below leave out
  // the class select of the port's ready. That select is late behind the
  // opcode and would otherwise reach every write enable of the FIFO.
  ak_fifo #(
      .WIDTH($bits(req_word_t)),
      .DEPTH(ReqCredits)
  ) u_req_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_valid && opened_q && !req_is_writeback),
      .push_ready(push_ready[SlotReq]),
      .push_data (req_word),
      .pop_valid (head_valid[SlotReq]),
      .pop_ready (head_pop[SlotReq]),
      .pop_data  (req_head),
      .count     (unused_req_count),
      .full      (unused_full[SlotReq]),
      .empty     (unused_empty[SlotReq])
  );

  ak_fifo #(
      .WIDTH($bits(rwd_word_t)),
      .DEPTH(RwdCredits)
  ) u_rwd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rwd_valid && opened_q && !rwd_class_writeback),
      .push_ready(push_ready[SlotRwd]),
      .push_data (rwd_word),
      .pop_valid (head_valid[SlotRwd]),
      .pop_ready (head_pop[SlotRwd]),
      .pop_data  (rwd_head),
      .count     (unused_rwd_count),
      .full      (unused_full[SlotRwd]),
      .empty     (unused_empty[SlotRwd])
  );

  // WRITEBACK QUEUES
  ak_fifo #(
      .WIDTH($bits(req_writeback_word_t)),
      .DEPTH(ReqWritebackCredits)
  ) u_req_writeback_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_valid && opened_q && req_is_writeback),
      .push_ready(push_ready[SlotReqWriteback]),
      .push_data (req_writeback_word),
      .pop_valid (head_valid[SlotReqWriteback]),
      .pop_ready (head_pop[SlotReqWriteback]),
      .pop_data  (req_writeback_head),
      .count     (unused_req_writeback_count),
      .full      (unused_full[SlotReqWriteback]),
      .empty     (unused_empty[SlotReqWriteback])
  );

  ak_fifo #(
      .WIDTH($bits(rwd_writeback_word_t)),
      .DEPTH(RwdWritebackCredits)
  ) u_rwd_writeback_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rwd_valid && opened_q && rwd_class_writeback),
      .push_ready(push_ready[SlotRwdWriteback]),
      .push_data (rwd_writeback_word),
      .pop_valid (head_valid[SlotRwdWriteback]),
      .pop_ready (head_pop[SlotRwdWriteback]),
      .pop_data  (rwd_writeback_head),
      .count     (unused_rwd_writeback_count),
      .full      (unused_full[SlotRwdWriteback]),
      .empty     (unused_empty[SlotRwdWriteback])
  );

  // HEADERS
  function automatic header_t from_req(req_word_t word, logic writeback, ticket_t ticket);
    header_t header;
    header = '0;
    header.reused = word.reused;
    header.writeback = writeback;
    header.ticket = ticket;
    header.opcode = word.opcode;
    header.tag = word.tag;
    header.addr = word.addr;
    header.last = 1'b1;
    return header;
  endfunction

  function automatic header_t from_rwd(rwd_header_t word, logic writeback, ticket_t ticket);
    header_t header;
    header.is_rwd = 1'b1;
    header.reused = word.reused;
    header.writeback = writeback;
    header.ticket = ticket;
    header.opcode = word.opcode;
    header.tag = word.tag;
    header.addr = word.addr;
    header.amo_op = word.amo_op;
    header.amo_size = word.amo_size;
    header.poison = word.poison;
    header.last = word.last;
    return header;
  endfunction

  assign slot_header[SlotReq] = from_req(req_head, 1'b0, '0);
  assign slot_header[SlotRwd] = from_rwd(rwd_head.header, 1'b0, '0);
  assign slot_header[SlotReqWriteback] = from_req(
      req_writeback_head.word, 1'b1, req_writeback_head.ticket
  );
  assign slot_header[SlotRwdWriteback] = from_rwd(
      rwd_writeback_head.header, 1'b1, rwd_writeback_head.ticket
  );
  assign slot_data = grant[SlotRwdWriteback] ? rwd_writeback_head.data : rwd_head.data;

  // PATH ROOM
  // A message counts against its path from its grant until it is allocated or
  // leaves the checks without an entry. A path is granted only while its
  // allocation queue could take every message counted, so a request held by
  // quota never blocks a writeback in the shared decode stages, nor the
  // reverse.
  assign request_room = request_held_q < RequestHeldWidth'(RequestDepth);
  assign writeback_room = (writeback_held_q < WritebackHeldWidth'(WritebackDepth)) &&
      writeback_ticket_room;

  assign slot_allowed[SlotReq] = request_room;
  assign slot_allowed[SlotRwd] = request_room || rwd_head.discard;
  assign slot_allowed[SlotReqWriteback] = writeback_room;
  assign slot_allowed[SlotRwdWriteback] = writeback_room || rwd_writeback_head.discard;

  assign request_taken = head_pop[SlotReq] || (head_pop[SlotRwd] && !grant_discard);
  assign writeback_taken = head_pop[SlotReqWriteback] ||
      (head_pop[SlotRwdWriteback] && !grant_discard);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_held_q   <= '0;
      writeback_held_q <= '0;
    end else begin
      request_held_q <= request_held_q + RequestHeldWidth'(request_taken)
          - RequestHeldWidth'(release_valid && !release_writeback)
          - RequestHeldWidth'(request_fire);
      writeback_held_q <= writeback_held_q + WritebackHeldWidth'(writeback_taken)
          - WritebackHeldWidth'(release_valid && release_writeback)
          - WritebackHeldWidth'(writeback_fire);
    end
  end

  // ARBITRATION
  ak_rr_arb #(
      .NUM_REQ(NumSlots)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (head_valid & slot_allowed),
      .advance    (head_pop != '0),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // A discarded beat leaves without a decode slot.
  assign grant_discard = (grant[SlotRwd] && rwd_head.discard) ||
      (grant[SlotRwdWriteback] && rwd_writeback_head.discard);
  assign head_pop = grant & {NumSlots{decode_ready || grant_discard}};
  assign decode_valid = (grant != '0) && !grant_discard;

  // CREDIT RETURN
  // Requests and writebacks have credit classes of their own on Req and RwD,
  // because requests waiting for entries could otherwise hold every credit a
  // writeback needs to reach its own queue.
  ak_credit_rx #(
      .CREDITS(ReqCredits)
  ) u_req_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (credit_enable),
      .credit_release(head_pop[SlotReq]),
      .credit_out    (req_credit)
  );

  ak_credit_rx #(
      .CREDITS(ReqWritebackCredits)
  ) u_req_writeback_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (credit_enable),
      .credit_release(head_pop[SlotReqWriteback]),
      .credit_out    (req_wb_credit)
  );

  ak_credit_rx #(
      .CREDITS(RwdCredits)
  ) u_rwd_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (credit_enable),
      .credit_release(head_pop[SlotRwd]),
      .credit_out    (rwd_credit)
  );

  ak_credit_rx #(
      .CREDITS(RwdWritebackCredits)
  ) u_rwd_writeback_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (credit_enable),
      .credit_release(head_pop[SlotRwdWriteback]),
      .credit_out    (rwd_wb_credit)
  );

  ak_credit_rx #(
      .CREDITS(BirspCredits)
  ) u_birsp_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (credit_enable),
      .credit_release(birsp.valid && birsp.ready),
      .credit_out    (birsp_credit)
  );

  // WINDOW REGISTERS
  // The windows reach decode from flops, to keep the configuration port off
  // the offset adders. A window write is seen one cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      private_window_q <= '0;
      shared_window_q  <= '0;
    end else begin
      private_window_q <= cfg.private_window[PrivateIndex];
      shared_window_q  <= cfg.shared_window[0];
    end
  end

  // DECODE AND WINDOW
  ak_ingress_decode #(
      .TWO_HOSTS(TWO_HOSTS)
  ) u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .private_window(private_window_q),
      .shared_window (shared_window_q),
      .contained     (cfg.contained[SOURCE]),
      .in_valid      (decode_valid),
      .in_ready      (decode_ready),
      .in_header     (slot_header[grant_index]),
      .in_data       (slot_data),
      .out_valid     (validate_valid),
      .out_ready     (validate_ready),
      .out_message   (decoded),
      .out_data      (decoded_data)
  );

  // TAGS IN FLIGHT
  // Reuse is decided at the handshake, because a message can wait in its
  // FIFO for as long as its path is held, and a later check would take a
  // tag freed meanwhile as a new request.
  ak_ingress_tags u_tags (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_take       (req_push),
      .req_tag        (req_tag),
      .req_in_use     (req_reused),
      .rwd_take       (rwd_push && !discarding_q),
      .rwd_tag        (rwd_tag),
      .rwd_in_use     (rwd_reused),
      .ndr_clear_valid(tag_free.ndr_valid),
      .ndr_clear_tag  (tag_free.ndr_tag),
      .drs_clear_valid(tag_free.drs_valid),
      .drs_clear_tag  (tag_free.drs_tag)
  );

  // CHECKS
  ak_ingress_validate #(
      .SOURCE(SOURCE)
  ) u_validate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_valid            (validate_valid),
      .in_ready            (validate_ready),
      .in_message          (decoded),
      .in_data             (decoded_data),
      .queue_push_valid    (queue_push_valid),
      .queue_push_writeback(queue_push_writeback),
      .queue_push          (queue_push),
      .release_valid       (release_valid),
      .release_writeback   (release_writeback),
      .release_ticket      (release_ticket),
      .rsp_valid           (err_rsp.valid),
      .rsp_ready           (err_rsp.ready),
      .rsp                 (err_rsp.rsp),
      .log_valid           (elog.valid),
      .log_ready           (elog.ready),
      .log_entry           (elog.entry),
      .message_done        (req_event)
  );

  // Reports are held back rather than dropped.
  assign elog.lost = 1'b0;

  // ALLOCATION
  ak_ingress_lane #(
      .REQUEST_DEPTH  (RequestDepth),
      .WRITEBACK_DEPTH(WritebackDepth),
      .ROUTE_DEPTH    (RouteDepth)
  ) u_lane (
      .clk                  (clk),
      .rst_n                (rst_n),
      .push_valid           (queue_push_valid),
      .push_writeback       (queue_push_writeback),
      .push                 (queue_push),
      .request_push_ready   (request_push_ready),
      .writeback_push_ready (writeback_push_ready),
      .alloc_valid          (alloc.valid),
      .alloc_ready          (alloc.ready),
      .alloc_ready_writeback(alloc.ready_writeback),
      .alloc_req            (alloc.req),
      .alloc_entry          (alloc.entry),
      .route_valid          (alloc.route_valid),
      .route_entry          (alloc.route_entry),
      .route_slot           (alloc.route_slot),
      .request_fire         (request_fire),
      .writeback_fire       (writeback_fire),
      .evict_done           (done_valid[DoneEvict]),
      .evict_done_ticket    (done_ticket[DoneEvict]),
      .fill_push_valid      (fill_push_valid),
      .fill_push_ready      (fill_push_ready),
      .fill_push            (fill_push)
  );

  // SLOT FILL
  ak_ingress_fill #(
      .DEPTH(FillDepth)
  ) u_fill (
      .clk                  (clk),
      .rst_n                (rst_n),
      .push_valid           (fill_push_valid),
      .push_ready           (fill_push_ready),
      .push                 (fill_push),
      .lbuf_valid           (lbuf_wr.valid),
      .lbuf_ready           (lbuf_wr.ready),
      .lbuf_entry           (lbuf_wr.entry),
      .lbuf_data            (lbuf_wr.data),
      .opbuf_valid          (opbuf_wr.valid),
      .opbuf_ready          (opbuf_wr.ready),
      .opbuf_entry          (opbuf_wr.entry),
      .opbuf_data           (opbuf_wr.data),
      .fill_valid           (alloc.fill_valid),
      .fill_entry           (alloc.fill_entry),
      .writeback_done       (done_valid[DoneFill]),
      .writeback_done_ticket(done_ticket[DoneFill])
  );

  assign done_valid[DoneRelease] = release_valid && release_writeback;
  assign done_ticket[DoneRelease] = release_ticket;

  // BIRSP
  assign birsp_word.tag = birsp_tag;
  assign birsp_word.state = snoop_rsp_e'(birsp_state);
  assign birsp_word.data = birsp_data;
  assign birsp_word.poison = birsp_poison;
  assign birsp_ready = opened_q && birsp_push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      birsp.arrived <= 1'b0;
    end else begin
      birsp.arrived <= birsp_valid && birsp_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      birsp.arrived_tag <= '0;
    end else if (birsp_valid && birsp_ready) begin
      birsp.arrived_tag <= birsp_tag;
    end
  end

  ak_ingress_birsp #(
      .DEPTH       (BirspCredits),
      .DONE_PORTS  (NumDone),
      .POPPED_LIMIT(TakenLimit)
  ) u_birsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .evict_arrive   (req_push && req_is_writeback),
      .wr_evict_arrive(rwd_push && rwd_is_writeback),
      .evict_ticket   (evict_ticket),
      .wr_evict_ticket(wr_evict_ticket),
      .writeback_taken(writeback_taken),
      .writeback_room (writeback_ticket_room),
      .done_valid     (done_valid),
      .done_ticket    (done_ticket),
      .push_valid     (birsp_valid && birsp_ready),
      .push_ready     (birsp_push_ready),
      .push_rsp       (birsp_word),
      .out_valid      (birsp.valid),
      .out_ready      (birsp.ready),
      .out_rsp        (birsp.rsp)
  );

endmodule
