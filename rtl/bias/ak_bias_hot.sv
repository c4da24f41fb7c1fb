// Hot-page detector: counts atomics per page within a window and asks for host-to-device flips.
module ak_bias_hot
  import ak_pkg::*, ak_bias_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic [HotCountWidth-1:0] threshold,  // 0 turns the detector off
    input logic [ HotTimeWidth-1:0] window,

    // ATOMICS TO PAGES NOT KNOWN DEVICE-BIASED, lane 0 first
    input logic [NumLanes-1:0]                    feed_valid,
    input logic [NumLanes-1:0][PageAddrWidth-1:0] feed_page,

    // FLIP REQUEST, dropped unless accepted in its cycle
    output logic                     trigger_valid,
    output logic [PageAddrWidth-1:0] trigger_page,
    input  logic                     trigger_accept
);

  logic [   HotEntries-1:0]                    valid_q;
  logic [   HotEntries-1:0][PageAddrWidth-1:0] page_q;
  logic [   HotEntries-1:0][HotCountWidth-1:0] count_q;
  logic [   HotEntries-1:0][ HotTimeWidth-1:0] first_q;
  logic [   HotEntries-1:0]                    old_q;  // past its window, free for reuse
  logic [ HotTimeWidth-1:0]                    now_q;

  logic                                        trigger_valid_q;
  logic [PageAddrWidth-1:0]                    trigger_page_q;
  logic [HotIndexWidth-1:0]                    trigger_entry_q;

  function automatic logic [HotCountWidth-1:0] count_up(input logic [HotCountWidth-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // COMPARE STAGE
  // Both pages are compared with the 16 entries here and the results kept
  // for the count stage a cycle later. Entries written by the count stage in
  // this cycle are compared with that stage's pages instead, so a page
  // written last cycle still matches.
  logic [NumLanes-1:0]                    compare_valid_q;
  logic [NumLanes-1:0][PageAddrWidth-1:0] compare_page_q;
  logic [NumLanes-1:0][   HotEntries-1:0] compare_equal_q;
  logic [NumLanes-1:0][     NumLanes-1:0] compare_recent_q;
  logic                                   compare_same_q;
  logic [NumLanes-1:0][   HotEntries-1:0] write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid_q <= '0;
    end else begin
      compare_valid_q <= feed_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_page_q   <= '0;
      compare_same_q   <= 1'b0;
      compare_equal_q  <= '0;
      compare_recent_q <= '0;
    end else begin
      compare_page_q <= feed_page;
      compare_same_q <= feed_page[1] == feed_page[0];
      for (int lane = 0; lane < NumLanes; lane++) begin
        for (int entry = 0; entry < HotEntries; entry++) begin
          compare_equal_q[lane][entry] <= page_q[entry] == feed_page[lane];
        end
        for (int writer = 0; writer < NumLanes; writer++) begin
          compare_recent_q[lane][writer] <= compare_page_q[writer] == feed_page[lane];
        end
      end
    end
  end

  // AGE
  // Each entry's age is compared against the window one cycle ahead and the
  // result kept in old_q, which keeps the subtraction out of the counting
  // path and lets an entry left alone longer than the counter wraps still
  // read as old.
  logic [HotEntries-1:0] live;
  logic [HotEntries-1:0] old_next;

  always_comb begin
    for (int entry = 0; entry < HotEntries; entry++) begin
      live[entry] = valid_q[entry] && !old_q[entry];
      old_next[entry] = old_q[entry] || (HotTimeWidth'(now_q + 1'b1 - first_q[entry]) >= window);
    end
  end

  // FREE PICK
  // The lowest and second lowest free entries, so lane 1 can skip the one
  // lane 0 takes without a second search. Each bit looks at all lower bits
  // at once, which keeps the pick a tree rather than a chain over 16 entries.
  logic [HotEntries-1:0] free;
  logic [HotEntries-1:0] free_first;
  logic [HotEntries-1:0] free_rest;
  logic [HotEntries-1:0] free_second;

  always_comb begin
    free = ~live;
    for (int entry = 0; entry < HotEntries; entry++) begin
      free_first[entry] = free[entry] && ((free & HotEntries'((1 << entry) - 1)) == '0);
    end
    free_rest = free & ~free_first;
    for (int entry = 0; entry < HotEntries; entry++) begin
      free_second[entry] = free_rest[entry] && ((free_rest & HotEntries'((1 << entry) - 1)) == '0);
    end
  end

  // MATCH
  logic [NumLanes-1:0][HotEntries-1:0] match_entries;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int entry = 0; entry < HotEntries; entry++) begin
        if (write_q[0][entry] || write_q[1][entry]) begin
          match_entries[lane][entry] = valid_q[entry] &&
              (write_q[1][entry] ? compare_recent_q[lane][1] : compare_recent_q[lane][0]);
        end else begin
          match_entries[lane][entry] = valid_q[entry] && compare_equal_q[lane][entry];
        end
      end
    end
  end

  // LANE 0
  // A valid page sits in one entry only, so the matches are one-hot.
  logic                     match0;
  logic                     free0;
  logic [   HotEntries-1:0] select0;
  logic                     use0;
  logic [HotIndexWidth-1:0] entry0;
  logic [HotCountWidth-1:0] count0;
  logic                     restart0;

  always_comb begin
    logic [HotCountWidth-1:0] matched_count;
    matched_count = '0;
    entry0 = '0;
    match0 = |match_entries[0];
    free0 = |free_first;
    select0 = match0 ? match_entries[0] : free_first;
    use0 = compare_valid_q[0] && (match0 || free0);
    restart0 = !(match0 && |(match_entries[0] & live));
    for (int entry = 0; entry < HotEntries; entry++) begin
      if (match_entries[0][entry]) begin
        matched_count |= count_q[entry];
      end
      if (select0[entry]) begin
        entry0 |= HotIndexWidth'(entry);
      end
    end
    count0 = restart0 ? HotCountWidth'(1) : count_up(matched_count);
  end

  // LANE 1
  // A second atomic to lane 0's page in the same cycle has age 0. An entry
  // that lane 0 takes over for a new page is no longer free nor a match.
  logic                     same1;
  logic [   HotEntries-1:0] taken0;
  logic [   HotEntries-1:0] match1_entries;
  logic                     match1;
  logic [   HotEntries-1:0] free1_entries;
  logic                     free1;
  logic [   HotEntries-1:0] select1;
  logic                     use1;
  logic [HotIndexWidth-1:0] entry1;
  logic [HotCountWidth-1:0] count1;
  logic                     restart1;

  always_comb begin
    logic [HotCountWidth-1:0] matched_count;
    matched_count = '0;
    entry1 = '0;
    same1 = use0 && compare_same_q;
    taken0 = use0 ? select0 : '0;
    match1_entries = match_entries[1] & ~taken0;
    match1 = |match1_entries;
    free1_entries = |(free_first & taken0) ? free_second : free_first;
    free1 = |free1_entries;
    for (int entry = 0; entry < HotEntries; entry++) begin
      if (match1_entries[entry]) begin
        matched_count |= count_q[entry];
      end
    end
    if (same1) begin
      select1 = select0;
      use1 = compare_valid_q[1];
      restart1 = window == '0;
      count1 = restart1 ? HotCountWidth'(1) : count_up(count0);
    end else begin
      select1 = match1 ? match1_entries : free1_entries;
      use1 = compare_valid_q[1] && (match1 || free1);
      restart1 = !(match1 && |(match1_entries & live));
      count1 = restart1 ? HotCountWidth'(1) : count_up(matched_count);
    end
    for (int entry = 0; entry < HotEntries; entry++) begin
      if (select1[entry]) begin
        entry1 |= HotIndexWidth'(entry);
      end
    end
  end

  // WRITES
  logic [NumLanes-1:0][HotEntries-1:0] write;

  assign write[0] = use0 ? select0 : '0;
  assign write[1] = use1 ? select1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      write_q <= write;
    end
  end

  // TRIGGER
  // The new counts are compared with the threshold one cycle later. One flip
  // request a cycle, lane 0's page first. A page whose request is dropped
  // keeps its count and asks again at its next atomic.
  logic [NumLanes-1:0]                    counted_q;
  logic [NumLanes-1:0][HotCountWidth-1:0] counted_count_q;
  logic [NumLanes-1:0][PageAddrWidth-1:0] counted_page_q;
  logic [NumLanes-1:0][HotIndexWidth-1:0] counted_entry_q;
  logic                                   trigger0;
  logic                                   trigger1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_q <= '0;
    end else begin
      counted_q[0] <= use0 && !(same1 && use1);
      counted_q[1] <= use1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_count_q <= '0;
      counted_page_q  <= '0;
      counted_entry_q <= '0;
    end else begin
      counted_count_q[0] <= count0;
      counted_count_q[1] <= count1;
      counted_page_q[0]  <= compare_page_q[0];
      counted_page_q[1]  <= compare_page_q[1];
      counted_entry_q[0] <= entry0;
      counted_entry_q[1] <= entry1;
    end
  end

  assign trigger0 = counted_q[0] && (threshold != '0) && (counted_count_q[0] >= threshold);
  assign trigger1 = counted_q[1] && (threshold != '0) && (counted_count_q[1] >= threshold);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_valid_q <= 1'b0;
    end else begin
      trigger_valid_q <= trigger0 || trigger1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_page_q  <= '0;
      trigger_entry_q <= '0;
    end else begin
      trigger_page_q  <= trigger0 ? counted_page_q[0] : counted_page_q[1];
      trigger_entry_q <= trigger0 ? counted_entry_q[0] : counted_entry_q[1];
    end
  end

  assign trigger_valid = trigger_valid_q;
  assign trigger_page  = trigger_page_q;

  // ENTRY UPDATE
  logic accept_clear;

  assign accept_clear = trigger_valid_q && trigger_accept && valid_q[trigger_entry_q] &&
      (page_q[trigger_entry_q] == trigger_page_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      old_q   <= '0;
      now_q   <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      old_q <= old_next;
      for (int entry = 0; entry < HotEntries; entry++) begin
        // A restarted count is one cycle old in the next cycle
        if ((write[0][entry] && restart0) || (write[1][entry] && restart1)) begin
          old_q[entry] <= window <= HotTimeWidth'(1);
        end
        if (write[0][entry] || write[1][entry]) begin
          valid_q[entry] <= 1'b1;
        end
      end
      // An accepted page is being flipped and stops counting, unless a lane
      // took its entry over for another page in the same cycle.
      if (accept_clear &&
          !(write[0][trigger_entry_q] && (compare_page_q[0] != trigger_page_q)) &&
          !(write[1][trigger_entry_q] && (compare_page_q[1] != trigger_page_q))) begin
        valid_q[trigger_entry_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_q  <= '0;
      count_q <= '0;
      first_q <= '0;
    end else begin
      for (int entry = 0; entry < HotEntries; entry++) begin
        if (write[1][entry]) begin
          page_q[entry]  <= compare_page_q[1];
          count_q[entry] <= count1;
        end else if (write[0][entry]) begin
          page_q[entry]  <= compare_page_q[0];
          count_q[entry] <= count0;
        end
        if (write[1][entry] && restart1) begin
          first_q[entry] <= now_q;
        end else if (write[0][entry] && restart0) begin
          first_q[entry] <= now_q;
        end
      end
    end
  end

endmodule
