// INV and INV_SET queue of one host, from address translation to the sent report of egress.
module ak_snoop_issue
  import ak_pkg::*, ak_snoop_pkg::*;
#(
    parameter int unsigned DEPTH      = 32,
    parameter bit          USE_SHARED = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // WINDOWS OF THE HOST
    input window_t private_window,
    input window_t shared_window,

    // ACCEPTED TARGET
    input logic                      accept_valid,
    input logic [SnoopSlotWidth-1:0] accept_slot,
    input logic [ SnoopTagWidth-1:0] accept_tag,
    input logic                      accept_set,    // INV_SET, line holds the set
    input logic [ LineAddrWidth-1:0] accept_line,

    // EGRESS
    output logic   bisnp_valid,
    input  logic   bisnp_ready,
    output bisnp_t bisnp_snp,
    input  logic   bisnp_sent,

    // PROGRESS
    output logic                      issued_valid,
    output logic [SnoopSlotWidth-1:0] issued_slot,
    output logic                      sent_valid,
    output logic [SnoopSlotWidth-1:0] sent_slot,
    output logic                      queue_overflow,
    output logic                      sent_unknown
);

  logic                            stage_valid_q;
  logic       [SnoopSlotWidth-1:0] stage_slot_q;
  logic       [ SnoopTagWidth-1:0] stage_tag_q;
  logic                            stage_set_q;
  logic       [ LineAddrWidth-1:0] stage_line_q;

  host_line_t                      private_hit;
  host_line_t                      shared_hit;
  logic       [ HostLineWidth-1:0] host_line;
  issue_t                          push_word;
  logic                            push_ready;
  issue_t                          head_word;
  logic                            wait_push_ready;
  logic                            wait_valid;

  // STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= accept_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_slot_q <= '0;
      stage_tag_q  <= '0;
      stage_set_q  <= '0;
      stage_line_q <= '0;
    end else if (accept_valid) begin
      stage_slot_q <= accept_slot;
      stage_tag_q  <= accept_tag;
      stage_set_q  <= accept_set;
      stage_line_q <= accept_line;
    end
  end

  // TRANSLATION
  // A line in no window of the host still gets an INV, through the private
  // window with the range check ignored. The host then holds nothing there
  // and answers RspI. The window adders work on the staged line, because the
  // accepted line is chosen late in the cycle by the set invalidation and
  // request handshakes.
  assign private_hit = window_reverse(private_window, stage_line_q);
  assign shared_hit  = window_reverse(shared_window, stage_line_q);

  always_comb begin
    if (stage_set_q) begin
      host_line = HostLineWidth'(stage_line_q);
    end else if (USE_SHARED && !private_hit.hit && shared_hit.hit) begin
      host_line = shared_hit.host_line;
    end else begin
      host_line = private_hit.host_line;
    end
  end

  assign push_word = '{
          slot: stage_slot_q,
          opcode: stage_set_q ? SnpInvSet : SnpInv,
          tag: stage_tag_q,
          host_line: host_line
      };

  // ISSUE QUEUE
  // Each slot of the host is at most once in the queue, so it never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  ak_fifo #(
      .WIDTH     ($bits(issue_t)),
      .DEPTH     (DEPTH),
      .OUTPUT_REG(1'b1)
  ) u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_valid_q),
      .push_ready(push_ready),
      .push_data (push_word),
      .pop_valid (bisnp_valid),
      .pop_ready (bisnp_ready),
      .pop_data  (head_word),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign bisnp_snp = '{
          opcode: head_word.opcode,
          tag: head_word.tag,
          addr: {head_word.host_line, LineOffsetWidth'(0)}
      };

  assign issued_valid = bisnp_valid && bisnp_ready;
  assign issued_slot = head_word.slot;

  // EGRESS ORDER
  // Egress sends in the order it takes snoops, and reports each one sent
  // without naming it, so the slots wait here in the same order.
  /* verilator lint_off PINCONNECTEMPTY */
  ak_fifo #(
      .WIDTH(SnoopSlotWidth),
      .DEPTH(DEPTH)
  ) u_in_egress (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issued_valid),
      .push_ready(wait_push_ready),
      .push_data (head_word.slot),
      .pop_valid (wait_valid),
      .pop_ready (bisnp_sent),
      .pop_data  (sent_slot),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign sent_valid     = bisnp_sent && wait_valid;
  assign queue_overflow = (stage_valid_q && !push_ready) || (issued_valid && !wait_push_ready);
  assign sent_unknown   = bisnp_sent && !wait_valid;

endmodule
