// Proof harness: the lock table with free neighbours on a few tags, ids and LBs
`include "thb_assert.svh"

module thb_fe_lock_formal
  import thb_pkg::*;
#(
    parameter  int unsigned HostIds       = 4,
    parameter  int unsigned BgIds         = 2,
    parameter  int unsigned KeyW          = 1,
    parameter  int unsigned ProgressBound = 6 * (HostIds + BgIds) + 8,
    localparam int unsigned HostIdxW      = $clog2(HostIds),
    localparam int unsigned BgIdxW        = $clog2(BgIds),
    localparam int unsigned FreeLbnW      = KeyW
) (
    input logic clk_i,
    input logic rst_ni,

    // Free inputs (see README.rst)
    input logic                arrival_valid_i,
    input logic                arrival_marker_i,
    input logic [HostIdxW-1:0] arrival_tag_i,
    input logic [FreeLbnW-1:0] arrival_lbn_i,
    input logic                unlock_valid_i,
    input logic                unlock_cls_i,
    input logic [HostIdxW-1:0] unlock_id_i,
    input logic                commit_valid_i,
    input logic [HostIdxW-1:0] commit_tag_i,
    input logic                bg_req_valid_i,
    input logic [  BgIdxW-1:0] bg_req_id_i,
    input logic [FreeLbnW-1:0] bg_req_lbn_i,
    input logic                excl_req_valid_i,
    input logic [FreeLbnW-1:0] excl_req_lbn_i,
    input logic                excl_rel_valid_i,
    input logic [FreeLbnW-1:0] excl_rel_lbn_i
);

  logic                   arrival_marker;
  logic        [TagW-1:0] arrival_tag;
  logic        [LbnW-1:0] arrival_lbn;
  thb_unlock_t            unlock;
  logic        [TagW-1:0] commit_tag;
  thb_bg_req_t            bg_req;
  logic        [LbnW-1:0] excl_req_lbn;
  logic        [LbnW-1:0] excl_rel_lbn;

  assign arrival_marker = arrival_marker_i;
  assign arrival_tag    = TagW'(arrival_tag_i);
  assign arrival_lbn    = LbnW'(arrival_lbn_i);
  assign unlock.cls     = thb_lookup_class_e'(unlock_cls_i);
  assign unlock.id      = TagW'(unlock_id_i);
  assign commit_tag     = TagW'(commit_tag_i);
  assign bg_req.id      = TagW'(bg_req_id_i);
  assign bg_req.lpn     = {LbnW'(bg_req_lbn_i), PosW'(0)};
  assign excl_req_lbn   = LbnW'(excl_req_lbn_i);
  assign excl_rel_lbn   = LbnW'(excl_rel_lbn_i);

  logic                                      arrival_ready;
  logic                                      unlock_ready;
  logic                                      commit_ready;
  logic                                      bg_req_ready;
  logic                                      excl_req_ready;
  logic                                      excl_gnt;
  logic                                      granted_valid;
  thb_lookup_class_e                         granted_cls;
  logic              [   TagW-1:0]           granted_id;
  logic              [HostIds-1:0]           marker;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      unlocked_valid;
  logic              [   TagW-1:0]           unlocked_tag;
  logic                                      committed_valid;
  logic              [   TagW-1:0]           committed_tag;
  logic              [  BgIds-1:0][LpnW-1:0] bg_lpn;
  logic              [  BgIds-1:0]           bg_locked;
  logic              [HostIds-1:0]           lock_held;
  logic              [HostIds-1:0]           waiting;
  logic              [HostIds-1:0]           lookup_behind;
  logic                                      busy;
  /* verilator lint_on UNUSEDSIGNAL */

  thb_fe_lock_table #(
      .HostIds(HostIds),
      .BgIds  (BgIds),
      .KeyW   (KeyW)
  ) u_lock_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .arrival_valid_i  (arrival_valid_i),
      .arrival_ready_o  (arrival_ready),
      .arrival_marker_i (arrival_marker),
      .arrival_tag_i    (arrival_tag),
      .arrival_lbn_i    (arrival_lbn),
      .unlock_valid_i   (unlock_valid_i),
      .unlock_ready_o   (unlock_ready),
      .unlock_i         (unlock),
      .commit_valid_i   (commit_valid_i),
      .commit_ready_o   (commit_ready),
      .commit_tag_i     (commit_tag),
      .bg_req_valid_i   (bg_req_valid_i),
      .bg_req_ready_o   (bg_req_ready),
      .bg_req_i         (bg_req),
      .excl_req_valid_i (excl_req_valid_i),
      .excl_req_ready_o (excl_req_ready),
      .excl_req_lbn_i   (excl_req_lbn),
      .excl_gnt_o       (excl_gnt),
      .excl_rel_valid_i (excl_rel_valid_i),
      .excl_rel_lbn_i   (excl_rel_lbn),
      .granted_valid_o  (granted_valid),
      .granted_cls_o    (granted_cls),
      .granted_id_o     (granted_id),
      .unlocked_valid_o (unlocked_valid),
      .unlocked_tag_o   (unlocked_tag),
      .committed_valid_o(committed_valid),
      .committed_tag_o  (committed_tag),
      .bg_lpn_o         (bg_lpn),
      .bg_locked_o      (bg_locked),
      .lock_held_o      (lock_held),
      .waiting_o        (waiting),
      .marker_o         (marker),
      .lookup_behind_o  (lookup_behind),
      .busy_o           (busy)
  );

  thb_fe_lock_props #(
      .HostIds      (HostIds),
      .BgIds        (BgIds),
      .KeyW         (KeyW),
      .ProgressBound(ProgressBound)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .arrival_valid_i (arrival_valid_i),
      .arrival_ready_o (arrival_ready),
      .arrival_marker_i(arrival_marker),
      .arrival_tag_i   (arrival_tag),
      .arrival_lbn_i   (arrival_lbn),
      .unlock_valid_i  (unlock_valid_i),
      .unlock_ready_o  (unlock_ready),
      .unlock_i        (unlock),
      .commit_valid_i  (commit_valid_i),
      .commit_ready_o  (commit_ready),
      .commit_tag_i    (commit_tag),
      .bg_req_valid_i  (bg_req_valid_i),
      .bg_req_ready_o  (bg_req_ready),
      .bg_req_i        (bg_req),
      .excl_req_valid_i(excl_req_valid_i),
      .excl_req_ready_o(excl_req_ready),
      .excl_req_lbn_i  (excl_req_lbn),
      .excl_gnt_o      (excl_gnt),
      .excl_rel_valid_i(excl_rel_valid_i),
      .excl_rel_lbn_i  (excl_rel_lbn),
      .granted_valid_o (granted_valid),
      .granted_cls_o   (granted_cls),
      .granted_id_o    (granted_id),
      .marker_o        (marker)
  );

`ifdef FORMAL
  // Lemmas that make the properties inductive
  thb_fe_lock_inv #(
      .HostIds(HostIds),
      .BgIds  (BgIds),
      .KeyW   (KeyW)
  ) u_inv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .op_valid_q       (u_lock_table.op_valid_q),
      .op_q             (u_lock_table.op_q),
      .excl_count_q     (u_lock_table.excl_count_q),
      .granting_q       (u_lock_table.granting_q),
      .ent_valid_q      (u_lock_table.u_exec.ent_valid_q),
      .ent_lbn_q        (u_lock_table.u_exec.ent_lbn_q),
      .readers_q        (u_lock_table.u_exec.readers_q),
      .parked_q         (u_lock_table.u_exec.parked_q),
      .excl_held_q      (u_lock_table.u_exec.excl_held_q),
      .list_busy_q      (u_lock_table.u_exec.list_busy_q),
      .tail_q           (u_lock_table.u_exec.tail_q),
      .excl_wait_valid_q(u_lock_table.u_exec.excl_wait_valid_q),
      .excl_wait_entry_q(u_lock_table.u_exec.excl_wait_entry_q),
      .entry_of_q       (u_lock_table.u_exec.entry_of_q),
      .next_q           (u_lock_table.u_exec.next_q),
      .prev_q           (u_lock_table.u_exec.prev_q),
      .has_next_q       (u_lock_table.u_exec.has_next_q),
      .has_prev_q       (u_lock_table.u_exec.has_prev_q),
      .in_list_q        (u_lock_table.u_exec.in_list_q),
      .is_marker_q      (u_lock_table.u_exec.is_marker_q),
      .waiting_q        (u_lock_table.u_exec.waiting_q),
      .blocked_q        (u_lock_table.u_exec.blocked_q),
      .lock_held_q      (u_lock_table.u_exec.lock_held_q),
      .bg_entry_q       (u_lock_table.u_exec.bg_entry_q),
      .bg_parked_q      (u_lock_table.u_exec.bg_parked_q),
      .bg_wake_q        (u_lock_table.u_exec.bg_wake_q),
      .bg_locked_q      (u_lock_table.u_exec.bg_locked_q),
      .m_waiting_q      (u_props.waiting_q),
      .m_reading_q      (u_props.reading_q),
      .m_marker_q       (u_props.marker_q),
      .m_key_q          (u_props.key_q),
      .m_markers_ahead_q(u_props.markers_ahead_q),
      .m_after_excl_q   (u_props.after_excl_q),
      .m_bg_after_excl_q(u_props.bg_after_excl_q),
      .m_bg_waiting_q   (u_props.bg_waiting_q),
      .m_bg_reading_q   (u_props.bg_reading_q),
      .m_bg_key_q       (u_props.bg_key_q),
      .m_excl_queue_q   (u_props.excl_queue_q),
      .m_excl_count_q   (u_props.excl_count_q),
      .m_held_q         (u_props.held_q),
      .m_held_key_q     (u_props.held_key_q),
      .m_fresh_q        (u_props.fresh_q),
      .m_bg_fresh_q     (u_props.bg_fresh_q),
      .m_fresh_age_q    (u_props.fresh_age_q),
      .m_bg_fresh_age_q (u_props.bg_fresh_age_q)
  );

  // Reset in the first two cycles, and free after them. The counter starts
  // from its declared value, which only the proof uses.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] start_q = 2'd0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 2'd1;
  end

  // Channels with a ready hold valid and payload until the transfer, as the
  // queues in front of the lock table do
  typedef struct packed {
    logic                arrival_marker;
    logic [HostIdxW-1:0] arrival_tag;
    logic [FreeLbnW-1:0] arrival_lbn;
    logic                unlock_cls;
    logic [HostIdxW-1:0] unlock_id;
    logic [HostIdxW-1:0] commit_tag;
    logic [BgIdxW-1:0]   bg_req_id;
    logic [FreeLbnW-1:0] bg_req_lbn;
    logic [FreeLbnW-1:0] excl_req_lbn;
  } payload_t;

  payload_t payload;
  payload_t payload_q;
  logic arrival_stall_q;
  logic unlock_stall_q;
  logic commit_stall_q;
  logic bg_req_stall_q;
  logic excl_req_stall_q;

  assign payload = '{
          arrival_marker: arrival_marker_i,
          arrival_tag: arrival_tag_i,
          arrival_lbn: arrival_lbn_i,
          unlock_cls: unlock_cls_i,
          unlock_id: unlock_id_i,
          commit_tag: commit_tag_i,
          bg_req_id: bg_req_id_i,
          bg_req_lbn: bg_req_lbn_i,
          excl_req_lbn: excl_req_lbn_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_q        <= '0;
      arrival_stall_q  <= 1'b0;
      unlock_stall_q   <= 1'b0;
      commit_stall_q   <= 1'b0;
      bg_req_stall_q   <= 1'b0;
      excl_req_stall_q <= 1'b0;
    end else begin
      payload_q        <= payload;
      arrival_stall_q  <= arrival_valid_i && !arrival_ready;
      unlock_stall_q   <= unlock_valid_i && !unlock_ready;
      commit_stall_q   <= commit_valid_i && !commit_ready;
      bg_req_stall_q   <= bg_req_valid_i && !bg_req_ready;
      excl_req_stall_q <= excl_req_valid_i && !excl_req_ready;
    end
  end

  always_comb begin
    if (start_q != 2'd2) reset_first : assume (!rst_ni);
    if (rst_ni) begin
      if (arrival_stall_q) begin
        hold_arrival :
        assume (arrival_valid_i &&
                               payload.arrival_marker == payload_q.arrival_marker &&
                               payload.arrival_tag == payload_q.arrival_tag &&
                               payload.arrival_lbn == payload_q.arrival_lbn);
      end
      if (unlock_stall_q) begin
        hold_unlock :
        assume (unlock_valid_i && payload.unlock_cls == payload_q.unlock_cls &&
                              payload.unlock_id == payload_q.unlock_id);
      end
      if (commit_stall_q) begin
        hold_commit : assume (commit_valid_i && payload.commit_tag == payload_q.commit_tag);
      end
      if (bg_req_stall_q) begin
        hold_bg_req :
        assume (bg_req_valid_i && payload.bg_req_id == payload_q.bg_req_id &&
                              payload.bg_req_lbn == payload_q.bg_req_lbn);
      end
      if (excl_req_stall_q) begin
        hold_excl_req : assume (excl_req_valid_i && payload.excl_req_lbn == payload_q.excl_req_lbn);
      end
    end
  end
`endif

endmodule
