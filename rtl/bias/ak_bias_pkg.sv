// Sizes and states of the bias unit.
package ak_bias_pkg;
  import ak_pkg::*;

  // TABLE
  // One table line holds the bias bytes of 64 consecutive pages.
  localparam int unsigned PagesPerLine = LineBytes;
  localparam int unsigned PageIndexWidth = $clog2(PagesPerLine);
  localparam int unsigned TableLineWidth = PageAddrWidth - PageIndexWidth;
  localparam int unsigned PageMbWidth = PageAddrWidth - WindowGranuleWidth;  // page bits above 1 MB
  localparam int unsigned TableMbMax = 1 << PageMbWidth;  // a table this long covers every page
  localparam int unsigned LinesPerMbWidth = WindowGranuleWidth - LineOffsetWidth;
  localparam int unsigned ClearCountWidth = PageMbWidth + LinesPerMbWidth + 1;
  localparam int unsigned TableByteWidth = 8;

  // CACHE
  localparam int unsigned CacheSets = 256;
  localparam int unsigned CacheSetWidth = $clog2(CacheSets);
  localparam int unsigned CacheWays = 4;
  localparam int unsigned CacheWayWidth = $clog2(CacheWays);
  localparam int unsigned CacheTagWidth = TableLineWidth - CacheSetWidth;
  localparam int unsigned CacheWordWidth = CacheTagWidth + PagesPerLine;
  localparam int unsigned PlruWidth = CacheWays - 1;

  // WAITER LISTS
  localparam int unsigned WaiterCountWidth = EntryWidth + 1;
  localparam int unsigned FillCountWidth = $clog2(BiasFillBuffers + 1);
  localparam int unsigned LockCountWidth = $clog2(BiasLocks + 1);
  localparam int unsigned LockTakePorts = 3;  // resolver or sequencer, lane 0, lane 1

  // WRITE-BACKS OF BAD READS
  // Table reads are issued only while write-backs and reads outstanding
  // together stay within this, so a bad read always finds an entry.
  localparam int unsigned BiasRewrites = BiasFillBuffers;
  localparam int unsigned RewriteWidth = $clog2(BiasRewrites);
  localparam int unsigned RewriteCountWidth = $clog2(BiasRewrites + 1);

  // HOT-PAGE DETECTOR
  localparam int unsigned HotEntries = 16;
  localparam int unsigned HotIndexWidth = $clog2(HotEntries);
  localparam int unsigned HotCountWidth = 8;
  localparam int unsigned HotTimeWidth = 16;

  // FLIPS
  localparam int unsigned FlipLines = 1 << LinesPerPageWidth;
  localparam int unsigned FlipLineCountWidth = LinesPerPageWidth + 1;
  localparam int unsigned FlipSnoopsMax = 32;
  localparam int unsigned FlipSnoopCountWidth = $clog2(FlipSnoopsMax + 1);

  typedef enum logic [1:0] {
    FillFree,
    FillRead,  // table read to be issued
    FillWait,  // table read outstanding
    FillData   // bias bits held, waiters may be released
  } fill_state_e;

  typedef enum logic [1:0] {
    LockFree,
    LockHeld,    // flip pending or running
    LockRelease  // flip done, waiters being linked
  } lock_state_e;

  typedef enum logic [3:0] {
    SeqIdle,
    SeqCheck,        // steal a cache read to see if a hot page is device-biased already
    SeqCheckRead,
    SeqCheckData,
    SeqDrain,
    SeqDrainWait,
    SeqProbe,        // probes and recalls of a host-to-device flip
    SeqWrite,
    SeqWriteWait,
    SeqUpdate,       // steal a cache read of the line holding the page
    SeqUpdateRead,
    SeqUpdateData,
    SeqUpdateWrite,
    SeqUnlock
  } seq_state_e;

  /* verilator lint_off UNUSEDSIGNAL */  // each function reads its own field of the page
  // Table line of a page, which is also the bias cache key
  function automatic logic [TableLineWidth-1:0] table_line_of(input logic [PageAddrWidth-1:0] page);
    return page[PageAddrWidth-1:PageIndexWidth];
  endfunction

  function automatic logic [PageIndexWidth-1:0] page_index_of(input logic [PageAddrWidth-1:0] page);
    return page[PageIndexWidth-1:0];
  endfunction

  // Memory line that holds a table line
  function automatic logic [LineAddrWidth-1:0] table_address(
      input logic [DpaGranuleWidth-1:0] base, input logic [TableLineWidth-1:0] table_line);
    return {base, LinesPerMbWidth'(0)} + LineAddrWidth'(table_line);
  endfunction

  // Pages past the table are host-biased and have no byte
  function automatic logic page_in_table(input logic [DpaGranuleWidth-1:0] size,
                                         input logic [PageAddrWidth-1:0] page);
    return DpaGranuleWidth'(page[PageAddrWidth-1:WindowGranuleWidth]) < size;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bias bit of every page, bit 0 of each table byte
  function automatic logic [PagesPerLine-1:0] line_bias_bits(input logic [LineWidth-1:0] data);
    logic [PagesPerLine-1:0] bits;
    for (int page = 0; page < PagesPerLine; page++) begin
      bits[page] = data[8*page];
    end
    return bits;
  endfunction

  // Number of free fill buffers that stay untouched by the takes of one
  // cycle: the promised takes of lookups in the answer stage, and one prefetch
  // that only goes with three to spare.
  function automatic logic [3:0] spare_after(input logic [3:0] free, input logic [1:0] promised);
    logic [3:0] left;
    left = (free > 4'(promised)) ? free - 4'(promised) : 4'd0;
    return (left >= 4'd3) ? left - 4'd1 : left;
  endfunction

endpackage
