// APB4 register unit
//
// We decode the address in the APB setup phase and register the read data and
// the error there, so only a CMD write needs a wait state, in which the
// command rules are checked again against the busy inputs and the command is
// pulsed. Other writes land at the end of the access phase. Event pulses and clock enables are registered before
// they reach the counters and IRQ_STATUS, to keep the chip-wide OR off the
// counter adders.
module thb_regs
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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

    output thb_cfg_t cfg_o,
    output thb_cmd_t cmd_o,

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

    input thb_event_t                   events_i,
    input logic       [NumActivity-1:0] unit_active_i,

    output logic irq_o
);

  `include "thb_assert.svh"

  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned CounterW = 32;
  localparam int unsigned AddrHiW = AddrW - 32;

  // Word addresses
  localparam logic [WordW-1:0] IdWord = WordW'(12'h000 >> 2);
  localparam logic [WordW-1:0] VersionWord = WordW'(12'h004 >> 2);
  localparam logic [WordW-1:0] CtrlWord = WordW'(12'h008 >> 2);
  localparam logic [WordW-1:0] StatusWord = WordW'(12'h00C >> 2);
  localparam logic [WordW-1:0] IrqStatusWord = WordW'(12'h010 >> 2);
  localparam logic [WordW-1:0] IrqEnableWord = WordW'(12'h014 >> 2);
  localparam logic [WordW-1:0] CmdWord = WordW'(12'h018 >> 2);
  localparam logic [WordW-1:0] CfgWord = WordW'(12'h040 >> 2);
  localparam logic [WordW-1:0] FreePbsWord = WordW'(12'h088 >> 2);
  localparam logic [WordW-1:0] CfgLateWord = WordW'(12'h08C >> 2);
  localparam logic [WordW-1:0] CkptGenWord = WordW'(12'h0A4 >> 2);
  localparam logic [WordW-1:0] EventWord = WordW'(12'h100 >> 2);
  localparam logic [WordW-1:0] ActiveWord = WordW'(12'h180 >> 2);

  localparam logic [ApbDataW-1:0] IdValue = 32'h5448_4231;
  localparam logic [ApbDataW-1:0] VersionValue = 32'h0001_0000;

  // Configuration words, in address order; FREE_PBS splits them in two ranges
  localparam int unsigned NumCfgEarly = 18;
  localparam int unsigned NumCfgLate = 6;
  localparam int unsigned NumCfgWords = NumCfgEarly + NumCfgLate;
  localparam int unsigned CfgDirLo = 0;
  localparam int unsigned CfgDirHi = 1;
  localparam int unsigned CfgHeapLo = 2;
  localparam int unsigned CfgHeapHi = 3;
  localparam int unsigned CfgHeapSizeLo = 4;
  localparam int unsigned CfgHeapSizeHi = 5;
  localparam int unsigned CfgBlockLo = 6;
  localparam int unsigned CfgBlockHi = 7;
  localparam int unsigned CfgCkptLo = 8;
  localparam int unsigned CfgCkptHi = 9;
  localparam int unsigned CfgLbCount = 10;
  localparam int unsigned CfgPbCount = 11;
  localparam int unsigned CfgHeapMetaLo = 12;
  localparam int unsigned CfgHeapMetaHi = 13;
  localparam int unsigned CfgGcThreshold = 14;
  localparam int unsigned CfgReserve = 15;
  localparam int unsigned CfgBatchTimeout = 16;
  localparam int unsigned CfgTsPrescale = 17;
  localparam int unsigned CfgScrubPeriod = 18;
  localparam int unsigned CfgScrubAge = 19;
  localparam int unsigned CfgScrubCount = 20;
  localparam int unsigned CfgScrubScan = 21;
  localparam int unsigned CfgCkptPeriod = 22;
  localparam int unsigned CfgCkptOn = 23;
  localparam int unsigned CfgIndexW = $clog2(NumCfgWords);

  localparam logic [ApbDataW-1:0] AddrLoMask = '1;
  localparam logic [ApbDataW-1:0] AddrHiMask = ApbDataW'({AddrHiW{1'b1}});
  localparam logic [ApbDataW-1:0] LbCountMask = ApbDataW'({LbnW{1'b1}});
  localparam logic [ApbDataW-1:0] PbCountMask = ApbDataW'({PbnW{1'b1}});
  localparam logic [ApbDataW-1:0] TimerMask = ApbDataW'({TimerW{1'b1}});
  localparam logic [ApbDataW-1:0] TimestampMask = ApbDataW'({TimestampW{1'b1}});
  localparam logic [ApbDataW-1:0] ScrubCountMask = ApbDataW'({CountW{1'b1}});
  localparam logic [ApbDataW-1:0] ScrubScanMask = ApbDataW'({ScrubScanW{1'b1}});
  localparam logic [ApbDataW-1:0] CkptOnMask = 32'h0000_0001;
  localparam logic [ApbDataW-1:0] BatchTimeoutReset = 32'h0000_0100;
  localparam logic [ApbDataW-1:0] ScrubScanReset = 32'h0000_0010;
  localparam logic [ApbDataW-1:0] CfgMasks[NumCfgWords] = '{
      AddrLoMask,
      AddrHiMask,
      AddrLoMask,
      AddrHiMask,
      AddrLoMask,
      AddrHiMask,
      AddrLoMask,
      AddrHiMask,
      AddrLoMask,
      AddrHiMask,
      LbCountMask,
      PbCountMask,
      AddrLoMask,
      AddrHiMask,
      PbCountMask,
      PbCountMask,
      TimerMask,
      TimerMask,
      TimestampMask,
      TimestampMask,
      ScrubCountMask,
      ScrubScanMask,
      TimestampMask,
      CkptOnMask
  };
  localparam logic [ApbDataW-1:0] CfgResets[NumCfgWords] = '{
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      BatchTimeoutReset,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      ScrubScanReset,
      32'h0,
      32'h0
  };

  // Counters: cycles, then events, then one per clock enable
  localparam int unsigned NumEventCounters = 29;
  localparam int unsigned NumCounters = NumEventCounters + NumActivity;
  localparam int unsigned CountCycles = 0;
  localparam int unsigned CountLookups = 1;
  localparam int unsigned CountErrRsp = 2;
  localparam int unsigned CountBadSize = 3;
  localparam int unsigned CountBadRelease = 4;
  localparam int unsigned CountDescErr = 5;
  localparam int unsigned CountMemErr = 6;
  localparam int unsigned CountCacheHit = 7;
  localparam int unsigned CountCacheMiss = 8;
  localparam int unsigned CountEccCorr = 9;
  localparam int unsigned CountEccUncorr = 10;
  localparam int unsigned CountAxiErr = 11;
  localparam int unsigned CountDirtyLoss = 12;
  localparam int unsigned CountWrites = 13;
  localparam int unsigned CountHeapExhausted = 14;
  localparam int unsigned CountBadBlocks = 15;
  localparam int unsigned CountUnknownCpl = 16;
  localparam int unsigned CountReserveStalls = 17;
  localparam int unsigned CountFormats = 18;
  localparam int unsigned CountGcVictims = 19;
  localparam int unsigned CountGcRelocated = 20;
  localparam int unsigned CountReadUncorr = 21;
  localparam int unsigned CountScrubLbs = 22;
  localparam int unsigned CountScrubDropped = 23;
  localparam int unsigned CountCkpts = 24;
  localparam int unsigned CountCkptFails = 25;
  localparam int unsigned CountRecoveries = 26;
  localparam int unsigned CountRecoverFails = 27;
  localparam int unsigned CountDriveFulls = 28;
  localparam int unsigned CountActive = NumEventCounters;
  localparam int unsigned CountIndexW = $clog2(NumCounters);

  // Interrupt sources
  localparam int unsigned NumIrqs = 18;
  localparam int unsigned IrqReqErr = 0;
  localparam int unsigned IrqDescErr = 1;
  localparam int unsigned IrqMemErr = 2;
  localparam int unsigned IrqDirtyLoss = 3;
  localparam int unsigned IrqEccCorr = 4;
  localparam int unsigned IrqHeapErr = 5;
  localparam int unsigned IrqFlashErr = 6;
  localparam int unsigned IrqReserve = 7;
  localparam int unsigned IrqFormatDone = 8;
  localparam int unsigned IrqCkptDone = 9;
  localparam int unsigned IrqCkptFail = 10;
  localparam int unsigned IrqRecoverDone = 11;
  localparam int unsigned IrqRecoverFail = 12;
  localparam int unsigned IrqReadUncorr = 13;
  localparam int unsigned IrqDriveFull = 14;
  localparam int unsigned IrqCfgErr = 15;
  localparam int unsigned IrqWbStall = 16;
  localparam int unsigned IrqCountsLost = 17;
  localparam logic [NumIrqs-1:0] IrqMask = 18'h3_ffff;

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlCntClearBit = 1;

  localparam int unsigned CmdW = $bits(thb_cmd_t);

  localparam int unsigned StatusOnlineBit = 0;
  localparam int unsigned StatusFormatBusyBit = 1;
  localparam int unsigned StatusHostStallBit = 2;
  localparam int unsigned StatusCkptBusyBit = 3;
  localparam int unsigned StatusRecoverBusyBit = 4;
  localparam int unsigned StatusFlushBusyBit = 5;
  localparam int unsigned StatusGcBusyBit = 6;
  localparam int unsigned StatusScrubBusyBit = 7;
  localparam int unsigned StatusDriveFullBit = 8;
  localparam int unsigned StatusCfgErrBit = 9;
  localparam int unsigned StatusWbStallBit = 10;
  localparam int unsigned StatusWriteBusyBit = 11;
  localparam int unsigned StatusCountsLostBit = 12;

  // Image size and free-space check, in 4 KiB units and PBs
  localparam int unsigned FitUnitsW = 30;
  localparam int unsigned MetaCapW = 23;
  localparam int unsigned MinAboveReserve = 4;
  localparam logic [PbnW:0] MaxPbCount = (PbnW + 1)'((1 << PbnW) - CkptAnchors);

  localparam int unsigned IndexW = CfgIndexW > CountIndexW ? CfgIndexW : CountIndexW;

  typedef enum logic [2:0] {
    RegNone,
    RegReadOnly,
    RegCtrl,
    RegIrqStatus,
    RegIrqEnable,
    RegCfg,
    RegCounter,
    RegCmd
  } reg_kind_e;

  logic                                       enable_q;
  logic       [NumCfgWords-1:0][ApbDataW-1:0] cfg_word_q;
  logic       [NumCfgWords-1:0][ApbDataW-1:0] cfg_word_d;
  logic       [    NumIrqs-1:0]               irq_status_q;
  logic       [    NumIrqs-1:0]               irq_status_d;
  logic       [    NumIrqs-1:0]               irq_enable_q;
  logic       [    NumIrqs-1:0]               irq_enable_d;
  logic                                       irq_q;
  thb_cmd_t                                   cmd_q;
  thb_cmd_t                                   cmd_d;
  thb_cmd_t                                   cmd_prev_q;
  logic       [   CounterW-1:0]               count_q            [NumCounters];
  logic       [   CounterW-1:0]               count_d            [NumCounters];
  logic       [            1:0]               count_add          [NumCounters];
  logic       [NumCounters-1:0]               count_clear;

  thb_event_t                                 events_q;
  // The stall and lost levels are registered like the events, and their rises
  // raise WB_STALL and COUNTS_LOST
  logic                                       wb_stall_q;
  logic                                       wb_stall_seen_q;
  logic                                       counts_lost_q;
  logic                                       counts_lost_seen_q;
  logic       [NumActivity-1:0]               active_q;

  logic                                       format_running;
  logic                                       ckpt_running;
  logic                                       recover_running;
  logic                                       flush_running;
  logic                                       cmd_running;

  logic                                       setup;
  logic                                       access;
  logic       [      WordW-1:0]               word;
  reg_kind_e                                  kind;
  logic       [   ApbDataW-1:0]               read_value;
  logic       [  CfgIndexW-1:0]               cfg_index;
  logic       [CountIndexW-1:0]               count_index;
  thb_cmd_t                                   cmd_bits;
  logic                                       cmd_refused;
  logic                                       refused;

  logic                                       ready_q;
  logic                                       wait_q;
  logic       [   ApbDataW-1:0]               prdata_q;
  logic                                       pslverr_q;
  logic                                       write_q;
  reg_kind_e                                  write_kind_q;
  logic       [     IndexW-1:0]               write_index_q;

  logic                                       write;
  logic                                       cmd_write;
  logic                                       ctrl_write;
  logic                                       cmd_late_refused;
  logic                                       rebuild_cmd;
  logic                                       engines_busy;

  // Image size check
  logic       [       LbnW-1:0]               next_lb_count;
  logic       [       PbnW-1:0]               next_pb_count;
  logic       [      AddrW-1:0]               next_heap_size;
  logic       [     MetaCapW:0]               next_meta_lines;
  logic       [  FitUnitsW-1:0]               dir_units_q;
  logic       [  FitUnitsW-1:0]               heap_units_q;
  logic       [  FitUnitsW-1:0]               meta_units_q;
  logic       [  FitUnitsW-1:0]               block_units_q;
  logic                                       ckpt_on;
  logic       [       PbnW-1:0]               pb_count;
  logic       [       PbnW-1:0]               reserve;
  logic       [  FitUnitsW-1:0]               image_units;
  logic       [  FitUnitsW-1:0]               image_pbs;
  logic                                       image_fits;
  logic                                       lock;
  logic                                       fit_refused;
  logic                                       lock_q;
  logic                                       fit_refused_q;
  logic                                       cfg_refused_q;
  logic                                       cfg_err_q;
  logic                                       cfg_err_raised;

  // A command counts as running in the cycle of its pulse and the one after,
  // because the checkpoint unit raises flush busy only two cycles after the
  // pulse, and with the wait state the next setup phase falls in that gap
  assign format_running  = format_busy_i || cmd_q.format || cmd_prev_q.format;
  assign ckpt_running    = ckpt_busy_i || cmd_q.checkpoint || cmd_prev_q.checkpoint;
  assign recover_running = recover_busy_i || cmd_q.recover || cmd_prev_q.recover;
  assign flush_running   = flush_busy_i || cmd_q.flush || cmd_prev_q.flush;
  assign cmd_running     = format_running || ckpt_running || recover_running || flush_running;

  // A transfer whose setup phase fell in reset is decoded in its first access
  // cycle after reset and completes one cycle later, or two for a CMD write
  assign setup           = psel_i && !ready_q && !wait_q;
  assign access          = psel_i && penable_i && ready_q;
  assign word            = paddr_i[ApbAddrW-1:2];

  // Read views padded to a power of two
  logic [2**CfgIndexW-1:0][ApbDataW-1:0] cfg_read;
  logic [ApbDataW-1:0] count_read[2**CountIndexW];

  assign cfg_read = (2 ** CfgIndexW * ApbDataW)'(cfg_word_q);

  for (genvar i = 0; i < 2 ** CountIndexW; i++) begin : g_count_read
    if (i < NumCounters) begin : g_counter
      assign count_read[i] = count_q[i];
    end else begin : g_none
      assign count_read[i] = '0;
    end
  end

  // Address decode
  always_comb begin
    kind        = RegNone;
    read_value  = '0;
    cfg_index   = '0;
    count_index = '0;

    if (word == IdWord) begin
      kind       = RegReadOnly;
      read_value = IdValue;
    end else if (word == VersionWord) begin
      kind       = RegReadOnly;
      read_value = VersionValue;
    end else if (word == CtrlWord) begin
      kind       = RegCtrl;
      read_value = ApbDataW'(enable_q) << CtrlEnableBit;
    end else if (word == StatusWord) begin
      kind                             = RegReadOnly;
      read_value[StatusOnlineBit]      = enable_q && !format_running && !recover_running;
      read_value[StatusFormatBusyBit]  = format_running;
      read_value[StatusHostStallBit]   = host_stall_i;
      read_value[StatusCkptBusyBit]    = ckpt_running;
      read_value[StatusRecoverBusyBit] = recover_running;
      read_value[StatusFlushBusyBit]   = flush_running;
      read_value[StatusGcBusyBit]      = gc_busy_i;
      read_value[StatusScrubBusyBit]   = scrub_busy_i;
      read_value[StatusDriveFullBit]   = drive_full_i;
      read_value[StatusCfgErrBit]      = cfg_err_q;
      read_value[StatusWbStallBit]     = wb_stall_i;
      read_value[StatusWriteBusyBit]   = write_busy_i;
      read_value[StatusCountsLostBit]  = counts_lost_i;
    end else if (word == IrqStatusWord) begin
      kind       = RegIrqStatus;
      read_value = ApbDataW'(irq_status_q);
    end else if (word == IrqEnableWord) begin
      kind       = RegIrqEnable;
      read_value = ApbDataW'(irq_enable_q);
    end else if (word == CmdWord) begin
      kind = RegCmd;
    end else if (word == FreePbsWord) begin
      kind       = RegReadOnly;
      read_value = ApbDataW'(free_count_i);
    end else if (word == CkptGenWord) begin
      kind       = RegReadOnly;
      read_value = ApbDataW'(ckpt_gen_i);
    end else if (word >= CfgWord && word < CfgWord + WordW'(NumCfgEarly)) begin
      kind       = RegCfg;
      cfg_index  = CfgIndexW'(word - CfgWord);
      read_value = cfg_read[cfg_index];
    end else if (word >= CfgLateWord && word < CfgLateWord + WordW'(NumCfgLate)) begin
      kind       = RegCfg;
      cfg_index  = CfgIndexW'(NumCfgEarly) + CfgIndexW'(word - CfgLateWord);
      read_value = cfg_read[cfg_index];
    end else if (word >= EventWord && word < EventWord + WordW'(NumEventCounters)) begin
      kind        = RegCounter;
      count_index = CountIndexW'(word - EventWord);
      read_value  = count_read[count_index];
    end else if (word >= ActiveWord && word < ActiveWord + WordW'(NumActivity)) begin
      kind        = RegCounter;
      count_index = CountIndexW'(CountActive) + CountIndexW'(word - ActiveWord);
      read_value  = count_read[count_index];
    end
  end

  // Command rules, which a write of 0 never breaks. Format and recovery also
  // need the block quiet, because they rebuild the tables under the engines.
  assign cmd_bits = thb_cmd_t'(pwdata_i[CmdW-1:0]);
  assign rebuild_cmd = cmd_bits.format || cmd_bits.recover;
  assign engines_busy = gc_busy_i || scrub_busy_i || write_busy_i;

  always_comb begin
    cmd_refused = 1'b0;
    if (cmd_bits != '0) begin
      cmd_refused = !$onehot(cmd_bits) || cmd_running ||
          (rebuild_cmd && (enable_q || engines_busy));
    end
  end

  // Writes that put the configuration to use: ENABLE from 0 to 1, FORMAT and
  // RECOVER. With checkpoints on they are refused while the image is over
  // 1,024 PBs, the pool has no room for two images and the spare beyond the
  // reserve, or the anchors would have no PBN.
  assign lock = pwrite_i && ((kind == RegCtrl && pwdata_i[CtrlEnableBit] && !enable_q) ||
                             (kind == RegCmd && (cmd_bits.format || cmd_bits.recover)));
  assign fit_refused = lock && !image_fits;

  always_comb begin
    refused = 1'b0;
    if (kind == RegNone) begin
      refused = 1'b1;
    end else if (pwrite_i) begin
      refused = (kind == RegReadOnly) || (pstrb_i != 4'hf) || (kind == RegCfg && enable_q) ||
          (kind == RegCmd && cmd_refused) || fit_refused;
    end
  end

  // Setup phase: read data, error and the write target
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      wait_q        <= 1'b0;
      prdata_q      <= '0;
      pslverr_q     <= 1'b0;
      write_q       <= 1'b0;
      write_kind_q  <= RegNone;
      write_index_q <= '0;
      lock_q        <= 1'b0;
      fit_refused_q <= 1'b0;
    end else begin
      ready_q <= (setup && !(pwrite_i && kind == RegCmd)) || wait_q;
      wait_q  <= setup && pwrite_i && kind == RegCmd;
      if (setup) begin
        prdata_q      <= (refused || pwrite_i) ? '0 : read_value;
        pslverr_q     <= refused;
        write_q       <= pwrite_i && !refused;
        write_kind_q  <= kind;
        write_index_q <= (kind == RegCfg) ? IndexW'(cfg_index) : IndexW'(count_index);
        lock_q        <= lock;
        fit_refused_q <= fit_refused;
      end else if (wait_q) begin
        pslverr_q <= pslverr_q || cmd_late_refused;
        write_q   <= 1'b0;
      end else begin
        prdata_q      <= '0;
        pslverr_q     <= 1'b0;
        write_q       <= 1'b0;
        lock_q        <= 1'b0;
        fit_refused_q <= 1'b0;
      end
    end
  end

  // A checkpoint can start on its own between the setup and the access phase
  // of a CMD write, so the running check is made again in the wait state and
  // its error is answered from pslverr_q in the cycle after.
  assign cmd_late_refused = wait_q && write_q && cmd_bits != '0 &&
      (cmd_running || (rebuild_cmd && engines_busy));

  assign pready_o = ready_q;
  assign prdata_o = prdata_q;
  assign pslverr_o = pslverr_q;

  // Access phase writes
  assign write = access && write_q;
  assign cmd_write = wait_q && write_q && !cmd_late_refused;
  assign ctrl_write = write && (write_kind_q == RegCtrl);

  always_comb begin
    for (int i = 0; i < NumCfgWords; i++) begin
      cfg_word_d[i] = cfg_word_q[i];
      if (write && write_kind_q == RegCfg && write_index_q == IndexW'(i)) begin
        cfg_word_d[i] = pwdata_i & CfgMasks[i];
      end
    end
  end

  // The command bits were checked in the setup phase and APB holds pwdata_i
  // into the access phase
  always_comb begin
    cmd_d = '0;
    if (cmd_write) begin
      cmd_d = cmd_bits;
    end
  end

  always_comb begin
    count_clear = '0;
    if (ctrl_write && pwdata_i[CtrlCntClearBit]) begin
      count_clear = '1;
    end
    for (int i = 0; i < NumCounters; i++) begin
      if (write && write_kind_q == RegCounter && write_index_q == IndexW'(i)) begin
        count_clear[i] = 1'b1;
      end
    end
  end

  // Interrupts; an event beats a clear of the same bit
  always_comb begin
    logic [NumIrqs-1:0] raised;
    raised                 = '0;
    raised[IrqReqErr]      = events_q.fe_err_rsp || events_q.bad_size || events_q.bad_release;
    raised[IrqDescErr]     = events_q.desc_err;
    raised[IrqMemErr]      = events_q.mem_err || events_q.ecc_uncorrected || events_q.axi_err;
    raised[IrqDirtyLoss]   = events_q.dirty_loss;
    raised[IrqEccCorr]     = events_q.ecc_corrected;
    raised[IrqHeapErr]     = events_q.heap_exhausted;
    raised[IrqFlashErr]    = events_q.bad_block || events_q.flash_unknown_cpl;
    raised[IrqReserve]     = events_q.reserve_stall;
    raised[IrqFormatDone]  = events_q.format_done;
    raised[IrqCkptDone]    = events_q.ckpt_done;
    raised[IrqCkptFail]    = events_q.ckpt_fail;
    raised[IrqRecoverDone] = events_q.recover_done;
    raised[IrqRecoverFail] = events_q.recover_fail;
    raised[IrqReadUncorr]  = events_q.read_uncorrectable;
    raised[IrqDriveFull]   = events_q.drive_full;
    raised[IrqCfgErr]      = cfg_err_raised;
    raised[IrqWbStall]     = wb_stall_q && !wb_stall_seen_q;
    raised[IrqCountsLost]  = counts_lost_q && !counts_lost_seen_q;

    irq_status_d           = irq_status_q;
    if (write && write_kind_q == RegIrqStatus) begin
      irq_status_d = irq_status_q & ~pwdata_i[NumIrqs-1:0];
    end
    irq_status_d = irq_status_d | raised;

    irq_enable_d = irq_enable_q;
    if (write && write_kind_q == RegIrqEnable) begin
      irq_enable_d = pwdata_i[NumIrqs-1:0] & IrqMask;
    end
  end

  // Counter increments
  always_comb begin
    count_add                     = '{default: '0};
    count_add[CountCycles]        = 2'd1;
    count_add[CountLookups]       = {1'b0, events_q.lookup_done};
    count_add[CountErrRsp]        = 2'(events_q.fe_err_rsp) + 2'(events_q.lookup_err_rsp);
    count_add[CountBadSize]       = {1'b0, events_q.bad_size};
    count_add[CountBadRelease]    = {1'b0, events_q.bad_release};
    count_add[CountDescErr]       = {1'b0, events_q.desc_err};
    count_add[CountMemErr]        = {1'b0, events_q.mem_err};
    count_add[CountCacheHit]      = {1'b0, events_q.cache_hit};
    count_add[CountCacheMiss]     = {1'b0, events_q.cache_miss};
    count_add[CountEccCorr]       = {1'b0, events_q.ecc_corrected};
    count_add[CountEccUncorr]     = {1'b0, events_q.ecc_uncorrected};
    count_add[CountAxiErr]        = {1'b0, events_q.axi_err};
    count_add[CountDirtyLoss]     = {1'b0, events_q.dirty_loss};
    count_add[CountWrites]        = {1'b0, events_q.write_done};
    count_add[CountHeapExhausted] = {1'b0, events_q.heap_exhausted};
    count_add[CountBadBlocks]     = {1'b0, events_q.bad_block};
    count_add[CountUnknownCpl]    = {1'b0, events_q.flash_unknown_cpl};
    count_add[CountReserveStalls] = {1'b0, events_q.reserve_stall};
    count_add[CountFormats]       = {1'b0, events_q.format_done};
    count_add[CountGcVictims]     = {1'b0, events_q.gc_victim_done};
    count_add[CountGcRelocated]   = {1'b0, events_q.gc_relocated};
    count_add[CountReadUncorr]    = {1'b0, events_q.read_uncorrectable};
    count_add[CountScrubLbs]      = {1'b0, events_q.scrub_lb_done};
    count_add[CountScrubDropped]  = {1'b0, events_q.scrub_dropped};
    count_add[CountCkpts]         = {1'b0, events_q.ckpt_done};
    count_add[CountCkptFails]     = {1'b0, events_q.ckpt_fail};
    count_add[CountRecoveries]    = {1'b0, events_q.recover_done};
    count_add[CountRecoverFails]  = {1'b0, events_q.recover_fail};
    count_add[CountDriveFulls]    = {1'b0, events_q.drive_full};
    for (int unit = 0; unit < NumActivity; unit++) begin
      count_add[CountActive+unit] = {1'b0, active_q[unit]};
    end

    for (int i = 0; i < NumCounters; i++) begin
      count_d[i] = (count_clear[i] ? '0 : count_q[i]) + CounterW'(count_add[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      for (int i = 0; i < NumCfgWords; i++) begin
        cfg_word_q[i] <= CfgResets[i];
      end
      cmd_q              <= '0;
      cmd_prev_q         <= '0;
      irq_status_q       <= '0;
      irq_enable_q       <= '0;
      irq_q              <= 1'b0;
      count_q            <= '{default: '0};
      events_q           <= '0;
      active_q           <= '0;
      cfg_refused_q      <= 1'b0;
      cfg_err_q          <= 1'b0;
      wb_stall_q         <= 1'b0;
      wb_stall_seen_q    <= 1'b0;
      counts_lost_q      <= 1'b0;
      counts_lost_seen_q <= 1'b0;
    end else begin
      if (ctrl_write) begin
        enable_q <= pwdata_i[CtrlEnableBit];
      end
      cfg_word_q         <= cfg_word_d;
      cmd_q              <= cmd_d;
      cmd_prev_q         <= cmd_q;
      irq_status_q       <= irq_status_d;
      irq_enable_q       <= irq_enable_d;
      irq_q              <= |(irq_status_d & irq_enable_d);
      count_q            <= count_d;
      events_q           <= events_i;
      active_q           <= unit_active_i;
      cfg_refused_q      <= cfg_refused_i;
      wb_stall_q         <= wb_stall_i;
      wb_stall_seen_q    <= wb_stall_q;
      counts_lost_q      <= counts_lost_i;
      counts_lost_seen_q <= counts_lost_q;
      if (cfg_err_raised) begin
        cfg_err_q <= 1'b1;
      end else if ((write || cmd_write) && lock_q) begin
        cfg_err_q <= 1'b0;
      end
    end
  end

  assign cfg_err_raised = (access && fit_refused_q) || cfg_refused_q;

  // ---------------------------------------------------------------------------
  // Image size check
  // ---------------------------------------------------------------------------
  // The region sizes are registered from the next configuration, so a write
  // in the access phase just before a setup phase is already counted there.
  assign next_lb_count = cfg_word_d[CfgLbCount][LbnW-1:0];
  assign next_pb_count = cfg_word_d[CfgPbCount][PbnW-1:0];
  assign next_heap_size = {cfg_word_d[CfgHeapSizeHi][AddrHiW-1:0], cfg_word_d[CfgHeapSizeLo]};
  assign next_meta_lines = next_heap_size[AddrW-1:13+MetaCapW] != '0 ?
      (MetaCapW + 1)'(1 << MetaCapW) : (MetaCapW + 1)'(next_heap_size[13+:MetaCapW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_units_q   <= '0;
      heap_units_q  <= '0;
      meta_units_q  <= '0;
      block_units_q <= '0;
    end else begin
      dir_units_q   <= FitUnitsW'((32'(next_lb_count) + 32'd1023) >> 10);
      heap_units_q  <= FitUnitsW'((41'(next_heap_size) + 41'd4095) >> 12);
      meta_units_q  <= FitUnitsW'((32'(next_meta_lines) + 32'd63) >> 6);
      block_units_q <= FitUnitsW'((32'(next_pb_count) + 32'd127) >> 7);

    end
  end

  assign image_units = dir_units_q + heap_units_q + meta_units_q + block_units_q;
  assign ckpt_on = cfg_word_q[CfgCkptOn][0];
  assign pb_count = cfg_word_q[CfgPbCount][PbnW-1:0];
  assign reserve = cfg_word_q[CfgReserve][PbnW-1:0];
  assign image_pbs = (image_units + FitUnitsW'(1023)) >> 10;
  assign image_fits = !ckpt_on || (image_pbs <= FitUnitsW'(CkptImagePbsMax) &&
      (FitUnitsW + 1)'(pb_count) >= (FitUnitsW + 1)'(reserve) + (FitUnitsW + 1)'(MinAboveReserve) +
      {image_pbs, 1'b1} && {1'b0, pb_count} <= MaxPbCount);

  assign irq_o = irq_q;

  // Configuration out
  always_comb begin
    cfg_o                = '0;
    cfg_o.enable         = enable_q;
    cfg_o.dir_base       = {cfg_word_q[CfgDirHi][AddrHiW-1:0], cfg_word_q[CfgDirLo]};
    cfg_o.heap_base      = {cfg_word_q[CfgHeapHi][AddrHiW-1:0], cfg_word_q[CfgHeapLo]};
    cfg_o.heap_size      = {cfg_word_q[CfgHeapSizeHi][AddrHiW-1:0], cfg_word_q[CfgHeapSizeLo]};
    cfg_o.block_base     = {cfg_word_q[CfgBlockHi][AddrHiW-1:0], cfg_word_q[CfgBlockLo]};
    cfg_o.ckpt_base      = {cfg_word_q[CfgCkptHi][AddrHiW-1:0], cfg_word_q[CfgCkptLo]};
    cfg_o.lb_count       = cfg_word_q[CfgLbCount][LbnW-1:0];
    cfg_o.pb_count       = cfg_word_q[CfgPbCount][PbnW-1:0];
    cfg_o.heap_meta_base = {cfg_word_q[CfgHeapMetaHi][AddrHiW-1:0], cfg_word_q[CfgHeapMetaLo]};
    cfg_o.gc_threshold   = cfg_word_q[CfgGcThreshold][PbnW-1:0];
    cfg_o.reserve        = cfg_word_q[CfgReserve][PbnW-1:0];
    cfg_o.batch_timeout  = cfg_word_q[CfgBatchTimeout][TimerW-1:0];
    cfg_o.ts_prescale    = cfg_word_q[CfgTsPrescale][TimerW-1:0];
    cfg_o.scrub_period   = cfg_word_q[CfgScrubPeriod][TimestampW-1:0];
    cfg_o.scrub_age      = cfg_word_q[CfgScrubAge][TimestampW-1:0];
    cfg_o.scrub_count    = cfg_word_q[CfgScrubCount][CountW-1:0];
    cfg_o.scrub_scan     = cfg_word_q[CfgScrubScan][ScrubScanW-1:0];
    cfg_o.ckpt_period    = cfg_word_q[CfgCkptPeriod][TimestampW-1:0];
    cfg_o.ckpt_on        = ckpt_on;
    cfg_o.ckpt_pbs       = ckpt_on ? PbnW'(image_pbs) : '0;
  end

  assign cmd_o = cmd_q;

  // Assertions
  `THB_ASSERT_KNOWN(psel_known, psel_i)
  `THB_ASSERT_KNOWN(events_known, events_i)
  `THB_ASSERT_KNOWN(active_known, unit_active_i)
  `THB_ASSERT_KNOWN(busy_known, {format_busy_i, ckpt_busy_i, recover_busy_i, flush_busy_i})
  `THB_ASSERT_KNOWN(engines_known, {gc_busy_i, scrub_busy_i, write_busy_i})
  `THB_ASSERT(apb_enable_in_transfer, penable_i |-> psel_i)
  `THB_ASSERT_PAST(apb_access_follows_setup, setup |=> psel_i && penable_i && $stable(paddr_i)
                                             && $stable(pwrite_i))
  `THB_ASSERT_PAST(apb_write_data_stable, setup && pwrite_i |=> $stable(pwdata_i) && $stable
                                          (pstrb_i))
  `THB_ASSERT(apb_wait_held, wait_q |-> psel_i && penable_i && !pready_o)
  `THB_ASSERT(wait_only_for_cmd, wait_q |-> write_kind_q == RegCmd)
  `THB_ASSERT(irq_matches_registers, irq_o == |(irq_status_q & irq_enable_q))
  `THB_ASSERT_PAST(cfg_locked_while_enabled, enable_q |=> $stable(cfg_word_q))
  `THB_ASSERT_PAST(refused_write_changes_nothing, access && pwrite_i && pslverr_o |=> $stable
                                                  (cfg_word_q) && $stable(irq_enable_q)
                                                  && cmd_q == '0)
  `THB_ASSERT_PAST(
      cmd_refused_while_running,
      setup && pwrite_i && kind == RegCmd && cmd_running && cmd_bits != '0 |=> ##1 pslverr_o)
  `THB_ASSERT(cmd_one_at_a_time, $onehot0(cmd_q))
  `THB_ASSERT_PAST(cmd_pulse_one_cycle, cmd_q != '0 |=> cmd_q == '0)
  `THB_ASSERT_PAST(cmd_not_while_running, cmd_q != '0 |-> !$past(cmd_running))
  `THB_ASSERT(format_recover_only_offline, cmd_q.format || cmd_q.recover |-> !enable_q)
  `THB_COVER(cmd_refused_late, cmd_late_refused && !pslverr_q)
  `THB_COVER(cmd_refused_busy, setup && pwrite_i && kind == RegCmd && cmd_running && cmd_bits != '0)
  `THB_COVER(
      rebuild_refused_busy,
      setup && pwrite_i && kind == RegCmd && rebuild_cmd && engines_busy && !enable_q && !cmd_running)
  `THB_COVER(checkpoint_while_enabled, cmd_q.checkpoint && enable_q)
  `THB_COVER(flush_while_enabled, cmd_q.flush && enable_q)
  `THB_COVER(locked_write_refused, setup && pwrite_i && kind == RegCfg && enable_q)
  `THB_COVER(event_beats_clear, write && write_kind_q == RegIrqStatus && (events_q != '0))
  `THB_COVER(image_refused, access && fit_refused_q)
  `THB_COVER(refusal_meets_clear, cfg_refused_q && write && lock_q)

  // pprot_i is ignored by design
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

endmodule
