// APB register file with the error log, containment and event counters.
module ak_regs
  import ak_pkg::*;
#(
    parameter int unsigned HOSTS     = 1,
    parameter bit          HAS_ACCEL = 1'b1,
    parameter int unsigned TRACKERS  = 256
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    /* verilator lint_off UNUSEDSIGNAL */  // every write covers the whole register
    input  logic [             3:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pslverr,

    output cfg_t cfg,

    // ERROR REPORTS
    ak_elog_if.log elog_ingress0,
    ak_elog_if.log elog_ingress1,
    ak_elog_if.log elog_tracker,
    ak_elog_if.log elog_snoop,
    ak_elog_if.log elog_filter,
    ak_elog_if.log elog_accel,
    ak_elog_if.log elog_bias,

    // BIAS TABLE CLEAR
    output logic clear_start,
    input  logic clear_busy,

    input logic                 init_done,
    input logic                 idle,
    input logic [NumEvents-1:0] events,
    input logic [NumEvents-1:0] extra_events, // a second pulse of an event in the same cycle

    output logic irq
);

  // REGISTER ADDRESSES
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrCtrl = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] AddrIrqStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrWindowBase = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrQuotaMax0 = 12'h060;
  localparam logic [ApbAddrWidth-1:0] AddrQuotaMax1 = 12'h064;
  localparam logic [ApbAddrWidth-1:0] AddrQuotaMin0 = 12'h068;
  localparam logic [ApbAddrWidth-1:0] AddrQuotaMin1 = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] AddrIntReserve = 12'h070;
  localparam logic [ApbAddrWidth-1:0] AddrSnoopTimeout = 12'h080;
  localparam logic [ApbAddrWidth-1:0] AddrQuarantine = 12'h084;
  localparam logic [ApbAddrWidth-1:0] AddrFlipThreshold = 12'h088;
  localparam logic [ApbAddrWidth-1:0] AddrFlipWindow = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] AddrBiasBase = 12'h090;
  localparam logic [ApbAddrWidth-1:0] AddrBiasSize = 12'h094;
  localparam logic [ApbAddrWidth-1:0] AddrBiasClear = 12'h098;
  localparam logic [ApbAddrWidth-1:0] AddrPartWays0 = 12'h0A0;
  localparam logic [ApbAddrWidth-1:0] AddrPartWays1 = 12'h0A4;
  localparam logic [ApbAddrWidth-1:0] AddrPartWaysShared = 12'h0A8;
  localparam logic [ApbAddrWidth-1:0] AddrContain = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] AddrContainMask = 12'h0C4;
  localparam logic [ApbAddrWidth-1:0] AddrElogStatus = 12'h100;
  localparam logic [ApbAddrWidth-1:0] AddrElogHead = 12'h104;
  localparam logic [ApbAddrWidth-1:0] AddrElogAddrLo = 12'h108;
  localparam logic [ApbAddrWidth-1:0] AddrElogAddrHi = 12'h10C;
  localparam logic [ApbAddrWidth-1:0] AddrElogCycle = 12'h110;
  localparam logic [ApbAddrWidth-1:0] AddrElogPop = 12'h114;
  localparam logic [ApbAddrWidth-1:0] AddrElogSticky = 12'h118;
  localparam logic [ApbAddrWidth-1:0] AddrEventBase = 12'h200;
  localparam logic [ApbAddrWidth-1:0] AddrEventClear = 12'h280;
  localparam int unsigned EventSlots = 32;  // counters past the last event read 0

  localparam logic [31:0] IdValue = 32'h414B_4443;
  localparam logic [7:0] VersionMajor = 8'd0;
  localparam logic [7:0] VersionMinor = 8'd1;

  localparam int unsigned NumWindows = 3;
  localparam int unsigned ElogDepth = 32;
  localparam int unsigned ElogCountWidth = $clog2(ElogDepth + 1);
  localparam int unsigned NumElogPorts = 7;
  localparam int unsigned NumSources = 3;

  localparam logic [EntryWidth:0] QuotaReset = (EntryWidth + 1)'(TRACKERS);
  localparam logic [7:0] QuarantineMax = 8'(MaxSnoops / HOSTS);  // quarantine entries per host
  localparam logic [EntryWidth:0] ReserveFloor = (EntryWidth + 1)'(1);  // internal work always has an entry
  localparam int unsigned InternalPool = internal_entries(TRACKERS);  // no more internal entries are held
  localparam logic [EntryWidth:0] ReserveCeiling = (EntryWidth + 1)'(InternalPool);
  localparam logic [EntryWidth:0] ReserveReset = (EntryWidth + 1)'((InternalPool < 8) ? InternalPool : 8);
  localparam logic [EntryWidth:0] QuotaMaxFloor = (EntryWidth + 1)'(1);  // no lane is shut off

  // IRQ STATUS BITS
  localparam int unsigned IrqErrorLogged = 0;
  localparam int unsigned IrqOverflow = 1;
  localparam int unsigned IrqSnoopTimeout = 2;
  localparam int unsigned IrqContained = 3;
  localparam int unsigned NumIrqBits = 4;

  typedef struct packed {
    elog_class_e              class_id;
    source_e                  source;
    logic [HostTagWidth-1:0]  tag;
    logic [HostAddrWidth-1:0] addr;
    logic [CycleWidth-1:0]    cycle;
  } elog_record_t;

  // APB DECODE
  // Every transfer takes one wait state. The address is held in flops from
  // the setup phase and the read data is muxed from them in the wait state,
  // because a mux from the port does not fit in the cycle after its input delay.
  logic                    access_setup;
  logic                    access_wait;
  logic                    write_access;
  logic                    read_access;
  logic [ApbAddrWidth-1:0] word_addr;
  logic                    misaligned_q;
  logic                    addr_mapped;
  logic [ApbDataWidth-1:0] read_value;
  logic                    ready_q;

  assign access_setup = psel && !penable;
  assign access_wait  = psel && penable && !ready_q;
  assign write_access = psel && penable && pwrite && pready && !pslverr;
  assign read_access  = psel && penable && !pwrite && pready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_addr    <= '0;
      misaligned_q <= 1'b0;
    end else if (access_setup) begin
      word_addr    <= {paddr[ApbAddrWidth-1:2], 2'b00};
      misaligned_q <= paddr[1:0] != 2'b00;
    end
  end

  // CONFIGURATION STATE
  logic                                                 enable_q;
  window_t     [          NumWindows-1:0]               window_q;
  logic        [            NumHosts-1:0][EntryWidth:0] quota_max_q;
  logic        [            NumHosts-1:0][EntryWidth:0] quota_min_q;
  logic        [            EntryWidth:0]               reserve_q;
  logic        [                    23:0]               snoop_timeout_q;
  logic        [                     7:0]               quarantine_q;
  logic        [                     7:0]               flip_threshold_q;
  logic        [                    15:0]               flip_window_q;
  logic        [     DpaGranuleWidth-1:0]               bias_base_q;
  logic        [     DpaGranuleWidth-1:0]               bias_size_q;
  logic        [            NumHosts-1:0][        15:0] part_ways_q;
  logic        [                    15:0]               part_ways_shared_q;
  logic        [          NumSources-1:0]               contain_q;
  logic        [       NumErrClasses-1:0]               contain_mask_q;
  logic        [          NumIrqBits-1:0]               irq_status_q;
  logic        [          NumIrqBits-1:0]               irq_enable_q;
  logic        [       NumErrClasses-1:0]               sticky_q;
  logic        [           NumEvents-1:0][        31:0] event_count_q;
  logic        [          CycleWidth-1:0]               cycle_q;
  logic        [                     7:0]               overflow_q;

  // ERROR LOG INTAKE
  logic        [        NumElogPorts-1:0]               report_valid;
  elog_entry_t [        NumElogPorts-1:0]               report_entry;
  logic        [        NumElogPorts-1:0]               report_lost;
  logic        [        NumElogPorts-1:0]               report_grant;
  logic        [$clog2(NumElogPorts)-1:0]               report_index;
  logic                                                 report_take;
  elog_entry_t                                          taken_entry;

  assign report_valid = {
    elog_bias.valid,
    elog_accel.valid,
    elog_filter.valid,
    elog_snoop.valid,
    elog_tracker.valid,
    elog_ingress1.valid,
    elog_ingress0.valid
  };
  assign report_entry = {
    elog_bias.entry,
    elog_accel.entry,
    elog_filter.entry,
    elog_snoop.entry,
    elog_tracker.entry,
    elog_ingress1.entry,
    elog_ingress0.entry
  };
  assign report_lost = {
    elog_bias.lost,
    elog_accel.lost,
    elog_filter.lost,
    elog_snoop.lost,
    elog_tracker.lost,
    elog_ingress1.lost,
    elog_ingress0.lost
  };

  ak_rr_arb #(
      .NUM_REQ(NumElogPorts)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (report_valid),
      .advance    (report_take),
      .grant      (report_grant),
      .grant_index(report_index)
  );

  // Every report is taken at one a cycle; a full log drops it and counts
  assign report_take = |report_valid;
  assign taken_entry = (32'(report_index) < NumElogPorts) ? report_entry[report_index] : '0;

  assign elog_ingress0.ready = report_grant[0];
  assign elog_ingress1.ready = report_grant[1];
  assign elog_tracker.ready = report_grant[2];
  assign elog_snoop.ready = report_grant[3];
  assign elog_filter.ready = report_grant[4];
  assign elog_accel.ready = report_grant[5];
  assign elog_bias.ready = report_grant[6];

  // ERROR LOG FIFO
  logic                              log_push_ready;
  logic                              log_pop_valid;
  logic                              log_pop;
  elog_record_t                      log_push_record;
  elog_record_t                      log_head;
  logic         [ElogCountWidth-1:0] log_count;
  logic                              log_dropped;

  assign log_push_record = '{
          class_id: taken_entry.class_id,
          source: taken_entry.source,
          tag: taken_entry.tag,
          addr: taken_entry.addr,
          cycle: cycle_q
      };
  // The pop is taken a cycle after the write, which keeps the port off the
  // ring pointers. The next read's wait state comes a cycle later still.
  logic log_pop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_pop_q <= 1'b0;
    end else begin
      log_pop_q <= write_access && (word_addr == AddrElogPop);
    end
  end

  assign log_pop = log_pop_q && log_pop_valid;
  assign log_dropped = report_take && !log_push_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  ak_fifo #(
      .WIDTH     ($bits(elog_record_t)),
      .DEPTH     (ElogDepth),
      .OUTPUT_REG(1'b1)
  ) u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(report_take),
      .push_ready(log_push_ready),
      .push_data (log_push_record),
      .pop_valid (log_pop_valid),
      .pop_ready (log_pop),
      .pop_data  (log_head),
      .count     (log_count),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CONTAINMENT TRIGGER
  logic [NumSources-1:0] contain_hit;
  logic                  contain_class;

  assign contain_class = (32'(taken_entry.class_id) < NumErrClasses) &&
      contain_mask_q[taken_entry.class_id];

  always_comb begin
    contain_hit = '0;
    if (report_take && contain_class && taken_entry.source != SrcInternal) begin
      contain_hit[taken_entry.source] = 1'b1;
    end
  end

  // CONTROL REGISTERS
  function automatic logic [EntryWidth:0] clamp_reserve(input logic [EntryWidth:0] value);
    if (value == '0) return ReserveFloor;
    if (value > ReserveCeiling) return ReserveCeiling;
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q           <= 1'b0;
      window_q           <= '0;
      quota_max_q        <= {NumHosts{QuotaReset}};
      quota_min_q        <= '0;
      reserve_q          <= ReserveReset;
      snoop_timeout_q    <= 24'd8192;
      quarantine_q       <= 8'd16;
      flip_threshold_q   <= 8'd16;
      flip_window_q      <= 16'd4096;
      bias_base_q        <= '0;
      bias_size_q        <= '0;
      part_ways_q        <= {NumHosts{16'hFFFF}};
      part_ways_shared_q <= 16'hFFFF;
      contain_q          <= '0;
      contain_mask_q     <= '0;
      irq_enable_q       <= '0;
    end else begin
      if (write_access) begin
        unique case (word_addr)
          AddrCtrl: enable_q <= pwdata[0];
          AddrIrqEnable: irq_enable_q <= pwdata[NumIrqBits-1:0];
          AddrQuotaMax0: quota_max_q[0] <= (pwdata[EntryWidth:0] == '0) ? QuotaMaxFloor : pwdata[EntryWidth:0];
          AddrQuotaMax1: quota_max_q[1] <= (pwdata[EntryWidth:0] == '0) ? QuotaMaxFloor : pwdata[EntryWidth:0];
          AddrQuotaMin0: quota_min_q[0] <= pwdata[EntryWidth:0];
          AddrQuotaMin1: quota_min_q[1] <= pwdata[EntryWidth:0];
          AddrIntReserve: reserve_q <= clamp_reserve(pwdata[EntryWidth:0]);
          AddrSnoopTimeout: snoop_timeout_q <= pwdata[23:0];
          AddrQuarantine: quarantine_q <= (pwdata[7:0] > QuarantineMax) ? QuarantineMax : pwdata[7:0];
          AddrFlipThreshold: flip_threshold_q <= pwdata[7:0];
          AddrFlipWindow: flip_window_q <= pwdata[15:0];
          AddrBiasBase: bias_base_q <= pwdata[DpaGranuleWidth-1:0];
          AddrBiasSize: bias_size_q <= pwdata[DpaGranuleWidth-1:0];
          AddrPartWays0: part_ways_q[0] <= pwdata[15:0];
          AddrPartWays1: part_ways_q[1] <= pwdata[15:0];
          AddrPartWaysShared: part_ways_shared_q <= pwdata[15:0];
          AddrContainMask: contain_mask_q <= pwdata[NumErrClasses-1:0];
          default: ;
        endcase
        for (int window = 0; window < NumWindows; window++) begin
          if (word_addr == AddrWindowBase + ApbAddrWidth'(16 * window)) begin
            window_q[window].host_base <= pwdata[HostGranuleWidth-1:0];
          end
          if (word_addr == AddrWindowBase + ApbAddrWidth'(16 * window + 4)) begin
            window_q[window].size <= pwdata[DpaGranuleWidth-1:0];
          end
          if (word_addr == AddrWindowBase + ApbAddrWidth'(16 * window + 8)) begin
            window_q[window].dpa_base <= pwdata[DpaGranuleWidth-1:0];
          end
          if (word_addr == AddrWindowBase + ApbAddrWidth'(16 * window + 12)) begin
            window_q[window].valid <= pwdata[0];
          end
        end
      end

      // Software writes the whole containment field, hardware only sets bits
      if (write_access && word_addr == AddrContain) begin
        contain_q <= pwdata[NumSources-1:0] | contain_hit;
      end else begin
        contain_q <= contain_q | contain_hit;
      end
    end
  end

  // INTERRUPT AND STICKY STATUS
  logic [NumIrqBits-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[IrqErrorLogged] = report_take && log_push_ready;
    irq_set[IrqOverflow] = log_dropped || (|report_lost);
    irq_set[IrqSnoopTimeout] = report_take && taken_entry.class_id == ElogSnoopTimeout;
    irq_set[IrqContained] = |(contain_hit & ~contain_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      sticky_q     <= '0;
      overflow_q   <= '0;
    end else begin
      if (write_access && word_addr == AddrIrqStatus) begin
        irq_status_q <= (irq_status_q & ~pwdata[NumIrqBits-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      if (write_access && word_addr == AddrElogSticky) begin
        sticky_q <= sticky_q & ~pwdata[NumErrClasses-1:0];
      end
      if (report_take) begin
        sticky_q[taken_entry.class_id] <= 1'b1;
      end

      if ((log_dropped || (|report_lost)) && overflow_q != 8'hFF) begin
        overflow_q <= overflow_q + 8'd1;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // CYCLE AND EVENT COUNTERS
  // The clear takes effect a cycle after the write, which keeps the address
  // decode off the counter carry chains. The events counted in that cycle
  // are loaded after the clear, so none is lost.
  logic                 event_clear_q;
  logic [NumEvents-1:0] extra_events_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q        <= '0;
      event_clear_q  <= 1'b0;
      extra_events_q <= '0;
      event_count_q  <= '0;
    end else begin
      cycle_q        <= cycle_q + CycleWidth'(1);
      event_clear_q  <= write_access && word_addr == AddrEventClear && pwdata[0];
      extra_events_q <= extra_events;
      for (int counter = 0; counter < NumEvents; counter++) begin
        if (event_clear_q) begin
          event_count_q[counter] <= 32'(events[counter]) + 32'(extra_events_q[counter]);
        end else if (events[counter] || extra_events_q[counter]) begin
          event_count_q[counter] <= event_count_q[counter] +
              32'(events[counter]) + 32'(extra_events_q[counter]);
        end
      end
    end
  end

  // READ SELECT
  // The address is decoded into a one-hot select in the setup phase, so the
  // read mux in the wait state is a flat AND-OR of the register fields.
  localparam int unsigned SelId = 0;
  localparam int unsigned SelVersion = 1;
  localparam int unsigned SelCtrl = 2;
  localparam int unsigned SelStatus = 3;
  localparam int unsigned SelIrqStatus = 4;
  localparam int unsigned SelIrqEnable = 5;
  localparam int unsigned SelQuotaMax0 = 6;
  localparam int unsigned SelQuotaMax1 = 7;
  localparam int unsigned SelQuotaMin0 = 8;
  localparam int unsigned SelQuotaMin1 = 9;
  localparam int unsigned SelIntReserve = 10;
  localparam int unsigned SelSnoopTimeout = 11;
  localparam int unsigned SelQuarantine = 12;
  localparam int unsigned SelFlipThreshold = 13;
  localparam int unsigned SelFlipWindow = 14;
  localparam int unsigned SelBiasBase = 15;
  localparam int unsigned SelBiasSize = 16;
  localparam int unsigned SelBiasClear = 17;
  localparam int unsigned SelPartWays0 = 18;
  localparam int unsigned SelPartWays1 = 19;
  localparam int unsigned SelPartWaysShared = 20;
  localparam int unsigned SelContain = 21;
  localparam int unsigned SelContainMask = 22;
  localparam int unsigned SelElogStatus = 23;
  localparam int unsigned SelElogHead = 24;
  localparam int unsigned SelElogAddrLo = 25;
  localparam int unsigned SelElogAddrHi = 26;
  localparam int unsigned SelElogCycle = 27;
  localparam int unsigned SelElogPop = 28;
  localparam int unsigned SelElogSticky = 29;
  localparam int unsigned SelEventClear = 30;
  localparam int unsigned NumSingleSelects = 31;
  localparam int unsigned SelWindow = 31;
  localparam int unsigned SelEvent = 32;
  localparam int unsigned NumSelects = 33;

  localparam logic [ApbAddrWidth-1:0] SingleAddr[NumSingleSelects] = '{
      AddrId,
      AddrVersion,
      AddrCtrl,
      AddrStatus,
      AddrIrqStatus,
      AddrIrqEnable,
      AddrQuotaMax0,
      AddrQuotaMax1,
      AddrQuotaMin0,
      AddrQuotaMin1,
      AddrIntReserve,
      AddrSnoopTimeout,
      AddrQuarantine,
      AddrFlipThreshold,
      AddrFlipWindow,
      AddrBiasBase,
      AddrBiasSize,
      AddrBiasClear,
      AddrPartWays0,
      AddrPartWays1,
      AddrPartWaysShared,
      AddrContain,
      AddrContainMask,
      AddrElogStatus,
      AddrElogHead,
      AddrElogAddrLo,
      AddrElogAddrHi,
      AddrElogCycle,
      AddrElogPop,
      AddrElogSticky,
      AddrEventClear
  };

  logic [ApbAddrWidth-1:0]                   setup_addr;
  logic [  NumSelects-1:0]                   read_select;
  logic [  NumSelects-1:0]                   read_select_q;
  logic [  NumSelects-1:0][ApbDataWidth-1:0] read_field;

  assign setup_addr = {paddr[ApbAddrWidth-1:2], 2'b00};

  always_comb begin
    for (int select = 0; select < NumSingleSelects; select++) begin
      read_select[select] = setup_addr == SingleAddr[select];
    end
    read_select[SelWindow] = setup_addr >= AddrWindowBase &&
        setup_addr < AddrWindowBase + ApbAddrWidth'(16 * NumWindows);
    read_select[SelEvent] = setup_addr >= AddrEventBase &&
        setup_addr < AddrEventBase + ApbAddrWidth'(4 * EventSlots);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_select_q <= '0;
    end else if (access_setup) begin
      read_select_q <= read_select;
    end
  end

  // READ MUX
  // Event registers sit on a 128-byte aligned block, so the word index is direct
  logic    [ 4:0] event_index;
  logic    [31:0] event_read;
  logic    [ 1:0] window_index;
  window_t        window_read;

  assign event_index = word_addr[6:2];
  assign event_read   = (32'(event_index) < NumEvents) ? event_count_q[event_index] : '0;
  assign window_index = word_addr[5:4] - 2'd2;
  assign window_read = (32'(window_index) < NumWindows) ? window_q[window_index] : '0;

  always_comb begin
    read_field = '0;
    read_field[SelId] = IdValue;
    read_field[SelVersion][7:0] = VersionMinor;
    read_field[SelVersion][15:8] = VersionMajor;
    read_field[SelVersion][16] = (HOSTS == 2);
    read_field[SelVersion][17] = HAS_ACCEL;
    read_field[SelCtrl][0] = enable_q;
    read_field[SelStatus][0] = init_done;
    read_field[SelStatus][1] = enable_q && init_done;
    read_field[SelStatus][2] = idle;
    read_field[SelIrqStatus][NumIrqBits-1:0] = irq_status_q;
    read_field[SelIrqEnable][NumIrqBits-1:0] = irq_enable_q;
    read_field[SelQuotaMax0][EntryWidth:0] = quota_max_q[0];
    read_field[SelQuotaMax1][EntryWidth:0] = quota_max_q[1];
    read_field[SelQuotaMin0][EntryWidth:0] = quota_min_q[0];
    read_field[SelQuotaMin1][EntryWidth:0] = quota_min_q[1];
    read_field[SelIntReserve][EntryWidth:0] = reserve_q;
    read_field[SelSnoopTimeout][23:0] = snoop_timeout_q;
    read_field[SelQuarantine][7:0] = quarantine_q;
    read_field[SelFlipThreshold][7:0] = flip_threshold_q;
    read_field[SelFlipWindow][15:0] = flip_window_q;
    read_field[SelBiasBase][DpaGranuleWidth-1:0] = bias_base_q;
    read_field[SelBiasSize][DpaGranuleWidth-1:0] = bias_size_q;
    read_field[SelBiasClear][0] = clear_busy;
    read_field[SelPartWays0][15:0] = part_ways_q[0];
    read_field[SelPartWays1][15:0] = part_ways_q[1];
    read_field[SelPartWaysShared][15:0] = part_ways_shared_q;
    read_field[SelContain][NumSources-1:0] = contain_q;
    read_field[SelContainMask][NumErrClasses-1:0] = contain_mask_q;
    read_field[SelElogStatus][5:0] = 6'(log_count);
    read_field[SelElogStatus][15:8] = overflow_q;
    if (log_pop_valid) begin
      read_field[SelElogHead][ErrClassWidth-1:0] = log_head.class_id;
      read_field[SelElogHead][9:8] = log_head.source;
      read_field[SelElogHead][16+:HostTagWidth] = log_head.tag;
      read_field[SelElogAddrLo] = log_head.addr[31:0];
      read_field[SelElogAddrHi][HostAddrWidth-33:0] = log_head.addr[HostAddrWidth-1:32];
      read_field[SelElogCycle] = log_head.cycle;
    end
    read_field[SelElogSticky][NumErrClasses-1:0] = sticky_q;

    // Write-only registers read 0
    read_field[SelElogPop] = '0;
    read_field[SelEventClear] = '0;

    unique case (word_addr[3:2])
      2'd0: read_field[SelWindow][HostGranuleWidth-1:0] = window_read.host_base;
      2'd1: read_field[SelWindow][DpaGranuleWidth-1:0] = window_read.size;
      2'd2: read_field[SelWindow][DpaGranuleWidth-1:0] = window_read.dpa_base;
      default: read_field[SelWindow][0] = window_read.valid;
    endcase
    read_field[SelEvent] = event_read;
  end

  always_comb begin
    read_value = '0;
    for (int select = 0; select < NumSelects; select++) begin
      read_value = read_value | (read_field[select] & {ApbDataWidth{read_select_q[select]}});
    end
  end

  assign addr_mapped = read_select_q != '0;

  // APB RESPONSE
  // Read data and the error are captured in the wait state and returned
  // with PREADY in the next cycle.
  logic [ApbDataWidth-1:0] read_data_q;
  logic                    error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= access_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
      error_q     <= 1'b0;
    end else if (access_wait) begin
      read_data_q <= (pwrite || !addr_mapped || misaligned_q) ? '0 : read_value;
      error_q     <= !addr_mapped || misaligned_q;
    end
  end

  assign pready = ready_q;
  assign prdata = read_access ? read_data_q : '0;
  assign pslverr = psel && penable && ready_q && error_q;

  // BIAS TABLE CLEAR
  assign clear_start = write_access && word_addr == AddrBiasClear && pwdata[0];

  // CONFIGURATION OUT
  always_comb begin
    cfg = '0;
    cfg.enable = enable_q;
    cfg.private_window[0] = window_q[0];
    cfg.private_window[1] = window_q[1];
    cfg.shared_window[0] = window_q[2];
    cfg.shared_window[1] = window_q[2];
    cfg.quota_max = quota_max_q;
    cfg.quota_min = quota_min_q;
    cfg.internal_reserve = reserve_q;
    cfg.filter_way_mask = part_ways_q;
    cfg.shared_way_mask = part_ways_shared_q;
    cfg.snoop_timeout = snoop_timeout_q;
    cfg.quarantine_bound = quarantine_q;
    cfg.flip_threshold = flip_threshold_q;
    cfg.flip_window = flip_window_q;
    cfg.bias_table_base = bias_base_q;
    cfg.bias_table_size = bias_size_q;
    cfg.contained = contain_q;
    cfg.contain_mask = contain_mask_q;
  end

endmodule
