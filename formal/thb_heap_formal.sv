// Proof harness: the heap allocator on one chunk, with DRAM behind the cache
// port modelled as a small memory
`include "thb_assert.svh"

module thb_heap_formal
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free inputs
    input logic                            init_i,
    input logic                            alloc_req_valid_i,
    input logic           [SizeClassW-1:0] alloc_class_i,
    input logic                            free_valid_i,
    input thb_heap_free_t                  free_i,
    input logic                            spill_req_i,
    input logic                            cache_ready_i,
    input logic                            cache_answer_i,
    input logic                            cache_error_i,
    input logic           [     LineW-1:0] unknown_line_i
);

  // A 16 KiB heap at 0 holds chunk 1 only, lines 128 to 255. The metadata
  // region follows at line 256 (state line and the buddy line of chunk 1).
  localparam int unsigned MemLines = 512;
  localparam int unsigned Slots = 8;

  thb_cfg_t cfg;

  always_comb begin
    cfg                = '0;
    cfg.heap_base      = '0;
    cfg.heap_size      = AddrW'(32'h4000);
    cfg.heap_meta_base = AddrW'(32'h4000);
  end

  logic                alloc_req_ready;
  logic                alloc_rsp_valid;
  thb_heap_alloc_rsp_t alloc_rsp;
  logic                free_ready;
  logic                spill_done;
  logic                cache_req_valid;
  logic                cache_req_ready;
  thb_cache_req_t      cache_req;
  logic                cache_rsp_valid;
  thb_cache_rsp_t      cache_rsp;
  thb_event_t          events;
  logic                clk_en;

  thb_heap u_heap (
      .clk_i,
      .rst_ni,
      .test_en_i        (1'b0),
      .cfg_i            (cfg),
      .init_i,
      .reload_i         (1'b0),
      .alloc_req_valid_i,
      .alloc_req_ready_o(alloc_req_ready),
      .alloc_class_i,
      .alloc_rsp_valid_o(alloc_rsp_valid),
      .alloc_rsp_o      (alloc_rsp),
      .free_valid_i,
      .free_ready_o     (free_ready),
      .free_i,
      .spill_req_i,
      .spill_done_o     (spill_done),
      .cache_req_valid_o(cache_req_valid),
      .cache_req_ready_i(cache_req_ready),
      .cache_req_o      (cache_req),
      .cache_rsp_valid_i(cache_rsp_valid),
      .cache_rsp_i      (cache_rsp),
      .events_o         (events),
      .clk_en_o         (clk_en)
  );

  thb_heap_alloc_props #(
      .WindowChunk (1),
      .WindowChunks(1)
  ) u_props (
      .clk_i,
      .rst_ni,
      .init_i,
      .reload_i         (1'b0),
      .alloc_req_valid_i,
      .alloc_req_ready_o(alloc_req_ready),
      .alloc_class_i,
      .alloc_rsp_valid_o(alloc_rsp_valid),
      .alloc_rsp_o      (alloc_rsp),
      .free_valid_i,
      .free_ready_o     (free_ready),
      .free_i
  );

  // DRAM through the cache: one request at a time, applied when taken and
  // answered later, so requests take effect in order. Only the lines written
  // since reset are kept, in a few slots. A line never written, or written
  // once the slots are full, reads as free data, as DRAM after power-up would.
  logic                   slot_valid_q    [Slots];
  logic [  LineAddrW-1:0] slot_line_q     [Slots];
  logic [      LineW-1:0] slot_data_q     [Slots];
  logic                   pending_q;
  logic [CacheReqIdW-1:0] pending_id_q;
  logic                   pending_error_q;
  logic [      LineW-1:0] pending_data_q;
  logic                   take;
  logic                   write;
  logic                   hit;
  logic [            2:0] hit_slot;
  logic                   free_slot_found;
  logic [            2:0] free_slot;
  logic [      LineW-1:0] current;
  logic [      LineW-1:0] merged;

  assign cache_req_ready = cache_ready_i && !pending_q;
  assign take = cache_req_valid && cache_req_ready;
  assign write = cache_req.op inside {CacheWriteFull, CacheWriteMask};

  always_comb begin
    hit             = 1'b0;
    hit_slot        = '0;
    free_slot_found = 1'b0;
    free_slot       = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (slot_valid_q[slot] && (slot_line_q[slot] == cache_req.line)) begin
        hit      = 1'b1;
        hit_slot = 3'(slot);
      end
      if (!slot_valid_q[slot]) begin
        free_slot_found = 1'b1;
        free_slot       = 3'(slot);
      end
    end
  end

  assign current = hit ? slot_data_q[hit_slot] : unknown_line_i;

  always_comb begin
    merged = current;
    for (int unsigned byte_idx = 0; byte_idx < LineBytes; byte_idx++) begin
      if ((cache_req.op == CacheWriteFull) || cache_req.byte_en[byte_idx]) begin
        merged[8*byte_idx+:8] = cache_req.data[8*byte_idx+:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_valid_q[slot] <= 1'b0;
      end
    end else if (take && write && !cache_error_i && !hit && free_slot_found) begin
      slot_valid_q[free_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && write && !cache_error_i) begin
      if (hit) begin
        slot_data_q[hit_slot] <= merged;
      end else if (free_slot_found) begin
        slot_line_q[free_slot] <= cache_req.line;
        slot_data_q[free_slot] <= merged;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (take) begin
      pending_q <= 1'b1;
    end else if (cache_answer_i) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      pending_id_q    <= cache_req.id;
      pending_error_q <= cache_error_i;
      pending_data_q  <= current;
    end
  end

  assign cache_rsp_valid = pending_q && cache_answer_i;

  always_comb begin
    cache_rsp        = '0;
    cache_rsp.id     = pending_id_q;
    cache_rsp.status = pending_error_q ? CacheErrEcc : CacheOk;
    cache_rsp.data   = pending_error_q ? '0 : pending_data_q;
  end

`ifdef FORMAL
  // Reset in the first cycle and an init right after it. The counter
  // starts from its declared value, which only the proof uses.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] start_q = 2'd0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd3) start_q <= start_q + 2'd1;
  end

  logic alloc_stall_q;
  logic free_stall_q;
  logic [SizeClassW-1:0] alloc_class_q;
  thb_heap_free_t free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_stall_q <= 1'b0;
      free_stall_q  <= 1'b0;
    end else begin
      alloc_stall_q <= alloc_req_valid_i && !alloc_req_ready;
      free_stall_q  <= free_valid_i && !free_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_class_q <= alloc_class_i;
    free_q        <= free_i;
  end

  always_comb begin
    if (start_q == 2'd0) reset_first : assume (!rst_ni);
    if (start_q == 2'd1) init_first : assume (rst_ni && init_i);
    if (rst_ni) begin
      alloc_class_ok : assume (32'(alloc_class_i) < NumSizeClasses);
      free_class_ok : assume (32'(free_i.size_class) < NumSizeClasses);
      // The checker's window is the whole heap, so every free falls inside it
      free_in_heap :
      assume (!free_valid_i || (free_i.offset >= 32'd512 && free_i.offset < 32'd1024));
      if (alloc_stall_q) begin
        hold_alloc : assume (alloc_req_valid_i && alloc_class_i == alloc_class_q);
      end
      if (free_stall_q) begin
        hold_free : assume (free_valid_i && free_i == free_q);
      end
      if (cache_req_valid) begin
        request_in_memory : assert (32'(cache_req.line) < MemLines);
      end
    end
  end
`endif

endmodule
