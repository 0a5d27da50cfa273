// Heap allocator: sizes, state line layout and internal types
package thb_heap_pkg;

  import thb_pkg::*;

  // Head caches
  localparam int unsigned HeadDepth = 8;
  localparam int unsigned HeadCountW = 4;
  localparam int unsigned HeadPtrW = 3;
  localparam int unsigned RefillBelow = 4;  // refill a warm class while it holds fewer
  localparam int unsigned SpillAbove = 6;  // spill while a class holds more
  localparam int unsigned ClassW = SizeClassW;
  localparam int unsigned ClassSlots = 1 << ClassW;  // per-class arrays read by a class number
  localparam int unsigned SpareSlots = ClassSlots - NumSizeClasses;

  // Chunks: the bump region hands out 8 KiB blocks, every smaller block is split
  // from one. Chunk 0 is never used, so offset 0 is never handed out.
  localparam int unsigned TopClass = NumSizeClasses - 1;
  localparam int unsigned ChunkGranuleW = TopClass;  // 512 granules per chunk
  localparam int unsigned ChunkW = DirEntryW - ChunkGranuleW;  // 23
  localparam int unsigned BumpW = ChunkW + 1;  // up to 2^23 chunks
  localparam int unsigned MetaBitW = 9;  // 511 buddy bits in a chunk's line
  localparam int unsigned HeapChunkShift = GranuleOffW + ChunkGranuleW;  // 8 KiB
  localparam logic [BumpW-1:0] MaxChunks = BumpW'(1) << ChunkW;  // the 64 GiB limit

  // Refills in a row whose reads failed before the lists are given up
  localparam int unsigned RefillErrLimit = 4;
  localparam int unsigned RefillErrW = $clog2(RefillErrLimit + 1);

  // Writes kept until every one of them is answered, and the replays of them
  // after a failed one before the lists are given up
  localparam int unsigned WriteLogDepth = 8;
  localparam int unsigned WriteLogW = $clog2(WriteLogDepth + 1);
  localparam int unsigned WriteSlotW = $clog2(WriteLogDepth);
  localparam int unsigned WriteRetryLimit = 4;
  localparam int unsigned WriteRetryW = $clog2(WriteRetryLimit + 1);

  // A read waits while a logged write may share its line, told apart by the
  // low bits of the line index
  localparam int unsigned PendingW = 6;
  localparam int unsigned PendingLines = 1 << PendingW;

  // State line (line 0 of the metadata region), one 32-bit word each
  localparam int unsigned StateWordBump = 10;
  localparam int unsigned StateWordMagic = 15;
  localparam logic [31:0] StateMagic = 32'h4845_4150;
  localparam logic [31:0] StateMagicBump = 32'h4845_4142;  // lists given up, bump pointer only

  // Cache request IDs, one read of each kind in flight at most
  localparam logic [CacheReqIdW-1:0] IdMeta = 8'h01;
  localparam logic [CacheReqIdW-1:0] IdLink = 8'h02;
  localparam logic [CacheReqIdW-1:0] IdState = 8'h03;
  localparam logic [CacheReqIdW-1:0] IdWrite = 8'h80;

  typedef logic [DirEntryW-1:0] thb_heap_offset_t;

  // What a cache request carries; the port turns it into a line request
  typedef enum logic [2:0] {
    HeapReqRead  = 3'd0,  // line read
    HeapReqWord  = 3'd1,  // one 32-bit word of a line
    HeapReqByte  = 3'd2,  // one byte of a line
    HeapReqZero  = 3'd3,  // whole line of zeros
    HeapReqState = 3'd4   // whole state line
  } thb_heap_req_kind_e;

  typedef struct packed {
    thb_heap_req_kind_e     kind;
    logic                   meta;   // metadata region, else heap
    logic [DirEntryW-1:0]   index;  // line within the region
    logic [5:0]             lane;   // word (0 to 15) or byte (0 to 63)
    logic [31:0]            value;
    logic [CacheReqIdW-1:0] id;
  } thb_heap_req_t;

  // A logged write, sent again with IdWrite
  typedef struct packed {
    thb_heap_req_kind_e   kind;
    logic                 meta;
    logic [DirEntryW-1:0] index;
    logic [5:0]           lane;
    logic [31:0]          value;
  } thb_heap_write_t;

  // Background sequencer
  typedef enum logic [3:0] {
    SeqIdle         = 4'd0,
    SeqLoadWait     = 4'd1,
    SeqMetaWait     = 4'd2,
    SeqDecide       = 4'd3,
    SeqUnlinkWait   = 4'd4,
    SeqUnlinkMeta   = 4'd5,
    SeqUnlinkPrev   = 4'd6,
    SeqUnlinkNext   = 4'd7,
    SeqPush         = 4'd8,
    SeqPushPrev     = 4'd9,
    SeqRefillMeta   = 4'd10,
    SeqRefillWait   = 4'd11,
    SeqRefillPush   = 4'd12,
    SeqStateWait    = 4'd13,
    SeqMetaRead     = 4'd14,
    SeqRefillToggle = 4'd15
  } thb_heap_seq_e;

  // First buddy bit of class c in a chunk's line: 512 - (512 >> c)
  function automatic logic [MetaBitW-1:0] meta_bit(input logic [ClassW-1:0] size_class,
                                                   input logic [ChunkGranuleW-1:0] granule);
    logic [MetaBitW-1:0] base;
    logic [MetaBitW-1:0] pair;
    base = MetaBitW'(10'd512 - (10'd512 >> size_class));
    pair = MetaBitW'(granule >> (size_class + 1'b1));
    return base + pair;
  endfunction

  function automatic logic [DirEntryW-1:0] class_granules(input logic [ClassW-1:0] size_class);
    return DirEntryW'(1) << size_class;
  endfunction

endpackage
