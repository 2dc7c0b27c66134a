// Cover points of the reduction loop unit test.
module slx_ctl_cover
  import slx_core_pkg::*;
#(
    parameter int unsigned NS = 1,
    parameter int unsigned D  = 5
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input slx_cmd_e                          cmd_i,
    input logic        [NS-1:0][AbLines-1:0] sel_a_o,
    input logic        [NS-1:0][BzLines-1:0] sel_u_o,
    input logic signed [ D-1:0]              delta_o,
    input logic                              zero_run_o
);

  // Selects are one-hot, so the index of the first set line names the update.
  function automatic int unsigned line_of(input logic [BzLines-1:0] select);
    for (int line = 0; line < BzLines; line++) begin
      if (select[line]) return line;
    end
    return BzLines;
  endfunction

  // Verible would put every bin of a coverpoint on one line, so the
  // covergroups are left out of formatting.
  // verilog_format: off
  covergroup slx_ctl_cg;
    command: coverpoint cmd_i {
      bins hold = {CMD_HOLD};
      bins iterate = {CMD_ITER};
      bins clear = {CMD_CLEAR};
      bins init = {CMD_INIT};
      bins read_ab = {CMD_READ_AB};
      bins read_bz = {CMD_READ_BZ};
    }
    a_line: coverpoint line_of(BzLines'(sel_a_o[0])) {
      bins line[] = {[0 : AbLines - 1]};
    }
    u_line: coverpoint line_of(sel_u_o[0]) {
      bins line[] = {[0 : BzLines - 1]};
    }
    delta: coverpoint $signed(delta_o) iff (cmd_i == CMD_ITER) {
      bins negative = {[$ : -1]};
      bins zero = {0};
      bins positive = {[1 : $]};
    }
    zero_run: coverpoint zero_run_o;
  endgroup
  // verilog_format: on

  slx_ctl_cg ctl_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni) ctl_cg.sample();
  end

endmodule

bind slx_ctl slx_ctl_cover #(
    .NS(NS),
    .D (D)
) ctl_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cmd_i(cmd_i),
    .sel_a_o(sel_a_o),
    .sel_u_o(sel_u_o),
    .delta_o(delta_o),
    .zero_run_o(zero_run_o)
);
