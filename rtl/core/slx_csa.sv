// Row of full adders, three vectors to a sum and a carry vector.
module slx_csa #(
    parameter int unsigned Width = 8
) (
    input  logic [Width-1:0] x_i,
    input  logic [Width-1:0] y_i,
    input  logic [Width-1:0] z_i,
    input  logic             slot_i,      // bit 0 of the carry vector is free
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] carry_o,
    output logic             carry_out_o  // carry dropped at the top
);

  logic [Width-1:0] majority;

  assign sum_o = x_i ^ y_i ^ z_i;
  assign majority = (x_i & y_i) | (x_i & z_i) | (y_i & z_i);
  assign carry_o = {majority[Width-2:0], slot_i};
  assign carry_out_o = majority[Width-1];

endmodule
