// AXI4 master for line fills and write-backs
//
// Every transfer is one 64-byte line as a 2-beat INCR burst. Fills go out on AR
// with the MSHR number as ID, and the two read beats of a burst are joined into
// one fill response. Write-backs go out on AW and W with the slot number as ID.
// The master runs on its own clock gate, which wakes on any request or beat.
module thb_axi_master
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Not used yet, kept for later checks against the DRAM regions
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Cache
    input  logic          fill_req_valid_i,
    output logic          fill_req_ready_o,
    input  thb_fill_req_t fill_req_i,
    output logic          fill_wake_o,
    output logic          fill_rsp_valid_o,
    output thb_fill_rsp_t fill_rsp_o,
    input  logic          wb_req_valid_i,
    output logic          wb_req_ready_o,
    input  thb_wb_req_t   wb_req_i,
    output logic          wb_rsp_valid_o,
    output thb_wb_rsp_t   wb_rsp_o,

    // AXI4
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
    // Bit 0 only tells DECERR from SLVERR, and both count as an error
    // verilator lint_off UNUSEDSIGNAL
    input  logic [         1:0] m_axi_bresp_i,
    // verilator lint_on UNUSEDSIGNAL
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
    // Bit 0 only tells DECERR from SLVERR, and both count as an error
    // verilator lint_off UNUSEDSIGNAL
    input  logic [         1:0] m_axi_rresp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  localparam logic [7:0] BurstLen = 8'd1;
  localparam logic [2:0] BurstSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned BeatW = AxiDataW;

  // Owed error pulses. Every slot failing in back-to-back B responses among
  // fills failing every other cycle owes about NumWbSlots, so the count has
  // room for four times that.
  localparam int unsigned ErrCountW = WbIdW + 2;

  logic                          clk_gated;
  logic                          clk_en;
  logic                          clk_en_q;
  logic                          ready_q;

  // Read path
  logic                          ar_in_ready;
  logic                          ar_valid;
  thb_fill_req_t                 ar_req;
  logic                          r_beat;
  logic                          r_valid_q;
  logic                          r_last_q;
  logic          [   AxiIdW-1:0] r_id_q;
  logic                          r_err_q;
  logic          [    BeatW-1:0] r_data_q;
  logic                          first_valid_q;
  logic          [   AxiIdW-1:0] first_id_q;
  logic                          first_err_q;
  logic          [    BeatW-1:0] first_data_q;
  logic                          fill_rsp_valid_q;
  thb_fill_rsp_t                 fill_rsp_q;

  // Write path
  logic                          aw_valid_q;
  logic                          w_valid_q;
  logic                          w_second_q;
  logic          [    WbIdW-1:0] wb_slot_q;
  logic          [LineAddrW-1:0] wb_line_q;
  logic          [    LineW-1:0] wb_data_q;
  logic                          wb_take;
  logic                          wb_rsp_valid_q;
  thb_wb_rsp_t                   wb_rsp_q;

  // Errors
  logic          [ErrCountW-1:0] err_count_q;
  logic                          fill_err;
  logic                          wb_err;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  // Only a transfer turns the gate on. A channel waiting for its ready holds
  // with the clock off, and the response valids fall on the free clock.
  assign clk_en = !ready_q || (fill_req_valid_i && fill_req_ready_o) || wb_take ||
      (ar_valid && m_axi_arready_i) || (aw_valid_q && m_axi_awready_i) ||
      (w_valid_q && m_axi_wready_i) || m_axi_rvalid_i || m_axi_bvalid_i || r_valid_q ||
      (err_count_q != '0);

  // Registered for the activity counter, to keep the ports off the enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // RREADY and BREADY rise on the first clock after reset
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  thb_skid #(
      .T(thb_fill_req_t)
  ) u_ar (
      .clk_i      (clk_gated),
      .rst_ni,
      .in_valid_i (fill_req_valid_i && ready_q),
      .in_ready_o (ar_in_ready),
      .in_i       (fill_req_i),
      .out_valid_o(ar_valid),
      .out_ready_i(m_axi_arready_i),
      .out_o      (ar_req)
  );

  assign fill_req_ready_o = ar_in_ready && ready_q;

  assign m_axi_arid_o     = AxiIdW'(ar_req.mshr);
  assign m_axi_araddr_o   = {ar_req.line, {LineOffW{1'b0}}};
  assign m_axi_arlen_o    = BurstLen;
  assign m_axi_arsize_o   = BurstSize;
  assign m_axi_arburst_o  = BurstIncr;
  assign m_axi_arlock_o   = 1'b0;
  assign m_axi_arcache_o  = '0;
  assign m_axi_arprot_o   = '0;
  assign m_axi_arvalid_o  = ar_valid;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  assign m_axi_rready_o   = ready_q;

  // Every beat is taken into a register first, so fill_wake_o leaves a flop
  // and no path runs from the DRAM controller straight into the cache.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && ready_q;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (m_axi_rvalid_i && ready_q) begin
      r_last_q <= m_axi_rlast_i;
      r_id_q   <= m_axi_rid_i;
      r_err_q  <= m_axi_rresp_i[1];
      r_data_q <= m_axi_rdata_i;
    end
  end

  assign r_beat      = r_valid_q;
  assign fill_wake_o = r_beat && r_last_q;
  assign fill_err    = fill_wake_o && (first_err_q || r_err_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_rsp_valid_q <= 1'b0;
    end else begin
      fill_rsp_valid_q <= fill_wake_o;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      first_err_q   <= 1'b0;
      first_id_q    <= '0;
    end else begin
      if (r_beat) begin
        first_valid_q <= !r_last_q;
        first_err_q   <= r_err_q;
        first_id_q    <= r_id_q;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (r_beat && !r_last_q) begin
      first_data_q <= r_data_q;
    end
    if (fill_wake_o) begin
      fill_rsp_q.mshr <= r_id_q[MshrIdW-1:0];
      fill_rsp_q.err  <= first_err_q || r_err_q;
      fill_rsp_q.data <= {r_data_q, first_data_q};
    end
  end

  assign fill_rsp_valid_o = fill_rsp_valid_q;
  assign fill_rsp_o       = fill_rsp_q;

  // ---------------------------------------------------------------------------
  // Write address and data
  // ---------------------------------------------------------------------------
  assign wb_req_ready_o   = ready_q && !aw_valid_q && !w_valid_q;
  assign wb_take          = wb_req_valid_i && wb_req_ready_o;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      w_second_q <= 1'b0;
    end else begin
      if (wb_take) begin
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
        w_second_q <= 1'b0;
      end else begin
        if (m_axi_awready_i) begin
          aw_valid_q <= 1'b0;
        end
        if (w_valid_q && m_axi_wready_i) begin
          w_second_q <= 1'b1;
          w_valid_q  <= !w_second_q;
        end
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (wb_take) begin
      wb_slot_q <= wb_req_i.slot;
      wb_line_q <= wb_req_i.line;
      wb_data_q <= wb_req_i.data;
    end
  end

  assign m_axi_awid_o    = AxiIdW'(wb_slot_q);
  assign m_axi_awaddr_o  = {wb_line_q, {LineOffW{1'b0}}};
  assign m_axi_awlen_o   = BurstLen;
  assign m_axi_awsize_o  = BurstSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o  = '0;
  assign m_axi_awvalid_o = aw_valid_q;

  assign m_axi_wdata_o   = w_second_q ? wb_data_q[LineW-1:BeatW] : wb_data_q[BeatW-1:0];
  assign m_axi_wstrb_o   = '1;
  assign m_axi_wlast_o   = w_second_q;
  assign m_axi_wvalid_o  = w_valid_q;

  // ---------------------------------------------------------------------------
  // Write response
  // ---------------------------------------------------------------------------
  assign m_axi_bready_o  = ready_q;
  assign wb_err          = m_axi_bvalid_i && ready_q && m_axi_bresp_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_rsp_valid_q <= 1'b0;
    end else begin
      wb_rsp_valid_q <= m_axi_bvalid_i && ready_q;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (m_axi_bvalid_i && ready_q) begin
      wb_rsp_q.slot <= m_axi_bid_i[WbIdW-1:0];
      wb_rsp_q.err  <= m_axi_bresp_i[1];
    end
  end

  assign wb_rsp_valid_o = wb_rsp_valid_q;
  assign wb_rsp_o       = wb_rsp_q;

  // ---------------------------------------------------------------------------
  // Error events, one pulse per failed transfer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      err_count_q <= '0;
    end else begin
      err_count_q <= err_count_q + ErrCountW'(fill_err) + ErrCountW'(wb_err) -
          ErrCountW'(err_count_q != '0);
    end
  end

  always_comb begin
    events_o         = '0;
    events_o.axi_err = err_count_q != '0;
  end

  // Assertions
  `THB_ASSERT_HANDSHAKE(ar_stable, m_axi_arvalid_o, m_axi_arready_i,
                        {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o,
                         m_axi_arburst_o})
  `THB_ASSERT_HANDSHAKE(aw_stable, m_axi_awvalid_o, m_axi_awready_i,
                        {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                         m_axi_awburst_o})
  `THB_ASSERT_HANDSHAKE(w_stable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                   m_axi_wlast_o})
  `THB_ASSERT_HANDSHAKE(fill_req_stable, fill_req_valid_i, fill_req_ready_o, fill_req_i)
  `THB_ASSERT_HANDSHAKE(wb_req_stable, wb_req_valid_i, wb_req_ready_o, wb_req_i)
  `THB_ASSERT(read_id_is_mshr, m_axi_rvalid_i |-> 32'(m_axi_rid_i) < NumMshrs)
  `THB_ASSERT(write_id_is_slot, m_axi_bvalid_i |-> 32'(m_axi_bid_i) < NumWbSlots)
  `THB_ASSERT(burst_beats_together, r_beat && first_valid_q |-> r_last_q && (r_id_q == first_id_q))
  `THB_ASSERT(burst_has_two_beats, r_beat && r_last_q |-> first_valid_q)
  `THB_ASSERT_PAST(wake_before_fill, fill_rsp_valid_o |-> $past(fill_wake_o))
  `THB_ASSERT(no_ready_in_reset_exit, !ready_q |-> !m_axi_rready_o && !m_axi_bready_o)
  `THB_ASSERT_KNOWN(rvalid_known, m_axi_rvalid_i)
  `THB_ASSERT_KNOWN(bvalid_known, m_axi_bvalid_i)
  `THB_ASSERT(err_count_bounded, !(err_count_q == '1 && fill_err && wb_err))

endmodule
