// Allocator properties at its ports: blocks handed out never overlap
`include "thb_assert.svh"

module thb_heap_alloc_props
  import thb_pkg::*;
#(
    parameter int unsigned WindowChunk  = 1,
    parameter int unsigned WindowChunks = 1
) (
    // The properties read only some payload fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic init_i,
    input logic reload_i,

    input logic                  alloc_req_valid_i,
    input logic                  alloc_req_ready_o,
    input logic [SizeClassW-1:0] alloc_class_i,

    input logic                alloc_rsp_valid_o,
    input thb_heap_alloc_rsp_t alloc_rsp_o,

    input logic           free_valid_i,
    input logic           free_ready_o,
    input thb_heap_free_t free_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ChunkGranules = 512;
  localparam int unsigned Granules = WindowChunks * ChunkGranules;
  localparam int unsigned LocalW = $clog2(Granules);
  localparam logic [DirEntryW-1:0] Base = DirEntryW'(WindowChunk * ChunkGranules);
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned QueueW = 2;
  localparam int unsigned TopClass = NumSizeClasses - 1;

  function automatic logic [DirEntryW-1:0] granules(logic [SizeClassW-1:0] size_class);
    return DirEntryW'(1) << size_class;
  endfunction

  // Classes of the requests accepted and not yet answered
  logic [SizeClassW-1:0] queue_q      [QueueDepth];
  logic [    QueueW-1:0] queued_q;
  logic                  alloc_fire;
  logic [SizeClassW-1:0] answer_class;

  assign alloc_fire   = alloc_req_valid_i && alloc_req_ready_o;
  assign answer_class = queue_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + QueueW'(alloc_fire) - QueueW'(alloc_rsp_valid_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_rsp_valid_o) begin
      for (int index = 0; index < QueueDepth - 1; index++) begin
        queue_q[index] <= queue_q[index+1];
      end
    end
    if (alloc_fire) begin
      queue_q[32'(queued_q)-32'(alloc_rsp_valid_o)] <= alloc_class_i;
    end
  end

  // Live blocks of the window, known from the first init on
  logic                  armed_q;
  logic [  Granules-1:0] used_q;
  logic [  Granules-1:0] start_q;
  logic [SizeClassW-1:0] start_class_q[Granules];

  logic                  handed_out;
  logic                  handed_in;
  logic [    LocalW-1:0] handed_local;
  logic [  Granules-1:0] handed_mask;
  logic                  free_fire;
  logic                  freed_in;
  logic [    LocalW-1:0] freed_local;
  logic [  Granules-1:0] freed_mask;

  assign handed_out = alloc_rsp_valid_o && alloc_rsp_o.ok;
  assign handed_in = (alloc_rsp_o.offset >= Base) &&
      (alloc_rsp_o.offset - Base < DirEntryW'(Granules));
  assign handed_local = LocalW'(alloc_rsp_o.offset - Base);
  assign handed_mask = ((Granules'(1) << granules(answer_class)) - 1'b1) << handed_local;

  assign free_fire = free_valid_i && free_ready_o;
  assign freed_in = (free_i.offset >= Base) && (free_i.offset - Base < DirEntryW'(Granules));
  assign freed_local = LocalW'(free_i.offset - Base);
  assign freed_mask = ((Granules'(1) << granules(free_i.size_class)) - 1'b1) << freed_local;

  // A response in the cycle of an init was served before it, and the init
  // empties the heap after both
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      used_q  <= '0;
      start_q <= '0;
    end else if (init_i) begin
      armed_q <= 1'b1;
      used_q  <= '0;
      start_q <= '0;
    end else if (reload_i) begin
      // The state read back after a reload brings blocks never seen here
      armed_q <= 1'b0;
      used_q  <= '0;
      start_q <= '0;
    end else begin
      used_q  <= (used_q | (handed_out && handed_in ? handed_mask : '0)) &
          ~(free_fire && freed_in ? freed_mask : '0);
      start_q <= (start_q | (handed_out && handed_in ? Granules'(1) << handed_local : '0)) &
          ~(free_fire && freed_in ? Granules'(1) << freed_local : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (handed_out && handed_in) begin
      start_class_q[handed_local] <= answer_class;
    end
  end

  // Properties
  logic answer_asked;
  logic no_overlap;
  logic aligned;
  logic never_zero;
  logic fail_offset_zero;
  logic queue_room;

  assign answer_asked = !alloc_rsp_valid_o || (queued_q != '0);
  assign queue_room = !(alloc_fire && !alloc_rsp_valid_o && (32'(queued_q) == QueueDepth));
  assign no_overlap = !(handed_out && armed_q && handed_in) || ((used_q & handed_mask) == '0);
  assign aligned = !handed_out || ((alloc_rsp_o.offset & (granules(answer_class) - 1'b1)) == '0);
  assign never_zero = !handed_out || (alloc_rsp_o.offset != '0);
  assign fail_offset_zero = !(alloc_rsp_valid_o && !alloc_rsp_o.ok) || (alloc_rsp_o.offset == '0);

  // Frees name a live block by its start and class
  logic env_free_live;

  assign env_free_live = !(free_fire && armed_q && freed_in) ||
      (start_q[freed_local] && (start_class_q[freed_local] == free_i.size_class));

  // A block split from a larger one, and one handed out again after its free
  logic cover_split;
  logic cover_reused;
  logic [Granules-1:0] ever_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ever_used_q <= '0;
    end else if (handed_out && handed_in) begin
      ever_used_q <= ever_used_q | handed_mask;
    end
  end

  assign cover_split  = handed_out && handed_in && armed_q && (32'(answer_class) < TopClass);
  assign cover_reused = handed_out && handed_in && armed_q && ((ever_used_q & handed_mask) != '0);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      env_free_live_m : assume (env_free_live);

      answer_asked_a : assert (answer_asked);
      queue_room_a : assert (queue_room);
      no_overlap_a : assert (no_overlap);
      aligned_a : assert (aligned);
      never_zero_a : assert (never_zero);
      fail_offset_zero_a : assert (fail_offset_zero);

      cover_split_c : cover (cover_split);
      cover_reused_c : cover (cover_reused);
    end
  end
`else
  `THB_ASSUME(env_free_live_m, env_free_live)

  `THB_ASSERT(answer_asked_a, answer_asked)
  `THB_ASSERT(queue_room_a, queue_room)
  `THB_ASSERT(no_overlap_a, no_overlap)
  `THB_ASSERT(aligned_a, aligned)
  `THB_ASSERT(never_zero_a, never_zero)
  `THB_ASSERT(fail_offset_zero_a, fail_offset_zero)

  `THB_COVER(cover_split_c, cover_split)
  `THB_COVER(cover_reused_c, cover_reused)
`endif

endmodule
