// Run-length map decoder
//
// A scan whose lines are all in the line buffer, and whose map the lookup
// still needs, is picked round-robin over the contexts. The loader reads its
// one to three lines, one a cycle, and lines the map up at bit 0 of a 992-bit
// register. The map then goes to the first free lane of four, each of which
// decodes its own map, so that maps of different contexts are decoded side by
// side and no lane waits on the running position of another.
module thb_lookup_rl
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input thb_lookup_ctx_t [NumCtx-1:0] ctx_i,

    // Scan taken by the loader
    output logic              pick_o,
    output thb_lookup_rl_id_t pick_id_o,

    // Line buffer read port
    output logic                  buf_re_o,
    output logic [RlBufAddrW-1:0] buf_raddr_o,
    input  logic [     LineW-1:0] buf_rdata_i,

    output thb_lookup_scan_upd_t [RlLanes-1:0] upd_o,
    output logic                               busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned RlWords = RlMaxWords;

  // -------------------------------------------------------------------------
  // Scans ready to decode
  // -------------------------------------------------------------------------

  logic [NumCtx-1:0][NumScans-1:0] needed;
  logic [NumCtx-1:0][NumScans-1:0] ready;
  logic [NumCtx-1:0]               ctx_ready;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ready
    for (genvar s = 0; s < NumScans; s++) begin : g_scan
      assign needed[c][s] = scan_needed(ctx_i[c], ScanIdxW'(s));
      assign ready[c][s] = (ctx_i[c].state == CtxWait) && ctx_i[c].scan[s].active &&
          ctx_i[c].scan[s].rl && !ctx_i[c].scan[s].queued && !ctx_i[c].scan[s].done &&
          (ctx_i[c].scan[s].lines_seen == ctx_i[c].scan[s].num_lines) && needed[c][s];
    end
    assign ctx_ready[c] = (ready[c] != '0);
  end

  logic [    CtxW-1:0] grant_idx;
  logic [ScanIdxW-1:0] grant_scan;
  logic                read_free;

  thb_rr_arb #(
      .N(NumCtx)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (ctx_ready),
      // The index alone picks the context
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_idx_o(grant_idx),
      .advance_i  (pick_o)
  );

  always_comb begin
    grant_scan = '0;
    for (int s = NumScans - 1; s >= 0; s--) begin
      if (ready[grant_idx][s]) begin
        grant_scan = ScanIdxW'(s);
      end
    end
  end

  assign pick_o         = (ctx_ready != '0) && read_free;
  assign pick_id_o.ctx  = grant_idx;
  assign pick_id_o.scan = grant_scan;

  // -------------------------------------------------------------------------
  // Loader
  // -------------------------------------------------------------------------

  // Scan parameters, read from the context when it is picked
  /* verilator lint_off UNUSEDSIGNAL */
  thb_lookup_scan_t   scan;
  /* verilator lint_on UNUSEDSIGNAL */
  thb_lookup_rl_job_t job;

  assign scan            = ctx_i[grant_idx].scan[grant_scan];
  assign job.ctx         = grant_idx;
  assign job.scan        = grant_scan;
  assign job.width       = scan.width;
  assign job.len_words   = scan.len_words;
  assign job.word0       = scan.bit0[LineBitW-1:5];
  assign job.num_lines   = scan.num_lines;
  assign job.first_kept  = scan.first_kept;
  assign job.first_place = scan.first_place;
  assign job.first_idx   = scan.first_idx;
  assign job.invert      = scan.invert;
  assign job.lo          = scan.lo;
  assign job.hi          = scan.hi;

  // Reads of the picked scan, one line a cycle
  logic                                    read_active_q;
  thb_lookup_rl_job_t                      read_job_q;
  logic               [LineIdxW-1:0]       read_idx_q;
  logic                                    read_last;

  // The line read last cycle, and a whole map waiting for a lane
  logic                                    rd_valid_q;
  logic                                    rd_last_q;
  logic               [LineIdxW-1:0]       rd_idx_q;
  thb_lookup_rl_job_t                      rd_job_q;
  logic               [ RlWords-1:0][31:0] asm_map_q;
  logic                                    full_q;
  thb_lookup_rl_job_t                      full_job_q;

  logic               [ RlLanes-1:0]       lane_free;
  logic               [ RlLanes-1:0]       lane_start;
  logic                                    map_done;
  logic                                    hand_valid;
  logic                                    hand_taken;

  // A map is handed to a lane in the cycle its last line returns, or waits in
  // the assembly register while every lane is busy. A scan is picked only when
  // its first line cannot arrive while a map still waits there.
  assign read_last = read_active_q && (read_idx_q == read_job_q.num_lines - 1'b1);
  assign map_done = rd_valid_q && rd_last_q;
  assign hand_valid = map_done || full_q;
  assign hand_taken = hand_valid && (lane_free != '0);
  assign read_free = !read_active_q && !(hand_valid && !hand_taken);

  assign buf_re_o = read_active_q || pick_o;
  assign buf_raddr_o = read_active_q ? {read_job_q.ctx, read_job_q.scan, read_idx_q} :
      job.first_kept ? {job.ctx, job.first_place, job.first_idx} :
      {job.ctx, job.scan, LineIdxW'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_idx_q    <= '0;
      read_job_q    <= '0;
    end else if (read_active_q) begin
      read_idx_q <= read_idx_q + 1'b1;
      if (read_last) begin
        read_active_q <= 1'b0;
      end
    end else if (pick_o) begin
      read_job_q    <= job;
      read_active_q <= (job.num_lines != LineIdxW'(1));
      read_idx_q    <= LineIdxW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_last_q  <= 1'b0;
      rd_idx_q   <= '0;
      rd_job_q   <= '0;
      full_q     <= 1'b0;
      full_job_q <= '0;
    end else begin
      rd_valid_q <= buf_re_o;
      if (read_active_q) begin
        rd_last_q <= read_last;
        rd_idx_q  <= read_idx_q;
        rd_job_q  <= read_job_q;
      end else if (pick_o) begin
        rd_last_q <= (job.num_lines == LineIdxW'(1));
        rd_idx_q  <= '0;
        rd_job_q  <= job;
      end
      if (map_done && !hand_taken) begin
        full_q     <= 1'b1;
        full_job_q <= rd_job_q;
      end else if (full_q && hand_taken) begin
        full_q <= 1'b0;
      end
    end
  end

  // Line up the map at bit 0
  logic [LineWords-1:0][31:0] rotated;
  logic [LineWords-1:0][31:0] line_words;
  logic [  RlWords-1:0][31:0] asm_map;

  assign line_words = buf_rdata_i;

  always_comb begin
    for (int w = 0; w < LineWords; w++) begin
      logic [LineWordW-1:0] word;
      word       = LineWordW'(w) + rd_job_q.word0;
      rotated[w] = line_words[word];
    end
  end

  always_comb begin
    asm_map = asm_map_q;
    if (rd_valid_q) begin
      for (int w = 0; w < RlWords; w++) begin
        if (((w + int'(rd_job_q.word0)) >> LineWordW) == int'(rd_idx_q)) begin
          asm_map[w] = rotated[w[LineWordW-1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      asm_map_q <= asm_map;
    end
  end

  // -------------------------------------------------------------------------
  // Lanes
  // -------------------------------------------------------------------------

  thb_lookup_rl_job_t hand_job;

  assign hand_job = full_q ? full_job_q : rd_job_q;

  // First free lane takes the waiting map
  always_comb begin
    lane_start = '0;
    for (int l = RlLanes - 1; l >= 0; l--) begin
      if (lane_free[l]) begin
        lane_start = '0;
        lane_start[l] = hand_valid;
      end
    end
  end

  logic [RlLanes-1:0] lane_busy;

  for (genvar l = 0; l < RlLanes; l++) begin : g_lane
    thb_lookup_rl_lane u_lane (
        .clk_i,
        .rst_ni,
        .free_o (lane_free[l]),
        .start_i(lane_start[l]),
        .job_i  (hand_job),
        .map_i  (asm_map),
        .upd_o  (upd_o[l]),
        .busy_o (lane_busy[l])
    );
  end

  assign busy_o = (ctx_ready != '0) || read_active_q || rd_valid_q || full_q || (lane_busy != '0);

  // Assertions
  `THB_ASSERT(pick_is_run_length, pick_o |-> job.width != '0 && job.len_words != '0)
  `THB_ASSERT(pick_has_lines, pick_o |-> job.num_lines != '0)
  `THB_ASSERT(no_map_lost, rd_valid_q |-> !full_q)
  `THB_ASSERT(one_lane_per_map, $onehot0(lane_start))

endmodule
