// Heap allocator background sequencer
//
// Keeps the free lists in DRAM and the buddy bits behind them. It refills a
// warm head cache from its list, splits a block of the next class when the
// list is empty, or takes a new chunk from the bump region, and it spills a
// head cache that runs full, merging each block with its buddy while the buddy
// is on its list. One operation runs at a time and its writes are posted.
module thb_heap_seq
  import thb_pkg::*;
  import thb_heap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [BumpW-1:0] chunk_limit_i,

    // Control from the foreground
    input  logic              clear_i,
    input  logic              unload_i,
    input  logic              hold_i,
    input  logic              load_req_i,
    output logic              loaded_o,
    input  logic              spill_mode_i,
    input  logic              quiet_i,
    input  logic              reclaim_i,
    input  logic [ClassW-1:0] reclaim_class_i,
    input  logic              want_valid_i,
    input  logic [ClassW-1:0] want_class_i,

    // Head caches
    input  logic [NumSizeClasses-1:0][HeadCountW-1:0] count_i,
    input  logic [NumSizeClasses-1:0][ DirEntryW-1:0] top_i,
    input  logic [NumSizeClasses-1:0]                 fg_claim_i,
    output logic                                      bg_pop_o,
    output logic [        ClassW-1:0]                 bg_pop_class_o,
    output logic                                      bg_push_o,
    output logic                                      bg_push_two_o,
    output logic [        ClassW-1:0]                 bg_push_class_o,
    output logic [     DirEntryW-1:0]                 bg_push_offset_o,
    output logic [NumSizeClasses-1:0]                 reserve_o,

    // Cache port
    output logic                             req_valid_o,
    input  logic                             req_ready_i,
    output thb_heap_req_t                    req_o,
    output logic          [       LineW-1:0] state_line_o,
    input  logic                             port_idle_i,
    input  logic                             settled_i,
    input  logic          [PendingLines-1:0] pending_i,
    input  logic                             give_up_i,
    input  logic                             rsp_valid_i,
    input  logic          [ CacheReqIdW-1:0] rsp_id_i,
    input  logic                             rsp_ok_i,
    input  logic          [       LineW-1:0] rsp_data_i,

    // Status
    output logic                      idle_o,
    output logic [NumSizeClasses-1:0] list_nonempty_o,
    output logic                      bump_avail_o,
    output logic                      spill_done_o,
    output logic                      mem_err_o,
    output logic                      active_o
);

  `include "thb_assert.svh"

  localparam logic [BumpW-1:0] FirstChunk = BumpW'(1);

  thb_heap_seq_e                                     state_q;
  thb_heap_seq_e                                     state_d;
  logic          [NumSizeClasses-1:0][DirEntryW-1:0] head_q;
  logic          [NumSizeClasses-1:0][DirEntryW-1:0] head_d;
  logic          [         BumpW-1:0]                bump_q;
  logic          [         BumpW-1:0]                bump_d;
  logic                                              loaded_q;
  logic                                              loaded_d;
  logic                                              bump_check_q;
  logic                                              bump_check_d;

  // Current block and its class
  logic          [     DirEntryW-1:0]                offset_q;
  logic          [     DirEntryW-1:0]                offset_d;
  logic          [        ClassW-1:0]                class_q;
  logic          [        ClassW-1:0]                class_d;

  // Links of the block read last, and the reads still out
  logic          [     DirEntryW-1:0]                next_q;
  logic          [     DirEntryW-1:0]                prev_q;
  logic                                              link_wait_q;
  logic                                              link_wait_d;
  logic                                              meta_wait_q;
  logic                                              meta_wait_d;
  logic                                              link_err_q;
  logic                                              link_err_d;
  logic                                              meta_err_q;
  logic                                              meta_err_d;

  // Buddy bits of one chunk, kept exact because only this unit writes them
  logic                                              meta_valid_q;
  logic                                              meta_valid_d;
  logic          [        ChunkW-1:0]                meta_chunk_q;
  logic          [        ChunkW-1:0]                meta_chunk_d;
  logic          [         LineW-1:0]                meta_line_q;
  logic          [         LineW-1:0]                meta_line_d;

  logic                                              spill_done_q;
  logic                                              spill_done_d;
  logic                                              mem_err_q;
  logic                                              broken_q;
  logic                                              broken_d;
  logic          [    RefillErrW-1:0]                refill_errs_q;
  logic          [    RefillErrW-1:0]                refill_errs_d;
  logic                                              refill_failed;

  // Per-class arrays padded to every class number, so a read never leaves them
  logic          [    ClassSlots-1:0][DirEntryW-1:0] head_slot;
  logic          [    ClassSlots-1:0][DirEntryW-1:0] top_slot;
  logic          [    ClassSlots-1:0]                claim_slot;
  logic          [    ClassSlots-1:0]                refill_list_slot;
  logic          [    ClassSlots-1:0]                refill_split_slot;

  assign head_slot  = {{(SpareSlots * DirEntryW) {1'b0}}, head_q};
  assign top_slot   = {{(SpareSlots * DirEntryW) {1'b0}}, top_i};
  assign claim_slot = {{SpareSlots{1'b0}}, fg_claim_i};

  // -------------------------------------------------------------------------
  // Responses
  // -------------------------------------------------------------------------

  logic                 rsp_meta;
  logic                 rsp_link;
  logic                 rsp_state;
  logic                 rsp_ok;
  logic [          1:0] link_granule;
  logic [DirEntryW-1:0] buddy;
  logic [DirEntryW-1:0] rsp_next;
  logic [DirEntryW-1:0] rsp_prev;

  assign rsp_ok    = rsp_ok_i;
  assign rsp_meta  = rsp_valid_i && (rsp_id_i == IdMeta);
  assign rsp_link  = rsp_valid_i && (rsp_id_i == IdLink);
  assign rsp_state = rsp_valid_i && (rsp_id_i == IdState);

  assign buddy = offset_q ^ class_granules(class_q);
  assign link_granule = (state_q == SeqUnlinkWait) ? buddy[1:0] : offset_q[1:0];
  assign rsp_next = rsp_data_i[{link_granule, 2'b00}*32+:32];
  assign rsp_prev = rsp_data_i[{link_granule, 2'b01}*32+:32];

  always_ff @(posedge clk_i) begin
    if (rsp_link) begin
      next_q <= rsp_next;
      prev_q <= rsp_prev;
    end
  end

  // -------------------------------------------------------------------------
  // Chunks and buddy bits
  // -------------------------------------------------------------------------

  logic                 bump_avail;
  logic                 bump_avail_q;
  logic                 bump_avail_d;
  logic                 bump_next_avail;
  logic                 bump_loaded_avail;
  logic                 bump_first_avail;
  logic [   ChunkW-1:0] chunk;
  logic [ MetaBitW-1:0] bit_index;
  logic                 buddy_bit;
  logic [          7:0] flipped_byte;
  logic [DirEntryW-1:0] parent;
  logic [   ClassW-1:0] parent_class;
  logic [DirEntryW-1:0] bump_offset;

  // Registered from the next bump pointer, each case compared ahead, so no
  // compare follows the choice of the next operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump_avail_q <= 1'b0;
    end else begin
      bump_avail_q <= bump_avail_d;
    end
  end

  assign bump_avail = bump_avail_q;
  assign bump_next_avail = (bump_q + 1'b1) < chunk_limit_i;
  assign bump_loaded_avail = bump_q < chunk_limit_i;
  assign bump_first_avail = FirstChunk < chunk_limit_i;
  assign bump_offset = {bump_q[ChunkW-1:0], {ChunkGranuleW{1'b0}}};

  assign chunk = offset_q[DirEntryW-1:ChunkGranuleW];
  assign bit_index = meta_bit(class_q, offset_q[ChunkGranuleW-1:0]);
  assign buddy_bit = meta_line_q[bit_index];
  assign flipped_byte = meta_line_q[{bit_index[MetaBitW-1:3], 3'b000}+:8] ^ (8'd1 << bit_index[2:0]);
  assign parent = offset_q & ~class_granules(class_q);
  assign parent_class = class_q + 1'b1;

  // -------------------------------------------------------------------------
  // Choice of the next operation
  // -------------------------------------------------------------------------

  logic              spill_any;
  logic [ClassW-1:0] spill_class;
  logic              refill_any;
  logic [ClassW-1:0] refill_class;
  logic              all_empty;
  logic              warm_change;

  thb_heap_pick u_pick (
      .clk_i,
      .rst_ni,
      .clear_i        (clear_i),
      .spill_mode_i   (spill_mode_i),
      .reclaim_i      (reclaim_i),
      .reclaim_class_i(reclaim_class_i),
      .want_valid_i   (want_valid_i),
      .want_class_i   (want_class_i),
      .count_i        (count_i),
      .fg_claim_i     (fg_claim_i),
      .listed_i       (list_nonempty_o),
      .bump_avail_i   (bump_avail),
      .spill_any_o    (spill_any),
      .spill_class_o  (spill_class),
      .refill_any_o   (refill_any),
      .refill_class_o (refill_class),
      .refill_list_o  (refill_list_slot),
      .refill_split_o (refill_split_slot),
      .all_empty_o    (all_empty),
      .warm_change_o  (warm_change)
  );

  for (genvar c = 0; c < NumSizeClasses; c++) begin : g_listed
    assign list_nonempty_o[c] = (head_q[c] != '0) && !broken_q;
  end

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------

  logic          issue;
  thb_heap_req_t req;
  logic          go;
  logic          list_step;
  logic          head_clear;
  logic          chunk_clear;
  logic          buddy_clear;

  // Lines the next read may take, free of logged writes
  assign head_clear = !pending_i[head_slot[refill_class][PendingW+1:2]];
  assign chunk_clear = !pending_i[chunk[PendingW-1:0]];
  assign buddy_clear = !pending_i[buddy[PendingW+1:2]];

  assign list_step = (state_q == SeqMetaRead) || (state_q == SeqDecide) ||
      (state_q == SeqUnlinkMeta) || (state_q == SeqUnlinkPrev) || (state_q == SeqUnlinkNext) ||
      (state_q == SeqPush) || (state_q == SeqPushPrev) || (state_q == SeqRefillMeta) ||
      (state_q == SeqRefillToggle);

  assign issue = req_valid_o && req_ready_i;
  assign refill_failed = (state_q == SeqRefillWait) && !link_wait_q && !meta_wait_q &&
      (link_err_q || meta_err_q) && !broken_q;

  always_comb begin
    state_d          = state_q;
    head_d           = head_q;
    bump_d           = bump_q;
    bump_avail_d     = bump_avail_q;
    loaded_d         = loaded_q;
    bump_check_d     = 1'b0;
    offset_d         = offset_q;
    class_d          = class_q;
    link_wait_d      = link_wait_q && !rsp_link;
    meta_wait_d      = meta_wait_q && !rsp_meta;
    link_err_d       = link_err_q || (rsp_link && !rsp_ok);
    meta_err_d       = meta_err_q || (rsp_meta && !rsp_ok);
    meta_valid_d     = meta_valid_q;
    meta_chunk_d     = meta_chunk_q;
    meta_line_d      = meta_line_q;
    spill_done_d     = 1'b0;
    broken_d         = broken_q || give_up_i;
    refill_errs_d    = refill_errs_q;
    go               = 1'b0;

    req_valid_o      = 1'b0;
    req              = '0;
    req.id           = IdWrite;
    bg_pop_o         = 1'b0;
    bg_pop_class_o   = '0;
    bg_push_o        = 1'b0;
    bg_push_two_o    = 1'b0;
    bg_push_class_o  = '0;
    bg_push_offset_o = '0;

    // A meta read fills the chunk's line
    if (rsp_meta) begin
      meta_valid_d = rsp_ok;
      meta_chunk_d = chunk;
      meta_line_d  = rsp_data_i;
    end

    unique case (state_q)
      SeqIdle: begin
        link_err_d = 1'b0;
        meta_err_d = 1'b0;
        if (hold_i) begin
          go = 1'b0;
        end else if (!loaded_q) begin
          // State line from the last checkpoint
          if (load_req_i && settled_i) begin
            req_valid_o = 1'b1;
            req.kind    = HeapReqRead;
            req.meta    = 1'b1;
            req.id      = IdState;
            go          = req_ready_i;
            if (req_ready_i) begin
              state_d = SeqLoadWait;
            end
          end
        end else if (spill_any) begin
          go             = 1'b1;
          bg_pop_o       = 1'b1;
          bg_pop_class_o = spill_class;
          offset_d       = top_slot[spill_class];
          class_d        = spill_class;
          if (broken_q) begin
            // Lists no longer trusted: the block is dropped
            state_d = SeqIdle;
          end else if (spill_class == ClassW'(TopClass)) begin
            state_d = SeqPush;
          end else if (meta_valid_q && (meta_chunk_q == top_slot[spill_class][DirEntryW-1:ChunkGranuleW])) begin
            state_d = SeqDecide;
          end else begin
            state_d = SeqMetaRead;
          end
        end else if (refill_any && refill_list_slot[refill_class]) begin
          req_valid_o = head_clear;
          req.kind    = HeapReqRead;
          req.index   = head_slot[refill_class] >> 2;
          req.id      = IdLink;
          go          = head_clear && req_ready_i;
          if (head_clear && req_ready_i) begin
            offset_d    = head_slot[refill_class];
            class_d     = refill_class;
            link_wait_d = 1'b1;
            if ((refill_class != ClassW'(TopClass)) && !(meta_valid_q &&
                (meta_chunk_q == head_slot[refill_class][DirEntryW-1:ChunkGranuleW]))) begin
              state_d = SeqRefillMeta;
            end else begin
              state_d = SeqRefillWait;
            end
          end
        end else if (refill_any && refill_split_slot[refill_class]) begin
          go               = 1'b1;
          bg_pop_o         = 1'b1;
          bg_pop_class_o   = refill_class + 1'b1;
          bg_push_o        = 1'b1;
          bg_push_two_o    = 1'b1;
          bg_push_class_o  = refill_class;
          bg_push_offset_o = top_slot[refill_class+1'b1];
        end else if (refill_any) begin
          // New chunk from the bump region, with its buddy bits cleared
          req_valid_o = 1'b1;
          req.kind    = HeapReqZero;
          req.meta    = 1'b1;
          req.index   = DirEntryW'(bump_q);
          go          = req_ready_i;
          if (req_ready_i) begin
            bg_push_o        = 1'b1;
            bg_push_class_o  = ClassW'(TopClass);
            bg_push_offset_o = bump_offset;
            bump_d           = bump_q + 1'b1;
            bump_avail_d     = bump_next_avail;
            meta_valid_d     = 1'b1;
            meta_chunk_d     = bump_q[ChunkW-1:0];
            meta_line_d      = '0;
          end
        end else if (spill_mode_i && all_empty && quiet_i && !spill_done_q) begin
          req_valid_o = 1'b1;
          req.kind    = HeapReqState;
          req.meta    = 1'b1;
          go          = req_ready_i;
          if (req_ready_i) begin
            state_d = SeqStateWait;
          end
        end
      end

      // The loaded bump pointer is compared with the chunk limit a cycle after
      // the line arrives, to keep the response port off the path into
      // bump_avail_q. The state counts as loaded from that second cycle.
      SeqLoadWait: begin
        if (bump_check_q) begin
          state_d      = SeqIdle;
          loaded_d     = 1'b1;
          bump_avail_d = bump_loaded_avail;
        end else if (rsp_state) begin
          bump_check_d = 1'b1;
          if (rsp_ok && (rsp_data_i[StateWordMagic*32+:32] == StateMagic)) begin
            for (int c = 0; c < NumSizeClasses; c++) begin
              head_d[c] = rsp_data_i[c*32+:32];
            end
            bump_d = rsp_data_i[StateWordBump*32+:BumpW];
          end else if (rsp_ok && (rsp_data_i[StateWordMagic*32+:32] == StateMagicBump)) begin
            // The lists were given up before the checkpoint. We go on as then,
            // from the bump region alone, so the replay finds room.
            head_d   = '0;
            bump_d   = rsp_data_i[StateWordBump*32+:BumpW];
            broken_d = 1'b1;
          end else begin
            // Nothing trustworthy to load: every list empty and the bump
            // region used up, so nothing is handed out twice
            head_d = '0;
            bump_d = '1;
          end
        end
      end

      SeqMetaRead: begin
        req_valid_o = !hold_i && !broken_q && chunk_clear;
        req.kind    = HeapReqRead;
        req.meta    = 1'b1;
        req.index   = DirEntryW'(chunk);
        req.id      = IdMeta;
        if (issue) begin
          meta_wait_d = 1'b1;
          state_d     = SeqMetaWait;
        end
      end

      SeqMetaWait: begin
        if (!meta_wait_q) begin
          // A block whose bits cannot be read is dropped
          state_d = (meta_err_q || broken_q) ? SeqIdle : SeqDecide;
        end
      end

      SeqDecide: begin
        req_valid_o = !hold_i && !broken_q;
        if (!buddy_bit) begin
          req.kind  = HeapReqByte;
          req.meta  = 1'b1;
          req.index = DirEntryW'(chunk);
          req.lane  = bit_index[MetaBitW-1:3];
          req.value = 32'(flipped_byte);
          if (issue) begin
            meta_line_d[bit_index] = 1'b1;
            state_d = SeqPush;
          end
        end else begin
          req_valid_o = !hold_i && !broken_q && buddy_clear;
          req.kind    = HeapReqRead;
          req.index   = buddy >> 2;
          req.id      = IdLink;
          if (issue) begin
            link_wait_d = 1'b1;
            state_d     = SeqUnlinkWait;
          end
        end
      end

      SeqUnlinkWait: begin
        if (!link_wait_q) begin
          state_d = (link_err_q || broken_q) ? SeqIdle : SeqUnlinkMeta;
        end
      end

      SeqUnlinkMeta: begin
        req_valid_o = !hold_i && !broken_q;
        req.kind    = HeapReqByte;
        req.meta    = 1'b1;
        req.index   = DirEntryW'(chunk);
        req.lane    = bit_index[MetaBitW-1:3];
        req.value   = 32'(flipped_byte);
        if (issue) begin
          meta_line_d[bit_index] = 1'b0;
          if (head_slot[class_q] == buddy) begin
            head_d[class_q] = next_q;
            offset_d = parent;
            class_d = parent_class;
            state_d = (parent_class == ClassW'(TopClass)) ? SeqPush : SeqDecide;
          end else begin
            state_d = SeqUnlinkPrev;
          end
        end
      end

      SeqUnlinkPrev: begin
        req_valid_o = !hold_i && !broken_q;
        req.kind    = HeapReqWord;
        req.index   = prev_q >> 2;
        req.lane    = {2'b00, prev_q[1:0], 2'b00};
        req.value   = next_q;
        if (issue) begin
          if (next_q != '0) begin
            state_d = SeqUnlinkNext;
          end else begin
            offset_d = parent;
            class_d  = parent_class;
            state_d  = (parent_class == ClassW'(TopClass)) ? SeqPush : SeqDecide;
          end
        end
      end

      SeqUnlinkNext: begin
        req_valid_o = !hold_i && !broken_q;
        req.kind    = HeapReqWord;
        req.index   = next_q >> 2;
        req.lane    = {2'b00, next_q[1:0], 2'b01};
        req.value   = prev_q;
        if (issue) begin
          offset_d = parent;
          class_d  = parent_class;
          state_d  = (parent_class == ClassW'(TopClass)) ? SeqPush : SeqDecide;
        end
      end

      SeqPush: begin
        req_valid_o = !hold_i && !broken_q;
        req.kind    = HeapReqWord;
        req.index   = offset_q >> 2;
        req.lane    = {2'b00, offset_q[1:0], 2'b00};
        req.value   = head_slot[class_q];
        if (issue) begin
          if (head_slot[class_q] != '0) begin
            state_d = SeqPushPrev;
          end else begin
            head_d[class_q] = offset_q;
            state_d = SeqIdle;
          end
        end
      end

      SeqPushPrev: begin
        req_valid_o = !hold_i && !broken_q;
        req.kind    = HeapReqWord;
        req.index   = head_slot[class_q] >> 2;
        req.lane    = {2'b00, head_slot[class_q][1:0], 2'b01};
        req.value   = offset_q;
        if (issue) begin
          head_d[class_q] = offset_q;
          state_d = SeqIdle;
        end
      end

      SeqRefillMeta: begin
        req_valid_o = !hold_i && !broken_q && chunk_clear;
        req.kind    = HeapReqRead;
        req.meta    = 1'b1;
        req.index   = DirEntryW'(chunk);
        req.id      = IdMeta;
        if (issue) begin
          meta_wait_d = 1'b1;
          state_d     = SeqRefillWait;
        end
      end

      SeqRefillWait: begin
        if (!link_wait_q && !meta_wait_q) begin
          if (broken_q) begin
            state_d = SeqIdle;
          end else if (refill_failed) begin
            // The refill is tried again, and a line that keeps failing would
            // hold the waiting request for good. After RefillErrLimit failures
            // in a row the lists are given up, so the request is answered from
            // splits, the bump region or exhausted. Until then the blocks on
            // the list still count as listed for their buddies.
            state_d = SeqIdle;
            if (refill_errs_q == RefillErrW'(RefillErrLimit - 1)) begin
              broken_d = 1'b1;
            end else begin
              refill_errs_d = refill_errs_q + 1'b1;
            end
          end else begin
            refill_errs_d = '0;
            state_d = SeqRefillPush;
          end
        end
      end

      SeqRefillPush: begin
        if (!claim_slot[class_q]) begin
          bg_push_o        = 1'b1;
          bg_push_class_o  = class_q;
          bg_push_offset_o = offset_q;
          head_d[class_q]  = next_q;
          state_d          = (class_q == ClassW'(TopClass)) ? SeqIdle : SeqRefillToggle;
        end
      end

      // The block has left its list, so its pair's bit flips
      SeqRefillToggle: begin
        req_valid_o = !hold_i && !broken_q;
        req.kind    = HeapReqByte;
        req.meta    = 1'b1;
        req.index   = DirEntryW'(chunk);
        req.lane    = bit_index[MetaBitW-1:3];
        req.value   = 32'(flipped_byte);
        if (issue) begin
          meta_line_d[bit_index] = !buddy_bit;
          state_d = SeqIdle;
        end
      end

      // A give-up during the wait writes the state line again with its
      // marker, because the line sent holds the lists
      SeqStateWait: begin
        if (give_up_i) begin
          state_d = SeqIdle;
        end else if (port_idle_i && settled_i) begin
          spill_done_d = 1'b1;
          state_d = SeqIdle;
        end
      end

      default: begin
        state_d = SeqIdle;
      end
    endcase

    // Once the lists are given up, a list step in progress stops and drops
    // its block
    if (broken_q && list_step) begin
      state_d = SeqIdle;
    end
    if (broken_d) begin
      head_d = '0;
    end

    if (broken_d || clear_i) begin
      refill_errs_d = '0;
    end

    if (clear_i) begin
      state_d      = SeqIdle;
      head_d       = '0;
      bump_d       = FirstChunk;
      bump_avail_d = bump_first_avail;
      loaded_d     = !unload_i;
      bump_check_d = 1'b0;
      link_wait_d  = 1'b0;
      meta_wait_d  = 1'b0;
      meta_valid_d = 1'b0;
    end
  end

  assign req_o = req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SeqIdle;
      head_q        <= '0;
      bump_q        <= FirstChunk;
      loaded_q      <= 1'b0;
      bump_check_q  <= 1'b0;
      offset_q      <= '0;
      class_q       <= '0;
      link_wait_q   <= 1'b0;
      meta_wait_q   <= 1'b0;
      link_err_q    <= 1'b0;
      meta_err_q    <= 1'b0;
      meta_valid_q  <= 1'b0;
      meta_chunk_q  <= '0;
      spill_done_q  <= 1'b0;
      mem_err_q     <= 1'b0;
      broken_q      <= 1'b0;
      refill_errs_q <= '0;
    end else begin
      state_q       <= state_d;
      head_q        <= head_d;
      bump_q        <= bump_d;
      loaded_q      <= loaded_d;
      bump_check_q  <= bump_check_d;
      offset_q      <= offset_d;
      class_q       <= class_d;
      link_wait_q   <= link_wait_d;
      meta_wait_q   <= meta_wait_d;
      link_err_q    <= link_err_d;
      meta_err_q    <= meta_err_d;
      meta_valid_q  <= meta_valid_d;
      meta_chunk_q  <= meta_chunk_d;
      spill_done_q  <= spill_done_d;
      mem_err_q     <= rsp_valid_i && !rsp_ok;
      broken_q      <= broken_d && !clear_i;
      refill_errs_q <= refill_errs_d;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_line_q <= meta_line_d;
  end

  // State line for a checkpoint
  always_comb begin
    state_line_o = '0;
    for (int c = 0; c < NumSizeClasses; c++) begin
      state_line_o[c*32+:32] = broken_q ? '0 : head_q[c];
    end
    state_line_o[StateWordBump*32+:32]  = 32'(bump_q);
    state_line_o[StateWordMagic*32+:32] = broken_q ? StateMagicBump : StateMagic;
  end

  // A refill in flight keeps room for its block
  for (genvar c = 0; c < NumSizeClasses; c++) begin : g_reserve
    assign reserve_o[c] = (class_q == ClassW'(c)) &&
        ((state_q == SeqRefillMeta) || (state_q == SeqRefillWait) || (state_q == SeqRefillPush));
  end

  // Status
  logic waiting;

  always_comb begin
    unique case (state_q)
      SeqIdle:       waiting = !go;
      SeqLoadWait:   waiting = !bump_check_q;
      SeqMetaWait:   waiting = meta_wait_q;
      SeqUnlinkWait: waiting = link_wait_q;
      SeqRefillWait: waiting = link_wait_q || meta_wait_q;
      SeqStateWait:  waiting = !(port_idle_i && settled_i) && !give_up_i;
      default:       waiting = 1'b0;
    endcase
  end

  assign active_o = !waiting || warm_change || spill_done_q || mem_err_q;
  assign idle_o = state_q == SeqIdle;
  assign loaded_o = loaded_q;
  assign bump_avail_o = bump_avail;
  assign spill_done_o = spill_done_q;
  assign mem_err_o = mem_err_q;

  // Assertions
  `THB_ASSERT(OneLinkRead, rsp_link |-> link_wait_q)
  `THB_ASSERT(OneMetaRead, rsp_meta |-> meta_wait_q)
  `THB_ASSERT(StateReadAwaited, rsp_state |-> state_q == SeqLoadWait)
  `THB_ASSERT(BumpCheckInLoad, bump_check_q |-> state_q == SeqLoadWait && !loaded_q)
  `THB_ASSERT(BumpInOffsets, loaded_q && bump_avail |-> bump_q <= MaxChunks)
  `THB_ASSERT(BlocksAboveChunkZero, bg_push_o |-> bg_push_offset_o[DirEntryW-1:ChunkGranuleW] != '0)
  `THB_ASSERT(MetaOnlyBelowTop, state_q == SeqDecide |-> class_q < ClassW'(TopClass))
  `THB_ASSERT(RefillErrsBounded, refill_errs_q < RefillErrW'(RefillErrLimit))
  `THB_COVER(RefillGaveUp, refill_failed && refill_errs_q == RefillErrW'(RefillErrLimit - 1))
  for (genvar c = 0; c < NumSizeClasses; c++) begin : g_check
    `THB_ASSERT(ListHeadAligned, (head_q[c] & (class_granules(ClassW'(c)) - 1'b1)) == '0)
  end
  `THB_ASSERT_KNOWN(StateKnown, state_q)

endmodule
