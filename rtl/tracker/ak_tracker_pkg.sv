// Queue numbers and port counts shared by the tracker modules.
package ak_tracker_pkg;

  import ak_pkg::*;

  // READY QUEUES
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

  // EVENT PORTS
  // Two responses, the retire queue, and the cascade of finished forwarded atomics
  localparam int unsigned NumRetirePorts = NumLanes + 2;
  localparam int unsigned RetireQueuePort = NumLanes;
  localparam int unsigned CascadePort = NumLanes + 1;
  localparam int unsigned NumFinishPorts = 1 + NumMemChannels;  // atomic done, atomic write
  localparam int unsigned NumPushPorts = 2 * NumLanes + NumRetirePorts + 2 * NumMemChannels + 1;

  function automatic logic is_write(trk_op_e op);
    return (op == TrkWr) || (op == TrkWrEvict);
  endfunction

endpackage
