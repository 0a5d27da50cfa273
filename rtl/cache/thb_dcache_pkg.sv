// Descriptor cache geometry and pipeline structures
package thb_dcache_pkg;

  import thb_pkg::*;

  // Geometry
  localparam int unsigned NumWays = 8;
  localparam int unsigned WayW = 3;
  localparam int unsigned NumSets = 512;
  localparam int unsigned SetW = 9;
  localparam int unsigned LineTagW = LineAddrW - SetW;
  localparam int unsigned TagRowW = NumWays * LineTagW;
  localparam int unsigned PlruW = NumWays - 1;
  localparam int unsigned NumBanks = 16;
  localparam int unsigned BankW = 4;
  localparam int unsigned BankDepth = 256;
  localparam int unsigned RowW = 8;
  localparam int unsigned ClientW = 3;

  // Park buffer and fill queue
  localparam int unsigned NumParkEntries = 32;
  localparam int unsigned ParkIdxW = 5;
  localparam int unsigned ParkCountW = 6;
  localparam int unsigned FillQueueDepth = 7;
  localparam int unsigned MshrCountW = 6;
  localparam int unsigned WbCountW = 4;

  typedef logic [SetW-1:0] thb_dc_set_t;
  typedef logic [WayW-1:0] thb_dc_way_t;
  typedef logic [LineTagW-1:0] thb_dc_tag_t;
  typedef logic [NumWays-1:0] thb_dc_ways_t;

  // Source of a pipeline operation
  typedef enum logic [2:0] {
    KindClient = 3'd0,
    KindReplay = 3'd1,
    KindFill   = 3'd2,
    KindRetry  = 3'd3,
    KindFlush  = 3'd4
  } thb_dc_kind_e;

  typedef enum logic [1:0] {
    MshrFree   = 2'd0,
    MshrNoWay  = 2'd1,
    MshrWait   = 2'd2,
    MshrReplay = 2'd3
  } thb_dc_mshr_state_e;

  // What S5 writes into the bank
  typedef enum logic [1:0] {
    WriteNone  = 2'd0,
    WriteMerge = 2'd1,
    WriteLine  = 2'd2
  } thb_dc_write_e;

  // Operation from S0 to S2
  typedef struct packed {
    thb_dc_kind_e       kind;
    logic [ClientW-1:0] client;
    logic [MshrIdW-1:0] mshr;
    logic               fill_err;
    thb_cache_req_t     req;
  } thb_dc_op_t;

  // Parked request
  typedef struct packed {
    logic [ClientW-1:0] client;
    thb_cache_req_t     req;
  } thb_dc_park_t;

  // Operation from S2 through S5
  typedef struct packed {
    thb_dc_set_t            set;
    thb_dc_way_t            way;
    logic                   bank_read;
    logic                   in_place;
    thb_dc_write_e          write;
    logic                   was_dirty;
    logic                   flush;
    logic                   wb_push;
    logic [WbIdW-1:0]       wb_slot;
    logic                   respond;
    thb_cache_status_e      status;
    logic [ClientW-1:0]     client;
    thb_cache_op_e          op;
    logic [CacheReqIdW-1:0] id;
    logic [LineBytes-1:0]   byte_en;
    logic [LineWordW-1:0]   cas_word;
    logic [31:0]            cas_expect;
    logic [31:0]            cas_new;
    logic [LineW-1:0]       data;
  } thb_dc_exec_t;

  // Line read or written by a stage, as S2 sees it for its hazard checks
  typedef struct packed {
    thb_dc_set_t set;
    thb_dc_way_t way;
    logic        bank_read;
    logic        in_place;
    logic        modifies;
  } thb_dc_loc_t;

  function automatic logic [BankW-1:0] dc_bank(thb_dc_set_t set, thb_dc_way_t way);
    return {way, set[SetW-1]};
  endfunction

  // Tree pseudo-LRU: bit 0 is the root, node n has children 2n+1 and 2n+2.
  // A node bit of 0 points the victim to its lower half.
  function automatic thb_dc_way_t dc_plru_victim(logic [PlruW-1:0] plru);
    logic half;
    logic quarter;
    half    = plru[0];
    quarter = plru[1+half];
    return {half, quarter, plru[3+{half, quarter}]};
  endfunction

  function automatic logic [PlruW-1:0] dc_plru_touch(logic [PlruW-1:0] plru, thb_dc_way_t way);
    logic [PlruW-1:0] next;
    next = plru;
    next[0] = !way[2];
    next[1+way[2]] = !way[1];
    next[3+{way[2], way[1]}] = !way[0];
    return next;
  endfunction

  // Lowest set bit as an index
  function automatic thb_dc_way_t dc_first_way(thb_dc_ways_t ways);
    thb_dc_way_t index;
    index = '0;
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (ways[way]) begin
        index = WayW'(way);
      end
    end
    return index;
  endfunction

endpackage
