// Front-end lock-table types
package thb_fe_pkg;

  import thb_pkg::*;

  // One entry per tag, background id and exclusive lock, so the table never fills
  localparam int unsigned ExclMax = 2;
  localparam int unsigned NumLockEntries = NumTags + NumBgIds + ExclMax;
  localparam int unsigned LockEntryW = $clog2(NumLockEntries);

  typedef enum logic [2:0] {
    OpUnlock  = 3'd0,
    OpCommit  = 3'd1,
    OpExclReq = 3'd2,
    OpArrival = 3'd3,
    OpBgReq   = 3'd4,
    OpGrant   = 3'd5,
    OpExclRel = 3'd6
  } thb_lock_op_e;

  // One lock operation between the search and the execute stage
  typedef struct packed {
    thb_lock_op_e          op;
    logic                  bg;
    logic                  marker;
    logic [TagW-1:0]       id;
    logic [LbnW-1:0]       lbn;
    logic                  hit;
    logic [LockEntryW-1:0] entry;
  } thb_lock_op_t;

endpackage
