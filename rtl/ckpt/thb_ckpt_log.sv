// Checkpoint record log
//
// The active anchor, its write point, the home anchor of the newest committed
// record, the bad mask and the prepared anchor. For each step of an attempt's
// record it says whether to open or prepare an anchor or to program a copy,
// and follows the completions of those commands, one at a time.
module thb_ckpt_log
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Hand-over from format and recovery
    input logic                   format_done_i,
    input logic                   recover_load_i,
    input logic [CkptAnchorW-1:0] recover_anchor_i,
    input logic [         PosW:0] recover_write_i,
    input logic [CkptAnchors-1:0] recover_anchor_bad_i,
    input logic [  CkptAnchorW:0] recover_next_i,

    // Attempt: a new one starts, the log may issue, a command is in flight
    input  logic start_i,
    input  logic active_i,
    input  logic wait_i,
    input  logic cmd_free_i,
    input  logic cpl_take_i,
    input  logic cpl_ok_i,
    output logic issue_o,

    // Command to issue: an anchor erase, or a copy at a unit of the anchor
    output logic                   erase_o,
    output logic [CkptAnchorW-1:0] anchor_o,
    output logic [       PosW-1:0] unit_o,
    output logic                   copy_o,

    // Outcome: no anchor left, copy 1 completed, copy 0 completed
    output logic no_anchor_o,
    output logic commit_o,
    output logic copy0_done_o,

    // Record fields and the bad-anchor event
    output logic [CkptAnchors-1:0] bad_o,
    output logic                   prep_valid_o,
    output logic [CkptAnchorW-1:0] prep_o,
    output logic                   anchor_bad_o
);

  `include "thb_assert.svh"

  localparam int unsigned WriteW = PosW + 1;
  localparam int unsigned OpensW = 2;
  localparam logic [WriteW-1:0] LastUnit = WriteW'((1 << PosW) - 1);
  localparam logic [WriteW-1:0] PrepareAt = WriteW'(CkptRecordsPerAnchor);
  localparam logic [OpensW-1:0] OpensMax = OpensW'(CkptAnchors - 1);

  // What the anchor command in flight does
  typedef enum logic [1:0] {
    LogOpen,
    LogPrepare,
    LogCopy
  } log_e;

  logic [CkptAnchorW-1:0] anchor_q;
  logic [     WriteW-1:0] write_q;
  logic                   home_valid_q;
  logic [CkptAnchorW-1:0] home_q;
  logic [CkptAnchors-1:0] bad_q;
  logic                   leave_q;
  logic                   prep_valid_q;
  logic [CkptAnchorW-1:0] prep_q;
  logic                   prep_given_up_q;
  logic [     OpensW-1:0] opens_q;
  logic                   copy_q;
  logic                   copy0_done_q;
  log_e                   log_op_q;
  logic [CkptAnchorW-1:0] cand_q;
  logic                   cand_valid;
  logic [CkptAnchorW-1:0] cand;
  logic                   must_move;
  logic                   may_prepare;
  logic                   log_issue;
  logic                   log_cpl;
  logic                   anchor_bad_q;

  // The next anchor to erase: after the active one, neither bad nor home. An
  // anchor is erased only while no committed record names it, so a cut or
  // failed erase never hides a newer record from recovery.
  always_comb begin
    cand_valid = 1'b0;
    cand       = anchor_q;
    for (int step = CkptAnchors - 1; step >= 1; step--) begin
      automatic logic [CkptAnchorW-1:0] a = anchor_q + CkptAnchorW'(step);
      if (!bad_q[a] && !(home_valid_q && home_q == a)) begin
        cand_valid = 1'b1;
        cand       = a;
      end
    end
  end

  assign must_move = leave_q || (copy_q ? write_q > LastUnit : write_q > LastUnit - 1'b1);
  assign may_prepare = !copy_q && !must_move && write_q >= PrepareAt && !prep_valid_q &&
      !prep_given_up_q;
  assign log_issue = active_i && cmd_free_i &&
      (must_move ? !prep_valid_q && cand_valid && opens_q != OpensMax :
       !may_prepare || (cand_valid && opens_q != OpensMax));
  assign log_cpl = wait_i && cpl_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q        <= CkptAnchorW'(CkptAnchors - 1);
      write_q         <= '0;
      home_valid_q    <= 1'b0;
      home_q          <= '0;
      bad_q           <= '0;
      leave_q         <= 1'b1;
      prep_valid_q    <= 1'b0;
      prep_q          <= '0;
      prep_given_up_q <= 1'b0;
      opens_q         <= '0;
      copy_q          <= 1'b0;
      copy0_done_q    <= 1'b0;
      log_op_q        <= LogCopy;
      cand_q          <= '0;
      anchor_bad_q    <= 1'b0;
    end else begin
      anchor_bad_q <= log_cpl && log_op_q != LogCopy && !cpl_ok_i;
      if (format_done_i) begin
        anchor_q     <= CkptAnchorW'(CkptAnchors - 1);
        write_q      <= '0;
        home_valid_q <= 1'b0;
        bad_q        <= '0;
        leave_q      <= 1'b1;
        prep_valid_q <= 1'b0;
      end else if (recover_load_i) begin
        anchor_q     <= recover_anchor_i;
        home_q       <= recover_anchor_i;
        home_valid_q <= 1'b1;
        write_q      <= recover_write_i;
        bad_q        <= recover_anchor_bad_i;
        leave_q      <= 1'b0;
        prep_valid_q <= recover_next_i[CkptAnchorW];
        prep_q       <= recover_next_i[CkptAnchorW-1:0];
      end else if (start_i) begin
        opens_q         <= '0;
        copy_q          <= 1'b0;
        copy0_done_q    <= 1'b0;
        prep_given_up_q <= 1'b0;
      end else if (active_i && must_move && prep_valid_q) begin
        // A prepared anchor takes the log without an erase
        anchor_q     <= prep_q;
        write_q      <= '0;
        leave_q      <= 1'b0;
        prep_valid_q <= 1'b0;
        copy_q       <= 1'b0;
      end else if (active_i && may_prepare && (!cand_valid || opens_q == OpensMax)) begin
        prep_given_up_q <= 1'b1;
      end else if (log_issue) begin
        log_op_q <= must_move ? LogOpen : may_prepare ? LogPrepare : LogCopy;
        cand_q   <= cand;
      end else if (log_cpl) begin
        unique case (log_op_q)
          LogOpen, LogPrepare: begin
            opens_q <= opens_q + 1'b1;
            if (!cpl_ok_i) begin
              bad_q[cand_q] <= 1'b1;
            end else if (log_op_q == LogOpen) begin
              anchor_q <= cand_q;
              write_q  <= '0;
              leave_q  <= 1'b0;
              copy_q   <= 1'b0;
            end else begin
              prep_valid_q <= 1'b1;
              prep_q       <= cand_q;
            end
          end
          default: begin
            write_q <= write_q + 1'b1;
            if (cpl_ok_i && !copy_q) begin
              copy_q       <= 1'b1;
              copy0_done_q <= 1'b1;
            end else if (copy_q && !cpl_ok_i && write_q == LastUnit) begin
              // No unit left for copy 1: the record starts again elsewhere
              copy_q <= 1'b0;
            end
            if (cpl_ok_i && copy_q) begin
              home_q       <= anchor_q;
              home_valid_q <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign issue_o = log_issue;
  assign erase_o = must_move || may_prepare;
  assign anchor_o = must_move || may_prepare ? cand : anchor_q;
  assign unit_o = PosW'(write_q);
  assign copy_o = copy_q;
  assign no_anchor_o = active_i && must_move && !prep_valid_q &&
      (!cand_valid || opens_q == OpensMax);
  assign commit_o = log_cpl && log_op_q == LogCopy && cpl_ok_i && copy_q;
  assign copy0_done_o = copy0_done_q;
  assign bad_o = bad_q;
  assign prep_valid_o = prep_valid_q;
  assign prep_o = prep_q;
  assign anchor_bad_o = anchor_bad_q;

  // Assertions
  `THB_ASSERT_KNOWN(step_known, {start_i, active_i, wait_i, cpl_take_i})
  `THB_ASSERT(home_never_erased, log_issue && erase_o |-> !(home_valid_q && cand == home_q))
  `THB_ASSERT(copy_in_anchor, log_issue && !erase_o |-> write_q <= LastUnit)
  `THB_COVER(anchor_prepared, log_cpl && log_op_q == LogPrepare && cpl_ok_i)
  `THB_COVER(anchor_entered, active_i && must_move && prep_valid_q)
  `THB_COVER(anchor_failed, anchor_bad_q)
  `THB_COVER(copy_stepped, log_cpl && log_op_q == LogCopy && !cpl_ok_i)
  `THB_COVER(prepare_given_up, active_i && may_prepare && (!cand_valid || opens_q == OpensMax))

endmodule
