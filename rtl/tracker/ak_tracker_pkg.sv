// Queue numbers, port counts and operation classes shared by the tracker modules.
package ak_tracker_pkg;

  import ak_pkg::*;

  // RESOURCE QUEUES
  typedef enum int unsigned {
    QueueRead0     = 0,
    QueueRead1     = 1,
    QueueWrite0    = 2,
    QueueWrite1    = 3,
    QueueAmo       = 4,
    QueueResponse0 = 5,
    QueueResponse1 = 6,
    QueueRetire    = 7
  } queue_e;

  localparam int unsigned NumQueues = 8;
  localparam int unsigned QueueWidth = $clog2(NumQueues);

  // COHERENCE QUEUES
  // One pass queue per filter bank, numbered by bank, then one snoop queue
  // per set of target hosts: host 0 alone, host 1 alone, both. Active
  // entries on device-biased pages wait in the last queue for a result slot.
  localparam int unsigned QueueSnoop = FilterBanks;
  localparam int unsigned NumSnoopQueues = (1 << NumHosts) - 1;
  localparam int unsigned QueueDevice = QueueSnoop + NumSnoopQueues;
  localparam int unsigned NumCohQueues = QueueDevice + 1;
  localparam int unsigned CohQueueWidth = $clog2(NumCohQueues);

  function automatic int unsigned snoop_queue(logic [NumHosts-1:0] hosts);
    return QueueSnoop + int'(hosts) - 1;
  endfunction

  // EVENT PORTS
  // Two responses, the retire queue, and the cascade of finished forwarded atomics
  localparam int unsigned NumRetirePorts = NumLanes + 2;
  localparam int unsigned RetireQueuePort = NumLanes;
  localparam int unsigned CascadePort = NumLanes + 1;
  localparam int unsigned NumFinishPorts = 1 + NumMemChannels;  // atomic done, atomic write
  localparam int unsigned NumHeadPorts = NumLanes + NumRetirePorts;  // new heads and wake-ups
  localparam int unsigned NumMergePorts = NumLanes;  // one writeback route per lane

  // Steps after the pass: results, engine done, merged writebacks, reads,
  // fills and parked writebacks
  localparam int unsigned NumStepPorts =
      FilterResultPorts + 1 + NumMergePorts + NumMemChannels + NumLanes + 1;

  // Resource queue pushes: link and wake events, the steps, writes and atomics
  localparam int unsigned NumSchedPushPorts = NumHeadPorts + NumMemChannels + 1;
  localparam int unsigned NumPushPorts = NumSchedPushPorts + NumStepPorts;

  // Coherence queue pushes: head events, waiters, then the pass results
  localparam int unsigned NumSchedCohPorts = NumHeadPorts + 1;
  localparam int unsigned NumCohPushPorts = NumSchedCohPorts + FilterResultPorts;

  // FLIP PROBES
  // Probes allocated and not yet answered, which bounds the answer queues
  localparam int unsigned ProbeSlots = 8;
  localparam int unsigned ProbeCountWidth = $clog2(ProbeSlots + 1);

  // ENTRY POOLS
  // Lane quota, host writeback reserve or internal reserve
  typedef enum logic [2:0] {
    PoolLane0      = 3'd0,
    PoolLane1      = 3'd1,
    PoolWriteback0 = 3'd2,
    PoolWriteback1 = 3'd3,
    PoolInternal   = 3'd4
  } pool_e;

  // OPERATION CLASSES
  function automatic logic is_write(trk_op_e op);
    return (op == TrkWr) || (op == TrkWrEvict);
  endfunction

  function automatic logic is_writeback(trk_op_e op);
    return (op == TrkWrEvict) || (op == TrkEvict);
  endfunction

  function automatic logic is_internal(trk_op_e op);
    return (op == TrkIntEvict) || (op == TrkIntFlipInv) || (op == TrkIntProbe);
  endfunction

  function automatic logic is_host_read(trk_op_e op);
    return (op == TrkRd) || (op == TrkRdShared) || (op == TrkRdExcl);
  endfunction

  // A poisoned atomic operand executes nothing, so it reads nothing.
  function automatic logic needs_read(trk_op_e op, logic poison);
    return is_host_read(op) || (op == TrkAtomic && !poison);
  endfunction

  function automatic logic needs_fill(trk_op_e op);
    return (op == TrkWr) || (op == TrkWrEvict) || (op == TrkAtomic);
  endfunction

endpackage
