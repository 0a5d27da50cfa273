// Bucket list of a PB: max(ceil(1024 * curpgs / maxpgs), 1) - 1
//
// A radix-4 divider unrolled over five stages, each of which tries the
// divisor, twice and three times it at once, with a sixth stage that rounds up
// and picks the list. It takes one operand pair
// per cycle and never stalls, and the payload travels beside the operands.
// curpgs = 0 gives list 0, and curpgs >= maxpgs (a full PB, or counts out of
// range) gives list 1,023, so only curpgs < maxpgs is divided.
module thb_blocks_div
  import thb_pkg::*;
#(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  valid_i,
    input logic [PbLuCountW-1:0] curpgs_i,
    input logic [PbLuCountW-1:0] maxpgs_i,
    input T                      payload_i,

    output logic               valid_o,
    output logic               valid_next_o,
    output logic               busy_o,
    output logic [BucketW-1:0] list_o,
    output T                   payload_o
);

  `include "thb_assert.svh"

  localparam int unsigned QuotW = BucketW;
  localparam int unsigned StepsPerStage = 2;
  localparam int unsigned NumStages = QuotW / StepsPerStage;
  localparam int unsigned RemW = PbLuCountW + 1;

  localparam int unsigned TrialW = PbLuCountW + 3;

  typedef struct packed {
    logic                  zero;
    logic                  full;
    logic [RemW-1:0]       rem;
    logic [PbLuCountW-1:0] divisor;
    logic [PbLuCountW+1:0] divisor3;
    logic [QuotW-1:0]      quot;
  } div_t;

  logic [NumStages:0] valid_q;
  div_t               div_q    [NumStages+1];
  T                   payload_q[NumStages+1];

  // Operands in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      div_q[0].zero     <= curpgs_i == '0;
      div_q[0].full     <= curpgs_i >= maxpgs_i;
      div_q[0].rem      <= RemW'(curpgs_i);
      div_q[0].divisor  <= maxpgs_i;
      div_q[0].divisor3 <= (PbLuCountW + 2)'(maxpgs_i) + {1'b0, maxpgs_i, 1'b0};
      div_q[0].quot     <= '0;
      payload_q[0]      <= payload_i;
    end
  end

  // Two quotient bits per stage. The remainder stays below the divisor, so
  // each digit is at most 3.
  for (genvar stage = 0; stage < NumStages; stage++) begin : g_stage
    div_t next;

    always_comb begin
      logic [TrialW-1:0] shifted;
      logic [TrialW-1:0] less_one;
      logic [TrialW-1:0] less_two;
      logic [TrialW-1:0] less_three;
      next       = div_q[stage];
      shifted    = TrialW'({div_q[stage].rem, 2'b00});
      less_one   = shifted - TrialW'(div_q[stage].divisor);
      less_two   = shifted - TrialW'({div_q[stage].divisor, 1'b0});
      less_three = shifted - TrialW'(div_q[stage].divisor3);
      if (!less_three[TrialW-1]) begin
        next.rem  = RemW'(less_three);
        next.quot = {div_q[stage].quot[QuotW-3:0], 2'd3};
      end else if (!less_two[TrialW-1]) begin
        next.rem  = RemW'(less_two);
        next.quot = {div_q[stage].quot[QuotW-3:0], 2'd2};
      end else if (!less_one[TrialW-1]) begin
        next.rem  = RemW'(less_one);
        next.quot = {div_q[stage].quot[QuotW-3:0], 2'd1};
      end else begin
        next.rem  = RemW'(shifted);
        next.quot = {div_q[stage].quot[QuotW-3:0], 2'd0};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[stage+1] <= 1'b0;
      end else begin
        valid_q[stage+1] <= valid_q[stage];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[stage]) begin
        div_q[stage+1]     <= next;
        payload_q[stage+1] <= payload_q[stage];
      end
    end
  end

  // Round up and take one off: floor + (rem != 0) - 1
  logic               valid_out_q;
  logic [BucketW-1:0] list_q;
  T                   payload_out_q;
  div_t               last;

  assign last = div_q[NumStages];

  // The divisor is only checked by an assertion after the last stage
  logic unused_divisor;
  assign unused_divisor = ^{last.divisor, last.divisor3};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q <= 1'b0;
    end else begin
      valid_out_q <= valid_q[NumStages];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[NumStages]) begin
      if (last.zero) begin
        list_q <= '0;
      end else if (last.full) begin
        list_q <= '1;
      end else if (last.rem != '0) begin
        list_q <= last.quot;
      end else begin
        list_q <= last.quot - 1'b1;
      end
      payload_out_q <= payload_q[NumStages];
    end
  end

  assign valid_o      = valid_out_q;
  assign valid_next_o = valid_q[NumStages];
  assign busy_o       = (valid_q != '0) || valid_out_q;
  assign list_o       = list_q;
  assign payload_o    = payload_out_q;

  // Assertions
  `THB_ASSERT_INIT(even_split, QuotW % StepsPerStage == 0)
  `THB_ASSERT_KNOWN(valid_known, valid_i)
  `THB_ASSERT(remainder_below_divisor,
              valid_q[NumStages] && !last.full |-> last.rem < RemW'(last.divisor))

endmodule
