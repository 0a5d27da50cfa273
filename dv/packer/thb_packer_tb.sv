// Write packer under test, with the batch timeout as its only setting and the
// batch closes brought out for the harness
module thb_packer_tb
  import thb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [    TimerW-1:0] batch_timeout_i,
    input logic [TimestampW-1:0] timestamp_i,

    input  logic          host_lu_valid_i,
    output logic          host_lu_ready_o,
    input  thb_host_lu_t  host_lu_i,
    input  logic          flush_i,
    input  logic          gc_lu_valid_i,
    output logic          gc_lu_ready_o,
    input  thb_reloc_lu_t gc_lu_i,
    input  logic          scrub_lu_valid_i,
    output logic          scrub_lu_ready_o,
    input  thb_reloc_lu_t scrub_lu_i,
    input  logic          close_i,
    input  logic          scrub_arm_i,
    output logic          scrub_room_o,
    output logic          scrub_pending_o,
    output logic          scrub_drain_o,

    input  logic                        hold_i,
    output logic                        quiet_o,
    output thb_wr_snapshot_t            snapshot_o,
    input  logic                        seq_load_valid_i,
    input  logic             [    63:0] seq_load_i,

    output logic          [NumStreams-1:0] pb_req_valid_o,
    output logic          [NumStreams-1:0] pb_req_repl_o,
    output logic          [           1:0] gc_held_o,
    output logic                           host_low_o,
    input  logic          [NumStreams-1:0] pb_req_ready_i,
    input  logic          [NumStreams-1:0] pb_gnt_valid_i,
    input  logic          [      PbnW-1:0] pb_gnt_pbn_i,
    input  logic          [          63:0] pb_gnt_serial_i,
    output logic                           blk_op_valid_o,
    input  logic                           blk_op_ready_i,
    output thb_blk_op_t                    blk_op_o,

    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    output logic        upd_lu_valid_o,
    input  logic        upd_lu_ready_i,
    output thb_upd_lu_t upd_lu_o,

    output logic       idle_o,
    output thb_event_t events_o,
    output logic       clk_en_o,

    // Batch closes, one bit per stream, high in the cycle before the close edge
    output logic [NumStreams-1:0] close_o,

    // A stream took a program failure, one cycle late
    output logic fail_taken_o
);

  thb_cfg_t      cfg;
  thb_pb_grant_t pb_gnt;

  // The harness drives 64-bit values whatever SeqW and SerialW are
  assign pb_gnt = '{pbn: pb_gnt_pbn_i, serial: SerialW'(pb_gnt_serial_i)};

  always_comb begin
    cfg               = '0;
    cfg.batch_timeout = batch_timeout_i;
  end

  thb_packer u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i(cfg),
      .timestamp_i,
      .host_lu_valid_i,
      .host_lu_ready_o,
      .host_lu_i,
      .flush_i,
      .gc_lu_valid_i,
      .gc_lu_ready_o,
      .gc_lu_i,
      .scrub_lu_valid_i,
      .scrub_lu_ready_o,
      .scrub_lu_i,
      .close_i,
      .scrub_arm_i,
      .scrub_room_o,
      .scrub_pending_o,
      .scrub_drain_o,
      .hold_i,
      .quiet_o,
      .snapshot_o,
      .seq_load_valid_i,
      .seq_load_i      (SeqW'(seq_load_i)),
      .clear_i         (1'b0),
      .pb_req_valid_o,
      .pb_req_repl_o,
      .gc_held_o,
      .host_low_o,
      .pb_req_ready_i,
      .pb_gnt_valid_i,
      .pb_gnt_i        (pb_gnt),
      .blk_op_valid_o,
      .blk_op_ready_i,
      .blk_op_o,
      .flash_cmd_valid_o,
      .flash_cmd_ready_i,
      .flash_cmd_o,
      .flash_cpl_valid_i,
      .flash_cpl_ready_o,
      .flash_cpl_i,
      .upd_lu_valid_o,
      .upd_lu_ready_i,
      .upd_lu_o,
      .idle_o,
      .rest_o          (),
      .events_o,
      .clk_en_o
  );

  assign close_o = u_dut.stream_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_taken_o <= 1'b0;
    end else begin
      fail_taken_o <= (u_dut.u_host.cpl_take && !u_dut.u_host.cpl_ok) ||
          (u_dut.u_gc.cpl_take && !u_dut.u_gc.cpl_ok) ||
          (u_dut.u_scrub.cpl_take && !u_dut.u_scrub.cpl_ok);
    end
  end

endmodule
