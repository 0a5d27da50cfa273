// Run-length map decoder
//
// A scan whose lines have all arrived is queued here. The loader reads its one
// to three lines from the line buffer and lines the map up at bit 0 of a
// 992-bit register, while the decoder works on the previous map. The decoder
// issues 16 entries a cycle to four lanes, places each entry by a running sum
// of lengths, and adds up the ones that fall in [lo, hi]. It stops issuing once
// the running position has passed hi, and writes the scan result back when the
// job's last group leaves the pipeline.
module thb_lookup_rl
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         job_valid_i,
    output logic                         job_ready_o,
    input  thb_lookup_ctx_t [NumCtx-1:0] ctx_i,

    input thb_lookup_rl_id_t job_i,

    // Line buffer read port
    output logic                  buf_re_o,
    output logic [RlBufAddrW-1:0] buf_raddr_o,
    input  logic [     LineW-1:0] buf_rdata_i,

    output thb_lookup_scan_upd_t upd_o,
    output logic                 busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned RlWords = RlMaxWords;
  localparam int unsigned WindowW = RlGroup * RlMaxEntryW;
  localparam int unsigned BaseW = 12;
  localparam logic [BaseW-1:0] BaseCap = BaseW'(2 * LusPerLb);

  typedef enum logic [1:0] {
    LoadIdle  = 2'd0,
    LoadRead  = 2'd1,
    LoadDrain = 2'd2,
    LoadFull  = 2'd3
  } load_state_e;

  typedef struct packed {
    logic                valid;
    logic                first;
    logic                last;
    logic [RlSeqW-1:0]   seq;
    logic [CtxW-1:0]     ctx;
    logic [ScanIdxW-1:0] scan;
    logic                invert;
    logic [PosW-1:0]     lo;
    logic [PosW-1:0]     hi;
  } group_ctl_t;

  // -------------------------------------------------------------------------
  // Loader
  // -------------------------------------------------------------------------

  // Scan parameters, read from the context when the job is taken
  /* verilator lint_off UNUSEDSIGNAL */
  thb_lookup_scan_t   scan;
  /* verilator lint_on UNUSEDSIGNAL */
  thb_lookup_rl_job_t job;

  assign scan          = ctx_i[job_i.ctx].scan[job_i.scan];
  assign job.ctx       = job_i.ctx;
  assign job.scan      = job_i.scan;
  assign job.width     = scan.width;
  assign job.len_words = scan.len_words;
  assign job.word0     = scan.bit0[LineBitW-1:5];
  assign job.num_lines = scan.num_lines;
  assign job.invert    = scan.invert;
  assign job.lo        = scan.lo;
  assign job.hi        = scan.hi;

  load_state_e                             load_state_q;
  load_state_e                             load_state_d;
  thb_lookup_rl_job_t                      load_job_q;
  logic               [LineIdxW-1:0]       load_idx_q;
  logic               [LineIdxW-1:0]       load_idx_d;
  logic                                    read_valid_q;
  logic               [LineIdxW-1:0]       read_idx_q;
  logic               [ RlWords-1:0][31:0] load_map_q;

  logic                                    core_take;
  logic                                    job_pop;

  assign job_pop     = job_valid_i && ((load_state_q == LoadIdle) || core_take);
  assign job_ready_o = job_pop;

  always_comb begin
    load_state_d = load_state_q;
    load_idx_d   = load_idx_q;
    buf_re_o     = 1'b0;
    buf_raddr_o  = {load_job_q.ctx, load_job_q.scan, load_idx_q};

    if (job_pop) begin
      buf_re_o     = 1'b1;
      buf_raddr_o  = {job.ctx, job.scan, LineIdxW'(0)};
      load_idx_d   = LineIdxW'(1);
      load_state_d = (job.num_lines == LineIdxW'(1)) ? LoadDrain : LoadRead;
    end else begin
      case (load_state_q)
        LoadRead: begin
          buf_re_o   = 1'b1;
          load_idx_d = load_idx_q + 1'b1;
          if (load_idx_q == load_job_q.num_lines - 1'b1) begin
            load_state_d = LoadDrain;
          end
        end
        LoadDrain, LoadFull: begin
          load_state_d = core_take ? LoadIdle : LoadFull;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state_q <= LoadIdle;
      load_idx_q   <= '0;
      read_valid_q <= 1'b0;
      read_idx_q   <= '0;
      load_job_q   <= '0;
    end else begin
      load_state_q <= load_state_d;
      load_idx_q   <= load_idx_d;
      read_valid_q <= buf_re_o;
      if (buf_re_o) begin
        read_idx_q <= job_pop ? '0 : load_idx_q;
      end
      if (job_pop) begin
        load_job_q <= job;
      end
    end
  end

  // Line up the map at bit 0
  logic [LineWords-1:0][31:0] rotated;
  logic [LineWords-1:0][31:0] line_words;

  assign line_words = buf_rdata_i;

  always_comb begin
    for (int w = 0; w < LineWords; w++) begin
      logic [LineWordW-1:0] word;
      word       = LineWordW'(w) + load_job_q.word0;
      rotated[w] = line_words[word];
    end
  end

  logic [RlWords-1:0][31:0] load_map;

  always_comb begin
    load_map = load_map_q;
    if (read_valid_q) begin
      for (int w = 0; w < RlWords; w++) begin
        if (((w + int'(load_job_q.word0)) >> LineWordW) == int'(read_idx_q)) begin
          load_map[w] = rotated[w[LineWordW-1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      load_map_q <= load_map;
    end
  end

  // -------------------------------------------------------------------------
  // Group issue
  // -------------------------------------------------------------------------

  logic                                                core_active_q;
  logic               [   RlMapW-1:0]                  core_map_q;
  logic               [MapWidthW-1:0]                  core_width_q;
  logic               [   RlRemW-1:0]                  core_rem_q;
  logic                                                core_first_q;
  logic               [   RlSeqW-1:0]                  core_seq_q;
  // The decoder keeps the whole job, though only the range fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  thb_lookup_rl_job_t                                  core_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                stop_q;
  logic               [   RlSeqW-1:0]                  stop_seq_q;

  logic               [   RlRemW-1:0]                  entry_bits;
  logic               [   RlRemW-1:0]                  group_bits;
  logic                                                group_last;
  logic                                                stop_hit;
  logic                                                issue;

  logic               [  RlGroup-1:0]                  entry_valid;
  logic               [  RlGroup-1:0]                  entry_value;
  logic               [  RlGroup-1:0][RlLenFieldW-1:0] entry_len;
  logic               [  WindowW-1:0]                  window;

  assign entry_bits = RlRemW'(core_width_q) + RlRemW'(2);
  assign group_bits = entry_bits << 4;
  assign stop_hit = stop_q && (stop_seq_q == core_seq_q);
  assign group_last = stop_hit || (core_rem_q < group_bits + entry_bits);
  assign issue = core_active_q;
  assign core_take  = ((load_state_q == LoadDrain) || (load_state_q == LoadFull)) &&
      (!core_active_q || group_last);
  assign window = core_map_q[WindowW-1:0];

  // Entry j starts at bit j * (width + 2) of the window
  always_comb begin
    for (int e = 0; e < RlGroup; e++) begin
      logic [RlMaxEntryW-1:0] raw;
      case (core_width_q)
        3'd1: raw = RlMaxEntryW'(window[e*3+:3]);
        3'd2: raw = RlMaxEntryW'(window[e*4+:4]);
        3'd3: raw = RlMaxEntryW'(window[e*5+:5]);
        3'd4: raw = RlMaxEntryW'(window[e*6+:6]);
        3'd5: raw = RlMaxEntryW'(window[e*7+:7]);
        3'd6: raw = RlMaxEntryW'(window[e*8+:8]);
        default: raw = window[e*9+:9];
      endcase
      entry_value[e] = raw[0];
      entry_len[e]   = raw[RlMaxEntryW-1:1];
      entry_valid[e] = !stop_hit && (RlRemW'(e + 1) * entry_bits <= core_rem_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_active_q <= 1'b0;
      core_first_q  <= 1'b0;
      core_seq_q    <= '0;
      core_width_q  <= MapWidthW'(1);
      core_rem_q    <= '0;
      core_job_q    <= '0;
    end else if (core_take) begin
      core_active_q <= 1'b1;
      core_first_q  <= 1'b1;
      core_seq_q    <= core_seq_q + 1'b1;
      core_width_q  <= load_job_q.width;
      core_rem_q    <= {load_job_q.len_words, 5'd0};
      core_job_q    <= load_job_q;
    end else if (issue) begin
      core_first_q <= 1'b0;
      core_rem_q   <= (core_rem_q > group_bits) ? core_rem_q - group_bits : '0;
      if (group_last) begin
        core_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_take) begin
      core_map_q <= load_map;
    end else if (issue) begin
      core_map_q <= core_map_q >> group_bits;
    end
  end

  // -------------------------------------------------------------------------
  // Group pipeline
  // -------------------------------------------------------------------------

  group_ctl_t [7:1] ctl_q;
  group_ctl_t       ctl_issue;

  always_comb begin
    ctl_issue        = '0;
    ctl_issue.valid  = issue;
    ctl_issue.first  = core_first_q;
    ctl_issue.last   = group_last;
    ctl_issue.seq    = core_seq_q;
    ctl_issue.ctx    = core_job_q.ctx;
    ctl_issue.scan   = core_job_q.scan;
    ctl_issue.invert = core_job_q.invert;
    ctl_issue.lo     = core_job_q.lo;
    ctl_issue.hi     = core_job_q.hi;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q[1] <= ctl_issue;
      for (int s = 2; s <= 7; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  logic [RlGroup-1:0]                  g1_valid_q;
  logic [RlGroup-1:0]                  g1_value_q;
  logic [RlGroup-1:0][RlLenFieldW-1:0] g1_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= '0;
    end else begin
      g1_valid_q <= issue ? entry_valid : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    g1_value_q <= entry_value;
    g1_len_q   <= entry_len;
  end

  // Lanes
  logic [RlLanes-1:0][RlPosW-1:0] lane_total;
  logic [RlLanes-1:0][RlPosW-1:0] lane_base_q;
  logic [RlLanes-1:0][CountW-1:0] lane_count;
  logic [RlLanes-1:0]             lane_found;
  logic [RlLanes-1:0][  PosW-1:0] lane_last;
  logic [RlLanes-1:0]             lane_cover;
  logic [RlLanes-1:0]             lane_pass;

  for (genvar l = 0; l < RlLanes; l++) begin : g_lane
    thb_lookup_rl_lane u_lane (
        .clk_i,
        .rst_ni,
        .entry_valid_i(g1_valid_q[RlLaneEntries*l+:RlLaneEntries]),
        .entry_value_i(g1_value_q[RlLaneEntries*l+:RlLaneEntries]),
        .entry_len_i  (g1_len_q[RlLaneEntries*l+:RlLaneEntries]),
        .total_o      (lane_total[l]),
        .lane_base_i  (lane_base_q[l]),
        .invert_i     (ctl_q[5].invert),
        .lo_i         (ctl_q[5].lo),
        .hi_i         (ctl_q[5].hi),
        .count_o      (lane_count[l]),
        .found_o      (lane_found[l]),
        .last_o       (lane_last[l]),
        .cover_o      (lane_cover[l]),
        .pass_o       (lane_pass[l])
    );
  end

  // Lane offsets inside the group
  logic [RlLanes-1:0][RlPosW-1:0] lane_offset;
  logic [ RlPosW-1:0]             group_total;
  logic [RlLanes-1:0][RlPosW-1:0] g3_offset_q;
  logic [ RlPosW-1:0]             g3_total_q;

  always_comb begin
    lane_offset[0] = '0;
    lane_offset[1] = lane_total[0];
    lane_offset[2] = lane_total[0] + lane_total[1];
    lane_offset[3] = lane_offset[2] + lane_total[2];
    group_total    = lane_offset[2] + (lane_total[2] + lane_total[3]);
  end

  always_ff @(posedge clk_i) begin
    g3_offset_q <= lane_offset;
    g3_total_q  <= group_total;
  end

  // Running position, capped well above the map end
  logic [ BaseW-1:0] base_q;
  logic [ BaseW-1:0] group_base;
  logic [RlPosW-1:0] next_base;

  assign group_base = ctl_q[3].first ? '0 : base_q;
  assign next_base  = RlPosW'(group_base) + g3_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q     <= '0;
      stop_q     <= 1'b0;
      stop_seq_q <= '0;
    end else begin
      if (ctl_q[3].valid) begin
        base_q <= (next_base > RlPosW'(BaseCap)) ? BaseCap : BaseW'(next_base);
      end
      stop_q     <= ctl_q[3].valid && (next_base > RlPosW'(ctl_q[3].hi));
      stop_seq_q <= ctl_q[3].seq;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < RlLanes; l++) begin
      lane_base_q[l] <= RlPosW'(group_base) + g3_offset_q[l];
    end
  end

  // Group result and job totals
  logic [CountW-1:0] group_count;
  logic              group_found;
  logic [  PosW-1:0] group_last_pos;
  logic [CountW-1:0] acc_count_q;
  logic              acc_found_q;
  logic [  PosW-1:0] acc_last_q;
  logic              acc_cover_q;
  logic              acc_pass_q;
  logic [CountW-1:0] new_count;
  logic              new_found;
  logic [  PosW-1:0] new_last;
  logic              new_cover;
  logic              new_pass;

  always_comb begin
    group_count    = '0;
    group_found    = 1'b0;
    group_last_pos = '0;
    for (int l = 0; l < RlLanes; l++) begin
      group_count = group_count + lane_count[l];
      if (lane_found[l]) begin
        group_found    = 1'b1;
        group_last_pos = lane_last[l];
      end
    end

    if (ctl_q[7].first) begin
      new_count = group_count;
      new_found = group_found;
      new_last  = group_last_pos;
      new_cover = |lane_cover;
      new_pass  = |lane_pass;
    end else begin
      new_count = acc_count_q + group_count;
      new_found = acc_found_q || group_found;
      new_last  = group_found ? group_last_pos : acc_last_q;
      new_cover = acc_cover_q || (|lane_cover);
      new_pass  = acc_pass_q || (|lane_pass);
    end
  end

  thb_lookup_scan_upd_t upd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_count_q <= '0;
      acc_found_q <= 1'b0;
      acc_last_q  <= '0;
      acc_cover_q <= 1'b0;
      acc_pass_q  <= 1'b0;
      upd_q       <= '0;
    end else begin
      if (ctl_q[7].valid) begin
        acc_count_q <= new_count;
        acc_found_q <= new_found;
        acc_last_q  <= new_last;
        acc_cover_q <= new_cover;
        acc_pass_q  <= new_pass;
      end
      upd_q.valid <= ctl_q[7].valid && ctl_q[7].last;
      if (ctl_q[7].valid && ctl_q[7].last) begin
        upd_q.ctx   <= ctl_q[7].ctx;
        upd_q.scan  <= ctl_q[7].scan;
        upd_q.count <= new_count;
        upd_q.found <= new_found;
        upd_q.last  <= new_last;
        upd_q.err   <= !new_cover || new_pass;
      end
    end
  end

  assign upd_o = upd_q;

  logic [7:1] ctl_valid;

  for (genvar s = 1; s <= 7; s++) begin : g_ctl_valid
    assign ctl_valid[s] = ctl_q[s].valid;
  end

  assign busy_o = (load_state_q != LoadIdle) || read_valid_q || core_active_q || upd_q.valid ||
      (ctl_valid != '0);

  // Assertions
  `THB_ASSERT(job_scan_in_range, job_valid_i |-> 32'(job_i.scan) < NumScans)
  `THB_ASSERT(job_has_lines, job_valid_i |-> job.num_lines != '0)
  `THB_ASSERT(job_is_run_length, job_valid_i |-> job.width != '0 && job.len_words != '0)
  `THB_ASSERT(job_scan_ready, job_valid_i |-> scan.active && scan.rl && !scan.done)
  `THB_ASSERT(load_waits_for_data, load_state_q == LoadDrain |-> read_valid_q)
  `THB_ASSERT(one_last_per_job,
              ctl_q[7].valid && ctl_q[7].last |=> !ctl_q[7].valid || ctl_q[7].first)

endmodule
