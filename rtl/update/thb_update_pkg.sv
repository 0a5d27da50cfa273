// Update engine internal types
package thb_update_pkg;

  import thb_pkg::*;

  // Group buffer: one LB group of at most one batch
  localparam int unsigned MaxGroupLus = BatchLus;
  localparam int unsigned LuIdxW = $clog2(MaxGroupLus);
  localparam int unsigned LuCountW = LuIdxW + 1;

  // Old and new descriptor lines, 6,044 bytes at most plus the start offset
  localparam int unsigned MaxDescLines = 128;
  localparam int unsigned DescLineW = $clog2(MaxDescLines);
  localparam int unsigned PpaIdxW = PosW;

  // The old ppa RAM holds eight entries per row, with even and odd rows in
  // two banks, so the decode and the writer move a pair of rows (sixteen
  // entries, 688 bits) a cycle. That is more than a line, so the copy keeps up
  // with the cache port.
  localparam int unsigned PpaPerRow = 8;
  localparam int unsigned PpaSelW = 3;
  localparam int unsigned PpaRows = LusPerLb / PpaPerRow;
  localparam int unsigned PpaRowW = PpaIdxW - PpaSelW;
  localparam int unsigned PpaRowBits = PpaPerRow * PpaEntryW;
  localparam int unsigned PpaPairW = PpaRowW - 1;
  localparam int unsigned MapW = LusPerLb;

  // A plain map moves a line's worth of bits a cycle, two chunks per map
  localparam int unsigned PlainBits = 512;
  localparam int unsigned PlainChunks = MapW / PlainBits;
  localparam int unsigned PlainChunkW = $clog2(PlainChunks);

  // Cache request ids: fetches carry the line number, the rest a kind
  localparam logic [CacheReqIdW-1:0] IdDir = 8'h00;
  localparam logic [CacheReqIdW-1:0] IdWrite = 8'h01;
  localparam logic [CacheReqIdW-1:0] IdCas = 8'h02;
  localparam int unsigned IdFetchBit = 7;

  // Sum of sixteen group popcounts as a tree of adders
  function automatic logic [CountW-1:0] sum_groups(logic [15:0][6:0] parts);
    logic [7:0][7:0] level1;
    logic [3:0][8:0] level2;
    logic [1:0][9:0] level3;
    for (int i = 0; i < 8; i++) begin
      level1[i] = 8'(parts[2*i]) + 8'(parts[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      level2[i] = 9'(level1[2*i]) + 9'(level1[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      level3[i] = 10'(level2[2*i]) + 10'(level2[2*i+1]);
    end
    return CountW'(level3[0]) + CountW'(level3[1]);
  endfunction

  // One LU of the group buffer
  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic [PosW-1:0]  pos;
    logic [PuaW-1:0]  pua;
    logic [SlotW-1:0] slot;
    logic [PuaW-1:0]  src_pua;
    logic [SlotW-1:0] src_slot;
  } thb_upd_entry_t;

  // A location: PUA and slot, NULL when the PUA is all ones
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [PuaW-1:0]  pua;
  } thb_upd_loc_t;

  typedef thb_upd_loc_t [PpaPerRow-1:0] thb_upd_ppa_row_t;
  typedef thb_upd_ppa_row_t [1:0] thb_upd_ppa_pair_t;

  // Translation of one position of the old descriptor
  typedef enum logic [1:0] {
    XltUnmapped = 2'd0,  // no descriptor, or a NULL run
    XltBlock    = 2'd1,  // am = 1
    XltPage     = 2'd2   // am = 0 in a mapped run
  } thb_upd_xlt_kind_e;

  typedef struct packed {
    thb_upd_xlt_kind_e kind;
    logic              am;         // old am bit
    logic              run_start;  // old sm bit
    logic [CountW-1:0] rank_sm;    // ones of sm in [0, pos]
    thb_upd_loc_t      loc;        // page-mapped location or NULL
    thb_upd_loc_t      block_loc;  // block-part location (am = 1)
    logic              corrupt;
  } thb_upd_xlt_t;

  // What a translation is for: the LU's own position, the one before or after
  typedef enum logic [1:0] {
    XltForPrev = 2'd0,
    XltForCur  = 2'd1,
    XltForNext = 2'd2
  } thb_upd_xlt_role_e;

  // Group outcome
  typedef enum logic [1:0] {
    GroupOk      = 2'd0,
    GroupErrMem  = 2'd1,
    GroupErrDesc = 2'd2,
    GroupErrHeap = 2'd3
  } thb_upd_result_e;

  // Group sequencer
  typedef enum logic [4:0] {
    StIdle      = 5'd0,
    StTake      = 5'd1,
    StLock      = 5'd2,
    StDirWait   = 5'd4,
    StFetch     = 5'd5,
    StWalk      = 5'd6,
    StFinal     = 5'd7,
    StSize      = 5'd8,
    StAllocWait = 5'd10,
    StEmit      = 5'd11,
    StWriteWait = 5'd12,
    StCasWait   = 5'd14,
    StFree      = 5'd15,
    StFinish    = 5'd17,
    StDirGo     = 5'd19,
    StAllocFail = 5'd21,
    StDrain     = 5'd22
  } thb_upd_state_e;

  // One step of the new ppa list: copy old entries up to copy_to, append entry
  // when has_entry is set, and go on from old entry skip_to
  localparam int unsigned OpsDepth = 2 * MaxGroupLus + 2;
  localparam int unsigned OpsAddrW = $clog2(OpsDepth);

  typedef struct packed {
    logic              has_entry;
    logic [CountW-1:0] copy_to;
    logic [CountW-1:0] skip_to;
    thb_upd_loc_t      entry;
  } thb_upd_op_t;

  // Translation results queued for the walk
  typedef struct packed {
    thb_upd_xlt_role_e role;
    logic              last;  // last LU of the group (with the role of its final item)
    thb_upd_xlt_t      xlt;
    thb_upd_entry_t    lu;
  } thb_upd_item_t;

  // Per-LU result of the walk, read back for the block-table ops
  typedef struct packed {
    logic            applied;
    logic            old_valid;  // an old location stopped being referenced
    logic [PbnW-1:0] old_pbn;
  } thb_upd_outcome_t;

endpackage
