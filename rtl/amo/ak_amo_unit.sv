// Pipelined atomic execution unit with a same-line forwarding path.
module ak_amo_unit
  import ak_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          ak_amo_if.unit        amo,
          ak_lbuf_rd_if.client  line_rd,
          ak_lbuf_wr_if.client  line_wr,
          ak_opbuf_rd_if.client operand_rd,
          ak_amo_rsp_if.src     old_value
);

  localparam int unsigned AluWidth = AmoDataWidth / 2;
  localparam int unsigned ForwardSlots = 2;

  // Every accepted op owns a result slot until its done has been sent, which
  // keeps the line buffer and egress readies off the slot count. Five ops sit
  // between the issue port and a freed slot at full rate, and the other
  // slots cover line writes that wait for a free bank.
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned SlotWidth = $clog2(QueueDepth + 1);
  localparam int unsigned SlotIndexWidth = $clog2(QueueDepth);

  // The line buffer selects its bank with the low entry bits.
  localparam int unsigned BankWidth = 3;

  localparam int unsigned WordIndexWidth = LineOffsetWidth - 2;

  if ((QueueDepth & (QueueDepth - 1)) != 0) begin : g_bad_depth
    $error("ak_amo_unit: QueueDepth must be a power of two for the slot pointers");
  end

  typedef struct packed {
    logic [EntryWidth-1:0]    entry;
    source_e                  source;
    logic [HostTagWidth-1:0]  tag;
    logic [LineAddrWidth-1:0] line;
    logic                     poison;
  } op_id_t;

  typedef struct packed {
    op_id_t                    id;
    logic [WordIndexWidth-1:0] word_index;
    amo_op_e                   op;
    amo_size_e                 size;
  } op_info_t;

  typedef struct packed {
    logic [EntryWidth-1:0]   entry;
    source_e                 source;
    logic [HostTagWidth-1:0] tag;
    logic                    wrote;
    logic                    poison;
    logic [AmoDataWidth-1:0] old_value;
    logic [LineWidth-1:0]    line;
  } result_t;

  // LAUNCH
  logic                                               issue_fire;
  logic                                               hold_valid_q;
  amo_issue_t                                         hold_issue_q;
  logic                                               candidate_valid;
  amo_issue_t                                         candidate;
  logic                                               forward_hazard;
  logic                                               launch;
  logic       [     SlotWidth-1:0]                    slots_used_q;

  // READ STAGE
  logic                                               read_valid_q;
  amo_issue_t                                         read_issue_q;
  logic                                               merge_hit;
  logic       [  ForwardSlots-1:0]                    forward_hit;
  logic       [     LineWidth-1:0]                    forward_line;
  logic                                               forward_poison;
  logic       [     LineWidth-1:0]                    read_line;
  op_info_t                                           read_info;
  logic       [  AmoDataWidth-1:0]                    read_old;
  logic       [      AluWidth-1:0]                    read_alu_a;
  logic       [      AluWidth-1:0]                    read_alu_b;
  logic       [  AmoDataWidth-1:0]                    read_swap;
  logic       [  AmoDataWidth-1:0]                    read_compare;

  // EXECUTE STAGE
  logic                                               exec_valid_q;
  op_info_t                                           exec_info_q;
  logic       [     LineWidth-1:0]                    exec_line_q;
  logic       [  AmoDataWidth-1:0]                    exec_old_q;
  logic       [      AluWidth-1:0]                    exec_alu_a_q;
  logic       [      AluWidth-1:0]                    exec_alu_b_q;
  logic       [  AmoDataWidth-1:0]                    exec_swap_q;
  logic       [  AmoDataWidth-1:0]                    exec_compare_q;
  logic       [  AmoDataWidth-1:0]                    exec_new_lane;
  logic       [     LineBytes-1:0]                    exec_byte_enable;
  logic                                               exec_wrote;

  // MERGE STAGE
  logic                                               merge_valid_q;
  op_id_t                                             merge_id_q;
  logic       [     LineWidth-1:0]                    merge_line_q;
  logic       [  AmoDataWidth-1:0]                    merge_old_q;
  logic       [  AmoDataWidth-1:0]                    merge_new_lane_q;
  logic       [     LineBytes-1:0]                    merge_byte_enable_q;
  logic                                               merge_wrote_q;
  logic       [     LineWidth-1:0]                    merged_line;
  result_t                                            merge_result;

  // FORWARDING SLOTS (0 is the newest)
  logic       [  ForwardSlots-1:0]                    forward_valid_q;
  logic       [  ForwardSlots-1:0][LineAddrWidth-1:0] forward_addr_q;
  logic       [  ForwardSlots-1:0][    LineWidth-1:0] forward_data_q;
  logic       [  ForwardSlots-1:0]                    forward_poison_q;

  // RESULT SLOTS (the oldest is head_q)
  result_t    [    QueueDepth-1:0]                    slot_q;
  logic       [    QueueDepth-1:0]                    slot_valid_q;
  logic       [    QueueDepth-1:0]                    slot_written_q;  // nothing left to write
  logic       [SlotIndexWidth-1:0]                    head_q;
  logic       [SlotIndexWidth-1:0]                    tail_q;
  logic       [    QueueDepth-1:0]                    write_pending;
  logic       [    QueueDepth-1:0]                    write_clear;  // pending, bank not read now
  logic                                               write_pick_valid;
  logic       [SlotIndexWidth-1:0]                    write_pick;
  logic                                               write_held_q;
  logic       [SlotIndexWidth-1:0]                    write_held_slot_q;
  logic                                               write_fire;
  logic                                               queue_push_ready;
  logic                                               queue_pop_valid;
  logic                                               queue_pop;
  logic       [     SlotWidth-1:0]                    queue_count;
  logic                                               value_sent_q;
  logic                                               write_done;
  logic                                               value_done;
  logic                                               done_valid_q;
  amo_done_t                                          done_q;

  // ISSUE AND LAUNCH
  // An op that cannot launch waits in the hold register. That happens when
  // the line buffer refuses its read, or when a forwarded op would reach
  // extraction while its predecessor is still in the execute stage.
  assign amo.issue_ready = !hold_valid_q && (slots_used_q < SlotWidth'(QueueDepth));
  assign issue_fire = amo.issue_valid && amo.issue_ready;

  assign candidate_valid = hold_valid_q || issue_fire;
  assign candidate = hold_valid_q ? hold_issue_q : amo.issue;
  assign forward_hazard = candidate.forward && read_valid_q &&
      (read_issue_q.line == candidate.line);
  assign launch = candidate_valid && (candidate.forward ? !forward_hazard : line_rd.req_ready);

  assign line_rd.req_valid = candidate_valid && !candidate.forward;
  assign line_rd.req_entry = candidate.entry;

  // The operand port never refuses, so it is read for every candidate and
  // the data of the launched one is used.
  assign operand_rd.req_valid = candidate_valid;
  assign operand_rd.req_entry = candidate.entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= candidate_valid && !launch;
      read_valid_q <= launch;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      hold_issue_q <= amo.issue;
    end
    if (launch) begin
      read_issue_q <= candidate;
    end
  end

  // READ STAGE
  assign merge_hit = merge_valid_q && (merge_id_q.line == read_issue_q.line);

  always_comb begin
    for (int s = 0; s < ForwardSlots; s++) begin
      forward_hit[s] = forward_valid_q[s] && (forward_addr_q[s] == read_issue_q.line);
    end
  end

  // Newest source wins: the merge output, then slot 0, then slot 1.
  always_comb begin
    forward_line   = forward_data_q[ForwardSlots-1];
    forward_poison = forward_poison_q[ForwardSlots-1];
    for (int s = ForwardSlots - 2; s >= 0; s--) begin
      if (forward_hit[s]) begin
        forward_line   = forward_data_q[s];
        forward_poison = forward_poison_q[s];
      end
    end
    if (merge_hit) begin
      forward_line   = merged_line;
      forward_poison = merge_id_q.poison;
    end
  end

  assign read_line = read_issue_q.forward ? forward_line : line_rd.rsp_data;

  always_comb begin
    read_info.id.entry   = read_issue_q.entry;
    read_info.id.source  = read_issue_q.source;
    read_info.id.tag     = read_issue_q.tag;
    read_info.id.line    = read_issue_q.line;
    read_info.id.poison  = read_issue_q.line_poison || (read_issue_q.forward && forward_poison);
    read_info.word_index = read_issue_q.offset[LineOffsetWidth-1:2];
    read_info.op         = read_issue_q.op;
    read_info.size       = read_issue_q.size;
  end

  ak_amo_extract u_extract (
      .line         (read_line),
      .operand      (operand_rd.rsp_data),
      .word_index   (read_issue_q.offset[LineOffsetWidth-1:2]),
      .size         (read_issue_q.size),
      .op           (read_issue_q.op),
      .old_value    (read_old),
      .alu_a        (read_alu_a),
      .alu_b        (read_alu_b),
      .swap_value   (read_swap),
      .compare_value(read_compare)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_valid_q <= 1'b0;
    end else begin
      exec_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      exec_info_q    <= read_info;
      exec_line_q    <= read_line;
      exec_old_q     <= read_old;
      exec_alu_a_q   <= read_alu_a;
      exec_alu_b_q   <= read_alu_b;
      exec_swap_q    <= read_swap;
      exec_compare_q <= read_compare;
    end
  end

  // EXECUTE STAGE
  ak_amo_alu u_alu (
      .op           (exec_info_q.op),
      .size         (exec_info_q.size),
      .word_index   (exec_info_q.word_index),
      .poison       (exec_info_q.id.poison),
      .alu_a        (exec_alu_a_q),
      .alu_b        (exec_alu_b_q),
      .old_value    (exec_old_q),
      .swap_value   (exec_swap_q),
      .compare_value(exec_compare_q),
      .new_lane     (exec_new_lane),
      .byte_enable  (exec_byte_enable),
      .wrote        (exec_wrote)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= exec_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_valid_q) begin
      merge_id_q          <= exec_info_q.id;
      merge_line_q        <= exec_line_q;
      merge_old_q         <= exec_old_q;
      merge_new_lane_q    <= exec_new_lane;
      merge_byte_enable_q <= exec_byte_enable;
      merge_wrote_q       <= exec_wrote;
    end
  end

  // MERGE STAGE
  ak_amo_merge u_merge (
      .line       (merge_line_q),
      .new_lane   (merge_new_lane_q),
      .byte_enable(merge_byte_enable_q),
      .merged     (merged_line)
  );

  always_comb begin
    merge_result.entry     = merge_id_q.entry;
    merge_result.source    = merge_id_q.source;
    merge_result.tag       = merge_id_q.tag;
    merge_result.wrote     = merge_wrote_q;
    merge_result.poison    = merge_id_q.poison;
    merge_result.old_value = merge_id_q.poison ? '0 : merge_old_q;
    merge_result.line      = merged_line;
  end

  // FORWARDING SLOTS
  // Every finished op is kept, unchanged lines included, because a forwarded
  // successor may still be on its way. Two slots are enough: the tracker
  // issues at most one other op between an atomic and its successor.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_valid_q <= '0;
    end else if (merge_valid_q) begin
      forward_valid_q <= {forward_valid_q[ForwardSlots-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid_q) begin
      forward_addr_q[0]   <= merge_id_q.line;
      forward_data_q[0]   <= merged_line;
      forward_poison_q[0] <= merge_id_q.poison;
      for (int s = 1; s < ForwardSlots; s++) begin
        forward_addr_q[s]   <= forward_addr_q[s-1];
        forward_data_q[s]   <= forward_data_q[s-1];
        forward_poison_q[s] <= forward_poison_q[s-1];
      end
    end
  end

  // RESULT SLOTS
  // Old values and done leave in issue order, line writes in any order. A
  // write outside the bank of this cycle's line read is preferred, because
  // the two would compete for the bank and a refused read stalls the unit.
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      write_pending[slot] = slot_valid_q[slot] && !slot_written_q[slot];
      write_clear[slot] = write_pending[slot] && !(line_rd.req_valid &&
          slot_q[slot].entry[BankWidth-1:0] == line_rd.req_entry[BankWidth-1:0]);
    end
  end

  // Refused write again, else the oldest clear slot, else the oldest pending one
  always_comb begin
    logic                      clear_found;
    logic [SlotIndexWidth-1:0] clear_slot;
    logic                      pending_found;
    logic [SlotIndexWidth-1:0] pending_slot;

    clear_found   = 1'b0;
    clear_slot    = head_q;
    pending_found = 1'b0;
    pending_slot  = head_q;
    for (int age = QueueDepth - 1; age >= 0; age--) begin
      if (write_clear[head_q+SlotIndexWidth'(age)]) begin
        clear_found = 1'b1;
        clear_slot  = head_q + SlotIndexWidth'(age);
      end
      if (write_pending[head_q+SlotIndexWidth'(age)]) begin
        pending_found = 1'b1;
        pending_slot  = head_q + SlotIndexWidth'(age);
      end
    end

    if (write_held_q) begin
      write_pick_valid = 1'b1;
      write_pick       = write_held_slot_q;
    end else begin
      write_pick_valid = pending_found;
      write_pick       = clear_found ? clear_slot : pending_slot;
    end
  end

  assign write_fire           = line_wr.valid && line_wr.ready;
  assign queue_pop_valid      = slot_valid_q[head_q];
  assign queue_push_ready     = queue_count != SlotWidth'(QueueDepth);

  // OUTPUTS
  assign line_wr.valid        = write_pick_valid;
  assign line_wr.entry        = slot_q[write_pick].entry;
  assign line_wr.data         = slot_q[write_pick].line;

  assign old_value.valid      = queue_pop_valid && !value_sent_q;
  assign old_value.rsp.source = slot_q[head_q].source;
  assign old_value.rsp.tag    = slot_q[head_q].tag;
  assign old_value.rsp.data   = slot_q[head_q].old_value;
  assign old_value.rsp.poison = slot_q[head_q].poison;

  assign write_done           = slot_written_q[head_q] || (write_fire && write_pick == head_q);
  assign value_done           = value_sent_q || old_value.ready;
  assign queue_pop            = queue_pop_valid && write_done && value_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_written_q <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      queue_count    <= '0;
      write_held_q   <= 1'b0;
      value_sent_q   <= 1'b0;
      slots_used_q   <= '0;
      done_valid_q   <= 1'b0;
    end else begin
      if (merge_valid_q) begin
        slot_valid_q[tail_q]   <= 1'b1;
        slot_written_q[tail_q] <= !merge_wrote_q;
        tail_q                 <= tail_q + 1'b1;
      end
      if (write_fire) begin
        slot_written_q[write_pick] <= 1'b1;
      end
      if (queue_pop) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= head_q + 1'b1;
      end
      queue_count  <= queue_count + SlotWidth'(merge_valid_q) - SlotWidth'(queue_pop);
      write_held_q <= line_wr.valid && !line_wr.ready;
      value_sent_q <= !queue_pop && (value_sent_q || (old_value.valid && old_value.ready));
      slots_used_q <= slots_used_q + SlotWidth'(issue_fire) - SlotWidth'(done_valid_q);
      done_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid_q) begin
      slot_q[tail_q] <= merge_result;
    end
    if (line_wr.valid) begin
      write_held_slot_q <= write_pick;
    end
  end

  // Done is registered to keep the output readies off the tracker paths. It
  // is sent only once both outputs were taken, so the line is in its slot
  // before the tracker queues the memory write.
  always_ff @(posedge clk) begin
    if (queue_pop) begin
      done_q.entry  <= slot_q[head_q].entry;
      done_q.wrote  <= slot_q[head_q].wrote;
      done_q.poison <= slot_q[head_q].poison;
    end
  end

  assign amo.done_valid = done_valid_q;
  assign amo.done = done_q;

endmodule
