// Always-clocked timers
//
// The timestamp advances by one every TS_PRESCALE + 1 cycles and wraps at 28
// bits. The prescaler counts up and restarts when it reaches the configured
// value, so a smaller value written mid-count takes effect at once.
module thb_timers
  import thb_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the prescaler is read
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic [TimestampW-1:0] timestamp_o
);

  `include "thb_assert.svh"

  logic [    TimerW-1:0] prescale_q;
  logic [TimestampW-1:0] timestamp_q;
  logic                  tick;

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

  // Assertions
  `THB_ASSERT_KNOWN(prescale_known, cfg_i.ts_prescale)
  `THB_ASSERT(timestamp_steps, $stable(timestamp_q) || timestamp_q == $past(timestamp_q) + 1'b1)
  `THB_COVER(timestamp_wraps, tick && timestamp_q == '1)

endmodule
