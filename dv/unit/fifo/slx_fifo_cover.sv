// Cover points of the FIFO unit test.
module slx_fifo_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic push_valid_i,
    input logic push_ready_o,
    input logic pop_valid_o,
    input logic pop_ready_i,
    input logic full_o,
    input logic empty_o
);

  // Verible would put every bin of a coverpoint on one line, so the
  // covergroups are left out of formatting.
  // verilog_format: off
  covergroup slx_fifo_cg;
    level: coverpoint {full_o, empty_o} {
      bins empty = {2'b01};
      bins partial = {2'b00};
      bins full = {2'b10};
    }
    push: coverpoint {push_valid_i, push_ready_o} {
      bins idle = {2'b00, 2'b01};
      bins refused = {2'b10};
      bins taken = {2'b11};
    }
    pop: coverpoint {pop_valid_o, pop_ready_i} {
      bins idle = {2'b00, 2'b01};
      bins held = {2'b10};
      bins taken = {2'b11};
    }
    clear: coverpoint clear_i;
    push_pop: cross push, pop;
    clear_level: cross clear, level;
  endgroup
  // verilog_format: on

  slx_fifo_cg fifo_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) fifo_cg.sample();
  end

endmodule

bind slx_fifo slx_fifo_cover fifo_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(clear_i),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .pop_valid_o(pop_valid_o),
    .pop_ready_i(pop_ready_i),
    .full_o(full_o),
    .empty_o(empty_o)
);
