// Format
//
// A format first reads the head of each anchor PB for the largest generation
// an earlier life left there. It then clears the directory with full-line
// cache writes of zero (a masked write for a partial last line), initializes
// the heap and erases every PB, the anchor PBs after the data PBs included, up
// to 64 erases in flight. Erases complete in any order, but the block table needs its BlkFormat
// and BlkFormatBad operations in PB order, so we hold each result in a 64-entry
// window indexed by the PBN's low bits and release them in order. Once the
// block table reports idle, its free pool holds exactly the good PBs, which
// must still meet the configuration rule, and a flush-all puts the result in
// DRAM.
module thb_format
  import thb_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     test_en_i,
    // Only the directory base, the LB and PB counts, the reserve and the
    // checkpoint fields are read
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic start_i,
    output logic busy_o,
    output logic heap_init_o,

    // Block table, source BlkSrcFormat
    output logic                   blk_op_valid_o,
    input  logic                   blk_op_ready_i,
    output thb_blk_op_t            blk_op_o,
    input  logic                   blk_idle_i,
    input  logic        [PbnW-1:0] free_count_i,

    // Flash command unit, client FlashClientCkpt
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    // Descriptor cache, client ClientCkpt
    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    // Only the status is read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_cache_rsp_t cache_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    output thb_event_t                events_o,
    output logic       [CkptGenW-1:0] format_gen_o,
    output logic                      cfg_refused_o,
    output logic                      clk_en_o
);

  `include "thb_assert.svh"

  localparam int unsigned NumEraseTags = 64;
  localparam int unsigned EraseTagW = $clog2(NumEraseTags);
  localparam int unsigned DirPerLineW = $clog2(LineBytes / (DirEntryW / 8));
  localparam int unsigned DirLinesW = LbnW - DirPerLineW + 1;
  localparam int unsigned MaxWrites = 64;
  localparam int unsigned WritesW = $clog2(MaxWrites + 1);
  localparam int unsigned EntryBytes = DirEntryW / 8;

  typedef enum logic [2:0] {
    StIdle,
    StHeads,
    StRun,
    StDrain,
    StFlush,
    StFlushWait,
    StDone
  } state_e;

  logic                                clk_gated;
  logic                                clk_en;
  logic                                clk_en_q;
  // verilator lint_off UNUSEDSIGNAL
  thb_cfg_t                            cfg_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                started_q;

  state_e                              state_q;
  state_e                              state_d;
  logic                                start;
  logic                                refuse;
  logic                                cfg_bad;
  logic                                pool_short;
  logic                                refused_q;

  // Configuration taken at start
  logic             [   LineAddrW-1:0] dir_line_q;
  logic             [   DirLinesW-1:0] lines_left_q;
  logic             [ DirPerLineW-1:0] tail_entries_q;
  logic             [        PbnW-1:0] next_pbn_q;
  logic             [        PbnW-1:0] pbs_left_q;
  logic             [          PbnW:0] anchors_left_q;
  logic                                erases_left;
  logic             [        PbnW-1:0] data_pbs_q;

  // Directory writes
  logic                                cache_valid_q;
  thb_cache_op_e                       req_op_q;
  logic             [   LineAddrW-1:0] req_line_q;
  logic             [   LineBytes-1:0] req_byte_en_q;
  logic                                cache_accept;
  logic                                line_ready;
  logic                                line_load;
  logic                                line_tail;
  logic             [   LineBytes-1:0] tail_byte_en;
  logic             [     WritesW-1:0] writes_q;
  logic             [     WritesW-1:0] writes_d;
  logic                                cache_err_q;

  // Erases
  logic             [NumEraseTags-1:0] tag_busy_q;
  logic             [NumEraseTags-1:0] tag_busy_d;
  logic             [NumEraseTags-1:0] tag_done_q;
  logic             [NumEraseTags-1:0] tag_done_d;
  logic             [NumEraseTags-1:0] tag_failed_q;
  logic             [   EraseTagW-1:0] free_tag;
  logic                                tag_found;
  logic             [        PbnW-1:0] release_pbn_q;
  logic             [   EraseTagW-1:0] release_tag;
  logic                                release_ready;
  logic                                release_data;
  logic                                release_anchor;
  logic                                release_take;
  logic                                erase_valid_q;
  logic             [        PbnW-1:0] erase_pbn_q;
  logic             [   EraseTagW-1:0] erase_tag_q;
  logic                                erase_load;
  logic                                erase_accept;
  logic                                cpl_take;
  logic             [   EraseTagW-1:0] cpl_tag;
  logic                                op_in_ready;
  logic                                op_in_valid;
  thb_blk_op_t                         op_in;
  logic                                run_done;

  // Anchor heads
  logic                                head_valid_q;
  logic                                head_sent_q;
  logic             [ CkptAnchorW-1:0] head_anchor_q;
  logic             [        PosW-1:0] head_unit_q;
  logic                                head_found_q;
  logic             [        SeqW-1:0] head_gen_q;
  logic                                head_accept;
  logic                                head_cpl;
  logic                                head_record;
  logic                                head_next;
  logic                                heads_done;
  // Only the stream, magic and generation of a head are read
  // verilator lint_off UNUSEDSIGNAL
  thb_ckpt_record_t                    head_oob;
  // verilator lint_on UNUSEDSIGNAL

  logic                                heap_init_q;
  logic                                done_q;
  logic                                mem_err_q;

  // A reserve below 2, or too few PBs beyond it for the streams, two
  // checkpoint images and the spare, or no PBN left for the anchors, is
  // refused before anything is touched
  localparam int unsigned MinReserve = 2;
  localparam int unsigned MinAboveReserve = 4;
  localparam logic [PbnW:0] MaxPbCount = (PbnW + 1)'((1 << PbnW) - CkptAnchors);

  logic [PbnW+1:0] pbs_needed;

  assign pbs_needed = (PbnW + 2)'(cfg_q.reserve) + (PbnW + 2)'(MinAboveReserve) +
      (cfg_q.ckpt_on ? {1'b0, cfg_q.ckpt_pbs, 1'b1} : '0);
  assign cfg_bad = cfg_q.reserve < PbnW'(MinReserve) ||
      (PbnW + 2)'(cfg_q.pb_count) < pbs_needed ||
      (cfg_q.ckpt_on && (PbnW + 1)'(cfg_q.pb_count) > MaxPbCount);
  assign start = start_i && (state_q == StIdle) && !cfg_bad;
  assign refuse = start_i && (state_q == StIdle) && cfg_bad;

  // PBs whose erase failed are entered bad, so the pool may end up below the
  // rule although PB_COUNT meets it. That is found only after the erases.
  assign pool_short = (PbnW + 2)'(free_count_i) < pbs_needed;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  // Erases take milliseconds, so the gate stays shut while they are all in
  // flight and nothing else can move. The gated clock also runs in reset and
  // at the first edge after it, so that the checks of the cells on it are
  // sampled through reset.
  assign clk_en = !started_q || start || refuse || heap_init_q || done_q || mem_err_q || cache_rsp_valid_i ||
      (state_q == StRun && (line_ready || (erase_valid_q && flash_cmd_ready_i) ||
      (!erase_valid_q && erases_left && tag_found) || flash_cpl_valid_i || (op_in_valid && op_in_ready) ||
      release_anchor || (blk_op_valid_o && blk_op_ready_i) || run_done)) ||
      (state_q == StHeads && (!head_valid_q && !head_sent_q || head_accept || head_cpl)) ||
      (state_q == StDrain && blk_idle_i) || state_q == StDone ||
      (state_q == StFlush && (!cache_valid_q || cache_req_ready_i)) ||
      (cache_valid_q && cache_req_ready_i);

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  // The configuration is taken into flops on the free clock, so the refusal
  // check, the directory length and the anchor addresses start at a flop
  // rather than at a port of another unit. Software writes it at least two
  // cycles before the command that starts a format. The flops follow the port
  // in reset as well, which the first cycle after reset needs.
  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  assign run_done = lines_left_q == '0 && !cache_valid_q && writes_q == '0 &&
      !erases_left && !erase_valid_q && tag_busy_q == '0 && !blk_op_valid_o && op_in_ready;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (start) begin
          state_d = cfg_q.ckpt_on ? StHeads : StRun;
        end else if (refuse) begin
          state_d = StDone;
        end
      end
      StHeads: begin
        if (heads_done) begin
          state_d = StRun;
        end
      end
      StRun: begin
        if (run_done) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (blk_idle_i) begin
          state_d = StFlush;
        end
      end
      StFlush: begin
        if (cache_accept) begin
          state_d = StFlushWait;
        end
      end
      StFlushWait: begin
        if (cache_rsp_valid_i) begin
          state_d = StDone;
        end
      end
      StDone: begin
        state_d = StIdle;
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      heap_init_q <= 1'b0;
      done_q      <= 1'b0;
      refused_q   <= 1'b0;
    end else begin
      state_q     <= state_d;
      heap_init_q <= start;
      done_q      <= state_q == StDone;
      if (start || refuse) begin
        refused_q <= refuse;
      end else if (state_q == StDrain && blk_idle_i && pool_short) begin
        refused_q <= 1'b1;
      end
    end
  end

  assign busy_o = state_q != StIdle;
  assign heap_init_o = heap_init_q;

  // ---------------------------------------------------------------------------
  // Directory writes
  // ---------------------------------------------------------------------------
  // lines_left counts whole lines plus one for a partial last line, and the
  // partial line is the last one sent.
  assign cache_accept = cache_valid_q && cache_req_ready_i;
  assign line_ready = lines_left_q != '0 && (!cache_valid_q || cache_accept) &&
      writes_q != WritesW'(MaxWrites);
  assign line_load = state_q == StRun && line_ready;
  assign line_tail = lines_left_q == DirLinesW'(1) && tail_entries_q != '0;

  // First 4 bytes per entry of the partial line
  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      tail_byte_en[i] = (i / EntryBytes) < 32'(tail_entries_q);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q  <= 1'b0;
      dir_line_q     <= '0;
      lines_left_q   <= '0;
      tail_entries_q <= '0;
      cache_err_q    <= 1'b0;
    end else begin
      if (start) begin
        dir_line_q <= cfg_q.dir_base[AddrW-1:LineOffW];
        lines_left_q   <= DirLinesW'(cfg_q.lb_count >> DirPerLineW) +
            DirLinesW'(cfg_q.lb_count[DirPerLineW-1:0] != '0);
        tail_entries_q <= cfg_q.lb_count[DirPerLineW-1:0];
        cache_err_q <= 1'b0;
      end else if (line_load) begin
        dir_line_q   <= dir_line_q + 1'b1;
        lines_left_q <= lines_left_q - 1'b1;
      end

      if (line_load || (state_q == StFlush && !cache_valid_q)) begin
        cache_valid_q <= 1'b1;
      end else if (cache_accept) begin
        cache_valid_q <= 1'b0;
      end

      if (cache_rsp_valid_i && cache_rsp_i.status != CacheOk) begin
        cache_err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (line_load) begin
      req_op_q      <= line_tail ? CacheWriteMask : CacheWriteFull;
      req_line_q    <= dir_line_q;
      req_byte_en_q <= line_tail ? tail_byte_en : '1;
    end else if (state_q == StFlush && !cache_valid_q) begin
      req_op_q      <= CacheFlushAll;
      req_line_q    <= '0;
      req_byte_en_q <= '0;
    end
  end

  // Data is always zero, and the ID only keeps responses apart in traces
  always_comb begin
    cache_req_o         = '0;
    cache_req_o.op      = req_op_q;
    cache_req_o.id      = CacheReqIdW'(req_line_q);
    cache_req_o.line    = req_line_q;
    cache_req_o.byte_en = req_byte_en_q;
  end

  assign cache_req_valid_o = cache_valid_q;

  // Writes loaded and not yet answered, counted to know when the directory is
  // done
  always_comb begin
    writes_d = writes_q;
    if (line_load) begin
      writes_d = writes_d + 1'b1;
    end
    if (cache_rsp_valid_i && state_q == StRun) begin
      writes_d = writes_d - 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Erases
  // ---------------------------------------------------------------------------
  // PB n uses local tag n mod 64, free once the operation of PB n - 64 has left
  assign free_tag = next_pbn_q[EraseTagW-1:0];
  assign tag_found = !tag_busy_q[free_tag];

  assign erase_accept = erase_valid_q && flash_cmd_ready_i;
  assign erases_left = pbs_left_q != '0 || anchors_left_q != '0;
  assign erase_load = state_q == StRun && erases_left && tag_found &&
      (!erase_valid_q || erase_accept);
  assign cpl_tag = flash_cpl_i.id[EraseTagW-1:0];
  assign cpl_take = flash_cpl_valid_i && state_q == StRun;

  // Release window
  assign release_tag = release_pbn_q[EraseTagW-1:0];
  assign release_ready = tag_busy_q[release_tag] && tag_done_q[release_tag];
  assign release_data = release_pbn_q < data_pbs_q;
  assign op_in_valid = state_q == StRun && release_ready && release_data;

  // Anchor erases have no block-table entry, and a failed one is left for the
  // checkpoint unit's own erase to find
  assign release_anchor = state_q == StRun && release_ready && !release_data;
  assign release_take = (op_in_valid && op_in_ready) || release_anchor;

  always_comb begin
    tag_busy_d = tag_busy_q;
    tag_done_d = tag_done_q;
    if (release_take) begin
      tag_busy_d[release_tag] = 1'b0;
      tag_done_d[release_tag] = 1'b0;
    end
    if (cpl_take) begin
      tag_done_d[cpl_tag] = 1'b1;
    end
    if (erase_load) begin
      tag_busy_d[free_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_valid_q <= 1'b0;
      tag_busy_q    <= '0;
      tag_done_q    <= '0;
      next_pbn_q    <= '0;
      pbs_left_q    <= '0;
      anchors_left_q   <= '0;
      data_pbs_q    <= '0;
      release_pbn_q <= '0;
    end else begin
      tag_busy_q <= tag_busy_d;
      tag_done_q <= tag_done_d;
      if (start) begin
        release_pbn_q <= '0;
      end else if (release_take) begin
        release_pbn_q <= release_pbn_q + 1'b1;
      end
      if (start) begin
        next_pbn_q <= '0;
        pbs_left_q <= cfg_q.pb_count;
        anchors_left_q <= cfg_q.ckpt_on ? (PbnW + 1)'(CkptAnchors) : '0;
        data_pbs_q <= cfg_q.pb_count;
      end else if (erase_load) begin
        next_pbn_q <= next_pbn_q + 1'b1;
        if (pbs_left_q != '0) begin
          pbs_left_q <= pbs_left_q - 1'b1;
        end else begin
          anchors_left_q <= anchors_left_q - 1'b1;
        end
      end
      if (erase_load) begin
        erase_valid_q <= 1'b1;
      end else if (erase_accept) begin
        erase_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (erase_load) begin
      erase_pbn_q <= next_pbn_q;
      erase_tag_q <= free_tag;
    end
    if (cpl_take) begin
      tag_failed_q[cpl_tag] <= flash_cpl_i.status != FlashOk;
    end
  end

  // ---------------------------------------------------------------------------
  // Anchor heads
  // ---------------------------------------------------------------------------
  // One read at a time, units 0, 1, 2 and so on of each anchor until a record
  // or an erased unit. These come before any erase, so the anchors still hold
  // what the earlier life left.
  assign head_accept = head_valid_q && flash_cmd_ready_i;
  assign head_cpl = state_q == StHeads && head_sent_q && flash_cpl_valid_i;
  assign head_oob = thb_ckpt_record_t'(flash_cpl_i.oob);
  assign head_record = flash_cpl_i.status == FlashOk && head_oob.stream == StreamCkpt &&
      head_oob.magic == CkptMagic;
  assign head_next = head_record || flash_cpl_i.status == FlashErased || head_unit_q == '1;
  assign heads_done = head_cpl && head_next && head_anchor_q == CkptAnchorW'(CkptAnchors - 1);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      head_sent_q   <= 1'b0;
      head_anchor_q <= '0;
      head_unit_q   <= '0;
      head_found_q  <= 1'b0;
      head_gen_q    <= '0;
    end else begin
      if (start) begin
        head_valid_q  <= cfg_q.ckpt_on;
        head_anchor_q <= '0;
        head_unit_q   <= '0;
        head_found_q  <= 1'b0;
        head_gen_q    <= '0;
      end else if (head_accept) begin
        head_valid_q <= 1'b0;
      end else if (head_cpl && !heads_done) begin
        head_valid_q <= 1'b1;
        if (head_next) begin
          head_anchor_q <= head_anchor_q + 1'b1;
          head_unit_q   <= '0;
        end else begin
          head_unit_q <= head_unit_q + 1'b1;
        end
      end

      if (head_accept) begin
        head_sent_q <= 1'b1;
      end else if (head_cpl) begin
        head_sent_q <= 1'b0;
      end

      if (head_cpl && head_record && (!head_found_q || head_oob.generation > head_gen_q)) begin
        head_found_q <= 1'b1;
        head_gen_q   <= head_oob.generation;
      end
    end
  end

  // An anchor holds at most 512 records, so the earlier life's last one is
  // below the largest head plus 512
  assign format_gen_o = head_found_q ? CkptGenW'(head_gen_q) + CkptGenW'(CkptRecordsPerAnchor) : '0;

  always_comb begin
    flash_cmd_o = '0;
    if (head_valid_q) begin
      flash_cmd_o.op  = FlashReadOob;
      flash_cmd_o.pua = {cfg_q.pb_count + PbnW'(head_anchor_q), head_unit_q};
    end else begin
      flash_cmd_o.op  = FlashErase;
      flash_cmd_o.pua = {erase_pbn_q, {PosW{1'b0}}};
      flash_cmd_o.id  = FlashCmdIdW'(erase_tag_q);
    end
  end

  assign flash_cmd_valid_o = erase_valid_q || head_valid_q;

  // ---------------------------------------------------------------------------
  // Block-table operations
  // ---------------------------------------------------------------------------
  // Anything but a clean erase leaves the PB bad. Every tag has its own
  // result flop, so completions are never held back.
  assign flash_cpl_ready_o = state_q inside {StRun, StHeads};

  always_comb begin
    op_in       = '0;
    op_in.op    = tag_failed_q[release_tag] ? BlkFormatBad : BlkFormat;
    op_in.pbn   = release_pbn_q;
    op_in.count = '0;
  end

  thb_skid #(
      .T(thb_blk_op_t)
  ) u_op_out (
      .clk_i      (clk_gated),
      .rst_ni,
      .in_valid_i (op_in_valid),
      .in_ready_o (op_in_ready),
      .in_i       (op_in),
      .out_valid_o(blk_op_valid_o),
      .out_ready_i(blk_op_ready_i),
      .out_o      (blk_op_o)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_err_q <= 1'b0;
    end else begin
      mem_err_q <= state_q == StFlushWait && cache_rsp_valid_i &&
          (cache_err_q || cache_rsp_i.status != CacheOk);
    end
  end

  always_comb begin
    events_o             = '0;
    events_o.format_done = done_q;
    events_o.mem_err     = mem_err_q;
  end

  // A refused format ends with format_done like any other, and says why here
  assign cfg_refused_o = done_q && refused_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(start_known, start_i)
  `THB_ASSERT_KNOWN(ready_known, {blk_op_ready_i, flash_cmd_ready_i, cache_req_ready_i})
  `THB_ASSERT_KNOWN(valid_known, {flash_cpl_valid_i, cache_rsp_valid_i})
  `THB_ASSERT_KNOWN(blk_idle_known, blk_idle_i)
  `THB_ASSERT_KNOWN(clk_en_known, clk_en)
  `THB_ASSERT(gated_state_holds, !clk_en |-> state_d == state_q && tag_busy_d == tag_busy_q)
  `THB_ASSERT_HANDSHAKE(cache_req_stable, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT_HANDSHAKE(flash_cmd_stable, flash_cmd_valid_o, flash_cmd_ready_i, flash_cmd_o)
  `THB_ASSERT_HANDSHAKE(blk_op_stable, blk_op_valid_o, blk_op_ready_i, blk_op_o)
  `THB_ASSERT_HANDSHAKE(flash_cpl_stable, flash_cpl_valid_i, flash_cpl_ready_o, flash_cpl_i)
  `THB_ASSERT(cpl_tag_busy, cpl_take |-> tag_busy_q[cpl_tag] && !tag_done_q[cpl_tag])
  `THB_ASSERT(flush_after_idle, state_q == StDrain && state_d == StFlush |-> blk_idle_i)
  `THB_ASSERT(ops_before_flush, state_q inside {StDrain, StFlush, StFlushWait} |-> !blk_op_valid_o)
  `THB_ASSERT(rsp_expected, cache_rsp_valid_i |-> writes_q != '0 || state_q == StFlushWait)
  `THB_ASSERT(writes_bounded, writes_q <= WritesW'(MaxWrites))
  `THB_ASSERT(idle_is_quiet,
              state_q == StIdle |-> !cache_valid_q && !erase_valid_q && !head_valid_q)
  `THB_ASSERT(heads_alone, head_valid_q |-> !erase_valid_q && state_q == StHeads)
  `THB_COVER(tags_exhausted, state_q == StRun && erases_left && !tag_found)
  `THB_ASSERT(ops_for_data_pbs, op_in_valid |-> release_pbn_q < data_pbs_q)
  `THB_COVER(erase_failed, cpl_take && flash_cpl_i.status != FlashOk)
  `THB_COVER(anchor_erase_failed, release_anchor && tag_failed_q[release_tag])
  `THB_COVER(head_past_unreadable, head_cpl && !head_next)
  `THB_COVER(head_record_found, head_cpl && head_record)
  `THB_COVER(result_held, cpl_take && cpl_tag != release_tag)
  `THB_COVER(flush_waits_for_table, state_q == StDrain && !blk_idle_i)
  `THB_COVER(partial_tail, line_load && line_tail)

endmodule
