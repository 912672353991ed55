// Assertion macros shared by every unit

`ifndef AME_ASSERT_SVH
`define AME_ASSERT_SVH

`ifndef SYNTHESIS

// The linter reads disable iff as a synchronous use of the reset and then
// flags every asynchronously reset module with SYNCASYNCNET, so each macro
// waives that warning around its own assertion.

// Each assertion and cover stays off until its clock has seen the reset
// asserted. The synchronized reset powers up random like every other flop,
// so without this flag an assertion can fire on unreset state at the first
// edge, before any reset has reached the unit. The flag is no design logic,
// so it stays out of line and branch coverage.
`define AME_RESET_SEEN(name, clk, rst_n) \
  bit name``_reset_seen; \
  /* verilator coverage_off */ \
  initial name``_reset_seen = 1'b0; \
  always @(posedge (clk)) if (!(rst_n)) name``_reset_seen <= 1'b1; \
  /* verilator coverage_on */

`define AME_ASSERT(name, prop, clk, rst_n) \
  `AME_RESET_SEEN(name, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n) || !name``_reset_seen) (prop)) \
    else $error("assertion %s failed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

`define AME_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `AME_RESET_SEEN(name, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n) || !name``_reset_seen) \
    !$isunknown(sig)) \
    else $error("assertion %s failed: %s is unknown", `"name`", `"sig`"); \
  /* verilator lint_on SYNCASYNCNET */

// Once valid is up without ready, valid stays up and data holds until ready
`define AME_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n) \
  `AME_RESET_SEEN(name, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n) || !name``_reset_seen) \
    ((valid) && !(ready)) |=> ((valid) && $stable(data))) \
    else $error("assertion %s failed: handshake dropped or changed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

`define AME_COVER(name, prop, clk, rst_n) \
  `AME_RESET_SEEN(name, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: cover property (@(posedge (clk)) disable iff (!(rst_n) || !name``_reset_seen) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

`else

`define AME_RESET_SEEN(name, clk, rst_n)
`define AME_ASSERT(name, prop, clk, rst_n)
`define AME_ASSERT_KNOWN(name, sig, clk, rst_n)
`define AME_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define AME_COVER(name, prop, clk, rst_n)

`endif

`endif
