// Round-robin pick of the first request after the last grant.
module slx_rr_pick #(
    parameter  int unsigned N       = 2,
    localparam int unsigned IdxBits = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] request_i,
    input  logic [IdxBits-1:0] last_i,
    output logic               found_o,
    output logic [IdxBits-1:0] index_o
);

  always_comb begin
    int unsigned candidate;
    found_o = 1'b0;
    index_o = '0;
    for (int unsigned step = 1; step <= N; step++) begin
      candidate = 32'(last_i) + step;
      if (candidate >= N) candidate = candidate - N;
      if (!found_o && request_i[candidate]) begin
        found_o = 1'b1;
        index_o = IdxBits'(candidate);
      end
    end
  end

endmodule
