// Data banks and the S3 to S5 stages
//
// S3 reads the one bank that holds the operation's line, S4 selects that bank,
// decodes SECDED and merges the write data, and S5 encodes and writes the bank,
// feeds the write-back buffer and registers the response. S2 holds every read back until
// the earlier writes of its line have landed, so no stage needs a bypass. An
// uncorrectable error on a line read in place invalidates it from S4, through a
// register that also kills the operations behind it on the same line.
module thb_dcache_data
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic clk_free_i,
    input logic rst_ni,

    // From S2
    input logic         issue_i,
    input thb_dc_exec_t issue_op_i,

    // Stage contents for the S2 hazard checks
    output logic        s3_valid_o,
    output thb_dc_loc_t s3_loc_o,
    output logic        s4_valid_o,
    output thb_dc_loc_t s4_loc_o,
    output logic        s5_valid_o,

    // S4 invalidation, registered
    output logic        inval_o,
    output thb_dc_set_t inval_set_o,
    output thb_dc_way_t inval_way_o,

    // Write-back buffer
    output logic             wb_fill_o,
    output logic [WbIdW-1:0] wb_fill_idx_o,
    output logic [LineW-1:0] wb_fill_data_o,
    output logic             wb_drop_o,
    output logic [WbIdW-1:0] wb_drop_idx_o,

    // Barrier response from the flush and invalidate engine
    input logic                                barrier_rsp_i,
    input logic              [    ClientW-1:0] barrier_client_i,
    input logic              [CacheReqIdW-1:0] barrier_id_i,
    input thb_cache_status_e                   barrier_status_i,

    output logic           [NumCacheClients-1:0] rsp_valid_o,
    output thb_cache_rsp_t                       rsp_o,

    // Events
    output logic ecc_corrected_o,
    output logic ecc_uncorrected_o,
    output logic dirty_loss_o,
    output logic mem_err_o,
    output logic flush_loss_o
);

  `include "thb_assert.svh"

  localparam int unsigned CheckW = EccW;

  // Check bits sit in a 256 x 32 macro per bank, 11 bits used. As flops the
  // sixteen arrays would take 45,056 registers and their clock load.
  localparam int unsigned CheckRamW = 32;


  logic                                                s3_valid_q;
  thb_dc_exec_t                                        s3_q;
  logic                                                s4_valid_q;
  thb_dc_exec_t                                        s4_q;
  logic                                                s4_killed_q;
  logic                                                s4_killed;
  logic                                                s5_valid_q;
  // S5 has no use for the flags that only steer S2 to S4
  // verilator lint_off UNUSEDSIGNAL
  thb_dc_exec_t                                        s5_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                s5_single_q;
  logic                                                s5_double_q;
  logic              [          LineW-1:0]             s5_line_q;


  logic              [NumCacheClients-1:0]             rsp_valid_q;
  thb_cache_rsp_t                                      rsp_q;
  logic                                                ecc_corrected_q;
  logic                                                ecc_uncorrected_q;
  logic                                                dirty_loss_q;
  logic                                                mem_err_q;
  logic                                                flush_loss_q;

  // Banks
  logic              [       NumBanks-1:0]             bank_en;
  logic              [       NumBanks-1:0]             bank_we;
  logic              [       NumBanks-1:0][  RowW-1:0] bank_addr;
  logic              [       NumBanks-1:0][ LineW-1:0] bank_line;
  logic              [       NumBanks-1:0][CheckW-1:0] bank_check;

  // S4
  logic              [          LineW-1:0]             s4_raw_line;
  logic              [         CheckW-1:0]             s4_raw_check;
  logic              [          LineW-1:0]             s4_corrected;
  logic                                                s4_single;
  logic                                                s4_double;
  logic                                                s4_checked;
  logic                                                s4_due;
  logic              [          LineW-1:0]             s4_kept;
  logic                                                s4_inval;

  // Invalidation of the previous cycle
  logic                                                inval_q;
  thb_dc_set_t                                         inval_set_q;
  thb_dc_way_t                                         inval_way_q;

  // S5
  logic              [         CheckW-1:0]             s5_new_check;
  logic              [         CheckW-1:0]             s5_old_check;
  logic                                                s5_keep_old;
  logic                                                s5_bank_taken;
  logic              [          LineW-1:0]             s5_write_line;
  logic              [         CheckW-1:0]             s5_write_check;
  logic                                                s5_write;
  logic                                                s5_cas_ok;
  logic                                                s5_error;
  logic              [               31:0]             s5_old_word;
  thb_cache_status_e                                   s5_status;

  // Kills by the last invalidation
  logic                                                s3_killed;
  logic                                                s4_killed_now;

  assign s3_valid_o = s3_valid_q;
  assign s3_loc_o = '{
          set: s3_q.set,
          way: s3_q.way,
          bank_read: s3_q.bank_read,
          in_place: s3_q.in_place,
          modifies:
          (
          s3_q.write == WriteLine
          ) || (
          (s3_q.write == WriteMerge) && (s3_q.op inside {CacheWriteMask, CacheCas})
          )
      };
  assign s4_valid_o = s4_valid_q;
  assign s4_loc_o = '{
          set: s4_q.set,
          way: s4_q.way,
          bank_read: s4_q.bank_read,
          in_place: s4_q.in_place,
          modifies:
          (
          s4_q.write == WriteLine
          ) || (
          (s4_q.write == WriteMerge) && (s4_q.op inside {CacheWriteMask, CacheCas})
          )
      };
  assign s5_valid_o = s5_valid_q;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= issue_i;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // Loaded in every cycle, so the late S2 advance reaches only the valid flop
    s3_q <= issue_op_i;
    if (s3_valid_q) begin
      s4_q        <= s3_q;
      s4_killed_q <= s3_killed;
    end
    if (s4_valid_q) begin
      s5_q        <= s4_q;
      s5_q.data   <= s4_kept;
      s5_single_q <= s4_checked && s4_single;
      s5_double_q <= s4_due;
      s5_line_q   <= s4_corrected;
    end
  end

  // ---------------------------------------------------------------------------
  // S3 read and S5 write
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic                        read;
    logic                        write;
    logic [       CheckRamW-1:0] check_read;
    // verilator lint_off UNUSEDSIGNAL
    // Spare columns of the check macro
    logic [CheckRamW-CheckW-1:0] check_spare;
    // verilator lint_on UNUSEDSIGNAL

    assign read = s3_valid_q && s3_q.bank_read && (dc_bank(s3_q.set, s3_q.way) == BankW'(bank));
    assign write = s5_write && (dc_bank(s5_q.set, s5_q.way) == BankW'(bank));

    assign bank_en[bank] = read || write;
    assign bank_we[bank] = write;
    assign bank_addr[bank] = write ? s5_q.set[RowW-1:0] : s3_q.set[RowW-1:0];

    thb_ram_sp #(
        .Depth(BankDepth),
        .Width(LineW)
    ) u_line (
        .clk_i,
        .en_i   (bank_en[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(s5_write_line),
        .rdata_o(bank_line[bank])
    );

    thb_ram_sp #(
        .Depth(BankDepth),
        .Width(CheckRamW)
    ) u_check (
        .clk_i,
        .en_i   (bank_en[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(CheckRamW'(s5_write_check)),
        .rdata_o(check_read)
    );

    assign bank_check[bank] = check_read[CheckW-1:0];
    assign check_spare      = check_read[CheckRamW-1:CheckW];

    `THB_ASSERT(read_write_apart, !(read && write))
  end

  // ---------------------------------------------------------------------------
  // S4 decode
  // ---------------------------------------------------------------------------
  assign s4_raw_line  = bank_line[dc_bank(s4_q.set, s4_q.way)];
  assign s4_raw_check = bank_check[dc_bank(s4_q.set, s4_q.way)];

  thb_secded_dec u_decode (
      .data_i  (s4_raw_line),
      .check_i (s4_raw_check),
      .data_o  (s4_corrected),
      .single_o(s4_single),
      .double_o(s4_double)
  );

  assign s4_checked = s4_valid_q && s4_q.bank_read;
  assign s4_due     = (s4_checked && s4_double) ||
      (s4_valid_q && s4_q.bank_read && s4_q.in_place && s4_killed);

  // Invalidate a line read in place, unless an older error already did
  assign s4_inval = s4_checked && s4_q.in_place && s4_double && !s4_killed;

  // The state flags take the invalidation a cycle late, to keep the bank
  // select and syndrome away from them. S2 sees it through the read bypass,
  // and the operations that S2 passed on meanwhile are killed here instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_q <= 1'b0;
    end else begin
      inval_q <= s4_inval;
    end
  end

  always_ff @(posedge clk_i) begin
    inval_set_q <= s4_q.set;
    inval_way_q <= s4_q.way;
  end

  assign inval_o = inval_q;
  assign inval_set_o = inval_set_q;
  assign inval_way_o = inval_way_q;

  // An operation was in S2 when the line was invalidated from S4, or in S3
  assign s3_killed = inval_q && s3_valid_q && (s3_q.set == inval_set_q) && (s3_q.way == inval_way_q);
  assign s4_killed_now = inval_q && (s4_q.set == inval_set_q) && (s4_q.way == inval_way_q);
  assign s4_killed = s4_killed_q || s4_killed_now;

  // The line that S5 writes is merged here, a CAS with its swap done, so that
  // S5 starts its encoders from flops. S5 reads the old line from s5_line_q.
  always_comb begin
    s4_kept = s4_corrected;
    if (s4_q.write == WriteLine) begin
      s4_kept = s4_q.data;
    end else if (s4_q.op == CacheWriteMask) begin
      for (int unsigned byte_idx = 0; byte_idx < LineBytes; byte_idx++) begin
        if (s4_q.byte_en[byte_idx]) begin
          s4_kept[8*byte_idx+:8] = s4_q.data[8*byte_idx+:8];
        end
      end
    end else if (s4_q.op == CacheCas) begin
      s4_kept[32*s4_q.cas_word+:32] = s4_q.cas_new;
    end
  end

  // ---------------------------------------------------------------------------
  // S5 compare, encode and write
  // ---------------------------------------------------------------------------
  assign s5_old_word = s5_line_q[32*s5_q.cas_word+:32];
  assign s5_cas_ok   = !s5_double_q && (s5_old_word == s5_q.cas_expect);

  // The new line and the old one are encoded side by side, so the word compare
  // of a CAS runs beside the encoders instead of before them. A CAS that does
  // not match writes the old line back, and only when it was corrected.
  thb_secded_enc u_encode_new (
      .data_i (s5_q.data),
      .check_o(s5_new_check)
  );

  thb_secded_enc u_encode_old (
      .data_i (s5_line_q),
      .check_o(s5_old_check)
  );

  // A corrected line from a plain read is written back only when S3 does not
  // read the same bank in this cycle. S2 does not stall reads behind reads, so
  // the write-back yields, and the next read of the line corrects it again.
  assign s5_bank_taken = s3_valid_q && s3_q.bank_read && (dc_bank(
      s3_q.set, s3_q.way
  ) == dc_bank(
      s5_q.set, s5_q.way
  ));

  assign s5_keep_old = (s5_q.write == WriteMerge) && (s5_q.op == CacheCas) && !s5_cas_ok;
  assign s5_write_line = s5_keep_old ? s5_line_q : s5_q.data;
  assign s5_write_check = s5_keep_old ? s5_old_check : s5_new_check;

  always_comb begin
    s5_write = 1'b0;
    if (s5_valid_q) begin
      case (s5_q.write)
        WriteMerge: begin
          case (s5_q.op)
            CacheWriteMask: s5_write = !s5_double_q;
            CacheCas:       s5_write = !s5_double_q && (s5_cas_ok || s5_single_q);
            default:        s5_write = !s5_double_q && s5_single_q && !s5_bank_taken;
          endcase
        end
        WriteLine: s5_write = 1'b1;
        default: begin
        end
      endcase
    end
  end

  // Evicted line into the write-back buffer
  assign wb_fill_o      = s5_valid_q && s5_q.wb_push && !s5_double_q;
  assign wb_fill_idx_o  = s5_q.wb_slot;
  assign wb_fill_data_o = s5_line_q;
  assign wb_drop_o      = s5_valid_q && s5_q.wb_push && s5_double_q;
  assign wb_drop_idx_o  = s5_q.wb_slot;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign s5_error       = s5_q.status != CacheOk;
  assign s5_status      = s5_error ? s5_q.status : (s5_double_q ? CacheErrEcc : CacheOk);

  // The response and event pulses run on the free clock, so that the gate can
  // shut in the cycle after S5 and still see them fall
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (s5_valid_q && s5_q.respond) begin
        rsp_valid_q[s5_q.client] <= 1'b1;
      end
      if (barrier_rsp_i) begin
        rsp_valid_q[barrier_client_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (barrier_rsp_i) begin
      rsp_q.id     <= barrier_id_i;
      rsp_q.status <= barrier_status_i;
      rsp_q.cas_ok <= 1'b0;
      rsp_q.data   <= '0;
    end else if (s5_valid_q && s5_q.respond) begin
      rsp_q.id <= s5_q.id;
      rsp_q.status <= s5_status;
      rsp_q.cas_ok <= (s5_status == CacheOk) && (s5_q.op == CacheCas) && s5_cas_ok;
      rsp_q.data   <= ((s5_status == CacheOk) && ((s5_q.op == CacheRead) || (s5_q.op == CacheCas)))
          ? s5_line_q : '0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_q   <= 1'b0;
      ecc_uncorrected_q <= 1'b0;
      dirty_loss_q      <= 1'b0;
      mem_err_q         <= 1'b0;
      flush_loss_q      <= 1'b0;
    end else begin
      ecc_corrected_q <= s4_checked && s4_single && !(s4_q.in_place && s4_killed);
      ecc_uncorrected_q <= s4_checked && s4_double;
      dirty_loss_q      <= s4_checked && s4_double &&
          ((s4_inval && s4_q.was_dirty) || (!s4_q.in_place && s4_q.wb_push));
      mem_err_q         <= (s5_valid_q && s5_q.respond && (s5_status != CacheOk)) ||
          (barrier_rsp_i && (barrier_status_i != CacheOk));
      flush_loss_q <= s4_checked && s4_q.flush && s4_double;
    end
  end

  assign ecc_corrected_o   = ecc_corrected_q;
  assign ecc_uncorrected_o = ecc_uncorrected_q;
  assign dirty_loss_o      = dirty_loss_q;
  assign mem_err_o         = mem_err_q;
  assign flush_loss_o      = flush_loss_q;

  // Assertions
  `THB_ASSERT(one_response, $onehot0(rsp_valid_q))
  `THB_ASSERT(barrier_response_alone, barrier_rsp_i |-> !(s5_valid_q && s5_q.respond))
  `THB_ASSERT(one_bank_read, $onehot0(bank_en & ~bank_we))
  `THB_ASSERT(one_bank_write, $onehot0(bank_we))
  `THB_ASSERT(client_in_range, s5_valid_q && s5_q.respond |-> 32'(s5_q.client) < NumCacheClients)
  `THB_ASSERT_KNOWN(decode_known, s4_checked ? {s4_single, s4_double} : 2'b00)

endmodule
