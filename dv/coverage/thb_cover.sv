// Cover points of the test plan, bound into the RTL for the coverage builds

`include "thb_assert.svh"

// Front end: response statuses
module thb_fe_cover
  import thb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            rsp_fire,
    input thb_rsp_status_e status
);

  `THB_COVER(status_ok, rsp_fire && status == RspOk)
  `THB_COVER(status_unmapped, rsp_fire && status == RspUnmapped)
  `THB_COVER(status_err_range, rsp_fire && status == RspErrRange)
  `THB_COVER(status_err_tag, rsp_fire && status == RspErrTag)
  `THB_COVER(status_err_desc, rsp_fire && status == RspErrDesc)
  `THB_COVER(status_err_mem, rsp_fire && status == RspErrMem)
  `THB_COVER(status_err_heap, rsp_fire && status == RspErrHeap)
  `THB_COVER(status_err_full, rsp_fire && status == RspErrFull)
  // New statuses go here, one point each

  // RspErrWrite is reserved, so a response with it fails the run
  `THB_ASSERT(status_err_write_never_sent, !(rsp_fire && status == RspErrWrite))

endmodule

bind thb_fe thb_fe_cover u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .rsp_fire(xlt_rsp_valid_o && xlt_rsp_ready_i),
    .status  (xlt_rsp_o.status)
);

