// One-read one-write RAM wrapper
//
// Arrays of up to 4,096 bits are flops. Larger ones are tiled from the ASAP7
// fakeregfile macros, picking the tiling with the least area once each
// footprint is grown by 5 um on every side. Only the addressed row of macros is
// enabled on each port, unless ReadAllRows enables every row on a read. A read
// of the row written on the same edge returns the old data.
module thb_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    // Keeps the read address off the read enables, for a late address
    parameter bit ReadAllRows = 1'b0,

    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  `include "thb_assert.svh"

  localparam int unsigned FlopBits = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopBits;

  // Macro shapes, LEF footprints and margin in units of 10 nm
  localparam int unsigned NumMacros = 3;
  localparam longint unsigned Margin = 500;
  localparam int unsigned MacroDepths[NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroWidths[NumMacros] = '{64, 64, 46};
  localparam longint unsigned MacroSizeX[NumMacros] = '{836, 836, 608};
  localparam longint unsigned MacroSizeY[NumMacros] = '{3360, 2800, 1680};

  function automatic int unsigned pick_macro();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned tiles;
    int unsigned best;
    best = 0;
    best_area = '1;
    for (int macro = 0; macro < NumMacros; macro++) begin
      tiles = ((Depth + MacroDepths[macro] - 1) / MacroDepths[macro]) *
          ((Width + MacroWidths[macro] - 1) / MacroWidths[macro]);
      area = 64'(tiles) * (MacroSizeX[macro] + 2 * Margin) * (MacroSizeY[macro] + 2 * Margin);
      if (area < best_area) begin
        best_area = area;
        best = macro;
      end
    end
    return best;
  endfunction

  localparam int unsigned Macro = pick_macro();
  localparam int unsigned MacroDepth = MacroDepths[Macro];
  localparam int unsigned MacroWidth = MacroWidths[Macro];
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  // A tiling that leaves three quarters of its bits idle is refused
  localparam bit ShapeOk = UseFlops || (4 * Depth * Width >= Rows * Cols * MacroDepth * MacroWidth);

  if (!ShapeOk) begin : g_bad_shape
    $error("thb_ram_1r1w: no macro tiling for %0d x %0d", Depth, Width);
  end

  if (UseFlops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    logic [           Rows-1:0] read_en;
    logic [           Rows-1:0] write_en;
    logic [           RowW-1:0] read_row;
    logic [           RowW-1:0] write_row;
    logic [           RowW-1:0] read_row_q;
    logic [     MacroAddrW-1:0] macro_raddr;
    logic [     MacroAddrW-1:0] macro_waddr;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] rdata_wide  [2**RowW];

    // Address split
    if (Rows > 1) begin : g_rows
      assign read_row    = raddr_i[AddrW-1:MacroAddrW];
      assign write_row   = waddr_i[AddrW-1:MacroAddrW];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign read_row    = '0;
      assign write_row   = '0;
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign macro_waddr = MacroAddrW'(waddr_i);
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row_en
      assign read_en[row]  = re_i && (ReadAllRows || (read_row == RowW'(row)));
      assign write_en[row] = we_i && (write_row == RowW'(row));
    end

    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    // Row of the last read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    if (Cols * MacroWidth > Width) begin : g_spare
      logic [Cols*MacroWidth-Width-1:0] rdata_spare_unused;
      assign rdata_spare_unused = rdata_wide[read_row_q][Cols*MacroWidth-1:Width];
    end

    assign rdata_o = rdata_wide[read_row_q][Width-1:0];

    // Row codes past the last row read zero
    for (genvar row = Rows; row < 2 ** RowW; row++) begin : g_no_row
      assign rdata_wide[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_wide[col*MacroWidth+:MacroWidth];
        assign rdata_wide[row][col*MacroWidth+:MacroWidth] = rd;

        case (Macro)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_en[row]),
                .wen_in   (write_en[row]),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_en[row]),
                .wen_in   (write_en[row]),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_en[row]),
                .wen_in   (write_en[row]),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end

    `THB_ASSERT_CLK(one_read_row, ReadAllRows || $onehot0(read_en), clk_i, 1'b1)
    `THB_ASSERT_CLK(one_write_row, $onehot0(write_en), clk_i, 1'b1)

  end

  // Assertions
  `THB_ASSERT_INIT(shape_supported, ShapeOk)
  `THB_ASSERT_INIT(depth_two_or_more, Depth >= 2)
  `THB_ASSERT_CLK(read_in_range, re_i |-> 32'(raddr_i) < Depth, clk_i, 1'b1)
  `THB_ASSERT_CLK(write_in_range, we_i |-> 32'(waddr_i) < Depth, clk_i, 1'b1)

endmodule
