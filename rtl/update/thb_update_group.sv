// Group registers of the update engine
//
// The LB, the lock, the old and new directory entries with their classes and
// places, the outstanding cache requests, the group's result and its error
// events. The sequencer in the parent decides, and this unit records what each
// state learned. The lock request, the count of outstanding cache requests and
// the write error run on the free clock and take the lock and cache ports
// directly, because handshakes and write answers that change only them come
// while the engine's clock is off. The other responses and the grant arrive
// here a cycle after their ports.
module thb_update_group
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic clk_free_i,
    input logic rst_ni,

    // dir_base, heap_base and heap_size only
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TimestampW-1:0] timestamp_i,
    input thb_upd_state_e state_i,
    input logic take_first_i,
    // lpn, stream and scrub_dir only
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_upd_lu_t upd_lu_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic excl_req_ready_i,
    input logic excl_gnt_i,
    input logic excl_rel_i,
    input logic creq_sent_i,
    input logic fetch_take_i,
    input logic rsp_valid_i,
    // data, status and cas_ok only
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_cache_rsp_t rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rsp_dir_i,
    input logic rsp_fetch_i,
    input logic write_err_i,
    input logic rsp_cas_i,
    input logic rsp_err_i,

    input logic dec_maps_done_i,
    input logic [SizeClassW-1:0] old_class_i,
    input logic [SizeClassW-1:0] desc_class_i,
    input logic alloc_rsp_valid_i,
    input thb_heap_alloc_rsp_t alloc_rsp_i,
    input logic fail_set_i,
    input thb_upd_result_e fail_result_i,
    input logic write_done_i,

    output thb_event_t events_o,
    output logic err_pending_o,
    output logic [LbnW-1:0] lbn_o,
    output thb_stream_e stream_o,
    output logic [DirEntryW-1:0] scrub_dir_o,
    output logic [TimestampW-1:0] stamp_o,
    output logic excl_pending_o,
    output logic granted_o,
    output thb_upd_result_e result_o,
    output logic aborted_o,
    output logic [DirEntryW-1:0] old_entry_o,
    output logic [SizeClassW-1:0] old_class_o,
    output logic [DirEntryW-1:0] new_entry_o,
    output logic [SizeClassW-1:0] new_class_o,
    output logic new_alloc_o,
    output logic committed_o,
    output logic [7:0] outstanding_o,
    output logic fetch_err_o,
    output logic write_err_o,
    output logic [DescLineW:0] fetch_ptr_o,
    output logic [LineAddrW-1:0] old_line0_o,
    output logic [LineAddrW-1:0] dir_read_line_o,
    output logic [LineAddrW-1:0] dir_line_o,
    output logic [LineWordW-1:0] dir_word_o,
    output logic [LineAddrW-1:0] new_line0_o,
    output logic [1:0] new_granule_o,
    output logic [1:0] old_granule_o,
    output logic old_zero_o,
    output logic old_beyond_o,
    output logic scrub_stale_o,
    output logic conditional_o,
    output logic scrub_checked_o
);

  `include "thb_assert.svh"

  logic [LbnW-1:0] lbn_q;
  thb_stream_e stream_q;
  logic [DirEntryW-1:0] scrub_dir_q;
  logic [TimestampW-1:0] stamp_q;
  logic excl_pending_q;
  logic granted_q;
  thb_upd_result_e result_q;
  logic aborted_q;
  logic [DirEntryW-1:0] old_entry_q;
  logic [SizeClassW-1:0] old_class_q;
  logic [DirEntryW-1:0] new_entry_q;
  logic [SizeClassW-1:0] new_class_q;
  logic new_alloc_q;
  logic committed_q;
  logic [7:0] outstanding_q;
  logic fetch_err_q;
  logic write_err_q;
  logic [DescLineW:0] fetch_ptr_q;
  logic [LineAddrW-1:0] old_line0_q;
  logic [LineAddrW-1:0] dir_line_q;
  logic [LineWordW-1:0] dir_word_q;
  logic [LineAddrW-1:0] new_line0_q;
  logic [1:0] new_granule_q;
  logic [1:0] old_granule_q;
  logic old_zero_q;
  logic old_beyond_q;
  logic scrub_stale_q;

  assign conditional_o = (stream_q != StreamHost);

  // A scrub group checks its recorded entry only when scrub_dir is nonzero. With
  // scrub_dir 0 it commits per LU, like a GC group.
  logic scrub_checked;
  assign scrub_checked   = (stream_q == StreamScrub) && (scrub_dir_q != '0);
  assign scrub_checked_o = scrub_checked;

  // Addresses
  // Byte and granule bits of the addresses are not needed past the line
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AddrW-1:0] dir_addr;
  logic [AddrW-1:0] new_addr;
  logic [AddrW-1:0] dir_entry_word;
  logic [AddrW-1:0] old_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AddrW-1:0] heap_end;
  assign dir_addr = cfg_i.dir_base + AddrW'({lbn_q, 2'b00});
  logic [DirEntryW-1:0] dir_entry;
  assign dir_entry_word = AddrW'(rsp_i.data[32*dir_word_q+:32]);
  assign dir_entry = dir_entry_word[DirEntryW-1:0];
  assign old_addr = cfg_i.heap_base + AddrW'({dir_entry, 4'b0000});
  assign heap_end = AddrW'({dir_entry, 4'b0000}) + AddrW'(16);

  // New block's place, as a carry-select add. The upper half is summed for
  // both carries beside the lower one, because synthesis of the whole block
  // built the 36-bit add as a single ripple chain that missed the clock.
  localparam int unsigned NewLowW = DirEntryW / 2;
  localparam int unsigned NewHighW = AddrW - 4 - NewLowW;
  logic [NewLowW:0] new_low;
  logic [NewHighW-1:0] new_high;
  logic [NewHighW-1:0] new_high_carry;
  assign new_low = {1'b0, cfg_i.heap_base[4+:NewLowW]} + {1'b0, alloc_rsp_i.offset[NewLowW-1:0]};
  assign new_high = cfg_i.heap_base[AddrW-1-:NewHighW] +
      NewHighW'(alloc_rsp_i.offset[DirEntryW-1:NewLowW]);
  assign new_high_carry = cfg_i.heap_base[AddrW-1-:NewHighW] +
      NewHighW'(alloc_rsp_i.offset[DirEntryW-1:NewLowW]) + 1'b1;
  assign new_addr = {
    new_low[NewLowW] ? new_high_carry : new_high, new_low[NewLowW-1:0], cfg_i.heap_base[3:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbn_q         <= '0;
      stream_q      <= StreamHost;
      scrub_dir_q   <= '0;
      stamp_q       <= '0;
      granted_q     <= 1'b0;
      result_q      <= GroupOk;
      aborted_q     <= 1'b0;
      old_entry_q   <= '0;
      old_class_q   <= '0;
      new_entry_q   <= '0;
      new_class_q   <= '0;
      new_alloc_q   <= 1'b0;
      committed_q   <= 1'b0;
      fetch_err_q   <= 1'b0;
      fetch_ptr_q   <= '0;
      old_line0_q   <= '0;
      dir_line_q    <= '0;
      dir_word_q    <= '0;
      new_line0_q   <= '0;
      new_granule_q <= '0;
      old_granule_q <= '0;
      old_zero_q    <= 1'b0;
      old_beyond_q  <= 1'b0;
      scrub_stale_q <= 1'b0;
    end else begin
      // Intake
      if (take_first_i) begin
        lbn_q       <= upd_lu_i.lpn[LpnW-1:PosW];
        stream_q    <= upd_lu_i.stream;
        scrub_dir_q <= upd_lu_i.scrub_dir;
        stamp_q     <= timestamp_i;
        result_q    <= GroupOk;
        aborted_q   <= 1'b0;
        new_alloc_q <= 1'b0;
        committed_q <= 1'b0;
        fetch_err_q <= 1'b0;
      end

      // Lock
      if (excl_gnt_i) begin
        granted_q <= 1'b1;
      end
      if (excl_rel_i) begin
        granted_q <= 1'b0;
      end

      // Directory entry and the old copy's place
      // The entry address is formed from lbn_q, to keep the LU port off the
      // adder. The read goes out with the adder's sum in the cycle the lock is
      // seen, and the CAS takes the registered copy.
      if (state_i == StLock) begin
        dir_line_q <= dir_addr[AddrW-1:LineOffW];
        dir_word_q <= dir_addr[LineOffW-1:2];
      end
      // The response comes from a register, so its entry can go through the
      // adders in the cycle it is taken
      if ((state_i == StDirWait) && rsp_dir_i && !rsp_err_i) begin
        old_entry_q   <= dir_entry;
        old_line0_q   <= old_addr[AddrW-1:LineOffW];
        old_granule_q <= old_addr[LineOffW-1:4];
        old_zero_q    <= (dir_entry == '0);
        old_beyond_q  <= heap_end > cfg_i.heap_size;
        scrub_stale_q <= scrub_checked && (dir_entry != scrub_dir_q);
        fetch_ptr_q   <= '0;
        if (scrub_checked && (dir_entry != scrub_dir_q)) begin
          aborted_q <= 1'b1;
        end
      end
      if (fetch_take_i) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      if (rsp_fetch_i && rsp_err_i) begin
        fetch_err_q <= 1'b1;
      end
      if (dec_maps_done_i && (state_i == StFetch)) begin
        old_class_q <= old_class_i;
      end

      // Allocation
      if (state_i == StSize) begin
        new_class_q <= desc_class_i;
      end
      // The allocation response comes from a register, so the new block's place
      // is formed in the cycle it is taken
      if ((state_i == StAllocWait) && alloc_rsp_valid_i) begin
        new_entry_q <= alloc_rsp_i.offset;
        if (alloc_rsp_i.ok) begin
          new_alloc_q   <= 1'b1;
          new_line0_q   <= new_addr[AddrW-1:LineOffW];
          new_granule_q <= new_addr[LineOffW-1:4];
        end
      end
      if ((state_i == StCasWait) && rsp_cas_i && !rsp_err_i) begin
        if (rsp_i.cas_ok) begin
          committed_q <= 1'b1;
        end else begin
          aborted_q <= 1'b1;
        end
      end

      if (fail_set_i) begin
        result_q <= fail_result_i;
      end
    end
  end

  // A new group starts only in an enabled cycle
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_pending_q <= 1'b0;
      outstanding_q  <= '0;
      write_err_q    <= 1'b0;
    end else begin
      if (take_first_i) begin
        excl_pending_q <= 1'b1;
        write_err_q    <= 1'b0;
      end else if (excl_pending_q && excl_req_ready_i) begin
        excl_pending_q <= 1'b0;
      end

      if (creq_sent_i && !rsp_valid_i) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!creq_sent_i && rsp_valid_i) begin
        outstanding_q <= outstanding_q - 1'b1;
      end

      if (write_err_i) begin
        write_err_q <= 1'b1;
      end
    end
  end

  assign lbn_o = lbn_q;
  assign stream_o = stream_q;
  assign scrub_dir_o = scrub_dir_q;
  assign stamp_o = stamp_q;
  assign excl_pending_o = excl_pending_q;
  assign granted_o = granted_q;
  assign result_o = result_q;
  assign aborted_o = aborted_q;
  assign old_entry_o = old_entry_q;
  assign old_class_o = old_class_q;
  assign new_entry_o = new_entry_q;
  assign new_class_o = new_class_q;
  assign new_alloc_o = new_alloc_q;
  assign committed_o = committed_q;
  assign outstanding_o = outstanding_q;
  assign fetch_err_o = fetch_err_q;
  assign write_err_o = write_err_q;
  assign fetch_ptr_o = fetch_ptr_q;
  assign old_line0_o = old_line0_q;
  assign dir_read_line_o = dir_addr[AddrW-1:LineOffW];
  assign dir_line_o = dir_line_q;
  assign dir_word_o = dir_word_q;
  assign new_line0_o = new_line0_q;
  assign new_granule_o = new_granule_q;
  assign old_granule_o = old_granule_q;
  assign old_zero_o = old_zero_q;
  assign old_beyond_o = old_beyond_q;
  assign scrub_stale_o = scrub_stale_q;

  // Error events leave from a register, one cycle after the decision. A
  // refused allocation is raised by the heap alone.
  logic err_desc_q;
  logic err_mem_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_desc_q <= 1'b0;
      err_mem_q  <= 1'b0;
    end else begin
      err_desc_q <= fail_set_i && (fail_result_i == GroupErrDesc);
      err_mem_q  <= fail_set_i && (fail_result_i == GroupErrMem);
    end
  end

  always_comb begin
    events_o            = '0;
    events_o.write_done = write_done_i;
    events_o.desc_err   = err_desc_q;
    events_o.mem_err    = err_mem_q;
  end

  assign err_pending_o = err_desc_q || err_mem_q;

  `THB_ASSERT(dir_addr_ready,
              state_i == StDirWait |-> {dir_line_q, dir_word_q} == dir_addr[AddrW-1:2])
  `THB_ASSERT_CLK(outstanding_no_wrap, rsp_valid_i && !creq_sent_i |-> outstanding_q != '0,
                  clk_free_i, rst_ni)

endmodule
