// Scrub engine: local constants and types
package thb_scrub_pkg;

  import thb_pkg::*;

  // LU positions of one LB, with room for the count 1,024
  localparam int unsigned PosCountW = PosW + 1;

  // A PUA is the PB and the unit within it
  localparam int unsigned UnitW = PuaW - PbnW;

  // Background lookup ids 8 to 15
  localparam int unsigned ScrubBgIds = 8;
  localparam int unsigned ScrubBgIdW = 3;

  // Window of LUs between lookup and hand-off, indexed by position modulo its depth
  localparam int unsigned WinDepth = 64;
  localparam int unsigned WinW = 6;

  // OOB reads in flight, one record row per local tag
  localparam int unsigned NumReadTags = 2 ** FlashLocalW;
  localparam int unsigned ReadTagW = FlashLocalW;

  // Drops waiting for their event pulse
  localparam int unsigned DropCountW = 4;

  // Cache request ids of the scan
  localparam logic [CacheReqIdW-1:0] ScanIdDir = 8'd0;
  localparam logic [CacheReqIdW-1:0] ScanIdHdr = 8'd1;

  // One slot of a buffered OOB record, reduced to what the hand-off checks
  typedef struct packed {
    logic                 in_lb;  // slot below count and its LPN in the LB being scrubbed
    logic [PosW-1:0]      pos;
    logic [CompSizeW-1:0] size;
  } thb_scrub_slot_t;

  typedef thb_scrub_slot_t [MaxLusPerPu-1:0] thb_scrub_record_t;

  // LU leaving the window towards the hand-off
  typedef struct packed {
    logic             record;   // mapped, not dropped, has an OOB record to check
    logic             dropped;
    logic [PosW-1:0]  pos;
    logic [PuaW-1:0]  pua;
    logic [SlotW-1:0] slot;
    logic             read_ok;
  } thb_scrub_item_t;

  typedef enum logic [2:0] {
    CtrlIdle  = 3'd0,
    CtrlScan  = 3'd1,
    CtrlCheck = 3'd2,
    CtrlWant  = 3'd3,
    CtrlRun   = 3'd4
  } thb_scrub_ctrl_e;

  typedef enum logic [2:0] {
    ScanIdle    = 3'd0,
    ScanDirReq  = 3'd1,
    ScanDirWait = 3'd2,
    ScanEntry   = 3'd3,
    ScanHdrWait = 3'd4,
    ScanHdrAge  = 3'd5,
    ScanCheck   = 3'd6,
    ScanNext    = 3'd7
  } thb_scrub_scan_e;

endpackage
