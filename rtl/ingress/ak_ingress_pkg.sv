// Message formats passed between the host ingress stages.
package ak_ingress_pkg;
  import ak_pkg::*;

  localparam int unsigned OpcodeWidth = 4;
  localparam int unsigned AmoOpWidth = 4;
  localparam int unsigned AmoSizeWidth = 2;

  // Every inbound message, Req and RwD alike, once it leaves its FIFO
  typedef struct packed {
    logic                     is_rwd;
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
    logic [OpcodeWidth-1:0]   opcode;
    logic [HostTagWidth-1:0]  tag;
    logic [HostAddrWidth-1:0] addr;
  } req_word_t;

  // RwD header as kept in the writeback queue
  typedef struct packed {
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
  } decoded_t;

  // Work left for the message in the output stage
  typedef struct packed {
    action_e                  action;
    logic                     log;        // error log entry owed
    elog_class_e              log_class;
    err_code_e                code;
    alloc_req_t               alloc;
    logic [HostAddrWidth-1:0] addr;
  } verdict_t;

  // Post-allocation slot write
  typedef struct packed {
    logic                  operand;  // operand buffer, else line buffer
    logic [EntryWidth-1:0] entry;
    logic [LineWidth-1:0]  data;
  } fill_t;

endpackage
