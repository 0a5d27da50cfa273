// Descriptor cache and AXI4 master, wired as on thb_top, with flat client ports
`include "thb_assert.svh"

module tb_cache_top
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Clients
    input  logic [NumCacheClients-1:0]                  req_valid_i,
    output logic [NumCacheClients-1:0]                  req_ready_o,
    input  logic [NumCacheClients-1:0][            2:0] req_op_i,
    input  logic [NumCacheClients-1:0][CacheReqIdW-1:0] req_id_i,
    input  logic [NumCacheClients-1:0][  LineAddrW-1:0] req_line_i,
    input  logic [NumCacheClients-1:0][  LineBytes-1:0] req_byte_en_i,
    input  logic [NumCacheClients-1:0][      LineW-1:0] req_data_i,
    input  logic [NumCacheClients-1:0][  LineWordW-1:0] req_cas_word_i,
    input  logic [NumCacheClients-1:0][           31:0] req_cas_expect_i,
    input  logic [NumCacheClients-1:0][           31:0] req_cas_new_i,

    output logic [NumCacheClients-1:0] rsp_valid_o,
    output logic [    CacheReqIdW-1:0] rsp_id_o,
    output logic [                1:0] rsp_status_o,
    output logic                       rsp_cas_ok_o,
    output logic [          LineW-1:0] rsp_data_o,

    // AXI4 master to DRAM
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [   AddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [   AddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arlock_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    // Events of both units, ORed as on thb_top
    output logic event_hit_o,
    output logic event_miss_o,
    output logic event_ecc_corrected_o,
    output logic event_ecc_uncorrected_o,
    output logic event_dirty_loss_o,
    output logic event_axi_err_o,
    output logic event_mem_err_o,
    output logic event_other_o,

    output logic cache_clk_en_o,
    output logic axi_clk_en_o,
    output logic wb_stall_o,

    // Internal interface, for the clock-enable checks of the harness
    output logic fill_handoff_o,
    output logic wb_handoff_o,
    output logic fill_rsp_valid_o,
    output logic wb_rsp_valid_o,
    output logic master_req_change_o
);

  thb_cfg_t cfg;
  assign cfg = '0;

  // Client structs from flat ports
  thb_cache_req_t [NumCacheClients-1:0] cache_req;
  for (genvar client = 0; client < NumCacheClients; client++) begin : g_client
    assign cache_req[client].op         = thb_cache_op_e'(req_op_i[client]);
    assign cache_req[client].id         = req_id_i[client];
    assign cache_req[client].line       = req_line_i[client];
    assign cache_req[client].byte_en    = req_byte_en_i[client];
    assign cache_req[client].data       = req_data_i[client];
    assign cache_req[client].cas_word   = req_cas_word_i[client];
    assign cache_req[client].cas_expect = req_cas_expect_i[client];
    assign cache_req[client].cas_new    = req_cas_new_i[client];
  end

  thb_cache_rsp_t cache_rsp;
  assign rsp_id_o     = cache_rsp.id;
  assign rsp_status_o = cache_rsp.status;
  assign rsp_cas_ok_o = cache_rsp.cas_ok;
  assign rsp_data_o   = cache_rsp.data;

  // Between the cache and the master
  logic          fill_req_valid;
  logic          fill_req_ready;
  thb_fill_req_t fill_req;
  logic          fill_wake;
  logic          fill_rsp_valid;
  thb_fill_rsp_t fill_rsp;
  logic          wb_req_valid;
  logic          wb_req_ready;
  thb_wb_req_t   wb_req;
  logic          wb_rsp_valid;
  thb_wb_rsp_t   wb_rsp;
  thb_event_t    cache_events;
  thb_event_t    axi_events;

  thb_dcache u_dcache (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready_o),
      .req_i           (cache_req),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (cache_rsp),
      .fill_req_valid_o(fill_req_valid),
      .fill_req_ready_i(fill_req_ready),
      .fill_req_o      (fill_req),
      .fill_wake_i     (fill_wake),
      .fill_rsp_valid_i(fill_rsp_valid),
      .fill_rsp_i      (fill_rsp),
      .wb_req_valid_o  (wb_req_valid),
      .wb_req_ready_i  (wb_req_ready),
      .wb_req_o        (wb_req),
      .wb_rsp_valid_i  (wb_rsp_valid),
      .wb_rsp_i        (wb_rsp),
      .events_o        (cache_events),
      .clk_en_o        (cache_clk_en_o),
      .wb_stall_o,
      .blk_wait_o      (),
      .blk_lossy_i     (1'b0)
  );

  thb_axi_master u_axi_master (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i           (cfg),
      .fill_req_valid_i(fill_req_valid),
      .fill_req_ready_o(fill_req_ready),
      .fill_req_i      (fill_req),
      .fill_wake_o     (fill_wake),
      .fill_rsp_valid_o(fill_rsp_valid),
      .fill_rsp_o      (fill_rsp),
      .wb_req_valid_i  (wb_req_valid),
      .wb_req_ready_o  (wb_req_ready),
      .wb_req_i        (wb_req),
      .wb_rsp_valid_o  (wb_rsp_valid),
      .wb_rsp_o        (wb_rsp),
      .m_axi_awid_o,
      .m_axi_awaddr_o,
      .m_axi_awlen_o,
      .m_axi_awsize_o,
      .m_axi_awburst_o,
      .m_axi_awlock_o,
      .m_axi_awcache_o,
      .m_axi_awprot_o,
      .m_axi_awvalid_o,
      .m_axi_awready_i,
      .m_axi_wdata_o,
      .m_axi_wstrb_o,
      .m_axi_wlast_o,
      .m_axi_wvalid_o,
      .m_axi_wready_i,
      .m_axi_bid_i,
      .m_axi_bresp_i,
      .m_axi_bvalid_i,
      .m_axi_bready_o,
      .m_axi_arid_o,
      .m_axi_araddr_o,
      .m_axi_arlen_o,
      .m_axi_arsize_o,
      .m_axi_arburst_o,
      .m_axi_arlock_o,
      .m_axi_arcache_o,
      .m_axi_arprot_o,
      .m_axi_arvalid_o,
      .m_axi_arready_i,
      .m_axi_rid_i,
      .m_axi_rdata_i,
      .m_axi_rresp_i,
      .m_axi_rlast_i,
      .m_axi_rvalid_i,
      .m_axi_rready_o,
      .events_o        (axi_events),
      .clk_en_o        (axi_clk_en_o)
  );

  assign fill_handoff_o   = fill_req_valid && fill_req_ready;
  assign wb_handoff_o     = wb_req_valid && wb_req_ready;
  assign fill_rsp_valid_o = fill_rsp_valid;
  assign wb_rsp_valid_o   = wb_rsp_valid;

  // Fill and write-back requests come from gated flops, so they can change
  // only in a cycle after an enabled edge. This copy runs on the free clock.
  localparam int unsigned MasterReqW = 2 + $bits(thb_fill_req_t) + $bits(thb_wb_req_t);
  logic [MasterReqW-1:0] master_req;
  logic [MasterReqW-1:0] master_req_q;
  assign master_req = {fill_req_valid, fill_req, wb_req_valid, wb_req};
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      master_req_q <= '0;
    end else begin
      master_req_q <= master_req;
    end
  end
  assign master_req_change_o = rst_ni && (master_req != master_req_q);

  thb_event_t events;
  assign events = cache_events | axi_events;
  thb_event_t unit_events;

  assign event_hit_o             = events.cache_hit;
  assign event_miss_o            = events.cache_miss;
  assign event_ecc_corrected_o   = events.ecc_corrected;
  assign event_ecc_uncorrected_o = events.ecc_uncorrected;
  assign event_dirty_loss_o      = events.dirty_loss;
  assign event_axi_err_o         = events.axi_err;
  assign event_mem_err_o         = events.mem_err;

  // Events these units never raise
  always_comb begin
    unit_events                 = events;
    unit_events.cache_hit       = 1'b0;
    unit_events.cache_miss      = 1'b0;
    unit_events.ecc_corrected   = 1'b0;
    unit_events.ecc_uncorrected = 1'b0;
    unit_events.dirty_loss      = 1'b0;
    unit_events.axi_err         = 1'b0;
    unit_events.mem_err         = 1'b0;
  end
  assign event_other_o = |unit_events;

  // Error injection and line lookup for the harness, through hierarchical
  // references into the macro models
  localparam int unsigned MacroBits = 256;

  export "DPI-C" function tb_line_valid;
  export "DPI-C" function tb_tag_word;
  export "DPI-C" function tb_flip_bit;

  function automatic int tb_line_valid(input int set, input int way);
    return int'(u_dcache.u_state.valid_q[set][way]);
  endfunction

  `define TB_TAG_WORD(tile, column) \
    if (set / 128 == tile && word == column) \
      return u_dcache.u_tags.g_macros.g_row[tile].g_col[column].g_128x64.u_macro.mem[set % 128];

  `define TB_TAG_TILE(tile) \
    `TB_TAG_WORD(tile, 0) \
    `TB_TAG_WORD(tile, 1) \
    `TB_TAG_WORD(tile, 2) \
    `TB_TAG_WORD(tile, 3)

  // 64 bits of the 200-bit tag row of a set
  function automatic longint unsigned tb_tag_word(input int set, input int word);
    `TB_TAG_TILE(0)
    `TB_TAG_TILE(1)
    `TB_TAG_TILE(2)
    `TB_TAG_TILE(3)
    return '0;
  endfunction

  `define TB_FLIP_BANK(bank) \
    if (bank_index == bank) begin \
      if (bit_index < MacroBits) begin \
        u_dcache.u_data.g_bank[bank].u_line.g_macros.g_row[0].g_col[0].g_256x256.u_macro.mem[row][bit_index] ^= 1'b1; \
      end else if (bit_index < LineW) begin \
        u_dcache.u_data.g_bank[bank].u_line.g_macros.g_row[0].g_col[1].g_256x256.u_macro.mem[row][bit_index - MacroBits] ^= 1'b1; \
      end else begin \
        u_dcache.u_data.g_bank[bank].u_check.g_macros.g_row[0].g_col[0].g_256x32.u_macro.mem[row][bit_index - LineW] ^= 1'b1; \
      end \
    end

  // Bit 0 to 511 of the line, then 512 to 522 for the check bits
  function automatic void tb_flip_bit(input int bank_index, input int row, input int bit_index);
    `TB_FLIP_BANK(0)
    `TB_FLIP_BANK(1)
    `TB_FLIP_BANK(2)
    `TB_FLIP_BANK(3)
    `TB_FLIP_BANK(4)
    `TB_FLIP_BANK(5)
    `TB_FLIP_BANK(6)
    `TB_FLIP_BANK(7)
    `TB_FLIP_BANK(8)
    `TB_FLIP_BANK(9)
    `TB_FLIP_BANK(10)
    `TB_FLIP_BANK(11)
    `TB_FLIP_BANK(12)
    `TB_FLIP_BANK(13)
    `TB_FLIP_BANK(14)
    `TB_FLIP_BANK(15)
  endfunction

  `undef TB_TAG_WORD
  `undef TB_TAG_TILE
  `undef TB_FLIP_BANK

  // Internal fill interface, and clock enables, which reach clk_en_o a cycle late.
  // A response is registered on a gated edge, and falls on the free clock.
  `THB_ASSERT(FillWakeAhead, fill_rsp_valid |-> $past(fill_wake))
  `THB_ASSERT(FillWakeFollowed, fill_wake |=> fill_rsp_valid)
  `THB_ASSERT(CacheOnForFill, fill_wake |-> ##2 cache_clk_en_o)
  `THB_ASSERT(CacheOnForRequest, |(req_valid_i & req_ready_o) |=> cache_clk_en_o)
  `THB_ASSERT(CacheOnForResponse, |rsp_valid_o |-> cache_clk_en_o)
  `THB_ASSERT(ResponseOneHot, $onehot0(rsp_valid_o))
  `THB_ASSERT(OneAcceptPerCycle, $onehot0(req_valid_i & req_ready_o))

endmodule
