// Scan-mode reset of the RTL block with the clock stopped, under its assertions
module thb_top_scan_reset_tb
  import thb_pkg::*;
;

  localparam int HalfPeriod = 5;
  localparam int ResetTime = 20;
  localparam int RunCycles = 40;
  localparam int IdleCycles = 50;
  localparam logic [ApbAddrW-1:0] IdAddr = ApbAddrW'(12'h000);
  localparam logic [ApbAddrW-1:0] CtrlAddr = ApbAddrW'(12'h008);
  localparam logic [ApbAddrW-1:0] ScrubPeriodAddr = ApbAddrW'(12'h08C);
  localparam logic [ApbAddrW-1:0] CkptPeriodAddr = ApbAddrW'(12'h09C);
  localparam logic [ApbDataW-1:0] IdValue = 32'h5448_4231;

  logic clk_i = 1'b0;
  logic clock_on = 1'b0;
  logic rst_ni = 1'b1;
  logic test_en_i = 1'b1;
  int   errors = 0;

  always #HalfPeriod clk_i = clock_on ? !clk_i : 1'b0;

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

  // APB master: setup on one falling edge, access on the next, then wait for
  // pready_o
  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                     output logic error);
    @(negedge clk_i);
    psel_i    = 1'b1;
    penable_i = 1'b0;
    pwrite_i  = write;
    paddr_i   = addr;
    pwdata_i  = wdata;
    pstrb_i   = 4'hf;
    @(negedge clk_i);
    penable_i = 1'b1;
    while (!pready_o) @(negedge clk_i);
    rdata = prdata_o;
    error = pslverr_o;
    @(negedge clk_i);
    psel_i    = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 1'b0;
  endtask

  task automatic expect_read(string what, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value);
    logic [ApbDataW-1:0] data;
    logic error;
    apb(1'b0, addr, '0, data, error);
    if (error || data !== value) begin
      $error("%s: read 0x%03h gave 0x%08h, error %b, expected 0x%08h", what, addr, data, error,
             value);
      errors++;
    end
  endtask

  task automatic write_ok(string what, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value);
    logic [ApbDataW-1:0] data;
    logic error;
    apb(1'b1, addr, value, data, error);
    if (error !== 1'b0) begin
      $error("%s: write 0x%08h to 0x%03h refused", what, value, addr);
      errors++;
    end
  endtask

  // Reset from the pin while the clock is held low
  task automatic reset_without_clock();
    clock_on = 1'b0;
    #(4 * HalfPeriod);
    rst_ni = 1'b0;
    #ResetTime;
    rst_ni = 1'b1;
    #ResetTime;
    clock_on = 1'b1;
  endtask

  initial begin
    // Power-up: reset asserted and released before the first clock edge
    reset_without_clock();
    expect_read("first read after power-up", IdAddr, IdValue);
    repeat (IdleCycles) @(negedge clk_i);

    // Running: the timestamp and both tokens move, and the block is online, so
    // every flop holds a value that the next reset clears
    write_ok("scrub period", ScrubPeriodAddr, 32'd3);
    write_ok("checkpoint period", CkptPeriodAddr, 32'd5);
    write_ok("enable", CtrlAddr, 32'd1);
    repeat (RunCycles) @(negedge clk_i);
    expect_read("enable before reset", CtrlAddr, 32'd1);

    // Reset again with the clock stopped in the middle of that
    reset_without_clock();
    expect_read("first read after the second reset", IdAddr, IdValue);
    expect_read("enable after reset", CtrlAddr, 32'd0);
    expect_read("period after reset", ScrubPeriodAddr, 32'd0);
    repeat (IdleCycles) @(negedge clk_i);

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d wrong reads", errors);
    end
    $display("PASS: reads right through two resets without a clock");
    $finish;
  end

endmodule
