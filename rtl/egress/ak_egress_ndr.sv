// NDR channel: merge of tracker and ingress answers, queue and credits.
module ak_egress_ndr
  import ak_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic trk_valid,
    output logic trk_ready,
    input  rsp_t trk_rsp,
    input  logic err_valid,
    output logic err_ready,
    input  rsp_t err_rsp,

    output logic                    ndr_valid,
    input  logic                    ndr_ready,
    output logic [             1:0] ndr_opcode,
    output logic [HostTagWidth-1:0] ndr_tag,
    output logic [ErrCodeWidth-1:0] ndr_err_code,
    input  logic                    ndr_credit,

    output logic [CountWidth-1:0] held_next,  // messages held after this cycle
    output logic                  sent
);

  localparam int unsigned SrcTracker = 0;
  localparam int unsigned SrcIngress = 1;

  typedef struct packed {
    ndr_opcode_e             opcode;
    logic [HostTagWidth-1:0] tag;
    err_code_e               code;
  } ndr_word_t;

  logic      [              1:0] request;
  logic      [              1:0] grant;
  logic                          unused_grant_index;
  rsp_t                          chosen;
  ndr_word_t                     push_word;
  logic                          unused_chosen;
  logic                          push_ready;
  logic                          pushed;
  logic                          head_valid;
  ndr_word_t                     head;
  logic      [   CountWidth-1:0] held;
  logic                          unused_full;
  logic                          unused_empty;
  logic                          credit_avail;
  logic      [TxCreditWidth-1:0] unused_credit_count;

  // MERGE
  assign request = {err_valid, trk_valid};

  ak_rr_arb #(
      .NUM_REQ(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (pushed),
      .grant      (grant),
      .grant_index(unused_grant_index)
  );

  assign trk_ready = grant[SrcTracker] && push_ready;
  assign err_ready = grant[SrcIngress] && push_ready;
  assign pushed = (request != '0) && push_ready;
  assign chosen = grant[SrcIngress] ? err_rsp : trk_rsp;

  assign unused_chosen = ^{chosen.source, chosen.entry, chosen.poison, chosen.state};

  always_comb begin
    push_word.tag = chosen.tag;
    if (chosen.kind == RspCmp) begin
      push_word.opcode = NdrCmp;
      push_word.code   = ErrNone;
    end else begin
      push_word.opcode = NdrErr;
      push_word.code   = chosen.code;
    end
  end

  // QUEUE
  ak_fifo #(
      .WIDTH($bits(ndr_word_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pushed),
      .push_ready(push_ready),
      .push_data (push_word),
      .pop_valid (head_valid),
      .pop_ready (sent),
      .pop_data  (head),
      .count     (held),
      .full      (unused_full),
      .empty     (unused_empty)
  );

  assign held_next = held + CountWidth'(pushed) - CountWidth'(sent);

  // LINK
  ak_credit_tx #(
      .MAX_CREDITS((1 << TxCreditWidth) - 1)
  ) u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .credit_in   (ndr_credit),
      .consume     (sent),
      .credit_avail(credit_avail),
      .credit_count(unused_credit_count)
  );

  assign ndr_valid    = head_valid && credit_avail;
  assign ndr_opcode   = head.opcode;
  assign ndr_tag      = head.tag;
  assign ndr_err_code = head.code;
  assign sent         = ndr_valid && ndr_ready;

endmodule
