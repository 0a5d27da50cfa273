// Directory CAS properties at the ports of the update engine
`include "thb_assert.svh"

module thb_update_cas_props
  import thb_pkg::*;
(
    // The properties read only some payload fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input thb_cfg_t cfg_i,

    input logic        upd_lu_valid_i,
    input logic        upd_lu_ready_o,
    input thb_upd_lu_t upd_lu_i,

    input logic excl_rel_valid_o,

    input logic           cache_req_valid_o,
    input logic           cache_req_ready_i,
    input thb_cache_req_t cache_req_o,
    input logic           cache_rsp_valid_i,
    input thb_cache_rsp_t cache_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Request ids of the directory read and the CAS
  localparam logic [CacheReqIdW-1:0] DirId = 8'h00;
  localparam logic [CacheReqIdW-1:0] CasId = 8'h02;

  // Group taken from the packer
  logic                        lu_fire;
  logic                        group_q;
  logic                        last_seen_q;
  thb_stream_e                 stream_q;
  logic        [DirEntryW-1:0] scrub_dir_q;
  // Byte bits of the entry's address are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    AddrW-1:0] dir_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [LineAddrW-1:0] dir_line_q;
  logic        [LineWordW-1:0] dir_word_q;

  assign lu_fire  = upd_lu_valid_i && upd_lu_ready_o;
  assign dir_addr = cfg_i.dir_base + AddrW'({upd_lu_i.lpn[LpnW-1:PosW], 2'b00});

  // Directory read, its answer and the CAS
  logic                 req_fire;
  logic                 dir_read;
  logic                 cas_sent;
  logic                 dir_answer;
  logic                 cas_answer;
  logic                 dir_pending_q;
  logic                 cas_pending_q;
  logic                 entry_valid_q;
  logic [DirEntryW-1:0] entry_q;
  logic                 cas_done_q;
  logic [DirEntryW-1:0] expected;

  assign req_fire   = cache_req_valid_o && cache_req_ready_i;
  assign dir_read   = req_fire && (cache_req_o.op == CacheRead) && (cache_req_o.id == DirId);
  assign cas_sent   = req_fire && (cache_req_o.op == CacheCas);
  assign dir_answer = cache_rsp_valid_i && (cache_rsp_i.id == DirId);
  assign cas_answer = cache_rsp_valid_i && (cache_rsp_i.id == CasId);

  // A scrub group with a recorded entry expects that entry, every other group
  // the one it read
  assign expected   = ((stream_q == StreamScrub) && (scrub_dir_q != '0)) ? scrub_dir_q : entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q       <= 1'b0;
      last_seen_q   <= 1'b0;
      stream_q      <= StreamHost;
      scrub_dir_q   <= '0;
      dir_line_q    <= '0;
      dir_word_q    <= '0;
      dir_pending_q <= 1'b0;
      cas_pending_q <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_q       <= '0;
      cas_done_q    <= 1'b0;
    end else begin
      if (lu_fire && !group_q) begin
        group_q       <= 1'b1;
        stream_q      <= upd_lu_i.stream;
        scrub_dir_q   <= upd_lu_i.scrub_dir;
        dir_line_q    <= dir_addr[AddrW-1:LineOffW];
        dir_word_q    <= dir_addr[LineOffW-1:2];
        entry_valid_q <= 1'b0;
        cas_done_q    <= 1'b0;
      end
      if (lu_fire) begin
        last_seen_q <= upd_lu_i.last;
      end
      if (excl_rel_valid_o) begin
        group_q     <= 1'b0;
        last_seen_q <= 1'b0;
      end

      if (dir_read) begin
        dir_pending_q <= 1'b1;
      end else if (dir_answer) begin
        dir_pending_q <= 1'b0;
      end
      if (dir_answer) begin
        entry_valid_q <= cache_rsp_i.status == CacheOk;
        entry_q       <= cache_rsp_i.data[32*dir_word_q+:DirEntryW];
      end

      if (cas_sent) begin
        cas_pending_q <= 1'b1;
        cas_done_q    <= 1'b1;
      end else if (cas_answer) begin
        cas_pending_q <= 1'b0;
      end
    end
  end

  // Properties
  logic next_group_after_release;
  logic dir_read_own_entry;
  logic cas_after_entry;
  logic cas_own_entry;
  logic cas_expects_read;
  logic cas_once;
  logic stale_scrub_no_cas;

  assign next_group_after_release = !(lu_fire && group_q && last_seen_q);
  assign dir_read_own_entry = !dir_read || (group_q && (cache_req_o.line == dir_line_q));
  assign cas_after_entry = !cas_sent || (group_q && entry_valid_q && !dir_pending_q);
  assign cas_own_entry = !cas_sent ||
      ((cache_req_o.line == dir_line_q) && (cache_req_o.cas_word == dir_word_q));
  assign cas_expects_read = !cas_sent || (cache_req_o.cas_expect == 32'(expected));
  assign cas_once = !(cas_sent && cas_done_q);
  assign stale_scrub_no_cas = !(cas_sent && (stream_q == StreamScrub) && (scrub_dir_q != '0) &&
                                (entry_q != scrub_dir_q));

  // The cache answers only requests it was sent
  logic env_dir_answer;
  logic env_cas_answer;

  assign env_dir_answer = !dir_answer || dir_pending_q;
  assign env_cas_answer = !cas_answer || cas_pending_q;

  // A group that reaches its CAS, with and without a recorded scrub entry
  logic cover_host_cas;
  logic cover_scrub_cas;

  assign cover_host_cas  = cas_sent && (stream_q == StreamHost);
  assign cover_scrub_cas = cas_sent && (stream_q == StreamScrub) && (scrub_dir_q != '0);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      env_dir_answer_m : assume (env_dir_answer);
      env_cas_answer_m : assume (env_cas_answer);

      next_group_after_release_a : assert (next_group_after_release);
      dir_read_own_entry_a : assert (dir_read_own_entry);
      cas_after_entry_a : assert (cas_after_entry);
      cas_own_entry_a : assert (cas_own_entry);
      cas_expects_read_a : assert (cas_expects_read);
      cas_once_a : assert (cas_once);
      stale_scrub_no_cas_a : assert (stale_scrub_no_cas);

      cover_host_cas_c : cover (cover_host_cas);
      cover_scrub_cas_c : cover (cover_scrub_cas);
    end
  end
`else
  `THB_ASSUME(env_dir_answer_m, env_dir_answer)
  `THB_ASSUME(env_cas_answer_m, env_cas_answer)

  `THB_ASSERT(next_group_after_release_a, next_group_after_release)
  `THB_ASSERT(dir_read_own_entry_a, dir_read_own_entry)
  `THB_ASSERT(cas_after_entry_a, cas_after_entry)
  `THB_ASSERT(cas_own_entry_a, cas_own_entry)
  `THB_ASSERT(cas_expects_read_a, cas_expects_read)
  `THB_ASSERT(cas_once_a, cas_once)
  `THB_ASSERT(stale_scrub_no_cas_a, stale_scrub_no_cas)

  `THB_COVER(cover_host_cas_c, cover_host_cas)
  `THB_COVER(cover_scrub_cas_c, cover_scrub_cas)
`endif

endmodule
