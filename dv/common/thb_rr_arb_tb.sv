// Round-robin grants against a pointer model, with a fairness bound
module thb_rr_arb_tb;

  localparam int NumDuts = 3;
  localparam int unsigned Sizes[NumDuts] = '{2, 4, 5};
  localparam int Cycles = 20000;
  localparam int ResetAt = 7000;
  localparam int PhaseCycles = 300;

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
    localparam int unsigned N = Sizes[d];
    localparam int unsigned IdxW = $clog2(N);

    logic [N-1:0] req = '0;
    logic [N-1:0] grant;
    logic [IdxW-1:0] grant_idx;
    logic advance = 1'b0;
    logic [N-1:0] served = '0;

    int pointer = 0;
    int waited[N];
    int worst_wait = 0;
    int serves = 0;
    int unsigned req_percent = 50;
    int unsigned serve_percent = 50;

    thb_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i,
        .rst_ni,
        .req_i      (req),
        .grant_o    (grant),
        .grant_idx_o(grant_idx),
        .advance_i  (advance)
    );

    initial begin
      for (int i = 0; i < N; i++) begin
        waited[i] = 0;
      end
    end

    // Check the grant against the model before each edge
    always @(posedge clk_i) begin
      if (!rst_ni) begin
        pointer = 0;
        for (int i = 0; i < N; i++) begin
          waited[i] = 0;
        end
        served = '0;
      end else begin
        logic [N-1:0] expected;
        int winner;
        expected = '0;
        winner   = -1;
        for (int step = 0; step < N; step++) begin
          int candidate;
          candidate = (pointer + step) % N;
          if (winner < 0 && req[candidate]) begin
            winner = candidate;
          end
        end
        if (winner >= 0) begin
          expected[winner] = 1'b1;
        end
        if (grant != expected) begin
          $error("N=%0d: grant %b, expected %b (req %b, pointer %0d)", N, grant, expected, req,
                 pointer);
          errors++;
        end
        if (winner >= 0 && int'(grant_idx) != winner) begin
          $error("N=%0d: grant index %0d, expected %0d", N, grant_idx, winner);
          errors++;
        end
        served = '0;
        if (advance && winner >= 0) begin
          served[winner] = 1'b1;
          serves++;
          pointer = (winner + 1) % N;
          for (int i = 0; i < N; i++) begin
            if (i == winner) begin
              waited[i] = 0;
            end else if (req[i]) begin
              waited[i]++;
              if (waited[i] > worst_wait) begin
                worst_wait = waited[i];
              end
              if (waited[i] > N - 1) begin
                $error("N=%0d: requester %0d passed over %0d times", N, i, waited[i]);
                errors++;
              end
            end
          end
        end
      end
    end

    // Requests hold until served
    always @(negedge clk_i) begin
      if (cycle % PhaseCycles == 0) begin
        req_percent   = pick_percent();
        serve_percent = pick_percent();
      end
      for (int i = 0; i < N; i++) begin
        if (served[i] || !req[i] || !rst_ni) begin
          req[i] = ($urandom_range(99) < req_percent);
        end
      end
      advance = (req != '0) && ($urandom_range(99) < serve_percent);
    end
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
    $display("N=2: %0d serves, worst wait %0d", g_dut[0].serves, g_dut[0].worst_wait);
    $display("N=4: %0d serves, worst wait %0d", g_dut[1].serves, g_dut[1].worst_wait);
    $display("N=5: %0d serves, worst wait %0d", g_dut[2].serves, g_dut[2].worst_wait);
    if (g_dut[0].serves < Cycles / 10 || g_dut[1].serves < Cycles / 10 ||
        g_dut[2].serves < Cycles / 10 || g_dut[2].worst_wait != 4) begin
      $error("too little traffic to reach the fairness bound");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
