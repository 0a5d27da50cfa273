// Always-clocked timers
//
// The timestamp advances by one every TS_PRESCALE + 1 cycles and wraps at 28
// bits. The prescaler counts up and restarts when it reaches the configured
// value, so a smaller value written mid-count takes effect at once. The scrub
// and checkpoint tokens count timestamp steps down from their period and pulse
// in the cycle the last step of a period shows on timestamp_o.
module thb_timers
  import thb_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the prescaler and the two periods are read
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic [TimestampW-1:0] timestamp_o,
    output logic                  scrub_token_o,
    output logic                  ckpt_token_o
);

  `include "thb_assert.svh"

  localparam int unsigned NumTokens = 2;
  localparam int unsigned TokenScrub = 0;
  localparam int unsigned TokenCkpt = 1;

  logic [    TimerW-1:0] prescale_q;
  logic [TimestampW-1:0] timestamp_q;
  logic                  tick;

  logic [TimestampW-1:0] period      [NumTokens];
  logic [TimestampW-1:0] period_q    [NumTokens];
  logic [TimestampW-1:0] remaining_q [NumTokens];
  logic [ NumTokens-1:0] restart;
  logic [ NumTokens-1:0] token_q;

  assign tick = prescale_q >= cfg_i.ts_prescale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q  <= '0;
      timestamp_q <= '0;
    end else if (tick) begin
      prescale_q  <= '0;
      timestamp_q <= timestamp_q + 1'b1;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  assign timestamp_o = timestamp_q;

  // Tokens
  assign period[TokenScrub] = cfg_i.scrub_period;
  assign period[TokenCkpt] = cfg_i.ckpt_period;

  // remaining_q is 0 only while the period is 0, and then it holds. A changed
  // period reloads the count, and a step in that same cycle is not counted.
  for (genvar token = 0; token < NumTokens; token++) begin : g_token
    assign restart[token] = period[token] != period_q[token];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        period_q[token]    <= '0;
        remaining_q[token] <= '0;
        token_q[token]     <= 1'b0;
      end else begin
        period_q[token] <= period[token];
        token_q[token]  <= 1'b0;
        if (restart[token]) begin
          remaining_q[token] <= period[token];
        end else if (tick && remaining_q[token] == TimestampW'(1)) begin
          remaining_q[token] <= period_q[token];
          token_q[token]     <= 1'b1;
        end else if (tick && remaining_q[token] != '0) begin
          remaining_q[token] <= remaining_q[token] - 1'b1;
        end
      end
    end

    `THB_ASSERT(token_off_at_zero,
                period_q[token] == '0 |-> remaining_q[token] == '0 && !token_q[token])
    `THB_ASSERT(token_within_period, remaining_q[token] <= period_q[token])
    `THB_ASSERT_PAST(token_after_step, token_q[token] |-> $past(tick))
  end

  assign scrub_token_o = token_q[TokenScrub];
  assign ckpt_token_o  = token_q[TokenCkpt];

  // Assertions
  `THB_ASSERT_KNOWN(prescale_known, cfg_i.ts_prescale)
  `THB_ASSERT_KNOWN(periods_known, {cfg_i.scrub_period, cfg_i.ckpt_period})
  `THB_ASSERT_PAST(timestamp_steps, $stable(timestamp_q) || timestamp_q == $past(timestamp_q)
                   + 1'b1)
  `THB_COVER(timestamp_wraps, tick && timestamp_q == '1)
  `THB_COVER(scrub_token, scrub_token_o)
  `THB_COVER(ckpt_token, ckpt_token_o)
  `THB_COVER(period_changed_mid_count, restart[TokenScrub] && remaining_q[TokenScrub] != '0)

endmodule
