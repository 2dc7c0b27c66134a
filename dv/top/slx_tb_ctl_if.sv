// Reset, strap and interrupt of the engine, driven and watched by the tests.
interface slx_tb_ctl_if (
    input logic clk
);
  logic rst_n;
  logic debug_en;
  logic irq;
endinterface
