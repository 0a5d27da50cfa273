// Heap allocator
//
// Allocations and frees are served from a head cache of free offsets per size
// class, so a warm class answers two cycles after the request. Each request
// port has a skid register behind its request register, so the readies come
// from flops and an init never reaches them. The background
// sequencer keeps each warm cache between its refill and spill marks through
// the free lists and buddy bits in DRAM, splitting larger blocks and merging
// buddies as it goes.
module thb_heap
  import thb_pkg::*;
  import thb_heap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Only the heap's own regions are read
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic init_i,
    input logic reload_i,

    input  logic                  alloc_req_valid_i,
    output logic                  alloc_req_ready_o,
    input  logic [SizeClassW-1:0] alloc_class_i,

    output logic                alloc_rsp_valid_o,
    output thb_heap_alloc_rsp_t alloc_rsp_o,

    input  logic           free_valid_i,
    output logic           free_ready_o,
    input  thb_heap_free_t free_i,

    input  logic spill_req_i,
    output logic spill_done_o,

    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    // cas_ok is not read, the allocator sends no CAS
    // verilator lint_off UNUSEDSIGNAL
    input  thb_cache_rsp_t cache_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  // -------------------------------------------------------------------------
  // Clock gate
  // -------------------------------------------------------------------------

  logic clk_gated;
  logic clk_en;
  logic busy;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // -------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------

  // The regions are written only while the block is offline, so they are
  // registered here to keep the ports out of the address and bump paths
  logic [LineAddrW-1:0] heap_line_q;
  logic [LineAddrW-1:0] meta_line_q;
  logic [    BumpW-1:0] chunk_limit_q;
  logic [    BumpW-1:0] chunk_limit;

  assign chunk_limit = (cfg_i.heap_size[AddrW-1:HeapChunkShift+ChunkW] != '0) ? MaxChunks :
      BumpW'(cfg_i.heap_size[HeapChunkShift+ChunkW-1:HeapChunkShift]);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      heap_line_q   <= '0;
      meta_line_q   <= '0;
      chunk_limit_q <= '0;
    end else begin
      heap_line_q   <= cfg_i.heap_base[AddrW-1:LineOffW];
      meta_line_q   <= cfg_i.heap_meta_base[AddrW-1:LineOffW];
      chunk_limit_q <= chunk_limit;
    end
  end

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------

  logic [NumSizeClasses-1:0][HeadCountW-1:0] count;
  logic [NumSizeClasses-1:0][ DirEntryW-1:0] top;
  logic [NumSizeClasses-1:0]                 fg_claim;
  logic [NumSizeClasses-1:0]                 reserve;
  logic                                      fg_pop;
  logic [        ClassW-1:0]                 fg_pop_class;
  logic                                      fg_push;
  logic [        ClassW-1:0]                 fg_push_class;
  logic [     DirEntryW-1:0]                 fg_push_offset;
  logic                                      bg_pop;
  logic [        ClassW-1:0]                 bg_pop_class;
  logic                                      bg_push;
  logic                                      bg_push_two;
  logic [        ClassW-1:0]                 bg_push_class;
  logic [     DirEntryW-1:0]                 bg_push_offset;
  logic                                      clear;

  thb_heap_stacks u_stacks (
      .clk_i           (clk_gated),
      .rst_ni,
      .clear_i         (clear),
      .fg_pop_i        (fg_pop),
      .fg_pop_class_i  (fg_pop_class),
      .fg_push_i       (fg_push),
      .fg_push_class_i (fg_push_class),
      .fg_push_offset_i(fg_push_offset),
      .bg_pop_i        (bg_pop),
      .bg_pop_class_i  (bg_pop_class),
      .bg_push_i       (bg_push),
      .bg_push_two_i   (bg_push_two),
      .bg_push_class_i (bg_push_class),
      .bg_push_offset_i(bg_push_offset),
      .count_o         (count),
      .top_o           (top)
  );

  logic                               hold;
  logic                               load_req;
  logic                               loaded;
  logic                               quiet;
  logic                               reclaim_q;
  logic                               want_valid;
  logic                               req_valid;
  logic                               req_ready;
  thb_heap_req_t                      req;
  logic          [         LineW-1:0] state_line;
  logic                               port_idle;
  logic                               port_busy;
  logic                               port_settled;
  logic          [  PendingLines-1:0] port_pending;
  logic                               give_up;
  logic                               seq_idle;
  logic          [NumSizeClasses-1:0] list_nonempty;
  logic                               bump_avail;
  logic                               spill_done;
  logic                               mem_err;
  logic                               seq_active;
  logic                               spill_mode_q;
  logic                               reload_pending_q;
  logic                               alloc_valid_q;
  logic          [        ClassW-1:0] alloc_class_q;

  thb_heap_seq u_seq (
      .clk_i           (clk_gated),
      .rst_ni,
      .chunk_limit_i   (chunk_limit_q),
      .clear_i         (clear),
      .unload_i        (reload_pending_q),
      .hold_i          (hold),
      .load_req_i      (load_req),
      .loaded_o        (loaded),
      .spill_mode_i    (spill_mode_q),
      .quiet_i         (quiet),
      .reclaim_i       (reclaim_q),
      .reclaim_class_i (alloc_class_q),
      .want_valid_i    (want_valid),
      .want_class_i    (alloc_class_q),
      .count_i         (count),
      .top_i           (top),
      .fg_claim_i      (fg_claim),
      .bg_pop_o        (bg_pop),
      .bg_pop_class_o  (bg_pop_class),
      .bg_push_o       (bg_push),
      .bg_push_two_o   (bg_push_two),
      .bg_push_class_o (bg_push_class),
      .bg_push_offset_o(bg_push_offset),
      .reserve_o       (reserve),
      .req_valid_o     (req_valid),
      .req_ready_i     (req_ready),
      .req_o           (req),
      .state_line_o    (state_line),
      .port_idle_i     (port_idle),
      .settled_i       (port_settled),
      .pending_i       (port_pending),
      .give_up_i       (give_up),
      .rsp_valid_i     (cache_rsp_valid_i),
      .rsp_id_i        (cache_rsp_i.id),
      .rsp_ok_i        (cache_rsp_i.status == CacheOk),
      .rsp_data_i      (cache_rsp_i.data),
      .idle_o          (seq_idle),
      .list_nonempty_o (list_nonempty),
      .bump_avail_o    (bump_avail),
      .spill_done_o    (spill_done),
      .mem_err_o       (mem_err),
      .active_o        (seq_active)
  );

  thb_heap_port u_port (
      .clk_i         (clk_gated),
      .rst_ni,
      .heap_base_i   (heap_line_q),
      .meta_base_i   (meta_line_q),
      .clear_i       (clear),
      .hold_i        (hold),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .state_line_i  (state_line),
      .cache_req_valid_o,
      .cache_req_ready_i,
      .cache_req_o,
      .cache_rsp_valid_i,
      .cache_rsp_id_i(cache_rsp_i.id),
      .cache_rsp_ok_i(cache_rsp_i.status == CacheOk),
      .idle_o        (port_idle),
      .settled_o     (port_settled),
      .pending_o     (port_pending),
      .give_up_o     (give_up),
      .busy_o        (port_busy)
  );

  // Per-class arrays padded to every class number, so a read never leaves them
  logic [ClassSlots-1:0][HeadCountW-1:0] count_slot;
  logic [ClassSlots-1:0][ DirEntryW-1:0] top_slot;
  logic [ClassSlots-1:0]                 room;

  assign count_slot = {{(SpareSlots * HeadCountW) {1'b0}}, count};
  assign top_slot   = {{(SpareSlots * DirEntryW) {1'b0}}, top};

  // Room for a push, with a slot kept for a refill in flight, per class so the
  // class select comes last
  for (genvar c = 0; c < ClassSlots; c++) begin : g_room
    if (c < NumSizeClasses) begin : g_class
      assign room[c] = 32'(count[c]) + 32'(reserve[c]) < HeadDepth;
    end else begin : g_spare
      assign room[c] = 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Initialization and checkpoint spill
  // -------------------------------------------------------------------------

  logic init_pending_q;
  logic init_wait;

  // An init waits for a running spill and for the cache requests in flight,
  // so no write of the old lists can land after the heap was emptied. A
  // reload clears the same way but leaves the state unloaded, as a reset
  // does, so that the next request reads the state line recovery put back.
  assign init_wait = init_i || reload_i || init_pending_q;
  assign hold = init_pending_q && !spill_mode_q;
  assign clear = hold && port_idle;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pending_q   <= 1'b0;
      reload_pending_q <= 1'b0;
      spill_mode_q     <= 1'b0;
    end else begin
      init_pending_q   <= init_wait && !clear;
      reload_pending_q <= (reload_i || reload_pending_q) && !init_i && !clear;
      if (spill_req_i) begin
        spill_mode_q <= 1'b1;
      end else if (spill_done) begin
        spill_mode_q <= 1'b0;
      end
    end
  end

  // An allocation taken with a reload pulse waits in its register, and its
  // client may present nothing more until the answer, so it asks too
  assign load_req = !loaded && (alloc_valid_q || alloc_req_valid_i || free_valid_i || spill_mode_q);

  // -------------------------------------------------------------------------
  // Allocation
  // -------------------------------------------------------------------------

  logic                                settled;
  logic                                alloc_take_port;
  logic                                alloc_main_open;
  logic                                alloc_skid_q;
  logic                [   ClassW-1:0] alloc_skid_class_q;
  logic                [DirEntryW-1:0] alloc_top;
  logic                                alloc_allowed;
  logic                                alloc_take;
  logic                                alloc_serve;
  logic                                alloc_starved;
  logic                                alloc_fail;
  logic                                alloc_done;
  logic                                available;
  logic                                below_empty;
  logic                                reclaim_start;
  logic                                reclaim_done;
  logic                                reclaimed_q;
  logic                                rsp_valid_q;
  thb_heap_alloc_rsp_t                 rsp_q;
  logic                                exhausted_q;

  assign settled = loaded && !init_pending_q && !spill_mode_q;
  assign alloc_top = top_slot[alloc_class_q];
  assign alloc_allowed = alloc_valid_q && settled;

  assign alloc_take = alloc_allowed && (count_slot[alloc_class_q] != '0);

  // An init pulse keeps the request for the empty heap. The head caches are
  // cleared behind it, so the block taken in that cycle is not missed, and
  // the pulse stays off the path into the head caches.
  assign alloc_serve = alloc_take && !init_i && !reload_i;

  // Nothing at or above the class, in a head cache, a list or the bump region
  always_comb begin
    available   = bump_avail;
    below_empty = 1'b1;
    for (int c = 0; c < NumSizeClasses; c++) begin
      if (ClassW'(c) >= alloc_class_q) begin
        available = available || (count[c] != '0) || list_nonempty[c];
      end else begin
        below_empty = below_empty && (count[c] == '0);
      end
    end
  end

  // Before answering exhausted, the smaller classes are spilled so their
  // blocks can merge, and the check is made once more
  assign alloc_starved = alloc_allowed && (count_slot[alloc_class_q] == '0) && seq_idle && quiet &&
      !available && !reclaim_q;
  assign reclaim_start = alloc_starved && !reclaimed_q;
  assign alloc_fail = alloc_starved && reclaimed_q && !init_i && !reload_i;
  assign reclaim_done = reclaim_q && seq_idle && below_empty;
  assign alloc_done = alloc_serve || alloc_fail;
  assign want_valid = alloc_allowed;

  // The ready depends on flops alone. A request taken in the cycle of an init
  // waits in the request or the skid register and is served from the empty
  // heap, because the init holds the one in front of it.
  assign alloc_req_ready_o = settled && !alloc_skid_q;
  assign alloc_take_port = alloc_req_valid_i && alloc_req_ready_o;
  assign alloc_main_open = !alloc_valid_q || alloc_done;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_skid_q  <= 1'b0;
      reclaim_q     <= 1'b0;
      reclaimed_q   <= 1'b0;
      rsp_valid_q   <= 1'b0;
      exhausted_q   <= 1'b0;
    end else begin
      rsp_valid_q <= alloc_done;
      exhausted_q <= alloc_fail;
      if (alloc_main_open) begin
        alloc_valid_q <= alloc_skid_q || alloc_take_port;
        alloc_skid_q  <= 1'b0;
      end else if (alloc_take_port) begin
        alloc_skid_q <= 1'b1;
      end
      if (reclaim_start) begin
        reclaim_q <= 1'b1;
      end else if (reclaim_done || clear) begin
        reclaim_q <= 1'b0;
      end
      if (reclaim_done) begin
        reclaimed_q <= 1'b1;
      end else if (alloc_done || clear) begin
        reclaimed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (alloc_main_open) begin
      alloc_class_q <= alloc_skid_q ? alloc_skid_class_q : ClassW'(alloc_class_i);
    end
    if (alloc_take_port) begin
      alloc_skid_class_q <= ClassW'(alloc_class_i);
    end
    if (alloc_done) begin
      rsp_q.ok     <= alloc_serve;
      rsp_q.offset <= alloc_serve ? alloc_top : '0;
    end
  end

  assign alloc_rsp_valid_o = rsp_valid_q;
  assign alloc_rsp_o       = rsp_q;

  // -------------------------------------------------------------------------
  // Free
  // -------------------------------------------------------------------------

  logic           free_valid_q;
  thb_heap_free_t free_q;
  logic           free_skid_q;
  thb_heap_free_t free_skid_data_q;
  logic           free_take_port;
  logic           free_main_open;
  logic           free_allowed;
  logic           free_push;

  // A free taken before a spill still goes to its head cache, to be spilled
  assign free_allowed = free_valid_q && loaded && !init_pending_q;
  assign free_push = free_allowed && room[free_q.size_class];
  assign quiet = !free_valid_q && !free_skid_q;

  // As for allocations, the ready comes from flops. A free taken in the cycle
  // of an init counts as taken before it and is dropped with the other.
  assign free_ready_o = settled && !free_skid_q;
  assign free_take_port = free_valid_i && free_ready_o;
  assign free_main_open = !free_valid_q || free_push;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_skid_q  <= 1'b0;
    end else if (clear) begin
      free_valid_q <= 1'b0;
      free_skid_q  <= 1'b0;
    end else if (free_main_open) begin
      free_valid_q <= free_skid_q || free_take_port;
      free_skid_q  <= 1'b0;
    end else if (free_take_port) begin
      free_skid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (free_main_open) begin
      free_q <= free_skid_q ? free_skid_data_q : free_i;
    end
    if (free_take_port) begin
      free_skid_data_q <= free_i;
    end
  end

  // -------------------------------------------------------------------------
  // Head cache ports
  // -------------------------------------------------------------------------

  assign fg_pop         = alloc_take;
  assign fg_pop_class   = alloc_class_q;
  assign fg_push        = free_push;
  assign fg_push_class  = free_q.size_class;
  assign fg_push_offset = free_q.offset;

  // Classes the foreground may pop or push this cycle, from registers only, so
  // the sequencer's choice does not wait for the head cache compare. A class
  // waits for the sequencer only while its request cannot go ahead anyway.
  logic alloc_claim;
  logic free_claim;

  assign alloc_claim = alloc_valid_q && settled;
  assign free_claim  = free_valid_q && loaded && !init_pending_q;

  for (genvar c = 0; c < NumSizeClasses; c++) begin : g_claim
    assign fg_claim[c] = (alloc_claim && (alloc_class_q == ClassW'(c)) && (count[c] != '0)) ||
        (free_claim && (free_q.size_class == ClassW'(c)) && room[c]);
  end

  // -------------------------------------------------------------------------
  // Events and clock enable
  // -------------------------------------------------------------------------

  always_comb begin
    events_o                = '0;
    events_o.heap_exhausted = exhausted_q;
    events_o.mem_err        = mem_err;
  end

  assign spill_done_o = spill_done;

  // Work this cycle: a request to take or answer, a head cache to move, a
  // cache request to send, or a step of the sequencer. Waiting for the cache
  // holds with the clock off, and its response turns the clock back on.
  assign busy = rsp_valid_q || exhausted_q || alloc_done || reclaim_start || reclaim_done ||
      free_push || port_busy || seq_active || (hold && port_idle);

  // The clock also runs in reset, so that checks begun before it see it
  assign clk_en = busy || !rst_ni || init_i || reload_i || spill_req_i || cache_rsp_valid_i ||
      (alloc_req_valid_i && (alloc_req_ready_o || !loaded)) ||
      (free_valid_i && (free_ready_o || !loaded));

  // The activity counter takes the enable a cycle late from a flop on the free
  // clock, which keeps the ports out of the enable path
  logic clk_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  `THB_ASSERT_KNOWN(AllocValidKnown, alloc_req_valid_i)
  `THB_ASSERT_KNOWN(FreeValidKnown, free_valid_i)
  `THB_ASSERT_KNOWN(ControlKnown, {init_i, reload_i, spill_req_i})
  `THB_ASSERT_HANDSHAKE(AllocRequestHeld, alloc_req_valid_i, alloc_req_ready_o, alloc_class_i)
  `THB_ASSERT_HANDSHAKE(FreeHeld, free_valid_i, free_ready_o, free_i)
  `THB_ASSERT(AllocClassInRange, alloc_req_valid_i |-> 32'(alloc_class_i) < NumSizeClasses)
  `THB_ASSERT(FreeClassInRange, free_valid_i |-> 32'(free_i.size_class) < NumSizeClasses)
  `THB_ASSERT(FreeNotZero, free_valid_i |-> free_i.offset != '0)
  `THB_ASSERT(AnsweredNeverZero, alloc_rsp_valid_o && alloc_rsp_o.ok |-> alloc_rsp_o.offset != '0)
  `THB_ASSERT(ExhaustedWithFail, events_o.heap_exhausted == (alloc_rsp_valid_o && !alloc_rsp_o.ok))
  `THB_ASSERT(NotReadyInReset, !loaded |-> !alloc_req_ready_o && !free_ready_o)
  `THB_ASSERT(AllocSkidBehindRequest, alloc_skid_q |-> alloc_valid_q)
  `THB_ASSERT(FreeSkidBehindRequest, free_skid_q |-> free_valid_q)
  `THB_ASSERT_PAST(NotReadyAfterInit, $past(init_i && !clear) |-> !alloc_req_ready_o && !free_ready_o)
  `THB_ASSERT_PAST(NotReadyAfterReload, $past(reload_i && !clear)
                                        |-> !alloc_req_ready_o && !free_ready_o)
  `THB_ASSERT(ClockForResponse, alloc_done |-> clk_en)
  `THB_ASSERT(ForegroundClaimed, fg_pop |-> fg_claim[fg_pop_class])
  `THB_ASSERT(FreeClaimed, free_push |-> fg_claim[free_q.size_class])

`ifndef SYNTHESIS
  thb_heap_props u_props (
      .clk_i         (clk_gated),
      .rst_ni,
      .clear_i       (clear),
      .unload_i      (reload_pending_q),
      .alloc_i       (alloc_serve),
      .alloc_offset_i(alloc_top),
      .alloc_class_i (alloc_class_q),
      .free_i        (free_valid_i && free_ready_o),
      .free_offset_i (free_i.offset),
      .free_class_i  (free_i.size_class)
  );
`endif

endmodule
