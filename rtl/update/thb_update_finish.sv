// Block-table counts and commits of a finished group
//
// One LU per cycle is read back with its walk outcome. Invalidations and
// commit counts are merged while consecutive LUs share a PB, and each host LU
// gets its commit with the group's status.
module thb_update_finish
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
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
  logic blk_valid_q;
  thb_blk_op_t blk_q;
  logic commit_valid_q;
  thb_commit_t commit_q;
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
  logic commit_free;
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

  assign blk_free = !blk_valid_q || blk_op_ready_i;
  assign commit_free = !host_i || !commit_valid_q || commit_ready_i;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= FinIdle;
      lu_q           <= '0;
      inv_q          <= '0;
      com_q          <= '0;
      blk_valid_q    <= 1'b0;
      blk_q          <= '0;
      commit_valid_q <= 1'b0;
      commit_q       <= '0;
      write_done_q   <= 1'b0;
    end else begin
      write_done_q <= 1'b0;
      if (blk_valid_q && blk_op_ready_i) begin
        blk_valid_q <= 1'b0;
      end
      if (commit_valid_q && commit_ready_i) begin
        commit_valid_q <= 1'b0;
        write_done_q   <= (commit_q.status == RspOk);
      end

      if (flush_inv_only) begin
        blk_valid_q <= 1'b1;
        blk_q       <= '{serial: '0, op: BlkInvalidate, pbn: inv_q.pbn, count: inv_q.count};
        inv_q.valid <= 1'b0;
      end

      if (step) begin
        // Invalidation
        if (inv_needed) begin
          if (inv_flush) begin
            blk_valid_q <= 1'b1;
            blk_q       <= '{serial: '0, op: BlkInvalidate, pbn: inv_q.pbn, count: inv_q.count};
          end
          if (inv_q.valid && !inv_flush) begin
            inv_q.count <= inv_q.count + 1'b1;
          end else begin
            inv_q <= '{valid: 1'b1, pbn: inv_pbn, count: PbLuCountW'(1)};
          end
        end

        // Commit count on the new PB
        if (com_flush) begin
          blk_valid_q <= 1'b1;
          blk_q       <= '{serial: '0, op: BlkCommitted, pbn: com_q.pbn, count: com_q.count};
        end
        if (com_q.valid && !com_flush) begin
          com_q.count <= com_q.count + 1'b1;
        end else begin
          com_q <= '{valid: 1'b1, pbn: new_pbn, count: PbLuCountW'(1)};
        end

        // Host commit
        if (host_i) begin
          commit_valid_q <= 1'b1;
          commit_q <= '{
              tag: group_rdata_i.tag,
              status: status,
              slot: group_rdata_i.slot,
              pua: group_rdata_i.pua
          };
          if (status != RspOk) begin
            commit_q.slot <= '0;
            commit_q.pua  <= '0;
          end
        end

        lu_q <= lu_q + 1'b1;
        if (lu_q + 1'b1 == lu_count_i) begin
          state_q <= FinDrain;
        end
      end

      if (drain_inv) begin
        blk_valid_q <= 1'b1;
        blk_q       <= '{serial: '0, op: BlkInvalidate, pbn: inv_q.pbn, count: inv_q.count};
        inv_q.valid <= 1'b0;
      end
      if (drain_com) begin
        blk_valid_q <= 1'b1;
        blk_q       <= '{serial: '0, op: BlkCommitted, pbn: com_q.pbn, count: com_q.count};
        com_q.valid <= 1'b0;
      end
      if ((state_q == FinDrain) && !inv_q.valid && !com_q.valid && !blk_valid_q &&
          !commit_valid_q) begin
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

  assign blk_op_valid_o = blk_valid_q;
  assign blk_op_o = blk_q;
  assign commit_valid_o = commit_valid_q;
  assign commit_o = commit_q;
  assign write_done_o = write_done_q;
  assign done_o = (state_q == FinDone);

  // Busy when a step or a drain can go; waiting on a ready holds with the clock off
  assign busy_o = start_i || step || flush_inv_only || drain_inv || drain_com || write_done_q ||
      (state_q == FinDone) ||
      ((state_q == FinDrain) && !inv_q.valid && !com_q.valid && !blk_valid_q && !commit_valid_q);

  `THB_ASSERT_HANDSHAKE(blk_stable, blk_op_valid_o, blk_op_ready_i, blk_op_o)
  `THB_ASSERT_HANDSHAKE(commit_stable, commit_valid_o, commit_ready_i, commit_o)
  `THB_ASSERT(one_blk_source, !(step && inv_needed && inv_flush && com_flush))

endmodule
