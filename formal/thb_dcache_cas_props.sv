// CAS properties at the ports of the cache's data stages
`include "thb_assert.svh"

module thb_dcache_cas_props
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    // The properties read only some fields of the operation and the stages
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    // Start following the next CAS (always high in simulation)
    input logic track_i,

    input logic         issue_i,
    input thb_dc_exec_t issue_op_i,

    input logic        s3_valid_o,
    input thb_dc_loc_t s3_loc_o,
    input logic        s4_valid_o,
    input thb_dc_loc_t s4_loc_o,

    input logic        inval_o,
    input thb_dc_set_t inval_set_o,
    input thb_dc_way_t inval_way_o,

    input logic barrier_rsp_i,

    input logic           [NumCacheClients-1:0] rsp_valid_o,
    input thb_cache_rsp_t                       rsp_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Depth = 4;

  // Operations from issue to response, as the checker sees them: stage 1 is
  // S3 and stage 4 the cycle of the response
  typedef struct packed {
    logic                 valid;
    logic                 respond;
    logic [ClientW-1:0]   client;
    logic                 cas;
    logic [LineWordW-1:0] cas_word;
    logic [31:0]          cas_expect;
    logic [31:0]          cas_new;
    logic                 followed;    // the CAS being followed
    logic                 check;       // the read that checks it
  } stage_t;

  stage_t stage_q[1:Depth];
  stage_t issued;
  stage_t answer;

  function automatic logic same_line(thb_dc_set_t set_a, thb_dc_way_t way_a, thb_dc_set_t set_b,
                                     thb_dc_way_t way_b);
    return (set_a == set_b) && (way_a == way_b);
  endfunction

  // Followed line
  logic                        follow_q;
  thb_dc_set_t                 follow_set_q;
  thb_dc_way_t                 follow_way_q;
  logic                        check_sent_q;
  logic                        expect_valid_q;
  logic        [LineWordW-1:0] follow_word_q;
  logic        [         31:0] expect_word_q;

  logic                        issue_on_line;
  logic                        issue_is_cas;
  logic                        issue_reads_line;
  logic                        start_follow;
  logic                        send_check;
  logic                        lose_line;
  logic                        answer_rsp;
  logic                        rsp_ok;
  logic        [         31:0] rsp_word;
  logic                        marks_in_flight;
  logic                        cas_ok_seen_q;
  logic                        barrier_rsp_q;

  assign issue_on_line = follow_q && same_line(
      issue_op_i.set, issue_op_i.way, follow_set_q, follow_way_q
  );
  assign issue_is_cas = (issue_op_i.op == CacheCas) && (issue_op_i.write == WriteMerge) &&
      issue_op_i.bank_read && issue_op_i.in_place && issue_op_i.respond;
  assign issue_reads_line = (issue_op_i.op inside {CacheRead, CacheCas}) &&
      (issue_op_i.write == WriteMerge) && issue_op_i.bank_read && issue_op_i.in_place &&
      issue_op_i.respond && !issue_op_i.wb_push;
  // A new follow waits until the marks of the last one have left the stages
  always_comb begin
    marks_in_flight = 1'b0;
    for (int stage = 1; stage <= Depth; stage++) begin
      marks_in_flight = marks_in_flight || stage_q[stage].followed || stage_q[stage].check;
    end
  end

  // A CAS on another line takes over while the followed one waits for its
  // check, and the next read or CAS of the followed line is the check
  assign start_follow = issue_i && track_i && issue_is_cas && !marks_in_flight &&
      (!follow_q || (!check_sent_q && !issue_on_line));
  assign send_check = issue_i && issue_on_line && !check_sent_q && issue_reads_line;

  // Any other operation on the line before the check ends the follow
  assign lose_line = (issue_i && issue_on_line && !check_sent_q && !issue_reads_line) ||
      (follow_q && inval_o && same_line(
      inval_set_o, inval_way_o, follow_set_q, follow_way_q
  ));

  always_comb begin
    issued            = '0;
    issued.valid      = issue_i;
    issued.respond    = issue_op_i.respond;
    issued.client     = issue_op_i.client;
    issued.cas        = issue_op_i.op == CacheCas;
    issued.cas_word   = issue_op_i.cas_word;
    issued.cas_expect = issue_op_i.cas_expect;
    issued.cas_new    = issue_op_i.cas_new;
    issued.followed   = start_follow;
    issued.check      = send_check;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= Depth; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[1] <= issued;
      for (int stage = 2; stage <= Depth; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign answer = stage_q[Depth];
  assign answer_rsp = answer.valid && answer.respond;
  assign rsp_ok = rsp_o.status == CacheOk;
  assign rsp_word = rsp_o.data[32*answer.cas_word+:32];


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q       <= 1'b0;
      follow_set_q   <= '0;
      follow_way_q   <= '0;
      check_sent_q   <= 1'b0;
      expect_valid_q <= 1'b0;
    end else begin
      if (send_check) begin
        check_sent_q <= 1'b1;
      end
      if (answer_rsp && answer.followed && follow_q) begin
        expect_valid_q <= rsp_ok;
      end
      if (lose_line || (answer_rsp && answer.followed && !rsp_ok) || (answer_rsp && answer.check)) begin
        follow_q       <= 1'b0;
        expect_valid_q <= 1'b0;
      end
      if (start_follow) begin
        follow_q       <= 1'b1;
        follow_set_q   <= issue_op_i.set;
        follow_way_q   <= issue_op_i.way;
        follow_word_q  <= issue_op_i.cas_word;
        check_sent_q   <= 1'b0;
        expect_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_rsp && answer.followed) begin
      expect_word_q <= rsp_o.cas_ok ? answer.cas_new : rsp_word;
      cas_ok_seen_q <= rsp_o.cas_ok;
    end
  end

  // Properties
  logic response_on_time;
  logic cas_ok_when_equal;
  logic cas_writes_only_when_equal;

  // A barrier response takes the port a cycle after barrier_rsp_i
  assign response_on_time = barrier_rsp_q ||
      (rsp_valid_o == (answer_rsp ? NumCacheClients'(1) << answer.client : '0));
  assign cas_ok_when_equal = !(answer_rsp && answer.cas) ||
      (rsp_o.cas_ok == (rsp_ok && (rsp_word == answer.cas_expect)));
  assign cas_writes_only_when_equal = !(answer_rsp && answer.check && follow_q && expect_valid_q &&
                                        rsp_ok) || (rsp_o.data[32*follow_word_q+:32] == expect_word_q);

  // Rules of S2 that the data stages rely on
  logic env_change_apart;
  logic env_bank_free;
  logic env_barrier_alone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_rsp_q <= 1'b0;
    end else begin
      barrier_rsp_q <= barrier_rsp_i;
    end
  end

  assign env_change_apart = !(issue_i && issue_op_i.bank_read && s3_valid_o && s3_loc_o.modifies &&
                              same_line(
      s3_loc_o.set, s3_loc_o.way, issue_op_i.set, issue_op_i.way
  ));
  assign env_bank_free = !(issue_i && issue_op_i.bank_read && s4_valid_o && s4_loc_o.modifies &&
                           (dc_bank(
      s4_loc_o.set, s4_loc_o.way
  ) == dc_bank(
      issue_op_i.set, issue_op_i.way
  )));
  assign env_barrier_alone = !(barrier_rsp_i && stage_q[Depth-1].valid && stage_q[Depth-1].respond);

  // A CAS followed by a read of its line, with its word unchanged and changed
  logic cover_kept;
  logic cover_swapped;

  assign cover_kept = answer_rsp && answer.check && expect_valid_q && rsp_ok && follow_q &&
      (rsp_o.data[32*follow_word_q+:32] == expect_word_q) && !cas_ok_seen_q;
  assign cover_swapped = answer_rsp && answer.check && expect_valid_q && rsp_ok && follow_q &&
      (rsp_o.data[32*follow_word_q+:32] == expect_word_q) && cas_ok_seen_q;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      env_change_apart_m : assume (env_change_apart);
      env_bank_free_m : assume (env_bank_free);
      env_barrier_alone_m : assume (env_barrier_alone);

      response_on_time_a : assert (response_on_time);
      cas_ok_when_equal_a : assert (cas_ok_when_equal);
      cas_writes_only_when_equal_a : assert (cas_writes_only_when_equal);

      cover_kept_c : cover (cover_kept);
      cover_swapped_c : cover (cover_swapped);
    end
  end
`else
  `THB_ASSUME(env_change_apart_m, env_change_apart)
  `THB_ASSUME(env_bank_free_m, env_bank_free)
  `THB_ASSUME(env_barrier_alone_m, env_barrier_alone)

  `THB_ASSERT(response_on_time_a, response_on_time)
  `THB_ASSERT(cas_ok_when_equal_a, cas_ok_when_equal)
  `THB_ASSERT(cas_writes_only_when_equal_a, cas_writes_only_when_equal)

  `THB_COVER(cover_kept_c, cover_kept)
  `THB_COVER(cover_swapped_c, cover_swapped)
`endif

endmodule
