// Block table: DRAM entry layout, slot table and list actions
package thb_blocks_pkg;
  import thb_pkg::*;

  localparam int unsigned NumSlots = 16;
  localparam int unsigned SlotIdW = 4;
  localparam int unsigned EntryWords = 8;
  localparam int unsigned EntryOffW = 5;
  localparam int unsigned BitmapWords = 32;
  localparam int unsigned BitmapWordW = 5;
  localparam int unsigned SourceFifoDepth = 2;

  localparam logic [PbnW-1:0] PbnNull = '1;
  // List of a victim that GC parks: the last one, which no victim request searches
  localparam logic [BucketW-1:0] ParkBucket = '1;
  // Units GC can program into without a grant, 0 to 2,048
  localparam int unsigned GcUnitsW = 12;
  localparam int unsigned SerialCountW = SerialW - 2;

  // Operation codes used inside the table only. The rebuild walk feeds one
  // OpRebuild per PB through the format source, and a code from a port that
  // names no operation is turned into OpIgnore, so it can never pass for one.
  localparam thb_blk_op_e OpIgnore = thb_blk_op_e'(4'hE);
  localparam thb_blk_op_e OpRebuild = thb_blk_op_e'(4'hF);

  // Cache request IDs: kind in [7:6], slot in [SlotIdW-1:0]
  typedef enum logic [1:0] {
    KindOpRead   = 2'd0,
    KindWrite    = 2'd1,
    KindListRead = 2'd2,
    KindPgsRead  = 2'd3
  } thb_blk_kind_e;

  // curpgs poll from GC
  typedef enum logic [1:0] {
    PgsIdle,
    PgsDrain,
    PgsRead,
    PgsWait
  } thb_pgs_state_e;

  typedef enum logic [2:0] {
    PbFree   = 3'd0,
    PbOpen   = 3'd1,
    PbClosed = 3'd2,
    PbListed = 3'd3,
    PbVictim = 3'd4,
    PbBad    = 3'd5,
    PbImage  = 3'd6,
    PbAside  = 3'd7
  } thb_pb_state_e;

  // One 32-byte entry at BLOCK_BASE + 32 * PBN, word 0 in bits [31:0]
  typedef struct packed {
    logic [1:0][31:0]      spare;         // words 7 and 6, always 0
    logic [31:0]           serial_high;   // word 5, serial bits 63:32
    logic [1:0]            next_zero;     // word 4 [31:30]
    logic [PbnW-1:0]       next;          // word 4 [29:0]
    logic [1:0]            prev_zero;     // word 3 [31:30]
    logic [PbnW-1:0]       prev;          // word 3 [29:0]
    logic [31:0]           serial_low;    // word 2, serial bits 31:0
    logic [1:0]            bucket_zero;   // word 1 [31:30]
    logic [BucketW-1:0]    bucket;        // word 1 [29:20]
    logic                  state_zero;    // word 1 [19]
    thb_pb_state_e         state;         // word 1 [18:16]
    logic [1:0]            pending_zero;  // word 1 [15:14]
    logic [PbLuCountW-1:0] pending;       // word 1 [13:0]
    logic [1:0]            maxpgs_zero;   // word 0 [31:30]
    logic [PbLuCountW-1:0] maxpgs;        // word 0 [29:16]
    logic [1:0]            curpgs_zero;   // word 0 [15:14]
    logic [PbLuCountW-1:0] curpgs;        // word 0 [13:0]
  } thb_pb_entry_t;

  localparam int unsigned WordCounts = 0;
  localparam int unsigned WordStatus = 1;
  localparam int unsigned WordSerial = 2;
  localparam int unsigned WordPrev = 3;
  localparam int unsigned WordNext = 4;
  localparam int unsigned WordSerialHigh = 5;

  function automatic logic [SerialW-1:0] entry_serial(logic [31:0] high, logic [31:0] low);
    return SerialW'({high, low});
  endfunction

  function automatic logic [31:0] serial_word(logic [SerialW-1:0] serial, logic high);
    logic [63:0] wide;
    wide = 64'(serial);
    return high ? wide[63:32] : wide[31:0];
  endfunction

  // Operation held in a slot, where count operations merge while the read is out
  typedef enum logic [3:0] {
    ClassCount     = 4'd0,
    ClassClose     = 4'd1,
    ClassBad       = 4'd2,
    ClassErased    = 4'd3,
    ClassFormat    = 4'd4,
    ClassFormatBad = 4'd5,
    ClassRecover   = 4'd6,
    ClassRebuild   = 4'd7,
    ClassNone      = 4'd8,
    ClassAside     = 4'd9
  } thb_slot_class_e;

  // List work for one PB after an operation
  typedef struct packed {
    logic [PbnW-1:0]      pbn;
    logic [LineAddrW-1:0] line;
    logic                 half;
    logic                 stale;       // links changed since the entry was read
    logic                 unlink;      // leave bucket list old_bucket, or the pool
    logic                 pool;        // the unlink is from the free pool
    logic                 link;        // join bucket list new_bucket
    logic                 push;        // join the free pool
    logic                 fresh;       // format: write the whole entry
    logic                 reopen;      // write serial into words 2 and 5
    logic [SerialW-1:0]   serial;
    logic [31:0]          counts;      // new word 0
    logic [31:0]          status;      // new word 1
    logic [PbnW-1:0]      prev;
    logic [PbnW-1:0]      next;
    logic [BucketW-1:0]   old_bucket;
    logic [BucketW-1:0]   new_bucket;
  } thb_blk_action_t;

  // An entry as read, with its counts already updated, on its way to decide
  typedef struct packed {
    logic [SlotIdW-1:0]    slot;
    thb_slot_class_e       cls;
    thb_pb_state_e         state;
    logic [BucketW-1:0]    bucket;
    logic [PbnW-1:0]       prev;
    logic [PbnW-1:0]       next;
    logic [PbLuCountW-1:0] curpgs;
    logic [PbLuCountW-1:0] maxpgs;
    logic [PbLuCountW-1:0] pending;
    logic                  same_serial;  // the entry holds the operation's serial
  } thb_blk_calc_t;

  function automatic logic [31:0] counts_word(logic [PbLuCountW-1:0] maxpgs,
                                              logic [PbLuCountW-1:0] curpgs);
    return {2'b00, maxpgs, 2'b00, curpgs};
  endfunction

  function automatic logic [31:0] status_word(logic [BucketW-1:0] bucket, thb_pb_state_e state,
                                              logic [PbLuCountW-1:0] pending);
    return {2'b00, bucket, 1'b0, state, 2'b00, pending};
  endfunction

  function automatic logic [31:0] link_word(logic [PbnW-1:0] pbn);
    return {2'b00, pbn};
  endfunction

endpackage
