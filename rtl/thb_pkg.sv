// Shared widths, encodings and inter-unit structures
package thb_pkg;

  // ---------------------------------------------------------------------------
  // Drive geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned LusPerLb = 1024;
  localparam int unsigned PosW = 10;
  localparam int unsigned CountW = 11;
  localparam int unsigned LpnW = 40;
  localparam int unsigned LbnW = 30;
  localparam int unsigned PuaW = 40;
  localparam int unsigned PbnW = 30;
  localparam int unsigned SlotW = 3;
  localparam int unsigned MaxLusPerPu = 8;
  localparam int unsigned TimestampW = 28;
  localparam int unsigned DirEntryW = 32;
  localparam int unsigned SizeClassW = 4;
  localparam int unsigned HeapChunkCountW = 24;  // whole 8 KiB chunks of the heap, up to 2^23
  localparam int unsigned NumSizeClasses = 10;
  localparam int unsigned CompSizeW = 13;
  localparam int unsigned PuBytes = 4096;

  localparam logic [PuaW-1:0] PuaNull = '1;

  // ---------------------------------------------------------------------------
  // Ports and memory system
  // ---------------------------------------------------------------------------
  localparam int unsigned NumTags = 64;
  localparam int unsigned NumBgIds = 16;
  localparam int unsigned TagW = 6;
  localparam int unsigned AddrW = 40;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned LineW = 512;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned LineAddrW = AddrW - LineOffW;
  localparam int unsigned LineWords = LineW / 32;
  localparam int unsigned LineWordW = 4;
  localparam int unsigned EccW = 11;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned GranuleOffW = 4;

  // ---------------------------------------------------------------------------
  // Descriptor header (first 128 bits of every descriptor)
  // ---------------------------------------------------------------------------
  localparam int unsigned DescHdrW = 128;
  localparam int unsigned MapWords = 32;
  localparam int unsigned MapLenW = 5;
  localparam int unsigned MapWidthW = 3;
  localparam int unsigned PpaEntryW = 43;
  localparam int unsigned NumMaps = 4;

  typedef struct packed {
    logic [SizeClassW-1:0] size_class;  // [127:124]
    logic [CountW-1:0]     pm_count;    // [123:113]
    logic [CountW-1:0]     num_ppa;     // [112:102]
    logic [LbnW-1:0]       lbn;         // [101:72]
    logic [PuaW-1:0]       bp0;         // [71:32]
    logic [TimestampW-1:0] timestamp;   // [31:4]
    logic                  flag_sm;     // [3]
    logic                  flag_cm;     // [2]
    logic                  flag_am;     // [1]
    logic                  flag_bp1;    // [0]
  } thb_desc_hdr_t;

  // One byte of the map-header word; byte 0 am, 1 cm0, 2 sm, 3 cm1
  typedef struct packed {
    logic [MapLenW-1:0]   len_words;  // [7:3], 0 for a plain map
    logic [MapWidthW-1:0] width;      // [2:0], 0 plain, k = 1..7 run-length
  } thb_map_hdr_t;

  typedef enum logic [1:0] {
    MapAm  = 2'd0,
    MapCm0 = 2'd1,
    MapSm  = 2'd2,
    MapCm1 = 2'd3
  } thb_map_e;

  typedef struct packed {
    thb_map_hdr_t cm1;
    thb_map_hdr_t sm;
    thb_map_hdr_t cm0;
    thb_map_hdr_t am;
  } thb_map_hdr_word_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;  // [42:40] slot of the run's first LU
    logic [PuaW-1:0]  pua;   // [39:0]
  } thb_ppa_entry_t;

  // ---------------------------------------------------------------------------
  // Translation interface
  // ---------------------------------------------------------------------------
  typedef enum logic {
    XltLookup = 1'b0,
    XltWrite  = 1'b1
  } thb_xlt_op_e;

  localparam int unsigned RspStatusW = 4;

  typedef enum logic [RspStatusW-1:0] {
    RspOk       = 4'd0,
    RspUnmapped = 4'd1,
    RspErrRange = 4'd2,
    RspErrTag   = 4'd3,
    RspErrDesc  = 4'd4,
    RspErrMem   = 4'd5,
    RspErrHeap  = 4'd6,
    RspErrWrite = 4'd7,
    RspErrFull  = 4'd8
  } thb_rsp_status_e;

  typedef struct packed {
    thb_xlt_op_e     op;
    logic [TagW-1:0] tag;
    logic [LpnW-1:0] lpn;
  } thb_xlt_req_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    thb_rsp_status_e  status;
    logic [SlotW-1:0] slot;
    logic [PuaW-1:0]  pua;
  } thb_xlt_rsp_t;

  typedef struct packed {
    logic [TagW-1:0]      tag;
    logic [CompSizeW-1:0] size;
  } thb_comp_size_t;

  // ---------------------------------------------------------------------------
  // Front end and lookup engine
  // ---------------------------------------------------------------------------
  typedef enum logic {
    LookupHost = 1'b0,
    LookupBg   = 1'b1
  } thb_lookup_class_e;

  typedef struct packed {
    thb_lookup_class_e cls;
    logic [TagW-1:0]   id;
    logic [LpnW-1:0]   lpn;
  } thb_lookup_req_t;

  typedef struct packed {
    thb_lookup_class_e cls;
    logic [TagW-1:0]   id;
    thb_rsp_status_e   status;
    logic [SlotW-1:0]  slot;
    logic [PuaW-1:0]   pua;
  } thb_lookup_rsp_t;

  // Shared lock release, sent after the last descriptor read
  typedef struct packed {
    thb_lookup_class_e cls;
    logic [TagW-1:0]   id;
  } thb_unlock_t;

  // Background (GC and scrub) lookup into the front end
  typedef struct packed {
    logic [TagW-1:0] id;
    logic [LpnW-1:0] lpn;
  } thb_bg_req_t;

  // Front end to write packer: one LU of the host stream
  typedef struct packed {
    logic [TagW-1:0]      tag;
    logic [LpnW-1:0]      lpn;
    logic [CompSizeW-1:0] size;
  } thb_host_lu_t;

  // Update engine to front end: one host LU committed (or failed)
  typedef struct packed {
    logic [TagW-1:0]  tag;
    thb_rsp_status_e  status;
    logic [SlotW-1:0] slot;
    logic [PuaW-1:0]  pua;
  } thb_commit_t;

  // ---------------------------------------------------------------------------
  // Descriptor cache clients
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ClientLookup = 3'd0,
    ClientUpdate = 3'd1,
    ClientHeap   = 3'd2,
    ClientBlock  = 3'd3,
    ClientScrub  = 3'd4,
    ClientCkpt   = 3'd5
  } thb_cache_client_e;
  localparam int unsigned NumCacheClients = 6;
  localparam int unsigned CacheReqIdW = 8;

  typedef enum logic [2:0] {
    CacheRead      = 3'd0,
    CacheWriteMask = 3'd1,
    CacheWriteFull = 3'd2,
    CacheCas       = 3'd3,
    CacheFlushAll  = 3'd4,
    CacheInvalAll  = 3'd5
  } thb_cache_op_e;

  typedef enum logic [1:0] {
    CacheOk     = 2'd0,
    CacheErrEcc = 2'd1,
    CacheErrAxi = 2'd2
  } thb_cache_status_e;

  typedef struct packed {
    thb_cache_op_e          op;
    logic [CacheReqIdW-1:0] id;
    logic [LineAddrW-1:0]   line;
    logic [LineBytes-1:0]   byte_en;
    logic [LineW-1:0]       data;
    logic [LineWordW-1:0]   cas_word;
    logic [31:0]            cas_expect;
    logic [31:0]            cas_new;
  } thb_cache_req_t;

  typedef struct packed {
    logic [CacheReqIdW-1:0] id;
    thb_cache_status_e      status;
    logic                   cas_ok;
    logic [LineW-1:0]       data;
  } thb_cache_rsp_t;

  // ---------------------------------------------------------------------------
  // Cache to AXI4 master
  // ---------------------------------------------------------------------------
  localparam int unsigned NumMshrs = 32;
  localparam int unsigned MshrIdW = 5;
  localparam int unsigned NumWbSlots = 8;
  localparam int unsigned WbIdW = 3;

  typedef struct packed {
    logic [MshrIdW-1:0]   mshr;
    logic [LineAddrW-1:0] line;
  } thb_fill_req_t;

  typedef struct packed {
    logic [MshrIdW-1:0] mshr;
    logic               err;
    logic [LineW-1:0]   data;
  } thb_fill_rsp_t;

  typedef struct packed {
    logic [WbIdW-1:0]     slot;
    logic [LineAddrW-1:0] line;
    logic [LineW-1:0]     data;
  } thb_wb_req_t;

  typedef struct packed {
    logic [WbIdW-1:0] slot;
    logic             err;
  } thb_wb_rsp_t;

  // ---------------------------------------------------------------------------
  // Out-of-band record and flash commands
  // ---------------------------------------------------------------------------
  localparam int unsigned SeqW = 64;
  localparam int unsigned SerialW = 64;
  localparam int unsigned OobCountW = 4;
  localparam int unsigned OobOffsetW = 12;
  localparam int unsigned OobEndW = 13;
  localparam int unsigned FlashCmdIdW = 8;

  typedef enum logic [1:0] {
    StreamHost  = 2'd0,
    StreamGc    = 2'd1,
    StreamScrub = 2'd2,
    StreamCkpt  = 2'd3
  } thb_stream_e;

  typedef struct packed {
    logic [LpnW-1:0]       lpn;
    logic [OobOffsetW-1:0] offset;
    logic [PuaW-1:0]       src_pua;
    logic [SlotW-1:0]      src_slot;
  } thb_oob_slot_t;

  typedef struct packed {
    thb_oob_slot_t [MaxLusPerPu-1:0] slots;
    logic [OobEndW-1:0]              end_offset;
    logic [OobCountW-1:0]            count;
    logic [SerialW-1:0]              open_serial;
    logic [SeqW-1:0]                 first_seq;  // seq of the PU's first program
    logic [SeqW-1:0]                 seq;
    logic [TimestampW-1:0]           timestamp;
    thb_stream_e                     stream;
  } thb_oob_t;

  typedef enum logic [2:0] {
    FlashReadOob     = 3'd0,
    FlashReadDram    = 3'd1,
    FlashProgram     = 3'd2,
    FlashProgramDram = 3'd3,
    FlashErase       = 3'd4
  } thb_flash_op_e;

  typedef enum logic [2:0] {
    FlashOk            = 3'd0,
    FlashErased        = 3'd1,
    FlashProgramFail   = 3'd2,
    FlashEraseFail     = 3'd3,
    FlashUncorrectable = 3'd4
  } thb_flash_status_e;

  typedef struct packed {
    thb_oob_t                         oob;
    logic [MaxLusPerPu-1:0][TagW-1:0] host_tag;
    logic [AddrW-1:0]                 dram_addr;
    logic [PuaW-1:0]                  pua;
    thb_flash_op_e                    op;
    logic [FlashCmdIdW-1:0]           id;
  } thb_flash_cmd_t;

  typedef struct packed {
    thb_oob_t               oob;
    thb_flash_status_e      status;
    logic [FlashCmdIdW-1:0] id;
  } thb_flash_cpl_t;

  // ---------------------------------------------------------------------------
  // Write path: packer, update engine, heap, block table, flash command unit
  // ---------------------------------------------------------------------------
  localparam int unsigned BatchLus = 64;
  localparam int unsigned NumStreams = 3;
  localparam int unsigned PbLuCountW = 14;  // LUs programmed into one PB, 0 to 8,192
  localparam int unsigned NumBuckets = 1024;
  localparam int unsigned BucketW = 10;
  localparam int unsigned FlashClientW = 2;
  localparam int unsigned FlashLocalW = FlashCmdIdW - FlashClientW;
  localparam int unsigned NumFlashClients = 4;
  localparam int unsigned TimerW = 16;
  localparam int unsigned ScrubScanW = 10;

  // Flash command clients; a command ID is {client, local tag}
  typedef enum logic [FlashClientW-1:0] {
    FlashClientPacker = 2'd0,
    FlashClientGc     = 2'd1,
    FlashClientScrub  = 2'd2,
    FlashClientCkpt   = 2'd3
  } thb_flash_client_e;

  // Packer to update engine: one LU of an LB group, groups in LPN order
  typedef struct packed {
    thb_stream_e          stream;
    logic                 last;       // last LU of its LB group
    logic [TagW-1:0]      tag;        // host stream only
    logic [LpnW-1:0]      lpn;
    logic [PuaW-1:0]      pua;        // new location
    logic [SlotW-1:0]     slot;
    logic [PuaW-1:0]      src_pua;    // GC and scrub: where the LU must still resolve
    logic [SlotW-1:0]     src_slot;
    logic [DirEntryW-1:0] scrub_dir;  // scrub: directory entry the CAS expects
  } thb_upd_lu_t;

  // GC and scrub engines to the packer: one LU to relocate
  typedef struct packed {
    logic                 lb_last;    // scrub: last LU of its LB
    logic [LpnW-1:0]      lpn;
    logic [CompSizeW-1:0] size;
    logic [PuaW-1:0]      src_pua;
    logic [SlotW-1:0]     src_slot;
    logic [DirEntryW-1:0] scrub_dir;
  } thb_reloc_lu_t;

  // Heap allocator
  typedef struct packed {
    logic                 ok;      // 0 when the heap is exhausted
    logic [DirEntryW-1:0] offset;  // 16-byte granules from HEAP_BASE
  } thb_heap_alloc_rsp_t;

  typedef struct packed {
    logic [SizeClassW-1:0] size_class;
    logic [DirEntryW-1:0]  offset;
  } thb_heap_free_t;

  // Block table operations
  typedef enum logic [3:0] {
    BlkProgrammed = 4'd0,  // count LUs programmed: maxpgs, curpgs, pending += count
    BlkCommitted  = 4'd1,  // count programmed LUs committed or failed: pending -= count
    BlkInvalidate = 4'd2,  // count LUs no longer referenced: curpgs -= count
    BlkClose      = 4'd3,  // PB full, no further programs
    BlkBad        = 4'd4,  // program or erase failure: PB leaves allocation
    BlkErased     = 4'd5,  // erased after GC: counts cleared, PB joins the free pool
    BlkFormat     = 4'd6,  // erased by format: entry written fresh, PB joins the pool
    BlkFormatBad  = 4'd7,  // erase failed during format: entry written fresh as bad
    BlkRecover    = 4'd8,  // recovery: PB reopened with serial, counts cleared, off every list
    BlkAside      = 4'd9   // GC: an emptied victim waits for a checkpoint before its erase
  } thb_blk_op_e;

  typedef enum logic [1:0] {
    BlkSrcPacker = 2'd0,
    BlkSrcUpdate = 2'd1,
    BlkSrcGc     = 2'd2,
    BlkSrcFormat = 2'd3   // format, checkpoint and recovery, one at a time
  } thb_blk_src_e;
  localparam int unsigned NumBlkSources = 4;

  typedef struct packed {
    logic [SerialW-1:0]    serial;  // BlkRecover only, 0 otherwise
    thb_blk_op_e           op;
    logic [PbnW-1:0]       pbn;
    logic [PbLuCountW-1:0] count;
  } thb_blk_op_t;

  // A free PB handed to a stream, with its block-open serial
  typedef struct packed {
    logic [PbnW-1:0]    pbn;
    logic [SerialW-1:0] serial;
  } thb_pb_grant_t;

  typedef struct packed {
    logic [PbnW-1:0]       pbn;
    logic [PbLuCountW-1:0] curpgs;
    logic [PbLuCountW-1:0] maxpgs;
    logic [SerialW-1:0]    serial;
  } thb_victim_t;

  // ---------------------------------------------------------------------------
  // Checkpoint and recovery
  // ---------------------------------------------------------------------------
  localparam int unsigned CkptGenW = 32;
  localparam logic [LpnW-1:0] CkptMagic = 40'h54_4842_4350;  // "THBCP"

  // Where one stream's replay starts: the oldest unit programmed but not
  // committed, or else the next unit the stream will program; valid 0 when the
  // stream holds no PB at all
  typedef struct packed {
    logic               valid;
    logic [SerialW-1:0] serial;  // block-open serial of the PB holding it
    logic [SeqW-1:0]    seq;     // program sequence number of that unit
    logic [SlotW-1:0]   slot;    // first slot of that unit not yet committed
  } thb_stream_start_t;

  // Write-path snapshot read by the checkpoint at its quiet point
  typedef struct packed {
    thb_stream_start_t [NumStreams-1:0] start;
    logic [SeqW-1:0]                    seq_next;  // packer's next sequence number
  } thb_wr_snapshot_t;

  // Record log in the anchor PBs after the data PBs, and the image list
  localparam int unsigned CkptAnchors = 4;
  localparam int unsigned CkptAnchorW = 2;
  localparam int unsigned CkptImagePbsMax = 1024;
  localparam int unsigned CkptListW = 10;
  localparam int unsigned CkptRecordsPerAnchor = 512;

  // Commit record, laid over the OOB of the record unit. stream, timestamp and
  // generation sit where thb_oob_t has stream, timestamp and seq.
  localparam int unsigned OobW = $bits(thb_oob_t);
  localparam int unsigned RecordUsedW = 1 + CkptAnchorW + CkptAnchors + 2 * PbnW + 1 + LpnW + 32 +
      NumStreams * SerialW + NumStreams * $bits(thb_stream_start_t) + 2 * SeqW + TimestampW + 2;

  typedef struct packed {
    logic [OobW-RecordUsedW-1:0]        zero;
    logic                               next_ready;   // next_anchor is prepared
    logic [CkptAnchorW-1:0]             next_anchor;
    logic [CkptAnchors-1:0]             anchor_bad;
    logic [PbnW-1:0]                    image_pbs;    // I
    logic [PbnW-1:0]                    image_head;   // image PB 0
    logic                               copy;         // 0 or 1
    logic [LpnW-1:0]                    magic;        // CkptMagic
    logic [31:0]                        units;        // U
    logic [NumStreams-1:0][SerialW-1:0] serial_next;
    thb_stream_start_t [NumStreams-1:0] start;
    logic [SeqW-1:0]                    seq_next;
    logic [SeqW-1:0]                    generation;
    logic [TimestampW-1:0]              timestamp;
    thb_stream_e                        stream;       // StreamCkpt
  } thb_ckpt_record_t;

  // OOB of an image unit: its image PB and the next one, which chain the image
  localparam int unsigned ImageOobUsedW = 2 * PbnW + SeqW + TimestampW + 2;

  typedef struct packed {
    logic [OobW-ImageOobUsedW-1:0] zero;
    logic [PbnW-1:0]               index;       // image PB of the unit
    logic [PbnW-1:0]               next;        // next image PB, all ones in the last
    logic [SeqW-1:0]               generation;
    logic [TimestampW-1:0]         timestamp;
    thb_stream_e                   stream;      // StreamCkpt
  } thb_ckpt_image_oob_t;

  // ---------------------------------------------------------------------------
  // Register unit
  // ---------------------------------------------------------------------------
  // Fields added later sit at the top, so the older fields keep their bits
  typedef struct packed {
    logic                  ckpt_on;        // checkpoints on, record log in the anchors
    logic [TimestampW-1:0] scrub_period;   // timestamp ticks between scrub tokens, 0 off
    logic [TimestampW-1:0] scrub_age;      // minimum descriptor age in timestamp ticks
    logic [CountW-1:0]     scrub_count;    // minimum page-mapped count
    logic [ScrubScanW-1:0] scrub_scan;     // LBs scanned per token
    logic [TimestampW-1:0] ckpt_period;    // timestamp ticks between checkpoints, 0 off
    logic [PbnW-1:0]       ckpt_pbs;       // image PBs I, 0 with checkpoints off
    logic              enable;
    logic [LbnW-1:0]   lb_count;
    logic [PbnW-1:0]   pb_count;
    logic [AddrW-1:0]  dir_base;
    logic [AddrW-1:0]  heap_base;
    logic [AddrW-1:0]  heap_size;
    logic [AddrW-1:0]  heap_meta_base;
    logic [AddrW-1:0]  block_base;
    logic [AddrW-1:0]  ckpt_base;
    logic [PbnW-1:0]   gc_threshold;
    logic [PbnW-1:0]   reserve;
    logic [TimerW-1:0] batch_timeout;
    logic [TimerW-1:0] ts_prescale;
  } thb_cfg_t;

  // Register commands, one-cycle pulses
  typedef struct packed {
    logic flush;       // write every dirty cache line back
    logic recover;     // load the newest checkpoint and replay
    logic checkpoint;  // take a checkpoint
    logic format;
  } thb_cmd_t;

  // Clock-enable activity counted per unit
  localparam int unsigned ActFe = 0;
  localparam int unsigned ActLookup = 1;
  localparam int unsigned ActCache = 2;
  localparam int unsigned ActAxi = 3;
  localparam int unsigned ActUpdate = 4;
  localparam int unsigned ActHeap = 5;
  localparam int unsigned ActPacker = 6;
  localparam int unsigned ActBlock = 7;
  localparam int unsigned ActGc = 8;
  localparam int unsigned ActScrub = 9;
  localparam int unsigned ActCkpt = 10;
  localparam int unsigned ActFlash = 11;
  localparam int unsigned NumActivity = 12;

  // Event pulses counted by the register unit and raised as interrupts
  typedef struct packed {
    logic drive_full;         // the host ran out of space with nothing to collect
    logic gc_victim_done;     // a victim was erased
    logic gc_relocated;       // an LU was handed to the GC stream
    logic read_uncorrectable; // a GC or scrub OOB read came back uncorrectable
    logic scrub_lb_done;      // scrub handed the last LU of an LB to its stream
    logic scrub_dropped;      // a scrub LU was dropped before its copy
    logic ckpt_done;          // a checkpoint wrote its commit record
    logic ckpt_fail;          // a checkpoint ended without a commit record
    logic recover_done;       // recovery brought the block online
    logic recover_fail;       // recovery found no complete checkpoint or failed
    logic write_done;
    logic heap_exhausted;
    logic bad_block;
    logic flash_unknown_cpl;
    logic reserve_stall;
    logic format_done;
    logic lookup_done;
    logic fe_err_rsp;
    logic lookup_err_rsp;
    logic bad_size;
    logic bad_release;
    logic desc_err;
    logic mem_err;
    logic cache_hit;
    logic cache_miss;
    logic ecc_corrected;
    logic ecc_uncorrected;
    logic axi_err;
    logic dirty_loss;
  } thb_event_t;

endpackage
