// Assertion macros used by every module
`ifndef THB_ASSERT_SVH
`define THB_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion on the module's clk_i, off during reset
`define THB_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

// Same on an explicit clock and reset
`define THB_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// A property that looks back past its own edge ($past, $stable, |=> or ##).
// A reset released while the clock is stopped, as scan mode allows, leaves the
// sampled history from before it, and a simulator may also keep attempts that
// started then. So each such property keeps a flag that is set only by an edge
// out of reset, and it is checked only while that flag is set.
`define THB_ASSERT_PAST_CLK(name, prop, clk, rst_n) \
  logic name``_armed_q; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!(rst_n)) name``_armed_q <= 1'b0; \
    else name``_armed_q <= 1'b1; \
  end \
  name : assert property (@(posedge clk) disable iff (!(rst_n) || !name``_armed_q) \
    name``_armed_q |-> (prop)) else $error("%m: %s", `"name`");

`define THB_ASSERT_PAST(name, prop) \
  `THB_ASSERT_PAST_CLK(name, prop, clk_i, rst_ni)

`define THB_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define THB_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// No X on a signal outside reset
`define THB_ASSERT_KNOWN(name, sig) \
  `THB_ASSERT(name, !$isunknown(sig))

// Valid/ready: valid holds and payload is stable until accepted
`define THB_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  `THB_ASSERT_PAST(name, (valid) && !(ready) |=> (valid) && $stable(payload))

// Elaboration-time check of parameters
`define THB_ASSERT_INIT(name, expr) \
  initial begin : name \
    if (!(expr)) $fatal(1, "%m: %s", `"name`"); \
  end

`else

`define THB_ASSERT(name, prop)
`define THB_ASSERT_CLK(name, prop, clk, rst_n)
`define THB_ASSERT_PAST_CLK(name, prop, clk, rst_n)
`define THB_ASSERT_PAST(name, prop)
`define THB_ASSUME(name, prop)
`define THB_COVER(name, prop)
`define THB_ASSERT_KNOWN(name, sig)
`define THB_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define THB_ASSERT_INIT(name, expr)

`endif

`endif
