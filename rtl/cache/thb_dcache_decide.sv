// S2: tag compare and every state decision of the cache
//
// S2 works on the operation at the head of the S1 queue, compares its tag with
// the eight tags read the cycle before, looks up the MSHRs and the write-back
// buffer, and then updates the line state, MSHRs, park buffer, write-back slots
// and tags in one step before it hands the operation to S3. All decisions of
// the cache happen here in order, so S2 reads its state from the flops and needs
// no bypass except for the tag row written by the operation just ahead and the
// line-state changes and invalidations that the state unit writes a cycle late.
module thb_dcache_decide
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Operation at the head of the S1 queue, new in S2 when first
    input  logic       op_valid_i,
    input  logic       op_first_i,
    input  thb_dc_op_t op_i,
    output logic       op_ready_o,

    // Tag array
    input  logic        [TagRowW-1:0] tag_row_i,
    output logic                      tag_write_o,
    output thb_dc_set_t               tag_write_set_o,
    output logic        [TagRowW-1:0] tag_write_row_o,

    // Line state
    output thb_dc_set_t              state_set_o,
    input  thb_dc_ways_t             valid_i,
    input  thb_dc_ways_t             dirty_i,
    input  thb_dc_ways_t             pending_i,
    input  logic         [PlruW-1:0] plru_i,
    output logic                     state_update_o,
    output thb_dc_way_t              state_way_o,
    output logic                     state_valid_o,
    output logic                     state_dirty_o,
    output logic                     state_pending_o,
    output logic                     state_touch_o,

    // MSHRs
    output logic               [LineAddrW-1:0] mshr_lookup_line_o,
    input  logic                               mshr_hit_i,
    input  logic               [  MshrIdW-1:0] mshr_hit_idx_i,
    input  logic                               mshr_hit_replay_i,
    output logic               [  MshrIdW-1:0] mshr_read_idx_o,
    input  thb_dc_mshr_state_e                 mshr_state_i,
    input  thb_dc_way_t                        mshr_way_i,
    input  logic                               mshr_err_i,
    input  logic                               mshr_last_i,
    input  logic                               mshr_keep_i,
    input  logic                               blk_lossy_i,
    input  logic                               mshr_refused_i,
    input  logic               [  MshrIdW-1:0] mshr_alloc_idx_i,
    output logic                               mshr_alloc_o,
    output thb_dc_mshr_state_e                 mshr_alloc_state_o,
    output logic                               mshr_change_o,
    output thb_dc_mshr_state_e                 mshr_change_state_o,
    output logic                               mshr_change_err_o,
    output logic                               mshr_change_refuse_o,
    output logic                               mshr_keep_o,
    output thb_dc_way_t                        mshr_way_o,
    output logic                               mshr_park_o,
    output logic                               mshr_replay_o,

    // Park buffer
    output logic                       park_o,
    output logic                       park_early_o,
    output logic         [MshrIdW-1:0] park_mshr_o,
    output logic                       park_ready_o,
    output thb_dc_park_t               park_payload_o,
    output logic                       wake_o,
    output logic         [MshrIdW-1:0] wake_mshr_o,

    // Write-back buffer
    input  logic                         wb_hit_i,
    input  logic         [    WbIdW-1:0] wb_hit_idx_i,
    input  logic                         wb_hit_ready_i,
    input  logic         [    LineW-1:0] wb_hit_data_i,
    input  thb_dc_ways_t                 wb_held_i,
    input  logic         [    WbIdW-1:0] wb_alloc_idx_i,
    input  logic                         wb_none_i,
    output logic                         wb_alloc_o,
    output logic         [LineAddrW-1:0] wb_alloc_line_o,
    output logic                         wb_alloc_held_o,
    output logic                         wb_reinstall_o,
    output logic         [    WbIdW-1:0] wb_reinstall_idx_o,

    // Later stages
    input  logic         s3_valid_i,
    input  thb_dc_loc_t  s3_loc_i,
    input  logic         s4_valid_i,
    input  thb_dc_loc_t  s4_loc_i,
    output logic         issue_o,
    output thb_dc_exec_t issue_op_o,

    // Status
    output thb_dc_kind_e kind_o,
    output logic         advance_o,
    output logic         mshr_freed_o,
    output logic         flush_step_o,
    output logic         flush_again_o,
    output logic         flush_wait_o,
    output logic         hit_o,
    output logic         miss_o
);

  `include "thb_assert.svh"

  logic         [TagRowW-1:0] tag_hold_q;
  logic                       tag_written_q;
  thb_dc_set_t                tag_written_set_q;
  logic         [TagRowW-1:0] tag_written_row_q;

  thb_dc_set_t                set;
  thb_dc_tag_t                tag;
  logic         [TagRowW-1:0] tag_row;
  thb_dc_tag_t  [NumWays-1:0] tags;
  thb_dc_ways_t               hit_ways;
  logic                       hit;
  thb_dc_way_t                hit_way;

  thb_dc_ways_t               excluded;
  thb_dc_ways_t               free_ways;
  thb_dc_way_t                plru_way;
  logic                       victim_ok;
  thb_dc_way_t                victim;
  logic                       victim_dirty;

  // Plan of the operation in S2
  logic                       stall;
  logic                       access_read;
  logic                       overwrite;
  thb_dc_way_t                way;
  thb_dc_exec_t               exec;
  logic                       do_issue;
  logic                       allocate;
  logic                       install;
  logic                       do_park;
  logic                       park_new;
  logic                       park_ready;
  logic                       flush_again;
  logic                       flush_wait;
  logic                       count_hit;
  logic                       count_miss;
  logic                       tolerant;
  logic                       refuse;
  logic                       slot_data;

  logic                       hazard_overwrite;
  logic                       hazard_bank;
  logic                       hazard_change;

  logic                       advance;

  assign advance    = op_valid_i && !stall;
  assign op_ready_o = !op_valid_i || !stall;

  // ---------------------------------------------------------------------------
  // Tag row registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_written_q <= 1'b0;
    end else begin
      tag_written_q <= tag_write_o;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_hold_q <= tag_row;
    if (tag_write_o) begin
      tag_written_set_q <= tag_write_set_o;
      tag_written_row_q <= tag_write_row_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag compare and victim
  // ---------------------------------------------------------------------------
  assign set = op_i.req.line[SetW-1:0];
  assign tag = op_i.req.line[LineAddrW-1:SetW];

  // The row read a cycle earlier misses a write made by the operation just ahead
  always_comb begin
    tag_row = tag_hold_q;
    if (op_first_i) begin
      tag_row = (tag_written_q && (tag_written_set_q == set)) ? tag_written_row_q : tag_row_i;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < NumWays; index++) begin
      tags[index]     = tag_row[LineTagW*index+:LineTagW];
      hit_ways[index] = valid_i[index] && (tags[index] == tag);
    end
  end

  assign hit       = |hit_ways;
  assign hit_way   = dc_first_way(hit_ways);

  assign excluded  = pending_i | wb_held_i;
  assign free_ways = ~valid_i & ~excluded;
  assign plru_way  = dc_plru_victim(plru_i);
  assign victim_ok = excluded != '1;

  always_comb begin
    if (free_ways != '0) begin
      victim = dc_first_way(free_ways);
    end else if (!excluded[plru_way]) begin
      victim = plru_way;
    end else begin
      victim = dc_first_way(~excluded);
    end
  end

  assign victim_dirty = valid_i[victim] && dirty_i[victim];

  // Line the operation works on
  always_comb begin
    case (op_i.kind)
      KindReplay, KindFill: way = mshr_way_i;
      KindRetry:            way = victim;
      KindFlush:            way = dc_first_way(valid_i & dirty_i & ~wb_held_i);
      default:              way = hit ? hit_way : victim;
    endcase
  end

  // Every client but the block table takes an error without losing state
  assign tolerant = op_i.client != ClientW'(ClientBlock) || blk_lossy_i;

  assign state_set_o = set;
  assign mshr_lookup_line_o = op_i.req.line;
  assign mshr_read_idx_o = op_i.mshr;

  // An install from a slot writes the slot's line, and every other write takes
  // the request's data. Reads and CAS use neither, so the choice needs the
  // tag compare only for a masked write.
  assign slot_data = (op_i.kind == KindRetry) ||
      ((op_i.kind == KindClient) && (op_i.req.op != CacheWriteFull) &&
       ((op_i.req.op != CacheWriteMask) || !hit));

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  always_comb begin
    stall                = 1'b0;
    access_read          = 1'b0;
    overwrite            = 1'b0;
    do_issue             = 1'b0;
    allocate             = 1'b0;
    install              = 1'b0;
    do_park              = 1'b0;
    park_new             = 1'b0;
    park_ready           = 1'b0;
    flush_again          = 1'b0;
    flush_wait           = 1'b0;
    count_hit            = 1'b0;
    count_miss           = 1'b0;

    state_update_o       = 1'b0;
    state_valid_o        = valid_i[way];
    state_dirty_o        = dirty_i[way];
    state_pending_o      = pending_i[way];
    state_touch_o        = 1'b0;

    mshr_alloc_o         = 1'b0;
    mshr_alloc_state_o   = MshrWait;
    mshr_change_o        = 1'b0;
    mshr_change_state_o  = MshrReplay;
    mshr_change_err_o    = 1'b0;
    mshr_change_refuse_o = 1'b0;
    mshr_park_o          = 1'b0;
    mshr_replay_o        = 1'b0;
    wake_o               = 1'b0;
    wake_mshr_o          = op_i.mshr;

    wb_alloc_o           = 1'b0;
    wb_alloc_held_o      = 1'b0;
    wb_alloc_line_o      = {tags[victim], set};
    wb_reinstall_o       = 1'b0;

    exec                 = '0;
    exec.set             = set;
    exec.client          = op_i.client;
    exec.op              = op_i.req.op;
    exec.id              = op_i.req.id;
    exec.byte_en         = op_i.req.byte_en;
    exec.cas_word        = op_i.req.cas_word;
    exec.cas_expect      = op_i.req.cas_expect;
    exec.cas_new         = op_i.req.cas_new;
    exec.data            = slot_data ? wb_hit_data_i : op_i.req.data;
    exec.status          = CacheOk;
    exec.write           = WriteNone;

    case (op_i.kind)
      KindClient, KindReplay: begin
        if (op_i.kind == KindClient) begin
          count_hit  = !mshr_hit_i && hit;
          count_miss = !count_hit;
        end

        if (op_i.kind == KindClient && mshr_hit_i) begin
          // Merge behind the requests already on this line
          do_park     = 1'b1;
          park_ready  = mshr_hit_replay_i;
          mshr_park_o = 1'b1;
        end else if (op_i.kind == KindReplay && (mshr_refused_i || !valid_i[mshr_way_i])) begin
          // The line was lost after its fill, or never got a way. A refused
          // MSHR reserved no way, so its replays leave the line state alone.
          do_issue        = 1'b1;
          exec.respond    = 1'b1;
          exec.status     = mshr_err_i ? CacheErrAxi : CacheErrEcc;
          mshr_replay_o   = 1'b1;
          state_update_o  = mshr_last_i && !mshr_refused_i;
          state_pending_o = 1'b0;
        end else if (op_i.kind == KindReplay || hit) begin
          do_issue       = 1'b1;
          exec.respond   = 1'b1;
          state_update_o = 1'b1;
          state_touch_o  = 1'b1;
          mshr_replay_o  = op_i.kind == KindReplay;
          if (op_i.kind == KindReplay && mshr_last_i) begin
            state_pending_o = 1'b0;
          end
          case (op_i.req.op)
            CacheWriteFull: begin
              overwrite     = 1'b1;
              exec.write    = WriteLine;
              state_dirty_o = 1'b1;
            end
            CacheWriteMask, CacheCas: begin
              access_read   = 1'b1;
              exec.write    = WriteMerge;
              state_dirty_o = 1'b1;
            end
            default: begin
              access_read = 1'b1;
              exec.write  = WriteMerge;
            end
          endcase
          exec.in_place  = access_read;
          exec.bank_read = access_read;
        end else if (wb_hit_i && !wb_hit_ready_i) begin
          // Victim data of this line is still on its way to the buffer
          stall = 1'b1;
        end else if (op_i.req.op == CacheWriteFull && victim_ok) begin
          allocate        = 1'b1;
          do_issue        = 1'b1;
          exec.respond    = 1'b1;
          exec.write      = WriteLine;
          state_update_o  = 1'b1;
          state_valid_o   = 1'b1;
          state_dirty_o   = 1'b1;
          state_pending_o = 1'b0;
          state_touch_o   = 1'b1;
          wb_reinstall_o  = wb_hit_i;
        end else begin
          do_park      = 1'b1;
          park_new     = 1'b1;
          mshr_alloc_o = 1'b1;
          if (!victim_ok) begin
            mshr_alloc_state_o = MshrNoWay;
          end else begin
            allocate = 1'b1;
            install  = wb_hit_i;
          end
        end
      end

      KindFill: begin
        mshr_change_o       = 1'b1;
        mshr_change_state_o = MshrReplay;
        mshr_change_err_o   = op_i.fill_err;
        wake_o              = 1'b1;
        if (!op_i.fill_err) begin
          do_issue        = 1'b1;
          exec.write      = WriteLine;
          state_update_o  = 1'b1;
          state_valid_o   = 1'b1;
          state_dirty_o   = 1'b0;
          state_pending_o = 1'b1;
          state_touch_o   = 1'b1;
        end
      end

      KindRetry: begin
        // A retry kicked twice finds its MSHR already served and does nothing
        if (mshr_state_i != MshrNoWay) begin
        end else if (wb_hit_i && !wb_hit_ready_i) begin
          stall = 1'b1;
        end else if (victim_ok) begin
          allocate      = 1'b1;
          install       = wb_hit_i;
          mshr_change_o = 1'b1;
        end
      end

      KindFlush: begin
        // One dirty line per pass, held lines wait for their slot
        if ((valid_i & dirty_i & ~wb_held_i) != '0) begin
          flush_again     = 1'b1;
          access_read     = 1'b1;
          do_issue        = 1'b1;
          exec.bank_read  = 1'b1;
          exec.in_place   = 1'b1;
          exec.write      = WriteMerge;
          exec.op         = CacheRead;
          exec.flush      = 1'b1;
          exec.wb_push    = 1'b1;
          exec.wb_slot    = wb_alloc_idx_i;
          wb_alloc_o      = 1'b1;
          wb_alloc_held_o = 1'b1;
          wb_alloc_line_o = {tags[way], set};
          state_update_o  = 1'b1;
          state_dirty_o   = 1'b0;
        end else if ((valid_i & dirty_i) != '0) begin
          flush_wait = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // Write-back stall: a dirty victim with no slot to take it. The client is
    // answered at once, and an MSHR without a block-table request answers
    // them all through error replays. A block-table request parks on a new
    // MSHR without a way, which is retried when a slot is released, and an
    // MSHR holding one waits for its next retry.
    refuse = allocate && victim_dirty && wb_none_i;
    if (refuse) begin
      allocate       = 1'b0;
      install        = 1'b0;
      overwrite      = 1'b0;
      do_issue       = 1'b0;
      do_park        = 1'b0;
      park_new       = 1'b0;
      park_ready     = 1'b0;
      mshr_alloc_o   = 1'b0;
      mshr_change_o  = 1'b0;
      state_update_o = 1'b0;
      wb_reinstall_o = 1'b0;
      exec.respond   = 1'b0;
      exec.write     = WriteNone;
      if (op_i.kind == KindClient && tolerant) begin
        do_issue     = 1'b1;
        exec.respond = 1'b1;
        exec.status  = CacheErrAxi;
      end else if (op_i.kind == KindClient) begin
        do_park            = 1'b1;
        park_new           = 1'b1;
        mshr_alloc_o       = 1'b1;
        mshr_alloc_state_o = MshrNoWay;
      end else if (!mshr_keep_i || blk_lossy_i) begin
        mshr_change_o        = 1'b1;
        mshr_change_state_o  = MshrReplay;
        mshr_change_err_o    = 1'b1;
        mshr_change_refuse_o = 1'b1;
        wake_o               = 1'b1;
      end
    end

    // Victim eviction and fill or install of the new line
    if (allocate) begin
      overwrite      = 1'b1;
      access_read    = victim_dirty;
      exec.bank_read = victim_dirty;
      exec.wb_push   = victim_dirty;
      exec.wb_slot   = wb_alloc_idx_i;
      wb_alloc_o     = victim_dirty;
      if (op_i.req.op != CacheWriteFull || op_i.kind == KindRetry) begin
        do_issue        = install || victim_dirty;
        exec.write      = install ? WriteLine : WriteNone;
        state_update_o  = 1'b1;
        state_valid_o   = install;
        state_dirty_o   = install;
        state_pending_o = 1'b1;
        state_touch_o   = 1'b1;
        wb_reinstall_o  = install;
        if (op_i.kind == KindRetry) begin
          mshr_change_state_o = install ? MshrReplay : MshrWait;
        end else begin
          mshr_alloc_state_o = install ? MshrReplay : MshrWait;
        end
        park_ready = install;
        wake_o     = install && (op_i.kind == KindRetry);
      end
    end

    exec.way = way;
    exec.was_dirty = dirty_i[way];

    // Hazards with the reads in S3 and S4
    hazard_overwrite = overwrite && (
        (s3_valid_i && s3_loc_i.bank_read && s3_loc_i.in_place &&
         (s3_loc_i.set == set) && (s3_loc_i.way == way)) ||
        (s4_valid_i && s4_loc_i.bank_read && s4_loc_i.in_place &&
         (s4_loc_i.set == set) && (s4_loc_i.way == way)));

    // A changed line is read only after its write, and the bank is free then
    hazard_change = access_read && s3_valid_i && s3_loc_i.modifies &&
        (s3_loc_i.set == set) && (s3_loc_i.way == way);

    // The bank port belongs to the S5 write of the S4 operation next cycle
    hazard_bank = access_read && s4_valid_i && s4_loc_i.modifies &&
        (dc_bank(s4_loc_i.set, s4_loc_i.way) == dc_bank(set, way));

    if (hazard_overwrite || hazard_change || hazard_bank) begin
      stall = 1'b1;
    end
  end

  assign state_way_o     = way;

  // Commands only leave S2 with the operation
  assign tag_write_o     = advance && allocate;
  assign tag_write_set_o = set;
  always_comb begin
    tag_write_row_o = tag_row;
    tag_write_row_o[LineTagW*victim+:LineTagW] = tag;
  end

  assign mshr_way_o         = way;
  assign park_o             = advance && do_park;
  assign park_early_o       = op_valid_i && (op_i.kind == KindClient);
  assign park_mshr_o        = park_new ? mshr_alloc_idx_i : mshr_hit_idx_i;
  assign park_ready_o       = park_ready;
  assign park_payload_o     = '{client: op_i.client, req: op_i.req};
  assign mshr_keep_o        = !tolerant;
  assign wb_reinstall_idx_o = wb_hit_idx_i;

  assign issue_o            = advance && do_issue;
  assign issue_op_o         = exec;

  assign kind_o             = op_i.kind;
  assign advance_o          = advance;
  assign mshr_freed_o       = advance && mshr_replay_o && mshr_last_i;
  assign flush_step_o       = advance && (op_i.kind == KindFlush);
  assign flush_again_o      = flush_again;
  assign flush_wait_o       = flush_wait;
  assign hit_o              = advance && count_hit;
  assign miss_o             = advance && count_miss;

  // Assertions
  // Fills do not read the tag row
  `THB_ASSERT(tag_hit_onehot, op_valid_i && (op_i.kind != KindFill) |-> $onehot0(hit_ways))
  `THB_ASSERT(replay_of_replaying_mshr,
              op_valid_i && (op_i.kind == KindReplay) |-> mshr_state_i == MshrReplay)
  `THB_ASSERT(fill_for_waiting_mshr,
              op_valid_i && (op_i.kind == KindFill) |-> mshr_state_i == MshrWait)
  `THB_ASSERT(retry_for_live_mshr, op_valid_i && (op_i.kind == KindRetry) |-> mshr_state_i != MshrFree)
  `THB_ASSERT(
      replay_line_in_its_way,
      op_valid_i && (op_i.kind == KindReplay) && valid_i[mshr_way_i] && !mshr_refused_i |-> tags[mshr_way_i] == tag)
  `THB_ASSERT(slot_for_every_eviction, advance && wb_alloc_o |-> !wb_none_i)
  `THB_ASSERT(
      refused_block_parks,
      advance && refuse && (op_i.kind == KindClient) && !tolerant |-> park_o && mshr_alloc_o)
  `THB_ASSERT(refuse_only_client_or_retry,
              op_valid_i && refuse |-> op_i.kind inside {KindClient, KindRetry})
  `THB_ASSERT(pending_line_has_mshr,
              op_valid_i && (op_i.kind == KindClient) && hit |-> !pending_i[hit_way] || mshr_hit_i)
  `THB_ASSERT(waiting_line_not_in_tags,
              op_valid_i && (op_i.kind == KindClient) && mshr_hit_i && !mshr_hit_replay_i |-> !hit)
  `THB_ASSERT(victim_not_pending, advance && allocate |-> !excluded[victim])
  `THB_ASSERT(only_clients_park, park_o |-> park_early_o)
  `THB_ASSERT_PAST(stall_is_short, op_valid_i && stall |-> ##[1:4] !(op_valid_i && stall))
  `THB_COVER(block_request_waits_for_slot,
             advance && refuse && (op_i.kind == KindClient) && !tolerant)
  `THB_COVER(block_request_refused,
             advance && refuse && (op_i.kind == KindClient) && op_i.client == ClientW'(ClientBlock) &&
             blk_lossy_i)

endmodule