// Lock table
module thb_fe_lock_cover #(
    parameter int unsigned HostIds = 64,
    parameter int unsigned EntryW  = 7
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           table_full,
    input logic                           marker_commit,
    input logic                           granted,
    input logic                           excl_grant,
    input logic [             EntryW-1:0] op_entry,
    input logic [            HostIds-1:0] queued_marker,
    input logic [HostIds-1:0][EntryW-1:0] entry_of
);

  logic markers_on_entry;
  always_comb begin
    markers_on_entry = 1'b0;
    for (int tag = 0; tag < HostIds; tag++) begin
      if (queued_marker[tag] && entry_of[tag] == op_entry) markers_on_entry = 1'b1;
    end
  end

  `THB_COVER(lock_table_full, table_full)
  `THB_COVER(granted_after_marker_commit, marker_commit ##[1:16] granted)
  `THB_COVER(exclusive_granted_over_markers, excl_grant && markers_on_entry)

endmodule

// A marker with a lookup waiting behind it has its lookup_behind bit set
bind thb_fe_lock_exec thb_fe_lock_cover #(
    .HostIds(HostIds),
    .EntryW (EntryW)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .table_full   (&ent_valid_q),
    .marker_commit(op_valid_i && (op_i.op == OpCommit) && behind_q[op_i.id]),
    .granted      (granted_valid_o && (granted_cls_o == LookupHost)),
    .excl_grant   (excl_gnt_o),
    .op_entry     (op_i.entry[EntryW-1:0]),
    .queued_marker(in_list_q & is_marker_q),
    .entry_of     (entry_of_q)
);

// Descriptor cache
module thb_dcache_decide_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic merged,
    input logic from_write_back
);

  `THB_COVER(miss_merged_into_mshr, merged)
  `THB_COVER(miss_served_from_write_back, from_write_back)

endmodule

bind thb_dcache_decide thb_dcache_decide_cover u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .merged         (advance && (op_i.kind == KindClient) && mshr_hit_i),
    .from_write_back(advance && install)
);

module thb_dcache_mshr_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic none_free
);

  `THB_COVER(all_mshrs_busy, none_free)

endmodule

bind thb_dcache_mshr thb_dcache_mshr_cover u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .none_free(free_count_q == '0)
);

module thb_dcache_wb_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic released_while_installed
);

  `THB_COVER(slot_released_while_installing, released_while_installed)

endmodule

bind thb_dcache_wb thb_dcache_wb_cover u_cover (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .released_while_installed(response && reinstall_i && (reinstall_idx_i == wb_rsp_i.slot))
);

module thb_dcache_data_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic corrected,
    input logic uncorrected
);

  `THB_COVER(ecc_single_error, corrected)
  `THB_COVER(ecc_double_error, uncorrected)

endmodule

bind thb_dcache_data thb_dcache_data_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .corrected  (ecc_corrected_o),
    .uncorrected(ecc_uncorrected_o)
);

// Lookup engine: the form of every map as read, and the PB straddle
module thb_lookup_step_cover
  import thb_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            header_known,
    input logic              [NumMaps-1:0] stored,
    input thb_map_hdr_word_t               map_hdr,
    input logic                            block_part,
    input logic              [ CountW-1:0] offset_sum,
    input logic              [  SlotW-1:0] run_slot,
    input logic                            ppa_two_lines,
    input logic                            answer_ok
);

  thb_map_hdr_t am;
  thb_map_hdr_t cm0;
  thb_map_hdr_t sm;
  thb_map_hdr_t cm1;

  assign am  = map_hdr.am;
  assign cm0 = map_hdr.cm0;
  assign sm  = map_hdr.sm;
  assign cm1 = map_hdr.cm1;

  // Stage 2 operands, carried to stage 4 where the step decides to answer.
  // The step's stages advance on every cycle, so a fixed delay of two lines
  // them up.
  logic [1:0]             block_part_q;
  logic [1:0][CountW-1:0] offset_sum_q;
  logic [1:0][ SlotW-1:0] run_slot_q;
  logic [1:0]             ppa_two_lines_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_part_q    <= '0;
      offset_sum_q    <= '0;
      run_slot_q      <= '0;
      ppa_two_lines_q <= '0;
    end else begin
      block_part_q    <= {block_part_q[0], block_part};
      offset_sum_q    <= {offset_sum_q[0], offset_sum};
      run_slot_q      <= {run_slot_q[0], run_slot};
      ppa_two_lines_q <= {ppa_two_lines_q[0], ppa_two_lines};
    end
  end

  logic block_answer;
  logic page_answer;

  assign block_answer = answer_ok && block_part_q[1];
  assign page_answer  = answer_ok && !block_part_q[1];

  // am
  `THB_COVER(am_absent, header_known && !stored[MapAm])
  `THB_COVER(am_plain, header_known && stored[MapAm] && am.width == 3'd0)
  `THB_COVER(am_rl1, header_known && stored[MapAm] && am.width == 3'd1)
  `THB_COVER(am_rl2, header_known && stored[MapAm] && am.width == 3'd2)
  `THB_COVER(am_rl3, header_known && stored[MapAm] && am.width == 3'd3)
  `THB_COVER(am_rl4, header_known && stored[MapAm] && am.width == 3'd4)
  `THB_COVER(am_rl5, header_known && stored[MapAm] && am.width == 3'd5)
  `THB_COVER(am_rl6, header_known && stored[MapAm] && am.width == 3'd6)
  `THB_COVER(am_rl7, header_known && stored[MapAm] && am.width == 3'd7)

  // cm0
  `THB_COVER(cm0_absent, header_known && !stored[MapCm0])
  `THB_COVER(cm0_plain, header_known && stored[MapCm0] && cm0.width == 3'd0)
  `THB_COVER(cm0_rl1, header_known && stored[MapCm0] && cm0.width == 3'd1)
  `THB_COVER(cm0_rl2, header_known && stored[MapCm0] && cm0.width == 3'd2)
  `THB_COVER(cm0_rl3, header_known && stored[MapCm0] && cm0.width == 3'd3)
  `THB_COVER(cm0_rl4, header_known && stored[MapCm0] && cm0.width == 3'd4)
  `THB_COVER(cm0_rl5, header_known && stored[MapCm0] && cm0.width == 3'd5)
  `THB_COVER(cm0_rl6, header_known && stored[MapCm0] && cm0.width == 3'd6)
  `THB_COVER(cm0_rl7, header_known && stored[MapCm0] && cm0.width == 3'd7)

  // sm
  `THB_COVER(sm_absent, header_known && !stored[MapSm])
  `THB_COVER(sm_plain, header_known && stored[MapSm] && sm.width == 3'd0)
  `THB_COVER(sm_rl1, header_known && stored[MapSm] && sm.width == 3'd1)
  `THB_COVER(sm_rl2, header_known && stored[MapSm] && sm.width == 3'd2)
  `THB_COVER(sm_rl3, header_known && stored[MapSm] && sm.width == 3'd3)
  `THB_COVER(sm_rl4, header_known && stored[MapSm] && sm.width == 3'd4)
  `THB_COVER(sm_rl5, header_known && stored[MapSm] && sm.width == 3'd5)
  `THB_COVER(sm_rl6, header_known && stored[MapSm] && sm.width == 3'd6)
  `THB_COVER(sm_rl7, header_known && stored[MapSm] && sm.width == 3'd7)

  // cm1
  `THB_COVER(cm1_absent, header_known && !stored[MapCm1])
  `THB_COVER(cm1_plain, header_known && stored[MapCm1] && cm1.width == 3'd0)
  `THB_COVER(cm1_rl1, header_known && stored[MapCm1] && cm1.width == 3'd1)
  `THB_COVER(cm1_rl2, header_known && stored[MapCm1] && cm1.width == 3'd2)
  `THB_COVER(cm1_rl3, header_known && stored[MapCm1] && cm1.width == 3'd3)
  `THB_COVER(cm1_rl4, header_known && stored[MapCm1] && cm1.width == 3'd4)
  `THB_COVER(cm1_rl5, header_known && stored[MapCm1] && cm1.width == 3'd5)
  `THB_COVER(cm1_rl6, header_known && stored[MapCm1] && cm1.width == 3'd6)
  `THB_COVER(cm1_rl7, header_known && stored[MapCm1] && cm1.width == 3'd7)

  // LB straddling two PBs
  `THB_COVER(offset_sum_m, block_answer && offset_sum_q[1] == CountW'(LusPerLb))
  `THB_COVER(offset_sum_m_minus_1, block_answer && offset_sum_q[1] == CountW'(LusPerLb - 1))

  // Page-mapped runs starting in a PU after other LUs, and ppa entries across lines
  `THB_COVER(run_at_slot1, page_answer && run_slot_q[1] == 3'd1)
  `THB_COVER(run_at_slot2, page_answer && run_slot_q[1] == 3'd2)
  `THB_COVER(run_at_slot3, page_answer && run_slot_q[1] == 3'd3)
  `THB_COVER(run_at_slot4, page_answer && run_slot_q[1] == 3'd4)
  `THB_COVER(run_at_slot5, page_answer && run_slot_q[1] == 3'd5)
  `THB_COVER(run_at_slot6, page_answer && run_slot_q[1] == 3'd6)
  `THB_COVER(run_at_slot7, page_answer && run_slot_q[1] == 3'd7)
  `THB_COVER(ppa_entry_two_lines, page_answer && ppa_two_lines_q[1])

endmodule

// Maps are read in the Map A and Map B steps. A step answers in its last
// stage, so the answer points are taken from the step's own result there.
bind thb_lookup_step thb_lookup_step_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .header_known (stage_valid_q[1] && (c1.phase inside {PhMapA, PhMapB})),
    .stored       ({c1.flag_cm && c1.flag_am, c1.flag_sm, c1.flag_cm, c1.flag_am}),
    .map_hdr      (c1.map_hdr),
    .block_part   (s2_block_part_q),
    .offset_sum   (s2_offset_sum_q),
    .run_slot     (c2.ppa.entry.slot),
    .ppa_two_lines(c2.ppa.num_lines == 2),
    .answer_ok    (stage_valid_q[4] && (wb_o.state == CtxReply) && (wb_o.status == RspOk))
);

// Update engine's map sizer: runs of exactly 256 positions and the plain form
// chosen because it is smaller than every run-length width
module thb_update_size_cover #(
    parameter int unsigned Chunk = 256
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  scan,
    input logic                  first_chunk,
    input logic                  last_chunk,
    input logic [Chunk-1:0]      bits,
    input logic                  decide,
    input logic [      6:0][5:0] words
);

  int unsigned run_q;
  logic bit_q;
  logic run_256_q;

  // Length of the current run, followed across chunks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 0;
      bit_q     <= 1'b0;
      run_256_q <= 1'b0;
    end else begin
      run_256_q <= 1'b0;
      if (scan) begin
        int unsigned length;
        logic previous;
        length   = first_chunk ? 0 : run_q;
        previous = first_chunk ? !bits[0] : bit_q;
        for (int i = 0; i < Chunk; i++) begin
          if (bits[i] != previous && length != 0) begin
            if (length == 256) run_256_q <= 1'b1;
            length = 0;
          end
          length++;
          previous = bits[i];
        end
        if (last_chunk && length == 256) run_256_q <= 1'b1;
        run_q <= length;
        bit_q <= previous;
      end
    end
  end

  logic all_wider;
  always_comb begin
    all_wider = 1'b1;
    for (int k = 0; k < 7; k++) begin
      if (words[k] <= 6'd32) all_wider = 1'b0;
    end
  end

  `THB_COVER(run_of_256, run_256_q)
  `THB_COVER(plain_smaller, decide && all_wider)

endmodule

bind thb_update_size thb_update_size_cover #(
    .Chunk(Chunk)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .scan       (state_q == SizeScan),
    .first_chunk(chunk_q == '0),
    .last_chunk (chunk_q == ChunkIdxW'(Chunks - 1)),
    .bits       (bits),
    .decide     (state_q == SizeDrain && !valid_b_q && !last_b_q),
    .words      (words)
);

// Update engine: a GC relocation that lost to a host overwrite
module thb_update_cover
  import thb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input thb_stream_e stream,
    input logic        current_item,
    input logic        applied
);

  `THB_COVER(gc_lost_to_host, current_item && stream == StreamGc && !applied)
  `THB_COVER(scrub_lost_to_host, current_item && stream == StreamScrub && !applied)

endmodule

bind thb_update thb_update_cover u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .stream      (u_group.stream_q),
    .current_item(u_walk.xlt_valid && (u_walk.item.role == XltForCur)),
    .applied     (u_walk.applied)
);

// Heap allocator: every size class
module thb_heap_cover
  import thb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  alloc,
    input logic [SizeClassW-1:0] size_class
);

  `THB_COVER(alloc_16b, alloc && size_class == 4'd0)
  `THB_COVER(alloc_32b, alloc && size_class == 4'd1)
  `THB_COVER(alloc_64b, alloc && size_class == 4'd2)
  `THB_COVER(alloc_128b, alloc && size_class == 4'd3)
  `THB_COVER(alloc_256b, alloc && size_class == 4'd4)
  `THB_COVER(alloc_512b, alloc && size_class == 4'd5)
  `THB_COVER(alloc_1k, alloc && size_class == 4'd6)
  `THB_COVER(alloc_2k, alloc && size_class == 4'd7)
  `THB_COVER(alloc_4k, alloc && size_class == 4'd8)
  `THB_COVER(alloc_8k, alloc && size_class == 4'd9)

endmodule

bind thb_heap thb_heap_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .alloc     (alloc_req_valid_i && alloc_req_ready_o),
    .size_class(alloc_class_i)
);

// Register unit: every interrupt raised
module thb_regs_cover (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [16:0] status
);

  `THB_COVER(irq_req_err, $rose(status[0]))
  `THB_COVER(irq_desc_err, $rose(status[1]))
  `THB_COVER(irq_mem_err, $rose(status[2]))
  `THB_COVER(irq_dirty_loss, $rose(status[3]))
  `THB_COVER(irq_ecc_corr, $rose(status[4]))
  `THB_COVER(irq_heap_err, $rose(status[5]))
  `THB_COVER(irq_flash_err, $rose(status[6]))
  `THB_COVER(irq_reserve, $rose(status[7]))
  `THB_COVER(irq_format_done, $rose(status[8]))
  `THB_COVER(irq_ckpt_done, $rose(status[9]))
  `THB_COVER(irq_ckpt_fail, $rose(status[10]))
  `THB_COVER(irq_recover_done, $rose(status[11]))
  `THB_COVER(irq_recover_fail, $rose(status[12]))
  `THB_COVER(irq_read_uncorr, $rose(status[13]))
  `THB_COVER(irq_drive_full, $rose(status[14]))
  `THB_COVER(irq_cfg_err, $rose(status[15]))
  `THB_COVER(irq_wb_stall, $rose(status[16]))
  // New interrupts go here, with the width of status

endmodule

bind thb_regs thb_regs_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .status(irq_status_q)
);

// Whole block: reset in a checkpoint, and a descriptor that outgrows its class
// while lookups wait behind the update's exclusive lock
module thb_top_cover
  import thb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  ckpt_busy,
    input logic                  grow_alloc,
    input logic                  lookups_blocked
);

  reset_in_checkpoint : cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(ckpt_busy));
  `THB_COVER(outgrow_with_lookups_waiting, grow_alloc && lookups_blocked)

endmodule

bind thb_top thb_top_cover u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ckpt_busy      (ckpt_busy),
    .grow_alloc     (alloc_req_valid && alloc_req_ready && (u_update.u_group.old_entry_q != '0) &&
                     (u_update.u_group.new_class_q > u_update.u_group.old_class_q)),
    .lookups_blocked(|(u_fe.u_lock_table.u_exec.waiting_q & u_fe.u_lock_table.u_exec.blocked_q &
                       ~u_fe.u_lock_table.u_exec.is_marker_q))
);
