// Every W = 8 pair through slx_red and slx_ctl, with the reduction properties bound in.
module tb_slx_red_loop
  import slx_pkg::*;
  import slx_core_pkg::*;
;

  localparam int unsigned W = 8;
  localparam int unsigned NA = W + 2;
  localparam int unsigned NB = W + 4;
  localparam int unsigned NS = slx_slices(W);
  localparam int unsigned D = slx_delta_bits(W);
  localparam int unsigned RunCycles = slx_ct_iterations(W) + 3;  // bound, lag and a margin

  logic clk;
  logic rst_n;
  slx_cmd_e cmd;
  slx_const_cmd_e const_cmd;
  logic [W-1:0] a0, b0;
  int unsigned errors;
  int unsigned jobs;

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic [NS-1:0][AbLines-1:0] sel_a, sel_b;
  logic [NS-1:0][BzLines-1:0] sel_u, sel_y;
  logic [63:0] const_low_a, const_low_b;
  logic [5:0] a_sum_low, a_carry_low, b_sum_low, b_carry_low;
  logic [5:0] u_sum_low, u_carry_low, y_sum_low, y_carry_low;
  logic zero_a, zero_b;
  logic [11:0][63:0] read_word;
  logic signed [D-1:0] delta;

  function automatic logic [WidthBits-1:0] bit_length(input logic [W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < W; i++) if (value[i]) bit_length = WidthBits'(i + 1);
  endfunction

  slx_red #(
      .W(W)
  ) u_red (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .zeroize_end_i  (1'b0),
      .sel_a_i        (sel_a),
      .sel_b_i        (sel_b),
      .sel_u_i        (sel_u),
      .sel_y_i        (sel_y),
      .const_cmd_i    (const_cmd),
      .const_word_a_i (64'(a0)),
      .const_word_b_i (64'(b0)),
      .triple_cmd_i   (const_cmd),
      .triple_word_a_i(64'(a0) * 64'd3),
      .triple_word_b_i(64'(b0) * 64'd3),
      .const_low_a_o  (const_low_a),
      .const_low_b_o  (const_low_b),
      .a_sum_low_o    (a_sum_low),
      .a_carry_low_o  (a_carry_low),
      .b_sum_low_o    (b_sum_low),
      .b_carry_low_o  (b_carry_low),
      .u_sum_low_o    (u_sum_low),
      .u_carry_low_o  (u_carry_low),
      .y_sum_low_o    (y_sum_low),
      .y_carry_low_o  (y_carry_low),
      .zero_a_o       (zero_a),
      .zero_b_o       (zero_b),
      .read_word_o    (read_word)
  );

  slx_ctl #(
      .W(W)
  ) u_ctl (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .zeroize_end_i(1'b0),
      .cmd_i        (cmd),
      .bitlen_a_i   (bit_length(a0)),
      .bitlen_b_i   (bit_length(b0)),
      .a_sum_low_i  (a_sum_low),
      .a_carry_low_i(a_carry_low),
      .b_sum_low_i  (b_sum_low),
      .b_carry_low_i(b_carry_low),
      .u_sum_low_i  (u_sum_low),
      .u_carry_low_i(u_carry_low),
      .y_sum_low_i  (y_sum_low),
      .y_carry_low_i(y_carry_low),
      .a0_low_i     (const_low_a[2:0]),
      .b0_low_i     (const_low_b[5:0]),
      .zero_a_i     (zero_a),
      .zero_b_i     (zero_b),
      .sel_a_o      (sel_a),
      .sel_b_o      (sel_b),
      .sel_u_o      (sel_u),
      .sel_y_o      (sel_y),
      .delta_o      (delta)
  );

  // GCD IN EXACT INTEGERS
  function automatic int unsigned gcd(input int unsigned x, input int unsigned y);
    while (y != 0) begin
      int unsigned t;
      t = x % y;
      x = y;
      y = t;
    end
    return x;
  endfunction

  function automatic int pair_value(input logic [63:0] sum, input logic [63:0] carry);
    logic [NA-1:0] total;
    total = NA'(sum + carry);
    return int'($signed(total));
  endfunction

  task automatic run_job(input logic [W-1:0] x, input logic [W-1:0] y);
    int a, b;
    run_job_to_zero(x, y);
    a = pair_value(read_word[0], read_word[1]);
    b = pair_value(read_word[2], read_word[3]);
    end_job((a != 0 && b != 0) || (a < 0 ? -a : a) + (b < 0 ? -b : b) != int'(gcd(x, y)),
            $sformatf("a0 %0d b0 %0d: a %0d b %0d, gcd %0d", x, y, a, b, gcd(x, y)));
  endtask

  // A run stays on hold after zero until the next load, also across a readout
  // of a and b between two iteration commands. The readout shifts a and b
  // only, so the Bezout variables must keep their values.
  function automatic logic [3:0][NB-1:0] bezout_values();
    for (int v = 0; v < 4; v++)
      bezout_values[v] = NB'(read_word[4+2*v] + read_word[5+2*v]);
  endfunction

  task automatic hold_after_read(input logic [W-1:0] x, input logic [W-1:0] y);
    logic [3:0][NB-1:0] held;
    run_job_to_zero(x, y);
    held = bezout_values();
    cmd = CMD_READ_AB;
    @(negedge clk);
    cmd = CMD_ITER;
    repeat (8) @(negedge clk);
    end_job(bezout_values() != held,
            $sformatf("a0 %0d b0 %0d: u y m n changed by iterations after zero", x, y));
  endtask

  // A readout issued in the cycle that first shows a or b at zero hides the
  // zero flag from the second iteration command after it. The run must still
  // hold, so the flag has to be remembered from the first one.
  task automatic hold_after_early_read(input logic [W-1:0] x, input logic [W-1:0] y);
    logic [3:0][NB-1:0] held;
    int unsigned cycles;
    start_job(x, y);
    @(negedge clk);
    cycles = 0;
    while (pair_value(read_word[0], read_word[1]) != 0 &&
           pair_value(read_word[2], read_word[3]) != 0 && cycles < RunCycles) begin
      @(negedge clk);
      cycles++;
    end
    cmd = CMD_READ_AB;
    @(negedge clk);
    cmd = CMD_ITER;
    repeat (2) @(negedge clk);
    held = bezout_values();
    repeat (8) @(negedge clk);
    end_job(cycles >= RunCycles || bezout_values() != held,
            $sformatf("a0 %0d b0 %0d: u y m n changed after an early readout", x, y));
  endtask

  task automatic start_job(input logic [W-1:0] x, input logic [W-1:0] y);
    @(negedge clk);
    a0 = x;
    b0 = y;
    const_cmd = CONST_SHIFT;
    cmd = CMD_HOLD;
    @(negedge clk);
    const_cmd = CONST_HOLD;
    cmd = CMD_INIT;
    @(negedge clk);
    cmd = CMD_ITER;
  endtask

  task automatic run_job_to_zero(input logic [W-1:0] x, input logic [W-1:0] y);
    start_job(x, y);
    repeat (RunCycles) @(negedge clk);
  endtask

  function automatic void end_job(input bit bad, input string message);
    if (bad) begin
      errors++;
      if (errors < 10) $display("FAIL %s", message);
    end
    jobs++;
    cmd = CMD_CLEAR;
  endfunction

  initial begin
    errors = 0;
    jobs = 0;
    cmd = CMD_HOLD;
    const_cmd = CONST_CLEAR;
    a0 = '0;
    b0 = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // zero flags in the first cycle after reset
    if (zero_a !== 1'b0 || zero_b !== 1'b0) begin
      errors++;
      $display("FAIL zero flags %b %b in the first cycle after reset", zero_a, zero_b);
    end

    for (int x = 1; x < (1 << W); x++) begin
      for (int y = 1; y < (1 << W); y += 2) run_job(W'(x), W'(y));
    end
    for (int x = 1; x < (1 << W); x += 17) begin
      for (int y = 1; y < (1 << W); y += 34) hold_after_read(W'(x), W'(y));
    end
    for (int x = 1; x < (1 << W); x += 13) begin
      for (int y = 1; y < (1 << W); y += 26) hold_after_early_read(W'(x), W'(y));
    end
    @(negedge clk);
    $display("%0d jobs, %0d errors", jobs, errors);
    if (errors != 0) $fatal(1, "tb_slx_red_loop failed");
    $finish;
  end

endmodule
