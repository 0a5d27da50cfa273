// Single-port RAM wrapper
//
// Arrays of up to 4,096 bits are flops. Larger ones are tiled from the ASAP7
// fakeram7 macros. We pick the macro whose tiling takes the least area once
// each footprint is grown by 5 um on every side, which keeps a large array from
// turning into many small macros. Rows of macros split the depth and only the
// addressed row is enabled. Columns split the width.
module thb_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,

    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "thb_assert.svh"

  localparam int unsigned FlopBits = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopBits;

  // Macro shapes, LEF footprints and margin in units of 10 nm
  localparam int unsigned NumMacros = 9;
  localparam longint unsigned Margin = 500;
  localparam int unsigned MacroDepths[NumMacros] = '{256, 2048, 256, 256, 64, 64, 64, 64, 128};
  localparam int unsigned MacroWidths[NumMacros] = '{256, 39, 32, 34, 256, 21, 25, 28, 64};
  localparam longint unsigned MacroSizeX[NumMacros] = '{
      3325,
      2033,
      836,
      893,
      3325,
      551,
      1311,
      1463,
      1672
  };
  localparam longint unsigned MacroSizeY[NumMacros] = '{
      8400,
      16660,
      4200,
      4200,
      4680,
      1120,
      600,
      600,
      2160
  };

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
    $error("thb_ram_sp: no macro tiling for %0d x %0d", Depth, Width);
  end

  if (UseFlops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    logic [           Rows-1:0] row_en;
    logic [           RowW-1:0] row_sel;
    logic [           RowW-1:0] row_q;
    logic [     MacroAddrW-1:0] macro_addr;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] rdata_wide [2**RowW];

    // Address split
    if (Rows > 1) begin : g_rows
      assign row_sel    = addr_i[AddrW-1:MacroAddrW];
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign row_sel    = '0;
      assign macro_addr = MacroAddrW'(addr_i);
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row_en
      assign row_en[row] = en_i && (row_sel == RowW'(row));
    end

    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    // Row of the last read
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_q <= row_sel;
      end
    end

    if (Cols * MacroWidth > Width) begin : g_spare
      logic [Cols*MacroWidth-Width-1:0] rdata_spare_unused;
      assign rdata_spare_unused = rdata_wide[row_q][Cols*MacroWidth-1:Width];
    end

    assign rdata_o = rdata_wide[row_q][Width-1:0];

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
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    `THB_ASSERT_CLK(one_row_enabled, $onehot0(row_en), clk_i, 1'b1)

  end

  // Assertions
  `THB_ASSERT_INIT(shape_supported, ShapeOk)
  `THB_ASSERT_INIT(depth_two_or_more, Depth >= 2)
  `THB_ASSERT_CLK(address_in_range, en_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
