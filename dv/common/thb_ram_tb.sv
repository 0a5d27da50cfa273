// RAM wrappers in flops and in every macro shape, against an array model
module thb_ram_tb;

  localparam int NumSp = 11;
  localparam int unsigned SpDepths[NumSp] = '{64, 256, 300, 4096, 512, 1024, 256, 64, 64, 64, 320};
  localparam int unsigned SpWidths[NumSp] = '{32, 512, 40, 11, 216, 32, 34, 256, 75, 84, 21};

  localparam int NumDual = 5;
  localparam int unsigned DualDepths[NumDual] = '{32, 128, 200, 64, 32};
  localparam int unsigned DualWidths[NumDual] = '{64, 64, 100, 100, 138};

  localparam int Cycles = 12000;
  localparam int MinChecks = 1000;
  localparam int RecentAddrs = 16;

  logic clk_i = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  bit   done = 1'b0;

  always #5 clk_i = !clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 1000) begin
      $fatal(1, "watchdog: test did not finish");
    end
  end

  // Half of the addresses come from recent writes so reads hit known data
  function automatic int unsigned next_addr(int unsigned depth, ref int unsigned recent[$]);
    if (recent.size() != 0 && $urandom_range(1) == 0) begin
      return recent[$urandom_range(recent.size()-1)];
    end
    return $urandom_range(depth - 1);
  endfunction

  for (genvar s = 0; s < NumSp; s++) begin : g_sp
    localparam int unsigned Depth = SpDepths[s];
    localparam int unsigned Width = SpWidths[s];
    localparam int unsigned AddrW = $clog2(Depth);

    logic en = 1'b0;
    logic we = 1'b0;
    logic [AddrW-1:0] addr = '0;
    logic [Width-1:0] wdata = '0;
    logic [Width-1:0] rdata;

    logic [Width-1:0] model[Depth];
    bit known[Depth];
    int unsigned recent[$];
    bit expect_valid = 1'b0;
    logic [Width-1:0] expected;
    int checks = 0;

    thb_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i,
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    initial begin
      for (int i = 0; i < Depth; i++) begin
        known[i] = 1'b0;
      end
    end

    // Read data, held until the next enabled cycle
    always @(posedge clk_i) begin
      if (expect_valid) begin
        checks++;
        if (rdata !== expected) begin
          $error("sp %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
          errors++;
        end
      end
      if (en) begin
        expect_valid = 1'b0;
        if (we) begin
          model[addr] = wdata;
          known[addr] = 1'b1;
          recent.push_back(int'(addr));
          if (recent.size() > RecentAddrs) begin
            void'(recent.pop_front());
          end
        end else if (known[addr]) begin
          expect_valid = 1'b1;
          expected = model[addr];
        end
      end
    end

    always @(negedge clk_i) begin
      en   = !done && ($urandom_range(3) != 0);
      we   = ($urandom_range(1) == 0);
      addr = AddrW'(next_addr(Depth, recent));
      for (int word = 0; word < (Width + 31) / 32; word++) begin
        wdata = Width'({wdata, 32'($urandom())});
      end
    end
  end

  for (genvar s = 0; s < NumDual; s++) begin : g_dual
    localparam int unsigned Depth = DualDepths[s];
    localparam int unsigned Width = DualWidths[s];
    localparam int unsigned AddrW = $clog2(Depth);

    logic re = 1'b0;
    logic we = 1'b0;
    logic [AddrW-1:0] raddr = '0;
    logic [AddrW-1:0] waddr = '0;
    logic [Width-1:0] wdata = '0;
    logic [Width-1:0] rdata;

    logic [Width-1:0] model[Depth];
    bit known[Depth];
    int unsigned recent[$];
    bit expect_valid = 1'b0;
    logic [Width-1:0] expected;
    int checks = 0;
    int same_row = 0;

    thb_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i,
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );

    initial begin
      for (int i = 0; i < Depth; i++) begin
        known[i] = 1'b0;
      end
    end

    // Read data, held until the next read; a read beside a write of its row sees old data
    always @(posedge clk_i) begin
      if (expect_valid) begin
        checks++;
        if (rdata !== expected) begin
          $error("1r1w %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
          errors++;
        end
      end
      if (re) begin
        expect_valid = known[raddr];
        expected = model[raddr];
        if (we && waddr == raddr && known[raddr]) begin
          same_row++;
        end
      end
      if (we) begin
        model[waddr] = wdata;
        known[waddr] = 1'b1;
        recent.push_back(int'(waddr));
        if (recent.size() > RecentAddrs) begin
          void'(recent.pop_front());
        end
      end
    end

    always @(negedge clk_i) begin
      re = !done && ($urandom_range(2) != 0);
      we = !done && ($urandom_range(1) == 0);
      raddr = AddrW'(next_addr(Depth, recent));
      waddr = ($urandom_range(3) == 0) ? raddr : AddrW'(next_addr(Depth, recent));
      for (int word = 0; word < (Width + 31) / 32; word++) begin
        wdata = Width'({wdata, 32'($urandom())});
      end
    end
  end

  function automatic void require(string name, int checks, int same_row = -1);
    $display("%s: %0d reads checked%s", name, checks, same_row >= 0 ? $sformatf
             (", %0d beside a write of the same row", same_row) : "");
    if (checks < MinChecks || same_row == 0) begin
      $error("%s: too few checks", name);
      errors++;
    end
  endfunction

  // Macro choice and tiling, down to the last tile of each
  initial begin
    logic probe;
    probe = ^g_sp[0].u_dut.g_flops.mem_q[63];
    probe = ^g_sp[1].u_dut.g_macros.g_row[0].g_col[1].g_256x256.u_macro.mem[0];
    probe = ^g_sp[2].u_dut.g_macros.g_row[2].g_col[0].g_128x64.u_macro.mem[0];
    probe = ^g_sp[3].u_dut.g_macros.g_row[1].g_col[0].g_2048x39.u_macro.mem[0];
    probe = ^g_sp[4].u_dut.g_macros.g_row[1].g_col[0].g_256x256.u_macro.mem[0];
    probe = ^g_sp[5].u_dut.g_macros.g_row[3].g_col[0].g_256x32.u_macro.mem[0];
    probe = ^g_sp[6].u_dut.g_macros.g_row[0].g_col[0].g_256x34.u_macro.mem[0];
    probe = ^g_sp[7].u_dut.g_macros.g_row[0].g_col[0].g_64x256.u_macro.mem[0];
    probe = ^g_sp[8].u_dut.g_macros.g_row[0].g_col[2].g_64x25.u_macro.mem[0];
    probe = ^g_sp[9].u_dut.g_macros.g_row[0].g_col[2].g_64x28.u_macro.mem[0];
    probe = ^g_sp[10].u_dut.g_macros.g_row[4].g_col[0].g_64x21.u_macro.mem[0];
    probe = ^g_dual[0].u_dut.g_flops.mem_q[31];
    probe = ^g_dual[1].u_dut.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[0];
    probe = ^g_dual[2].u_dut.g_macros.g_row[1].g_col[1].g_128x64.u_macro.mem[0];
    probe = ^g_dual[3].u_dut.g_macros.g_row[0].g_col[1].g_64x64.u_macro.mem[0];
    probe = ^g_dual[4].u_dut.g_macros.g_row[0].g_col[2].g_32x46.u_macro.mem[0];
  end

  initial begin
    wait (cycle == Cycles);
    @(negedge clk_i);
    done = 1'b1;
    repeat (3) @(negedge clk_i);

    require("sp 64x32", g_sp[0].checks);
    require("sp 256x512", g_sp[1].checks);
    require("sp 300x40", g_sp[2].checks);
    require("sp 4096x11", g_sp[3].checks);
    require("sp 512x216", g_sp[4].checks);
    require("sp 1024x32", g_sp[5].checks);
    require("sp 256x34", g_sp[6].checks);
    require("sp 64x256", g_sp[7].checks);
    require("sp 64x75", g_sp[8].checks);
    require("sp 64x84", g_sp[9].checks);
    require("sp 320x21", g_sp[10].checks);
    require("1r1w 32x64", g_dual[0].checks, g_dual[0].same_row);
    require("1r1w 128x64", g_dual[1].checks, g_dual[1].same_row);
    require("1r1w 200x100", g_dual[2].checks, g_dual[2].same_row);
    require("1r1w 64x100", g_dual[3].checks, g_dual[3].same_row);
    require("1r1w 32x138", g_dual[4].checks, g_dual[4].same_row);

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
