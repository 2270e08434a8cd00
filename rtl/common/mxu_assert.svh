`ifndef MXU_ASSERT_SVH
`define MXU_ASSERT_SVH

// concurrent checks on clk_i, off while rst_ni is low and left out of synthesis
`ifdef SYNTHESIS
`define MXU_ASSERT(name, prop)
`define MXU_ASSUME(name, prop)
`define MXU_COVER(name, prop)
`define MXU_ASSERT_KNOWN(name, sig)
`define MXU_ASSERT_RST(name, reset_n, prop)
`elsif FORMAL
// the formal flow takes no sequence operator, X or simulation time, so a property read
// there must be an expression, and a known check has nothing to prove
`define MXU_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define MXU_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define MXU_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define MXU_ASSERT_KNOWN(name, sig)
`define MXU_ASSERT_RST(name, reset_n, prop) \
  name: assert property (@(posedge clk_i) disable iff (!(reset_n)) (prop));
`else
// checks skip the edge at time 0, because the simulator may clock once before the testbench
// drives the reset
`define MXU_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (prop)) \
    else $error("%m: %s failed", `"name`");
`define MXU_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (prop));
`define MXU_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (prop));
`define MXU_ASSERT_KNOWN(name, sig) \
  `MXU_ASSERT(name, !$isunknown(sig))

// the same check off while a named reset is low, for a module whose checks must follow
// a reset other than rst_ni
`define MXU_ASSERT_RST(name, reset_n, prop) \
  name: assert property (@(posedge clk_i) disable iff (!(reset_n) || $time == 0) (prop)) \
    else $error("%m: %s failed", `"name`");
`endif

`endif
