// One-hot round-robin pick of the first request above the last grant.
module slx_rr_onehot #(
    parameter int unsigned N = 2
) (
    input  logic [N-1:0] request_i,
    input  logic [N-1:0] last_i,     // one-hot
    output logic [N-1:0] pick_o      // one-hot, zero without a request
);

  logic [N-1:0] above;
  logic [N-1:0] pending;

  always_comb begin
    above = '0;
    for (int unsigned i = 1; i < N; i++) begin
      above[i] = above[i-1] | last_i[i-1];
    end
  end

  assign pending = (|(request_i & above)) ? (request_i & above) : request_i;
  assign pick_o  = pending & (~pending + 1'b1);

endmodule
