// GC relocation engine under test, with ENABLE, PB_COUNT and its events brought out
module thb_gc_tb
  import thb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            enable_i,
    input logic            ckpt_on_i,
    input logic [PbnW-1:0] pb_count_i,

    input logic gc_needed_i,
    input logic host_stall_i,
    input logic pool_dry_i,
    input logic lost_i,

    output logic        victim_req_valid_o,
    input  logic        victim_req_ready_i,
    input  logic        victim_rsp_valid_i,
    input  logic        victim_found_i,
    input  thb_victim_t victim_i,

    output logic                  pgs_req_valid_o,
    input  logic                  pgs_req_ready_i,
    output logic [      PbnW-1:0] pgs_req_pbn_o,
    input  logic                  pgs_rsp_valid_i,
    input  logic [PbLuCountW-1:0] pgs_rsp_curpgs_i,

    output logic        blk_op_valid_o,
    input  logic        blk_op_ready_i,
    output thb_blk_op_t blk_op_o,

    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    output logic            bg_req_valid_o,
    input  logic            bg_req_ready_i,
    output thb_bg_req_t     bg_req_o,
    input  logic            bg_rsp_valid_i,
    output logic            bg_rsp_ready_o,
    input  thb_lookup_rsp_t bg_rsp_i,

    input logic [NumTags-1:0] fence_tags_i,
    input logic               rel_fire_i,
    input logic [   TagW-1:0] rel_tag_i,

    output logic          gc_lu_valid_o,
    input  logic          gc_lu_ready_i,
    output thb_reloc_lu_t gc_lu_o,

    input  logic                               hold_i,
    output logic                               quiet_o,
    input  logic [          63:0] erase_floor_i[NumStreams],
    output logic                               ckpt_req_o,
    input  logic                               ckpt_done_i,
    input  logic                               ckpt_commit_i,
    input  logic                               ckpt_fail_i,

    output logic            aside_o,
    output logic            released_valid_o,
    output logic [PbnW-1:0] released_pbn_o,
    input  logic            released_take_i,
    input  logic            clear_i,

    output logic            fence_req_o,
    output logic [PbnW-1:0] fence_pbn_o,
    input  logic            fence_ack_i,
    output logic            close_o,
    input  logic            scrub_pending_i,
    input  logic            drained_i,

    output logic busy_o,
    output logic mem_err_o,
    output logic victim_done_o,
    output logic relocated_o,
    output logic uncorrectable_o,
    output logic other_event_o,
    output logic clk_en_o
);

  thb_cfg_t   cfg;
  thb_event_t events;

  always_comb begin
    cfg          = '0;
    cfg.enable   = enable_i;
    cfg.ckpt_on  = ckpt_on_i;
    cfg.pb_count = pb_count_i;
  end

  // Stalled victims are scanned again after 64 polls, to keep runs short
  // The harness drives 64-bit floors whatever SerialW is
  logic [NumStreams-1:0][SerialW-1:0] erase_floor;

  for (genvar s = 0; s < NumStreams; s++) begin : g_floor
    assign erase_floor[s] = SerialW'(erase_floor_i[s]);
  end

  thb_gc #(
      .StallPolls(64)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i(cfg),
      .gc_needed_i,
      .host_stall_i,
      .pool_dry_i,
      .lost_i,
      .victim_req_valid_o,
      .victim_req_ready_i,
      .victim_rsp_valid_i,
      .victim_found_i,
      .victim_i,
      .pgs_req_valid_o,
      .pgs_req_ready_i,
      .pgs_req_pbn_o,
      .pgs_rsp_valid_i,
      .pgs_rsp_curpgs_i,
      .blk_op_valid_o,
      .blk_op_ready_i,
      .blk_op_o,
      .flash_cmd_valid_o,
      .flash_cmd_ready_i,
      .flash_cmd_o,
      .flash_cpl_valid_i,
      .flash_cpl_ready_o,
      .flash_cpl_i,
      .bg_req_valid_o,
      .bg_req_ready_i,
      .bg_req_o,
      .bg_rsp_valid_i,
      .bg_rsp_ready_o,
      .bg_rsp_i,
      .fence_tags_i,
      .rel_fire_i,
      .rel_tag_i,
      .gc_lu_valid_o,
      .gc_lu_ready_i,
      .gc_lu_o,
      .hold_i,
      .quiet_o,
      .erase_floor_i (erase_floor),
      .ckpt_req_o,
      .ckpt_done_i,
      .ckpt_commit_i,
      .ckpt_fail_i,
      .aside_o,
      .released_valid_o,
      .released_pbn_o,
      .released_take_i,
      .clear_i,
      .fence_req_o,
      .fence_pbn_o,
      .fence_ack_i,
      .close_o,
      .scrub_pending_i,
      .drained_i,
      .busy_o,
      .events_o(events),
      .clk_en_o
  );

  always_comb begin
    thb_event_t rest;
    rest                    = events;
    rest.mem_err            = 1'b0;
    rest.gc_victim_done     = 1'b0;
    rest.gc_relocated       = 1'b0;
    rest.read_uncorrectable = 1'b0;
    mem_err_o               = events.mem_err;
    victim_done_o           = events.gc_victim_done;
    relocated_o             = events.gc_relocated;
    uncorrectable_o         = events.read_uncorrectable;
    other_event_o           = (rest != '0);
  end

endmodule
