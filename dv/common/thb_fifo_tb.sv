// Random push and pop against a queue model at several depths
module thb_fifo_tb;

  localparam int NumDuts = 6;
  localparam int unsigned Depths[NumDuts] = '{1, 2, 3, 4, 5, 8};
  localparam int Cycles = 20000;
  localparam int ResetAt = 12000;
  localparam int PhaseCycles = 500;

  typedef logic [15:0] item_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk_i = !clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 1000) begin
      $fatal(1, "watchdog: test did not finish");
    end
  end

  // Several load mixes, changed every phase
  function automatic int unsigned pick_percent();
    case ($urandom_range(
        3
    ))
      0: return 10;
      1: return 50;
      2: return 90;
      default: return 100;
    endcase
  endfunction

  for (genvar d = 0; d < NumDuts; d++) begin : g_dut
    localparam int unsigned Depth = Depths[d];
    localparam int unsigned LevelW = $clog2(Depth + 1);

    logic push_valid = 1'b0;
    logic push_ready;
    item_t push_data = '0;
    logic pop_valid;
    logic pop_ready = 1'b0;
    item_t pop_data;
    logic [LevelW-1:0] level;

    item_t model[$];
    int unsigned push_percent = 50;
    int unsigned pop_percent = 50;
    int pops = 0;
    int full_cycles = 0;

    thb_fifo #(
        .T    (item_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i,
        .rst_ni,
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_i      (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_o       (pop_data),
        .level_o     (level)
    );

    // Check against the model before each edge
    always @(posedge clk_i) begin
      if (!rst_ni) begin
        model.delete();
      end else begin
        if (int'(level) != model.size()) begin
          $error("depth %0d: level %0d, model %0d", Depth, level, model.size());
          errors++;
        end
        if (pop_valid != (model.size() != 0)) begin
          $error("depth %0d: pop_valid %0b with %0d entries", Depth, pop_valid, model.size());
          errors++;
        end
        if (push_ready != ((model.size() < Depth) || pop_ready)) begin
          $error("depth %0d: push_ready %0b with %0d entries, pop_ready %0b", Depth, push_ready,
                 model.size(), pop_ready);
          errors++;
        end
        if (pop_valid && pop_ready && model.size() != 0) begin
          if (model.size() == Depth && push_valid) begin
            full_cycles++;
          end
          if (pop_data != model[0]) begin
            $error("depth %0d: popped %h, expected %h", Depth, pop_data, model[0]);
            errors++;
          end
          void'(model.pop_front());
          pops++;
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
        end
      end
    end

    // Drive after each edge, holding an offered item until taken
    always @(negedge clk_i) begin
      if (cycle % PhaseCycles == 0) begin
        push_percent = pick_percent();
        pop_percent  = pick_percent();
      end
      if (!push_valid || push_ready || !rst_ni) begin
        push_valid = ($urandom_range(99) < push_percent);
        push_data  = item_t'($urandom());
      end
      pop_ready = ($urandom_range(99) < pop_percent);
    end
  end

  initial begin
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // Reset in mid-traffic
    wait (cycle == ResetAt);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b1;

    wait (cycle == Cycles);
    @(negedge clk_i);
    for (int d = 0; d < NumDuts; d++) begin
      int dut_pops;
      int dut_full;
      case (d)
        0: begin
          dut_pops = g_dut[0].pops;
          dut_full = g_dut[0].full_cycles;
        end
        1: begin
          dut_pops = g_dut[1].pops;
          dut_full = g_dut[1].full_cycles;
        end
        2: begin
          dut_pops = g_dut[2].pops;
          dut_full = g_dut[2].full_cycles;
        end
        3: begin
          dut_pops = g_dut[3].pops;
          dut_full = g_dut[3].full_cycles;
        end
        4: begin
          dut_pops = g_dut[4].pops;
          dut_full = g_dut[4].full_cycles;
        end
        default: begin
          dut_pops = g_dut[5].pops;
          dut_full = g_dut[5].full_cycles;
        end
      endcase
      $display("depth %0d: %0d pops, %0d push and pop when full", Depths[d], dut_pops, dut_full);
      if (dut_pops < Cycles / 10 || dut_full == 0) begin
        $error("depth %0d: too little traffic", Depths[d]);
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
