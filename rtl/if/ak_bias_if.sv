// Bias lookups at allocation, waiter release and flip drains between tracker and bias unit.
interface ak_bias_if;
  import ak_pkg::*;

  // Lookup of every allocated request other than WR_EVICT and EVICT, in the
  // allocation cycle. The result is decided in the next cycle and comes from a
  // register one cycle later, in the tracker's link stage.
  logic [NumLanes-1:0] lookup_valid;
  logic [NumLanes-1:0][PageAddrWidth-1:0] lookup_page;
  logic [NumLanes-1:0] lookup_cacheable;  // RD_S or RD_E
  logic [NumLanes-1:0] lookup_atomic;  // feeds the hot-page detector
  logic [NumLanes-1:0] lookup_ready;  // any lookup may go this cycle
  logic [NumLanes-1:0] cacheable_ready;  // an RD_S or RD_E may go this cycle
  bias_lookup_e [NumLanes-1:0] result;
  logic [NumLanes-1:0][BiasFillWidth-1:0] result_fill;  // BiasMiss: fill buffer list
  logic [NumLanes-1:0][BiasLockWidth-1:0] result_lock;  // BiasLocked: lock list

  // Waiter lists whose head may be resolved now
  logic [BiasFillBuffers-1:0] fill_release;
  logic [BiasLocks-1:0] lock_release;

  // Head waiter of one list, answered in the next cycle. BiasHost and
  // BiasDevice link it, BiasLocked with another list moves it to the tail of
  // that lock, and BiasLocked with its own lock or BiasMiss leaves it at the head.
  logic resolve_valid;
  logic resolve_on_lock;  // the list is lock resolve_lock, not a fill buffer
  logic [BiasFillWidth-1:0] resolve_fill;
  logic [BiasLockWidth-1:0] resolve_lock;
  logic [PageAddrWidth-1:0] resolve_page;
  logic resolve_cacheable;
  bias_lookup_e verdict;
  logic [BiasLockWidth-1:0] verdict_lock;

  // Drain of the entries linked on a flipping page. The tracker takes its
  // snapshot in the handshake cycle and pulses drain_done once every entry of
  // the snapshot has retired.
  logic drain_valid;
  logic drain_ready;
  logic [PageAddrWidth-1:0] drain_page;
  logic drain_done;

  modport tracker(
      output lookup_valid,
      output lookup_page,
      output lookup_cacheable,
      output lookup_atomic,
      input lookup_ready,
      input cacheable_ready,
      input result,
      input result_fill,
      input result_lock,
      input fill_release,
      input lock_release,
      output resolve_valid,
      output resolve_on_lock,
      output resolve_fill,
      output resolve_lock,
      output resolve_page,
      output resolve_cacheable,
      input verdict,
      input verdict_lock,
      input drain_valid,
      input drain_page,
      output drain_ready,
      output drain_done
  );
  modport bias(
      input lookup_valid,
      input lookup_page,
      input lookup_cacheable,
      input lookup_atomic,
      output lookup_ready,
      output cacheable_ready,
      output result,
      output result_fill,
      output result_lock,
      output fill_release,
      output lock_release,
      input resolve_valid,
      input resolve_on_lock,
      input resolve_fill,
      input resolve_lock,
      input resolve_page,
      input resolve_cacheable,
      output verdict,
      output verdict_lock,
      output drain_valid,
      output drain_page,
      input drain_ready,
      input drain_done
  );
endinterface
