// Non-reset ASAP7 flop with a power-up value chosen by plusarg.
`timescale 1ns / 10ps

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  integer bit_index;

  // The stock model starts at X, which the reset check needs. A job run sets
  // +power_up_random=N (bit N of $random), because the netlist passes on the
  // X of a select input that is not chosen.
  initial begin
    if ($value$plusargs("power_up_random=%d", bit_index)) Q = $random >> bit_index;
  end

  always @(posedge CLK) Q <= D;

endmodule
