// Assertions on the snoop filter handshakes, set hazard and lock table.
module ak_snoop_filter_chk
  import ak_pkg::*, ak_filter_pkg::*;
#(
    parameter  int unsigned FILTER_SETS = 4096,
    parameter  int unsigned TRACKERS    = 256,
    localparam int unsigned SetBits     = set_bits(FILTER_SETS),
    localparam int unsigned InFlight    = NumPassLanes * StagesInFlight
) (
    input logic clk,
    input logic rst_n,

    // PASSES AND RESULTS
    input logic           [      FilterBanks-1:0] pass_valid,
    input logic           [      FilterBanks-1:0] pass_ready,
    input filter_pass_t   [      FilterBanks-1:0] pass,
    input logic           [FilterResultPorts-1:0] result_valid,
    input filter_result_t [FilterResultPorts-1:0] result,
    input logic                                   init_done,

    // PIPELINE
    input logic        [   InFlight-1:0]              flight_valid,
    input logic        [   InFlight-1:0][SetBits-1:0] flight_set,
    input logic        [FilterBanks-1:0]              read_en,
    input logic        [FilterBanks-1:0]              write_en,
    input logic        [LockEntries-1:0]              lock_valid,
    input logic        [LockEntries-1:0][SetBits-1:0] lock_set,
    input lock_state_e [LockEntries-1:0]              lock_state,

    // SET INVALIDATION AND ERROR LOG
    input logic                            setinv_req_valid,
    input logic                            setinv_req_ready,
    input setinv_req_t                     setinv_req,
    input logic                            setinv_done_valid,
    input logic        [SetInvIdWidth-1:0] setinv_done_id,
    input logic                            elog_valid,
    input logic                            elog_ready,
    input elog_entry_t                     elog_entry
);

  localparam int unsigned IndexWidth = TRACKERS > 1 ? $clog2(TRACKERS) : 1;

  logic [FilterBanks-1:0] accept;
  logic [   TRACKERS-1:0] outstanding_q;
  logic [   TRACKERS-1:0] outstanding_after;  // without the results of this cycle
  logic [LockEntries-1:0] waiting;

  assign accept = pass_valid & pass_ready;

  always_comb begin
    for (int entry = 0; entry < LockEntries; entry++) begin
      waiting[entry] = lock_state[entry] == LockWait;
    end
  end

  // ENTRY BOOKKEEPING
  // An entry has at most one pass between its handshake and its result. It
  // may hand in its next pass in the cycle its result comes back.
  always_comb begin
    outstanding_after = outstanding_q;
    for (int port = 0; port < FilterResultPorts; port++) begin
      if (result_valid[port]) begin
        outstanding_after[IndexWidth'(result[port].entry)] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_after;
      for (int bank = 0; bank < FilterBanks; bank++) begin
        if (accept[bank]) begin
          outstanding_q[IndexWidth'(pass[bank].entry)] <= 1'b1;
        end
      end
    end
  end

  // INIT
  a_init_before_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> (pass_ready == '0));
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
  a_no_result_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> (result_valid == '0));

  // PASS PORTS
  for (genvar bank = 0; bank < FilterBanks; bank++) begin : g_port
    a_pass_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_valid[bank] && !pass_ready[bank] |=> pass_valid[bank] && $stable(
        pass[bank]
    ));
    a_pass_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_valid[bank] |-> (pass[bank].line[FilterBankWidth-1:0] == FilterBankWidth'(bank)));
    a_pass_entry_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_valid[bank] |-> (int'(pass[bank].entry) < TRACKERS));
    a_pass_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept[bank] |-> !outstanding_after[IndexWidth'(pass[bank].entry)]);
    for (genvar other = bank + 1; other < FilterBanks; other++) begin : g_other
      a_pass_entry_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          accept[bank] && accept[other] |-> (pass[bank].entry != pass[other].entry));
    end

    // A bank is single-port
    a_bank_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_en[bank] && write_en[bank]));
  end

  // RESULTS
  for (genvar port = 0; port < FilterResultPorts; port++) begin : g_result
    a_result_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] |-> outstanding_q[IndexWidth'(result[port].entry)]);
    a_result_status :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] |-> (result[port].status inside {PassDone, PassVictim, PassFull,
                                                            PassLocked, PassSetErr, PassLockedWb}));
    a_result_refused_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] && (result[port].status != PassDone) |->
        (result[port].snoop_hosts == '0) && !result[port].holds_way &&
        (result[port].grant == GrantI));
    a_result_snoop_excl :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] |-> ((result[port].snoop_excl & ~result[port].snoop_hosts) == '0));
    a_result_set_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] |-> (int'(result[port].set) < FILTER_SETS));
  end

  a_result_entries_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result_valid == '1) |-> (result[0].entry != result[1].entry));

  // SET HAZARD
  // At most one pass per set between its read and its result.
  for (genvar slot = 0; slot < InFlight; slot++) begin : g_flight
    for (genvar other = slot + 1; other < InFlight; other++) begin : g_other
      a_one_pass_per_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          flight_valid[slot] && flight_valid[other] |-> (flight_set[slot] != flight_set[other]));
    end
  end

  // LOCK TABLE
  for (genvar entry = 0; entry < LockEntries; entry++) begin : g_lock
    for (genvar other = entry + 1; other < LockEntries; other++) begin : g_other
      a_lock_sets_differ :
      assert property (@(posedge clk) disable iff (!rst_n)
          lock_valid[entry] && lock_valid[other] |-> (lock_set[entry] != lock_set[other]));
    end
  end

  c_set_invalidations_side_by_side :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(waiting) > 1);

  // SET INVALIDATION HANDSHAKE
  logic setinv_req_locked;

  always_comb begin
    setinv_req_locked = 1'b0;
    for (int entry = 0; entry < LockEntries; entry++) begin
      setinv_req_locked = setinv_req_locked ||
          (lock_valid[entry] && (FilterSetWidthMax'(lock_set[entry]) == setinv_req.set));
    end
  end

  a_setinv_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      setinv_req_valid && !setinv_req_ready |=> setinv_req_valid && $stable(
      setinv_req
  ));
  a_setinv_locked :
  assert property (@(posedge clk) disable iff (!rst_n) setinv_req_valid |-> setinv_req_locked);
  a_setinv_from_sender :
  assert property (@(posedge clk) disable iff (!rst_n)
      setinv_req_valid |-> lock_state[setinv_req.id] == LockSend &&
      FilterSetWidthMax'(lock_set[setinv_req.id]) == setinv_req.set);
  a_setinv_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      setinv_done_valid |-> waiting[setinv_done_id]);

  // ERROR LOG
  a_elog_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      elog_valid && !elog_ready |=> elog_valid && $stable(
      elog_entry
  ));
  a_elog_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      elog_valid |-> (elog_entry.class_id == ElogFilterEcc) && (elog_entry.source == SrcInternal));

  // EXCLUSIVE HOLDER
  // At most one host holds a line exclusive, so a pass names at most one
  // exclusive target, and only among the hosts it snoops.
  for (genvar port = 0; port < FilterResultPorts; port++) begin : g_exclusive
    a_one_exclusive_target :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] |-> (result[port].snoop_excl & (result[port].snoop_excl - 1'b1)) == '0);
    a_exclusive_snooped :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] |-> (result[port].snoop_excl & ~result[port].snoop_hosts) == '0);
  end

endmodule
