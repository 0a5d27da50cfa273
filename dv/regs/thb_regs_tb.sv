// Register unit under test, with cfg_o split into fields and events given by name
`include "thb_assert.svh"

module thb_regs_tb
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Events in the harness's order, see the assignments below
    input logic [           28:0] events_i,
    input logic [NumActivity-1:0] unit_active_i,

    // Status
    input logic                format_busy_i,
    input logic                host_stall_i,
    input logic [    PbnW-1:0] free_count_i,
    input logic                ckpt_busy_i,
    input logic                recover_busy_i,
    input logic                flush_busy_i,
    input logic                gc_busy_i,
    input logic                scrub_busy_i,
    input logic                write_busy_i,
    input logic                drive_full_i,
    input logic                wb_stall_i,
    input logic                counts_lost_i,
    input logic [CkptGenW-1:0] ckpt_gen_i,
    input logic                cfg_refused_i,

    // Configuration
    output logic                  cfg_enable_o,
    output logic [      LbnW-1:0] cfg_lb_count_o,
    output logic [      PbnW-1:0] cfg_pb_count_o,
    output logic [     AddrW-1:0] cfg_dir_base_o,
    output logic [     AddrW-1:0] cfg_heap_base_o,
    output logic [     AddrW-1:0] cfg_heap_size_o,
    output logic [     AddrW-1:0] cfg_block_base_o,
    output logic [     AddrW-1:0] cfg_ckpt_base_o,
    output logic [     AddrW-1:0] cfg_heap_meta_base_o,
    output logic [      PbnW-1:0] cfg_gc_threshold_o,
    output logic [      PbnW-1:0] cfg_reserve_o,
    output logic [    TimerW-1:0] cfg_batch_timeout_o,
    output logic [    TimerW-1:0] cfg_ts_prescale_o,
    output logic [TimestampW-1:0] cfg_scrub_period_o,
    output logic [TimestampW-1:0] cfg_scrub_age_o,
    output logic [    CountW-1:0] cfg_scrub_count_o,
    output logic [ScrubScanW-1:0] cfg_scrub_scan_o,
    output logic [TimestampW-1:0] cfg_ckpt_period_o,
    output logic                  cfg_ckpt_on_o,
    output logic [      PbnW-1:0] cfg_ckpt_pbs_o,

    // Commands and timers
    output logic                  cmd_format_o,
    output logic                  cmd_checkpoint_o,
    output logic                  cmd_recover_o,
    output logic                  cmd_flush_o,
    output logic [TimestampW-1:0] timestamp_o,
    output logic                  scrub_token_o,
    output logic                  ckpt_token_o,

    output logic irq_o
);

  thb_cfg_t   cfg;
  thb_event_t events;

  always_comb begin
    events.lookup_done        = events_i[0];
    events.fe_err_rsp         = events_i[1];
    events.lookup_err_rsp     = events_i[2];
    events.bad_size           = events_i[3];
    events.bad_release        = events_i[4];
    events.desc_err           = events_i[5];
    events.mem_err            = events_i[6];
    events.cache_hit          = events_i[7];
    events.cache_miss         = events_i[8];
    events.ecc_corrected      = events_i[9];
    events.ecc_uncorrected    = events_i[10];
    events.axi_err            = events_i[11];
    events.dirty_loss         = events_i[12];
    events.write_done         = events_i[13];
    events.heap_exhausted     = events_i[14];
    events.bad_block          = events_i[15];
    events.flash_unknown_cpl  = events_i[16];
    events.reserve_stall      = events_i[17];
    events.format_done        = events_i[18];
    events.gc_victim_done     = events_i[19];
    events.gc_relocated       = events_i[20];
    events.read_uncorrectable = events_i[21];
    events.scrub_lb_done      = events_i[22];
    events.scrub_dropped      = events_i[23];
    events.ckpt_done          = events_i[24];
    events.ckpt_fail          = events_i[25];
    events.recover_done       = events_i[26];
    events.recover_fail       = events_i[27];
    events.drive_full         = events_i[28];
  end

  always_comb begin
    cfg_enable_o         = cfg.enable;
    cfg_lb_count_o       = cfg.lb_count;
    cfg_pb_count_o       = cfg.pb_count;
    cfg_dir_base_o       = cfg.dir_base;
    cfg_heap_base_o      = cfg.heap_base;
    cfg_heap_size_o      = cfg.heap_size;
    cfg_block_base_o     = cfg.block_base;
    cfg_ckpt_base_o      = cfg.ckpt_base;
    cfg_heap_meta_base_o = cfg.heap_meta_base;
    cfg_gc_threshold_o   = cfg.gc_threshold;
    cfg_reserve_o        = cfg.reserve;
    cfg_batch_timeout_o  = cfg.batch_timeout;
    cfg_ts_prescale_o    = cfg.ts_prescale;
    cfg_scrub_period_o   = cfg.scrub_period;
    cfg_scrub_age_o      = cfg.scrub_age;
    cfg_scrub_count_o    = cfg.scrub_count;
    cfg_scrub_scan_o     = cfg.scrub_scan;
    cfg_ckpt_period_o    = cfg.ckpt_period;
    cfg_ckpt_on_o        = cfg.ckpt_on;
    cfg_ckpt_pbs_o       = cfg.ckpt_pbs;
  end

  thb_cmd_t cmd;
  assign cmd_format_o     = cmd.format;
  assign cmd_checkpoint_o = cmd.checkpoint;
  assign cmd_recover_o    = cmd.recover;
  assign cmd_flush_o      = cmd.flush;

  thb_regs u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .cfg_o         (cfg),
      .cmd_o         (cmd),
      .format_busy_i (format_busy_i),
      .host_stall_i  (host_stall_i),
      .free_count_i  (free_count_i),
      .ckpt_busy_i   (ckpt_busy_i),
      .recover_busy_i(recover_busy_i),
      .flush_busy_i  (flush_busy_i),
      .gc_busy_i     (gc_busy_i),
      .scrub_busy_i  (scrub_busy_i),
      .write_busy_i  (write_busy_i),
      .drive_full_i  (drive_full_i),
      .wb_stall_i    (wb_stall_i),
      .counts_lost_i (counts_lost_i),
      .ckpt_gen_i    (ckpt_gen_i),
      .cfg_refused_i (cfg_refused_i),
      .events_i      (events),
      .unit_active_i (unit_active_i),
      .irq_o         (irq_o)
  );

  thb_timers u_timers (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .timestamp_o  (timestamp_o),
      .scrub_token_o(scrub_token_o),
      .ckpt_token_o (ckpt_token_o)
  );

  `THB_ASSERT_KNOWN(outputs_known, {pready_o, pslverr_o, irq_o, prdata_o, cmd, timestamp_o,
                                    scrub_token_o, ckpt_token_o})

endmodule
