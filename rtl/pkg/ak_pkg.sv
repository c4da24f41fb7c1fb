// Widths, encodings and message structs shared by every unit.
package ak_pkg;

  // SIZES
  localparam int unsigned MaxTrackers = 256;
  localparam int unsigned EntryWidth = 8;  // tracker entry number
  localparam int unsigned NumLanes = 2;
  localparam int unsigned NumHosts = 2;
  localparam int unsigned NumMemChannels = 2;

  localparam int unsigned HostAddrWidth = 52;
  localparam int unsigned HostTagWidth = 10;
  localparam int unsigned SnoopTagWidth = 8;
  localparam int unsigned DpaWidth = 40;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = DpaWidth - LineOffsetWidth;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineWidth = 8 * LineBytes;
  localparam int unsigned OperandWidth = 256;  // operand slot, two 128-bit halves
  localparam int unsigned AmoDataWidth = 128;  // widest old value
  localparam int unsigned PageOffsetWidth = 12;
  /* verilator lint_off UNUSEDPARAM */  // page fields of the bias unit
  localparam int unsigned PageAddrWidth = DpaWidth - PageOffsetWidth;
  localparam int unsigned LinesPerPageWidth = PageOffsetWidth - LineOffsetWidth;
  /* verilator lint_on UNUSEDPARAM */

  // Window registers count in 1 MB granules.
  localparam int unsigned WindowGranuleWidth = 20;
  localparam int unsigned HostGranuleWidth = HostAddrWidth - WindowGranuleWidth;
  localparam int unsigned DpaGranuleWidth = DpaWidth - WindowGranuleWidth;

  localparam int unsigned ErrCodeWidth = 4;
  localparam int unsigned ErrClassWidth = 5;
  localparam int unsigned CycleWidth = 32;

  // AXI
  localparam int unsigned MemIdWidth = 6;
  localparam int unsigned MemAddrWidth = DpaWidth;
  localparam int unsigned AccIdWidth = 8;
  localparam int unsigned AccAddrWidth = DpaWidth;
  localparam int unsigned AccPoisonWidth = LineWidth / 64;

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Channel credits the block grants to each host sender
  localparam int unsigned ReqCredits = 16;
  localparam int unsigned RwdCredits = 16;
  localparam int unsigned ReqWritebackCredits = 16;  // EVICT class on Req
  localparam int unsigned RwdWritebackCredits = 16;  // WR_EVICT class on RwD
  localparam int unsigned BirspCredits = 16;
  localparam int unsigned TxCreditWidth = 8;  // counter for credits granted by the host

  // SNOOP FILTER AND BACK-INVALIDATE
  /* verilator lint_off UNUSEDPARAM */  // sizes of the filter and engine
  localparam int unsigned FilterWays = 16;
  localparam int unsigned FilterWayWidth = $clog2(FilterWays);
  localparam int unsigned FilterBanks = 8;
  localparam int unsigned FilterBankWidth = $clog2(FilterBanks);
  localparam int unsigned FilterSetWidthMax = 12;  // 4,096 sets at full size
  localparam int unsigned FilterResultPorts = 2;
  localparam int unsigned MaxSnoops = 64;
  localparam int unsigned SnoopSlotWidth = $clog2(MaxSnoops);
  localparam int unsigned SnoopsPerHostMax = MaxSnoops / 2;  // 2H cap per target host
  localparam int unsigned SnoopTimeoutWidth = 24;
  localparam int unsigned SetInvLive = 4;  // set invalidations in flight, one per lock entry
  localparam int unsigned SetInvIdWidth = $clog2(SetInvLive);
  /* verilator lint_on UNUSEDPARAM */

  // HOST OPCODES
  typedef enum logic [3:0] {
    OpRd       = 4'h0,
    OpRdShared = 4'h1,
    OpRdExcl   = 4'h2,
    OpEvict    = 4'h3,
    OpWr       = 4'h8,
    OpWrEvict  = 4'h9,
    OpAtomic   = 4'hA
  } host_opcode_e;

  typedef enum logic [3:0] {
    AmoAdd  = 4'h0,
    AmoSwap = 4'h1,
    AmoAnd  = 4'h2,
    AmoOr   = 4'h3,
    AmoXor  = 4'h4,
    AmoSmin = 4'h5,
    AmoSmax = 4'h6,
    AmoUmin = 4'h7,
    AmoUmax = 4'h8,
    AmoCas  = 4'h9
  } amo_op_e;

  typedef enum logic [1:0] {
    AmoSize32  = 2'd0,
    AmoSize64  = 2'd1,
    AmoSize128 = 2'd2
  } amo_size_e;

  typedef enum logic [1:0] {
    NdrCmp = 2'd0,
    NdrErr = 2'd1
  } ndr_opcode_e;

  typedef enum logic [1:0] {
    GrantI = 2'd0,
    GrantS = 2'd1,
    GrantE = 2'd2
  } grant_state_e;

  typedef enum logic [1:0] {
    SnpInv    = 2'd0,
    SnpInvSet = 2'd1
  } snoop_opcode_e;

  typedef enum logic [1:0] {
    SnpRspClean = 2'd0,
    SnpRspDirty = 2'd1
  } snoop_rsp_e;

  typedef enum logic [ErrCodeWidth-1:0] {
    ErrNone        = 4'd0,
    ErrUnsupported = 4'd1,
    ErrBeatCount   = 4'd2,
    ErrAtomicForm  = 4'd3,
    ErrWindow      = 4'd4,
    ErrPoison      = 4'd5,
    ErrContained   = 4'd6
  } err_code_e;

  // ERROR LOG CLASSES
  typedef enum logic [ErrClassWidth-1:0] {
    ElogOpcode         = 5'd0,
    ElogBeatCount      = 5'd1,
    ElogAtomicForm     = 5'd2,
    ElogWindow         = 5'd3,
    ElogTagReuse       = 5'd4,
    ElogWritePoison    = 5'd5,
    ElogContained      = 5'd6,
    ElogMemPoison      = 5'd7,
    ElogMemReadErr     = 5'd8,
    ElogMemWriteErr    = 5'd9,
    ElogSnoopTag       = 5'd10,
    ElogSnoopState     = 5'd11,
    ElogSnoopTimeout   = 5'd12,
    ElogSnoopLate      = 5'd13,
    ElogFilterEcc      = 5'd14,
    ElogStaleWriteback = 5'd15,
    ElogAccSlvErr      = 5'd16,
    ElogAccDecErr      = 5'd17,
    ElogBiasRead       = 5'd18,
    ElogNone           = 5'd31   // not an error, never logged
  } elog_class_e;

  localparam int unsigned NumErrClasses = 19;

  typedef enum logic [1:0] {
    SrcHost0    = 2'd0,
    SrcHost1    = 2'd1,
    SrcAccel    = 2'd2,
    SrcInternal = 2'd3
  } source_e;

  // TRACKER OPERATIONS
  typedef enum logic [3:0] {
    TrkRd         = 4'd0,
    TrkRdShared   = 4'd1,
    TrkRdExcl     = 4'd2,
    TrkEvict      = 4'd3,
    TrkWr         = 4'd4,
    TrkWrEvict    = 4'd5,
    TrkAtomic     = 4'd6,
    TrkIntEvict   = 4'd8,   // filter victim recall
    TrkIntFlipInv = 4'd9,   // line recall of a host-to-device flip
    TrkIntProbe   = 4'd10   // flip probe: read the line's holders, change nothing
  } trk_op_e;

  // Request handed from a lane to tracker allocation
  typedef struct packed {
    source_e                    source;
    logic [HostTagWidth-1:0]    tag;
    trk_op_e                    op;
    logic [LineAddrWidth-1:0]   line;
    logic [LineOffsetWidth-1:0] offset;
    amo_op_e                    amo_op;
    amo_size_e                  amo_size;
    logic                       poison;
    logic                       has_data;
    logic                       has_operand;
    logic                       shared;       // hit the shared window (filter partition)
  } alloc_req_t;

  typedef enum logic [1:0] {
    RspCmp = 2'd0,
    RspErr = 2'd1,
    RspDrs = 2'd2
  } rsp_kind_e;

  // Response handed to egress; DRS data is read from the entry's slot
  typedef struct packed {
    source_e                 source;
    logic [HostTagWidth-1:0] tag;
    rsp_kind_e               kind;
    err_code_e               code;
    logic [EntryWidth-1:0]   entry;
    logic                    poison;
    grant_state_e            state;
  } rsp_t;

  // Old value of an atomic, straight from the atomic unit
  typedef struct packed {
    source_e                 source;
    logic [HostTagWidth-1:0] tag;
    logic [AmoDataWidth-1:0] data;
    logic                    poison;
  } amo_rsp_t;

  typedef struct packed {
    logic [EntryWidth-1:0]      entry;
    source_e                    source;
    logic [HostTagWidth-1:0]    tag;
    logic [LineAddrWidth-1:0]   line;
    logic [LineOffsetWidth-1:0] offset;
    amo_op_e                    op;
    amo_size_e                  size;
    logic                       line_poison;  // memory returned poison for this line
    logic                       forward;      // take the line from the forwarding register
  } amo_issue_t;

  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    logic                  wrote;   // result line written into the slot
    logic                  poison;  // old value returned poisoned
  } amo_done_t;

  typedef struct packed {
    elog_class_e              class_id;
    source_e                  source;
    logic [HostTagWidth-1:0]  tag;
    logic [HostAddrWidth-1:0] addr;
  } elog_entry_t;

  // SNOOP FILTER PASS
  typedef struct packed {
    logic [EntryWidth-1:0]    entry;
    source_e                  source;   // requester, SrcInternal for recalls and probes
    trk_op_e                  op;
    logic [LineAddrWidth-1:0] line;
    logic                     shared;   // line lies in the shared window
  } filter_pass_t;

  typedef enum logic [2:0] {
    PassDone      = 3'd0,  // decided, state written
    PassVictim    = 3'd1,  // set full: victim chosen for recall, pass refused
    PassFull      = 3'd2,  // set full and every allowed way busy, pass refused
    PassLocked    = 3'd3,  // set under invalidation, pass refused
    PassSetErr    = 3'd4,  // uncorrectable error found, set invalidation started
    PassLockedWb  = 3'd5   // writeback to a set under invalidation: no pass, write memory
  } pass_status_e;

  typedef struct packed {
    logic [EntryWidth-1:0]        entry;
    pass_status_e                 status;
    logic [NumHosts-1:0]          snoop_hosts;    // holders to invalidate
    logic [NumHosts-1:0]          snoop_excl;     // of those, the exclusive holder
    grant_state_e                 grant;          // RD_S and RD_E only
    logic                         holds_way;      // entry keeps (set, way) busy until it retires
    logic [FilterSetWidthMax-1:0] set;
    logic [FilterWayWidth-1:0]    way;
    logic                         requester_excl; // WR_EVICT: requester was the exclusive holder
    logic                         held;           // probe: some host holds the line
    logic [LineAddrWidth-1:0]     victim_line;    // PassVictim only
    logic [FilterWayWidth-1:0]    victim_way;
  } filter_result_t;

  // BACK-INVALIDATE
  typedef struct packed {
    logic [EntryWidth-1:0]    entry;
    logic [NumHosts-1:0]      hosts;       // one INV to each
    logic [NumHosts-1:0]      excl_hosts;  // hosts allowed to answer dirty
    logic                     land_dirty;  // 0 for a full-line write, whose own data wins
    logic [LineAddrWidth-1:0] line;
  } snoop_req_t;

  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    logic                  dirty;      // dirty line landed in the slot
    logic                  poison;     // the landed line is poisoned
    logic                  timed_out;  // a target never answered, line must be poisoned
  } snoop_done_t;

  // Set invalidation from the filter
  typedef struct packed {
    logic [SetInvIdWidth-1:0]     id;  // lock entry, returned with the done
    logic [FilterSetWidthMax-1:0] set;
    logic [NumHosts-1:0]          hosts;
  } setinv_req_t;

  typedef struct packed {
    logic [SnoopTagWidth-1:0] tag;
    snoop_rsp_e               state;
    logic [LineWidth-1:0]     data;
    logic                     poison;
  } birsp_t;

  typedef struct packed {
    snoop_opcode_e            opcode;
    logic [SnoopTagWidth-1:0] tag;
    logic [HostAddrWidth-1:0] addr;
  } bisnp_t;

  // BIAS
  /* verilator lint_off UNUSEDPARAM */  // waiter list numbering shared with the tracker
  localparam int unsigned BiasFillBuffers = 8;
  localparam int unsigned BiasFillWidth = $clog2(BiasFillBuffers);
  localparam int unsigned BiasLocks = 4;
  localparam int unsigned BiasLockWidth = $clog2(BiasLocks);
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [1:0] {
    BiasHost   = 2'd0,
    BiasDevice = 2'd1,
    BiasMiss   = 2'd2,
    BiasLocked = 2'd3
  } bias_lookup_e;

  // CONFIGURATION FROM REGISTERS
  typedef struct packed {
    logic                        valid;
    logic [HostGranuleWidth-1:0] host_base;
    logic [DpaGranuleWidth-1:0]  size;
    logic [DpaGranuleWidth-1:0]  dpa_base;
  } window_t;

  typedef struct packed {
    logic                              enable;
    window_t [NumHosts-1:0]            private_window;
    window_t [NumHosts-1:0]            shared_window;
    logic [NumHosts-1:0][EntryWidth:0] quota_min;
    logic [NumHosts-1:0][EntryWidth:0] quota_max;
    logic [EntryWidth:0]               internal_reserve;
    logic [NumHosts-1:0][15:0]         filter_way_mask;
    logic [15:0]                       shared_way_mask;
    logic [23:0]                       snoop_timeout;
    logic [7:0]                        quarantine_bound;
    logic [7:0]                        flip_threshold;
    logic [15:0]                       flip_window;
    logic [DpaGranuleWidth-1:0]        bias_table_base;
    logic [DpaGranuleWidth-1:0]        bias_table_size;
    logic [2:0]                        contained;         // per source
    logic [NumErrClasses-1:0]          contain_mask;
  } cfg_t;

  // EVENT COUNTER INPUTS
  typedef enum int unsigned {
    EvtHost0Req     = 0,
    EvtLane1Req     = 1,
    EvtAtomic       = 2,
    EvtMemRead      = 3,
    EvtMemWrite     = 4,
    EvtSnoop        = 5,
    EvtSnoopTimeout = 6,
    EvtBiasFlip     = 7,
    EvtFilterCorr   = 8
  } event_e;

  localparam int unsigned NumEvents = 9;

  // Victim recalls, flip invalidations and flip probes held at once
  function automatic int unsigned internal_entries(int unsigned trackers);
    return (trackers >= 64) ? trackers / 16 : 4;
  endfunction

  // Memory channel of a line (DPA bit 8)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic channel_of(input logic [LineAddrWidth-1:0] line);
    return line[2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
