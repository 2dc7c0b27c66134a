// Assertion macros shared by every module.
`ifndef SLX_ASSERT_SVH
`define SLX_ASSERT_SVH

// Concurrent properties (implications, $stable, $isunknown) are read by Verilator
// and slang only, so they are dropped under FORMAL and SYNTHESIS. Properties for
// SymbiYosys use the SLX_*_IMM macros, which are kept under FORMAL.
`ifdef SLX_NO_ASSERT
`define SLX_CONCURRENT_OFF
`define SLX_IMMEDIATE_OFF
`elsif FORMAL
`define SLX_CONCURRENT_OFF
`elsif SYNTHESIS
`define SLX_CONCURRENT_OFF
`define SLX_IMMEDIATE_OFF
`endif

// Every body is wrapped in a SYNCASYNCNET waiver, because Verilator counts the
// asynchronous reset in a disable or enable condition as a synchronous use.

// CONCURRENT
`ifdef SLX_CONCURRENT_OFF

`define SLX_ASSERT(name, prop, clk, rst_n)
`define SLX_ASSUME(name, prop, clk, rst_n)
`define SLX_COVER(name, prop, clk, rst_n)
`define SLX_ASSERT_KNOWN(name, sig, clk, rst_n)
`define SLX_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)

`else

`define SLX_ASSERT(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed"); \
  /* verilator lint_on SYNCASYNCNET */

`define SLX_ASSUME(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %m failed"); \
  /* verilator lint_on SYNCASYNCNET */

`define SLX_COVER(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

`define SLX_ASSERT_KNOWN(name, sig, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %m failed: %b unknown", sig); \
  /* verilator lint_on SYNCASYNCNET */

// Valid must stay high and the payload stable until ready is seen.
`define SLX_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("assertion %m failed: valid dropped or payload changed before ready"); \
  /* verilator lint_on SYNCASYNCNET */

`endif

// IMMEDIATE, CLOCKED
`ifdef SLX_IMMEDIATE_OFF

`define SLX_ASSERT_IMM(name, expr, clk, rst_n)
`define SLX_ASSUME_IMM(name, expr, clk, rst_n)
`define SLX_COVER_IMM(name, expr, clk, rst_n)

`else

`define SLX_ASSERT_IMM(name, expr, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  always @(posedge clk) begin : name \
    if (rst_n) assert (expr); \
  end \
  /* verilator lint_on SYNCASYNCNET */

`define SLX_ASSUME_IMM(name, expr, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  always @(posedge clk) begin : name \
    if (rst_n) assume (expr); \
  end \
  /* verilator lint_on SYNCASYNCNET */

`define SLX_COVER_IMM(name, expr, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  always @(posedge clk) begin : name \
    if (rst_n) cover (expr); \
  end \
  /* verilator lint_on SYNCASYNCNET */

`endif

`endif  // SLX_ASSERT_SVH
