// Input registers of the update engine
//
// Cache and heap responses and the lock grant come without warning and without
// a ready. They are registered on the free clock, and the engine takes them a
// cycle later, so its clock-gate enable sees only these flops and never a port.
// The configuration is registered as well, which keeps dir_base off the address
// adder's port path.
module thb_update_inputs
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_free_i,
    input logic rst_ni,

    // dir_base, heap_base and heap_size only
    /* verilator lint_off UNUSEDSIGNAL */
    input  thb_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output thb_cfg_t cfg_o,

    input  logic           cache_rsp_valid_i,
    input  thb_cache_rsp_t cache_rsp_i,
    output logic           rsp_valid_o,
    output thb_cache_rsp_t rsp_o,
    output logic           rsp_wake_o,

    input  logic                alloc_rsp_valid_i,
    input  thb_heap_alloc_rsp_t alloc_rsp_i,
    output logic                alloc_rsp_valid_o,
    output thb_heap_alloc_rsp_t alloc_rsp_o,

    input  logic excl_gnt_i,
    output logic excl_gnt_o
);

  `include "thb_assert.svh"

  // Configuration
  // The register runs on the free clock, so it always holds the last cycle's
  // value. On the gated clock its value would depend on when the engine last
  // ran, and the bounded CAS proof could not get past that within its limit.
  thb_cfg_t cfg_q;

  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q.dir_base  <= cfg_i.dir_base;
      cfg_q.heap_base <= cfg_i.heap_base;
      cfg_q.heap_size <= cfg_i.heap_size;
    end
  end

  assign cfg_o = cfg_q;

  // Responses and grant
  logic rsp_valid_q;
  thb_cache_rsp_t rsp_q;
  logic rsp_wake_q;
  logic alloc_rsp_valid_q;
  thb_heap_alloc_rsp_t alloc_rsp_q;
  logic excl_gnt_q;

  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q       <= 1'b0;
      rsp_wake_q        <= 1'b0;
      alloc_rsp_valid_q <= 1'b0;
      excl_gnt_q        <= 1'b0;
    end else begin
      rsp_valid_q       <= cache_rsp_valid_i;
      rsp_wake_q        <= cache_rsp_valid_i && (cache_rsp_i.id != IdWrite);
      alloc_rsp_valid_q <= alloc_rsp_valid_i;
      excl_gnt_q        <= excl_gnt_i;
    end
  end

  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (cache_rsp_valid_i) begin
      rsp_q <= cache_rsp_i;
    end
  end

  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_rsp_q <= '0;
    end else if (alloc_rsp_valid_i) begin
      alloc_rsp_q <= alloc_rsp_i;
    end
  end

  assign rsp_valid_o       = rsp_valid_q;
  assign rsp_o             = rsp_q;
  assign rsp_wake_o        = rsp_wake_q;
  assign alloc_rsp_valid_o = alloc_rsp_valid_q;
  assign alloc_rsp_o       = alloc_rsp_q;
  assign excl_gnt_o        = excl_gnt_q;

  `THB_ASSERT_CLK(rsp_wake_matches, rsp_wake_q == (rsp_valid_q && (rsp_q.id != IdWrite)),
                  clk_free_i, rst_ni)

endmodule
