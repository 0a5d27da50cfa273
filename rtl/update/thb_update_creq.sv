// Cache request queue of the update engine
//
// The sequencer picks the request: the directory read, the writer's lines and
// the directory CAS. Reads of the old copy's lines go first whenever
// one is due, as they run on beside the walk and the writer. Requests wait in a
// two-entry queue whose pointers run on the free clock, so the cache can take
// one while the engine's clock is off and the next one is already there.
module thb_update_creq
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic clk_free_i,
    input logic clk_en_i,
    input logic rst_ni,

    input thb_upd_state_e                  state_i,
    input logic                            fetch_i,
    input logic           [   DescLineW:0] fetch_ptr_i,
    input logic           [ LineAddrW-1:0] old_line0_i,
    input logic                            dir_read_i,
    input logic           [ LineAddrW-1:0] dir_read_line_i,
    input logic                            cas_send_i,
    input logic           [ LineAddrW-1:0] dir_line_i,
    input logic           [ LineWordW-1:0] dir_word_i,
    input logic           [ DirEntryW-1:0] cas_expect_i,
    input logic           [ DirEntryW-1:0] cas_new_i,
    input logic           [SizeClassW-1:0] new_class_i,
    input logic           [           1:0] new_granule_i,
    input logic           [ LineAddrW-1:0] new_line0_i,

    input  logic                 emit_line_valid_i,
    input  logic [DescLineW-1:0] emit_line_idx_i,
    input  logic [    LineW-1:0] emit_line_data_i,
    output logic                 emit_line_ready_o,

    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    output logic           take_o,
    output logic           sent_o,
    output logic           full_o
);

  `include "thb_assert.svh"

  // Masked writes cover the block's own bytes in the line. Classes 0 and 1 share
  // their line with neighbours; every larger block covers whole lines.
  logic [LineBytes-1:0] small_mask;
  always_comb begin
    for (int g = 0; g < 4; g++) begin
      small_mask[16*g+:16] = (new_class_i == '0) ? {16{new_granule_i == 2'(g)}} :
          {16{new_granule_i[1] == g[1]}};
    end
  end

  logic creq_load;
  thb_cache_req_t creq_next;
  logic creq_full;

  assign emit_line_ready_o = (state_i == StEmit) && !fetch_i && !creq_full;

  always_comb begin
    creq_load = 1'b0;
    creq_next = '0;
    if (dir_read_i) begin
      creq_load      = 1'b1;
      creq_next.op   = CacheRead;
      creq_next.id   = IdDir;
      creq_next.line = dir_read_line_i;
    end
    if (state_i == StEmit) begin
      creq_load         = emit_line_valid_i;
      creq_next.op      = (new_class_i > 4'd1) ? CacheWriteFull : CacheWriteMask;
      creq_next.id      = IdWrite;
      creq_next.line    = new_line0_i + LineAddrW'(emit_line_idx_i);
      creq_next.data    = emit_line_data_i;
      creq_next.byte_en = (new_class_i > 4'd1) ? '1 : small_mask;
    end
    if (cas_send_i) begin
      creq_load            = 1'b1;
      creq_next.op         = CacheCas;
      creq_next.id         = IdCas;
      creq_next.line       = dir_line_i;
      creq_next.cas_word   = dir_word_i;
      creq_next.cas_expect = cas_expect_i;
      creq_next.cas_new    = cas_new_i;
    end
    if (fetch_i) begin
      creq_load      = 1'b1;
      creq_next      = '0;
      creq_next.op   = CacheRead;
      creq_next.id   = {1'b1, 7'(fetch_ptr_i)};
      creq_next.line = old_line0_i + LineAddrW'(fetch_ptr_i);
    end
  end

  assign take_o = creq_load && !creq_full;

  thb_update_queue #(
      .Width($bits(thb_cache_req_t))
  ) u_queue (
      .clk_i,
      .clk_free_i,
      .clk_en_i,
      .rst_ni,
      .push_i (take_o),
      .data_i (creq_next),
      .full_o (creq_full),
      .valid_o(cache_req_valid_o),
      .ready_i(cache_req_ready_i),
      .data_o (cache_req_o)
  );

  assign sent_o = cache_req_valid_o && cache_req_ready_i;
  assign full_o = creq_full;

  `THB_ASSERT_CLK(load_enabled, take_o |-> clk_en_i, clk_free_i, rst_ni)

endmodule
