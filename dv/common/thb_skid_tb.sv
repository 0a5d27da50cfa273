// Random traffic through the skid buffer against a two-entry queue model
module thb_skid_tb;

  localparam int Cycles = 20000;
  localparam int ResetAt = 9000;
  localparam int PhaseCycles = 400;

  typedef logic [15:0] item_t;

  logic  clk_i = 1'b0;
  logic  rst_ni = 1'b0;
  int    cycle = 0;
  int    errors = 0;

  logic  in_valid = 1'b0;
  logic  in_ready;
  item_t in_data = '0;
  logic  out_valid;
  logic  out_ready = 1'b0;
  item_t out_data;

  item_t model[$];
  int unsigned in_percent = 50;
  int unsigned out_percent = 50;
  int transfers = 0;
  int streaming = 0;

  always #5 clk_i = !clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 1000) begin
      $fatal(1, "watchdog: test did not finish");
    end
  end

  thb_skid #(
      .T(item_t)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_data)
  );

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

  // Check against the model before each edge
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (in_ready != (model.size() < 2)) begin
        $error("in_ready %0b with %0d entries", in_ready, model.size());
        errors++;
      end
      if (out_valid != (model.size() != 0)) begin
        $error("out_valid %0b with %0d entries", out_valid, model.size());
        errors++;
      end
      if (in_valid && in_ready && out_valid && out_ready) begin
        streaming++;
      end
      if (out_valid && out_ready && model.size() != 0) begin
        if (out_data != model[0]) begin
          $error("out %h, expected %h", out_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        transfers++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end
  end

  // Drive after each edge, holding an offered item until taken
  always @(negedge clk_i) begin
    if (cycle % PhaseCycles == 0) begin
      in_percent  = pick_percent();
      out_percent = pick_percent();
    end
    if (!in_valid || in_ready || !rst_ni) begin
      in_valid = ($urandom_range(99) < in_percent);
      in_data  = item_t'($urandom());
    end
    out_ready = ($urandom_range(99) < out_percent);
  end

  initial begin
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // Reset in mid-traffic
    wait (cycle == ResetAt);
    @(negedge clk_i);
    rst_ni = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b1;

    wait (cycle == Cycles);
    @(negedge clk_i);
    $display("%0d transfers, %0d cycles streaming in and out", transfers, streaming);
    if (transfers < Cycles / 10 || streaming < Cycles / 20) begin
      $error("too little traffic");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
