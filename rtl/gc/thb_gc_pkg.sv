// GC relocation engine: local constants and types
package thb_gc_pkg;

  import thb_pkg::*;

  // Victim geometry
  localparam int unsigned UnitW = PuaW - PbnW;
  localparam int unsigned UnitCountW = UnitW + 1;

  // OOB reads in flight, one record buffer row per local tag
  localparam int unsigned NumReadTags = 2 ** FlashLocalW;
  localparam int unsigned ReadTagW = FlashLocalW;
  localparam logic [ReadTagW-1:0] EraseTag = '0;

  // Background lookups: ids 0 to 7 belong to GC
  localparam int unsigned GcBgIds = 8;
  localparam int unsigned GcBgIdW = 3;

  // Relocations queued for the packer, counting lookups in flight
  localparam int unsigned OutDepth = 16;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);

  // Polls of curpgs and victim retries
  localparam int unsigned BackoffCycles = 256;
  localparam int unsigned BackoffW = $clog2(BackoffCycles + 1);

  // One LU of a buffered OOB record
  typedef struct packed {
    logic [LpnW-1:0]      lpn;
    logic [CompSizeW-1:0] size;
  } thb_gc_lu_t;

  // Buffered OOB record of one PU, with the count clamped to 1 to 8
  typedef struct packed {
    thb_gc_lu_t [MaxLusPerPu-1:0] lus;
    logic [OobCountW-1:0]         count;
  } thb_gc_record_t;

  // Record handed to the lookup stage, with its unit
  typedef struct packed {
    thb_gc_record_t   record;
    logic [UnitW-1:0] unit;
  } thb_gc_pu_t;

  // One background lookup in flight
  typedef struct packed {
    logic [LpnW-1:0]      lpn;
    logic [CompSizeW-1:0] size;
    logic [UnitW-1:0]     unit;
    logic [SlotW-1:0]     slot;
  } thb_gc_pending_t;

  typedef enum logic [4:0] {
    GcIdle       = 5'd0,
    GcRetry      = 5'd1,
    GcVictimReq  = 5'd2,
    GcVictimWait = 5'd3,
    GcScan       = 5'd4,
    GcPollWait   = 5'd5,
    GcPollReq    = 5'd6,
    GcPollRsp    = 5'd7,
    GcFence      = 5'd8,
    GcErase      = 5'd9,
    GcEraseWait  = 5'd10,
    GcBlkOp      = 5'd11,
    GcCheck      = 5'd12,
    GcScrubFence = 5'd14,
    GcScrubClose = 5'd15,
    GcScrubDrain = 5'd16
  } thb_gc_state_e;

endpackage
