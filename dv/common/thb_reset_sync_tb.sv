// Reset synchronizer in functional and scan mode against a model
module thb_reset_sync_tb;

  localparam int Period = 10;
  localparam int Steps = 4000;
  localparam int MinReleases = 100;

  logic clk_i = 1'b0;
  logic clk_run = 1'b1;
  logic rst_ni = 1'b1;
  logic test_en_i = 1'b0;
  logic rst_no;

  logic fell_since_edge = 1'b0;

  int   errors = 0;
  int   checks = 0;
  int   edges_since_release = 0;
  int   func_releases = 0;
  int   func_short_pulses = 0;
  int   test_releases = 0;
  int   test_asserts = 0;
  int   test_stopped_clock = 0;

  // Edges at 5, 15, 25, ...; the bench changes its inputs only between them
  always begin
    #(Period / 2);
    if (clk_run) begin
      clk_i = !clk_i;
    end else begin
      clk_i = 1'b0;
    end
  end

  thb_reset_sync u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i,
      .rst_no
  );

  // Model: released on the second rising edge after rst_ni rises
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_since_release <= 0;
    end else if (edges_since_release < 2) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  function automatic logic expected();
    return test_en_i ? rst_ni : (edges_since_release >= 2);
  endfunction

  // Checked a step after every change, so that the model and the flops have
  // both settled
  always @(rst_ni or test_en_i or clk_i) begin
    #1;
    checks++;
    if (rst_no !== expected()) begin
      $error("rst_no %b, expected %b (test_en %b, rst_ni %b, %0d edges)", rst_no, expected(),
             test_en_i, rst_ni, edges_since_release);
      errors++;
    end
  end

  always @(posedge rst_no) begin
    if (test_en_i) begin
      test_releases++;
    end else begin
      func_releases++;
    end
  end

  // A pulse between two edges is not seen by the samples below
  always @(negedge rst_ni) begin
    fell_since_edge = 1'b1;
  end

  always @(posedge clk_i) begin
    fell_since_edge <= 1'b0;
  end

  // Functional mode: release on the second edge, never earlier
  released_before_second_edge :
  assert property (@(posedge clk_i) !test_en_i && !$past(
      test_en_i
  ) && !$past(
      test_en_i, 2
  ) && $rose(
      rst_ni
  ) |-> !rst_no ##1
      (!rst_no || !rst_ni || test_en_i))
  else begin
    $error("released before the second edge");
    errors++;
  end

  released_after_two_edges :
  assert property (@(posedge clk_i) !test_en_i && !$past(
      test_en_i
  ) && !$past(
      test_en_i, 2
  ) && !fell_since_edge && !$past(
      fell_since_edge
  ) && $past(
      rst_ni, 2
  ) |-> rst_no)
  else begin
    $error("not released after two edges");
    errors++;
  end

  // Either mode: asserted whenever the pin is low
  assert_follows_pin :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else begin
    $error("rst_no high while rst_ni is low");
    errors++;
  end

  // Scan mode: the pin and nothing else
  test_mode_from_pin :
  assert property (@(posedge clk_i) test_en_i |-> rst_no == rst_ni)
  else begin
    $error("scan mode: rst_no differs from rst_ni");
    errors++;
  end

  task automatic wait_between_edges(int unsigned periods);
    repeat (periods) #(Period);
  endtask

  initial begin
    int unsigned pulse;

    // A falling edge on rst_ni, since its initial value makes no event
    #1 rst_ni = 1'b0;

    // Start a little after an edge, so that every change below falls between
    // edges
    #(Period / 2 + 1);
    wait_between_edges(3);

    for (int step = 0; step < Steps; step++) begin
      case ($urandom_range(
          9
      ))
        // Functional reset pulse of a few cycles, or shorter than one
        0, 1, 2, 3: begin
          test_en_i = 1'b0;
          rst_ni = 1'b0;
          if ($urandom_range(3) == 0) begin
            pulse = $urandom_range(2, Period / 2 - 2);
            #(pulse);
            rst_ni = 1'b1;
            #(Period - pulse);
            func_short_pulses++;
          end else begin
            wait_between_edges($urandom_range(1, 4));
            rst_ni = 1'b1;
          end
          wait_between_edges($urandom_range(0, 4));
        end

        // Scan mode with the clock running, as in shift and capture
        4, 5, 6: begin
          test_en_i = 1'b1;
          repeat ($urandom_range(
              1, 6
          )) begin
            wait_between_edges($urandom_range(0, 2));
            if (rst_ni) begin
              test_asserts++;
            end
            rst_ni = !rst_ni;
          end
          wait_between_edges($urandom_range(0, 2));
        end

        // Scan mode with the clock stopped: reset still follows the pin
        7: begin
          test_en_i = 1'b1;
          clk_run   = 1'b0;

          // Let the clock finish its high phase first. Verilator dropped a pin
          // change that fell on the clock's last falling edge, and rst_no then
          // kept its old value.
          wait (!clk_i);
          #1;
          repeat (4) begin
            #($urandom_range(2, 3 * Period));
            rst_ni = !rst_ni;
            test_stopped_clock++;
          end
          #2;
          clk_run = 1'b1;
          @(posedge clk_i);
          #2;
        end

        // Leave scan mode with the pin high: the flops already hold the release
        default: begin
          rst_ni = 1'b1;
          wait_between_edges(3);
          test_en_i = 1'b0;
          wait_between_edges($urandom_range(0, 3));
        end
      endcase
    end

    test_en_i = 1'b0;
    rst_ni = 1'b1;
    wait_between_edges(4);

    $display("%0d checks, %0d functional releases (%0d after pulses under a cycle)", checks,
             func_releases, func_short_pulses);
    $display("scan mode: %0d releases, %0d asserts, %0d pin changes with the clock stopped",
             test_releases, test_asserts, test_stopped_clock);
    if (func_releases < MinReleases || test_releases < MinReleases || test_asserts < MinReleases
        || func_short_pulses < MinReleases / 4 || test_stopped_clock < MinReleases) begin
      $error("too few cases");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
