// Block-table counts and commits of a finished group
//
// One LU per cycle is read back with its walk outcome. Invalidations and
// commit counts are merged while consecutive LUs share a PB, and each host LU
// gets its commit with the group's status. Both outputs leave through
// two-entry queues, so a step needs only room in them, known from flops.
module thb_update_finish
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic clk_free_i,
    input logic clk_en_i,
    input logic rst_ni,

    input logic                           start_i,
    input logic            [LuCountW-1:0] lu_count_i,
    input logic                           host_i,
    input logic                           ok_i,
    input thb_upd_result_e                result_i,

    output logic                          group_re_o,
    output logic             [LuIdxW-1:0] group_raddr_o,
    // Tag and new location only
    /* verilator lint_off UNUSEDSIGNAL */
    input  thb_upd_entry_t                group_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          outcome_re_o,
    output logic             [LuIdxW-1:0] outcome_raddr_o,
    input  thb_upd_outcome_t              outcome_rdata_i,

    output logic        blk_op_valid_o,
    input  logic        blk_op_ready_i,
    output thb_blk_op_t blk_op_o,
    output logic        commit_valid_o,
    input  logic        commit_ready_i,
    output thb_commit_t commit_o,

    output logic write_done_o,
    output logic done_o,
    output logic busy_o
);

  `include "thb_assert.svh"

  typedef struct packed {
    logic                  valid;
    logic [PbnW-1:0]       pbn;
    logic [PbLuCountW-1:0] count;
  } acc_t;

  typedef enum logic [1:0] {
    FinIdle  = 2'd0,
    FinLus   = 2'd1,
    FinDrain = 2'd2,
    FinDone  = 2'd3
  } finish_state_e;

  finish_state_e state_q;
  logic [LuCountW-1:0] lu_q;
  acc_t inv_q;
  acc_t com_q;
  logic write_done_q;

  // -------------------------------------------------------------------------
  // One LU
  // -------------------------------------------------------------------------

  logic [PbnW-1:0] new_pbn;
  logic inv_needed;
  logic [PbnW-1:0] inv_pbn;
  logic inv_flush;
  logic com_flush;
  logic blk_free;
  logic blk_full;
  logic blk_empty;
  logic blk_push;
  thb_blk_op_t blk_next;
  logic commit_free;
  logic commit_full;
  logic commit_empty;
  logic commit_push;
  thb_commit_t commit_next;
  logic commit_pop;
  logic step;
  logic flush_inv_only;
  thb_rsp_status_e status;

  assign new_pbn = group_rdata_i.pua[PuaW-1:PosW];

  always_comb begin
    if (ok_i && outcome_rdata_i.applied) begin
      inv_needed = outcome_rdata_i.old_valid;
      inv_pbn    = outcome_rdata_i.old_pbn;
    end else begin
      inv_needed = 1'b1;
      inv_pbn    = new_pbn;
    end
    unique case (result_i)
      GroupErrMem: status = RspErrMem;
      GroupErrDesc: status = RspErrDesc;
      GroupErrHeap: status = RspErrHeap;
      default: status = RspOk;
    endcase
  end

  assign blk_free = !blk_full;
  assign commit_free = !host_i || !commit_full;
  assign inv_flush = inv_needed && inv_q.valid && (inv_q.pbn != inv_pbn);
  assign com_flush = com_q.valid && (com_q.pbn != new_pbn);

  // Two flushes take two cycles: the invalidation goes first
  assign flush_inv_only = (state_q == FinLus) && inv_flush && com_flush && blk_free;
  assign step = (state_q == FinLus) && commit_free && !(inv_flush && com_flush) &&
      (!(inv_flush || com_flush) || blk_free);

  assign group_re_o = start_i || step;
  assign group_raddr_o = start_i ? '0 : LuIdxW'(lu_q + 1'b1);
  assign outcome_re_o = group_re_o;
  assign outcome_raddr_o = group_raddr_o;

  // Drain: invalidations, then commit counts
  logic drain_inv;
  logic drain_com;
  assign drain_inv = (state_q == FinDrain) && inv_q.valid && blk_free;
  assign drain_com = (state_q == FinDrain) && !inv_q.valid && com_q.valid && blk_free;

  // Outgoing operations
  always_comb begin
    blk_push = 1'b0;
    blk_next = '0;
    commit_push = step && host_i;
    commit_next = '{
        tag: group_rdata_i.tag,
        status: status,
        slot: group_rdata_i.slot,
        pua: group_rdata_i.pua
    };
    if (status != RspOk) begin
      commit_next.slot = '0;
      commit_next.pua  = '0;
    end

    if (flush_inv_only || drain_inv || (step && inv_needed && inv_flush)) begin
      blk_push = 1'b1;
      blk_next = '{serial: '0, op: BlkInvalidate, pbn: inv_q.pbn, count: inv_q.count};
    end
    if ((step && com_flush) || drain_com) begin
      blk_push = 1'b1;
      blk_next = '{serial: '0, op: BlkCommitted, pbn: com_q.pbn, count: com_q.count};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FinIdle;
      lu_q    <= '0;
      inv_q   <= '0;
      com_q   <= '0;
    end else begin
      if (flush_inv_only) begin
        inv_q.valid <= 1'b0;
      end

      if (step) begin
        // Invalidation
        if (inv_needed) begin
          if (inv_q.valid && !inv_flush) begin
            inv_q.count <= inv_q.count + 1'b1;
          end else begin
            inv_q <= '{valid: 1'b1, pbn: inv_pbn, count: PbLuCountW'(1)};
          end
        end

        // Commit count on the new PB
        if (com_q.valid && !com_flush) begin
          com_q.count <= com_q.count + 1'b1;
        end else begin
          com_q <= '{valid: 1'b1, pbn: new_pbn, count: PbLuCountW'(1)};
        end

        lu_q <= lu_q + 1'b1;
        if (lu_q + 1'b1 == lu_count_i) begin
          state_q <= FinDrain;
        end
      end

      if (drain_inv) begin
        inv_q.valid <= 1'b0;
      end
      if (drain_com) begin
        com_q.valid <= 1'b0;
      end
      if ((state_q == FinDrain) && !inv_q.valid && !com_q.valid && blk_empty && commit_empty) begin
        state_q <= FinDone;
      end

      if (start_i) begin
        state_q <= FinLus;
        lu_q    <= '0;
        inv_q   <= '0;
        com_q   <= '0;
      end
      if (state_q == FinDone) begin
        state_q <= FinIdle;
      end
    end
  end

  thb_update_queue #(
      .Width($bits(thb_blk_op_t))
  ) u_blk_queue (
      .clk_i,
      .clk_free_i,
      .clk_en_i,
      .rst_ni,
      .push_i (blk_push),
      .data_i (blk_next),
      .full_o (blk_full),
      .valid_o(blk_op_valid_o),
      .ready_i(blk_op_ready_i),
      .data_o (blk_op_o)
  );

  thb_update_queue #(
      .Width($bits(thb_commit_t))
  ) u_commit_queue (
      .clk_i,
      .clk_free_i,
      .clk_en_i,
      .rst_ni,
      .push_i (commit_push),
      .data_i (commit_next),
      .full_o (commit_full),
      .valid_o(commit_valid_o),
      .ready_i(commit_ready_i),
      .data_o (commit_o)
  );

  assign blk_empty = !blk_op_valid_o;
  assign commit_empty = !commit_valid_o;
  assign commit_pop = commit_valid_o && commit_ready_i;

  // The write-done event follows the commit's transfer, which can come while
  // the engine's clock is off
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_done_q <= 1'b0;
    end else begin
      write_done_q <= commit_pop && (commit_o.status == RspOk);
    end
  end

  assign write_done_o = write_done_q;
  assign done_o = (state_q == FinDone);

  // Busy when a step or a drain can go; a full queue holds with the clock off
  assign busy_o = start_i || step || flush_inv_only || drain_inv || drain_com ||
      (state_q == FinDone) ||
      ((state_q == FinDrain) && !inv_q.valid && !com_q.valid && blk_empty && commit_empty);

  `THB_ASSERT(push_in_busy, blk_push || commit_push |-> busy_o)
  `THB_ASSERT(one_blk_source, !(step && inv_needed && inv_flush && com_flush))

endmodule
