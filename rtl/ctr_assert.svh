// Assertion macros

`ifndef CTR_ASSERT_SVH
`define CTR_ASSERT_SVH

// Concurrent assertion on clk_i, off in reset and in synthesis
`ifndef SYNTHESIS
`define CTR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
  else $error("%m: %s failed", `"name`");
`define CTR_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
  else $error("%m: %s failed", `"name`");
`define CTR_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define CTR_ASSERT(name, prop)
`define CTR_ASSUME(name, prop)
`define CTR_COVER(name, prop)
`endif

// Valid held with stable payload until ready
`define CTR_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  `CTR_ASSERT(name``_hold, (valid) && !(ready) |=> (valid) && $stable(payload))

// Signal known after reset
`define CTR_ASSERT_KNOWN(name, sig) \
  `CTR_ASSERT(name, !$isunknown(sig))

`endif
