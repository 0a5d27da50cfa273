// Heap allocator properties over a window of the heap (simulation and formal)
//
// Every granule of the window has a used bit and, where a live block starts, the
// block's class. A block handed out must not touch a used granule, and a free
// must name a live block by its start and class. Blocks never cross a chunk,
// so a window of whole chunks sees every block inside it whole. The window is
// known only from an init on, since state loaded after reset brings live
// blocks that were never seen here.
`ifndef SYNTHESIS
module thb_heap_props
  import thb_pkg::*;
  import thb_heap_pkg::*;
#(
    parameter int unsigned WindowChunk  = 1,
    parameter int unsigned WindowChunks = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic unload_i,

    input logic                 alloc_i,
    input logic [DirEntryW-1:0] alloc_offset_i,
    input logic [   ClassW-1:0] alloc_class_i,

    input logic                 free_i,
    input logic [DirEntryW-1:0] free_offset_i,
    input logic [   ClassW-1:0] free_class_i
);

  `include "thb_assert.svh"

  localparam int unsigned Granules = WindowChunks << ChunkGranuleW;
  localparam int unsigned LocalW = $clog2(Granules);
  localparam logic [DirEntryW-1:0] Base = DirEntryW'(WindowChunk) << ChunkGranuleW;

  logic                armed_q;
  logic [Granules-1:0] used_q;
  logic [Granules-1:0] used_d;
  logic [Granules-1:0] start_q;
  logic [Granules-1:0] start_d;
  logic [  ClassW-1:0] start_class_q[Granules];

  logic                alloc_in;
  logic                free_in;
  logic [  LocalW-1:0] alloc_local;
  logic [  LocalW-1:0] free_local;
  logic [Granules-1:0] alloc_mask;
  logic [Granules-1:0] free_mask;
  logic                overlap;
  logic                free_live;

  assign alloc_in = (alloc_offset_i >= Base) && (alloc_offset_i - Base < DirEntryW'(Granules));
  assign free_in = (free_offset_i >= Base) && (free_offset_i - Base < DirEntryW'(Granules));
  assign alloc_local = LocalW'(alloc_offset_i - Base);
  assign free_local = LocalW'(free_offset_i - Base);
  assign alloc_mask = ((Granules'(1) << class_granules(alloc_class_i)) - 1'b1) << alloc_local;
  assign free_mask = ((Granules'(1) << class_granules(free_class_i)) - 1'b1) << free_local;

  assign overlap = armed_q && alloc_in && ((used_q & alloc_mask) != '0);
  assign free_live = !armed_q || !free_in ||
      (start_q[free_local] && (start_class_q[free_local] == free_class_i));

  always_comb begin
    used_d  = used_q;
    start_d = start_q;
    if (free_i && free_in && free_live) begin
      used_d = used_d & ~free_mask;
      start_d[free_local] = 1'b0;
    end
    if (alloc_i && alloc_in) begin
      used_d = used_d | alloc_mask;
      start_d[alloc_local] = 1'b1;
    end
    if (clear_i) begin
      used_d  = '0;
      start_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      used_q  <= '0;
      start_q <= '0;
    end else begin
      armed_q <= (armed_q || clear_i) && !(clear_i && unload_i);
      used_q  <= used_d;
      start_q <= start_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i && alloc_in) begin
      start_class_q[alloc_local] <= alloc_class_i;
    end
  end

  // Immediate form, one expression each, for the formal tools
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      no_overlap_now :
      assert (!(alloc_i && overlap))
      else $error("%m: no_overlap_now");
      no_double_free_now :
      assert (!(free_i && !free_live))
      else $error("%m: no_double_free_now");
      aligned_now :
      assert (!(alloc_i && ((alloc_offset_i & (class_granules(alloc_class_i) - 1'b1)) != '0)))
      else $error("%m: aligned_now");
      never_zero_now :
      assert (!(alloc_i && (alloc_offset_i == '0)))
      else $error("%m: never_zero_now");
    end
  end

  // Concurrent form
  `THB_ASSERT(NoOverlap, alloc_i |-> !overlap)
  `THB_ASSERT(NoDoubleFree, free_i |-> free_live)
  `THB_ASSERT(Aligned, alloc_i |-> (alloc_offset_i & (class_granules(alloc_class_i) - 1'b1)) == '0)
  `THB_ASSERT(NeverZero, alloc_i |-> alloc_offset_i != '0)
  `THB_COVER(WindowUsed, alloc_i && alloc_in)
  `THB_COVER(WindowFreed, free_i && free_in)

endmodule
`endif
