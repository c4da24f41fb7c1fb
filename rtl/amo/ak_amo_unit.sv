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

  // Every accepted op owns a result slot until it leaves the queue, which
  // keeps the line buffer and egress readies off the slot count. Five ops
  // sit between the issue port and a freed slot at full rate, and the other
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

  typedef struct packed {
    logic [EntryWidth-1:0]   entry;
    source_e                 source;
    logic [HostTagWidth-1:0] tag;
    logic                    wrote;
    logic                    poison;
  } slot_t;

  // A line write chosen one cycle ahead of the line buffer
  typedef struct packed {
    logic                      valid;
    logic                      direct;  // the merge output, not yet in its slot
    logic [SlotIndexWidth-1:0] slot;
    logic [EntryWidth-1:0]     entry;
  } write_pick_t;

  // ISSUE AND LAUNCH
  logic                                                issue_fire;
  logic                                                skid_valid_q;
  amo_issue_t                                          skid_issue_q;
  logic                                                launch_valid_q;
  amo_issue_t                                          launch_issue_q;
  logic        [    EntryWidth-1:0]                    operand_entry_q;
  logic                                                forward_hazard;
  logic                                                launch;
  logic                                                launch_free;
  logic                                                next_read_valid;
  logic        [     BankWidth-1:0]                    next_read_bank;
  logic        [     SlotWidth-1:0]                    slots_used_q;

  // READ STAGE
  logic                                                read_valid_q;
  amo_issue_t                                          read_issue_q;
  logic                                                merge_hit;
  logic        [  ForwardSlots-1:0]                    forward_hit;
  logic        [     LineWidth-1:0]                    forward_line;
  logic                                                forward_poison;
  logic        [     LineWidth-1:0]                    read_line;
  op_info_t                                            read_info;
  logic        [  AmoDataWidth-1:0]                    read_old;
  logic        [      AluWidth-1:0]                    read_alu_a;
  logic        [      AluWidth-1:0]                    read_alu_b;
  logic        [  AmoDataWidth-1:0]                    read_swap;
  logic        [  AmoDataWidth-1:0]                    read_compare;

  // EXECUTE STAGE
  logic                                                exec_valid_q;
  op_info_t                                            exec_info_q;
  logic        [     LineWidth-1:0]                    exec_line_q;
  logic        [  AmoDataWidth-1:0]                    exec_old_q;
  logic        [      AluWidth-1:0]                    exec_alu_a_q;
  logic        [      AluWidth-1:0]                    exec_alu_b_q;
  logic        [  AmoDataWidth-1:0]                    exec_swap_q;
  logic        [  AmoDataWidth-1:0]                    exec_compare_q;
  logic        [      AluWidth-1:0]                    exec_sum;
  logic                                                exec_keep_old;
  logic        [     LineBytes-1:0]                    exec_byte_enable;
  logic                                                exec_wrote;

  // MERGE STAGE
  logic                                                merge_valid_q;
  op_id_t                                              merge_id_q;
  amo_op_e                                             merge_op_q;
  amo_size_e                                           merge_size_q;
  logic        [     LineWidth-1:0]                    merge_line_q;
  logic        [  AmoDataWidth-1:0]                    merge_old_q;
  logic        [      AluWidth-1:0]                    merge_sum_q;
  logic        [      AluWidth-1:0]                    merge_alu_a_q;
  logic        [      AluWidth-1:0]                    merge_alu_b_q;
  logic                                                merge_keep_old_q;
  logic        [  AmoDataWidth-1:0]                    merge_swap_q;
  logic        [     LineBytes-1:0]                    merge_byte_enable_q;
  logic                                                merge_wrote_q;
  logic        [     LineWidth-1:0]                    merged_line;
  result_t                                             merge_result;

  // FORWARDING SLOTS (0 is the newest)
  logic        [  ForwardSlots-1:0]                    forward_valid_q;
  logic        [  ForwardSlots-1:0][LineAddrWidth-1:0] forward_addr_q;
  logic        [  ForwardSlots-1:0][    LineWidth-1:0] forward_data_q;
  logic        [  ForwardSlots-1:0]                    forward_poison_q;

  // RESULT SLOTS (the oldest is head_q)
  slot_t       [    QueueDepth-1:0]                    slot_q;
  logic        [    QueueDepth-1:0][ AmoDataWidth-1:0] slot_old_q;
  logic        [    QueueDepth-1:0][    LineWidth-1:0] slot_line_q;
  logic        [    QueueDepth-1:0]                    slot_valid_q;
  logic        [    QueueDepth-1:0]                    slot_written_q;  // nothing left to write
  logic        [    QueueDepth-1:0]                    slot_sent_q;  // old value taken
  logic        [SlotIndexWidth-1:0]                    head_q;
  logic        [SlotIndexWidth-1:0]                    tail_q;
  logic        [SlotIndexWidth-1:0]                    value_q;  // oldest unsent value
  logic        [     SlotWidth-1:0]                    queue_count;
  logic                                                queue_push_ready;
  logic                                                queue_pop;
  logic                                                done_valid_q;
  amo_done_t                                           done_q;

  // LINE WRITE
  logic        [    QueueDepth-1:0][   EntryWidth-1:0] slot_entry;
  logic        [    QueueDepth-1:0]                    write_pending;
  logic                                                merge_pending;
  logic                                                exec_pending;
  logic        [SlotIndexWidth-1:0]                    exec_slot;
  write_pick_t                                         stay_pick;
  write_pick_t                                         move_pick;
  write_pick_t                                         stay_pick_q;  // launch holds
  write_pick_t                                         move_pick_q;  // launch reloads
  write_pick_t                                         held_pick_q;
  logic                                                held_q;
  logic                                                moved_q;
  write_pick_t                                         write_out;
  logic                                                write_fire;

  // OLD VALUE
  logic                                                value_direct;
  logic                                                value_fire;

  // ISSUE AND LAUNCH
  // The issue goes into the launch register, or into the skid register when
  // the launch register holds an op that cannot leave. The line and operand
  // reads come straight from the launch register, so nothing between the
  // tracker and the line buffer arbitration is combinational.
  assign amo.issue_ready = !skid_valid_q && (slots_used_q < SlotWidth'(QueueDepth));
  assign issue_fire = amo.issue_valid && amo.issue_ready;

  // A forwarded op must not reach extraction while its predecessor is
  // still in the execute stage.
  assign forward_hazard = launch_issue_q.forward && read_valid_q &&
      (read_issue_q.line == launch_issue_q.line);
  assign launch = launch_valid_q && (launch_issue_q.forward ? !forward_hazard : line_rd.req_ready);
  assign launch_free = !launch_valid_q || launch;

  assign line_rd.req_valid = launch_valid_q && !launch_issue_q.forward;
  assign line_rd.req_entry = launch_issue_q.entry;

  // The operand port never refuses, so the launch register reads it every
  // cycle and the read stage uses the data of the cycle it launched. The
  // address has a register of its own that loads only with a new op, which
  // keeps the operand macros' address pins off the line request.
  assign operand_rd.req_valid = launch_valid_q;
  assign operand_rd.req_entry = operand_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_q   <= 1'b0;
      launch_valid_q <= 1'b0;
      read_valid_q   <= 1'b0;
    end else begin
      if (launch_free) begin
        launch_valid_q <= skid_valid_q || issue_fire;
        skid_valid_q   <= 1'b0;
      end else begin
        skid_valid_q <= skid_valid_q || issue_fire;
      end
      read_valid_q <= launch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_issue_q    <= '0;
      launch_issue_q  <= '0;
      operand_entry_q <= '0;
      read_issue_q    <= '0;
    end else begin
      if (!skid_valid_q) begin
        skid_issue_q <= amo.issue;
      end
      if (launch_free) begin
        launch_issue_q <= skid_valid_q ? skid_issue_q : amo.issue;
      end
      if (launch_free && (skid_valid_q || issue_fire)) begin
        operand_entry_q <= skid_valid_q ? skid_issue_q.entry : amo.issue.entry;
      end
      if (launch) begin
        read_issue_q <= launch_issue_q;
      end
    end
  end

  // Line read of the next cycle when the launch register reloads
  always_comb begin
    if (skid_valid_q) begin
      next_read_valid = !skid_issue_q.forward;
      next_read_bank  = skid_issue_q.entry[BankWidth-1:0];
    end else begin
      next_read_valid = issue_fire && !amo.issue.forward;
      next_read_bank  = amo.issue.entry[BankWidth-1:0];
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
    if (!rst_n) begin
      exec_info_q <= '0;
    end else if (read_valid_q) begin
      exec_info_q <= read_info;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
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
      .compare_value(exec_compare_q),
      .sum          (exec_sum),
      .keep_old     (exec_keep_old),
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
    if (!rst_n) begin
      merge_id_q       <= '0;
      merge_op_q       <= AmoAdd;
      merge_size_q     <= AmoSize32;
      merge_keep_old_q <= 1'b0;
      merge_wrote_q    <= 1'b0;
    end else if (exec_valid_q) begin
      merge_id_q       <= exec_info_q.id;
      merge_op_q       <= exec_info_q.op;
      merge_size_q     <= exec_info_q.size;
      merge_keep_old_q <= exec_keep_old;
      merge_wrote_q    <= exec_wrote;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_valid_q) begin
      merge_line_q        <= exec_line_q;
      merge_old_q         <= exec_old_q;
      merge_sum_q         <= exec_sum;
      merge_alu_a_q       <= exec_alu_a_q;
      merge_alu_b_q       <= exec_alu_b_q;
      merge_swap_q        <= exec_swap_q;
      merge_byte_enable_q <= exec_byte_enable;
    end
  end

  // MERGE STAGE
  ak_amo_merge u_merge (
      .op         (merge_op_q),
      .size       (merge_size_q),
      .sum        (merge_sum_q),
      .alu_a      (merge_alu_a_q),
      .alu_b      (merge_alu_b_q),
      .keep_old   (merge_keep_old_q),
      .swap_value (merge_swap_q),
      .line       (merge_line_q),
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
    if (!rst_n) begin
      forward_addr_q   <= '0;
      forward_poison_q <= '0;
    end else if (merge_valid_q) begin
      forward_addr_q[0]   <= merge_id_q.line;
      forward_poison_q[0] <= merge_id_q.poison;
      for (int s = 1; s < ForwardSlots; s++) begin
        forward_addr_q[s]   <= forward_addr_q[s-1];
        forward_poison_q[s] <= forward_poison_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid_q) begin
      forward_data_q[0] <= merged_line;
      for (int s = 1; s < ForwardSlots; s++) begin
        forward_data_q[s] <= forward_data_q[s-1];
      end
    end
  end

  // LINE WRITE
  // The write of each cycle is chosen in the cycle before, once for each
  // line read that the next cycle can bring, from the slots, the merge
  // output and the execute stage, whose line is then taken straight from
  // the merge stage. A write in the bank of the unit's own read loses that
  // bank and is then held, so it is offered only when no other write can go.
  function automatic write_pick_t oldest_write(
      logic [QueueDepth-1:0] pending, logic [QueueDepth-1:0][EntryWidth-1:0] entries,
      logic [SlotIndexWidth-1:0] head, logic merge_ready, logic [EntryWidth-1:0] merge_entry,
      logic [SlotIndexWidth-1:0] merge_slot, logic exec_ready, logic [EntryWidth-1:0] exec_entry,
      logic [SlotIndexWidth-1:0] next_slot, logic read_valid, logic [BankWidth-1:0] read_bank);
    write_pick_t                      clear_pick;
    write_pick_t                      any_pick;
    logic        [SlotIndexWidth-1:0] slot;

    // Youngest first, so the oldest candidate is taken last
    any_pick.valid   = exec_ready;
    any_pick.direct  = 1'b1;
    any_pick.slot    = next_slot;
    any_pick.entry   = exec_entry;
    clear_pick       = any_pick;
    clear_pick.valid = exec_ready && !(read_valid && exec_entry[BankWidth-1:0] == read_bank);
    if (merge_ready) begin
      any_pick.valid  = 1'b1;
      any_pick.direct = 1'b0;
      any_pick.slot   = merge_slot;
      any_pick.entry  = merge_entry;
      if (!(read_valid && merge_entry[BankWidth-1:0] == read_bank)) begin
        clear_pick = any_pick;
      end
    end
    for (int age = QueueDepth - 1; age >= 0; age--) begin
      slot = head + SlotIndexWidth'(age);
      if (pending[slot]) begin
        any_pick.valid  = 1'b1;
        any_pick.direct = 1'b0;
        any_pick.slot   = slot;
        any_pick.entry  = entries[slot];
        if (!(read_valid && entries[slot][BankWidth-1:0] == read_bank)) begin
          clear_pick = any_pick;
        end
      end
    end
    return clear_pick.valid ? clear_pick : any_pick;
  endfunction

  // The write on offer now is left out, because it either leaves now or is
  // held and offered again.
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      slot_entry[slot] = slot_q[slot].entry;
      write_pending[slot] = slot_valid_q[slot] && !slot_written_q[slot] &&
          !(write_out.valid && write_out.slot == SlotIndexWidth'(slot));
    end
  end

  assign merge_pending = merge_valid_q && merge_wrote_q && !write_out.direct;
  assign exec_pending = exec_valid_q && exec_wrote;
  assign exec_slot = tail_q + SlotIndexWidth'(merge_valid_q);

  assign stay_pick = oldest_write(
      write_pending,
      slot_entry,
      head_q,
      merge_pending,
      merge_id_q.entry,
      tail_q,
      exec_pending,
      exec_info_q.id.entry,
      exec_slot,
      line_rd.req_valid,
      line_rd.req_entry[BankWidth-1:0]
  );
  assign move_pick = oldest_write(
      write_pending,
      slot_entry,
      head_q,
      merge_pending,
      merge_id_q.entry,
      tail_q,
      exec_pending,
      exec_info_q.id.entry,
      exec_slot,
      next_read_valid,
      next_read_bank
  );

  assign write_out = held_q ? held_pick_q : moved_q ? move_pick_q : stay_pick_q;

  assign line_wr.valid = write_out.valid;
  assign line_wr.entry = write_out.entry;
  assign line_wr.data = write_out.direct ? merged_line : slot_line_q[write_out.slot];
  assign write_fire = line_wr.valid && line_wr.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stay_pick_q.valid <= 1'b0;
      move_pick_q.valid <= 1'b0;
      held_q            <= 1'b0;
      moved_q           <= 1'b0;
    end else begin
      stay_pick_q.valid <= stay_pick.valid;
      move_pick_q.valid <= move_pick.valid;
      held_q            <= line_wr.valid && !line_wr.ready;
      moved_q           <= launch_free;
    end
  end

  // A held write has reached its slot by the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stay_pick_q.direct <= 1'b0;
      stay_pick_q.slot   <= '0;
      stay_pick_q.entry  <= '0;
      move_pick_q.direct <= 1'b0;
      move_pick_q.slot   <= '0;
      move_pick_q.entry  <= '0;
      held_pick_q        <= '0;
    end else begin
      stay_pick_q.direct <= stay_pick.direct;
      stay_pick_q.slot   <= stay_pick.slot;
      stay_pick_q.entry  <= stay_pick.entry;
      move_pick_q.direct <= move_pick.direct;
      move_pick_q.slot   <= move_pick.slot;
      move_pick_q.entry  <= move_pick.entry;
      held_pick_q.valid  <= write_out.valid;
      held_pick_q.direct <= 1'b0;
      held_pick_q.slot   <= write_out.slot;
      held_pick_q.entry  <= write_out.entry;
    end
  end

  // OLD VALUE
  // Old values leave in issue order from their own pointer, straight from
  // the merge stage when every older one has left. A slot leaves the queue
  // only on registered flags, so neither output ready reaches the head
  // pointer in the same cycle.
  assign value_direct = merge_valid_q && (value_q == tail_q);

  always_comb begin
    if (value_direct) begin
      old_value.valid      = 1'b1;
      old_value.rsp.source = merge_result.source;
      old_value.rsp.tag    = merge_result.tag;
      old_value.rsp.data   = merge_result.old_value;
      old_value.rsp.poison = merge_result.poison;
    end else begin
      old_value.valid      = slot_valid_q[value_q] && !slot_sent_q[value_q];
      old_value.rsp.source = slot_q[value_q].source;
      old_value.rsp.tag    = slot_q[value_q].tag;
      old_value.rsp.data   = slot_old_q[value_q];
      old_value.rsp.poison = slot_q[value_q].poison;
    end
  end

  assign value_fire = old_value.valid && old_value.ready;

  // RESULT SLOTS
  assign queue_push_ready = queue_count != SlotWidth'(QueueDepth);
  assign queue_pop = slot_valid_q[head_q] && slot_written_q[head_q] && slot_sent_q[head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_written_q <= '0;
      slot_sent_q    <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      value_q        <= '0;
      queue_count    <= '0;
      slots_used_q   <= '0;
      done_valid_q   <= 1'b0;
    end else begin
      // The output flags come after the merge, which they may overrule.
      if (merge_valid_q) begin
        slot_valid_q[tail_q]   <= 1'b1;
        slot_written_q[tail_q] <= !merge_wrote_q;
        slot_sent_q[tail_q]    <= 1'b0;
        tail_q                 <= tail_q + 1'b1;
      end
      if (write_fire) begin
        slot_written_q[write_out.slot] <= 1'b1;
      end
      if (value_fire) begin
        slot_sent_q[value_q] <= 1'b1;
        value_q              <= value_q + 1'b1;
      end
      if (queue_pop) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= head_q + 1'b1;
      end
      queue_count  <= queue_count + SlotWidth'(merge_valid_q) - SlotWidth'(queue_pop);
      slots_used_q <= slots_used_q + SlotWidth'(issue_fire) - SlotWidth'(queue_pop);
      done_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (merge_valid_q) begin
      slot_q[tail_q].entry  <= merge_result.entry;
      slot_q[tail_q].source <= merge_result.source;
      slot_q[tail_q].tag    <= merge_result.tag;
      slot_q[tail_q].wrote  <= merge_result.wrote;
      slot_q[tail_q].poison <= merge_result.poison;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid_q) begin
      slot_old_q[tail_q]  <= merge_result.old_value;
      slot_line_q[tail_q] <= merge_result.line;
    end
  end

  // Done is registered to keep the output readies off the tracker paths. It
  // is sent only once both outputs were taken, so the line is in its slot
  // before the tracker queues the memory write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (queue_pop) begin
      done_q.entry  <= slot_q[head_q].entry;
      done_q.wrote  <= slot_q[head_q].wrote;
      done_q.poison <= slot_q[head_q].poison;
    end
  end

  assign amo.done_valid = done_valid_q;
  assign amo.done = done_q;

endmodule
