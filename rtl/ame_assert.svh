// Assertion macros shared by every unit

`ifndef AME_ASSERT_SVH
`define AME_ASSERT_SVH

`ifndef SYNTHESIS

// The linter reads disable iff as a synchronous use of the reset and then
// flags every asynchronously reset module with SYNCASYNCNET, so each macro
// waives that warning around its own assertion.

`define AME_ASSERT(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

`define AME_ASSERT_KNOWN(name, sig, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed: %s is unknown", `"name`", `"sig`"); \
  /* verilator lint_on SYNCASYNCNET */

// Once valid is up without ready, valid stays up and data holds until ready
`define AME_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(data))) \
    else $error("assertion %s failed: handshake dropped or changed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

`define AME_COVER(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: cover property (@(posedge (clk)) disable iff (!(rst_n)) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

`else

`define AME_ASSERT(name, prop, clk, rst_n)
`define AME_ASSERT_KNOWN(name, sig, clk, rst_n)
`define AME_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define AME_COVER(name, prop, clk, rst_n)

`endif

`endif
