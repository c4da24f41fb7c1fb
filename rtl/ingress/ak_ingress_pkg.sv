// Message formats passed between the host ingress stages.
package ak_ingress_pkg;
  import ak_pkg::*;

  localparam int unsigned OpcodeWidth = 4;
  localparam int unsigned AmoOpWidth = 4;
  localparam int unsigned AmoSizeWidth = 2;

  // WRITEBACK TICKETS
  // Each writeback is numbered as it arrives. The top bit only tells a lap of
  // the number space, so at most TicketSlots writebacks may be unretired.
  localparam int unsigned TicketWidth = 7;
  localparam int unsigned TicketIndexWidth = TicketWidth - 1;
  localparam int unsigned TicketSlots = 1 << TicketIndexWidth;

  typedef logic [TicketWidth-1:0] ticket_t;

  // Every inbound message, Req and RwD alike, once it leaves its FIFO
  typedef struct packed {
    logic                     is_rwd;
    logic                     reused;     // tag was in flight at the handshake
    logic                     writeback;  // from a writeback queue
    ticket_t                  ticket;     // writebacks only
    logic [OpcodeWidth-1:0]   opcode;
    logic [HostTagWidth-1:0]  tag;
    logic [HostAddrWidth-1:0] addr;
    logic [AmoOpWidth-1:0]    amo_op;
    logic [AmoSizeWidth-1:0]  amo_size;
    logic                     poison;
    logic                     last;
  } header_t;

  // Req FIFO word
  typedef struct packed {
    logic                     reused;
    logic [OpcodeWidth-1:0]   opcode;
    logic [HostTagWidth-1:0]  tag;
    logic [HostAddrWidth-1:0] addr;
  } req_word_t;

  // RwD header as it arrives
  typedef struct packed {
    logic                     reused;
    logic [OpcodeWidth-1:0]   opcode;
    logic [HostTagWidth-1:0]  tag;
    logic [HostAddrWidth-1:0] addr;
    logic [AmoOpWidth-1:0]    amo_op;
    logic [AmoSizeWidth-1:0]  amo_size;
    logic                     poison;
    logic                     last;
  } rwd_header_t;

  // RwD FIFO word
  typedef struct packed {
    logic                 discard;  // tail beat of a malformed message
    rwd_header_t          header;
    logic [LineWidth-1:0] data;
  } rwd_word_t;

  // Writeback queue words
  typedef struct packed {
    ticket_t   ticket;
    req_word_t word;
  } req_writeback_word_t;

  typedef struct packed {
    logic                 discard;  // tail beat of a malformed WR_EVICT
    ticket_t              ticket;
    rwd_header_t          header;
    logic [LineWidth-1:0] data;
  } rwd_writeback_word_t;

  // Outcome of the checks for one message
  typedef enum logic [1:0] {
    ActAlloc = 2'd0,
    ActError = 2'd1,
    ActDrop  = 2'd2
  } action_e;

  typedef struct packed {
    header_t                  header;
    err_code_e                code;       // first failing check
    elog_class_e              log_class;
    trk_op_e                  op;
    logic [LineAddrWidth-1:0] line;
    logic                     shared;     // hit the shared window
  } decoded_t;

  // Error answer and log entry owed by one message
  typedef struct packed {
    logic                     rsp;
    logic                     log;
    elog_class_e              log_class;
    err_code_e                code;
    logic [HostTagWidth-1:0]  tag;
    logic [HostAddrWidth-1:0] addr;
  } report_t;

  // Message waiting for its allocation
  typedef struct packed {
    alloc_req_t           alloc;
    ticket_t              ticket;
    logic [LineWidth-1:0] data;
  } lane_word_t;

  // Post-allocation slot write
  typedef struct packed {
    logic                  operand;    // operand buffer, else line buffer
    logic [EntryWidth-1:0] entry;      // slot written
    logic [EntryWidth-1:0] report;     // entry whose fill is reported
    logic                  writeback;  // WR_EVICT data, retires its ticket
    ticket_t               ticket;
    logic [LineWidth-1:0]  data;
  } fill_t;

endpackage
