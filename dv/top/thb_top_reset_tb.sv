// The synthesized block from an unknown start: every control output known
// once reset ends
module thb_top_reset_tb
  import thb_pkg::*;
;

  localparam int ResetCycles = 4;
  localparam int SyncCycles = 2;
  localparam int IdleCycles = 50;

  logic clk_i = 1'b0;
  logic rst_ni;
  logic test_en_i = 1'b0;
  int   errors = 0;

  always #5 clk_i = !clk_i;

  // Inputs: quiet, payloads zero
  logic xlt_req_valid_i = 1'b0;
  logic xlt_req_ready_o;
  logic [$bits(thb_xlt_req_t)-1:0] xlt_req_i = '0;
  logic xlt_rsp_valid_o;
  logic xlt_rsp_ready_i = 1'b0;
  logic [$bits(thb_xlt_rsp_t)-1:0] xlt_rsp_o;
  logic rel_valid_i = 1'b0;
  logic rel_ready_o;
  logic [TagW-1:0] rel_tag_i = '0;
  logic csz_valid_i = 1'b0;
  logic csz_ready_o;
  logic [$bits(thb_comp_size_t)-1:0] csz_i = '0;

  logic [AxiIdW-1:0] m_axi_awid_o;
  logic [AddrW-1:0] m_axi_awaddr_o;
  logic [7:0] m_axi_awlen_o;
  logic [2:0] m_axi_awsize_o;
  logic [1:0] m_axi_awburst_o;
  logic m_axi_awlock_o;
  logic [3:0] m_axi_awcache_o;
  logic [2:0] m_axi_awprot_o;
  logic m_axi_awvalid_o;
  logic m_axi_awready_i = 1'b0;
  logic [AxiDataW-1:0] m_axi_wdata_o;
  logic [AxiStrbW-1:0] m_axi_wstrb_o;
  logic m_axi_wlast_o;
  logic m_axi_wvalid_o;
  logic m_axi_wready_i = 1'b0;
  logic [AxiIdW-1:0] m_axi_bid_i = '0;
  logic [1:0] m_axi_bresp_i = '0;
  logic m_axi_bvalid_i = 1'b0;
  logic m_axi_bready_o;
  logic [AxiIdW-1:0] m_axi_arid_o;
  logic [AddrW-1:0] m_axi_araddr_o;
  logic [7:0] m_axi_arlen_o;
  logic [2:0] m_axi_arsize_o;
  logic [1:0] m_axi_arburst_o;
  logic m_axi_arlock_o;
  logic [3:0] m_axi_arcache_o;
  logic [2:0] m_axi_arprot_o;
  logic m_axi_arvalid_o;
  logic m_axi_arready_i = 1'b0;
  logic [AxiIdW-1:0] m_axi_rid_i = '0;
  logic [AxiDataW-1:0] m_axi_rdata_i = '0;
  logic [1:0] m_axi_rresp_i = '0;
  logic m_axi_rlast_i = 1'b0;
  logic m_axi_rvalid_i = 1'b0;
  logic m_axi_rready_o;

  logic flash_cmd_valid_o;
  logic flash_cmd_ready_i = 1'b0;
  logic [$bits(thb_flash_cmd_t)-1:0] flash_cmd_o;
  logic flash_cpl_valid_i = 1'b0;
  logic flash_cpl_ready_o;
  logic [$bits(thb_flash_cpl_t)-1:0] flash_cpl_i = '0;

  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [ApbAddrW-1:0] paddr_i = '0;
  logic [ApbDataW-1:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic [ApbDataW-1:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic irq_o;

  thb_top u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i,
      .xlt_req_valid_i,
      .xlt_req_ready_o,
      .xlt_req_i,
      .xlt_rsp_valid_o,
      .xlt_rsp_ready_i,
      .xlt_rsp_o,
      .rel_valid_i,
      .rel_ready_o,
      .rel_tag_i,
      .csz_valid_i,
      .csz_ready_o,
      .csz_i,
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
      .flash_cmd_valid_o,
      .flash_cmd_ready_i,
      .flash_cmd_o,
      .flash_cpl_valid_i,
      .flash_cpl_ready_o,
      .flash_cpl_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .prdata_o,
      .pready_o,
      .pslverr_o,
      .irq_o
  );

  // Every valid, ready, the APB handshake and the interrupt
  logic [13:0] control;
  assign control = {
    xlt_req_ready_o,
    xlt_rsp_valid_o,
    rel_ready_o,
    csz_ready_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    m_axi_arvalid_o,
    m_axi_rready_o,
    flash_cmd_valid_o,
    flash_cpl_ready_o,
    pready_o,
    pslverr_o,
    irq_o
  };

  task automatic check_known(string phase);
    if ($isunknown(control)) begin
      $error("%s: control outputs %b", phase, control);
      errors++;
    end
  endtask

  initial begin
    // No reset edge at time zero: every flop starts unknown
    rst_ni = 1'bx;
    repeat (2) @(negedge clk_i);
    if (!$isunknown(control)) begin
      $error("control outputs %b known before reset: the run did not start unknown", control);
      errors++;
    end
    rst_ni = 1'b0;
    repeat (ResetCycles) @(negedge clk_i);
    check_known("in reset");

    rst_ni = 1'b1;
    repeat (SyncCycles + 1) @(negedge clk_i);
    for (int cycle = 0; cycle < IdleCycles; cycle++) begin
      check_known($sformatf("cycle %0d after reset", cycle));
      @(negedge clk_i);
    end

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d cycles with unknown control outputs", errors);
    end
    $display("PASS: %0d control outputs known through reset and %0d idle cycles", $bits(control),
             IdleCycles);
    $finish;
  end

endmodule
