// Bucket lists, free pool and the victim and PB grant paths
//
// One sequencer owns every linked-list change, so the link fields it reads from
// DRAM always carry the writes it issued before. It takes list actions from the
// slot table, grants free PBs and picks victims, and issues one cache request at
// a time without waiting for write responses. Heads of the 1,024 lists sit in a
// RAM with a two-level occupancy bitmap beside it, and the pool's head, tail and
// count sit in flops.
module thb_blocks_list
  import thb_pkg::*;
  import thb_blocks_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input thb_cfg_t cfg_i,

    // Actions from the slot table
    input  logic                          action_valid_i,
    output logic                          action_take_o,
    input  thb_blk_action_t               action_i,
    input  logic            [SlotIdW-1:0] action_slot_i,
    output logic                          release_o,
    output logic            [SlotIdW-1:0] release_slot_o,
    input  logic                          free_drop_i,

    // Serial counters: a recovered serial, and the start of a rebuild
    input  logic                               recover_i,
    input  logic [   SerialW-1:0]              recover_serial_i,
    input  logic                               rebuild_start_i,
    input  logic [NumStreams-1:0][SerialW-1:0] serial_next_i,
    output logic [NumStreams-1:0][SerialW-1:0] serial_next_o,

    // PB claims checked against the slot table
    output logic            probe_valid_o,
    output logic [PbnW-1:0] probe_pbn_o,
    input  logic            probe_hit_i,
    output logic            claim_valid_o,
    output logic [PbnW-1:0] claim_pbn_o,
    output logic            link_write_o,
    output logic [PbnW-1:0] link_write_pbn_o,

    // Cache requests and list-read responses
    output logic           req_valid_o,
    input  logic           req_taken_i,
    output thb_cache_req_t req_o,
    input  logic           rsp_valid_i,
    input  thb_cache_rsp_t rsp_i,

    // PB requests and victims
    input  logic          [NumStreams-1:0] pb_req_valid_i,
    input  logic          [NumStreams-1:0] pb_req_repl_i,
    input  logic          [           1:0] gc_held_i,
    input  logic                           ckpt_req_valid_i,
    input  logic          [      PbnW-1:0] ckpt_need_i,
    output logic                           ckpt_gnt_valid_o,
    output logic          [      PbnW-1:0] avail_o,
    input  logic          [  GcUnitsW-1:0] gc_units_i,
    input  logic                           gc_busy_i,
    input  logic                           gc_aside_i,
    output logic                           lend_o,
    input  logic                           full_i,
    input  logic                           no_victim_i,
    input  logic                           lost_i,
    output logic                           host_waits_o,
    output logic                           full_take_o,
    output logic                           host_usual_o,
    output logic                           gain_empty_o,
    output logic                           refused_o,
    output logic          [NumStreams-1:0] pb_req_ready_o,
    output logic          [NumStreams-1:0] pb_gnt_valid_o,
    output thb_pb_grant_t                  pb_gnt_o,
    input  logic                           victim_req_valid_i,
    output logic                           victim_req_ready_o,
    output logic                           victim_rsp_valid_o,
    output logic                           victim_found_o,
    output thb_victim_t                    victim_o,

    output logic [PbnW-1:0] free_count_o,
    output logic            work_o,
    output logic            idle_o
);

  `include "thb_assert.svh"

  typedef enum logic [5:0] {
    ListIdle,
    ActReread,
    ActRereadWait,
    ActUnlinkPrev,
    ActPrevAddr,
    ActPrevWrite,
    ActUnlinkNext,
    ActNextAddr,
    ActNextWrite,
    ActLinkRead,
    ActLinkHead,
    ActHeadAddr,
    ActHeadWrite,
    ActPush,
    ActTailWrite,
    ActWriteEntry,
    GntProbe,
    GntRead,
    GntWait,
    GntWrite,
    VicSummary,
    VicWord,
    VicHead,
    VicHeadData,
    VicProbe,
    VicRead,
    VicWait,
    VicNextAddr,
    VicNextWrite,
    VicWrite
  } list_state_e;

  list_state_e                           list_state_q;
  list_state_e                           list_state_d;

  // Work registers
  thb_blk_action_t                       act_q;
  logic            [        SlotIdW-1:0] act_slot_q;
  logic            [           PbnW-1:0] near_pbn_q;
  logic            [      LineAddrW-1:0] near_line_q;
  logic                                  near_half_q;
  logic            [           PbnW-1:0] head_pbn_q;
  logic                                  merge_q;
  logic                                  ext_turn_q;
  logic            [                1:0] stream_q;
  logic            [        BucketW-1:0] vic_list_q;
  logic            [    BitmapWordW-1:0] vic_word_q;
  thb_pb_entry_t                         got_q;
  logic            [           PbnW-1:0] vic_pbn_q;
  logic            [      LineAddrW-1:0] vic_line_q;
  logic                                  vic_half_q;

  // Pool and lists
  logic            [           PbnW-1:0] pool_head_q;
  logic            [           PbnW-1:0] pool_tail_q;
  logic            [      LineAddrW-1:0] pool_tail_line_q;
  logic                                  pool_tail_half_q;
  logic            [           PbnW-1:0] free_count_q;
  logic                                  pool_head_hit_q;  // PB that recovery takes out of the pool
  logic                                  pool_tail_hit_q;

  // Outputs that pulse
  logic            [     NumStreams-1:0] gnt_q;
  logic                                  ckpt_gnt_q;
  thb_pb_grant_t                         gnt_payload_q;
  logic                                  vic_rsp_q;
  logic                                  vic_found_q;
  thb_victim_t                           vic_payload_q;

  // Entry address of near_pbn_q
  logic            [AddrW-EntryOffW-1:0] near_sum;
  logic            [           PbnW-1:0] near_addr_pbn;
  // The grant forms the pool head's address while it probes the slots
  assign near_addr_pbn = (list_state_q == GntProbe) ? pool_head_q : near_pbn_q;
  assign near_sum = cfg_i.block_base[AddrW-1:EntryOffW] + (AddrW - EntryOffW)'(near_addr_pbn);

  // List-read response, registered before the sequencer acts on it
  thb_pb_entry_t rsp_entry;
  logic          rsp_half;
  logic          rsp_valid_q;
  logic          rsp_ok_q;
  logic          rsp_ok;
  logic          rsp_failed;

  assign rsp_half = (list_state_q == ActRereadWait) ? act_q.half : near_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_ok_q    <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
      rsp_ok_q    <= rsp_valid_i && (rsp_i.status == CacheOk);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_entry <= rsp_half ? rsp_i.data[LineW-1:LineW/2] : rsp_i.data[LineW/2-1:0];
    end
  end

  assign rsp_ok     = rsp_ok_q;
  assign rsp_failed = rsp_valid_q && !rsp_ok_q;

  // Heads
  logic               head_re;
  logic [BucketW-1:0] head_raddr;
  logic [   PbnW-1:0] head_rdata;
  logic               head_we;
  logic [BucketW-1:0] head_waddr;
  logic [   PbnW-1:0] head_wdata;

  thb_ram_1r1w #(
      .Depth(NumBuckets),
      .Width(PbnW)
  ) u_heads (
      .clk_i  (clk_i),
      .re_i   (head_re),
      .raddr_i(head_raddr),
      .rdata_o(head_rdata),
      .we_i   (head_we),
      .waddr_i(head_waddr),
      .wdata_i(head_wdata)
  );

  // Occupancy of the lists
  logic bitmap_set;
  logic bitmap_clear;
  logic [BucketW-1:0] bitmap_list;
  logic format_start;
  logic link_occupied;
  logic gain_empty;
  logic [BitmapWordW-1:0] lowest_word;
  logic [4:0] lowest_bit;

  thb_blocks_bitmap u_bitmap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_all_i (format_start || rebuild_start_i),
      .set_i       (bitmap_set),
      .clear_i     (bitmap_clear),
      .list_i      (bitmap_list),
      .query_i     (act_q.new_bucket),
      .query_o     (link_occupied),
      .gain_empty_o(gain_empty),
      .first_word_o(lowest_word),
      .word_i      (vic_word_q),
      .first_bit_o (lowest_bit)
  );

  // Block-open serials, counted per stream
  logic [NumStreams-1:0][SerialCountW-1:0] serial_count_q;
  logic [   SerialW-1:0]                   gnt_serial;
  always_comb begin
    gnt_serial = {stream_q, SerialCountW'(0)};
    for (int stream = 0; stream < NumStreams; stream++) begin
      if (stream_q == 2'(stream)) gnt_serial[SerialCountW-1:0] = serial_count_q[stream];
    end
  end

  // The streams see the pool less the PBs kept for the next checkpoint image.
  // Only the checkpoint takes those, from any free PB and ahead of them.
  logic [PbnW-1:0] avail;

  assign avail = free_count_q > ckpt_need_i ? free_count_q - ckpt_need_i : '0;

  // Bad PBs can leave the pool at the kept PBs with GC holding none, and then
  // no stream could take a PB. The spare beyond the image is lent to GC, or to
  // the host's grant of a full period, and nothing more until a PB joins the
  // pool again. An image PB is never lent, because GC's set-aside victims come
  // back only through a checkpoint that finds its image. Nothing is lent while
  // GC holds set-aside PBs, because the checkpoint it asks for returns PBs and
  // the kept ones must cover a failed image program.
  logic lend;
  logic lent_q;

  assign lend = (cfg_i.ckpt_pbs != '0) && (free_count_q == ckpt_need_i) &&
      (ckpt_need_i == cfg_i.ckpt_pbs + 1'b1) && !lent_q && !gc_aside_i;
  assign lend_o = lend;

  // Victim fit and GC's claim. A victim's survivors need at most one unit per
  // live LU. It is handed out only if they fit GC's units and the PBs the
  // streams see, and the pool then keeps what GC may still take, with one PB
  // more for a program failure when there is one. Eight or more always fit.
  localparam int unsigned FitW = PbLuCountW + 2;
  localparam int unsigned ClaimW = 4;

  logic              fit;
  logic [  FitW-1:0] fit_units;
  logic [       2:0] fit_pbs;
  logic [  FitW-1:0] fit_need;
  logic [  FitW-1:0] over_units;
  logic [ClaimW-1:0] need_pbs;
  logic [ClaimW-1:0] gc_claim_q;
  logic              gc_granted;
  logic              granted;
  logic              beyond_claim;

  assign fit_pbs = lend ? 3'd1 : avail[2:0];
  assign fit_units = FitW'(gc_units_i) + FitW'({fit_pbs, 10'b0});
  assign fit_need = FitW'(rsp_entry.curpgs);
  assign fit = (avail > PbnW'(7)) || (fit_need <= fit_units);

  // PBs beyond gc_units, from the entry registered for the victim's final write
  assign over_units = (FitW'(got_q.curpgs) > FitW'(gc_units_i)) ?
      FitW'(got_q.curpgs) - FitW'(gc_units_i) + FitW'(1023) : '0;
  assign need_pbs = ClaimW'(over_units >> 10);
  assign gc_granted = granted && (stream_q == 2'(StreamGc));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_claim_q <= '0;
    end else if (!gc_busy_i) begin
      gc_claim_q <= '0;
    end else if (list_state_q == VicWrite && req_taken_i) begin
      gc_claim_q <= need_pbs + ClaimW'(avail > PbnW'(need_pbs));
    end else if (gc_granted && gc_claim_q != '0) begin
      gc_claim_q <= gc_claim_q - 1'b1;
    end
  end

  assign beyond_claim = avail > PbnW'(gc_claim_q);
  assign refused_o    = (list_state_q == VicWait) && rsp_ok && !fit;

  // Requests that may be served now. The last PB the streams see is kept for a
  // replacement, or for GC when it has nothing to program into. A GC grant
  // reaches gc_held_i a cycle late, so the grant pulse counts as a PB held.
  logic [NumStreams-1:0] grantable;
  logic                  ckpt_grantable;
  logic                  ext_pending;
  logic                  take_action;
  logic                  take_grant;
  logic                  take_victim;
  logic [           1:0] pick_stream;
  logic [           1:0] gc_held;
  logic [      PbnW+1:0] usual_room;
  logic                  pool_any;
  logic                  pool_two;
  logic                  usual_ok;
  logic                  gc_ok;
  logic                  full_ok;

  assign gc_held        = gc_held_i + 2'(gnt_q[StreamGc]);
  assign usual_room     = (PbnW + 2)'(avail) + (PbnW + 2)'(gc_held);
  assign pool_any       = avail != '0;
  assign pool_two       = avail > PbnW'(1);
  assign ckpt_grantable = ckpt_req_valid_i && !ckpt_gnt_q && free_count_q != '0;
  assign avail_o        = avail;
  assign usual_ok       = pool_two && (usual_room > (PbnW + 2)'(cfg_i.reserve)) && beyond_claim;
  assign gc_ok          = pool_two || ((pool_any || lend) && gc_held == '0);
  assign full_ok        = full_i && ((pool_any && beyond_claim) || (lend && !gc_busy_i));

  // Every grant but GC's own leaves GC's claim in the pool
  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      grantable[stream] = pb_req_valid_i[stream] && !gnt_q[stream] &&
          ((pool_any && beyond_claim && pb_req_repl_i[stream]) || usual_ok);
    end
    grantable[StreamGc] = pb_req_valid_i[StreamGc] && !gnt_q[StreamGc] &&
        ((pool_any && pb_req_repl_i[StreamGc]) || gc_ok);
    grantable[StreamHost] = grantable[StreamHost] ||
        (pb_req_valid_i[StreamHost] && !gnt_q[StreamHost] && full_ok);
  end

  assign full_take_o = take_grant && pick_stream == StreamHost && !usual_ok &&
      !pb_req_repl_i[StreamHost];
  assign host_waits_o = pb_req_valid_i[StreamHost] && !gnt_q[StreamHost] && !grantable[StreamHost];
  assign host_usual_o = usual_ok;
  assign gain_empty_o = gain_empty;

  always_comb begin
    pick_stream = StreamHost;
    if (ckpt_grantable) begin
      pick_stream = StreamCkpt;
    end else if (grantable[StreamGc]) begin
      pick_stream = StreamGc;
    end else if (grantable[StreamHost]) begin
      pick_stream = StreamHost;
    end else if (grantable[StreamScrub]) begin
      pick_stream = StreamScrub;
    end
  end

  assign ext_pending = (grantable != '0) || ckpt_grantable || (victim_req_valid_i && !vic_rsp_q);
  assign take_action   = (list_state_q == ListIdle) && action_valid_i && (!ext_pending || !ext_turn_q);
  assign take_grant = (list_state_q == ListIdle) && !take_action &&
      ((grantable != '0) || ckpt_grantable);
  assign take_victim   = (list_state_q == ListIdle) && !take_action && !take_grant &&
      victim_req_valid_i && !vic_rsp_q;
  assign action_take_o = take_action;

  // Format's next PB lies inside the table
  logic format_next_in_range;
  assign format_next_in_range = (act_q.pbn + 1'b1) < cfg_i.pb_count;

  // Requests, built as 16 words of one line with a write enable each
  logic                          near_link_write;
  logic [2*EntryWords-1:0][31:0] req_words;
  logic [2*EntryWords-1:0]       req_word_en;

  function automatic logic [3:0] word_at(logic half, logic [2:0] word);
    return {half, word};
  endfunction

  always_comb begin
    req_valid_o     = 1'b0;
    req_o           = '0;
    req_o.op        = CacheWriteMask;
    req_o.id        = {KindWrite, (CacheReqIdW - 2)'(0)};
    req_words       = '0;
    req_word_en     = '0;
    near_link_write = 1'b0;
    unique case (list_state_q)
      ActReread: begin
        req_valid_o = 1'b1;
        req_o.op    = CacheRead;
        req_o.id    = {KindListRead, (CacheReqIdW - 2)'(0)};
        req_o.line  = act_q.line;
      end
      GntRead, VicRead: begin
        req_valid_o = 1'b1;
        req_o.op    = CacheRead;
        req_o.id    = {KindListRead, (CacheReqIdW - 2)'(0)};
        req_o.line  = near_line_q;
      end
      ActPrevWrite: begin
        req_valid_o                                     = 1'b1;
        near_link_write                                 = 1'b1;
        req_o.line                                      = near_line_q;
        req_words[word_at(near_half_q, 3'(WordNext))]   = link_word(act_q.next);
        req_word_en[word_at(near_half_q, 3'(WordNext))] = 1'b1;
      end
      ActNextWrite: begin
        req_valid_o                                     = 1'b1;
        near_link_write                                 = 1'b1;
        req_o.line                                      = near_line_q;
        req_words[word_at(near_half_q, 3'(WordPrev))]   = link_word(act_q.prev);
        req_word_en[word_at(near_half_q, 3'(WordPrev))] = 1'b1;
      end
      ActHeadWrite: begin
        req_valid_o                                     = 1'b1;
        near_link_write                                 = 1'b1;
        req_o.line                                      = near_line_q;
        req_words[word_at(near_half_q, 3'(WordPrev))]   = link_word(act_q.pbn);
        req_word_en[word_at(near_half_q, 3'(WordPrev))] = 1'b1;
      end
      ActTailWrite: begin
        req_valid_o                                     = 1'b1;
        near_link_write                                 = 1'b1;
        req_o.line                                      = near_line_q;
        req_words[word_at(near_half_q, 3'(WordNext))]   = link_word(act_q.pbn);
        req_word_en[word_at(near_half_q, 3'(WordNext))] = 1'b1;
      end
      VicNextWrite: begin
        req_valid_o                                     = 1'b1;
        near_link_write                                 = 1'b1;
        req_o.line                                      = near_line_q;
        req_words[word_at(near_half_q, 3'(WordPrev))]   = link_word(PbnNull);
        req_word_en[word_at(near_half_q, 3'(WordPrev))] = 1'b1;
      end
      ActWriteEntry: begin
        req_valid_o = 1'b1;
        req_o.line  = act_q.line;
        // Format runs through the PBs in order, so the entry in the upper half
        // of the line is written next, and a full-line write needs no fill
        if (act_q.fresh && !act_q.half && !merge_q && format_next_in_range) begin
          req_o.op = CacheWriteFull;
        end
        req_words[word_at(act_q.half, 3'(WordCounts))]   = act_q.counts;
        req_word_en[word_at(act_q.half, 3'(WordCounts))] = 1'b1;
        req_words[word_at(act_q.half, 3'(WordStatus))]   = act_q.status;
        req_word_en[word_at(act_q.half, 3'(WordStatus))] = 1'b1;
        if (act_q.fresh) begin
          req_words[word_at(act_q.half, 3'(WordSerial))] = '0;
          req_word_en[word_at(act_q.half, 3'(WordSerial))] = 1'b1;
          req_words[word_at(act_q.half, 3'(WordPrev))] =
              link_word(act_q.push ? near_pbn_q : PbnNull);
          req_word_en[word_at(act_q.half, 3'(WordPrev))] = 1'b1;
          req_words[word_at(act_q.half, 3'(WordNext))] = link_word(PbnNull);
          req_word_en[word_at(act_q.half, 3'(WordNext))] = 1'b1;
          req_words[word_at(act_q.half, 3'd5)] = '0;
          req_word_en[word_at(act_q.half, 3'd5)] = 1'b1;
          req_words[word_at(act_q.half, 3'd6)] = '0;
          req_word_en[word_at(act_q.half, 3'd6)] = 1'b1;
          req_words[word_at(act_q.half, 3'd7)] = '0;
          req_word_en[word_at(act_q.half, 3'd7)] = 1'b1;
        end else if (act_q.link) begin
          req_words[word_at(act_q.half, 3'(WordPrev))]   = link_word(PbnNull);
          req_word_en[word_at(act_q.half, 3'(WordPrev))] = 1'b1;
          req_words[word_at(act_q.half, 3'(WordNext))]   = link_word(head_pbn_q);
          req_word_en[word_at(act_q.half, 3'(WordNext))] = 1'b1;
        end else if (act_q.push) begin
          // The pool is linked both ways, so recovery can take a PB out of its middle
          req_words[word_at(act_q.half, 3'(WordPrev))]   = link_word(near_pbn_q);
          req_word_en[word_at(act_q.half, 3'(WordPrev))] = 1'b1;
          req_words[word_at(act_q.half, 3'(WordNext))]   = link_word(PbnNull);
          req_word_en[word_at(act_q.half, 3'(WordNext))] = 1'b1;
        end
        if (act_q.reopen) begin
          req_words[word_at(act_q.half, 3'(WordSerial))]       = serial_word(act_q.serial, 1'b0);
          req_word_en[word_at(act_q.half, 3'(WordSerial))]     = 1'b1;
          req_words[word_at(act_q.half, 3'(WordSerialHigh))]   = serial_word(act_q.serial, 1'b1);
          req_word_en[word_at(act_q.half, 3'(WordSerialHigh))] = 1'b1;
        end
        // The old pool tail shares the line, so its next field goes in this write
        if (merge_q) begin
          near_link_write = 1'b1;
          req_words[word_at(!act_q.half, 3'(WordNext))] = link_word(act_q.pbn);
          req_word_en[word_at(!act_q.half, 3'(WordNext))] = 1'b1;
        end
      end
      GntWrite: begin
        req_valid_o = 1'b1;
        req_o.line = near_line_q;
        req_words[word_at(near_half_q, 3'(WordCounts))] = '0;
        req_word_en[word_at(near_half_q, 3'(WordCounts))] = 1'b1;
        // An image PB keeps its old serial, since the checkpoint has no serials
        req_words[word_at(near_half_q, 3'(WordStatus))] =
            status_word('0, stream_q == StreamCkpt ? PbImage : PbOpen, '0);
        req_word_en[word_at(near_half_q, 3'(WordStatus))] = 1'b1;
        req_words[word_at(near_half_q, 3'(WordSerial))] = serial_word(gnt_serial, 1'b0);
        req_word_en[word_at(near_half_q, 3'(WordSerial))] = stream_q != StreamCkpt;
        req_words[word_at(near_half_q, 3'(WordSerialHigh))] = serial_word(gnt_serial, 1'b1);
        req_word_en[word_at(near_half_q, 3'(WordSerialHigh))] = stream_q != StreamCkpt;
      end
      VicWrite: begin
        req_valid_o = 1'b1;
        req_o.line = vic_line_q;
        req_words[word_at(vic_half_q, 3'(WordStatus))] =
            status_word(vic_list_q, PbVictim, got_q.pending);
        req_word_en[word_at(vic_half_q, 3'(WordStatus))] = 1'b1;
      end
      default: ;
    endcase

    req_o.data = req_words;
    for (int word = 0; word < 2 * EntryWords; word++) begin
      req_o.byte_en[4*word+:4] = {4{req_word_en[word]}};
    end
  end

  assign link_write_o     = req_taken_i && near_link_write;
  assign link_write_pbn_o = near_pbn_q;

  // Sequencer
  logic pool_push;
  logic pool_pop;
  logic pool_abandon;
  logic pool_unlink_head;
  logic pool_unlink_tail;

  always_comb begin
    list_state_d     = list_state_q;
    head_re          = 1'b0;
    head_raddr       = act_q.new_bucket;
    head_we          = 1'b0;
    head_waddr       = act_q.old_bucket;
    head_wdata       = act_q.next;
    bitmap_set       = 1'b0;
    bitmap_clear     = 1'b0;
    bitmap_list      = act_q.old_bucket;
    pool_push        = 1'b0;
    pool_pop         = 1'b0;
    pool_abandon     = 1'b0;
    granted          = 1'b0;
    release_o        = 1'b0;
    probe_valid_o    = 1'b0;
    probe_pbn_o      = pool_head_q;
    format_start     = take_action && action_i.fresh && (action_i.pbn == '0);
    pool_unlink_head = 1'b0;
    pool_unlink_tail = 1'b0;

    unique case (list_state_q)
      ListIdle: begin
        if (take_action) begin
          if (action_i.unlink) begin
            list_state_d = action_i.stale ? ActReread : ActUnlinkPrev;
          end else if (action_i.link) begin
            list_state_d = ActLinkRead;
          end else if (action_i.push) begin
            list_state_d = ActPush;
          end else begin
            list_state_d = ActWriteEntry;
          end
        end else if (take_grant) begin
          list_state_d = GntProbe;
        end else if (take_victim) begin
          list_state_d = VicSummary;
        end
      end

      // Re-read the links another action changed
      ActReread: begin
        if (req_taken_i) list_state_d = ActRereadWait;
      end
      // Once the counts are lost a failed read gives the action up
      ActRereadWait: begin
        if (rsp_ok) begin
          list_state_d = ActUnlinkPrev;
        end else if (rsp_failed && lost_i) begin
          release_o    = 1'b1;
          list_state_d = ListIdle;
        end else if (rsp_failed) begin
          list_state_d = ActReread;
        end
      end

      // Unlink from the old list, or from the pool. The pool head's prev is
      // left stale by grants, so the pool compares with its head and tail.
      ActUnlinkPrev: begin
        if (act_q.pool) begin
          pool_unlink_head = act_q.pbn == pool_head_q;
          list_state_d     = pool_unlink_head ? ActUnlinkNext : ActPrevAddr;
        end else if (act_q.prev == PbnNull) begin
          head_we      = 1'b1;
          bitmap_clear = act_q.next == PbnNull;
          list_state_d = ActUnlinkNext;
        end else begin
          list_state_d = ActPrevAddr;
        end
      end
      ActPrevAddr: list_state_d = ActPrevWrite;
      ActPrevWrite: begin
        if (req_taken_i) list_state_d = ActUnlinkNext;
      end
      ActUnlinkNext: begin
        pool_unlink_tail = act_q.pool && pool_tail_hit_q;
        if (act_q.pool ? !pool_tail_hit_q : act_q.next != PbnNull) begin
          list_state_d = ActNextAddr;
        end else if (act_q.link) begin
          list_state_d = ActLinkRead;
        end else if (act_q.push) begin
          list_state_d = ActPush;
        end else begin
          list_state_d = ActWriteEntry;
        end
      end
      ActNextAddr: list_state_d = ActNextWrite;
      ActNextWrite: begin
        if (req_taken_i) begin
          if (act_q.link) begin
            list_state_d = ActLinkRead;
          end else if (act_q.push) begin
            list_state_d = ActPush;
          end else begin
            list_state_d = ActWriteEntry;
          end
        end
      end

      // Link at the head of the new list
      ActLinkRead: begin
        head_re      = link_occupied;
        list_state_d = ActLinkHead;
      end
      ActLinkHead: begin
        head_we      = 1'b1;
        head_waddr   = act_q.new_bucket;
        head_wdata   = act_q.pbn;
        bitmap_set   = 1'b1;
        bitmap_list  = act_q.new_bucket;
        list_state_d = link_occupied ? ActHeadAddr : ActWriteEntry;
      end
      ActHeadAddr: list_state_d = ActHeadWrite;
      ActHeadWrite: begin
        if (req_taken_i) list_state_d = ActWriteEntry;
      end

      // Append to the free pool
      ActPush: begin
        pool_push = 1'b1;
        if (pool_tail_q == PbnNull || pool_tail_line_q == act_q.line) begin
          list_state_d = ActWriteEntry;
        end else begin
          list_state_d = ActTailWrite;
        end
      end
      ActTailWrite: begin
        if (req_taken_i) list_state_d = ActWriteEntry;
      end

      ActWriteEntry: begin
        if (req_taken_i) begin
          release_o    = 1'b1;
          list_state_d = ListIdle;
        end
      end

      // Grant the pool head
      GntProbe: begin
        probe_valid_o = 1'b1;
        probe_pbn_o   = pool_head_q;
        if (probe_hit_i) begin
          list_state_d = ListIdle;
        end else begin
          list_state_d = GntRead;
        end
      end
      GntRead: begin
        if (req_taken_i) list_state_d = GntWait;
      end
      GntWait: begin
        if (rsp_ok) begin
          pool_pop = 1'b1;
          // A PB marked bad while free is dropped here
          list_state_d = (rsp_entry.state == PbBad) ? ListIdle : GntWrite;
        end else if (rsp_failed && lost_i) begin
          // The head's next link cannot be read, maybe not before DRAM takes a
          // write again. The head is granted unread and the rest of the pool
          // is given up until a format or a rebuild, so that the writes taken
          // still get their PB.
          pool_abandon = 1'b1;
          list_state_d = GntWrite;
        end else if (rsp_failed) begin
          list_state_d = GntRead;
        end
      end
      GntWrite: begin
        if (req_taken_i) begin
          granted      = 1'b1;
          list_state_d = ListIdle;
        end
      end

      // Victim: lowest non-empty list, then its head
      VicSummary: begin
        list_state_d = (gain_empty || no_victim_i) ? ListIdle : VicWord;
      end
      VicWord:     list_state_d = VicHead;
      VicHead: begin
        head_re      = 1'b1;
        head_raddr   = vic_list_q;
        list_state_d = VicHeadData;
      end
      // The head is registered before it is compared with the slots
      VicHeadData: list_state_d = VicProbe;
      VicProbe: begin
        probe_valid_o = 1'b1;
        probe_pbn_o   = near_pbn_q;
        list_state_d  = probe_hit_i ? ListIdle : VicRead;
      end
      VicRead: begin
        if (req_taken_i) list_state_d = VicWait;
      end
      // A head that does not fit what GC can program into stays listed
      VicWait: begin
        if (rsp_ok && !fit) begin
          list_state_d = ListIdle;
        end else if (rsp_ok) begin
          head_we      = 1'b1;
          head_waddr   = vic_list_q;
          head_wdata   = rsp_entry.next;
          bitmap_clear = rsp_entry.next == PbnNull;
          bitmap_list  = vic_list_q;
          list_state_d = (rsp_entry.next == PbnNull) ? VicWrite : VicNextAddr;
        end else if (rsp_failed) begin
          list_state_d = lost_i ? ListIdle : VicRead;
        end
      end
      VicNextAddr: list_state_d = VicNextWrite;
      VicNextWrite: begin
        if (req_taken_i) list_state_d = VicWrite;
      end
      VicWrite: begin
        if (req_taken_i) list_state_d = ListIdle;
      end
      default:     list_state_d = ListIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_state_q <= ListIdle;
    end else begin
      list_state_q <= list_state_d;
    end
  end

  // Work registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_turn_q <= 1'b0;
      merge_q    <= 1'b0;
    end else begin
      if (take_action) begin
        ext_turn_q <= 1'b1;
      end else if (take_grant || take_victim) begin
        ext_turn_q <= 1'b0;
      end
      if (take_action) begin
        merge_q <= 1'b0;
      end else if (list_state_q == ActPush) begin
        merge_q <= (pool_tail_q != PbnNull) && (pool_tail_line_q == act_q.line);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_action) begin
      act_q      <= action_i;
      act_slot_q <= action_slot_i;
    end
    if (list_state_q == ActRereadWait && rsp_ok) begin
      act_q.prev <= rsp_entry.prev;
      act_q.next <= rsp_entry.next;
    end
    if (take_grant) begin
      stream_q <= pick_stream;
    end
    if (list_state_q == ActUnlinkPrev) begin
      pool_head_hit_q <= act_q.pbn == pool_head_q;
      pool_tail_hit_q <= act_q.pbn == pool_tail_q;
    end
    if (list_state_q == ActLinkHead) begin
      head_pbn_q <= link_occupied ? head_rdata : PbnNull;
    end

    // Neighbour whose address is formed next
    unique case (list_state_q)
      ActUnlinkPrev: near_pbn_q <= act_q.prev;
      ActUnlinkNext: near_pbn_q <= act_q.next;
      ActLinkHead:   near_pbn_q <= head_rdata;
      ActPush:       near_pbn_q <= pool_tail_q;
      GntProbe:      near_pbn_q <= pool_head_q;
      VicHeadData:   near_pbn_q <= head_rdata;
      VicWait:       if (rsp_ok) near_pbn_q <= rsp_entry.next;
      default:       ;
    endcase

    unique case (list_state_q)
      ActPrevAddr, ActNextAddr, ActHeadAddr, GntProbe, VicProbe, VicNextAddr: begin
        near_line_q <= near_sum[AddrW-EntryOffW-1:1];
        near_half_q <= near_sum[0];
      end
      ActPush: begin
        near_line_q <= pool_tail_line_q;
        near_half_q <= pool_tail_half_q;
      end
      default: ;
    endcase

    if ((list_state_q == GntWait || list_state_q == VicWait) && rsp_ok) begin
      got_q <= rsp_entry;
    end
    if (list_state_q == VicSummary) begin
      vic_word_q <= lowest_word;
    end
    if (list_state_q == VicWord) begin
      vic_list_q <= {vic_word_q, lowest_bit};
    end
  end

  // The victim's own address is kept for its final write
  always_ff @(posedge clk_i) begin
    if (list_state_q == VicRead) begin
      vic_pbn_q  <= near_pbn_q;
      vic_line_q <= near_line_q;
      vic_half_q <= near_half_q;
    end
  end

  // Claimed PB, kept from its probe to the end of the grant or victim
  logic            claim_q;
  logic [PbnW-1:0] claim_pbn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q     <= 1'b0;
      claim_pbn_q <= '0;
    end else if (probe_valid_o && !probe_hit_i) begin
      claim_q     <= 1'b1;
      claim_pbn_q <= probe_pbn_o;
    end else if (list_state_d == ListIdle) begin
      claim_q <= 1'b0;
    end
  end

  assign claim_valid_o = claim_q;
  assign claim_pbn_o   = claim_pbn_q;

  // Pool and serial
  logic [PbnW-1:0] free_count_d;

  always_comb begin
    free_count_d = free_count_q;
    if (pool_push) free_count_d = free_count_d + 1'b1;
    if (granted) free_count_d = free_count_d - 1'b1;
    if (free_drop_i) free_count_d = free_count_d - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_head_q      <= PbnNull;
      pool_tail_q      <= PbnNull;
      pool_tail_line_q <= '0;
      pool_tail_half_q <= 1'b0;
      free_count_q     <= '0;
    end else if (format_start || rebuild_start_i) begin
      // Format of PB 0 starts a new table, and a rebuild a new pool
      pool_head_q  <= PbnNull;
      pool_tail_q  <= PbnNull;
      free_count_q <= '0;
    end else begin
      free_count_q <= free_count_d;
      if (pool_push) begin
        if (pool_tail_q == PbnNull) begin
          pool_head_q <= act_q.pbn;
        end
        pool_tail_q      <= act_q.pbn;
        pool_tail_line_q <= act_q.line;
        pool_tail_half_q <= act_q.half;
      end
      if (pool_pop) begin
        pool_head_q <= rsp_entry.next;
        if (rsp_entry.next == PbnNull) begin
          pool_tail_q <= PbnNull;
        end
      end
      if (pool_abandon) begin
        pool_head_q  <= PbnNull;
        pool_tail_q  <= PbnNull;
        free_count_q <= PbnW'(1);
      end
      if (pool_unlink_head) begin
        pool_head_q <= act_q.next;
      end
      // The previous PB's address was formed on the way here, unless the PB
      // was also the head and the pool is now empty
      if (pool_unlink_tail) begin
        pool_tail_q      <= pool_head_hit_q ? PbnNull : act_q.prev;
        pool_tail_line_q <= near_line_q;
        pool_tail_half_q <= near_half_q;
      end
    end
  end

  // Serial counters per stream
  logic [SerialCountW-1:0] recover_next;
  logic [             1:0] recover_stream;

  assign recover_stream = recover_serial_i[SerialW-1-:2];
  assign recover_next   = recover_serial_i[SerialCountW-1:0] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_count_q <= '0;
    end else if (format_start) begin
      serial_count_q <= '0;
    end else if (rebuild_start_i) begin
      for (int stream = 0; stream < NumStreams; stream++) begin
        serial_count_q[stream] <= serial_next_i[stream][SerialCountW-1:0];
      end
    end else begin
      for (int stream = 0; stream < NumStreams; stream++) begin
        logic [SerialCountW-1:0] count;
        count = serial_count_q[stream];
        if (granted && stream_q == 2'(stream)) count = count + 1'b1;
        if (recover_i && recover_stream == 2'(stream) && recover_next > count) count = recover_next;
        serial_count_q[stream] <= count;
      end
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_serial_next
    assign serial_next_o[stream] = {2'(stream), serial_count_q[stream]};
  end

  // Grant and victim pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q       <= '0;
      ckpt_gnt_q  <= 1'b0;
      vic_rsp_q   <= 1'b0;
      vic_found_q <= 1'b0;
    end else begin
      gnt_q      <= '0;
      ckpt_gnt_q <= 1'b0;
      vic_rsp_q  <= 1'b0;
      if (granted) begin
        if (stream_q == StreamCkpt) begin
          ckpt_gnt_q <= 1'b1;
        end else begin
          gnt_q[stream_q] <= 1'b1;
        end
      end
      if ((list_state_q == VicSummary && (gain_empty || no_victim_i)) ||
          (list_state_q == VicWait && (rsp_ok ? !fit : rsp_failed && lost_i)) ||
          (list_state_q == VicWrite && req_taken_i)) begin
        vic_rsp_q   <= 1'b1;
        vic_found_q <= list_state_q == VicWrite;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (granted) begin
      gnt_payload_q.pbn    <= near_pbn_q;
      gnt_payload_q.serial <= gnt_serial;
    end
    if (list_state_q == VicWrite && req_taken_i) begin
      vic_payload_q.pbn    <= vic_pbn_q;
      vic_payload_q.curpgs <= got_q.curpgs;
      vic_payload_q.maxpgs <= got_q.maxpgs;
      vic_payload_q.serial <= entry_serial(got_q.serial_high, got_q.serial_low);
    end
  end

  assign pb_req_ready_o = gnt_q;
  assign pb_gnt_valid_o = gnt_q;
  assign ckpt_gnt_valid_o = ckpt_gnt_q;
  assign pb_gnt_o = gnt_payload_q;
  assign victim_req_ready_o = vic_rsp_q;
  assign victim_rsp_valid_o = vic_rsp_q;
  assign victim_found_o = vic_found_q;
  assign victim_o = vic_payload_q;
  assign release_slot_o = act_slot_q;
  assign free_count_o = free_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lent_q <= 1'b0;
    end else if (format_start || rebuild_start_i || pool_push) begin
      lent_q <= 1'b0;
    end else if (granted && stream_q != StreamCkpt && avail == '0) begin
      lent_q <= 1'b1;
    end
  end

  // A claim left after GC's victim needs a clock edge to clear
  assign work_o = (list_state_q != ListIdle) || (gnt_q != '0) || ckpt_gnt_q || vic_rsp_q ||
      ext_pending || ((gc_claim_q != '0) && !gc_busy_i);
  assign idle_o = (list_state_q == ListIdle) && (gnt_q == '0) && !ckpt_gnt_q && !vic_rsp_q;

  // Configuration the sequencer does not use, and entry bits it never reads
  logic unused;
  assign unused = ^{cfg_i, rsp_i.id, rsp_i.cas_ok, act_q.old_bucket == act_q.new_bucket,
                    act_q.stale, act_q.unlink, got_q.spare, got_q.next, got_q.prev, got_q.bucket, got_q.state,
                    got_q.next_zero, got_q.prev_zero, got_q.bucket_zero, got_q.state_zero,
                    got_q.pending_zero, got_q.maxpgs_zero, got_q.curpgs_zero};

  // Assertions
  `THB_ASSERT_KNOWN(state_known, list_state_q)
  `THB_ASSERT(free_count_in_range, free_count_q <= cfg_i.pb_count)
  `THB_ASSERT(
      lent_grant_rule,
      take_grant && !ckpt_grantable && !pool_any |-> lend && (pick_stream == StreamGc ? gc_held == '0 : pick_stream == StreamHost && full_i))
  `THB_ASSERT(grant_needs_pool, take_grant |-> pool_head_q != PbnNull)
  `THB_ASSERT(
      granted_pb_free,
      list_state_q == GntWait && rsp_ok |-> rsp_entry.state == PbFree || rsp_entry.state == PbBad)
  `THB_ASSERT(
      victim_listed,
      list_state_q == VicWait && rsp_ok |-> rsp_entry.state == PbListed && rsp_entry.bucket == vic_list_q)
  `THB_ASSERT(victim_head_present, list_state_q == VicHeadData |-> head_rdata != PbnNull)
  `THB_ASSERT(head_matches_bitmap,
              list_state_q == ActLinkHead && link_occupied |-> head_rdata != PbnNull)
  `THB_ASSERT(one_grant, $onehot0({gnt_q, ckpt_gnt_q}))
  `THB_ASSERT(ckpt_grant_needs_request, ckpt_gnt_q |-> ckpt_req_valid_i)
  `THB_ASSERT(response_needs_request, vic_rsp_q |-> victim_req_valid_i)
  `THB_ASSERT(grant_needs_request, (gnt_q & ~pb_req_valid_i) == '0)
  `THB_ASSERT(list_read_expected,
              rsp_valid_i |-> list_state_q inside {ActRereadWait, GntWait, VicWait})
  `THB_ASSERT(list_read_waited,
              rsp_valid_q |-> list_state_q inside {ActRereadWait, GntWait, VicWait})

endmodule
