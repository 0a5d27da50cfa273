// Write packer types and sizes
package thb_packer_pkg;

  import thb_pkg::*;

  localparam int unsigned BatchIdxW = $clog2(BatchLus);
  localparam int unsigned BatchCountW = BatchIdxW + 1;
  localparam int unsigned FillW = OobEndW;
  localparam int unsigned UnitW = PuaW - PbnW;
  // Units a stream can program into without a grant, 0 to 2,048
  localparam int unsigned GcUnitsW = UnitW + 2;

  // Closed batches per stream: two on the host stream, one on GC and scrub
  localparam int unsigned HostBanks = 2;
  localparam int unsigned RelocBanks = 1;
  localparam int unsigned BankW = 1;

  // A program's local tag is {bank, PU index modulo the window}
  localparam int unsigned GlobalBankW = 2;
  localparam int unsigned WindowW = FlashLocalW - GlobalBankW;
  localparam int unsigned Window = 2 ** WindowW;
  localparam int unsigned PuHighW = BatchIdxW - WindowW;

  // Payload kept beside each LU, read back by arrival index
  localparam int unsigned RelocPayloadW = PuaW + SlotW + DirEntryW;

  // PBs left by a stream that still wait for their programs to complete
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned RetireW = $clog2(RetireDepth + 1);

  localparam logic [FillW-1:0] PuFill = FillW'(PuBytes);

  // One LU in a sorter or a closed batch, ordered by lpn
  typedef struct packed {
    logic [LpnW-1:0]      lpn;
    logic [CompSizeW-1:0] size;
    logic                 lb_last;
    logic [BatchIdxW-1:0] idx;
  } thb_packer_key_t;

  // Where the packing rule placed an LU of a closed batch
  typedef struct packed {
    logic [BatchIdxW-1:0]  pu;
    logic [SlotW-1:0]      slot;
    logic [OobOffsetW-1:0] offset;
  } thb_packer_place_t;

  // One PU of a closed batch
  typedef struct packed {
    logic [BatchIdxW-1:0] first;
    logic [OobCountW-1:0] count;
  } thb_packer_pu_t;

  // A program waiting in a stream for the shared command port
  typedef struct packed {
    thb_oob_t                         oob;
    logic [MaxLusPerPu-1:0][TagW-1:0] host_tag;
    logic [PuaW-1:0]                  pua;
    logic [FlashLocalW-1:0]           tag;
    logic [BatchIdxW-1:0]             pu;
    logic                             retry;
  } thb_packer_prog_t;

  // Sequence number and serial of a PU's first program, kept per PU for the
  // snapshot and addressed by {bank, PU}
  localparam int unsigned StampAddrW = GlobalBankW + BatchIdxW;

  typedef struct packed {
    logic [SeqW-1:0]    seq;
    logic [SerialW-1:0] serial;
  } thb_packer_stamp_t;

  // What a stream offers the snapshot: its oldest batch with a program
  // issued and the first LU of it not yet sent, or else the lowest serial of
  // the PBs it holds
  typedef struct packed {
    logic                   issued;
    logic [GlobalBankW-1:0] bank;
    logic [BatchIdxW-1:0]   pu;
    logic [SlotW-1:0]       slot;
    logic                   held;
    logic [SerialW-1:0]     serial;
  } thb_packer_view_t;

  // Payload of a GC or scrub LU
  typedef struct packed {
    logic [PuaW-1:0]      src_pua;
    logic [SlotW-1:0]     src_slot;
    logic [DirEntryW-1:0] scrub_dir;
  } thb_packer_reloc_t;

  // Completion as kept by the packer
  typedef struct packed {
    thb_flash_status_e      status;
    logic [FlashLocalW-1:0] tag;
  } thb_packer_cpl_t;

endpackage
